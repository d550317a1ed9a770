// Top-level testbench wrapper

module dbp_tb
  import dbp_pkg::*;
(
    // The build keeps the design private, so only these ports reach the bench
    /* verilator public_flat_rw_on */
    input logic clk_i,
    input logic rst_ni,

    // Fetch requests
    output logic                   req_valid_o,
    input  logic                   req_ready_i,
    output logic [FtqIdxWidth-1:0] req_idx_o,
    output logic [    PcWidth-1:0] req_start_pc_o,
    output logic [OffsetWidth-1:0] req_end_offset_o,
    output logic                   req_taken_o,
    output logic [            2:0] req_kind_o,
    output logic                   req_rvc_o,
    output logic [    PcWidth-1:0] req_next_pc_o,

    // Fetch flush
    output logic                   flush_valid_o,
    output logic [FtqIdxWidth-1:0] flush_idx_o,

    // Redirect
    input  logic                   redirect_valid_i,
    output logic                   redirect_ready_o,
    input  logic [FtqIdxWidth-1:0] redirect_idx_i,
    input  logic [OffsetWidth-1:0] redirect_offset_i,
    input  logic [            2:0] redirect_kind_i,
    input  logic                   redirect_taken_i,
    input  logic                   redirect_rvc_i,
    input  logic                   redirect_replay_i,
    input  logic                   redirect_empty_i,
    input  logic [    PcWidth-1:0] redirect_target_i,

    // Commit
    input  logic                   commit_valid_i,
    output logic                   commit_ready_o,
    input  logic [FtqIdxWidth-1:0] commit_idx_i,
    input  logic [           15:0] commit_cond_mask_i,
    input  logic                   commit_cfi_valid_i,
    input  logic [OffsetWidth-1:0] commit_cfi_offset_i,
    input  logic [            2:0] commit_cfi_kind_i,
    input  logic                   commit_cfi_rvc_i,
    input  logic [    PcWidth-1:0] commit_cfi_target_i,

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
    output logic                  probe_valid_o,
    input  logic                  probe_ready_i,
    output logic [VlineWidth-1:0] probe_vline_o,
    input  logic                  probe_rsp_valid_i,
    input  logic [           1:0] probe_rsp_outcome_i,
    input  logic [PlineWidth-1:0] probe_rsp_pline_i,

    // Demand miss
    input  logic                  miss_valid_i,
    output logic                  miss_ready_o,
    input  logic [PlineWidth-1:0] miss_pline_i,

    // L2 requests and fills
    output logic                  l2_req_valid_o,
    input  logic                  l2_req_ready_i,
    output logic [PlineWidth-1:0] l2_req_pline_o,
    output logic [ MqIdWidth-1:0] l2_req_id_o,
    output logic                  l2_req_prefetch_o,
    input  logic                  fill_valid_i,
    output logic                  fill_ready_o,
    input  logic [ MqIdWidth-1:0] fill_id_i,
    input  logic [ BeatWidth-1:0] fill_data_i,
    input  logic                  fill_last_i,
    input  logic                  fill_error_i,

    // Refill and invalidation
    output logic                  refill_valid_o,
    input  logic                  refill_ready_i,
    output logic [PlineWidth-1:0] refill_pline_o,
    output logic                  refill_beat_o,
    output logic [ BeatWidth-1:0] refill_data_o,
    output logic                  refill_last_o,
    output logic                  refill_error_o,
    output logic                  refill_demand_o,
    input  logic                  inval_valid_i,
    output logic                  inval_ready_o,

    // Observation points
    output logic                           trace_s0_fire_o,
    output logic       [  FtqIdxWidth-1:0] trace_s0_idx_o,
    output logic                           trace_s2_override_o,
    output logic                           trace_s3_valid_o,
    output logic       [  FtqIdxWidth-1:0] trace_s3_idx_o,
    output logic       [      PcWidth-1:0] trace_s3_start_pc_o,
    output logic       [      PcWidth-1:0] trace_s3_next_pc_o,
    output logic       [  OffsetWidth-1:0] trace_s3_end_offset_o,
    output logic                           trace_s3_taken_o,
    output logic       [              2:0] trace_s3_kind_o,
    output logic                           trace_s3_rvc_o,
    output logic       [              1:0] trace_s3_hist_count_o,
    output logic       [     NumSlots-1:0] trace_s3_hist_bits_o,
    output logic                           trace_s3_slot0_valid_o,
    output logic       [  OffsetWidth-1:0] trace_s3_slot0_offset_o,
    output logic       [              2:0] trace_s3_slot0_kind_o,
    output logic                           trace_s3_slot0_taken_o,
    output logic                           trace_s3_slot1_valid_o,
    output logic       [  OffsetWidth-1:0] trace_s3_slot1_offset_o,
    output logic       [              2:0] trace_s3_slot1_kind_o,
    output logic                           trace_s3_slot1_taken_o,
    output logic                           trace_u2_valid_o,
    output logic       [  FtqIdxWidth-1:0] trace_u2_idx_o,
    output logic                           trace_u3_valid_o,
    output logic       [  FtqIdxWidth-1:0] trace_u3_idx_o,
    output logic                           trace_sweep_busy_o,
    output logic                           trace_err_redirect_valid_o,
    output logic       [  FtqIdxWidth-1:0] trace_err_redirect_idx_o,
    output logic                           trace_err_commit_valid_o,
    output logic       [  FtqIdxWidth-1:0] trace_err_commit_idx_o,
    output folds_t                         trace_s3_folds_o,
    output itp_folds_t                     trace_s3_itp_folds_o,
    output path_t                          trace_s3_path_o,
    output logic                           trace_s3_ras_valid_o,
    output logic       [      PcWidth-1:0] trace_s3_ras_top_o,
    output logic       [     NumSlots-1:0] trace_s3_loop_used_o,
    output events_t                        trace_events_o,
    output logic       [      PcWidth-1:0] trace_ras_top_o,
    output logic       [RasCountWidth-1:0] trace_ras_count_o,
    output logic       [  FtqIdxWidth-1:0] trace_pf_probe_idx_o,
    output logic                           trace_release_valid_o,
    output logic       [  FtqIdxWidth-1:0] trace_release_first_o,
    output logic       [  FtqPtrWidth-1:0] trace_release_count_o,
    output logic       [  FtqPtrWidth-1:0] trace_fetch_ptr_o,
    output logic       [  FtqPtrWidth-1:0] trace_final_ptr_o
    /* verilator public_off */
);

  fetch_req_t  fetch_req;
  redirect_t   redirect;
  commit_t     commit;
  trace_t      trace;
  final_pred_t final_pred;
  probe_rsp_t  probe_rsp;
  l2_req_t     l2_req;
  l2_fill_t    l2_fill;
  refill_t     refill;

  // Hold the design's clock low until the first falling edge of clk_i. A
  // random initial value of clk_i would otherwise give a clock edge at time
  // zero, before any input is driven, and fire the bound checkers there.
  logic        dut_clk;
  bit          clock_running;

  initial clock_running = 1'b0;

  always @(negedge clk_i) begin
    clock_running <= 1'b1;
  end

  assign dut_clk = clk_i && clock_running;

  // Pack the inputs
  always_comb begin
    redirect        = '0;
    redirect.idx    = redirect_idx_i;
    redirect.offset = redirect_offset_i;
    redirect.kind   = cfi_kind_e'(redirect_kind_i);
    redirect.taken  = redirect_taken_i;
    redirect.rvc    = redirect_rvc_i;
    redirect.replay = redirect_replay_i;
    redirect.empty  = redirect_empty_i;
    redirect.target = redirect_target_i;
  end

  always_comb begin
    commit                  = '0;
    commit.idx              = commit_idx_i;
    commit.cond_mask        = commit_cond_mask_i;
    commit.taken_cfi.valid  = commit_cfi_valid_i;
    commit.taken_cfi.offset = commit_cfi_offset_i;
    commit.taken_cfi.kind   = cfi_kind_e'(commit_cfi_kind_i);
    commit.taken_cfi.rvc    = commit_cfi_rvc_i;
    commit.taken_cfi.target = commit_cfi_target_i;
  end

  always_comb begin
    probe_rsp         = '0;
    probe_rsp.outcome = probe_outcome_e'(probe_rsp_outcome_i);
    probe_rsp.pline   = probe_rsp_pline_i;
  end

  always_comb begin
    l2_fill       = '0;
    l2_fill.id    = fill_id_i;
    l2_fill.data  = fill_data_i;
    l2_fill.last  = fill_last_i;
    l2_fill.error = fill_error_i;
  end

  // Outputs of the RTL
  logic              rtl_req_valid;
  fetch_req_t        rtl_req;
  logic              rtl_flush_valid;
  ftq_idx_t          rtl_flush_idx;
  logic              rtl_redirect_ready;
  logic              rtl_commit_ready;
  logic       [31:0] rtl_apb_prdata;
  logic              rtl_apb_pready;
  logic              rtl_apb_pslverr;
  logic              rtl_probe_valid;
  vline_t            rtl_probe;
  logic              rtl_miss_ready;
  logic              rtl_l2_req_valid;
  l2_req_t           rtl_l2_req;
  logic              rtl_fill_ready;
  logic              rtl_refill_valid;
  refill_t           rtl_refill;
  logic              rtl_inval_ready;

  dbp_top u_dut (
      .clk_i                   (dut_clk),
      .rst_ni                  (rst_ni),
      .bpu_ifu_req_valid_o     (rtl_req_valid),
      .ifu_bpu_req_ready_i     (req_ready_i),
      .bpu_ifu_req_o           (rtl_req),
      .bpu_ifu_flush_valid_o   (rtl_flush_valid),
      .bpu_ifu_flush_idx_o     (rtl_flush_idx),
      .exu_bpu_redirect_valid_i(redirect_valid_i),
      .bpu_exu_redirect_ready_o(rtl_redirect_ready),
      .exu_bpu_redirect_i      (redirect),
      .rob_bpu_commit_valid_i  (commit_valid_i),
      .bpu_rob_commit_ready_o  (rtl_commit_ready),
      .rob_bpu_commit_i        (commit),
      .apb_psel_i              (apb_psel_i),
      .apb_penable_i           (apb_penable_i),
      .apb_pwrite_i            (apb_pwrite_i),
      .apb_paddr_i             (apb_paddr_i),
      .apb_pwdata_i            (apb_pwdata_i),
      .apb_prdata_o            (rtl_apb_prdata),
      .apb_pready_o            (rtl_apb_pready),
      .apb_pslverr_o           (rtl_apb_pslverr),
      .bpu_ic_probe_valid_o    (rtl_probe_valid),
      .ic_bpu_probe_ready_i    (probe_ready_i),
      .bpu_ic_probe_o          (rtl_probe),
      .ic_bpu_probe_rsp_valid_i(probe_rsp_valid_i),
      .ic_bpu_probe_rsp_i      (probe_rsp),
      .ic_bpu_miss_valid_i     (miss_valid_i),
      .bpu_ic_miss_ready_o     (rtl_miss_ready),
      .ic_bpu_miss_i           (miss_pline_i),
      .bpu_l2_req_valid_o      (rtl_l2_req_valid),
      .l2_bpu_req_ready_i      (l2_req_ready_i),
      .bpu_l2_req_o            (rtl_l2_req),
      .l2_bpu_fill_valid_i     (fill_valid_i),
      .bpu_l2_fill_ready_o     (rtl_fill_ready),
      .l2_bpu_fill_i           (l2_fill),
      .bpu_ic_refill_valid_o   (rtl_refill_valid),
      .ic_bpu_refill_ready_i   (refill_ready_i),
      .bpu_ic_refill_o         (rtl_refill),
      .ic_bpu_inval_valid_i    (inval_valid_i),
      .bpu_ic_inval_ready_o    (rtl_inval_ready)
  );

