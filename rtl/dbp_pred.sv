// Next-PC select and prediction stages

module dbp_pred
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_busy_i,

    // Control register
    input  ctrl_en_t reg_pred_en_i,
    output logic     pred_reg_running_o,

    // Queue control
    input restart_t ftq_pred_restart_i,
    input logic     ftq_pred_room_i,
    input logic     ftq_pred_room_last_i,
    input ftq_idx_t ftq_pred_idx_i,

    // Stage s0
    output pc_t  pred_s0_pc_o,
    output logic pred_ftq_s0_fire_o,
    output logic pred_tbl_s0_read_o,
    output logic pred_tage_s0_read_o,
    output logic pred_itp_s0_read_o,

    // Table data at s1
    input btb_lookup_t  btb_pred_s1_i,
    input bim_ctr_row_t bim_pred_s1_i,

    // Blocks to the queue
    output pred_s1_t pred_ftq_s1_o,
    output pred_s2_t pred_ftq_s2_o,
    output pred_s3_t pred_ftq_s3_o,

    // Global history
    output hist_bits_t   pred_hist_s0_bits_o,
    input  hist_snap_t   hist_pred_s0_snap_i,
    output logic         pred_hist_s2_override_o,
    output hist_snap_t   pred_hist_s2_snap_o,
    output hist_bits_t   pred_hist_s2_bits_o,
    output hist_snap_t   pred_hist_s3_snap_o,
    output slot_layout_t pred_hist_s3_layout_o,
    output path_step_t   pred_hist_s0_path_o,
    output path_step_t   pred_hist_s2_path_o,

    // TAGE
    output logic     [NumSlots-1:0] pred_tage_s1_bim_taken_o,
    input  tage_s2_t                tage_pred_s2_i,

    // Indirect target predictor
    input itp_s2_t itp_pred_s2_i,

    // Loop predictor
    output logic                    pred_loop_s1_valid_o,
    output pc_t                     pred_loop_s1_pc_o,
    input  loop_s2_t                loop_pred_s2_i,
    output logic                    pred_loop_s2_valid_o,
    output logic     [NumSlots-1:0] pred_loop_s2_update_o,
    output logic     [NumSlots-1:0] pred_loop_s2_taken_o,

    // Return address stack
    input  logic     ras_pred_s1_valid_i,
    input  pc_t      ras_pred_s1_target_i,
    output logic     pred_ras_s2_valid_o,
    output ftq_idx_t pred_ras_s2_idx_o,
    output logic     pred_ras_s2_en_o,
    output ras_op_e  pred_ras_s2_op_o,
    output pc_t      pred_ras_s2_push_pc_o,
    input  logic     ras_pred_s2_underflow_i,

    // Observation of the block in s3
    output block_obs_t pred_obs_s3_o,

    // Events for the counters
    output logic        pred_evt_block_o,
    output logic        pred_evt_override_o,
    output slot_count_t pred_evt_loop_override_o,
    output logic        pred_evt_ras_underflow_o,
    output logic        pred_evt_itp_provided_o
);

  localparam int unsigned BlockPredWidth = $bits(block_pred_t);

  // Ways a block can end
  typedef enum logic [1:0] {
    EndSlot0 = 2'd0,
    EndSlot1 = 2'd1,
    EndCut   = 2'd2,
    EndChunk = 2'd3
  } block_end_e;

  localparam int unsigned NumBlockEnds = 4;

  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [NumBlockEnds-1:0] end_mask_t;

  // History bits of the conditional slots reached, packed in slot order
  function automatic hist_bits_t block_hist(slot_mask_t cond, slot_mask_t reached,
                                            slot_mask_t taken);
    slot_mask_t counted;
    hist_bits_t hist;
    counted      = cond & reached;
    hist.count   = 2'(counted[0]) + 2'(counted[1]);
    hist.bits[0] = counted[0] ? taken[0] : counted[1] & taken[1];
    hist.bits[1] = counted[0] & counted[1] & taken[1];
    return hist;
  endfunction

  logic restart;
  logic override_s2;

  // s0 state
  logic valid_s0_q;
  logic valid_s0_en;
  logic first_s0_q;
  logic first_s0_d;
  pc_t pc_s0_q;
  pc_t pc_s0_d;
  logic pc_s0_en;
  logic room_s0;
  logic read_s0;
  logic fire_s0;
  ctrl_en_t en_s0;
  logic ubtb_hit_s0;
  block_pred_t ubtb_pred_s0;
  pc_t fallthrough_pc_s0;
  block_pred_t guess_s0;

  // s1 state
  logic valid_s1_q;
  ftq_idx_t idx_s1_q;
  pc_t start_pc_s1_q;
  block_pred_t guess_s1_q;
  pc_t fallthrough_pc_s1_q;
  ctrl_en_t en_s1_q;
  logic advance_s1;
  slot_mask_t bim_taken_s1;
  hist_snap_t snap_s1_q;
  logic ras_valid_s1;
  pc_t [NumSlots-1:0] slot_target_s1;
  pc_t [NumSlots-1:0] push_pc_s1;
  logic [OffsetWidth:0] push_sum_s1[NumSlots];
  slot_mask_t indirect_s1;

  // s2 state
  logic valid_s2_q;
  ftq_idx_t idx_s2_q;
  pc_t start_pc_s2_q;
  block_pred_t guess_s2_q;
  btb_slot_t [NumSlots-1:0] slot_s2_q;
  logic third_s2_q;
  bim_ctr_row_t bim_row_s2_q;
  slot_mask_t bim_taken_s2_q;
  ctrl_en_t en_s2_q;
  pc_t fallthrough_pc_s2_q;
  hist_snap_t snap_s2_q;
  pc_t [NumSlots-1:0] slot_target_s2_q;
  pc_t [NumSlots-1:0] push_pc_s2_q;
  logic ras_valid_s2_q;
  pc_t ras_top_s2_q;
  slot_mask_t indirect_s2_q;
  slot_mask_t loop_used_s2;
  slot_mask_t slot_reached_s2;
  ras_op_e [NumSlots-1:0] slot_ras_op_s2;
  logic advance_s2;
  slot_mask_t slot_cond_s2;
  slot_mask_t slot_base_taken_s2;
  slot_mask_t slot_cond_taken_s2;
  slot_mask_t slot_itp_s2;
  pc_t indirect_target_s2;
  slot_mask_t slot_taken_s2;
  block_pred_t [NumSlots-1:0] slot_end_s2;
  block_pred_t [NumSlots-1:0] slot_end_itp_s2;
  slot_mask_t slot_mismatch_s2;
  slot_mask_t slot_itp_mismatch_s2;
  block_pred_t [NumBlockEnds-1:0] end_pred_s2;
  end_mask_t end_mismatch_s2;
  end_mask_t end_sel_s2;
  block_pred_t pred_s2;
  logic end_wide_s2;
  final_pred_t final_s2;
  ftq_meta_t meta_s2;
  ras_op_e ras_op_s2;

  // s3 state
  logic valid_s3_q;
  ftq_idx_t idx_s3_q;
  final_pred_t final_s3_q;
  ftq_meta_t meta_s3_q;
  hist_snap_t snap_s3_q;
  slot_layout_t layout_s3_q;
  block_obs_t obs_s3_q;
  logic ras_underflow_s3_q;
  logic itp_provided_s3_q;
  logic advance_s3;

  assign restart = ftq_pred_restart_i.valid;

  // Stage s0

  // Search the micro-BTB
  dbp_ubtb u_ubtb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sweep_busy_i        (sweep_busy_i),
      .pred_ubtb_s0_pc_i   (pc_s0_q),
      .ubtb_pred_s0_hit_o  (ubtb_hit_s0),
      .ubtb_pred_s0_pred_o (ubtb_pred_s0),
      .pred_ubtb_s3_valid_i(advance_s3 & meta_s3_q.en.ubtb),
      .pred_ubtb_s3_pc_i   (final_s3_q.start_pc),
      .pred_ubtb_s3_pred_i (final_s3_q.pred)
  );

  // Guess the fall-through on a miss
  assign fallthrough_pc_s0 = next_chunk_pc(pc_s0_q);

  // Take the enables of the cycle the block fires
  assign en_s0 = reg_pred_en_i;

  always_comb begin
    guess_s0            = '0;
    guess_s0.next_pc    = fallthrough_pc_s0;
    guess_s0.end_offset = offset_t'(LastOffset);
    if (ubtb_hit_s0 && en_s0.ubtb) begin
      guess_s0 = ubtb_pred_s0;
    end
  end

  // Fire when the queue has room, one entry less for a restarted block
  assign room_s0 = ftq_pred_room_i | (first_s0_q & ftq_pred_room_last_i);

  // Hold s0 while the tables are swept so that no block reads a partly cleared table.
  assign read_s0 = valid_s0_q & room_s0 & ~sweep_busy_i;
  assign fire_s0 = read_s0 & ~restart & ~override_s2;

  // Read the memories from flops only. The restart and the override of this
  // cycle stay off the read enables, and a squashed read is never used.
  assign pred_tbl_s0_read_o = read_s0;
  assign pred_tage_s0_read_o = read_s0 & en_s0.tage;
  assign pred_itp_s0_read_o = read_s0 & en_s0.itp;

  // Next-PC mux
  always_comb begin
    if (restart) begin
      pc_s0_d = ftq_pred_restart_i.target;
    end else if (override_s2) begin
      pc_s0_d = pred_s2.next_pc;
    end else begin
      pc_s0_d = guess_s0.next_pc;
    end
  end

  assign pc_s0_en   = restart | override_s2 | fire_s0;
  assign first_s0_d = restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_s0_q    <= '0;
      first_s0_q <= 1'b0;
    end else if (pc_s0_en) begin
      pc_s0_q    <= pc_s0_d;
      first_s0_q <= first_s0_d;
    end
  end

  // Start predicting at the first restart
  assign valid_s0_en = restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s0_q <= 1'b0;
    end else if (valid_s0_en) begin
      valid_s0_q <= 1'b1;
    end
  end

  assign pred_s0_pc_o        = pc_s0_q;
  assign pred_ftq_s0_fire_o  = fire_s0;
  assign pred_hist_s0_bits_o = guess_s0.hist;
  assign pred_hist_s0_path_o = '{taken: guess_s0.taken, target: guess_s0.next_pc};
  assign pred_reg_running_o  = valid_s0_q;

  // Stage s1

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= fire_s0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_s0) begin
      idx_s1_q            <= ftq_pred_idx_i;
      start_pc_s1_q       <= pc_s0_q;
      guess_s1_q          <= guess_s0;
      fallthrough_pc_s1_q <= fallthrough_pc_s0;
      snap_s1_q           <= hist_pred_s0_snap_i;
      en_s1_q             <= en_s0;
    end
  end

  assign advance_s1 = valid_s1_q & ~restart & ~override_s2;

  // Pick the bimodal counters at the slot offsets
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      bim_taken_s1[slot] = bim_pred_s1_i[btb_pred_s1_i.slot[slot].offset][BimCtrWidth-1];
    end
  end

  assign pred_tage_s1_bim_taken_o = bim_taken_s1;

  // Take the return target from the stack when it holds one and is enabled
  assign ras_valid_s1 = ras_pred_s1_valid_i & en_s1_q.ras;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_target_s1[slot] = btb_pred_s1_i.slot[slot].target;
      if (ras_valid_s1 && (btb_pred_s1_i.slot[slot].kind inside {CfiRet, CfiPopPush})) begin
        slot_target_s1[slot] = ras_pred_s1_target_i;
      end
    end
  end

  // Return address after each slot. Slot 1's is also the next PC of a cut
  // block.
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      push_sum_s1[slot] = {1'b0, btb_pred_s1_i.slot[slot].offset}
                        + (btb_pred_s1_i.slot[slot].rvc ? (OffsetWidth + 1)'(1)
                                                        : (OffsetWidth + 1)'(2));
      push_pc_s1[slot] = start_pc_s1_q;
      if (push_sum_s1[slot][OffsetWidth]) begin
        push_pc_s1[slot] = fallthrough_pc_s1_q;
      end
      push_pc_s1[slot][OffsetWidth-1:0] = push_sum_s1[slot][OffsetWidth-1:0];
    end
  end

  // Find the indirect slot, the first of kind indirect jump or call
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      indirect_s1[slot] = btb_pred_s1_i.slot[slot].valid
                        & (btb_pred_s1_i.slot[slot].kind inside {CfiIjump, CfiIcall});
    end
    indirect_s1[1] &= ~indirect_s1[0];
  end

  // A block with the loop predictor off looks up nothing
  assign pred_loop_s1_valid_o   = advance_s1 & en_s1_q.loop;
  assign pred_loop_s1_pc_o      = start_pc_s1_q;

  assign pred_ftq_s1_o.valid    = advance_s1;
  assign pred_ftq_s1_o.idx      = idx_s1_q;
  assign pred_ftq_s1_o.start_pc = start_pc_s1_q;
  assign pred_ftq_s1_o.pred     = guess_s1_q;

  // Stage s2

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= advance_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_s1) begin
      idx_s2_q            <= idx_s1_q;
      start_pc_s2_q       <= start_pc_s1_q;
      guess_s2_q          <= guess_s1_q;
      slot_s2_q           <= btb_pred_s1_i.slot;
      third_s2_q          <= btb_pred_s1_i.third;
      bim_row_s2_q        <= bim_pred_s1_i;
      bim_taken_s2_q      <= bim_taken_s1;
      en_s2_q             <= en_s1_q;
      fallthrough_pc_s2_q <= fallthrough_pc_s1_q;
      snap_s2_q           <= snap_s1_q;
      slot_target_s2_q    <= slot_target_s1;
      push_pc_s2_q        <= push_pc_s1;
      ras_valid_s2_q      <= ras_valid_s1;
      ras_top_s2_q        <= ras_pred_s1_target_i;
      indirect_s2_q       <= indirect_s1;
    end
  end

  assign advance_s2 = valid_s2_q & ~restart;

  // Slot directions, from the bimodal base when TAGE is off
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_cond_s2[slot] = slot_s2_q[slot].valid & (slot_s2_q[slot].kind == CfiCond);
      loop_used_s2[slot] = slot_cond_s2[slot] & loop_pred_s2_i[slot].hit
                         & loop_pred_s2_i[slot].confident & en_s2_q.loop;
      slot_base_taken_s2[slot] = en_s2_q.tage ? tage_pred_s2_i.taken[slot] : bim_taken_s2_q[slot];
      slot_cond_taken_s2[slot] = loop_used_s2[slot] ? loop_pred_s2_i[slot].taken
                                                    : slot_base_taken_s2[slot];
      slot_taken_s2[slot] = slot_cond_s2[slot] ? slot_cond_taken_s2[slot] : slot_s2_q[slot].valid;
    end
  end

  // Send the indirect slot to the ITP target when the ITP gives one
  assign slot_itp_s2 = indirect_s2_q & {NumSlots{en_s2_q.itp & itp_pred_s2_i.hit}};

  // Build a taken slot's block with each of its targets
  always_comb begin
    slot_end_s2[0].next_pc    = slot_target_s2_q[0];
    slot_end_s2[0].end_offset = slot_s2_q[0].offset;
    slot_end_s2[0].taken      = 1'b1;
    slot_end_s2[0].kind       = slot_s2_q[0].kind;
    slot_end_s2[0].rvc        = slot_s2_q[0].rvc;
    slot_end_s2[0].hist       = block_hist(slot_cond_s2, 2'b01, 2'b01);

    slot_end_s2[1].next_pc    = slot_target_s2_q[1];
    slot_end_s2[1].end_offset = slot_s2_q[1].offset;
    slot_end_s2[1].taken      = 1'b1;
    slot_end_s2[1].kind       = slot_s2_q[1].kind;
    slot_end_s2[1].rvc        = slot_s2_q[1].rvc;
    slot_end_s2[1].hist       = block_hist(slot_cond_s2, 2'b11, 2'b10);

    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_end_itp_s2[slot]         = slot_end_s2[slot];
      slot_end_itp_s2[slot].next_pc = itp_pred_s2_i.target;
    end
  end

  // Compare both targets of each slot with the guess. The ITP select comes
  // from flops, so it picks a mismatch flag rather than a compare input.
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_mismatch_s2[slot]     = slot_end_s2[slot] != guess_s2_q;
      slot_itp_mismatch_s2[slot] = slot_end_itp_s2[slot] != guess_s2_q;
    end
  end

  // Build the block for every way it can end
  always_comb begin
    end_pred_s2[EndSlot0]            = slot_itp_s2[0] ? slot_end_itp_s2[0] : slot_end_s2[0];
    end_pred_s2[EndSlot1]            = slot_itp_s2[1] ? slot_end_itp_s2[1] : slot_end_s2[1];

    end_pred_s2[EndCut].next_pc      = push_pc_s2_q[1];
    end_pred_s2[EndCut].end_offset   = slot_s2_q[1].offset;
    end_pred_s2[EndCut].taken        = 1'b0;
    end_pred_s2[EndCut].kind         = CfiNone;
    end_pred_s2[EndCut].rvc          = 1'b0;
    end_pred_s2[EndCut].hist         = block_hist(slot_cond_s2, 2'b11, 2'b00);

    end_pred_s2[EndChunk].next_pc    = fallthrough_pc_s2_q;
    end_pred_s2[EndChunk].end_offset = offset_t'(LastOffset);
    end_pred_s2[EndChunk].taken      = 1'b0;
    end_pred_s2[EndChunk].kind       = CfiNone;
    end_pred_s2[EndChunk].rvc        = 1'b0;
    end_pred_s2[EndChunk].hist       = block_hist(slot_cond_s2, 2'b11, 2'b00);
  end

  // Flag every end that differs from the guess, ahead of the direction select
  always_comb begin
    end_mismatch_s2[EndSlot0] = slot_itp_s2[0] ? slot_itp_mismatch_s2[0] : slot_mismatch_s2[0];
    end_mismatch_s2[EndSlot1] = slot_itp_s2[1] ? slot_itp_mismatch_s2[1] : slot_mismatch_s2[1];
    end_mismatch_s2[EndCut]   = end_pred_s2[EndCut] != guess_s2_q;
    end_mismatch_s2[EndChunk] = end_pred_s2[EndChunk] != guess_s2_q;
  end

  // Choose how the block ends
  assign end_sel_s2[EndSlot0] = slot_taken_s2[0];
  assign end_sel_s2[EndSlot1] = ~slot_taken_s2[0] & slot_taken_s2[1];
  assign end_sel_s2[EndCut]   = ~slot_taken_s2[0] & ~slot_taken_s2[1] & third_s2_q;
  assign end_sel_s2[EndChunk] = ~slot_taken_s2[0] & ~slot_taken_s2[1] & ~third_s2_q;

  always_comb begin
    pred_s2 = '0;
    for (int unsigned block_end = 0; block_end < NumBlockEnds; block_end++) begin
      pred_s2 = block_pred_t'(pred_s2
                              | ({BlockPredWidth{end_sel_s2[block_end]}} & end_pred_s2[block_end]));
    end
  end

  assign override_s2 = valid_s2_q & |(end_sel_s2 & end_mismatch_s2);

  // Mark a block that ends with a taken 4-byte instruction
  assign end_wide_s2 = (end_sel_s2[EndSlot0] & ~slot_s2_q[0].rvc)
                     | (end_sel_s2[EndSlot1] & ~slot_s2_q[1].rvc);

  // Final prediction with the slots as predicted
  always_comb begin
    final_s2          = '0;
    final_s2.start_pc = start_pc_s2_q;
    final_s2.pred     = pred_s2;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_s2_q[slot].valid) begin
        final_s2.slot_valid[slot]  = 1'b1;
        final_s2.slot_offset[slot] = slot_s2_q[slot].offset;
        final_s2.slot_kind[slot]   = slot_s2_q[slot].kind;
        final_s2.slot_taken[slot]  = slot_taken_s2[slot];
      end
    end
  end

  // Take the BTB target of the indirect slot, zero without one
  always_comb begin
    indirect_target_s2 = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      indirect_target_s2 |= {PcWidth{indirect_s2_q[slot]}} & slot_s2_q[slot].target;
    end
  end

  // Training meta as looked up, with no TAGE or ITP part when they are off
  always_comb begin
    meta_s2           = '0;
    meta_s2.start_pc  = start_pc_s2_q;
    meta_s2.en        = en_s2_q;
    meta_s2.btb.slot  = slot_s2_q;
    meta_s2.bim.ctr   = bim_row_s2_q;
    meta_s2.loop.used = loop_used_s2;
    if (en_s2_q.tage) begin
      meta_s2.tage = tage_pred_s2_i.meta;
    end
    if (en_s2_q.itp) begin
      meta_s2.itp = itp_pred_s2_i.meta;
      if (itp_pred_s2_i.meta.alt == '0) begin
        meta_s2.itp.alt_target = indirect_target_s2;
      end
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      meta_s2.loop.taken[slot] = loop_pred_s2_i[slot].taken;
    end
  end

  // Restore the history on an override and shift the final bits
  assign pred_hist_s2_override_o = override_s2;
  assign pred_hist_s2_snap_o = snap_s2_q;
  assign pred_hist_s2_bits_o = pred_s2.hist;
  assign pred_hist_s2_path_o = '{taken: pred_s2.taken, target: pred_s2.next_pc};

  // Conditional slots reached by the final block train the loop counts
  assign slot_reached_s2 = {~slot_taken_s2[0], 1'b1};

  assign pred_loop_s2_valid_o = advance_s2;
  assign pred_loop_s2_update_o = slot_cond_s2 & slot_reached_s2
                               & {NumSlots{advance_s2 & en_s2_q.loop}};
  assign pred_loop_s2_taken_o = slot_cond_taken_s2;

  // Return stack operation of the slot that ends the block
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      case (slot_s2_q[slot].kind)
        CfiCall, CfiIcall: slot_ras_op_s2[slot] = RasPush;
        CfiRet:            slot_ras_op_s2[slot] = RasPop;
        CfiPopPush:        slot_ras_op_s2[slot] = RasPopPush;
        default:           slot_ras_op_s2[slot] = RasNone;
      endcase
    end
  end

  always_comb begin
    ras_op_s2             = RasNone;
    pred_ras_s2_push_pc_o = push_pc_s2_q[0];
    if (end_sel_s2[EndSlot0]) begin
      ras_op_s2 = slot_ras_op_s2[0];
    end else if (end_sel_s2[EndSlot1]) begin
      ras_op_s2             = slot_ras_op_s2[1];
      pred_ras_s2_push_pc_o = push_pc_s2_q[1];
    end
  end

  // A block with the stack off pushes and pops nothing
  assign pred_ras_s2_op_o       = en_s2_q.ras ? ras_op_s2 : RasNone;
  assign pred_ras_s2_en_o       = en_s2_q.ras;

  // The stack squashes a restarted block itself, which keeps the late squash off
  // its slot write enables
  assign pred_ras_s2_valid_o    = valid_s2_q;
  assign pred_ras_s2_idx_o      = idx_s2_q;

  assign pred_ftq_s2_o.valid    = advance_s2;
  assign pred_ftq_s2_o.idx      = idx_s2_q;
  assign pred_ftq_s2_o.mismatch = override_s2;
  assign pred_ftq_s2_o.pred     = pred_s2;
  assign pred_ftq_s2_o.end_wide = end_wide_s2;

  // Stage s3

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= advance_s2;
    end
  end

  // A block in s3 neither writes nor trains in the cycle of a restart
  assign advance_s3 = valid_s3_q & ~restart;

  always_ff @(posedge clk_i) begin
    if (advance_s2) begin
      idx_s3_q           <= idx_s2_q;
      final_s3_q         <= final_s2;
      meta_s3_q          <= meta_s2;
      snap_s3_q          <= snap_s2_q;
      layout_s3_q.valid  <= final_s2.slot_valid;
      layout_s3_q.offset <= final_s2.slot_offset;
      layout_s3_q.cond   <= slot_cond_s2;
      obs_s3_q.folds     <= snap_s2_q.folds;
      obs_s3_q.itp_folds <= snap_s2_q.itp_folds;
      obs_s3_q.path      <= snap_s2_q.path;
      obs_s3_q.ras_valid <= ras_valid_s2_q;
      obs_s3_q.ras_top   <= ras_top_s2_q;
      obs_s3_q.loop_used <= loop_used_s2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ras_underflow_s3_q <= 1'b0;
    end else if (advance_s2) begin
      ras_underflow_s3_q <= ras_pred_s2_underflow_i;
    end
  end

  // Note a block that ends at its indirect slot with the ITP target
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itp_provided_s3_q <= 1'b0;
    end else if (advance_s2) begin
      itp_provided_s3_q <= (end_sel_s2[EndSlot0] & slot_itp_s2[0])
                         | (end_sel_s2[EndSlot1] & slot_itp_s2[1]);
    end
  end

  assign pred_ftq_s3_o.valid = advance_s3;
  assign pred_ftq_s3_o.idx = idx_s3_q;
  assign pred_ftq_s3_o.final_pred = final_s3_q;
  assign pred_ftq_s3_o.meta = meta_s3_q;

  assign pred_hist_s3_snap_o = snap_s3_q;
  assign pred_hist_s3_layout_o = layout_s3_q;
  assign pred_obs_s3_o = obs_s3_q;

  // Events

  // Count the override at s2 and the rest with the block written in s3
  assign pred_evt_block_o = advance_s3;
  assign pred_evt_override_o = advance_s2 & override_s2;
  assign pred_evt_loop_override_o = advance_s3 ? slot_count_t'(obs_s3_q.loop_used[0])
                                               + slot_count_t'(obs_s3_q.loop_used[1]) : '0;
  assign pred_evt_ras_underflow_o = advance_s3 & ras_underflow_s3_q;
  assign pred_evt_itp_provided_o = advance_s3 & itp_provided_s3_q;

endmodule
