// ITP training assertions

module dbp_itp_train_checker
  import dbp_pkg::*;
#(
    parameter int unsigned Rows = ItpRows
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             sweep_busy_i,
    // The rules read only part of the commit
    /* verilator lint_off UNUSEDSIGNAL */
    input update_t                          update_u1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             useful_i      [ItpTables][Rows],
    input logic                             fire_u2_i,
    input logic       [      ItpTables-1:0] useful_u2_i,
    input logic       [      ItpTables-1:0] alloc_u2_i,
    input logic       [ItpFailCtrWidth-1:0] fail_ctr_i,
    input logic       [   ItpLfsrWidth-1:0] lfsr_i,
    input logic       [      ItpTables-1:0] ram_wr_en_u3_i,
    input itp_idx_t   [      ItpTables-1:0] ram_row_u3_i,
    input itp_entry_t [      ItpTables-1:0] ram_entry_u3_i,
    input logic                             alloc_i,
    input logic                             alloc_fail_i,
    input logic                             useful_reset_i
);

  typedef logic [ItpTables-1:0] table_mask_t;
  typedef logic [ItpLfsrWidth-1:0] lfsr_t;

  localparam logic [ItpFailCtrWidth-1:0] FailCtrLimit = '1;
  localparam itp_conf_t ConfMax = '1;

  // A commit as the rules of ITP training read it
  typedef struct packed {
    logic                       trains;
    logic                       decide;
    logic                       useful_set;
    itp_prov_t                  provider;
    table_mask_t                longer;
    itp_idx_t [ItpTables-1:0]   row;
    itp_entry_t [ItpTables-1:0] alloc_entry;
    itp_entry_t                 provider_entry;
  } expect_t;

  function automatic lfsr_t lfsr_next(lfsr_t lfsr);
    lfsr_t result;
    result = lfsr << 1;
    result[0] = lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10];
    return result;
  endfunction

  expect_t expect_u1;
  expect_t expect_q;
  logic [NumSlots-1:0] slot_indirect;
  table_mask_t free_u2;
  table_mask_t pick_u2;
  logic useful_any;
  logic decision_u2;

  // Work out each commit from the training rules
  always_comb begin
    logic      slot_hit;
    pc_t       actual;
    pc_t       predicted;
    /* verilator lint_off UNUSEDSIGNAL */
    itp_meta_t meta;
    /* verilator lint_on UNUSEDSIGNAL */

    meta   = update_u1_i.meta.itp;
    actual = update_u1_i.taken_cfi.target;

    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_indirect[slot] = update_u1_i.meta.btb.slot[slot].valid
          && (update_u1_i.meta.btb.slot[slot].kind inside {CfiIjump, CfiIcall});
    end
    if (slot_indirect[0]) begin
      slot_hit = update_u1_i.meta.btb.slot[0].offset == update_u1_i.taken_cfi.offset;
    end else begin
      slot_hit = slot_indirect[1]
          && (update_u1_i.meta.btb.slot[1].offset == update_u1_i.taken_cfi.offset);
    end

    if (meta.provider != '0 && meta.provider_conf != '0) begin
      predicted = meta.provider_target;
    end else begin
      predicted = meta.alt_target;
    end

    expect_u1.trains = update_u1_i.valid && update_u1_i.train && update_u1_i.meta.en.itp
        && !sweep_busy_i && update_u1_i.taken_cfi.valid
        && (update_u1_i.taken_cfi.kind inside {CfiIjump, CfiIcall}) && slot_hit;
    expect_u1.decide = expect_u1.trains && predicted != actual
        && meta.provider != itp_prov_t'(ItpTables);
    expect_u1.useful_set = expect_u1.trains && meta.provider != '0
        && meta.provider_target == actual && meta.alt_target != actual;
    expect_u1.provider = expect_u1.trains ? meta.provider : '0;
    expect_u1.row = meta.idx;

    for (int unsigned t = 0; t < ItpTables; t++) begin
      expect_u1.longer[t] = int'(meta.provider) <= int'(t);
      expect_u1.alloc_entry[t] = '0;
      for (int unsigned b = 0; b < itp_tag_width(t); b++) begin
        expect_u1.alloc_entry[t].tag[b] = meta.tag[t][b];
      end
      expect_u1.alloc_entry[t].target = actual;
      expect_u1.alloc_entry[t].valid  = 1'b1;
    end

    // Build the provider entry from its table's tag and the confidence rule
    expect_u1.provider_entry = '0;
    expect_u1.provider_entry.valid = 1'b1;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      if (int'(meta.provider) == int'(t) + 1) begin
        expect_u1.provider_entry.tag = expect_u1.alloc_entry[t].tag;
      end
    end
    if (meta.provider_target == actual) begin
      expect_u1.provider_entry.target = meta.provider_target;
      expect_u1.provider_entry.conf   = (meta.provider_conf == ConfMax) ? ConfMax
                                        : meta.provider_conf + itp_conf_t'(1);
    end else if (meta.provider_conf == '0) begin
      expect_u1.provider_entry.target = actual;
    end else begin
      expect_u1.provider_entry.target = meta.provider_target;
      expect_u1.provider_entry.conf   = meta.provider_conf - itp_conf_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q <= expect_u1;
    end
  end

  // Find the candidates in the flops as the commit in u2 sees them
  always_comb begin
    table_mask_t first;
    table_mask_t rest;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      free_u2[t] = expect_q.longer[t] && !useful_i[t][expect_q.row[t]];
    end
    first = free_u2 & (~free_u2 + 1'b1);
    rest  = free_u2 & ~first;
    if (lfsr_i[0] && rest != '0) begin
      pick_u2 = rest & (~rest + 1'b1);
    end else begin
      pick_u2 = first;
    end
  end

  assign decision_u2 = expect_q.decide && !sweep_busy_i;

  // Look for any set useful bit
  always_comb begin
    useful_any = 1'b0;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        useful_any |= useful_i[t][row];
      end
    end
  end

  logic [1:0] history_q;
  logic past_valid;
  logic in_reset;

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

  // Count two cycles out of reset before comparing with past values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[0], 1'b1};
    end
  end

  assign past_valid = history_q[1];

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset   = !rst_ni || !reset_seen;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // Commit meta
  a_update_provider_range :
  assert property (update_u1_i.valid |-> update_u1_i.meta.itp.provider <= itp_prov_t'(ItpTables))
  else $error("ITP commit meta names provider T%0d", $sampled(update_u1_i.meta.itp.provider));

  // Only a commit that the rules train reaches u2
  a_fire_trains :
  assert property (past_valid && fire_u2_i |-> expect_q.trains && !sweep_busy_i)
  else $error("ITP trained from a commit that may not train it");

  // Allocation decisions
  a_decision :
  assert property (past_valid |-> (alloc_i || alloc_fail_i) == decision_u2)
  else $error("ITP allocation decision differs from the training rules");

  a_alloc_or_fail :
  assert property (!(alloc_i && alloc_fail_i))
  else $error("ITP allocates and fails in one commit");

  a_alloc_event :
  assert property (alloc_i == (alloc_u2_i != '0))
  else $error("ITP allocation event differs from the tables allocated");

  a_alloc_onehot :
  assert property ($onehot0(alloc_u2_i))
  else $error("ITP allocates in more than one table");

  a_alloc_longer :
  assert property (past_valid && alloc_u2_i != '0 |-> (alloc_u2_i & ~expect_q.longer) == '0)
  else $error("ITP allocates in a table not longer than the provider");

  a_alloc_not_longest :
  assert property (past_valid && expect_q.provider == itp_prov_t'(ItpTables)
                   |-> alloc_u2_i == '0 && !alloc_fail_i)
  else $error("ITP allocation decided for a T5 provider");

  a_alloc_choice :
  assert property (past_valid && alloc_i |-> alloc_u2_i == pick_u2)
  else $error("ITP allocates in %b, the LFSR picks %b", $sampled(alloc_u2_i), $sampled(pick_u2));

  a_fail_none_free :
  assert property (past_valid && alloc_fail_i |-> free_u2 == '0)
  else $error("ITP allocation failed with a free candidate");

  // Allocation never overwrites a useful entry
  for (genvar t = 0; t < ItpTables; t++) begin : g_useful
    a_forward :
    assert property (past_valid && fire_u2_i |-> useful_u2_i[t] == useful_i[t][expect_q.row[t]])
    else $error("ITP T%0d useful bit in u2 misses an earlier commit", t + 1);

    a_alloc_useful_zero :
    assert property (past_valid && alloc_u2_i[t] |-> !useful_i[t][expect_q.row[t]])
    else $error("ITP T%0d allocates over a set useful bit", t + 1);

    a_alloc_useful_zero_at_write :
    assert property (past_valid && alloc_u2_i[t] |=> !useful_i[t][$past(expect_q.row[t])])
    else $error("ITP T%0d entry is allocated with its useful bit set", t + 1);

    a_useful_set :
    assert property (past_valid && fire_u2_i && expect_q.useful_set
                     && expect_q.provider == itp_prov_t'(t + 1) && !useful_reset_i
                     |=> useful_i[t][$past(
        expect_q.row[t]
    )])
    else $error("ITP T%0d provider useful bit not set", t + 1);

    a_fail_clears :
    assert property (past_valid && alloc_fail_i && expect_q.longer[t] |=> !useful_i[t][$past(
        expect_q.row[t]
    )])
    else $error("ITP T%0d useful bit not cleared by a failed allocation", t + 1);

    c_alloc :
    cover property (alloc_u2_i[t]);

    c_forward :
    cover property (past_valid && fire_u2_i && $past(
        fire_u2_i && (expect_q.useful_set || alloc_fail_i)
    ) && expect_q.row[t] == $past(
        expect_q.row[t]
    ));
  end

  // Memory writes in u3
  for (genvar t = 0; t < ItpTables; t++) begin : g_write
    a_provider_write :
    assert property (past_valid && $past(
        fire_u2_i && expect_q.provider == itp_prov_t'(t + 1)
    ) && !sweep_busy_i |-> ram_wr_en_u3_i[t] && ram_row_u3_i[t] == $past(
        expect_q.row[t]
    ) && ram_entry_u3_i[t] == $past(
        expect_q.provider_entry
    ))
    else $error("ITP T%0d provider entry written wrongly", t + 1);

    a_alloc_write :
    assert property (past_valid && $past(
        alloc_u2_i[t]
    ) && !sweep_busy_i |-> ram_wr_en_u3_i[t] && ram_row_u3_i[t] == $past(
        expect_q.row[t]
    ) && ram_entry_u3_i[t] == $past(
        expect_q.alloc_entry[t]
    ))
    else $error("ITP T%0d allocated entry written wrongly", t + 1);

    a_write_cause :
    assert property (past_valid && ram_wr_en_u3_i[t] |-> $past(
        alloc_u2_i[t] || (fire_u2_i && expect_q.provider == itp_prov_t'(t + 1))
    ))
    else $error("ITP T%0d written without a provider or an allocation", t + 1);

    a_tag_width :
    assert property (ram_wr_en_u3_i[t] |-> (int'(ram_entry_u3_i[t].tag) >> itp_tag_width(t)) == 0)
    else $error("ITP T%0d tag written above the table's width", t + 1);
  end

  a_write_after_u2 :
  assert property (past_valid && ram_wr_en_u3_i != '0 |-> $past(fire_u2_i) && !sweep_busy_i)
  else $error("ITP memory write without a commit in u2 the cycle before");

  a_events_at_u2 :
  assert property (alloc_i || alloc_fail_i || useful_reset_i |-> fire_u2_i)
  else $error("ITP event outside u2");

  // Failed-allocation counter and useful-bit reset
  a_fail_below_limit :
  assert property (fail_ctr_i != FailCtrLimit)
  else $error("ITP failed-allocation counter holds its limit");

  a_reset_at_limit :
  assert property (useful_reset_i == (alloc_fail_i && fail_ctr_i == FailCtrLimit - 1'b1))
  else $error("ITP useful-bit reset away from the failed-allocation limit");

  a_fail_count :
  assert property (alloc_fail_i && !useful_reset_i |=> fail_ctr_i == $past(fail_ctr_i) + 1'b1)
  else $error("ITP failed allocation not counted");

  a_fail_hold :
  assert property (!alloc_fail_i && !sweep_busy_i |=> $stable(fail_ctr_i))
  else $error("ITP failed-allocation counter changed without a failed allocation");

  a_reset_clears :
  assert property (useful_reset_i |=> fail_ctr_i == '0 && !useful_any)
  else $error("ITP useful-bit reset left a useful bit or the counter");

  a_sweep_clears :
  assert property (sweep_busy_i |=> fail_ctr_i == '0 && !useful_any)
  else $error("ITP useful bits or counter not cleared by the sweep");

  // LFSR steps once per allocation decision and nowhere else
  a_lfsr_step :
  assert property (alloc_i || alloc_fail_i |=> lfsr_i == lfsr_next($past(lfsr_i)))
  else $error("ITP LFSR did not step on an allocation decision");

  a_lfsr_hold :
  assert property (!(alloc_i || alloc_fail_i) |=> $stable(lfsr_i))
  else $error("ITP LFSR changed without an allocation decision");

  a_lfsr_nonzero :
  assert property (lfsr_i != '0)
  else $error("ITP allocation LFSR is stuck at zero");

  // Cases the tests must reach
  c_alloc_second :
  cover property (alloc_i && lfsr_i[0] && $countones(free_u2) >= 2);

  c_alloc_fail :
  cover property (alloc_fail_i);

  c_useful_reset :
  cover property (useful_reset_i);

  c_useful_and_alloc :
  cover property (past_valid && fire_u2_i && expect_q.useful_set && alloc_i);

  c_sweep_commit :
  cover property (past_valid && sweep_busy_i && expect_q.trains);

endmodule

bind dbp_itp_train dbp_itp_train_checker #(
    .Rows(Rows)
) u_itp_train_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sweep_busy_i  (sweep_busy_i),
    .update_u1_i   (ftq_itp_u1_i),
    .useful_i      (useful_q),
    .fire_u2_i     (fire_u2),
    .useful_u2_i   (useful_u2_q),
    .alloc_u2_i    (alloc_u2),
    .fail_ctr_i    (fail_ctr_q),
    .lfsr_i        (lfsr_q),
    .ram_wr_en_u3_i(train_ram_u3_wr_en_o),
    .ram_row_u3_i  (train_ram_u3_row_o),
    .ram_entry_u3_i(train_ram_u3_entry_o),
    .alloc_i       (itp_alloc_o),
    .alloc_fail_i  (itp_alloc_fail_o),
    .useful_reset_i(itp_useful_reset_o)
);
