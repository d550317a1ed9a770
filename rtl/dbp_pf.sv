// Instruction prefetch scan

module dbp_pf
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic reg_pf_en_i,

    // Queue pointers and the scan read port
    input  ftq_scan_ptrs_t  ftq_pf_ptrs_i,
    output ftq_idx_t        pf_ftq_rd_idx_o,
    output logic            pf_ftq_scan_load_o,
    input  ftq_scan_entry_t ftq_pf_rd_entry_i,

    // Probe port
    output logic       bpu_ic_probe_valid_o,
    input  logic       ic_bpu_probe_ready_i,
    output vline_t     bpu_ic_probe_o,
    input  logic       ic_bpu_probe_rsp_valid_i,
    input  probe_rsp_t ic_bpu_probe_rsp_i,

    // Miss queue
    output pf_line_t                        pf_mq_line_o,
    output logic     [ProbeFlightWidth-1:0] pf_mq_inflight_o,
    output logic                            pf_mq_due_o,
    input  logic                            mq_pf_room_i,
    input  logic                            mq_pf_inval_i,

    // Events and the testbench
    output pf_events_t pf_reg_events_o,
    output ftq_idx_t   pf_trace_probe_idx_o
);

  localparam int unsigned FilterIdxWidth = $clog2(PfFilterDepth);
  localparam ftq_ptr_t MaxWindow = ftq_ptr_t'(FtqDepth);

  typedef logic [FilterIdxWidth-1:0] filter_idx_t;
  typedef logic [ProbeFlightWidth-1:0] flight_count_t;

  // Scan window
  ftq_ptr_t fetch_ptr;
  ftq_ptr_t final_ptr;
  ftq_ptr_t window_len;
  logic final_behind;
  ftq_ptr_t scan_end;
  ftq_ptr_t scan_len;

  // Prefetch pointer
  ftq_ptr_t scan_ptr_q;
  ftq_ptr_t scan_ptr_d;
  logic scan_ptr_en;
  ftq_ptr_t scan_ptr_dist;
  logic scan_ptr_behind;
  logic scan_ptr_past;
  ftq_ptr_t scan_ptr_clamped;
  logic scan_ptr_in_window;
  logic load;

  // Scan register
  logic entry_valid_q;
  logic entry_valid_d;
  ftq_ptr_t entry_ptr_q;
  logic entry_fresh_q;
  logic first_done_q;
  logic first_done_d;
  logic entry_en;
  ftq_ptr_t entry_dist;
  logic entry_live;
  vline_t read_line;
  logic read_next_line;
  vline_t first_line_q;
  vline_t second_line_q;
  logic next_line_q;
  logic next_line;
  vline_t scan_line;
  logic line_done;
  logic entry_finish;

  // Recent-line filter
  vline_t filter_line_q[PfFilterDepth];
  logic [PfFilterDepth-1:0] filter_valid_q;
  logic [PfFilterDepth-1:0] filter_hit;
  filter_idx_t filter_head_q;
  logic filter_en;
  logic filter_hit_any;

  // Probes in flight
  logic probe_valid;
  logic probe_fire;
  logic flight_first_q;
  logic flight_second_q;
  ftq_idx_t flight_first_idx_q;
  ftq_idx_t flight_second_idx_q;
  flight_count_t inflight_q;
  logic rsp_valid;

  // Scan window

  // Clamp the window end to the fetch pointer while fetch runs ahead of the
  // final pointer. That happens when fetch takes blocks still in s1 or s2.
  assign fetch_ptr = ftq_pf_ptrs_i.fetch_ptr;
  assign final_ptr = ftq_pf_ptrs_i.final_ptr;
  assign window_len = final_ptr - fetch_ptr;
  assign final_behind = window_len > MaxWindow;
  assign scan_end = final_behind ? fetch_ptr : final_ptr;
  assign scan_len = final_behind ? '0 : window_len;

  // Prefetch pointer

  // A pointer exactly a queue's depth ahead of fetch sits at the end of a
  // full window, so only a larger distance means that fetch passed it
  assign scan_ptr_dist = scan_ptr_q - fetch_ptr;
  assign scan_ptr_behind = scan_ptr_dist > MaxWindow;
  assign scan_ptr_past = ~scan_ptr_behind & (scan_ptr_dist > scan_len);

  always_comb begin
    scan_ptr_clamped = scan_ptr_q;
    if (scan_ptr_behind) begin
      scan_ptr_clamped = fetch_ptr;
    end else if (scan_ptr_past) begin
      scan_ptr_clamped = scan_end;
    end
  end

  assign scan_ptr_in_window = scan_ptr_behind ? (scan_len != '0) : (scan_ptr_dist < scan_len);

  // Load the entry at the pointer when the scan register is free or finishing
  assign load = reg_pf_en_i & scan_ptr_in_window & (~entry_live | entry_finish);

  assign scan_ptr_d = scan_ptr_clamped + ftq_ptr_t'(load);
  assign scan_ptr_en = load | scan_ptr_behind | scan_ptr_past;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_ptr_q <= '0;
    end else if (scan_ptr_en) begin
      scan_ptr_q <= scan_ptr_d;
    end
  end

  // The queue registers the entry named here on a load, so the scan register
  // sees it in its first cycle
  assign pf_ftq_rd_idx_o = ftq_idx_t'(scan_ptr_clamped);
  assign pf_ftq_scan_load_o = load;

  // Scan register

  assign entry_dist = entry_ptr_q - fetch_ptr;
  assign entry_live = entry_valid_q & (entry_dist < scan_len);

  // Take the lines from the read port in the first cycle, then from the copy
  assign read_line = ftq_pf_rd_entry_i.start_pc[PcWidth-1:LineOffsetWidth];
  assign read_next_line = ftq_pf_rd_entry_i.taken & ftq_pf_rd_entry_i.end_wide
                        & (ftq_pf_rd_entry_i.end_offset == offset_t'(LastOffset))
                        & ftq_pf_rd_entry_i.start_pc[OffsetWidth];

  assign next_line = entry_fresh_q ? read_next_line : next_line_q;

  always_comb begin
    scan_line = first_line_q;
    if (entry_fresh_q) begin
      scan_line = read_line;
    end else if (first_done_q) begin
      scan_line = second_line_q;
    end
  end

  // Copy the lines in the first cycle. The next line is added here to keep
  // the increment off the probe path.
  always_ff @(posedge clk_i) begin
    if (entry_fresh_q) begin
      first_line_q  <= read_line;
      second_line_q <= read_line + vline_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_line_q <= 1'b0;
    end else if (entry_fresh_q) begin
      next_line_q <= read_next_line;
    end
  end

  // Finish a line that is probed or found in the filter
  assign line_done = reg_pf_en_i & entry_live & (filter_hit_any | probe_fire);
  assign entry_finish = line_done & (first_done_q | ~next_line);

  always_comb begin
    entry_valid_d = entry_live & ~entry_finish;
    first_done_d  = first_done_q | line_done;
    if (load) begin
      entry_valid_d = 1'b1;
      first_done_d  = 1'b0;
    end
  end

  assign entry_en = load | line_done | (entry_valid_q & ~entry_live);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      first_done_q  <= 1'b0;
    end else if (entry_en) begin
      entry_valid_q <= entry_valid_d;
      first_done_q  <= first_done_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_ptr_q <= '0;
    end else if (load) begin
      entry_ptr_q <= scan_ptr_clamped;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_fresh_q <= 1'b0;
    end else begin
      entry_fresh_q <= load;
    end
  end

  // Recent-line filter

  always_comb begin
    for (int unsigned slot = 0; slot < PfFilterDepth; slot++) begin
      filter_hit[slot] = filter_valid_q[slot] & (filter_line_q[slot] == scan_line);
    end
  end

  assign filter_hit_any = |filter_hit;

  // Clear the filter after an invalidation, which wins over a probe of the
  // same cycle because that probe read the tags before they were cleared
  assign filter_en = probe_fire | mq_pf_inval_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= '0;
      filter_head_q  <= '0;
    end else if (filter_en) begin
      if (mq_pf_inval_i) begin
        filter_valid_q <= '0;
        filter_head_q  <= '0;
      end else begin
        filter_valid_q[filter_head_q] <= 1'b1;
        filter_head_q                 <= filter_head_q + filter_idx_t'(1);
      end
    end
  end

  for (genvar slot = 0; slot < PfFilterDepth; slot++) begin : g_filter
    always_ff @(posedge clk_i) begin
      if (probe_fire && filter_head_q == filter_idx_t'(slot)) begin
        filter_line_q[slot] <= scan_line;
      end
    end
  end

  // Probe request

  assign probe_valid = reg_pf_en_i & entry_live & ~filter_hit_any & mq_pf_room_i;
  assign probe_fire = probe_valid & ic_bpu_probe_ready_i;

  assign bpu_ic_probe_valid_o = probe_valid;
  assign bpu_ic_probe_o = scan_line;
  assign pf_trace_probe_idx_o = ftq_idx_t'(entry_ptr_q);

  // Probes in flight

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_first_q  <= 1'b0;
      flight_second_q <= 1'b0;
      inflight_q      <= '0;
    end else begin
      flight_first_q  <= probe_fire;
      flight_second_q <= flight_first_q;
      inflight_q      <= flight_count_t'(probe_fire) + flight_count_t'(flight_first_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_first_idx_q <= '0;
    end else if (probe_fire) begin
      flight_first_idx_q <= ftq_idx_t'(entry_ptr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_second_idx_q <= '0;
    end else if (flight_first_q) begin
      flight_second_idx_q <= flight_first_idx_q;
    end
  end

  assign pf_mq_inflight_o = inflight_q;
  assign pf_mq_due_o = flight_second_q;

  // Probe response

  // Take a response only in the cycle one is due, so a stray one never
  // reaches the miss queue past its budget
  assign rsp_valid = ic_bpu_probe_rsp_valid_i & flight_second_q;

  assign pf_mq_line_o.valid = rsp_valid & (ic_bpu_probe_rsp_i.outcome == ProbeMissing);
  assign pf_mq_line_o.idx = flight_second_idx_q;
  assign pf_mq_line_o.pline = ic_bpu_probe_rsp_i.pline;

  // Events

  assign pf_reg_events_o.probe = probe_fire;
  assign pf_reg_events_o.present = rsp_valid & (ic_bpu_probe_rsp_i.outcome == ProbePresent);
  assign pf_reg_events_o.no_xlate = rsp_valid & (ic_bpu_probe_rsp_i.outcome == ProbeNoXlate);

endmodule
