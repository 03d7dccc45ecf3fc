# =============================================================================
# M27.eqy : M27 in the neighbor gather
# =============================================================================

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_nbr_gather  @GOLD@/rtl/pkg/dy_pkg.sv @GOLD@/rtl/neighbor/dy_nbr_gather.sv
prep -top dy_nbr_gather
setundef -zero

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_nbr_gather  @GATE@/rtl/pkg/dy_pkg.sv @GATE@/rtl/neighbor/dy_nbr_gather.sv
prep -top dy_nbr_gather
setundef -zero

[strategy pdr]
use sby
engine abc pdr
