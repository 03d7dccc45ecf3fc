# =============================================================================
# M10.eqy : M10 in the scheduler
# =============================================================================

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_sched  @GOLD@/rtl/pkg/dy_pkg.sv @GOLD@/rtl/sched/dy_sched.sv
prep -top dy_sched
setundef -zero

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top dy_sched  @GATE@/rtl/pkg/dy_pkg.sv @GATE@/rtl/sched/dy_sched.sv
prep -top dy_sched
setundef -zero

[strategy pdr]
use sby
engine abc pdr
