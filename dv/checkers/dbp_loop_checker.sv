// Loop predictor assertions

module dbp_loop_checker
  import dbp_pkg::*;
(
  input logic                                           clk_i,
  input logic                                           rst_ni,
  input logic                                           sweep_busy_i,
  input logic                                           pred_loop_s1_valid_i,
  input logic                                           pred_loop_s2_valid_i,
  input logic        [   NumSlots-1:0]                  pred_loop_s2_update_i,
  input logic        [   NumSlots-1:0]                  pred_loop_s2_taken_i,
  input logic                                           pred_loop_s3_valid_i,
  input logic                                           ftq_loop_read_valid_i,
  input ftq_idx_t                                       ftq_loop_read_idx_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input restore_t                                       ftq_loop_restore_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input loop_s2_t                                       loop_pred_s2_o,
  input slot_count_t                                    loop_alloc_o,
  input logic        [LoopEntries-1:0]                  train_valid,
  input loop_tag_t   [LoopEntries-1:0]                  train_tag,
  input logic        [LoopEntries-1:0]                  train_alloc_u2,
  input logic        [   NumSlots-1:0]                  slot_alloc_u2,
  input loop_count_t [LoopEntries-1:0]                  spec_q,
  input logic        [   NumSlots-1:0][LoopEntries-1:0] hit_s1,
  input logic        [   NumSlots-1:0][LoopEntries-1:0] hit_s2_q,
  input logic        [LoopEntries-1:0]                  apply_s2,
  input logic                                           restore_cond,
  input logic        [   NumSlots-1:0]                  restore_apply
);

  logic duplicate_tag;
  logic past_valid_q;
  logic read_valid_q;
  ftq_idx_t read_idx_q;

  // Compare every pair of valid entries
  always_comb begin
    duplicate_tag = 1'b0;
    for (int unsigned first = 0; first < LoopEntries; first++) begin
      for (int unsigned second = first + 1; second < LoopEntries; second++) begin
        if (train_valid[first] && train_valid[second] && (train_tag[first] == train_tag[second]))
        begin
          duplicate_tag = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // Remember the checkpoint read for the restore of the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_idx_q   <= '0;
    end else begin
      read_valid_q <= ftq_loop_read_valid_i;
      read_idx_q   <= ftq_loop_read_idx_i;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // The design resets asynchronously, and the assertions only sample it
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Table invariants
  a_unique_tags :
  assert property (!duplicate_tag)
  else $error("two valid loop entries share a tag");

  a_s1_slots_apart :
  assert property (!(|(hit_s1[0] & hit_s1[1])))
  else $error("both slots of a block hit one loop entry");

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    a_s1_one_hit :
    assert property ($onehot0(hit_s1[slot]))
    else $error("slot %0d hits several loop entries", slot);

    a_s2_hit_matches_output :
    assert property ((|hit_s2_q[slot]) == loop_pred_s2_o[slot].hit
                     && (!loop_pred_s2_o[slot].hit || hit_s2_q[slot][loop_pred_s2_o[slot].idx]))
    else $error("slot %0d s2 hit vector disagrees with the lookup result", slot);

    c_confident_exit :
    cover property (pred_loop_s2_valid_i && pred_loop_s2_update_i[slot]
                    && loop_pred_s2_o[slot].confident
                    && (pred_loop_s2_taken_i[slot] == loop_pred_s2_o[slot].taken)
                    && apply_s2[loop_pred_s2_o[slot].idx] && (spec_q != '0));
  end

  // Stage rules the prediction pipeline must keep
  a_update_in_valid_s2 :
  assert property (|pred_loop_s2_update_i |-> pred_loop_s2_valid_i)
  else $error("s2 update without a valid s2 block");

  a_slot1_reached :
  assert property (pred_loop_s2_update_i[0] && pred_loop_s2_update_i[1]
                   |-> !pred_loop_s2_taken_i[0])
  else $error("slot 1 updated behind a taken slot 0");

  a_redirect_squashes :
  assert property (ftq_loop_read_valid_i |-> !pred_loop_s2_valid_i && !pred_loop_s3_valid_i)
  else $error("s2 or s3 block valid in the cycle of a redirect");

  a_restore_stages_empty :
  assert property (ftq_loop_restore_i.valid |-> !pred_loop_s1_valid_i && !pred_loop_s2_valid_i)
  else $error("s1 or s2 block valid in the cycle of a restore");

  // Each restore comes in the cycle after its checkpoint read, for the same entry
  a_restore_after_read :
  assert property (ftq_loop_restore_i.valid == read_valid_q
                   && (!read_valid_q || ftq_loop_restore_i.idx == read_idx_q))
  else $error("restore not in the cycle after its checkpoint read");

  // Speculative counts
  for (genvar entry = 0; entry < LoopEntries; entry++) begin : g_entry
    a_alloc_clears_count :
    assert property (train_alloc_u2[entry] |=> spec_q[entry] == '0)
    else $error("loop entry %0d allocated with a nonzero speculative count", entry);
  end

  a_sweep_clears :
  assert property (sweep_busy_i |=> spec_q == '0 && train_valid == '0)
  else $error("loop table not clear after a sweep cycle");

  a_voided_applies_nothing :
  assert property (ftq_loop_restore_i.valid && ftq_loop_restore_i.voided |-> restore_apply == '0)
  else $error("voided entry applies outcomes on restore");

  // A block without a valid s1 lookup reaches s2 as a miss
  a_invalid_s1_misses :
  assert property (past_valid_q && !$past(pred_loop_s1_valid_i) |->
                   hit_s2_q == '0 && loop_pred_s2_o[0].hit == 1'b0 && loop_pred_s2_o[1].hit == 1'b0)
  else $error("s2 holds a loop hit without a valid s1 lookup");

  // Outputs
  a_alloc_event :
  assert property (past_valid_q |-> loop_alloc_o == $past(
      sweep_busy_i ? 2'd0 : slot_count_t'(slot_alloc_u2[0]) + slot_count_t'(slot_alloc_u2[1])
  ))
  else $error("allocation count does not follow the u2 allocations");

  a_outputs_known :
  assert property (!$isunknown({loop_pred_s2_o, loop_alloc_o}))
  else $error("loop predictor output unknown");

  // Cases the tests must reach
  c_forward_into_s1 :
  cover property (pred_loop_s1_valid_i && |(apply_s2 & (hit_s1[0] | hit_s1[1])));

  c_restore_meets_alloc :
  cover property (ftq_loop_restore_i.valid && |train_alloc_u2);

  c_restore_both_slots :
  cover property (ftq_loop_restore_i.valid && &restore_apply);

  c_restore_non_branch :
  cover property (ftq_loop_restore_i.valid && !restore_cond && |restore_apply);

  c_restore_voided :
  cover property (ftq_loop_restore_i.valid && ftq_loop_restore_i.voided);

  c_alloc_both_slots :
  cover property (loop_alloc_o == 2'd2);

endmodule

bind dbp_loop dbp_loop_checker u_dbp_loop_checker (
  .clk_i                   (clk_i),
  .rst_ni                  (rst_ni),
  .sweep_busy_i            (sweep_busy_i),
  .pred_loop_s1_valid_i    (pred_loop_s1_valid_i),
  .pred_loop_s2_valid_i    (pred_loop_s2_valid_i),
  .pred_loop_s2_update_i   (pred_loop_s2_update_i),
  .pred_loop_s2_taken_i    (pred_loop_s2_taken_i),
  .pred_loop_s3_valid_i    (pred_loop_s3_valid_i),
  .ftq_loop_read_valid_i   (ftq_loop_read_valid_i),
  .ftq_loop_read_idx_i     (ftq_loop_read_idx_i),
  .ftq_loop_restore_i      (ftq_loop_restore_i),
  .loop_pred_s2_o          (loop_pred_s2_o),
  .loop_alloc_o            (loop_alloc_o),
  .train_valid             (train_valid),
  .train_tag               (train_tag),
  .train_alloc_u2          (train_alloc_u2),
  .slot_alloc_u2           ({|u_train.alloc1_u2, |u_train.alloc0_u2}),
  .spec_q                  (spec_q),
  .hit_s1                  (hit_s1),
  .hit_s2_q                (hit_s2_q),
  .apply_s2                (apply_s2),
  .restore_cond            (restore_cond),
  .restore_apply           (restore_apply)
);
