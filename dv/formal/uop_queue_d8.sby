# Micro-op queue at DEPTH = 8: unbounded proof by 1-induction, reachability,
# and a 10-cycle bounded check used only for the seeded faults
[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
bmc: mode bmc
bmc: depth 10
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -G DEPTH=8 --top lth_uop_queue lth_pkg.sv lth_regfile_1r1w.sv lth_uop_queue_lane.sv lth_uop_queue_order.sv lth_uop_queue_write.sv lth_uop_queue_restart.sv lth_uop_queue.sv lth_uop_queue_ref.sv lth_uop_queue_token.sv lth_uop_queue_proof.sv
prep -top lth_uop_queue
# The harness watches every signal it needs, so logic that only feeds the
# output ports (PC forming) is dropped to keep the solver's problem small
delete -output lth_uop_queue/o:*
opt_clean

[files]
../../rtl/pkg/lth_pkg.sv
../../rtl/lib/lth_regfile_1r1w.sv
../../rtl/uop_queue/lth_uop_queue_lane.sv
../../rtl/uop_queue/lth_uop_queue_order.sv
../../rtl/uop_queue/lth_uop_queue_write.sv
../../rtl/uop_queue/lth_uop_queue_restart.sv
../../rtl/uop_queue/lth_uop_queue.sv
lth_uop_queue_ref.sv
lth_uop_queue_token.sv
lth_uop_queue_proof.sv
