// Desert-BPU simulation build, paths from the repository root
-f rtl/dbp.f

// Register file macro models
dv/macros/fakeregfile_64x64.v

// Bound checkers
dv/checkers/dbp_ubtb_checker.sv
dv/checkers/dbp_pred_checker.sv
dv/checkers/dbp_btb_checker.sv
dv/checkers/dbp_bim_checker.sv
dv/checkers/dbp_hist_checker.sv
dv/checkers/dbp_tage_checker.sv
dv/checkers/dbp_itp_train_checker.sv
dv/checkers/dbp_itp_checker.sv
dv/checkers/dbp_loop_train_checker.sv
dv/checkers/dbp_loop_checker.sv
dv/checkers/dbp_ras_checker.sv
dv/checkers/dbp_ftq_checker.sv
dv/checkers/dbp_pf_checker.sv
dv/checkers/dbp_mq_checker.sv
dv/checkers/dbp_regs_checker.sv
dv/checkers/dbp_top_checker.sv
dv/checkers/dbp_queue_checker.sv
dv/checkers/dbp_mem_port_checker.sv

// Testbench monitors
dv/tb/dbp_tb_ram_reads.sv
