// Cache and L2 port checker

module dbp_mem_port_checker
  import dbp_pkg::*;
#(
    localparam int unsigned ReleaseCycles  = 4,
    localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // Probe
    input logic       probe_valid_i,
    input logic       probe_ready_i,
    input logic       probe_rsp_valid_i,
    // Only the outcome is a rule of the port
    /* verilator lint_off UNUSEDSIGNAL */
    input probe_rsp_t probe_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Demand miss
    input logic   miss_valid_i,
    input logic   miss_ready_i,
    input pline_t miss_i,

    // L2
    input logic    l2_req_valid_i,
    input logic    l2_req_ready_i,
    input l2_req_t l2_req_i,
    input logic    fill_valid_i,
    input logic    fill_ready_i,
    input mq_id_t  fill_id_i,
    input logic    fill_last_i,

    // Refill and invalidation
    input logic    refill_valid_i,
    input logic    refill_ready_i,
    input refill_t refill_i,
    input logic    inval_valid_i,
    input logic    inval_ready_i
);

  typedef logic [$clog2(ReleaseCycles+1)-1:0] release_count_t;
  typedef logic [SkidCountWidth-1:0] skid_count_t;

  typedef enum logic [1:0] {
    IdIdle,
    IdIssued,
    IdFill1
  } id_state_e;

  logic in_reset;
  logic probe_taken;
  logic miss_taken;
  logic fill_taken;
  logic refill_taken;
  logic inval_taken;
  logic answer_taken;
  logic [ProbeLatency-1:0] probe_taken_q;
  logic released;
  release_count_t release_count_q;
  logic fill_mid_q;
  mq_id_t fill_mid_id_q;
  logic refill_mid_q;
  pline_t refill_mid_line_q;
  skid_count_t skid_count_q;
  logic inval_seen_q;
  id_state_e [MqEntries-1:0] id_state_q;
  logic fill_legal;
  logic [MqEntries-1:0] pending_valid_q;
  pline_t [MqEntries-1:0] pending_line_q;
  logic [MqEntries-1:0] miss_match;
  logic [MqEntries-1:0] answer_match;
  logic [MqEntries-1:0] pending_free;
  refill_t refill_q;
  logic refill_stable;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset = !rst_ni;

  // Transfers
  assign probe_taken = probe_valid_i && probe_ready_i;
  assign miss_taken = miss_valid_i && miss_ready_i;
  assign fill_taken = fill_valid_i && fill_ready_i;
  assign refill_taken = refill_valid_i && refill_ready_i;
  assign inval_taken = inval_valid_i && inval_ready_i;
  assign answer_taken = refill_taken && refill_i.last && refill_i.demand;

  // Probes accepted in the last ProbeLatency cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_taken_q <= '0;
    end else begin
      probe_taken_q <= {probe_taken_q[ProbeLatency-2:0], probe_taken};
    end
  end

  // Cycles since reset, saturating once the block has left it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_count_q <= '0;
    end else if (!released) begin
      release_count_q <= release_count_q + release_count_t'(1);
    end
  end

  assign released = release_count_q == release_count_t'(ReleaseCycles);

  // Lines mid-way on the fill and refill channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_mid_q    <= 1'b0;
      fill_mid_id_q <= '0;
    end else if (fill_taken) begin
      fill_mid_q    <= !fill_last_i;
      fill_mid_id_q <= fill_id_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_mid_q      <= 1'b0;
      refill_mid_line_q <= '0;
    end else if (refill_taken) begin
      refill_mid_q      <= !refill_i.last;
      refill_mid_line_q <= refill_i.pline;
    end
  end

  // L2 side of each ID, so that beats the queue drops as protocol errors
  // are kept out of the skid buffer count
  assign fill_legal = fill_last_i ? id_state_q[fill_id_i] == IdFill1 : id_state_q[fill_id_i] == IdIssued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_state_q <= {MqEntries{IdIdle}};
    end else begin
      if (fill_taken && fill_legal) begin
        id_state_q[fill_id_i] <= fill_last_i ? IdIdle : IdFill1;
      end
      if (l2_req_valid_i && l2_req_ready_i) begin
        id_state_q[l2_req_i.id] <= IdIssued;
      end
    end
  end

  // Skid buffer fill level, exact until the first invalidation makes beats
  // leave unseen as stale drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
      inval_seen_q <= 1'b0;
    end else begin
      skid_count_q <= skid_count_q + skid_count_t'(fill_taken && fill_legal)
                    - skid_count_t'(refill_taken);
      if (inval_taken) begin
        inval_seen_q <= 1'b1;
      end
    end
  end

  // Beat of the previous cycle, whose demand flag may only rise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_q <= '0;
    end else begin
      refill_q <= refill_i;
    end
  end

  assign refill_stable = refill_i.pline == refill_q.pline && refill_i.beat == refill_q.beat
                      && refill_i.data == refill_q.data && refill_i.last == refill_q.last
                      && refill_i.error == refill_q.error && (refill_i.demand || !refill_q.demand);

  // Demand misses taken and not yet answered
  always_comb begin
    for (int unsigned entry = 0; entry < MqEntries; entry++) begin
      miss_match[entry]   = pending_valid_q[entry] && pending_line_q[entry] == miss_i;
      answer_match[entry] = pending_valid_q[entry] && pending_line_q[entry] == refill_i.pline;
    end
  end

  always_comb begin
    pending_free = '0;
    for (int unsigned entry = 0; entry < MqEntries; entry++) begin
      if (!pending_valid_q[entry] && pending_free == '0) begin
        pending_free[entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= '0;
      pending_line_q  <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MqEntries; entry++) begin
        if (answer_taken && answer_match[entry]) begin
          pending_valid_q[entry] <= 1'b0;
        end
        if (miss_taken && pending_free[entry]) begin
          pending_valid_q[entry] <= 1'b1;
          pending_line_q[entry]  <= miss_i;
        end
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // verilog_format: off

  // Probe responses from the cache

  a_probe_rsp_latency :
  assert property (probe_rsp_valid_i == probe_taken_q[ProbeLatency-1])
  else $error("probe response not exactly %0d cycles after a probe was taken", ProbeLatency);

  a_probe_rsp_outcome :
  assert property (probe_rsp_valid_i |-> probe_rsp_i.outcome != probe_outcome_e'(2'd3))
  else $error("probe response with outcome 3");

  // Demand misses from the cache

  // A miss may be withdrawn while its line is mid-way on the refill port
  a_miss_held :
  assert property (miss_valid_i && !miss_ready_i |=> (miss_valid_i && miss_i == $past(
      miss_i
  )) || (!miss_valid_i && refill_mid_q && refill_mid_line_q == $past(
      miss_i
  )))
  else $error("demand miss dropped or changed before it was taken");

  a_miss_meets_install :
  assert property (!(miss_valid_i && refill_taken && refill_i.last && refill_i.pline == miss_i))
  else $error("demand miss for line %h in the cycle its last refill beat is taken", miss_i);

  a_miss_once :
  assert property (miss_taken |-> miss_match == '0)
  else $error("second demand miss for line %h while one is outstanding", miss_i);

  a_miss_room :
  assert property (miss_taken |-> pending_free != '0)
  else $error("more demand misses outstanding than the miss queue has entries");

  a_answer_pending :
  assert property (answer_taken |-> answer_match != '0)
  else $error("demand refill of line %h with no demand miss outstanding", refill_i.pline);

  a_miss_not_in_probe_cycle :
  assert property (probe_rsp_valid_i |-> !miss_ready_i)
  else $error("demand miss ready in a cycle with a probe response");

  // Invalidation

  a_inval_held :
  assert property (inval_valid_i && !inval_ready_i |=> inval_valid_i)
  else $error("invalidation dropped before it was taken");

  a_inval_ready :
  assert property (released |-> inval_ready_i == (!refill_mid_q && !refill_valid_i))
  else $error("invalidation ready differs from no line mid-way and no first beat presented");

  // Fill channel from the L2

  a_fill_back_to_back :
  assert property (fill_valid_i && fill_mid_q |-> fill_id_i == fill_mid_id_q && fill_last_i)
  else $error("fill beat of ID %0d between the beats of ID %0d", fill_id_i, fill_mid_id_q);

  a_fill_ready_room :
  assert property (released && !inval_seen_q |-> fill_ready_i == (skid_count_q < skid_count_t'(SkidDepth)))
  else $error("fill ready differs from room in the skid buffer (%0d beats)", skid_count_q);

  // L2 requests from the miss queue

  a_req_held :
  assert property (l2_req_valid_i && !l2_req_ready_i |=> l2_req_valid_i && l2_req_i == $past(l2_req_i))
  else $error("L2 request dropped or changed before it was taken");

  a_req_id_free :
  assert property (l2_req_valid_i && l2_req_ready_i |-> id_state_q[l2_req_i.id] == IdIdle)
  else $error("L2 request with ID %0d while its line is still outstanding", l2_req_i.id);

  // Refill channel to the cache

  a_refill_beat_order :
  assert property (refill_valid_i |-> refill_i.last == refill_i.beat
                   && refill_i.beat == refill_mid_q
                   && (!refill_mid_q || refill_i.pline == refill_mid_line_q))
  else $error("refill beat %0d of line %h out of order", refill_i.beat, refill_i.pline);

  // A beat may leave after an invalidation was valid (a first beat) or while a
  // demand miss for its line merges, and its demand flag may rise while held
  a_refill_held :
  assert property (refill_valid_i && !refill_ready_i && !(inval_valid_i && !refill_i.beat)
                   && !(miss_taken && miss_i == refill_i.pline)
                   |=> refill_valid_i)
  else $error("refill beat withdrawn before it was taken");

  a_refill_stable :
  assert property (refill_valid_i && !refill_ready_i |=> !refill_valid_i || refill_stable)
  else $error("refill beat changed before it was taken");

  a_refill_after_inval :
  assert property (inval_valid_i |=> !(refill_valid_i && !refill_i.beat))
  else $error("first refill beat presented in the cycle after an invalidation was valid");

  // Cases the tests must reach

  c_miss_waits : cover property (miss_valid_i && !miss_ready_i);
  c_fill_between_lines : cover property (fill_taken && fill_last_i ##1 fill_taken);
  c_refill_withdrawn : cover property (refill_valid_i && !refill_ready_i ##1 !refill_valid_i);
  c_inval_waits : cover property (inval_valid_i && !inval_ready_i);

  // verilog_format: on

  // Outputs of the block are idle in reset
  always @(posedge clk_i) begin
    if (in_reset) begin
      a_quiet_in_reset :
      assert (!probe_valid_i && !l2_req_valid_i && !refill_valid_i && !miss_ready_i
              && !fill_ready_i && !inval_ready_i)
      else $error("cache or L2 port active during reset");
    end
  end

endmodule

bind dbp_top dbp_mem_port_checker u_mem_port_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .probe_valid_i    (bpu_ic_probe_valid_o),
    .probe_ready_i    (ic_bpu_probe_ready_i),
    .probe_rsp_valid_i(ic_bpu_probe_rsp_valid_i),
    .probe_rsp_i      (ic_bpu_probe_rsp_i),
    .miss_valid_i     (ic_bpu_miss_valid_i),
    .miss_ready_i     (bpu_ic_miss_ready_o),
    .miss_i           (ic_bpu_miss_i),
    .l2_req_valid_i   (bpu_l2_req_valid_o),
    .l2_req_ready_i   (l2_bpu_req_ready_i),
    .l2_req_i         (bpu_l2_req_o),
    .fill_valid_i     (l2_bpu_fill_valid_i),
    .fill_ready_i     (bpu_l2_fill_ready_o),
    .fill_id_i        (l2_bpu_fill_i.id),
    .fill_last_i      (l2_bpu_fill_i.last),
    .refill_valid_i   (bpu_ic_refill_valid_o),
    .refill_ready_i   (ic_bpu_refill_ready_i),
    .refill_i         (bpu_ic_refill_o),
    .inval_valid_i    (ic_bpu_inval_valid_i),
    .inval_ready_i    (bpu_ic_inval_ready_o)
);
