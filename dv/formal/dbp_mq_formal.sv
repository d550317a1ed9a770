// Miss queue proof harness

module dbp_mq_formal
  import dbp_pkg::*;
#(
    parameter  int unsigned Entries   = 4,
    parameter  int unsigned LineWidth = 2,
    localparam int unsigned IdWidth   = $clog2(Entries),
    localparam int unsigned Lines     = 1 << LineWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         miss_valid_i,
    input logic         [LineWidth-1:0] miss_line_i,
    input logic                         probe_accept_i,
    input logic                         probe_missing_i,
    input ftq_idx_t                     probe_idx_i,
    input logic         [LineWidth-1:0] probe_line_i,
    input ftq_release_t                 release_i,
    input logic                         req_ready_i,
    input logic                         fill_valid_i,
    input mq_id_t                       fill_id_i,
    input logic                         fill_last_i,
    input logic                         fill_error_i,
    input logic                         refill_ready_i,
    input logic                         inval_valid_i
);

  typedef logic [Entries-1:0] mask_t;
  typedef logic [IdWidth-1:0] id_t;
  typedef logic [LineWidth-1:0] line_t;

  // Probe pipeline of the scan
  typedef struct packed {
    logic     valid;
    logic     missing;
    ftq_idx_t idx;
    line_t    line;
  } probe_t;

  probe_t probe_first_q;
  probe_t probe_due_q;
  pf_line_t pf_line;
  logic [1:0] inflight;

  // Queue ports
  logic miss_ready;
  logic room;
  logic inval_scan;
  logic req_valid;
  l2_req_t req;
  logic fill_ready;
  l2_fill_t fill;
  logic refill_valid;
  refill_t refill;
  logic inval_ready;
  mq_events_t events;
  fill_err_t err;

  assign inflight = 2'(probe_first_q.valid) + 2'(probe_due_q.valid);
  assign pf_line = '{
          valid: probe_due_q.valid && probe_due_q.missing,
          idx: probe_due_q.idx,
          pline: pline_t'(probe_due_q.line)
      };
  assign fill = '{id: fill_id_i, data: '0, last: fill_last_i, error: fill_error_i};

  dbp_mq #(
      .Entries  (Entries),
      .LineWidth(LineWidth),
      .DataWidth(1)
  ) u_mq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ic_bpu_miss_valid_i  (miss_valid_i),
      .bpu_ic_miss_ready_o  (miss_ready),
      .ic_bpu_miss_i        (pline_t'(miss_line_i)),
      .pf_mq_line_i         (pf_line),
      .pf_mq_inflight_i     (inflight),
      .pf_mq_due_i          (probe_due_q.valid),
      .mq_pf_room_o         (room),
      .mq_pf_inval_o        (inval_scan),
      .ftq_mq_release_i     (release_i),
      .bpu_l2_req_valid_o   (req_valid),
      .l2_bpu_req_ready_i   (req_ready_i),
      .bpu_l2_req_o         (req),
      .l2_bpu_fill_valid_i  (fill_valid_i),
      .bpu_l2_fill_ready_o  (fill_ready),
      .l2_bpu_fill_i        (fill),
      .bpu_ic_refill_valid_o(refill_valid),
      .ic_bpu_refill_ready_i(refill_ready_i),
      .bpu_ic_refill_o      (refill),
      .ic_bpu_inval_valid_i (inval_valid_i),
      .bpu_ic_inval_ready_o (inval_ready),
      .mq_reg_events_o      (events),
      .mq_reg_err_o         (err)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Scan: a probe is taken only with room, and answered two cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_first_q <= '0;
      probe_due_q   <= '0;
    end else begin
      probe_first_q <= '{
          valid: probe_accept_i,
          missing: probe_missing_i,
          idx: probe_idx_i,
          line: probe_line_i
      };
      probe_due_q <= probe_first_q;
    end
  end

  // Cache: demand misses outstanding by line
  logic miss_fire;
  logic refill_fire;
  logic inval_fire;
  logic [Lines-1:0] outstanding_q;
  line_t refill_line;

  assign miss_fire   = miss_valid_i && miss_ready;
  assign refill_fire = refill_valid && refill_ready_i;
  assign inval_fire  = inval_valid_i && inval_ready;
  assign refill_line = line_t'(refill.pline);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (refill_fire && refill.last && refill.demand) begin
        outstanding_q[refill_line] <= 1'b0;
      end
      if (miss_fire) begin
        outstanding_q[miss_line_i] <= 1'b1;
      end
    end
  end

  // Environment

  m_reset_first :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  m_probe_room :
  assume property (@(posedge clk_i) !probe_accept_i || room);

  m_release_count :
  assume property (@(posedge clk_i)
      !release_i.valid || (release_i.count != '0 && release_i.count < ftq_ptr_t'(FtqDepth)));

  // One demand miss per line, and none for the line whose last beat the cache takes
  m_miss_once :
  assume property (@(posedge clk_i) !miss_valid_i || !outstanding_q[miss_line_i]);

  m_miss_installing :
  assume property (@(posedge clk_i)
      !(miss_valid_i && refill_fire && refill.last && refill_line == miss_line_i));

  m_inval_held :
  assume property (@(posedge clk_i) first_q || !$past(
      rst_ni
  ) || !rst_ni || !$past(
      inval_valid_i && !inval_ready
  ) || inval_valid_i);

  // Design state
  mask_t busy;
  mask_t in_flight;
  mask_t write_target;
  mask_t demand_effective;
  mask_t last_out;
  id_t   head;

  assign busy = u_mq.wait_mask | u_mq.issued_mask | u_mq.fill1_mask | u_mq.filled_mask;
  assign in_flight = u_mq.issued_mask | u_mq.fill1_mask | u_mq.filled_mask;
  assign head = u_mq.skid_head_id;

  always_comb begin
    write_target = '0;
    if (u_mq.write_w_q.merge) begin
      write_target[u_mq.write_w_q.entry] = 1'b1;
    end
    last_out = '0;
    if (refill_fire && refill.last) begin
      last_out[head] = 1'b1;
    end
  end

  assign demand_effective = u_mq.demand_mask | write_target;

  // Entries in flight at an invalidation, until their next request is loaded
  mask_t old_q;
  mask_t answer_due_q;
  mask_t answered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q        <= '0;
      answer_due_q <= '0;
      answered_q   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (inval_fire && in_flight[entry]) begin
          old_q[entry] <= 1'b1;
        end else if (u_mq.issue_load && u_mq.issue_entry == id_t'(entry)) begin
          old_q[entry] <= 1'b0;
        end
      end
      answer_due_q <= demand_effective & busy;
      answered_q   <= last_out & {Entries{refill.demand}};
    end
  end

  // No two live entries that are neither stale nor retiring hold one line
  for (genvar first = 0; first < Entries; first++) begin : g_line
    a_write_line_unique :
    assert property (@(posedge clk_i)
        !rst_ni || !(u_mq.write_w_q.open && busy[first] && !u_mq.stale_mask[first]
                     && u_mq.line_table[first] == u_mq.write_w_q.pline));

    for (genvar second = first + 1; second < Entries; second++) begin : g_pair
      a_line_unique :
      assert property (@(posedge clk_i)
          !rst_ni || !(busy[first] && busy[second] && !u_mq.stale_mask[first]
                       && !u_mq.stale_mask[second]
                       && u_mq.line_table[first] == u_mq.line_table[second]));
    end
  end

  // A demand entry leaves only through its demand refill
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    a_demand_answered :
    assert property (@(posedge clk_i)
        !rst_ni || first_q || !answer_due_q[entry]
        || !(u_mq.free_mask[entry] || u_mq.retiring_mask[entry]) || answered_q[entry]);

    l_old_stale :
    assert property (@(posedge clk_i)
        !rst_ni || !old_q[entry] || !in_flight[entry] || u_mq.stale_mask[entry]);

    l_wait_fresh :
    assert property (@(posedge clk_i) !rst_ni || !u_mq.wait_mask[entry] || !u_mq.stale_mask[entry]);

    l_outstanding :
    assert property (@(posedge clk_i)
        !rst_ni || !(busy[entry] && u_mq.demand_mask[entry])
        || outstanding_q[line_t'(u_mq.line_table[entry])]);
  end

  a_merge_live :
  assert property (@(posedge clk_i) !rst_ni || !u_mq.write_w_q.merge || busy[u_mq.write_w_q.entry]);

  // A beat of a line read before an invalidation never reaches the cache
  a_stale_hidden :
  assert property (@(posedge clk_i) !rst_ni || !refill_valid || !old_q[head]);

  a_open_finds_entry :
  assert property (@(posedge clk_i) !rst_ni || !u_mq.open_c || (u_mq.free_pick_c != '0));

  // Induction lemmas
  typedef logic [IdWidth:0] count_t;
  typedef logic signed [IdWidth+2:0] spare_t;

  spare_t budget;

  assign budget = spare_t'(u_mq.free_count_q) - spare_t'(u_mq.write_w_q.open) - spare_t'(inflight);

  l_free_count :
  assert property (@(posedge clk_i) !rst_ni || u_mq.free_count_q == count_t'($countones(
      u_mq.free_mask
  )));

  l_budget :
  assert property (@(posedge clk_i) !rst_ni || budget >= 0);

  l_write_open_free :
  assert property (@(posedge clk_i)
      !rst_ni || !u_mq.write_w_q.open || u_mq.free_mask[u_mq.write_w_q.entry]);

  l_write_outstanding :
  assert property (@(posedge clk_i)
      !rst_ni || !(u_mq.write_w_q.open || u_mq.write_w_q.merge) || !u_mq.write_w_q.demand
      || outstanding_q[line_t'(u_mq.write_w_q.pline)]);

  l_head_filling :
  assert property (@(posedge clk_i)
      !rst_ni || !u_mq.skid_head_valid || u_mq.fill1_mask[head] || u_mq.filled_mask[head]);

  l_skid_count :
  assert property (@(posedge clk_i) !rst_ni || u_mq.skid_count_q <= 2'(SkidDepth));

  // Skid buffer against the entries, with the two slots in order
  typedef struct packed {
    logic valid;
    id_t  id;
    logic beat;
    logic last;
  } slot_t;

  slot_t [1:0] slot;
  mask_t last_buffered;
  mask_t first_buffered;

  always_comb begin
    for (int unsigned position = 0; position < 2; position++) begin
      logic [0:0] index;
      index = u_mq.skid_rd_q + 1'(position);
      slot[position] = '{
          valid: 32'(u_mq.skid_count_q) > position,
          id: u_mq.skid_q[index].id,
          beat: u_mq.skid_q[index].beat,
          last: u_mq.skid_q[index].last
      };
    end
    last_buffered  = '0;
    first_buffered = '0;
    for (int unsigned position = 0; position < 2; position++) begin
      if (slot[position].valid && slot[position].beat) begin
        last_buffered[slot[position].id] = 1'b1;
      end
      if (slot[position].valid && !slot[position].beat) begin
        first_buffered[slot[position].id] = 1'b1;
      end
    end
  end

  logic head_slot_matches;

  assign head_slot_matches = !slot[0].valid || head == slot[0].id;

  l_head_slot :
  assert property (@(posedge clk_i)
      !rst_ni || (head_slot_matches && u_mq.skid_head_valid == slot[0].valid));

  for (genvar position = 0; position < 2; position++) begin : g_slot
    l_slot_entry :
    assert property (@(posedge clk_i)
        !rst_ni || !slot[position].valid || (slot[position].beat == slot[position].last
        && (slot[position].beat ? u_mq.filled_mask[slot[position].id]
            : (u_mq.fill1_mask[slot[position].id] || u_mq.filled_mask[slot[position].id]))));
  end

  l_skid_pointers :
  assert property (@(posedge clk_i)
      !rst_ni || u_mq.skid_wr_q == u_mq.skid_rd_q + 1'(u_mq.skid_count_q));

  l_slot_order :
  assert property (@(posedge clk_i)
      !rst_ni || !(slot[0].valid && slot[1].valid && slot[0].id == slot[1].id)
      || (!slot[0].beat && slot[1].beat));

  l_filled_buffered :
  assert property (@(posedge clk_i) !rst_ni || (u_mq.filled_mask & ~last_buffered) == '0);

  l_fill1_unbuffered :
  assert property (@(posedge clk_i) !rst_ni || (u_mq.fill1_mask & last_buffered) == '0);

  l_first_owner :
  assert property (@(posedge clk_i)
      !rst_ni || (first_buffered & ~(u_mq.fill1_mask | u_mq.filled_mask)) == '0);

  // Demand lines are unique, and a stale demand line has no fresh twin
  for (genvar first = 0; first < Entries; first++) begin : g_demand
    l_write_demand_unique :
    assert property (@(posedge clk_i)
        !rst_ni || !(u_mq.write_w_q.open && u_mq.write_w_q.demand && busy[first]
                     && u_mq.demand_mask[first]
                     && u_mq.line_table[first] == u_mq.write_w_q.pline));

    l_write_stale_twin :
    assert property (@(posedge clk_i)
        !rst_ni || !(u_mq.write_w_q.open && busy[first] && u_mq.stale_mask[first]
                     && demand_effective[first]
                     && u_mq.line_table[first] == u_mq.write_w_q.pline));

    for (genvar second = 0; second < Entries; second++) begin : g_other
      if (first != second) begin : g_pair
        l_demand_unique :
        assert property (@(posedge clk_i)
            !rst_ni || !(busy[first] && busy[second] && u_mq.demand_mask[first]
                         && u_mq.demand_mask[second]
                         && u_mq.line_table[first] == u_mq.line_table[second]));

        l_stale_twin :
        assert property (@(posedge clk_i)
            !rst_ni || !(busy[first] && busy[second] && u_mq.stale_mask[first]
                         && demand_effective[first] && !u_mq.stale_mask[second]
                         && u_mq.line_table[first] == u_mq.line_table[second]));
      end
    end
  end

  // Reachability
  c_stale_reissue :
  cover property (@(posedge clk_i)
      rst_ni && u_mq.skid_head_valid && u_mq.stale_mask[head] && u_mq.demand_mask[head]);

  c_late_merge :
  cover property (@(posedge clk_i) rst_ni && events.demand_late);

  c_all_busy :
  cover property (@(posedge clk_i) rst_ni && busy == '1);

endmodule