`ifdef DBP_NETLIST
  // The netlist has no observation points, so they still come from the RTL
  // beside it. The ports are the netlist's, compared with the RTL's.
  dbp_tb_netlist u_netlist (
      .clk_i               (dut_clk),
      .rst_ni              (rst_ni),
      .req_ready_i         (req_ready_i),
      .redirect_valid_i    (redirect_valid_i),
      .redirect_i          (redirect),
      .commit_valid_i      (commit_valid_i),
      .commit_i            (commit),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .probe_ready_i       (probe_ready_i),
      .probe_rsp_valid_i   (probe_rsp_valid_i),
      .probe_rsp_i         (probe_rsp),
      .miss_valid_i        (miss_valid_i),
      .miss_i              (miss_pline_i),
      .l2_req_ready_i      (l2_req_ready_i),
      .fill_valid_i        (fill_valid_i),
      .fill_i              (l2_fill),
      .refill_ready_i      (refill_ready_i),
      .inval_valid_i       (inval_valid_i),
      .rtl_req_valid_i     (rtl_req_valid),
      .rtl_req_i           (rtl_req),
      .rtl_flush_valid_i   (rtl_flush_valid),
      .rtl_flush_idx_i     (rtl_flush_idx),
      .rtl_redirect_ready_i(rtl_redirect_ready),
      .rtl_commit_ready_i  (rtl_commit_ready),
      .rtl_apb_prdata_i    (rtl_apb_prdata),
      .rtl_apb_pready_i    (rtl_apb_pready),
      .rtl_apb_pslverr_i   (rtl_apb_pslverr),
      .rtl_probe_valid_i   (rtl_probe_valid),
      .rtl_probe_i         (rtl_probe),
      .rtl_miss_ready_i    (rtl_miss_ready),
      .rtl_l2_req_valid_i  (rtl_l2_req_valid),
      .rtl_l2_req_i        (rtl_l2_req),
      .rtl_fill_ready_i    (rtl_fill_ready),
      .rtl_refill_valid_i  (rtl_refill_valid),
      .rtl_refill_i        (rtl_refill),
      .rtl_inval_ready_i   (rtl_inval_ready),
      .req_valid_o         (req_valid_o),
      .req_o               (fetch_req),
      .flush_valid_o       (flush_valid_o),
      .flush_idx_o         (flush_idx_o),
      .redirect_ready_o    (redirect_ready_o),
      .commit_ready_o      (commit_ready_o),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pready_o        (apb_pready_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .probe_valid_o       (probe_valid_o),
      .probe_o             (probe_vline_o),
      .miss_ready_o        (miss_ready_o),
      .l2_req_valid_o      (l2_req_valid_o),
      .l2_req_o            (l2_req),
      .fill_ready_o        (fill_ready_o),
      .refill_valid_o      (refill_valid_o),
      .refill_o            (refill),
      .inval_ready_o       (inval_ready_o)
  );
`else
  assign req_valid_o      = rtl_req_valid;
  assign fetch_req        = rtl_req;
  assign flush_valid_o    = rtl_flush_valid;
  assign flush_idx_o      = rtl_flush_idx;
  assign redirect_ready_o = rtl_redirect_ready;
  assign commit_ready_o   = rtl_commit_ready;
  assign apb_prdata_o     = rtl_apb_prdata;
  assign apb_pready_o     = rtl_apb_pready;
  assign apb_pslverr_o    = rtl_apb_pslverr;
  assign probe_valid_o    = rtl_probe_valid;
  assign probe_vline_o    = rtl_probe;
  assign miss_ready_o     = rtl_miss_ready;
  assign l2_req_valid_o   = rtl_l2_req_valid;
  assign l2_req           = rtl_l2_req;
  assign fill_ready_o     = rtl_fill_ready;
  assign refill_valid_o   = rtl_refill_valid;
  assign refill           = rtl_refill;
  assign inval_ready_o    = rtl_inval_ready;
