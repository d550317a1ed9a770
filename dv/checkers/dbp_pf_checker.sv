// Prefetch scan checker

module dbp_pf_checker
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic reg_pf_en_i,

    // Ports of the scan
    input ftq_scan_ptrs_t                         ftq_pf_ptrs_i,
    input ftq_idx_t                               pf_ftq_rd_idx_o,
    input logic                                   pf_ftq_scan_load_o,
    input ftq_scan_entry_t                        ftq_pf_rd_entry_i,
    input logic                                   bpu_ic_probe_valid_o,
    input logic                                   ic_bpu_probe_ready_i,
    input vline_t                                 bpu_ic_probe_o,
    input logic                                   ic_bpu_probe_rsp_valid_i,
    input probe_rsp_t                             ic_bpu_probe_rsp_i,
    input pf_line_t                               pf_mq_line_o,
    input logic            [ProbeFlightWidth-1:0] pf_mq_inflight_o,
    input logic                                   pf_mq_due_o,
    input logic                                   mq_pf_room_i,
    input logic                                   mq_pf_inval_i,
    input pf_events_t                             pf_reg_events_o,
    input ftq_idx_t                               pf_trace_probe_idx_o,

    // Prefetch pointer after its clamps
    input ftq_ptr_t scan_ptr_clamped
);

  localparam ftq_ptr_t MaxWindow = ftq_ptr_t'(FtqDepth);
  localparam int unsigned RecentWidth = $clog2(PfFilterDepth);

  typedef logic [RecentWidth-1:0] recent_idx_t;
  typedef logic [ProbeFlightWidth-1:0] flight_count_t;

  // Lines of one entry as the read port returned them
  typedef struct packed {
    vline_t line;
    logic   two_lines;
  } entry_lines_t;

  ftq_ptr_t window_len;
  ftq_ptr_t live_len;
  ftq_idx_t probe_age;
  ftq_ptr_t ptr_dist;
  ftq_ptr_t window_end;
  logic probe_fire;

  logic step_load_q;
  ftq_ptr_t step_ptr_q;
  ftq_ptr_t step_dist;
  ftq_ptr_t step_expect;

  logic read_valid_q;
  ftq_idx_t read_idx_q;
  entry_lines_t lines_q[FtqDepth];
  entry_lines_t probe_lines;
  logic line_is_first;
  logic line_is_second;

  vline_t recent_line_q[PfFilterDepth];
  logic [PfFilterDepth-1:0] recent_valid_q;
  recent_idx_t recent_next_q;
  logic recent_hit;

  logic accepted_1_q;
  logic accepted_2_q;
  ftq_idx_t accepted_idx_1_q;
  ftq_idx_t accepted_idx_2_q;
  logic rsp_missing;
  logic rsp_present;
  logic rsp_no_xlate;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Live entries that fetch has not requested, none while fetch runs ahead
  assign window_len = ftq_pf_ptrs_i.final_ptr - ftq_pf_ptrs_i.fetch_ptr;
  assign live_len   = (window_len > MaxWindow) ? '0 : window_len;
  assign window_end = (window_len > MaxWindow) ? ftq_pf_ptrs_i.fetch_ptr : ftq_pf_ptrs_i.final_ptr;
  assign probe_age  = pf_trace_probe_idx_o - ftq_idx_t'(ftq_pf_ptrs_i.fetch_ptr);
  assign ptr_dist   = scan_ptr_clamped - ftq_pf_ptrs_i.fetch_ptr;
  assign probe_fire = bpu_ic_probe_valid_o & ic_bpu_probe_ready_i;

  // Record the lines of every entry that the scan loads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pf_ftq_scan_load_o;
    end
  end

  always_ff @(posedge clk_i) begin
    read_idx_q <= pf_ftq_rd_idx_o;
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      lines_q[read_idx_q].line <= ftq_pf_rd_entry_i.start_pc[PcWidth-1:LineOffsetWidth];
      lines_q[read_idx_q].two_lines <= ftq_pf_rd_entry_i.taken && ftq_pf_rd_entry_i.end_wide
          && ftq_pf_rd_entry_i.end_offset == offset_t'(LastOffset)
          && ftq_pf_rd_entry_i.start_pc[OffsetWidth];
    end
  end

  // The entry read in the previous cycle is not in the table yet
  always_comb begin
    probe_lines = lines_q[pf_trace_probe_idx_o];
    if (read_valid_q && read_idx_q == pf_trace_probe_idx_o) begin
      probe_lines.line = ftq_pf_rd_entry_i.start_pc[PcWidth-1:LineOffsetWidth];
      probe_lines.two_lines = ftq_pf_rd_entry_i.taken && ftq_pf_rd_entry_i.end_wide
          && ftq_pf_rd_entry_i.end_offset == offset_t'(LastOffset)
          && ftq_pf_rd_entry_i.start_pc[OffsetWidth];
    end
  end

  assign line_is_first = bpu_ic_probe_o == probe_lines.line;
  assign line_is_second = probe_lines.two_lines && bpu_ic_probe_o == probe_lines.line + vline_t'(1);

  // Step the pointer by the load of the previous cycle, then clamp it to the
  // fetch pointer or the window's end as the scan must. A redirect or an
  // override shows here only as a clamp, because it moves the fetch or the
  // final pointer. With PF_EN clear there is no load, so only the clamps act.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_load_q <= 1'b0;
      step_ptr_q  <= '0;
    end else begin
      step_load_q <= pf_ftq_scan_load_o;
      step_ptr_q  <= scan_ptr_clamped + ftq_ptr_t'(pf_ftq_scan_load_o);
    end
  end

  assign step_dist = step_ptr_q - ftq_pf_ptrs_i.fetch_ptr;

  always_comb begin
    step_expect = step_ptr_q;
    if (step_dist > MaxWindow) begin
      step_expect = ftq_pf_ptrs_i.fetch_ptr;
    end else if (step_dist > live_len) begin
      step_expect = window_end;
    end
  end

  // Lines of the last accepted probes, forgotten at an invalidation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_next_q  <= '0;
    end else if (mq_pf_inval_i) begin
      recent_valid_q <= '0;
      recent_next_q  <= '0;
    end else if (probe_fire) begin
      recent_valid_q[recent_next_q] <= 1'b1;
      recent_next_q <= recent_next_q + recent_idx_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_fire) begin
      recent_line_q[recent_next_q] <= bpu_ic_probe_o;
    end
  end

  always_comb begin
    recent_hit = 1'b0;
    for (int unsigned slot = 0; slot < PfFilterDepth; slot++) begin
      recent_hit |= recent_valid_q[slot] && recent_line_q[slot] == bpu_ic_probe_o;
    end
  end

  // Accepted probes of the last two cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_1_q <= 1'b0;
      accepted_2_q <= 1'b0;
      accepted_idx_1_q <= '0;
      accepted_idx_2_q <= '0;
    end else begin
      accepted_1_q <= probe_fire;
      accepted_2_q <= accepted_1_q;
      accepted_idx_1_q <= pf_trace_probe_idx_o;
      accepted_idx_2_q <= accepted_idx_1_q;
    end
  end

  assign rsp_missing  = ic_bpu_probe_rsp_valid_i && ic_bpu_probe_rsp_i.outcome == ProbeMissing;
  assign rsp_present  = ic_bpu_probe_rsp_valid_i && ic_bpu_probe_rsp_i.outcome == ProbePresent;
  assign rsp_no_xlate = ic_bpu_probe_rsp_valid_i && ic_bpu_probe_rsp_i.outcome == ProbeNoXlate;

  // verilog_format: off

  // Reset

  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet: assert property (disable iff (1'b0) !rst_ni |-> !bpu_ic_probe_valid_o);
  /* verilator lint_on SYNCASYNCNET */

  // Probe request

  a_probe_enabled: assert property (bpu_ic_probe_valid_o |-> reg_pf_en_i && mq_pf_room_i);

  a_probe_window: assert property (
    bpu_ic_probe_valid_o |-> ftq_ptr_t'(probe_age) < live_len);

  a_probe_line: assert property (bpu_ic_probe_valid_o |-> line_is_first || line_is_second);

  a_probe_filtered: assert property (bpu_ic_probe_valid_o |-> !recent_hit);

  a_probe_known: assert property (!$isunknown(bpu_ic_probe_valid_o));

  a_probe_payload_known: assert property (
    bpu_ic_probe_valid_o |-> !$isunknown({bpu_ic_probe_o, pf_trace_probe_idx_o}));

  // Prefetch pointer

  a_ptr_window: assert property (ptr_dist <= live_len);

  a_load_window: assert property (pf_ftq_scan_load_o |-> reg_pf_en_i && ptr_dist < live_len);

  a_ptr_step: assert property (step_load_q |-> scan_ptr_clamped == step_expect)
    else $error("prefetch pointer %0d after a load, expected %0d", scan_ptr_clamped, step_expect);

  a_ptr_hold: assert property (!step_load_q |-> scan_ptr_clamped == step_expect)
    else $error("prefetch pointer %0d without a load, expected %0d", scan_ptr_clamped,
                step_expect);

  // Probes in flight and their responses

  a_inflight: assert property (
    pf_mq_inflight_o == flight_count_t'(accepted_1_q) + flight_count_t'(accepted_2_q)
    && pf_mq_due_o == accepted_2_q);

  a_rsp_latency: assert property (ic_bpu_probe_rsp_valid_i == accepted_2_q)
    else $error("probe response not exactly %0d cycles after its probe", ProbeLatency);

  a_rsp_outcome: assert property (
    ic_bpu_probe_rsp_valid_i |-> ic_bpu_probe_rsp_i.outcome inside {ProbePresent, ProbeMissing,
                                                                    ProbeNoXlate});

  a_line_valid: assert property (pf_mq_line_o.valid == (rsp_missing && pf_mq_due_o));

  a_line_payload: assert property (
    pf_mq_line_o.valid
    |-> pf_mq_line_o.idx == accepted_idx_2_q && pf_mq_line_o.pline == ic_bpu_probe_rsp_i.pline);

  // Events

  a_event_probe: assert property (pf_reg_events_o.probe == probe_fire);

  a_event_present: assert property (pf_reg_events_o.present == (rsp_present && pf_mq_due_o));

  a_event_no_xlate: assert property (pf_reg_events_o.no_xlate == (rsp_no_xlate && pf_mq_due_o));

  // Cases the tests must reach

  c_second_line: cover property (bpu_ic_probe_valid_o && !line_is_first && line_is_second);

  c_probe_full_window: cover property (probe_fire && live_len == MaxWindow);

  c_probe_waits: cover property (bpu_ic_probe_valid_o && !ic_bpu_probe_ready_i);

  c_back_to_back: cover property (probe_fire ##1 probe_fire ##1 probe_fire);

  c_load_clamped: cover property (step_load_q && step_expect != step_ptr_q);

  c_missing: cover property (pf_mq_line_o.valid);

  c_no_xlate: cover property (pf_reg_events_o.no_xlate);

  c_inval_in_flight: cover property (mq_pf_inval_i && pf_mq_inflight_o != '0);

  // verilog_format: on

endmodule

bind dbp_pf dbp_pf_checker u_pf_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .reg_pf_en_i             (reg_pf_en_i),
    .ftq_pf_ptrs_i           (ftq_pf_ptrs_i),
    .pf_ftq_rd_idx_o         (pf_ftq_rd_idx_o),
    .pf_ftq_scan_load_o      (pf_ftq_scan_load_o),
    .ftq_pf_rd_entry_i       (ftq_pf_rd_entry_i),
    .bpu_ic_probe_valid_o    (bpu_ic_probe_valid_o),
    .ic_bpu_probe_ready_i    (ic_bpu_probe_ready_i),
    .bpu_ic_probe_o          (bpu_ic_probe_o),
    .ic_bpu_probe_rsp_valid_i(ic_bpu_probe_rsp_valid_i),
    .ic_bpu_probe_rsp_i      (ic_bpu_probe_rsp_i),
    .pf_mq_line_o            (pf_mq_line_o),
    .pf_mq_inflight_o        (pf_mq_inflight_o),
    .pf_mq_due_o             (pf_mq_due_o),
    .mq_pf_room_i            (mq_pf_room_i),
    .mq_pf_inval_i           (mq_pf_inval_i),
    .pf_reg_events_o         (pf_reg_events_o),
    .pf_trace_probe_idx_o    (pf_trace_probe_idx_o),
    .scan_ptr_clamped        (scan_ptr_clamped)
);
