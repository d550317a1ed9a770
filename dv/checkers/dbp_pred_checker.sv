// Prediction stage assertions

module dbp_pred_checker
  import dbp_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        sweep_busy_i,
    input restart_t    restart_i,
    input logic        room_i,
    input logic        room_last_i,
    input ftq_idx_t    ftq_idx_i,
    input logic        valid_s0_i,
    input logic        first_s0_i,
    input pc_t         pc_s0_i,
    input block_pred_t guess_s0_i,
    input logic        fire_s0_i,
    input logic        valid_s1_i,
    input btb_lookup_t btb_s1_i,
    input pred_s1_t    s1_i,
    input logic        valid_s2_i,
    input block_pred_t guess_s2_i,
    input pred_s2_t    s2_i,
    input logic        valid_s3_i,
    input logic        s3_valid_i,
    input ftq_idx_t    s3_idx_i,
    input final_pred_t s3_final_i,

    // Enables, read enables and events
    input ctrl_en_t                  en_i,
    input logic                      running_i,
    input logic                      tbl_read_i,
    input logic                      tage_read_i,
    input logic                      itp_read_i,
    // Only some fields of the carried enables, the meta, the observation and
    // the s2 slots have rules here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_en_t                  en_s1_i,
    input ctrl_en_t                  en_s2_i,
    input ftq_meta_t                 s3_meta_i,
    input block_obs_t                s3_obs_i,
    input hist_snap_t                snap_s0_i,
    input btb_slot_t  [NumSlots-1:0] slot_s2_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Final block inputs at s2 and the path steps
    input pc_t                       start_pc_s2_i,
    input logic                      third_s2_i,
    input pc_t        [NumSlots-1:0] slot_target_s2_i,
    input logic       [NumSlots-1:0] slot_taken_s2_i,
    input itp_s2_t                   itp_s2_i,
    input path_step_t                path_s0_i,
    input path_step_t                path_s2_i,

    input logic                       ubtb_train_i,
    input logic                       loop_s1_valid_i,
    input logic        [NumSlots-1:0] loop_s2_update_i,
    input logic                       ras_s2_valid_i,
    input logic                       ras_s2_en_i,
    input ras_op_e                    ras_s2_op_i,
    input logic                       ras_s2_underflow_i,
    input logic                       evt_block_i,
    input logic                       evt_override_i,
    input slot_count_t                evt_loop_override_i,
    input logic                       evt_ras_underflow_i,
    input logic                       evt_itp_provided_i
);

  typedef logic [NumSlots-1:0] slot_mask_t;

  // Stack operation of a control-flow kind, a direct or an indirect call pushing
  function automatic ras_op_e kind_op(cfi_kind_e kind);
    case (kind)
      CfiCall, CfiIcall: return RasPush;
      CfiRet:            return RasPop;
      CfiPopPush:        return RasPopPush;
      default:           return RasNone;
    endcase
  endfunction

  logic room_ok;
  logic override;
  logic final_taken_slot;
  slot_count_t loop_used_count;
  logic [NumSlots-1:0] base_taken_s3;
  slot_mask_t indirect_s2;
  slot_mask_t itp_slot_s2;
  slot_mask_t ends_at_s2;
  pc_t [NumSlots-1:0] expect_target_s2;
  block_pred_t expect_pred_s2;
  logic expect_itp_provided_s2;
  ras_op_e expect_ras_op_s2;
  itp_meta_t expect_itp_meta_s2;
  pc_t indirect_btb_target_s2;

  assign room_ok  = room_i || (first_s0_i && room_last_i);
  assign override = s2_i.valid && s2_i.mismatch;

  // Find a taken slot at the final end offset
  always_comb begin
    final_taken_slot = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (s3_final_i.slot_valid[slot] && s3_final_i.slot_taken[slot]
          && s3_final_i.slot_offset[slot] == s3_final_i.pred.end_offset) begin
        final_taken_slot = 1'b1;
      end
    end
  end

  // Count the loop-provided slots and take the bimodal direction of each slot
  // from the counters recorded in the meta
  always_comb begin
    loop_used_count = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      loop_used_count += slot_count_t'(s3_meta_i.loop.used[slot]);
      base_taken_s3[slot] = s3_meta_i.bim.ctr[s3_final_i.slot_offset[slot]][BimCtrWidth-1];
    end
  end

  // Find the indirect slot and the slots that take the ITP target
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      indirect_s2[slot] = slot_s2_i[slot].valid
                          && (slot_s2_i[slot].kind == CfiIjump || slot_s2_i[slot].kind == CfiIcall);
    end
    if (indirect_s2[0]) begin
      indirect_s2[1] = 1'b0;
    end
    itp_slot_s2 = indirect_s2 & {NumSlots{en_s2_i.itp && itp_s2_i.hit}};
  end

  // Rebuild the final block from the slot directions and targets
  always_comb begin
    ends_at_s2 = '0;
    expect_ras_op_s2 = RasNone;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      expect_target_s2[slot] = itp_slot_s2[slot] ? itp_s2_i.target : slot_target_s2_i[slot];
    end
    expect_pred_s2 = '0;
    if (slot_taken_s2_i[0]) begin
      ends_at_s2[0] = 1'b1;
      expect_pred_s2.next_pc = expect_target_s2[0];
      expect_pred_s2.end_offset = slot_s2_i[0].offset;
      expect_pred_s2.taken = 1'b1;
      expect_pred_s2.kind = slot_s2_i[0].kind;
      expect_pred_s2.rvc = slot_s2_i[0].rvc;
    end else if (slot_taken_s2_i[1]) begin
      ends_at_s2[1] = 1'b1;
      expect_pred_s2.next_pc = expect_target_s2[1];
      expect_pred_s2.end_offset = slot_s2_i[1].offset;
      expect_pred_s2.taken = 1'b1;
      expect_pred_s2.kind = slot_s2_i[1].kind;
      expect_pred_s2.rvc = slot_s2_i[1].rvc;
    end else if (third_s2_i) begin
      expect_pred_s2.next_pc = {start_pc_s2_i[PcWidth-1:OffsetWidth], slot_s2_i[1].offset}
                               + (slot_s2_i[1].rvc ? pc_t'(1) : pc_t'(2));
      expect_pred_s2.end_offset = slot_s2_i[1].offset;
    end else begin
      expect_pred_s2.next_pc = next_chunk_pc(start_pc_s2_i);
      expect_pred_s2.end_offset = offset_t'(LastOffset);
    end

    // Add one history bit per conditional slot reached
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_s2_i[slot].valid && slot_s2_i[slot].kind == CfiCond
          && (slot == 0 || !slot_taken_s2_i[0])) begin
        expect_pred_s2.hist.bits[expect_pred_s2.hist.count[0]] = slot_taken_s2_i[slot];
        expect_pred_s2.hist.count += 2'd1;
      end
      if (ends_at_s2[slot]) begin
        expect_ras_op_s2 = kind_op(slot_s2_i[slot].kind);
      end
    end
    expect_itp_provided_s2 = |(ends_at_s2 & itp_slot_s2);
  end

  // ITP meta with the BTB target of the indirect slot as the alternate's
  // when no alternate hits
  always_comb begin
    indirect_btb_target_s2 = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (indirect_s2[slot]) begin
        indirect_btb_target_s2 = slot_s2_i[slot].target;
      end
    end
    expect_itp_meta_s2 = '0;
    if (en_s2_i.itp) begin
      expect_itp_meta_s2 = itp_s2_i.meta;
      if (itp_s2_i.meta.alt == '0) begin
        expect_itp_meta_s2.alt_target = indirect_btb_target_s2;
      end
    end
  end

  logic in_reset;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset = !rst_ni;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // The formatter breaks lines inside $past, so the properties keep their own layout.
  // verilog_format: off

  // s0 fire and room
  a_fire_allowed :
  assert property (fire_s0_i |-> valid_s0_i && room_ok && !restart_i.valid
                                 && !s2_i.mismatch && !sweep_busy_i)
  else $error("s0 fired without a valid block, room, or against a restart or override");

  a_fire_no_stall :
  assert property (valid_s0_i && room_ok && !restart_i.valid && !s2_i.mismatch
                   && !sweep_busy_i |-> fire_s0_i)
  else $error("s0 held a block that could fire");

  // PC register
  a_restart_load :
  assert property (restart_i.valid |=> valid_s0_i && first_s0_i
                                       && pc_s0_i == $past(restart_i.target))
  else $error("restart target not loaded into the PC register");

  a_override_load :
  assert property (override && !restart_i.valid |=> pc_s0_i == $past(s2_i.pred.next_pc)
                                                   && !first_s0_i)
  else $error("override next PC not loaded into the PC register");

  a_fire_load :
  assert property (fire_s0_i |=> pc_s0_i == $past(guess_s0_i.next_pc) && !first_s0_i)
  else $error("guessed next PC not loaded into the PC register");

  a_pc_hold :
  assert property (!restart_i.valid && !s2_i.mismatch && !fire_s0_i
                   |=> pc_s0_i == $past(pc_s0_i) && first_s0_i == $past(first_s0_i))
  else $error("PC register changed while s0 held");

  // Stage advance
  a_s1_from_s0 :
  assert property (fire_s0_i |=> valid_s1_i && s1_i.idx == $past(ftq_idx_i)
                                 && s1_i.start_pc == $past(pc_s0_i)
                                 && s1_i.pred == $past(guess_s0_i))
  else $error("s1 does not hold the block that fired s0");

  a_s1_needs_fire :
  assert property (!fire_s0_i |=> !valid_s1_i)
  else $error("s1 valid without an s0 fire");

  a_s2_from_s1 :
  assert property (s1_i.valid |=> valid_s2_i && s2_i.idx == $past(s1_i.idx))
  else $error("s2 does not hold the block that left s1");

  a_s2_needs_s1 :
  assert property (!s1_i.valid |=> !valid_s2_i)
  else $error("s2 valid without a block from s1");

  a_s3_from_s2 :
  assert property (s2_i.valid |=> valid_s3_i && s3_idx_i == $past(s2_i.idx)
                                  && s3_final_i.pred == $past(s2_i.pred))
  else $error("s3 does not hold the final block of s2");

  a_s3_needs_s2 :
  assert property (!s2_i.valid |=> !valid_s3_i)
  else $error("s3 valid without a block from s2");

  // Squash
  a_restart_squash :
  assert property (restart_i.valid |-> !s1_i.valid && !s2_i.valid && !s3_valid_i && !fire_s0_i)
  else $error("a block survived a restart");

  a_override_squash :
  assert property (override |-> !s1_i.valid && !fire_s0_i)
  else $error("a younger block survived an override");

  // Override against a direct comparison
  a_override_exact :
  assert property (s2_i.valid |-> s2_i.mismatch == (s2_i.pred != guess_s2_i))
  else $error("override flag disagrees with the final block and the guess");

  a_override_valid :
  assert property (s2_i.mismatch |-> valid_s2_i)
  else $error("override raised without a block in s2");

  // Final block against the one rebuilt from the slots
  a_final_rebuilt :
  assert property (valid_s2_i |-> s2_i.pred == expect_pred_s2)
  else $error("final block differs from the one rebuilt from the s2 slots");

  a_override_rebuilt :
  assert property (valid_s2_i |-> s2_i.mismatch == (expect_pred_s2 != guess_s2_i))
  else $error("override flag differs from the rebuilt final block against the guess");

  // ITP target only for the indirect slot, with the enable and a hit
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_itp_target
    a_itp_target_used :
    assert property (valid_s2_i && ends_at_s2[slot] && itp_slot_s2[slot]
                     |-> s2_i.pred.next_pc == itp_s2_i.target)
    else $error("slot %0d is the indirect slot with an ITP hit but skips the ITP target", slot);

    a_itp_target_unused :
    assert property (valid_s2_i && ends_at_s2[slot] && !itp_slot_s2[slot]
                     |-> s2_i.pred.next_pc == slot_target_s2_i[slot])
    else $error("slot %0d takes a target other than its BTB or stack target", slot);
  end

  // Queue indices of neighbouring blocks
  a_idx_s0_s1 :
  assert property (fire_s0_i && s1_i.valid |-> ftq_idx_i == s1_i.idx + 1'b1)
  else $error("s0 reserves entry %0d behind s1 entry %0d", ftq_idx_i, s1_i.idx);

  a_idx_s1_s2 :
  assert property (s1_i.valid && s2_i.valid |-> s1_i.idx == s2_i.idx + 1'b1)
  else $error("s1 entry %0d does not follow s2 entry %0d", s1_i.idx, s2_i.idx);

  a_idx_s2_s3 :
  assert property (s2_i.valid && s3_valid_i |-> s2_i.idx == s3_idx_i + 1'b1)
  else $error("s2 entry %0d does not follow s3 entry %0d", s2_i.idx, s3_idx_i);

  // BTB slots as delivered at s1
  a_btb_slot_order :
  assert property (s1_i.valid && btb_s1_i.slot[1].valid
                   |-> btb_s1_i.slot[0].valid && btb_s1_i.slot[1].offset > btb_s1_i.slot[0].offset)
  else $error("BTB slot 1 is not above slot 0");

  a_btb_cut_slot :
  assert property (s1_i.valid && btb_s1_i.third |-> btb_s1_i.slot[1].valid)
  else $error("BTB cut a block with fewer than two slots");

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    a_btb_slot_offset :
    assert property (s1_i.valid && btb_s1_i.slot[slot].valid
                     |-> btb_s1_i.slot[slot].offset >= s1_i.start_pc[OffsetWidth-1:0]
                         && btb_s1_i.slot[slot].kind != CfiNone)
    else $error("BTB slot %0d lies before the start offset or has no kind", slot);
  end

  // Final block
  a_final_end :
  assert property (s3_valid_i |-> s3_final_i.pred.end_offset
                                  >= s3_final_i.start_pc[OffsetWidth-1:0]
                                  && s3_final_i.pred.hist.count <= 2'd2)
  else $error("final block ends before its start or adds more than two history bits");

  a_final_taken :
  assert property (s3_valid_i && s3_final_i.pred.taken |-> final_taken_slot)
  else $error("final block is taken without a taken slot at its end");

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_final_slot
    a_final_slot_clear :
    assert property (s3_valid_i && !s3_final_i.slot_valid[slot]
                     |-> s3_final_i.slot_offset[slot] == '0
                         && s3_final_i.slot_kind[slot] == CfiNone
                         && !s3_final_i.slot_taken[slot])
    else $error("final slot %0d is not valid but has fields set", slot);
  end

  // Early read enables, from flops only
  a_tbl_read :
  assert property (tbl_read_i == (valid_s0_i && room_ok && !sweep_busy_i))
  else $error("table read enable does not follow the s0 valid, room and sweep state");

  a_tage_read :
  assert property (tage_read_i == (tbl_read_i && en_i.tage))
  else $error("TAGE read enable does not follow the table read and the TAGE enable");

  a_itp_read :
  assert property (itp_read_i == (tbl_read_i && en_i.itp))
  else $error("ITP read enable does not follow the table read and the ITP enable");

  a_itp_read_needs :
  assert property (itp_read_i |-> valid_s0_i && room_ok && !sweep_busy_i && en_i.itp)
  else $error("ITP read without an s0 read or with the ITP off");

  a_fire_read :
  assert property (fire_s0_i |-> tbl_read_i)
  else $error("s0 fired without reading the tables");

  // Enables sampled at s0 and carried with the block
  a_en_carried :
  assert property (s3_valid_i |-> s3_meta_i.en == $past(en_i, 3))
  else $error("s3 block carries enables other than those of its s0 cycle");

  a_ubtb_off_guess :
  assert property (fire_s0_i && !en_i.ubtb
                   |-> guess_s0_i.next_pc == next_chunk_pc(pc_s0_i)
                       && guess_s0_i.end_offset == offset_t'(LastOffset)
                       && !guess_s0_i.taken && guess_s0_i.kind == CfiNone && !guess_s0_i.rvc
                       && guess_s0_i.hist == '0)
  else $error("micro-BTB guess used while the micro-BTB is off");

  a_ubtb_train :
  assert property (ubtb_train_i == (s3_valid_i && s3_meta_i.en.ubtb))
  else $error("micro-BTB training does not follow the s3 write and the block's enable");

  a_tage_off_meta :
  assert property (s3_valid_i && !s3_meta_i.en.tage |-> s3_meta_i.tage == '0)
  else $error("block with TAGE off records a TAGE provider");

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_tage_off
    a_tage_off_direction :
    assert property (s3_valid_i && !s3_meta_i.en.tage && s3_final_i.slot_valid[slot]
                     && s3_final_i.slot_kind[slot] == CfiCond && !s3_meta_i.loop.used[slot]
                     |-> s3_final_i.slot_taken[slot] == base_taken_s3[slot])
    else $error("slot %0d of a block with TAGE off does not take the bimodal direction", slot);
  end

  a_itp_off_meta :
  assert property (s3_valid_i && !s3_meta_i.en.itp |-> s3_meta_i.itp == '0)
  else $error("block with the ITP off records an ITP meta");

  a_itp_meta :
  assert property (s3_valid_i |-> s3_meta_i.itp == $past(expect_itp_meta_s2))
  else $error("ITP meta differs from the s2 lookup with the indirect slot's BTB target");

  a_loop_off_lookup :
  assert property (loop_s1_valid_i |-> s1_i.valid && en_s1_i.loop)
  else $error("loop lookup for a block with the loop predictor off");

  a_loop_off_update :
  assert property (loop_s2_update_i != '0 |-> s2_i.valid && en_s2_i.loop)
  else $error("loop counts updated by a block with the loop predictor off");

  a_loop_off_used :
  assert property (s3_valid_i && !s3_meta_i.en.loop |-> s3_meta_i.loop.used == '0)
  else $error("block with the loop predictor off took a loop override");

  a_ras_en :
  assert property (ras_s2_valid_i |-> ras_s2_en_i == en_s2_i.ras)
  else $error("stack enable of the s2 block differs from its own");

  a_ras_off_op :
  assert property (ras_s2_valid_i && !ras_s2_en_i |-> ras_s2_op_i == RasNone)
  else $error("block with the stack off sends a stack operation");

  a_ras_op :
  assert property (ras_s2_valid_i && ras_s2_en_i |-> ras_s2_op_i == expect_ras_op_s2)
  else $error("stack operation differs from the kind of the slot that ends the block");

  a_ras_off_read :
  assert property (s3_valid_i && !s3_meta_i.en.ras |-> !s3_obs_i.ras_valid)
  else $error("block with the stack off took a return target from the stack");

  // Path steps and the snapshot seen by the block
  a_path_s0 :
  assert property (fire_s0_i
                   |-> path_s0_i.taken == guess_s0_i.taken && path_s0_i.target == guess_s0_i.next_pc)
  else $error("s0 path step differs from the guess");

  a_path_s2 :
  assert property (valid_s2_i
                   |-> path_s2_i.taken == s2_i.pred.taken && path_s2_i.target == s2_i.pred.next_pc)
  else $error("s2 path step differs from the final block");

  a_obs_snapshot :
  assert property (s3_valid_i |-> s3_obs_i.folds == $past(snap_s0_i.folds, 3)
                                  && s3_obs_i.itp_folds == $past(snap_s0_i.itp_folds, 3)
                                  && s3_obs_i.path == $past(snap_s0_i.path, 3))
  else $error("s3 observation differs from the snapshot of the block's s0 cycle");

  // Start state
  a_running :
  assert property (running_i == valid_s0_i)
  else $error("running flag differs from the s0 valid");

  a_running_set :
  assert property (restart_i.valid |=> running_i)
  else $error("running flag not set after a restart");

  a_running_kept :
  assert property (running_i |=> running_i)
  else $error("running flag fell outside reset");

  // Events
  a_evt_block :
  assert property (evt_block_i == s3_valid_i)
  else $error("block event differs from the s3 write");

  a_evt_override :
  assert property (evt_override_i == override)
  else $error("override event differs from the s2 override");

  a_evt_loop_override :
  assert property (evt_loop_override_i == (s3_valid_i ? loop_used_count : '0))
  else $error("loop override count differs from the s3 block's loop-provided slots");

  a_evt_ras_underflow :
  assert property (evt_ras_underflow_i
                   == (s3_valid_i && $past(ras_s2_underflow_i && s2_i.valid)))
  else $error("underflow event differs from the s3 block's s2 underflow");

  a_evt_itp_provided :
  assert property (evt_itp_provided_i
                   == (s3_valid_i && $past(expect_itp_provided_s2 && s2_i.valid)))
  else $error("ITP event differs from the s3 block's end at its indirect slot with the ITP target");

  // ITP corners
  c_itp_override :
  cover property (s2_i.valid && s2_i.mismatch && |(ends_at_s2 & itp_slot_s2));

  c_itp_slot1 :
  cover property (s2_i.valid && ends_at_s2[1] && itp_slot_s2[1]);

  c_itp_hit_disabled :
  cover property (s2_i.valid && |indirect_s2 && itp_s2_i.hit && !en_s2_i.itp);

  // verilog_format: on

endmodule

bind dbp_pred dbp_pred_checker u_pred_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .sweep_busy_i       (sweep_busy_i),
    .restart_i          (ftq_pred_restart_i),
    .room_i             (ftq_pred_room_i),
    .room_last_i        (ftq_pred_room_last_i),
    .ftq_idx_i          (ftq_pred_idx_i),
    .valid_s0_i         (valid_s0_q),
    .first_s0_i         (first_s0_q),
    .pc_s0_i            (pred_s0_pc_o),
    .guess_s0_i         (guess_s0),
    .fire_s0_i          (pred_ftq_s0_fire_o),
    .valid_s1_i         (valid_s1_q),
    .btb_s1_i           (btb_pred_s1_i),
    .s1_i               (pred_ftq_s1_o),
    .valid_s2_i         (valid_s2_q),
    .guess_s2_i         (guess_s2_q),
    .s2_i               (pred_ftq_s2_o),
    .valid_s3_i         (valid_s3_q),
    .s3_valid_i         (pred_ftq_s3_o.valid),
    .s3_idx_i           (pred_ftq_s3_o.idx),
    .s3_final_i         (pred_ftq_s3_o.final_pred),
    .en_i               (reg_pred_en_i),
    .running_i          (pred_reg_running_o),
    .tbl_read_i         (pred_tbl_s0_read_o),
    .tage_read_i        (pred_tage_s0_read_o),
    .itp_read_i         (pred_itp_s0_read_o),
    .en_s1_i            (en_s1_q),
    .en_s2_i            (en_s2_q),
    .s3_meta_i          (pred_ftq_s3_o.meta),
    .s3_obs_i           (pred_obs_s3_o),
    .snap_s0_i          (hist_pred_s0_snap_i),
    .slot_s2_i          (slot_s2_q),
    .start_pc_s2_i      (start_pc_s2_q),
    .third_s2_i         (third_s2_q),
    .slot_target_s2_i   (slot_target_s2_q),
    .slot_taken_s2_i    (slot_taken_s2),
    .itp_s2_i           (itp_pred_s2_i),
    .path_s0_i          (pred_hist_s0_path_o),
    .path_s2_i          (pred_hist_s2_path_o),
    .ubtb_train_i       (u_ubtb.pred_ubtb_s3_valid_i),
    .loop_s1_valid_i    (pred_loop_s1_valid_o),
    .loop_s2_update_i   (pred_loop_s2_update_o),
    .ras_s2_valid_i     (pred_ras_s2_valid_o),
    .ras_s2_en_i        (pred_ras_s2_en_o),
    .ras_s2_op_i        (pred_ras_s2_op_o),
    .ras_s2_underflow_i (ras_pred_s2_underflow_i),
    .evt_block_i        (pred_evt_block_o),
    .evt_override_i     (pred_evt_override_o),
    .evt_loop_override_i(pred_evt_loop_override_o),
    .evt_ras_underflow_i(pred_evt_ras_underflow_o),
    .evt_itp_provided_i (pred_evt_itp_provided_o)
);