`endif

  // Unpack the fetch request
  assign req_idx_o                  = fetch_req.idx;
  assign req_start_pc_o             = fetch_req.start_pc;
  assign req_end_offset_o           = fetch_req.end_offset;
  assign req_taken_o                = fetch_req.taken;
  assign req_kind_o                 = fetch_req.kind;
  assign req_rvc_o                  = fetch_req.rvc;
  assign req_next_pc_o              = fetch_req.next_pc;

  // Unpack the L2 request and the refill
  assign l2_req_pline_o             = l2_req.pline;
  assign l2_req_id_o                = l2_req.id;
  assign l2_req_prefetch_o          = l2_req.prefetch;
  assign refill_pline_o             = refill.pline;
  assign refill_beat_o              = refill.beat;
  assign refill_data_o              = refill.data;
  assign refill_last_o              = refill.last;
  assign refill_error_o             = refill.error;
  assign refill_demand_o            = refill.demand;

  // Unpack the observation points
  assign trace                      = u_dut.trace;
  assign final_pred                 = trace.s3_final;

  assign trace_s0_fire_o            = trace.s0_fire;
  assign trace_s0_idx_o             = trace.s0_idx;
  assign trace_s2_override_o        = trace.s2_override;
  assign trace_s3_valid_o           = trace.s3_valid;
  assign trace_s3_idx_o             = trace.s3_idx;
  assign trace_s3_start_pc_o        = final_pred.start_pc;
  assign trace_s3_next_pc_o         = final_pred.pred.next_pc;
  assign trace_s3_end_offset_o      = final_pred.pred.end_offset;
  assign trace_s3_taken_o           = final_pred.pred.taken;
  assign trace_s3_kind_o            = final_pred.pred.kind;
  assign trace_s3_rvc_o             = final_pred.pred.rvc;
  assign trace_s3_hist_count_o      = final_pred.pred.hist.count;
  assign trace_s3_hist_bits_o       = final_pred.pred.hist.bits;
  assign trace_s3_slot0_valid_o     = final_pred.slot_valid[0];
  assign trace_s3_slot0_offset_o    = final_pred.slot_offset[0];
  assign trace_s3_slot0_kind_o      = final_pred.slot_kind[0];
  assign trace_s3_slot0_taken_o     = final_pred.slot_taken[0];
  assign trace_s3_slot1_valid_o     = final_pred.slot_valid[1];
  assign trace_s3_slot1_offset_o    = final_pred.slot_offset[1];
  assign trace_s3_slot1_kind_o      = final_pred.slot_kind[1];
  assign trace_s3_slot1_taken_o     = final_pred.slot_taken[1];
  assign trace_u2_valid_o           = trace.u2_valid;
  assign trace_u2_idx_o             = trace.u2_idx;
  assign trace_u3_valid_o           = trace.u3_valid;
  assign trace_u3_idx_o             = trace.u3_idx;
  assign trace_sweep_busy_o         = trace.sweep_busy;
  assign trace_err_redirect_valid_o = trace.err.redirect.valid;
  assign trace_err_redirect_idx_o   = trace.err.redirect.idx;
  assign trace_err_commit_valid_o   = trace.err.commit.valid;
  assign trace_err_commit_idx_o     = trace.err.commit.idx;
  assign trace_s3_folds_o           = trace.s3_obs.folds;
  assign trace_s3_itp_folds_o       = trace.s3_obs.itp_folds;
  assign trace_s3_path_o            = trace.s3_obs.path;
  assign trace_s3_ras_valid_o       = trace.s3_obs.ras_valid;
  assign trace_s3_ras_top_o         = trace.s3_obs.ras_top;
  assign trace_s3_loop_used_o       = trace.s3_obs.loop_used;
  assign trace_events_o             = trace.events;
  assign trace_ras_top_o            = trace.ras_top;
  assign trace_ras_count_o          = trace.ras_count;
  assign trace_pf_probe_idx_o       = trace.pf_probe_idx;
  assign trace_release_valid_o      = trace.ftq_release.valid;
  assign trace_release_first_o      = trace.ftq_release.first;
  assign trace_release_count_o      = trace.ftq_release.count;
  assign trace_fetch_ptr_o          = trace.scan_ptrs.fetch_ptr;
  assign trace_final_ptr_o          = trace.scan_ptrs.final_ptr;

endmodule
