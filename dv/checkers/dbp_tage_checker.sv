// TAGE assertions

module dbp_tage_checker
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_busy_i,
    input logic read_s0_i,
    input pc_t pc_s0_i,
    input folds_t folds_s0_i,
    input logic [NumSlots-1:0][TageTables-1:0] hit_s1_i,
    input logic [NumSlots-1:0][TageTables-1:0] provider_s1_i,
    input logic [NumSlots-1:0][TageTables-1:0] alt_s1_i,
    input logic [TageAltCtrWidth-1:0] alt_use_i,
    input logic [NumSlots-1:0] bim_taken_s1_i,
    input tage_s2_t pred_s2_i,
    input logic update_valid_u1_i,
    input logic update_train_u1_i,
    input logic update_enabled_u1_i,
    input tage_prov_t [NumSlots-1:0] update_provider_u1_i,
    input logic [NumSlots-1:0][TageUsefulWidth-1:0] useful_i[TageTables][TageRows],
    input logic fire_u2_i,
    input tage_idx_t [TageTables-1:0] row_u2_i,
    input logic [TageTables-1:0][NumSlots-1:0][TageUsefulWidth-1:0] useful_u2_i,
    input logic [NumSlots-1:0][TageTables-1:0] alloc_u2_i,
    input logic [NumSlots-1:0][TageTables-1:0] longer_u2_i,
    input logic [TageTables-1:0][NumSlots-1:0] useful_wr_u2_i,
    input logic reset_slot0_u2_i,
    input logic [TageFailCtrWidth-1:0] fail_ctr_i,
    input logic [TageLfsrWidth-1:0] lfsr_i,
    input logic [TageTables-1:0] ram_wr_en_u3_i,
    input slot_count_t alloc_i,
    input slot_count_t alloc_fail_i,
    input logic useful_reset_i,
    input logic [NumSlots-1:0] fail_u2_i
);

  typedef logic [TageTables-1:0] table_mask_t;

  tage_idx_t [TageTables-1:0] expect_idx_s0;
  tage_tag_t [TageTables-1:0] expect_tag_s0;
  table_mask_t [NumSlots-1:0] expect_provider_s1;
  table_mask_t [NumSlots-1:0] expect_alt_s1;
  logic useful_nonzero;
  logic useful_left;
  logic reset_prev_q;
  tage_idx_t [TageTables-1:0] row_prev_q;
  table_mask_t slot1_wr_prev_q;
  logic read_s1_q;
  logic read_s2_q;

  // Hash bit by bit from the index and tag equations
  always_comb begin
    expect_idx_s0 = '0;
    expect_tag_s0 = '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      for (int unsigned b = 0; b < TageIdxWidth; b++) begin
        expect_idx_s0[t][b] = pc_s0_i[b] ^ pc_s0_i[TageIdxWidth+b] ^ folds_s0_i[t].idx[b];
      end
      for (int unsigned b = 0; b < tage_tag_width(t); b++) begin
        expect_tag_s0[t][b] = pc_s0_i[2*TageIdxWidth+b] ^ folds_s0_i[t].tag[b];
        if (b > 0) begin
          expect_tag_s0[t][b] ^= folds_s0_i[t].tag_short[b-1];
        end
      end
    end
  end

  // Find the longest and second longest hit by counting down
  always_comb begin
    expect_provider_s1 = '0;
    expect_alt_s1 = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      int found;
      found = 0;
      for (int t = TageTables - 1; t >= 0; t--) begin
        if (hit_s1_i[slot][t]) begin
          if (found == 0) begin
            expect_provider_s1[slot][t] = 1'b1;
          end else if (found == 1) begin
            expect_alt_s1[slot][t] = 1'b1;
          end
          found++;
        end
      end
    end
  end

  // Look for useful counters left after a clear
  always_comb begin
    useful_nonzero = 1'b0;
    useful_left = 1'b0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      for (int unsigned row = 0; row < TageRows; row++) begin
        for (int unsigned slot = 0; slot < NumSlots; slot++) begin
          if (useful_i[t][row][slot] != '0) begin
            useful_nonzero = 1'b1;
            if (!(slot == 1 && slot1_wr_prev_q[t] && row_prev_q[t] == tage_idx_t'(row))) begin
              useful_left = 1'b1;
            end
          end
        end
      end
    end
  end

  // Follow each read to the s2 flops it loads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
    end else begin
      read_s1_q <= read_s0_i;
      read_s2_q <= read_s1_q;
    end
  end

  // Remember the writes of the commit that reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_prev_q    <= 1'b0;
      row_prev_q      <= '0;
      slot1_wr_prev_q <= '0;
    end else begin
      reset_prev_q <= useful_reset_i;
      row_prev_q   <= row_u2_i;
      for (int unsigned t = 0; t < TageTables; t++) begin
        slot1_wr_prev_q[t] <= useful_wr_u2_i[t][1];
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

  // Lookup hash and selection, checked for blocks that were read
  for (genvar t = 0; t < TageTables; t++) begin : g_table
    a_index_hash :
    assert property (past_valid && read_s2_q |->
                     pred_s2_i.meta.row[t].idx == $past(expect_idx_s0[t], 2))
    else $error("TAGE T%0d index differs from the hash of the s0 PC and folds", t + 1);

    a_tag_hash :
    assert property (past_valid && read_s2_q |->
                     pred_s2_i.meta.row[t].tag == $past(expect_tag_s0[t], 2))
    else $error("TAGE T%0d tag differs from the hash of the s0 PC and folds", t + 1);
  end

  // Without a read the s2 flops hold the last block read
  a_s2_held :
  assert property (past_valid && !read_s2_q |-> $stable(pred_s2_i))
  else $error("TAGE s2 result changed without a read");

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    tage_slot_meta_t meta;
    logic newly;

    assign meta  = pred_s2_i.meta.slot[slot];
    assign newly = (meta.provider_ctr == '0) || (meta.provider_ctr == '1);

    a_provider_longest :
    assert property (read_s1_q |-> provider_s1_i[slot] == expect_provider_s1[slot])
    else $error("TAGE slot %0d provider is not the longest hit", slot);

    a_alt_second :
    assert property (read_s1_q |-> alt_s1_i[slot] == expect_alt_s1[slot])
    else $error("TAGE slot %0d alternate is not the second longest hit", slot);

    a_provider_range :
    assert property (read_s2_q |-> meta.provider <= tage_prov_t'(TageTables))
    else $error("TAGE slot %0d provider %0d out of range", slot, meta.provider);

    a_alt_below_provider :
    assert property (read_s2_q |-> (meta.provider == '0 ? meta.alt == '0 : meta.alt < meta.provider))
    else
      $error("TAGE slot %0d alternate T%0d not below provider T%0d", slot, meta.alt, meta.provider);

    a_base_ctr_zero :
    assert property (read_s2_q && meta.provider == '0 |-> meta.provider_ctr == '0)
    else $error("TAGE slot %0d reports a counter for the bimodal provider", slot);

    a_provider_taken :
    assert property (past_valid && read_s2_q |-> meta.provider_taken == (meta.provider == '0 ? $past(
        bim_taken_s1_i[slot]
    ) : !meta.provider_ctr[TageCtrWidth-1]))
    else $error("TAGE slot %0d provider prediction differs from its counter", slot);

    a_alt_base :
    assert property (past_valid && read_s2_q && meta.alt == '0 |->
                     meta.alt_taken == $past(bim_taken_s1_i[slot]))
    else $error("TAGE slot %0d alternate T0 differs from the bimodal prediction", slot);

    a_direction :
    assert property (read_s2_q |-> pred_s2_i.taken[slot] == meta.tage_taken)
    else $error("TAGE slot %0d direction differs from its meta", slot);

    a_alt_switch :
    assert property (past_valid && read_s2_q |->
                     meta.tage_taken == ((meta.provider != '0 && newly && $past(
        alt_use_i[TageAltCtrWidth-1]
    )) ? meta.alt_taken : meta.provider_taken))
    else $error("TAGE slot %0d alternate-use switch chose the wrong prediction", slot);

    c_use_alt :
    cover property (read_s2_q && meta.provider != '0 && newly && $past(
        alt_use_i[TageAltCtrWidth-1]
    ) && meta.alt_taken != meta.provider_taken);
  end

  // Commit meta
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_update
    a_update_provider_range :
    assert property (update_valid_u1_i |-> update_provider_u1_i[slot] <= tage_prov_t'(TageTables))
    else $error("TAGE commit meta of slot %0d names no table", slot);
  end

  // A commit with training off, or from a block with TAGE disabled, changes
  // nothing in the tagged tables
  a_untrained_quiet :
  assert property (update_valid_u1_i && !(update_train_u1_i && update_enabled_u1_i) |=> !fire_u2_i)
  else $error("TAGE trained from a commit that may not train it");

  // Allocation and useful counters
  for (genvar t = 0; t < TageTables; t++) begin : g_useful
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      a_forward :
      assert property (fire_u2_i |-> useful_u2_i[t][slot] == useful_i[t][row_u2_i[t]][slot])
      else $error("TAGE T%0d slot %0d useful counter in u2 misses an earlier commit", t + 1, slot);

      if (slot == 0) begin : g_first
        a_alloc_useful_zero :
        assert property (alloc_u2_i[slot][t] |-> useful_i[t][row_u2_i[t]][slot] == '0)
        else $error("TAGE T%0d slot 0 allocates over a nonzero useful counter", t + 1);
      end else begin : g_second
        a_alloc_useful_zero :
        assert property (alloc_u2_i[slot][t] && !reset_slot0_u2_i
                         |-> useful_i[t][row_u2_i[t]][slot] == '0)
        else $error("TAGE T%0d slot %0d allocates over a nonzero useful counter", t + 1, slot);
      end

      a_alloc_useful_zero_at_write :
      assert property (alloc_u2_i[slot][t] |=> useful_i[t][$past(row_u2_i[t])][slot] == '0)
      else $error("TAGE T%0d slot %0d entry is written with a nonzero useful counter", t + 1, slot);

      c_forward :
      cover property (fire_u2_i && $past(
          fire_u2_i
      ) && row_u2_i[t] == $past(
          row_u2_i[t]
      ) && $past(
          useful_wr_u2_i[t][slot]
      ));
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_alloc
    a_alloc_onehot :
    assert property ($onehot0(alloc_u2_i[slot]))
    else $error("TAGE slot %0d allocates in more than one table", slot);

    a_alloc_longer :
    assert property ((alloc_u2_i[slot] & ~longer_u2_i[slot]) == '0)
    else $error("TAGE slot %0d allocates in a table not longer than its provider", slot);
  end

  a_reset_clears :
  assert property (reset_prev_q |-> !useful_left)
  else $error("TAGE useful-counter reset left a nonzero counter");

  a_sweep_clears :
  assert property ($fell(sweep_busy_i) |-> !useful_nonzero)
  else $error("TAGE useful counters not cleared by the sweep");

  a_sweep_state :
  assert property ($fell(sweep_busy_i) |-> alt_use_i == TageAltCtrInit && fail_ctr_i == '0)
  else $error("TAGE counters not set to their initial values by the sweep");

  a_sweep_keeps_lfsr :
  assert property (sweep_busy_i |=> $stable(lfsr_i))
  else $error("TAGE allocation LFSR changed during the sweep");

  a_fail_below_limit :
  assert property (fail_ctr_i != '1)
  else $error("TAGE failed-allocation counter holds its limit");

  a_lfsr_nonzero :
  assert property (lfsr_i != '0)
  else $error("TAGE allocation LFSR is stuck at zero");

  a_reset_on_fail :
  assert property (useful_reset_i |-> alloc_fail_i != '0)
  else $error("TAGE useful-counter reset without a failed allocation");

  a_events_at_u2 :
  assert property (alloc_i != '0 || alloc_fail_i != '0 || useful_reset_i |-> fire_u2_i)
  else $error("TAGE event outside u2");

  // Each slot counts once, as an allocation or a failed one
  a_alloc_count :
  assert property (alloc_i == slot_count_t'(alloc_u2_i[0] != '0) + slot_count_t'(alloc_u2_i[1] != '0))
  else $error("TAGE allocation count %0d differs from the slots that allocate", alloc_i);

  a_fail_count :
  assert property (fire_u2_i |-> alloc_fail_i == slot_count_t'(fail_u2_i[0])
                                                 + slot_count_t'(fail_u2_i[1]))
  else $error("TAGE failed-allocation count %0d differs from the slots that fail", alloc_fail_i);

  a_alloc_or_fail :
  assert property (int'(alloc_i) + int'(alloc_fail_i) <= NumSlots)
  else $error("TAGE counts more allocation decisions than slots");

  a_write_after_u2 :
  assert property (ram_wr_en_u3_i != '0 |-> $past(fire_u2_i) && !sweep_busy_i)
  else $error("TAGE memory write without a commit in u2 the cycle before");

  c_alloc :
  cover property (alloc_i != '0);

  c_alloc_two :
  cover property (alloc_i == slot_count_t'(2));

  c_fail_two :
  cover property (alloc_fail_i == slot_count_t'(2));

  c_useful_reset :
  cover property (useful_reset_i);

  c_reset_then_alloc :
  cover property (reset_slot0_u2_i && fire_u2_i && alloc_u2_i[1] != '0);

endmodule

bind dbp_tage dbp_tage_checker u_tage_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sweep_busy_i(sweep_busy_i),
    .read_s0_i(pred_tage_s0_read_i),
    .pc_s0_i(pred_tage_s0_pc_i),
    .folds_s0_i(hist_tage_s0_folds_i),
    .hit_s1_i({lookup_s1[1].hit, lookup_s1[0].hit}),
    .provider_s1_i(provider_s1),
    .alt_s1_i(alt_s1),
    .alt_use_i(alt_use_ctr),
    .bim_taken_s1_i(pred_tage_s1_bim_taken_i),
    .pred_s2_i(tage_pred_s2_o),
    .update_valid_u1_i(ftq_tage_u1_i.valid),
    .update_train_u1_i(ftq_tage_u1_i.train),
    .update_enabled_u1_i(ftq_tage_u1_i.meta.en.tage),
    .update_provider_u1_i({
      ftq_tage_u1_i.meta.tage.slot[1].provider, ftq_tage_u1_i.meta.tage.slot[0].provider
    }),
    .useful_i(u_train.useful_q),
    .fire_u2_i(u_train.fire_u2),
    .row_u2_i(u_train.plan_u2_q.row),
    .useful_u2_i(u_train.useful_u2_q),
    .alloc_u2_i(u_train.alloc_u2),
    .longer_u2_i({u_train.plan_u2_q.slot[1].longer, u_train.plan_u2_q.slot[0].longer}),
    .useful_wr_u2_i(u_train.useful_wr_u2),
    .reset_slot0_u2_i(u_train.reset_slot0_u2),
    .fail_ctr_i(u_train.fail_ctr_q),
    .lfsr_i(u_train.lfsr_q),
    .ram_wr_en_u3_i(ram_u3_wr_en),
    .alloc_i(tage_alloc_o),
    .alloc_fail_i(tage_alloc_fail_o),
    .useful_reset_i(tage_useful_reset_o),
    .fail_u2_i({u_train.result_u2[1].fail, u_train.result_u2[0].fail})
);
