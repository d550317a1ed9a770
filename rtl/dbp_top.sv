// Desert-BPU top level

module dbp_top
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fetch requests
    output logic       bpu_ifu_req_valid_o,
    input  logic       ifu_bpu_req_ready_i,
    output fetch_req_t bpu_ifu_req_o,

    // Fetch flush
    output logic     bpu_ifu_flush_valid_o,
    output ftq_idx_t bpu_ifu_flush_idx_o,

    // Redirect from execute
    input  logic      exu_bpu_redirect_valid_i,
    output logic      bpu_exu_redirect_ready_o,
    input  redirect_t exu_bpu_redirect_i,

    // Commit from the reorder buffer
    input  logic    rob_bpu_commit_valid_i,
    output logic    bpu_rob_commit_ready_o,
    input  commit_t rob_bpu_commit_i,

    // Register port
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,

    // Instruction cache probe
    output logic       bpu_ic_probe_valid_o,
    input  logic       ic_bpu_probe_ready_i,
    output vline_t     bpu_ic_probe_o,
    input  logic       ic_bpu_probe_rsp_valid_i,
    input  probe_rsp_t ic_bpu_probe_rsp_i,

    // Demand miss from the instruction cache
    input  logic   ic_bpu_miss_valid_i,
    output logic   bpu_ic_miss_ready_o,
    input  pline_t ic_bpu_miss_i,

    // L2 requests and fills
    output logic     bpu_l2_req_valid_o,
    input  logic     l2_bpu_req_ready_i,
    output l2_req_t  bpu_l2_req_o,
    input  logic     l2_bpu_fill_valid_i,
    output logic     bpu_l2_fill_ready_o,
    input  l2_fill_t l2_bpu_fill_i,

    // Instruction cache refill and invalidation
    output logic    bpu_ic_refill_valid_o,
    input  logic    ic_bpu_refill_ready_i,
    output refill_t bpu_ic_refill_o,
    input  logic    ic_bpu_inval_valid_i,
    output logic    bpu_ic_inval_ready_o
);

  logic rst_n;

  logic sweep_busy;
  logic sweep_init;
  sweep_row_t sweep_row;

  ctrl_en_t reg_pred_en;
  logic reg_pf_en;
  logic reg_sweep_flush;
  logic pred_reg_running;

  pc_t pred_s0_pc;
  logic pred_ftq_s0_fire;
  logic pred_tbl_s0_read;
  logic pred_tage_s0_read;
  logic pred_itp_s0_read;
  btb_lookup_t btb_pred_s1;
  bim_ctr_row_t bim_pred_s1;
  pred_s1_t pred_ftq_s1;
  pred_s2_t pred_ftq_s2;
  pred_s3_t pred_ftq_s3;

  restart_t ftq_pred_restart;
  logic ftq_pred_room;
  logic ftq_pred_room_last;
  ftq_idx_t ftq_pred_idx;

  update_t ftq_upd_u1;
  logic ftq_upd_u2_valid;
  ftq_idx_t ftq_upd_u2_idx;
  logic ftq_upd_u3_valid;
  ftq_idx_t ftq_upd_u3_idx;
  err_event_t ftq_err;
  restore_t ftq_restore;
  restore_t ftq_restore_held;
  logic ftq_redirect_taken;
  cfi_kind_e ftq_redirect_kind;
  logic ftq_commit_taken;
  ftq_scan_ptrs_t ftq_pf_ptrs;
  ftq_idx_t pf_ftq_rd_idx;
  logic pf_ftq_scan_load;
  ftq_scan_entry_t ftq_pf_rd_entry;
  ftq_release_t ftq_mq_release;

  pf_line_t pf_mq_line;
  logic [ProbeFlightWidth-1:0] pf_mq_inflight;
  logic pf_mq_due;
  logic mq_pf_room;
  logic mq_pf_inval;
  pf_events_t pf_reg_events;
  ftq_idx_t pf_trace_probe_idx;
  mq_events_t mq_reg_events;
  fill_err_t mq_reg_err;

  hist_bits_t pred_hist_s0_bits;
  hist_snap_t hist_pred_s0_snap;
  logic pred_hist_s2_override;
  hist_snap_t pred_hist_s2_snap;
  hist_bits_t pred_hist_s2_bits;
  hist_snap_t pred_hist_s3_snap;
  slot_layout_t pred_hist_s3_layout;
  path_step_t pred_hist_s0_path;
  path_step_t pred_hist_s2_path;

  logic [NumSlots-1:0] pred_tage_s1_bim_taken;
  tage_s2_t tage_pred_s2;
  itp_s2_t itp_pred_s2;

  logic pred_loop_s1_valid;
  pc_t pred_loop_s1_pc;
  loop_s2_t loop_pred_s2;
  logic pred_loop_s2_valid;
  logic [NumSlots-1:0] pred_loop_s2_update;
  logic [NumSlots-1:0] pred_loop_s2_taken;

  logic ras_pred_s1_valid;
  pc_t ras_pred_s1_target;
  logic pred_ras_s2_valid;
  ftq_idx_t pred_ras_s2_idx;
  logic pred_ras_s2_en;
  ras_op_e pred_ras_s2_op;
  pc_t pred_ras_s2_push_pc;
  pc_t ras_top;
  logic [RasCountWidth-1:0] ras_count;

  logic ras_pred_s2_underflow;

  block_obs_t pred_obs_s3;
  logic pred_evt_block;
  logic pred_evt_override;
  slot_count_t pred_evt_loop_override;
  logic pred_evt_ras_underflow;
  logic pred_evt_itp_provided;
  logic btb_alloc;
  slot_count_t tage_alloc;
  slot_count_t tage_alloc_fail;
  logic tage_useful_reset;
  slot_count_t loop_alloc;
  logic itp_alloc;
  logic itp_alloc_fail;
  logic itp_useful_reset;
  logic [NumCfiKinds-1:0] redirect_kind_onehot;
  events_t events;

  // Read by the testbench through the hierarchy
  /* verilator lint_off UNUSEDSIGNAL */
  trace_t trace;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset release
  dbp_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Table initialization
  dbp_sweep u_sweep (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .reg_sweep_flush_i(reg_sweep_flush),
      .sweep_busy_o     (sweep_busy),
      .sweep_init_o     (sweep_init),
      .sweep_row_o      (sweep_row)
  );

  // Control and status registers, counters
  dbp_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .reg_pred_en_o     (reg_pred_en),
      .reg_pf_en_o       (reg_pf_en),
      .reg_sweep_flush_o (reg_sweep_flush),
      .sweep_reg_busy_i  (sweep_busy),
      .pred_reg_running_i(pred_reg_running),
      .top_reg_events_i  (events),
      .ftq_reg_err_i     (ftq_err),
      .mq_reg_err_i      (mq_reg_err)
  );

  // Micro-BTB, next-PC select and stage control
  dbp_pred u_pred (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .sweep_busy_i            (sweep_busy),
      .reg_pred_en_i           (reg_pred_en),
      .pred_reg_running_o      (pred_reg_running),
      .ftq_pred_restart_i      (ftq_pred_restart),
      .ftq_pred_room_i         (ftq_pred_room),
      .ftq_pred_room_last_i    (ftq_pred_room_last),
      .ftq_pred_idx_i          (ftq_pred_idx),
      .pred_s0_pc_o            (pred_s0_pc),
      .pred_ftq_s0_fire_o      (pred_ftq_s0_fire),
      .pred_tbl_s0_read_o      (pred_tbl_s0_read),
      .pred_tage_s0_read_o     (pred_tage_s0_read),
      .pred_itp_s0_read_o      (pred_itp_s0_read),
      .btb_pred_s1_i           (btb_pred_s1),
      .bim_pred_s1_i           (bim_pred_s1),
      .pred_ftq_s1_o           (pred_ftq_s1),
      .pred_ftq_s2_o           (pred_ftq_s2),
      .pred_ftq_s3_o           (pred_ftq_s3),
      .pred_hist_s0_bits_o     (pred_hist_s0_bits),
      .hist_pred_s0_snap_i     (hist_pred_s0_snap),
      .pred_hist_s2_override_o (pred_hist_s2_override),
      .pred_hist_s2_snap_o     (pred_hist_s2_snap),
      .pred_hist_s2_bits_o     (pred_hist_s2_bits),
      .pred_hist_s3_snap_o     (pred_hist_s3_snap),
      .pred_hist_s3_layout_o   (pred_hist_s3_layout),
      .pred_hist_s0_path_o     (pred_hist_s0_path),
      .pred_hist_s2_path_o     (pred_hist_s2_path),
      .pred_tage_s1_bim_taken_o(pred_tage_s1_bim_taken),
      .tage_pred_s2_i          (tage_pred_s2),
      .itp_pred_s2_i           (itp_pred_s2),
      .pred_loop_s1_valid_o    (pred_loop_s1_valid),
      .pred_loop_s1_pc_o       (pred_loop_s1_pc),
      .loop_pred_s2_i          (loop_pred_s2),
      .pred_loop_s2_valid_o    (pred_loop_s2_valid),
      .pred_loop_s2_update_o   (pred_loop_s2_update),
      .pred_loop_s2_taken_o    (pred_loop_s2_taken),
      .ras_pred_s1_valid_i     (ras_pred_s1_valid),
      .ras_pred_s1_target_i    (ras_pred_s1_target),
      .pred_ras_s2_valid_o     (pred_ras_s2_valid),
      .pred_ras_s2_idx_o       (pred_ras_s2_idx),
      .pred_ras_s2_en_o        (pred_ras_s2_en),
      .pred_ras_s2_op_o        (pred_ras_s2_op),
      .pred_ras_s2_push_pc_o   (pred_ras_s2_push_pc),
      .ras_pred_s2_underflow_i (ras_pred_s2_underflow),
      .pred_obs_s3_o           (pred_obs_s3),
      .pred_evt_block_o        (pred_evt_block),
      .pred_evt_override_o     (pred_evt_override),
      .pred_evt_loop_override_o(pred_evt_loop_override),
      .pred_evt_ras_underflow_o(pred_evt_ras_underflow),
      .pred_evt_itp_provided_o (pred_evt_itp_provided)
  );

  // Global history
  dbp_hist u_hist (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .pred_hist_s0_fire_i    (pred_ftq_s0_fire),
      .pred_hist_s0_bits_i    (pred_hist_s0_bits),
      .pred_hist_s0_path_i    (pred_hist_s0_path),
      .hist_pred_s0_snap_o    (hist_pred_s0_snap),
      .pred_hist_s2_override_i(pred_hist_s2_override),
      .pred_hist_s2_snap_i    (pred_hist_s2_snap),
      .pred_hist_s2_bits_i    (pred_hist_s2_bits),
      .pred_hist_s2_path_i    (pred_hist_s2_path),
      .pred_hist_s3_valid_i   (pred_ftq_s3.valid),
      .pred_hist_s3_idx_i     (pred_ftq_s3.idx),
      .pred_hist_s3_snap_i    (pred_hist_s3_snap),
      .pred_hist_s3_layout_i  (pred_hist_s3_layout),
      .ftq_hist_read_valid_i  (ftq_restore.valid),
      .ftq_hist_read_idx_i    (ftq_restore.idx),
      .ftq_hist_restore_i     (ftq_restore_held)
  );

  // TAGE direction predictor
  dbp_tage u_tage (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .sweep_busy_i            (sweep_busy),
      .sweep_row_i             (sweep_row),
      .pred_tage_s0_read_i     (pred_tage_s0_read),
      .pred_tage_s0_pc_i       (pred_s0_pc),
      .hist_tage_s0_folds_i    (hist_pred_s0_snap.folds),
      .pred_tage_s1_bim_taken_i(pred_tage_s1_bim_taken),
      .tage_pred_s2_o          (tage_pred_s2),
      .ftq_tage_u1_i           (ftq_upd_u1),
      .tage_alloc_o            (tage_alloc),
      .tage_alloc_fail_o       (tage_alloc_fail),
      .tage_useful_reset_o     (tage_useful_reset)
  );

  // Indirect target predictor
  dbp_itp u_itp (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .sweep_busy_i       (sweep_busy),
      .sweep_row_i        (sweep_row),
      .pred_itp_s0_read_i (pred_itp_s0_read),
      .pred_itp_s0_pc_i   (pred_s0_pc),
      .hist_itp_s0_folds_i(hist_pred_s0_snap.itp_folds),
      .hist_itp_s0_path_i (hist_pred_s0_snap.path),
      .itp_pred_s2_o      (itp_pred_s2),
      .ftq_itp_u1_i       (ftq_upd_u1),
      .itp_alloc_o        (itp_alloc),
      .itp_alloc_fail_o   (itp_alloc_fail),
      .itp_useful_reset_o (itp_useful_reset)
  );

  // Loop predictor
  dbp_loop u_loop (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .sweep_busy_i         (sweep_busy),
      .pred_loop_s1_valid_i (pred_loop_s1_valid),
      .pred_loop_s1_pc_i    (pred_loop_s1_pc),
      .btb_loop_s1_i        (btb_pred_s1),
      .loop_pred_s2_o       (loop_pred_s2),
      .pred_loop_s2_valid_i (pred_loop_s2_valid),
      .pred_loop_s2_update_i(pred_loop_s2_update),
      .pred_loop_s2_taken_i (pred_loop_s2_taken),
      .pred_loop_s3_valid_i (pred_ftq_s3.valid),
      .pred_loop_s3_idx_i   (pred_ftq_s3.idx),
      .ftq_loop_read_valid_i(ftq_restore.valid),
      .ftq_loop_read_idx_i  (ftq_restore.idx),
      .ftq_loop_restore_i   (ftq_restore_held),
      .ftq_loop_u1_i        (ftq_upd_u1),
      .loop_alloc_o         (loop_alloc)
  );

  // Return address stack
  dbp_ras u_ras (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .ras_pred_s1_valid_o    (ras_pred_s1_valid),
      .ras_pred_s1_target_o   (ras_pred_s1_target),
      .pred_ras_s2_valid_i    (pred_ras_s2_valid),
      .pred_ras_s2_idx_i      (pred_ras_s2_idx),
      .pred_ras_s2_en_i       (pred_ras_s2_en),
      .pred_ras_s2_op_i       (pred_ras_s2_op),
      .pred_ras_s2_push_pc_i  (pred_ras_s2_push_pc),
      .ftq_ras_restore_i      (ftq_restore),
      .ftq_ras_u1_i           (ftq_upd_u1),
      .ras_top_o              (ras_top),
      .ras_count_o            (ras_count),
      .ras_pred_s2_underflow_o(ras_pred_s2_underflow)
  );

  // Main BTB
  dbp_btb u_btb (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .sweep_busy_i      (sweep_busy),
      .sweep_row_i       (sweep_row),
      .pred_btb_s0_read_i(pred_tbl_s0_read),
      .pred_btb_s0_pc_i  (pred_s0_pc),
      .btb_pred_s1_o     (btb_pred_s1),
      .ftq_btb_u1_i      (ftq_upd_u1),
      .btb_alloc_o       (btb_alloc)
  );

  // Bimodal base predictor
  dbp_bim u_bim (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .sweep_busy_i      (sweep_busy),
      .sweep_row_i       (sweep_row),
      .pred_bim_s0_read_i(pred_tbl_s0_read),
      .pred_bim_s0_pc_i  (pred_s0_pc),
      .bim_pred_s1_o     (bim_pred_s1),
      .ftq_bim_u1_i      (ftq_upd_u1)
  );

  // Fetch target queue and update pipeline
  dbp_ftq u_ftq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .sweep_init_i            (sweep_init),
      .reg_ftq_flush_i         (reg_sweep_flush),
      .bpu_ifu_req_valid_o     (bpu_ifu_req_valid_o),
      .ifu_bpu_req_ready_i     (ifu_bpu_req_ready_i),
      .bpu_ifu_req_o           (bpu_ifu_req_o),
      .bpu_ifu_flush_valid_o   (bpu_ifu_flush_valid_o),
      .bpu_ifu_flush_idx_o     (bpu_ifu_flush_idx_o),
      .exu_bpu_redirect_valid_i(exu_bpu_redirect_valid_i),
      .bpu_exu_redirect_ready_o(bpu_exu_redirect_ready_o),
      .exu_bpu_redirect_i      (exu_bpu_redirect_i),
      .rob_bpu_commit_valid_i  (rob_bpu_commit_valid_i),
      .bpu_rob_commit_ready_o  (bpu_rob_commit_ready_o),
      .rob_bpu_commit_i        (rob_bpu_commit_i),
      .ftq_pred_restart_o      (ftq_pred_restart),
      .ftq_pred_room_o         (ftq_pred_room),
      .ftq_pred_room_last_o    (ftq_pred_room_last),
      .ftq_pred_idx_o          (ftq_pred_idx),
      .pred_ftq_s0_fire_i      (pred_ftq_s0_fire),
      .pred_ftq_s1_i           (pred_ftq_s1),
      .pred_ftq_s2_i           (pred_ftq_s2),
      .pred_ftq_s3_i           (pred_ftq_s3),
      .ftq_upd_u1_o            (ftq_upd_u1),
      .ftq_upd_u2_valid_o      (ftq_upd_u2_valid),
      .ftq_upd_u2_idx_o        (ftq_upd_u2_idx),
      .ftq_upd_u3_valid_o      (ftq_upd_u3_valid),
      .ftq_upd_u3_idx_o        (ftq_upd_u3_idx),
      .ftq_restore_o           (ftq_restore),
      .ftq_restore_held_o      (ftq_restore_held),
      .ftq_err_o               (ftq_err),
      .ftq_redirect_taken_o    (ftq_redirect_taken),
      .ftq_redirect_kind_o     (ftq_redirect_kind),
      .ftq_commit_taken_o      (ftq_commit_taken),
      .ftq_pf_ptrs_o           (ftq_pf_ptrs),
      .pf_ftq_rd_idx_i         (pf_ftq_rd_idx),
      .pf_ftq_scan_load_i      (pf_ftq_scan_load),
      .ftq_pf_rd_entry_o       (ftq_pf_rd_entry),
      .ftq_mq_release_o        (ftq_mq_release)
  );

  // Instruction prefetch scan
  dbp_pf u_pf (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .reg_pf_en_i             (reg_pf_en),
      .ftq_pf_ptrs_i           (ftq_pf_ptrs),
      .pf_ftq_rd_idx_o         (pf_ftq_rd_idx),
      .pf_ftq_scan_load_o      (pf_ftq_scan_load),
      .ftq_pf_rd_entry_i       (ftq_pf_rd_entry),
      .bpu_ic_probe_valid_o    (bpu_ic_probe_valid_o),
      .ic_bpu_probe_ready_i    (ic_bpu_probe_ready_i),
      .bpu_ic_probe_o          (bpu_ic_probe_o),
      .ic_bpu_probe_rsp_valid_i(ic_bpu_probe_rsp_valid_i),
      .ic_bpu_probe_rsp_i      (ic_bpu_probe_rsp_i),
      .pf_mq_line_o            (pf_mq_line),
      .pf_mq_inflight_o        (pf_mq_inflight),
      .pf_mq_due_o             (pf_mq_due),
      .mq_pf_room_i            (mq_pf_room),
      .mq_pf_inval_i           (mq_pf_inval),
      .pf_reg_events_o         (pf_reg_events),
      .pf_trace_probe_idx_o    (pf_trace_probe_idx)
  );

  // Instruction miss queue
  dbp_mq u_mq (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .ic_bpu_miss_valid_i  (ic_bpu_miss_valid_i),
      .bpu_ic_miss_ready_o  (bpu_ic_miss_ready_o),
      .ic_bpu_miss_i        (ic_bpu_miss_i),
      .pf_mq_line_i         (pf_mq_line),
      .pf_mq_inflight_i     (pf_mq_inflight),
      .pf_mq_due_i          (pf_mq_due),
      .mq_pf_room_o         (mq_pf_room),
      .mq_pf_inval_o        (mq_pf_inval),
      .ftq_mq_release_i     (ftq_mq_release),
      .bpu_l2_req_valid_o   (bpu_l2_req_valid_o),
      .l2_bpu_req_ready_i   (l2_bpu_req_ready_i),
      .bpu_l2_req_o         (bpu_l2_req_o),
      .l2_bpu_fill_valid_i  (l2_bpu_fill_valid_i),
      .bpu_l2_fill_ready_o  (bpu_l2_fill_ready_o),
      .l2_bpu_fill_i        (l2_bpu_fill_i),
      .bpu_ic_refill_valid_o(bpu_ic_refill_valid_o),
      .ic_bpu_refill_ready_i(ic_bpu_refill_ready_i),
      .bpu_ic_refill_o      (bpu_ic_refill_o),
      .ic_bpu_inval_valid_i (ic_bpu_inval_valid_i),
      .bpu_ic_inval_ready_o (bpu_ic_inval_ready_o),
      .mq_reg_events_o      (mq_reg_events),
      .mq_reg_err_o         (mq_reg_err)
  );

  // Decode the kind of a taken redirect
  always_comb begin
    redirect_kind_onehot = '0;
    for (int unsigned kind = 0; kind < NumCfiKinds; kind++) begin
      redirect_kind_onehot[kind] = ftq_redirect_taken && (ftq_redirect_kind == cfi_kind_e'(kind));
    end
  end

  // Counted events
  always_comb begin
    events                   = '0;
    events.block             = pred_evt_block;
    events.guess_override    = pred_evt_override;
    events.redirect          = redirect_kind_onehot;
    events.commit            = ftq_commit_taken;
    events.btb_alloc         = btb_alloc;
    events.tage_alloc        = tage_alloc;
    events.tage_alloc_fail   = tage_alloc_fail;
    events.tage_useful_reset = tage_useful_reset;
    events.loop_override     = pred_evt_loop_override;
    events.loop_alloc        = loop_alloc;
    events.ras_underflow     = pred_evt_ras_underflow;
    events.itp_provided      = pred_evt_itp_provided;
    events.itp_alloc         = itp_alloc;
    events.itp_alloc_fail    = itp_alloc_fail;
    events.itp_useful_reset  = itp_useful_reset;
    events.pf                = pf_reg_events;
    events.mq                = mq_reg_events;
  end

  // Observation points
  always_comb begin
    trace              = '0;
    trace.s0_fire      = pred_ftq_s0_fire;
    trace.s0_idx       = ftq_pred_idx;
    trace.s2_override  = pred_ftq_s2.valid & pred_ftq_s2.mismatch;
    trace.s3_valid     = pred_ftq_s3.valid;
    trace.s3_idx       = pred_ftq_s3.idx;
    trace.s3_final     = pred_ftq_s3.final_pred;
    trace.s3_obs       = pred_obs_s3;
    trace.u2_valid     = ftq_upd_u2_valid;
    trace.u2_idx       = ftq_upd_u2_idx;
    trace.u3_valid     = ftq_upd_u3_valid;
    trace.u3_idx       = ftq_upd_u3_idx;
    trace.sweep_busy   = sweep_busy;
    trace.err          = ftq_err;
    trace.events       = events;
    trace.ras_top      = ras_top;
    trace.ras_count    = ras_count;
    trace.pf_probe     = bpu_ic_probe_valid_o & ic_bpu_probe_ready_i;
    trace.pf_probe_idx = pf_trace_probe_idx;
    trace.ftq_release  = ftq_mq_release;
    trace.scan_ptrs    = ftq_pf_ptrs;
  end

endmodule
