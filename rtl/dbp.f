// Desert-BPU design, paths from the repository root
rtl/dbp_pkg.sv
rtl/common/dbp_rst_sync.sv
rtl/common/dbp_ram_1r1w.sv
rtl/dbp_sweep.sv
rtl/dbp_ubtb.sv
rtl/dbp_pred.sv
rtl/dbp_btb.sv
rtl/dbp_bim.sv
rtl/dbp_hist_window.sv
rtl/dbp_hist_fold.sv
rtl/dbp_hist.sv
rtl/dbp_tage.sv
rtl/dbp_tage_train.sv
rtl/dbp_itp_train.sv
rtl/dbp_itp.sv
rtl/dbp_loop_train.sv
rtl/dbp_loop.sv
rtl/dbp_ras.sv
rtl/dbp_ftq.sv
rtl/dbp_pf.sv
rtl/dbp_mq.sv
rtl/dbp_regs.sv
rtl/dbp_top.sv
