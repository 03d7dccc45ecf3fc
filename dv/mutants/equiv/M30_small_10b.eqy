# =============================================================================
# M30_small_10b.eqy : M30 in the small lane residual fetch, 10-bit
# =============================================================================

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_rdo_load -G Cfg=DyCfg10bit -G MaxLog2n=3 @GOLD@/rtl/pkg/dy_pkg.sv @GOLD@/rtl/rdo/dy_rdo_pkg.sv @GOLD@/rtl/rdo/dy_rdo_load.sv -y @GOLD@/rtl/rdo -y @GOLD@/rtl/common
blackbox dy_rdo_xform*
prep -top dy_rdo_load
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_rdo_load -G Cfg=DyCfg10bit -G MaxLog2n=3 @GATE@/rtl/pkg/dy_pkg.sv @GATE@/rtl/rdo/dy_rdo_pkg.sv @GATE@/rtl/rdo/dy_rdo_load.sv -y @GATE@/rtl/rdo -y @GATE@/rtl/common
blackbox dy_rdo_xform*
prep -top dy_rdo_load
setundef -zero -init

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
xprop off
