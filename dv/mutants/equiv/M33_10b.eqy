# =============================================================================
# M33_10b.eqy : M33 in the RDO lane glue, 10-bit
# =============================================================================

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_rdo -Wno-index-oob --blackboxed-module dy_rdo_lane -G Cfg=DyCfg10bit @GOLD@/rtl/pkg/dy_pkg.sv @GOLD@/rtl/rdo/dy_rdo_pkg.sv @GOLD@/rtl/rdo/dy_rdo.sv -y @GOLD@/rtl/rdo -y @GOLD@/rtl/common -y @GOLD@/syn/models
prep -top dy_rdo
setundef -zero

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_rdo -Wno-index-oob --blackboxed-module dy_rdo_lane -G Cfg=DyCfg10bit @GATE@/rtl/pkg/dy_pkg.sv @GATE@/rtl/rdo/dy_rdo_pkg.sv @GATE@/rtl/rdo/dy_rdo.sv -y @GATE@/rtl/rdo -y @GATE@/rtl/common -y @GATE@/syn/models
prep -top dy_rdo
setundef -zero

[strategy pdr]
use sby
engine abc pdr
