dv/model/lth_ref_model_pkg.sv
dv/tb/lth_tb_pkg.sv
dv/tb/lth_tb_l2.sv
dv/tb/lth_tb_l2tlb.sv
dv/tb/lth_tb_backend.sv
dv/tb/lth_tb_apb.sv
dv/tb/lth_ifu_tb_checker.sv
dv/tb/lth_tb_uc_sweep.sv
dv/tb/lth_tb_uc_parity.sv
dv/tb/lth_tb_top.sv
