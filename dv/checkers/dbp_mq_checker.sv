// Miss queue checker

module dbp_mq_checker
  import dbp_pkg::*;
#(
    parameter  int unsigned Entries = MqEntries,
    localparam int unsigned IdWidth = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the queue
    input logic                            ic_bpu_miss_valid_i,
    input logic                            bpu_ic_miss_ready_o,
    input pline_t                          ic_bpu_miss_i,
    input logic                            pf_line_valid_i,
    input logic     [ProbeFlightWidth-1:0] pf_mq_inflight_i,
    input logic                            pf_mq_due_i,
    input logic                            mq_pf_room_o,
    input logic                            mq_pf_inval_o,
    input logic                            bpu_l2_req_valid_o,
    input logic                            l2_bpu_req_ready_i,
    input l2_req_t                         bpu_l2_req_o,
    input logic                            l2_bpu_fill_valid_i,
    input logic                            bpu_l2_fill_ready_o,
    // The data of a beat is not part of any queue rule
    /* verilator lint_off UNUSEDSIGNAL */
    input l2_fill_t                        l2_bpu_fill_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            bpu_ic_refill_valid_o,
    input logic                            ic_bpu_refill_ready_i,
    input refill_t                         bpu_ic_refill_o,
    input logic                            ic_bpu_inval_valid_i,
    input logic                            bpu_ic_inval_ready_o,

    // Entries by state, and their lines and flags
    input logic   [Entries-1:0] free_i,
    input logic   [Entries-1:0] wait_i,
    input logic   [Entries-1:0] issued_i,
    input logic   [Entries-1:0] fill1_i,
    input logic   [Entries-1:0] filled_i,
    input logic   [Entries-1:0] retiring_i,
    input pline_t [Entries-1:0] line_i,
    input logic   [Entries-1:0] demand_i,
    input logic   [Entries-1:0] stale_i,
    input logic   [Entries-1:0] older_i   [Entries],

    // Compare, write and issue stages
    input logic                 compare_open_i,
    input logic   [Entries-1:0] compare_merge_hit_i,
    input logic   [Entries-1:0] compare_free_pick_i,
    input logic   [Entries-1:0] issue_pick_i,
    input logic                 write_open_i,
    input logic                 write_merge_i,
    input logic   [IdWidth-1:0] write_entry_i,
    input pline_t               write_line_i,
    input logic                 write_demand_i,

    // Skid buffer
    input logic [$clog2(SkidDepth+1)-1:0] skid_count_i,
    input logic                           skid_head_valid_i,
    input logic [            IdWidth-1:0] skid_head_id_i
);

  typedef logic [Entries-1:0] mask_t;

  localparam int RoomMin = 1 + MqDemandReserve;

  mask_t busy;
  mask_t open_demand;
  mask_t write_target;
  mask_t demand_effective;
  mask_t last_out;
  mask_t open_candidates;
  int budget;
  logic miss_fire;
  logic req_fire;
  logic fill_fire;
  logic refill_fire;
  logic inval_fire;
  logic first_out;
  logic miss_outstanding;

  assign miss_fire   = ic_bpu_miss_valid_i && bpu_ic_miss_ready_o;
  assign req_fire    = bpu_l2_req_valid_o && l2_bpu_req_ready_i;
  assign fill_fire   = l2_bpu_fill_valid_i && bpu_l2_fill_ready_o;
  assign refill_fire = bpu_ic_refill_valid_o && ic_bpu_refill_ready_i;
  assign inval_fire  = ic_bpu_inval_valid_i && bpu_ic_inval_ready_o;
  assign first_out   = bpu_ic_refill_valid_o && bpu_ic_refill_o.beat == 1'b0;

  // Sort entries by what the rules need
  always_comb begin
    busy = wait_i | issued_i | fill1_i | filled_i;
    open_demand = busy & demand_i;
    write_target = '0;
    if (write_merge_i) begin
      write_target[write_entry_i] = 1'b1;
    end
    demand_effective = demand_i | write_target;
    last_out = '0;
    if (refill_fire && bpu_ic_refill_o.last) begin
      last_out[skid_head_id_i] = 1'b1;
    end
    open_candidates = free_i;
    if (write_open_i) begin
      open_candidates[write_entry_i] = 1'b0;
    end
  end

  // Budget from the entries themselves
  assign budget = $countones(free_i) - int'(write_open_i) - int'(pf_mq_inflight_i);

  // Find a demand miss still waiting for its refill
  always_comb begin
    miss_outstanding = write_open_i && write_demand_i && write_line_i == ic_bpu_miss_i;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (open_demand[entry] && line_i[entry] == ic_bpu_miss_i) begin
        miss_outstanding = 1'b1;
      end
    end
  end

  // Follow the refill port and the L2 channel
  logic mid_line_q;
  pline_t mid_line_pline_q;
  logic l2_open_q;
  logic [MqIdWidth-1:0] l2_open_id_q;
  logic [(1<<MqIdWidth)-1:0] l2_owed_q;
  logic first_error_q;
  logic history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_line_q   <= 1'b0;
      mid_line_pline_q <= '0;
      l2_open_q    <= 1'b0;
      l2_open_id_q <= '0;
      l2_owed_q    <= '0;
      first_error_q <= 1'b0;
      history_q    <= 1'b0;
    end else begin
      history_q <= 1'b1;
      if (refill_fire) begin
        mid_line_q <= !bpu_ic_refill_o.last;
        mid_line_pline_q <= bpu_ic_refill_o.pline;
        first_error_q <= bpu_ic_refill_o.error;
      end
      if (fill_fire) begin
        l2_open_q    <= !l2_bpu_fill_i.last;
        l2_open_id_q <= l2_bpu_fill_i.id;
        if (l2_bpu_fill_i.last) begin
          l2_owed_q[l2_bpu_fill_i.id] <= 1'b0;
        end
      end
      if (req_fire) begin
        l2_owed_q[bpu_l2_req_o.id] <= 1'b1;
      end
    end
  end

  // Record the order in which entries open, and what issue saw
  int unsigned open_serial_q;
  int unsigned opened_at_q[Entries];
  int unsigned retire_run_q[Entries];
  mask_t wait_q;
  mask_t demand_q;
  logic req_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_serial_q <= 0;
      wait_q        <= '0;
      demand_q      <= '0;
      req_free_q    <= 1'b0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        opened_at_q[entry]  <= 0;
        retire_run_q[entry] <= 0;
      end
    end else begin
      if (write_open_i) begin
        opened_at_q[write_entry_i] <= open_serial_q;
        open_serial_q <= open_serial_q + 1;
      end
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        retire_run_q[entry] <= retiring_i[entry] ? retire_run_q[entry] + 1 : 0;
      end
      wait_q     <= wait_i;
      demand_q   <= demand_i;
      req_free_q <= !bpu_l2_req_valid_o || l2_bpu_req_ready_i;
    end
  end

  // Choose the entry that the request register should have loaded
  // An entry that waited in the previous cycle and is not free now was not
  // freed then, so it was eligible.
  mask_t issue_eligible;
  mask_t issue_pool;
  logic issue_expected;
  logic [IdWidth-1:0] issue_oldest;

  always_comb begin
    logic found;
    issue_eligible = wait_q & ~free_i;
    issue_pool = (issue_eligible & demand_q) != '0 ? issue_eligible & demand_q : issue_eligible;
    issue_expected = issue_pool != '0;
    issue_oldest = '0;
    found = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (issue_pool[entry] && (!found || opened_at_q[entry] < opened_at_q[issue_oldest])) begin
        issue_oldest = IdWidth'(entry);
        found = 1'b1;
      end
    end
  end

  logic past_valid;
  logic in_reset;
  logic l2_rules;

  // Hold every check off until the first reset, because a simulation from a
  // random state can see a clock edge at time zero with the reset released.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  // Tests that break the L2 rules on purpose turn those rules off
  initial begin
    l2_rules = !$test$plusargs("dbp_l2_protocol_errors");
  end

  assign past_valid = history_q;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset   = !rst_ni || !reset_seen;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // verilog_format: off

  // Reset
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet: assert property (disable iff (!reset_seen)
    !rst_ni |-> !bpu_ic_miss_ready_o && !bpu_l2_fill_ready_o && !bpu_ic_inval_ready_o
                && !bpu_l2_req_valid_o && !bpu_ic_refill_valid_o)
  else $error("miss queue port active in reset");
  /* verilator lint_on SYNCASYNCNET */

  // Ready rules
  // Each rule holds the reset itself. At the release edge the disable
  // condition already sees the reset high, but the readys are sampled from
  // before the edge, when they were still low.
  /* verilator lint_off SYNCASYNCNET */
  a_miss_ready: assert property (
    bpu_ic_miss_ready_o == (rst_ni && !pf_mq_due_i && budget >= 1))
  else $error("demand miss ready %0d with %0d entries to spare, due %0d",
              bpu_ic_miss_ready_o, budget, pf_mq_due_i);

  a_probe_room: assert property (past_valid |->
    mq_pf_room_o == (budget >= RoomMin
                     && !$past(ic_bpu_miss_valid_i && !bpu_ic_miss_ready_o)))
  else $error("probe room %0d with %0d entries to spare", mq_pf_room_o, budget);

  a_fill_ready: assert property (
    bpu_l2_fill_ready_o == (rst_ni && skid_count_i < ($bits(skid_count_i))'(SkidDepth)))
  else $error("fill ready %0d with %0d beats buffered", bpu_l2_fill_ready_o, skid_count_i);

  a_inval_ready: assert property (
    bpu_ic_inval_ready_o == (rst_ni && !mid_line_q && !first_out))
  else $error("invalidation ready %0d, mid-line %0d", bpu_ic_inval_ready_o, mid_line_q);
  /* verilator lint_on SYNCASYNCNET */

  a_inval_to_scan: assert property (mq_pf_inval_o == inval_fire)
  else $error("invalidation to the scan differs from the one taken");

  // Rules of the scan
  a_line_due: assert property (pf_line_valid_i |-> pf_mq_due_i)
  else $error("probe line handed over with no response due");

  // Handshakes of the queue
  a_req_held: assert property (
    bpu_l2_req_valid_o && !l2_bpu_req_ready_i |=> bpu_l2_req_valid_o && $stable(bpu_l2_req_o))
  else $error("L2 request dropped or changed before it was taken");

  a_req_issued: assert property (bpu_l2_req_valid_o |->
    issued_i[bpu_l2_req_o.id[IdWidth-1:0]] && line_i[bpu_l2_req_o.id[IdWidth-1:0]] == bpu_l2_req_o.pline)
  else $error("L2 request for entry %0d, which is not issued with that line", bpu_l2_req_o.id);

  // A beat may leave the port for the one cycle in which W merges a demand
  // miss into its entry, and a first beat after an invalidation request
  a_refill_held: assert property (
    bpu_ic_refill_valid_o && !ic_bpu_refill_ready_i
    && !(bpu_ic_refill_o.beat == 1'b0 && ic_bpu_inval_valid_i)
    |=> (bpu_ic_refill_valid_o && $stable(bpu_ic_refill_o))
        || (write_merge_i && write_entry_i == skid_head_id_i))
  else $error("refill beat dropped or changed before it was taken");

  a_first_after_inval: assert property (past_valid && $past(ic_bpu_inval_valid_i) |-> !first_out)
  else $error("first beat presented in the cycle after an invalidation request");

  a_refill_entry: assert property (bpu_ic_refill_valid_o |->
    skid_head_valid_i && (fill1_i[skid_head_id_i] || filled_i[skid_head_id_i])
    && bpu_ic_refill_o.pline == line_i[skid_head_id_i]
    && bpu_ic_refill_o.demand == demand_i[skid_head_id_i])
  else $error("refill beat does not carry the line and demand flag of entry %0d", skid_head_id_i);

  a_stale_hidden: assert property (bpu_ic_refill_valid_o |-> !stale_i[skid_head_id_i])
  else $error("stale beat of entry %0d presented to the cache", skid_head_id_i);

  // Rules of the instruction cache
  // The cache may withdraw a waiting miss while its line is mid-way on the refill port
  a_ic_miss_held: assert property (
    ic_bpu_miss_valid_i && !bpu_ic_miss_ready_o |=>
    (ic_bpu_miss_valid_i && $stable(ic_bpu_miss_i))
    || (!ic_bpu_miss_valid_i && mid_line_q && mid_line_pline_q == $past(ic_bpu_miss_i)))
  else $error("cache withdrew or changed a demand miss before it was taken");

  a_ic_miss_installing: assert property (
    ic_bpu_miss_valid_i && refill_fire && bpu_ic_refill_o.last
    |-> ic_bpu_miss_i != bpu_ic_refill_o.pline)
  else $error("cache presented a demand miss for the line it installs");

  a_ic_miss_once: assert property (miss_fire |-> !miss_outstanding)
  else $error("cache sent a second demand miss for line %h", ic_bpu_miss_i);

  a_ic_inval_held: assert property (
    ic_bpu_inval_valid_i && !bpu_ic_inval_ready_o |=> ic_bpu_inval_valid_i)
  else $error("cache withdrew its invalidation before it was taken");

  // Rules of the L2
  a_l2_first_beat: assert property (fill_fire && !l2_open_q && l2_rules |->
    !l2_bpu_fill_i.last && l2_owed_q[l2_bpu_fill_i.id])
  else $error("L2 beat for ID %0d is not the first beat of a request it owes", l2_bpu_fill_i.id);

  a_l2_last_beat: assert property (fill_fire && l2_open_q && l2_rules |->
    l2_bpu_fill_i.last && l2_bpu_fill_i.id == l2_open_id_q)
  else $error("L2 beat for ID %0d between the two beats of ID %0d", l2_bpu_fill_i.id, l2_open_id_q);

  a_l2_request_once: assert property (req_fire |-> !l2_owed_q[bpu_l2_req_o.id])
  else $error("request for ID %0d while the L2 still owes its line", bpu_l2_req_o.id);

  // Request order
  a_issue_load: assert property (past_valid && req_free_q |-> bpu_l2_req_valid_o == issue_expected)
  else $error("request register load %0d with eligible entries %h",
              bpu_l2_req_valid_o, issue_eligible);

  a_issue_oldest: assert property (past_valid && req_free_q && issue_expected |->
    bpu_l2_req_o.id[IdWidth-1:0] == issue_oldest && bpu_l2_req_o.prefetch == !demand_q[issue_oldest])
  else $error("request register loaded entry %0d, not entry %0d", bpu_l2_req_o.id, issue_oldest);

  // Compare and write stages
  a_open_finds_entry: assert property (compare_open_i |-> open_candidates != '0)
  else $error("new line finds no free entry");

  a_merge_hit_one: assert property ($onehot0(compare_merge_hit_i))
  else $error("new line merges into entries %h", compare_merge_hit_i);

  a_free_pick_one: assert property ($onehot0(compare_free_pick_i))
  else $error("new line picks free entries %h", compare_free_pick_i);

  a_issue_pick_one: assert property ($onehot0(issue_pick_i))
  else $error("issue picks entries %h", issue_pick_i);

  a_demand_written: assert property (miss_fire |=>
    (write_open_i || write_merge_i) && write_demand_i && write_line_i == $past(ic_bpu_miss_i))
  else $error("demand miss not written in the next cycle");

  a_write_open_free: assert property (write_open_i |-> free_i[write_entry_i])
  else $error("write stage opens entry %0d, which is not free", write_entry_i);

  a_write_merge_live: assert property (write_merge_i |-> busy[write_entry_i])
  else $error("demand merged into entry %0d, which is free or retiring", write_entry_i);

  // verilog_format: on

  // One line per entry
  for (genvar first = 0; first < Entries; first++) begin : g_line
    a_write_line_unique :
    assert property (write_open_i && busy[first] && !stale_i[first] |->
                     line_i[first] != write_line_i)
    else $error("entry %0d holds the line that the write stage opens", first);

    for (genvar second = first + 1; second < Entries; second++) begin : g_pair
      a_line_unique :
      assert property (busy[first] && busy[second] && !stale_i[first] && !stale_i[second] |->
                       line_i[first] != line_i[second])
      else $error("entries %0d and %0d hold one line", first, second);

      a_age_order :
      assert property (!free_i[first] && !free_i[second] |->
                       older_i[first][second] != older_i[second][first])
      else $error("entries %0d and %0d have no single age order", first, second);
    end
  end

  // Entry states and demand refills
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    a_state_legal :
    assert property ($onehot(
        {
          free_i[entry],
          wait_i[entry],
          issued_i[entry],
          fill1_i[entry],
          filled_i[entry],
          retiring_i[entry]
        }
    ))
    else $error("entry %0d in an illegal state", entry);

    a_wait_fresh :
    assert property (wait_i[entry] |-> !stale_i[entry])
    else $error("entry %0d waits to issue with its stale flag set", entry);

    // verilog_format: off
    a_demand_answered: assert property (
      past_valid && $past(demand_effective[entry] && busy[entry])
      && (free_i[entry] || retiring_i[entry])
      |-> $past(last_out[entry] && bpu_ic_refill_o.demand))
    else $error("entry %0d freed with a demand miss and no demand refill", entry);

    a_retire_start: assert property (last_out[entry] |=>
      ($past(first_error_q || bpu_ic_refill_o.error) ? free_i[entry] : retiring_i[entry]))
    else $error("entry %0d did not retire after its last beat", entry);

    a_retire_hold: assert property (
      retiring_i[entry] && retire_run_q[entry] < MqRetireCycles - 1 && !inval_fire |=>
      retiring_i[entry])
    else $error("entry %0d left its retiring window early", entry);

    a_retire_end: assert property (
      retiring_i[entry] && (retire_run_q[entry] >= MqRetireCycles - 1 || inval_fire) |=>
      free_i[entry])
    else $error("entry %0d did not free at the end of its retiring window", entry);
    // verilog_format: on
  end

  // Skid buffer
  a_skid_count :
  assert property (skid_count_i <= ($bits(skid_count_i))'(SkidDepth))
  else $error("skid buffer holds %0d beats", skid_count_i);

  a_skid_head :
  assert property (skid_head_valid_i == (skid_count_i != '0))
  else $error("skid buffer head valid differs from its count");

  // Cases the tests must reach
  c_late_merge :
  cover property (write_merge_i && (issued_i[write_entry_i] || fill1_i[write_entry_i]
                  || filled_i[write_entry_i]) && !demand_i[write_entry_i]);

  c_merge_in_write :
  cover property (write_merge_i && wait_i[write_entry_i] && !demand_i[write_entry_i]);

  c_stale_demand_reissue :
  cover property (skid_head_valid_i && stale_i[skid_head_id_i] && demand_i[skid_head_id_i]);

  c_all_busy :
  cover property (busy == '1);

  c_skid_full :
  cover property (skid_count_i == ($bits(skid_count_i))'(SkidDepth));

  c_first_withdrawn :
  cover property (first_out && !ic_bpu_refill_ready_i && ic_bpu_inval_valid_i);

endmodule

bind dbp_mq dbp_mq_checker #(
    .Entries(Entries)
) u_mq_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ic_bpu_miss_valid_i  (ic_bpu_miss_valid_i),
    .bpu_ic_miss_ready_o  (bpu_ic_miss_ready_o),
    .ic_bpu_miss_i        (ic_bpu_miss_i),
    .pf_line_valid_i      (pf_mq_line_i.valid),
    .pf_mq_inflight_i     (pf_mq_inflight_i),
    .pf_mq_due_i          (pf_mq_due_i),
    .mq_pf_room_o         (mq_pf_room_o),
    .mq_pf_inval_o        (mq_pf_inval_o),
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
    .free_i               (free_mask),
    .wait_i               (wait_mask),
    .issued_i             (issued_mask),
    .fill1_i              (fill1_mask),
    .filled_i             (filled_mask),
    .retiring_i           (retiring_mask),
    .line_i               (line_table),
    .demand_i             (demand_mask),
    .stale_i              (stale_mask),
    .older_i              (older_q),
    .compare_open_i       (open_c),
    .compare_merge_hit_i  (merge_hit_c),
    .compare_free_pick_i  (free_pick_c),
    .issue_pick_i         (pick),
    .write_open_i         (write_w_q.open),
    .write_merge_i        (write_w_q.merge),
    .write_entry_i        (write_w_q.entry),
    .write_line_i         (write_w_q.pline),
    .write_demand_i       (write_w_q.demand),
    .skid_count_i         (skid_count_q),
    .skid_head_valid_i    (skid_head_valid),
    .skid_head_id_i       (skid_head_id)
);
