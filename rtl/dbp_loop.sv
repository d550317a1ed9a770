// Loop predictor

module dbp_loop
  import dbp_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       sweep_busy_i,
  // s1: the block's start PC and its BTB slots
  input  logic                       pred_loop_s1_valid_i,
  input  pc_t                        pred_loop_s1_pc_i,
  input  btb_lookup_t                btb_loop_s1_i,
  // s2: per-slot lookup result, registered from s1
  output loop_s2_t                   loop_pred_s2_o,
  // s2: the block's final directions for its reached conditional slots
  input  logic                       pred_loop_s2_valid_i,
  input  logic        [NumSlots-1:0] pred_loop_s2_update_i,
  input  logic        [NumSlots-1:0] pred_loop_s2_taken_i,
  // s3: checkpoint write of the block's snapshot
  input  logic                       pred_loop_s3_valid_i,
  input  ftq_idx_t                   pred_loop_s3_idx_i,
  // Accepted redirect other than the start: checkpoint read, then the
  // restore a cycle later
  input  logic                       ftq_loop_read_valid_i,
  input  ftq_idx_t                   ftq_loop_read_idx_i,
  input  restore_t                   ftq_loop_restore_i,
  // Commit broadcast at u1
  input  update_t                    ftq_loop_u1_i,
  // Counter event
  output slot_count_t                loop_alloc_o
);

  typedef logic [LoopEntries-1:0] entry_mask_t;
  typedef entry_mask_t [NumSlots-1:0] slot_masks_t;

  localparam loop_count_t CountMax = '1;

  // Checkpoint of one block
  typedef struct packed {
    logic      hit;
    loop_idx_t idx;
    offset_t   offset;
  } checkpoint_slot_t;

  typedef struct packed {
    loop_count_t [LoopEntries-1:0]   count;
    checkpoint_slot_t [NumSlots-1:0] slot;
  } checkpoint_t;

  localparam int unsigned CheckpointWidth = $bits(checkpoint_t);

  // Which of the possible next counts equal the trip count
  typedef struct packed {
    logic keep;
    logic zero;
    logic inc;
  } trip_match_t;

  // Hashes use only part of the address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic loop_tag_t loop_tag(pc_t pc);
    return pc[LoopTagWidth-1:0] ^ pc[2*LoopTagWidth-1:LoopTagWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic loop_count_t count_inc(loop_count_t count);
    return (count == CountMax) ? count : count + loop_count_t'(1);
  endfunction

  // A loop-direction outcome counts up and an exit clears
  function automatic loop_count_t count_step(loop_count_t count, loop_count_t inc, logic apply,
                                             logic loop_dir);
    loop_count_t result;
    if (!apply) begin
      result = count;
    end else begin
      result = loop_dir ? inc : '0;
    end
    return result;
  endfunction

  // Entry table, held by training
  entry_mask_t train_valid;
  loop_tag_t [LoopEntries-1:0] train_tag;
  entry_mask_t train_dir;
  loop_count_t [LoopEntries-1:0] train_trip;
  entry_mask_t train_confident;
  entry_mask_t train_alloc_u2;
  slot_count_t train_alloc_u3;

  // Speculative counts
  loop_count_t [LoopEntries-1:0] spec_q;
  loop_count_t [LoopEntries-1:0] spec_d;
  logic spec_en;
  loop_count_t [LoopEntries-1:0] spec_inc;
  trip_match_t [LoopEntries-1:0] spec_match;

  // s1
  logic [NumSlots-1:0] search_s1;
  loop_tag_t [NumSlots-1:0] tag_s1;
  slot_masks_t hit_s1;
  entry_mask_t exit_s1;
  entry_mask_t taken_s1;
  loop_s2_t loop_s1;

  // s2
  logic [NumSlots-1:0] slot_hit_s2_q;
  loop_s2_t lookup_s2_q;
  loop_s2_t loop_s2;
  slot_masks_t hit_s2_q;
  offset_t [NumSlots-1:0] offset_s2_q;
  slot_masks_t hit_apply_s2;
  entry_mask_t apply_s2;
  entry_mask_t loop_dir_s2;
  loop_count_t [LoopEntries-1:0] count_s2;
  checkpoint_t checkpoint_s2;

  // s3
  checkpoint_t checkpoint_s3_q;

  // Restore, one cycle after the redirect
  logic restore_cond;
  logic [CheckpointWidth-1:0] checkpoint_rd_data;
  checkpoint_t checkpoint_rd;
  logic [NumSlots-1:0] restore_apply;
  logic [NumSlots-1:0] restore_outcome;
  slot_masks_t hit_restore;
  loop_count_t [LoopEntries-1:0] count_restore;

  dbp_loop_train u_train (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .sweep_busy_i          (sweep_busy_i),
    .ftq_loop_u1_i         (ftq_loop_u1_i),
    .train_loop_valid_o    (train_valid),
    .train_loop_tag_o      (train_tag),
    .train_loop_dir_o      (train_dir),
    .train_loop_trip_o     (train_trip),
    .train_loop_confident_o(train_confident),
    .train_loop_alloc_u2_o (train_alloc_u2),
    .train_loop_alloc_u3_o (train_alloc_u3)
  );

  assign loop_alloc_o = train_alloc_u3;

  // Precompute both counts the s2 block can leave and compare each with the trip
  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      spec_inc[entry]        = count_inc(spec_q[entry]);
      spec_match[entry].keep = spec_q[entry] == train_trip[entry];
      spec_match[entry].zero = train_trip[entry] == '0;
      spec_match[entry].inc  = spec_inc[entry] == train_trip[entry];
    end
  end

  // Apply the s2 block's final directions to its hit entries. The two slots of
  // a block differ in the low tag bits, so they never hit one entry.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_apply_s2
    assign hit_apply_s2[slot] = (pred_loop_s2_valid_i && pred_loop_s2_update_i[slot]) ?
        hit_s2_q[slot] : '0;
  end

  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      apply_s2[entry] = hit_apply_s2[0][entry] || hit_apply_s2[1][entry];
      loop_dir_s2[entry] = (hit_s2_q[0][entry] ? pred_loop_s2_taken_i[0] :
          pred_loop_s2_taken_i[1]) == train_dir[entry];
      count_s2[entry] =
        count_step(spec_q[entry], spec_inc[entry], apply_s2[entry], loop_dir_s2[entry]);
    end
  end

  // Forward the s2 update into the s1 exit test
  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      if (!apply_s2[entry]) begin
        exit_s1[entry] = spec_match[entry].keep;
      end else if (loop_dir_s2[entry]) begin
        exit_s1[entry] = spec_match[entry].inc;
      end else begin
        exit_s1[entry] = spec_match[entry].zero;
      end
      taken_s1[entry] = exit_s1[entry] ^ train_dir[entry];
    end
  end

  // Search the table with each conditional slot's branch
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      search_s1[slot] = btb_loop_s1_i.slot[slot].valid
                        && (btb_loop_s1_i.slot[slot].kind == CfiCond);
      tag_s1[slot] =
        loop_tag({pred_loop_s1_pc_i[PcWidth-1:OffsetWidth], btb_loop_s1_i.slot[slot].offset});
      for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
        hit_s1[slot][entry] = search_s1[slot] && train_valid[entry]
                              && (train_tag[entry] == tag_s1[slot]);
      end
    end
  end

  // Select the hit entry's prediction
  always_comb begin
    loop_s1 = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      loop_s1[slot].hit       = |hit_s1[slot];
      loop_s1[slot].confident = |(hit_s1[slot] & train_confident);
      loop_s1[slot].taken     = |(hit_s1[slot] & taken_s1);
      for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
        loop_s1[slot].idx |= hit_s1[slot][entry] ? loop_idx_t'(entry) : '0;
      end
    end
  end

  // Register the hits into s2. Without a valid s1 block, which includes a
  // block with the loop disabled, s2 holds a miss, so that block changes no
  // count in s2 and its checkpoint records no hit for the restore.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_hit_s2_q <= '0;
      hit_s2_q      <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        slot_hit_s2_q[slot] <= pred_loop_s1_valid_i && loop_s1[slot].hit;
        hit_s2_q[slot]      <= pred_loop_s1_valid_i ? hit_s1[slot] : '0;
      end
    end
  end

  // Register the rest of the lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_s2_q <= '0;
      offset_s2_q <= '0;
    end else if (pred_loop_s1_valid_i) begin
      lookup_s2_q <= loop_s1;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        offset_s2_q[slot] <= btb_loop_s1_i.slot[slot].offset;
      end
    end
  end

  // Combine the hits with the rest of the lookup
  always_comb begin
    loop_s2 = lookup_s2_q;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      loop_s2[slot].hit = slot_hit_s2_q[slot];
    end
  end

  assign loop_pred_s2_o = loop_s2;

  // Snapshot the counts before the s2 update
  always_comb begin
    checkpoint_s2.count = spec_q;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      checkpoint_s2.slot[slot].hit    = loop_s2[slot].hit;
      checkpoint_s2.slot[slot].idx    = loop_s2[slot].idx;
      checkpoint_s2.slot[slot].offset = offset_s2_q[slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_loop_s2_valid_i) begin
      checkpoint_s3_q <= checkpoint_s2;
    end
  end

  // Checkpoint memory, one row per queue entry
  dbp_ram_1r1w #(
    .Depth(FtqDepth),
    .Width(CheckpointWidth)
  ) u_checkpoint (
    .clk_i    (clk_i),
    .rd_en_i  (ftq_loop_read_valid_i),
    .rd_addr_i(ftq_loop_read_idx_i),
    .rd_data_o(checkpoint_rd_data),
    .wr_en_i  (pred_loop_s3_valid_i),
    .wr_addr_i(pred_loop_s3_idx_i),
    .wr_data_i(checkpoint_s3_q),
    .wr_mask_i({CheckpointWidth{1'b1}})
  );

  assign checkpoint_rd = checkpoint_rd_data;

  // Find the slots the redirected block actually reached and their outcomes
  assign restore_cond = ftq_loop_restore_i.kind == CfiCond;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      logic below;
      logic at;
      below = checkpoint_rd.slot[slot].offset < ftq_loop_restore_i.offset;
      at = checkpoint_rd.slot[slot].offset == ftq_loop_restore_i.offset;
      restore_apply[slot] = checkpoint_rd.slot[slot].hit && !ftq_loop_restore_i.voided
                            && (below || (at && restore_cond));
      restore_outcome[slot] = at && ftq_loop_restore_i.taken;
      for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
        hit_restore[slot][entry] = restore_apply[slot]
                                   && (checkpoint_rd.slot[slot].idx == loop_idx_t'(entry));
      end
    end
  end

  // Rebuild the counts from the snapshot and the actual outcomes
  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      loop_count_t count;
      logic apply;
      logic loop_dir;
      count = checkpoint_rd.count[entry];
      apply = hit_restore[0][entry] || hit_restore[1][entry];
      loop_dir = (hit_restore[0][entry] ? restore_outcome[0] : restore_outcome[1])
                 == train_dir[entry];
      count_restore[entry] = count_step(count, count_inc(count), apply, loop_dir);
    end
  end

  // Next speculative counts. An allocation is newer than the restore it meets.
  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      if (sweep_busy_i || train_alloc_u2[entry]) begin
        spec_d[entry] = '0;
      end else if (ftq_loop_restore_i.valid) begin
        spec_d[entry] = count_restore[entry];
      end else begin
        spec_d[entry] = count_s2[entry];
      end
    end
  end

  assign spec_en = sweep_busy_i || ftq_loop_restore_i.valid || pred_loop_s2_valid_i ||
                   (|train_alloc_u2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
    end else if (spec_en) begin
      spec_q <= spec_d;
    end
  end

  // Inputs that the loop predictor does not use. The start offset is left out
  // because each slot brings its own, and the restore needs no index because
  // its checkpoint was read a cycle earlier.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    unused_inputs = ^{ftq_loop_restore_i.idx, ftq_loop_restore_i.rvc, ftq_loop_restore_i.pc,
                      ftq_loop_restore_i.target, pred_loop_s1_pc_i[OffsetWidth-1:0],
                      btb_loop_s1_i.third};
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      unused_inputs ^= ^{btb_loop_s1_i.slot[slot].rvc, btb_loop_s1_i.slot[slot].target,
                         btb_loop_s1_i.slot[slot].way};
    end
  end

endmodule
