# Proof that the scheduler starts a pass only from a captured reference slot,
# at two requesters per tile. PDR proves it for every depth. The property and
# the assumption on reopened slots are those of dy_sched under FORMAL, and the
# run fails when the design holds no assertion. The cover task shows that the
# assumptions still let a pass start.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc

[script]
read_slang -D FORMAL --top dy_sched_formal dy_pkg.sv dy_sched.sv dy_sched_formal.sv
prep -top dy_sched_formal
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
rtl/pkg/dy_pkg.sv
rtl/sched/dy_sched.sv
dv/formal/dy_sched_formal.sv
