// Global history manager checker

module dbp_hist_checker
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports of the history manager, the bits and outgoing fields in part unchecked
    input logic       pred_hist_s0_fire_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input hist_bits_t pred_hist_s0_bits_i,
    input path_step_t pred_hist_s0_path_i,
    input hist_snap_t hist_pred_s0_snap_o,
    input logic       pred_hist_s2_override_i,
    input hist_snap_t pred_hist_s2_snap_i,
    input hist_bits_t pred_hist_s2_bits_i,
    input path_step_t pred_hist_s2_path_i,
    input logic       pred_hist_s3_valid_i,
    input ftq_idx_t   pred_hist_s3_idx_i,
    input hist_snap_t pred_hist_s3_snap_i,
    input logic       ftq_hist_read_valid_i,
    input ftq_idx_t   ftq_hist_read_idx_i,
    input restore_t   ftq_hist_restore_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // History state
    input logic         [    GhrLen-1:0]                  ghr_q,
    input ghr_ptr_t                                       head_q,
    input folds_t                                         folds_q,
    input logic         [TageTables-1:0][   NumSlots-1:0] outgoing_q,
    input itp_folds_t                                     itp_folds_q,
    input logic         [ ItpTables-1:0][   NumSlots-1:0] itp_outgoing_q,
    input path_t                                          path_q,
    input hist_snap_t                                     restore_snap,
    input slot_layout_t                                   restore_layout,
    input logic         [TageTables-1:0][HistOutBits-1:0] complete_outgoing,
    input logic         [ ItpTables-1:0][HistOutBits-1:0] itp_complete_outgoing,
    input logic                                           write_valid_q,
    input ghr_ptr_t                                       write_base_q,
    input logic         [2*NumSlots-1:0]                  write_bits_q,
    input logic         [           2:0]                  write_count_q
);

  typedef logic [TageTables-1:0][NumSlots-1:0] table_outgoing_t;
  typedef logic [TageTables-1:0][HistOutBits-1:0] table_stored_t;
  typedef logic [ItpTables-1:0][NumSlots-1:0] itp_table_outgoing_t;
  typedef logic [ItpTables-1:0][HistOutBits-1:0] itp_table_stored_t;

  // Tables short enough to keep their outgoing bits in the folds
  function automatic bit exact_fold(int unsigned length, int unsigned idx_width,
                                    int unsigned tag_width);
    return length <= idx_width && length <= tag_width - 1;
  endfunction

  function automatic bit exact_table(int unsigned table_idx);
    return exact_fold(tage_hist_len(table_idx), TageIdxWidth, tage_tag_width(table_idx));
  endfunction

  function automatic bit exact_itp_table(int unsigned table_idx);
    return exact_fold(itp_hist_len(table_idx), ItpIdxWidth, itp_tag_width(table_idx));
  endfunction

  // History bit j, with prefix_count new bits in front of the history at head
  function automatic logic history_bit(logic [GhrLen-1:0] ghr, ghr_ptr_t head,
                                       int unsigned prefix_count, logic [NumSlots-1:0] prefix_bits,
                                       int unsigned j);
    if (j < prefix_count) begin
      return prefix_bits[prefix_count-1-j];
    end
    return ghr[(int'(head)+j-prefix_count)%GhrLen];
  endfunction

  // History with the write still pending applied
  function automatic logic [GhrLen-1:0] written_history(logic [GhrLen-1:0] ghr, logic valid,
                                                        ghr_ptr_t base, logic [2*NumSlots-1:0] bits,
                                                        logic [2:0] count);
    logic [GhrLen-1:0] result;
    result = ghr;
    if (valid) begin
      for (int unsigned step = 0; step < count; step++) begin
        result[(int'(base)+GhrLen-1-step)%GhrLen] = bits[step];
      end
    end
    return result;
  endfunction

  // Fold every table's history straight from the history bits
  function automatic folds_t direct_folds(logic [GhrLen-1:0] ghr, ghr_ptr_t head,
                                          int unsigned prefix_count,
                                          logic [NumSlots-1:0] prefix_bits);
    folds_t result;
    int unsigned length;
    int unsigned tag_width;
    logic h;
    result = '0;
    for (int unsigned table_idx = 0; table_idx < TageTables; table_idx++) begin
      length    = tage_hist_len(table_idx);
      tag_width = tage_tag_width(table_idx);
      for (int unsigned j = 0; j < length; j++) begin
        h = history_bit(ghr, head, prefix_count, prefix_bits, j);
        result[table_idx].idx[j%TageIdxWidth] ^= h;
        result[table_idx].tag[j%tag_width] ^= h;
        result[table_idx].tag_short[j%(tag_width-1)] ^= h;
      end
    end
    return result;
  endfunction

  // Fold every ITP table's history straight from the history bits
  function automatic itp_folds_t direct_itp_folds(logic [GhrLen-1:0] ghr, ghr_ptr_t head,
                                                  int unsigned prefix_count,
                                                  logic [NumSlots-1:0] prefix_bits);
    itp_folds_t result;
    int unsigned length;
    int unsigned tag_width;
    logic h;
    result = '0;
    for (int unsigned table_idx = 0; table_idx < ItpTables; table_idx++) begin
      length    = itp_hist_len(table_idx);
      tag_width = itp_tag_width(table_idx);
      for (int unsigned j = 0; j < length; j++) begin
        h = history_bit(ghr, head, prefix_count, prefix_bits, j);
        result[table_idx].idx[j%ItpIdxWidth] ^= h;
        result[table_idx].tag[j%tag_width] ^= h;
        result[table_idx].tag_short[j%(tag_width-1)] ^= h;
      end
    end
    return result;
  endfunction

  // Outgoing bits of the next shifts, read straight from the history
  function automatic table_stored_t direct_outgoing(logic [GhrLen-1:0] ghr, ghr_ptr_t head);
    table_stored_t result;
    int unsigned   length;
    result = '0;
    for (int unsigned table_idx = 0; table_idx < TageTables; table_idx++) begin
      if (!exact_table(table_idx)) begin
        length = tage_hist_len(table_idx);
        for (int unsigned step = 0; step < HistOutBits; step++) begin
          result[table_idx][step] = ghr[(int'(head)+length-1-step)%GhrLen];
        end
      end
    end
    return result;
  endfunction

  function automatic itp_table_stored_t direct_itp_outgoing(logic [GhrLen-1:0] ghr, ghr_ptr_t head);
    itp_table_stored_t result;
    int unsigned length;
    result = '0;
    for (int unsigned table_idx = 0; table_idx < ItpTables; table_idx++) begin
      if (!exact_itp_table(table_idx)) begin
        length = itp_hist_len(table_idx);
        for (int unsigned step = 0; step < HistOutBits; step++) begin
          result[table_idx][step] = ghr[(int'(head)+length-1-step)%GhrLen];
        end
      end
    end
    return result;
  endfunction

  // Keep the outgoing bits of the next cycle's shifts only
  function automatic table_outgoing_t next_outgoing(table_stored_t stored);
    table_outgoing_t result;
    for (int unsigned table_idx = 0; table_idx < TageTables; table_idx++) begin
      result[table_idx] = stored[table_idx][NumSlots-1:0];
    end
    return result;
  endfunction

  function automatic itp_table_outgoing_t next_itp_outgoing(itp_table_stored_t stored);
    itp_table_outgoing_t result;
    for (int unsigned table_idx = 0; table_idx < ItpTables; table_idx++) begin
      result[table_idx] = stored[table_idx][NumSlots-1:0];
    end
    return result;
  endfunction

  restore_t restore;
  logic restore_valid;
  logic read_valid_seen_q;
  ftq_idx_t read_idx_seen_q;
  logic shift_seen_q;
  logic redirect_seen_q;
  logic [1:0] shift_count_seen_q;
  ghr_ptr_t head_seen_q;
  folds_t folds_seen_q;
  itp_folds_t itp_folds_seen_q;
  logic [GhrLen-1:0] history;
  int unsigned expected_count;
  logic [NumSlots-1:0] expected_bits;
  logic slot_at_offset;
  folds_t state_folds;
  table_stored_t state_outgoing;
  folds_t override_folds;
  folds_t s3_folds;
  table_stored_t s3_outgoing;
  folds_t checkpoint_folds;
  table_stored_t checkpoint_outgoing;
  folds_t bypass_folds;
  itp_folds_t state_itp_folds;
  itp_table_stored_t state_itp_outgoing;
  itp_folds_t override_itp_folds;
  itp_folds_t s3_itp_folds;
  itp_table_stored_t s3_itp_outgoing;
  itp_folds_t checkpoint_itp_folds;
  itp_table_stored_t checkpoint_itp_outgoing;
  itp_folds_t bypass_itp_folds;

  // Path history as the rules give it
  path_step_t restore_path_step;
  path_t restored_path;
  path_step_t s0_path_step;
  path_t path_expected_next;
  path_t path_expected_q;
  path_t written_path_q[FtqDepth];

  assign restore = ftq_hist_restore_i;
  assign restore_valid = restore.valid;

  // Remember the last cycle's state and what happened in it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_seen_q       <= 1'b0;
      redirect_seen_q    <= 1'b0;
      shift_count_seen_q <= '0;
      head_seen_q        <= '0;
      folds_seen_q       <= '0;
      itp_folds_seen_q   <= '0;
    end else begin
      shift_seen_q <= pred_hist_s0_fire_i && !restore_valid && !pred_hist_s2_override_i &&
          !ftq_hist_read_valid_i;
      redirect_seen_q <= ftq_hist_read_valid_i;
      shift_count_seen_q <= pred_hist_s0_bits_i.count;
      head_seen_q <= head_q;
      folds_seen_q <= folds_q;
      itp_folds_seen_q <= itp_folds_q;
    end
  end

  // Remember the checkpoint read for the restore of the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_seen_q <= 1'b0;
      read_idx_seen_q   <= '0;
    end else begin
      read_valid_seen_q <= ftq_hist_read_valid_i;
      read_idx_seen_q   <= ftq_hist_read_idx_i;
    end
  end

  // Recount the redirected block's bits in slot order
  always_comb begin
    expected_count = 0;
    expected_bits  = '0;
    slot_at_offset = 1'b0;
    if (!restore.voided) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (restore_layout.valid[slot] && restore_layout.cond[slot] &&
            restore_layout.offset[slot] < restore.offset && expected_count < NumSlots) begin
          expected_bits[expected_count] = 1'b0;
          expected_count++;
        end
        if (restore_layout.valid[slot] && restore_layout.offset[slot] == restore.offset) begin
          slot_at_offset = 1'b1;
        end
      end
      if (restore.kind == CfiCond && slot_at_offset && expected_count < NumSlots) begin
        expected_bits[expected_count] = restore.taken;
        expected_count++;
      end
    end
  end

  // Recompute the folds and outgoing bits from the history bits
  always_comb begin
    history = written_history(ghr_q, write_valid_q, write_base_q, write_bits_q, write_count_q);
    state_folds = direct_folds(history, head_q, 0, '0);
    state_outgoing = direct_outgoing(history, head_q);
    override_folds = direct_folds(history, pred_hist_s2_snap_i.head, 0, '0);
    s3_folds = direct_folds(history, pred_hist_s3_snap_i.head, 0, '0);
    s3_outgoing = direct_outgoing(history, pred_hist_s3_snap_i.head);
    checkpoint_folds = direct_folds(history, restore_snap.head, 0, '0);
    checkpoint_outgoing = direct_outgoing(history, restore_snap.head);
    bypass_folds = direct_folds(history, restore_snap.head, expected_count, expected_bits);
    state_itp_folds = direct_itp_folds(history, head_q, 0, '0);
    state_itp_outgoing = direct_itp_outgoing(history, head_q);
    override_itp_folds = direct_itp_folds(history, pred_hist_s2_snap_i.head, 0, '0);
    s3_itp_folds = direct_itp_folds(history, pred_hist_s3_snap_i.head, 0, '0);
    s3_itp_outgoing = direct_itp_outgoing(history, pred_hist_s3_snap_i.head);
    checkpoint_itp_folds = direct_itp_folds(history, restore_snap.head, 0, '0);
    checkpoint_itp_outgoing = direct_itp_outgoing(history, restore_snap.head);
    bypass_itp_folds = direct_itp_folds(history, restore_snap.head, expected_count, expected_bits);
  end

  // Step the redirected block's checkpoint path by its taken target
  assign restore_path_step.taken = restore.taken && restore.kind != CfiNone && !restore.voided;
  assign restore_path_step.target = restore.target;
  assign restored_path = path_shift(restore_snap.path, restore_path_step);

  // Step the path by the source that each cycle names
  assign s0_path_step.taken = pred_hist_s0_fire_i && pred_hist_s0_path_i.taken;
  assign s0_path_step.target = pred_hist_s0_path_i.target;

  always_comb begin
    if (ftq_hist_read_valid_i) begin
      path_expected_next = path_q;
    end else if (restore_valid) begin
      path_expected_next = path_shift(restored_path, s0_path_step);
    end else if (pred_hist_s2_override_i) begin
      path_expected_next = path_shift(pred_hist_s2_snap_i.path, pred_hist_s2_path_i);
    end else begin
      path_expected_next = path_shift(path_q, s0_path_step);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_expected_q <= '0;
    end else begin
      path_expected_q <= path_expected_next;
    end
  end

  // Keep the path of every checkpoint written
  always_ff @(posedge clk_i) begin
    if (pred_hist_s3_valid_i) begin
      written_path_q[pred_hist_s3_idx_i] <= pred_hist_s3_snap_i.path;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Inputs: at most two bits a block, and the stage rules of the pipeline
  a_s0_bits_count :
  assert property (pred_hist_s0_fire_i |-> pred_hist_s0_bits_i.count <= 2'd2)
  else $error("s0 block shifts more than two bits");

  a_s2_bits_count :
  assert property (pred_hist_s2_override_i |-> pred_hist_s2_bits_i.count <= 2'd2)
  else $error("overriding block shifts more than two bits");

  a_no_fire_on_redirect :
  assert property (ftq_hist_read_valid_i |-> !pred_hist_s0_fire_i)
  else $error("s0 fired in a redirect cycle");

  a_no_fire_on_override :
  assert property (pred_hist_s2_override_i |-> !pred_hist_s0_fire_i)
  else $error("s0 fired in an override cycle");

  a_no_s3_on_redirect :
  assert property (ftq_hist_read_valid_i |-> !pred_hist_s3_valid_i)
  else $error("s3 wrote a checkpoint in a redirect cycle");

  a_no_override_after_redirect :
  assert property (restore_valid |-> !pred_hist_s2_override_i)
  else $error("override in the cycle after a redirect");

  a_restore_after_read :
  assert property (
    restore_valid == read_valid_seen_q &&
      (!read_valid_seen_q || restore.idx == read_idx_seen_q))
  else $error("restore not in the cycle after its checkpoint read");

  // Snapshots handed back must match the history behind their own head
  a_override_snapshot :
  assert property (
    pred_hist_s2_override_i && !restore_valid && !ftq_hist_read_valid_i
      |-> pred_hist_s2_snap_i.folds == override_folds &&
      pred_hist_s2_snap_i.itp_folds == override_itp_folds)
  else $error("override snapshot does not match the history at its head");

  a_s3_snapshot :
  assert property (
    pred_hist_s3_valid_i |-> pred_hist_s3_snap_i.folds == s3_folds &&
      pred_hist_s3_snap_i.itp_folds == s3_itp_folds)
  else $error("s3 snapshot does not match the history at its head");

  a_checkpoint_read :
  assert property (
    restore_valid |-> restore_snap.folds == checkpoint_folds &&
      restore_snap.outgoing == checkpoint_outgoing &&
      restore_snap.itp_folds == checkpoint_itp_folds &&
      restore_snap.itp_outgoing == checkpoint_itp_outgoing)
  else $error("checkpoint read does not match the history at its head");

  a_checkpoint_path :
  assert property (restore_valid |-> restore_snap.path == written_path_q[restore.idx])
  else $error("checkpoint read returned another path than the one written");

  // Registered folds and outgoing bits agree with the history every cycle
  a_folds_match_history :
  assert property (folds_q == state_folds)
  else $error("folded registers differ from the history");

  a_outgoing_match_history :
  assert property (outgoing_q == next_outgoing(state_outgoing))
  else $error("outgoing bits differ from the history");

  a_itp_folds_match_history :
  assert property (itp_folds_q == state_itp_folds)
  else $error("ITP folded registers differ from the history");

  a_itp_outgoing_match_history :
  assert property (itp_outgoing_q == next_itp_outgoing(state_itp_outgoing))
  else $error("ITP outgoing bits differ from the history");

  // Checkpoint writes carry every outgoing bit a restore can use
  a_checkpoint_complete :
  assert property (
    pred_hist_s3_valid_i |-> complete_outgoing == s3_outgoing &&
      itp_complete_outgoing == s3_itp_outgoing)
  else $error("checkpoint outgoing bits differ from the history");

  // The path register follows the s0, override and redirect steps
  a_path_step :
  assert property (path_q == path_expected_q)
  else $error("path history differs from the steps applied to it");

  // The corrected block sees the checkpoint shifted by the actual bits
  a_restore_bypass :
  assert property (
    restore_valid |-> hist_pred_s0_snap_o.head == restore_snap.head - ghr_ptr_t'(expected_count)
      && hist_pred_s0_snap_o.folds == bypass_folds &&
      hist_pred_s0_snap_o.itp_folds == bypass_itp_folds &&
      hist_pred_s0_snap_o.path == restored_path)
  else $error("restored history differs from the checkpoint and actual bits");

  // Without a restore the block sees the registered state
  a_snapshot_state :
  assert property (
    !restore_valid |-> hist_pred_s0_snap_o.head == head_q &&
      hist_pred_s0_snap_o.folds == folds_q && hist_pred_s0_snap_o.itp_folds == itp_folds_q &&
      hist_pred_s0_snap_o.path == path_q)
  else $error("s0 snapshot differs from the registered history");

  a_snapshot_no_outgoing :
  assert property (hist_pred_s0_snap_o.outgoing == '0 && hist_pred_s0_snap_o.itp_outgoing == '0)
  else $error("s0 snapshot carries outgoing bits");

  // The head moves by the shifted bits, and a redirect cycle changes nothing
  a_head_shift :
  assert property (shift_seen_q |-> head_q == head_seen_q - ghr_ptr_t'(shift_count_seen_q))
  else $error("head did not move by the shifted bits");

  a_redirect_holds_state :
  assert property (
    redirect_seen_q |-> head_q == head_seen_q && folds_q == folds_seen_q &&
      itp_folds_q == itp_folds_seen_q && !write_valid_q)
  else $error("history changed in a redirect cycle");

  // Restore corners
  c_restore_four_bits :
  cover property (
    restore_valid && expected_count == 2 && pred_hist_s0_fire_i &&
      pred_hist_s0_bits_i.count == 2'd2);

  c_restore_then_two_bits :
  cover property (
    restore_valid && expected_count == 2 && pred_hist_s0_fire_i &&
      pred_hist_s0_bits_i.count == 2'd2 ##1 pred_hist_s0_fire_i &&
      pred_hist_s0_bits_i.count == 2'd2);

  c_restore_voided :
  cover property (restore_valid && restore.voided);

  c_back_to_back_redirects :
  cover property (ftq_hist_read_valid_i ##1 ftq_hist_read_valid_i);

  c_override_two_bits :
  cover property (pred_hist_s2_override_i && pred_hist_s2_bits_i.count == 2'd2);

  // Path corners
  c_restore_path_taken :
  cover property (restore_valid && restore_path_step.taken && s0_path_step.taken);

  c_restore_path_not_taken :
  cover property (restore_valid && !restore_path_step.taken && s0_path_step.taken);

  c_override_path_taken :
  cover property (pred_hist_s2_override_i && pred_hist_s2_path_i.taken);

endmodule

bind dbp_hist dbp_hist_checker u_dbp_hist_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .pred_hist_s0_fire_i    (pred_hist_s0_fire_i),
    .pred_hist_s0_bits_i    (pred_hist_s0_bits_i),
    .pred_hist_s0_path_i    (pred_hist_s0_path_i),
    .hist_pred_s0_snap_o    (hist_pred_s0_snap_o),
    .pred_hist_s2_override_i(pred_hist_s2_override_i),
    .pred_hist_s2_snap_i    (pred_hist_s2_snap_i),
    .pred_hist_s2_bits_i    (pred_hist_s2_bits_i),
    .pred_hist_s2_path_i    (pred_hist_s2_path_i),
    .pred_hist_s3_valid_i   (pred_hist_s3_valid_i),
    .pred_hist_s3_idx_i     (pred_hist_s3_idx_i),
    .pred_hist_s3_snap_i    (pred_hist_s3_snap_i),
    .ftq_hist_read_valid_i  (ftq_hist_read_valid_i),
    .ftq_hist_read_idx_i    (ftq_hist_read_idx_i),
    .ftq_hist_restore_i     (ftq_hist_restore_i),
    .ghr_q                  (ghr_q),
    .head_q                 (head_q),
    .folds_q                (folds_q),
    .outgoing_q             (outgoing_q),
    .itp_folds_q            (itp_folds_q),
    .itp_outgoing_q         (itp_outgoing_q),
    .path_q                 (path_q),
    .restore_snap           (restore_snap),
    .restore_layout         (restore_layout),
    .complete_outgoing      (complete_outgoing),
    .itp_complete_outgoing  (itp_complete_outgoing),
    .write_valid_q          (write_valid_q),
    .write_base_q           (write_base_q),
    .write_bits_q           (write_bits_q),
    .write_count_q          (write_count_q)
);
