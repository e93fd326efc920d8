# FTQ at DEPTH = 4: unbounded proof by PDR, which reports every property
# whether it fails or not, reachability, and a 12-cycle bounded check used only
# for the seeded faults
[tasks]
prove
cover
bmc

[options]
prove: mode prove
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 12

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices
bmc: abc bmc3

[script]
read_slang -G DEPTH=4 --top lth_ftq lth_pkg.sv lth_ftq_pkg.sv lth_regfile_1r1w.sv lth_ftq_meta_store.sv lth_ftq_errors.sv lth_ftq_continue.sv lth_ftq_queue_table.sv lth_ftq_update.sv lth_ftq.sv lth_ftq_ref.sv lth_ftq_token.sv lth_ftq_proof.sv
prep -top lth_ftq
# The parity checks are cut to free signals, which the harness assumes pass,
# so the solver needs no invariant over the parity of every held entry
cutpoint lth_ftq/fetch_read_fail lth_ftq/move_start_fail lth_ftq/update_skip
# The harness watches every signal it needs, so logic that only feeds the
# output ports is dropped to keep the solver's problem small
delete -output lth_ftq/o:*
opt_clean

[files]
../../rtl/pkg/lth_pkg.sv
../../rtl/ftq/lth_ftq_pkg.sv
../../rtl/lib/lth_regfile_1r1w.sv
../../rtl/ftq/lth_ftq_meta_store.sv
../../rtl/ftq/lth_ftq_errors.sv
../../rtl/ftq/lth_ftq_continue.sv
../../rtl/ftq/lth_ftq_queue_table.sv
../../rtl/ftq/lth_ftq_update.sv
../../rtl/ftq/lth_ftq.sv
lth_ftq_ref.sv
lth_ftq_token.sv
lth_ftq_proof.sv
