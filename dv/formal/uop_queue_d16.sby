# Micro-op queue at DEPTH = 16: unbounded proof by 1-induction (about 20 minutes)
[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -G DEPTH=16 --top lth_uop_queue lth_pkg.sv lth_regfile_1r1w.sv lth_uop_queue_lane.sv lth_uop_queue_order.sv lth_uop_queue_write.sv lth_uop_queue_restart.sv lth_uop_queue.sv lth_uop_queue_ref.sv lth_uop_queue_token.sv lth_uop_queue_proof.sv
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
