# Proof that no pass of a PU starts before every neighbor block its
# reference set reads is committed, on the real luma walk and scheduler of
# tile 0, with free PU engines and one CTU at the picture origin. Both prove
# tasks are k-induction at depth 3, so they hold for every depth. The walk
# task leaves the scheduler out and shows that a capture reads only committed
# blocks. The pass task adds the scheduler and shows the property at the
# start of every pass. The cover task shows that passes start with the
# watched block among their neighbors.

[tasks]
walk
pass
cover

[options]
walk: mode prove
walk: depth 3
pass: mode prove
pass: depth 3
cover: mode cover
cover: depth 24

[engines]
walk: smtbmc yices
pass: smtbmc yices
cover: smtbmc yices

[script]
walk: read_slang -D FORMAL -D SYNTHESIS -D COMMIT_WALK --top dy_commit_formal dy_pkg.sv dy_sched.sv dy_qt_walk.sv dy_qt_pu_abstract.sv dy_commit_formal.sv
pass: read_slang -D FORMAL -D SYNTHESIS --top dy_commit_formal dy_pkg.sv dy_sched.sv dy_qt_walk.sv dy_qt_pu_abstract.sv dy_commit_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top dy_commit_formal dy_pkg.sv dy_sched.sv dy_qt_walk.sv dy_qt_pu_abstract.sv dy_commit_formal.sv
hierarchy -top dy_commit_formal
setundef -undriven -anyseq
prep -top dy_commit_formal
select -assert-count 5 w:u_walk.node_sum_q w:u_walk.node_flag_sum_q w:u_walk.gap_q w:u_walk.gap_live_q w:u_walk.node_cost_q
cutpoint w:u_walk.node_sum_q w:u_walk.node_flag_sum_q w:u_walk.gap_q w:u_walk.gap_live_q w:u_walk.node_cost_q
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
rtl/pkg/dy_pkg.sv
rtl/sched/dy_sched.sv
rtl/quadtree/dy_qt_walk.sv
dv/formal/dy_qt_pu_abstract.sv
dv/formal/dy_commit_formal.sv
