// Loop predictor training

module dbp_loop_train
  import dbp_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          sweep_busy_i,
  // Commit broadcast at u1
  input  update_t                       ftq_loop_u1_i,
  // Entry table as read by the lookup
  output logic        [LoopEntries-1:0] train_loop_valid_o,
  output loop_tag_t   [LoopEntries-1:0] train_loop_tag_o,
  output logic        [LoopEntries-1:0] train_loop_dir_o,
  output loop_count_t [LoopEntries-1:0] train_loop_trip_o,
  output logic        [LoopEntries-1:0] train_loop_confident_o,
  // Entries allocated by the commit in u2, and its event one cycle later
  output logic        [LoopEntries-1:0] train_loop_alloc_u2_o,
  output slot_count_t                   train_loop_alloc_u3_o
);

  typedef logic [LoopEntries-1:0] entry_mask_t;
  typedef logic [LoopConfWidth-1:0] conf_t;
  typedef logic [LoopAgeWidth-1:0] age_t;

  localparam loop_count_t CountMax = '1;
  localparam conf_t ConfMax = '1;
  localparam age_t AgeMax = '1;

  typedef struct packed {
    logic        valid;
    loop_tag_t   tag;
    logic        dir;
    loop_count_t trip;
    loop_count_t count;
    conf_t       conf;
    age_t        age;
  } entry_t;

  // What one slot of a commit brings to training
  typedef struct packed {
    logic      train;
    logic      outcome;
    logic      used;
    logic      loop_taken;
    logic      tage_taken;
    loop_tag_t tag;
  } slot_train_t;

  // Hashes use only part of the address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic loop_tag_t loop_tag(pc_t pc);
    return pc[LoopTagWidth-1:0] ^ pc[2*LoopTagWidth-1:LoopTagWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic entry_mask_t lowest_set(entry_mask_t mask);
    entry_mask_t below;
    below = mask << 1;
    for (int unsigned step = 1; step < LoopEntries; step = step * 2) begin
      below |= below << step;
    end
    return mask & ~below;
  endfunction

  // Each step reads only some fields of the slot
  /* verilator lint_off UNUSEDSIGNAL */

  // Update of a hit entry by one trained slot
  function automatic entry_t train_hit(entry_t entry, slot_train_t slot);
    entry_t result;
    result = entry;
    if (slot.outcome == entry.dir) begin
      if (entry.count == CountMax) begin
        result.valid = 1'b0;
      end else begin
        result.count = entry.count + loop_count_t'(1);
      end
    end else begin
      if (entry.count == entry.trip) begin
        result.conf = (entry.conf == ConfMax) ? entry.conf : entry.conf + conf_t'(1);
      end else begin
        result.trip = entry.count;
        result.conf = '0;
      end
      result.count = '0;
    end
    if (slot.used && (slot.loop_taken != slot.outcome)) begin
      result.valid = 1'b0;
    end else if (slot.used && (slot.tage_taken != slot.outcome) && (entry.age != AgeMax)) begin
      result.age = entry.age + age_t'(1);
    end
    return result;
  endfunction

  function automatic entry_t new_entry(slot_train_t slot);
    entry_t result;
    result       = '0;
    result.valid = 1'b1;
    result.tag   = slot.tag;
    result.dir   = !slot.outcome;
    result.age   = AgeMax;
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Effect of one slot on one entry
  function automatic entry_t train_step(entry_t entry, slot_train_t slot, logic hit, logic alloc,
                                        logic age_down);
    entry_t result;
    result = entry;
    if (alloc) begin
      result = new_entry(slot);
    end else if (hit) begin
      result = train_hit(entry, slot);
    end else if (age_down) begin
      result.age = entry.age - age_t'(1);
    end
    return result;
  endfunction

  entry_t [LoopEntries-1:0] entry_q;
  entry_t [LoopEntries-1:0] entry_d;
  logic entry_en;

  // u1
  logic valid_u1;
  slot_train_t [NumSlots-1:0] slot_u1;
  entry_mask_t [NumSlots-1:0] hit_u1;
  logic [NumSlots-1:0][NumSlots-1:0] same_prev_u1;

  // u2
  logic valid_u2_q;
  slot_train_t [NumSlots-1:0] slot_u2_q;
  entry_mask_t [NumSlots-1:0] hit_u2_q;
  logic [NumSlots-1:0][NumSlots-1:0] same_prev_u2_q;
  logic [NumSlots-1:0] train_u2;
  entry_mask_t [NumSlots-1:0] hit_fwd_u2;

  // Slot 0 works on the table, slot 1 on the table after slot 0
  entry_mask_t hit0_u2;
  entry_mask_t free0_u2;
  entry_mask_t alloc0_u2;
  logic want_alloc0_u2;
  logic age_down0_u2;
  entry_t [LoopEntries-1:0] after0_u2;

  entry_mask_t hit1_u2;
  entry_mask_t free1_u2;
  entry_mask_t alloc1_u2;
  logic want_alloc1_u2;
  logic age_down1_u2;
  entry_t [LoopEntries-1:0] after1_u2;

  entry_mask_t valid_before_u2;
  entry_mask_t valid_after_u2;

  // Tag changes of the last u2, for the commit behind it
  entry_mask_t changed_q;
  entry_mask_t [NumSlots-1:0] new_tag_q;
  entry_mask_t changed_d;
  entry_mask_t [NumSlots-1:0] new_tag_d;

  slot_count_t alloc_u3_q;

  // Take the commits that train with the loop predictor enabled. A commit in
  // u1 during the sweep would write the table after it, so it is dropped.
  assign valid_u1 = ftq_loop_u1_i.valid && ftq_loop_u1_i.train && ftq_loop_u1_i.meta.en.loop
                 && !sweep_busy_i;

  // Find the branch, the outcome and the loop meta of each slot. With TAGE
  // disabled the TAGE meta is zero and the slot took the bimodal direction.
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      offset_t offset;
      offset = ftq_loop_u1_i.meta.btb.slot[slot].offset;
      slot_u1[slot].train = valid_u1 && ftq_loop_u1_i.meta.btb.slot[slot].valid
                            && (ftq_loop_u1_i.meta.btb.slot[slot].kind == CfiCond)
                            && (offset <= ftq_loop_u1_i.end_offset)
                            && ftq_loop_u1_i.cond_mask[offset];
      slot_u1[slot].outcome = ftq_loop_u1_i.taken_cfi.valid
                              && (ftq_loop_u1_i.taken_cfi.offset == offset);
      slot_u1[slot].used = ftq_loop_u1_i.meta.loop.used[slot];
      slot_u1[slot].loop_taken = ftq_loop_u1_i.meta.loop.taken[slot];
      slot_u1[slot].tage_taken = ftq_loop_u1_i.meta.en.tage ?
          ftq_loop_u1_i.meta.tage.slot[slot].tage_taken :
          ftq_loop_u1_i.meta.bim.ctr[offset][BimCtrWidth-1];
      slot_u1[slot].tag = loop_tag({ftq_loop_u1_i.meta.start_pc[PcWidth-1:OffsetWidth], offset});
    end
  end

  // Search the table as it is before the commit now in u2
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
        hit_u1[slot][entry] = entry_q[entry].valid && (entry_q[entry].tag == slot_u1[slot].tag);
      end
      for (int unsigned prev = 0; prev < NumSlots; prev++) begin
        same_prev_u1[slot][prev] = slot_u1[slot].tag == slot_u2_q[prev].tag;
      end
    end
  end

  // Register the commit into u2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_u2_q <= 1'b0;
    end else begin
      valid_u2_q <= valid_u1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_u2_q      <= '0;
      hit_u2_q       <= '0;
      same_prev_u2_q <= '0;
    end else if (valid_u1) begin
      slot_u2_q      <= slot_u1;
      hit_u2_q       <= hit_u1;
      same_prev_u2_q <= same_prev_u1;
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_forward
    assign train_u2[slot] = valid_u2_q && slot_u2_q[slot].train;

    // Drop hits on entries the last u2 retagged or invalidated, and add its new tags
    always_comb begin
      hit_fwd_u2[slot] = hit_u2_q[slot] & ~changed_q;
      for (int unsigned prev = 0; prev < NumSlots; prev++) begin
        if (same_prev_u2_q[slot][prev]) begin
          hit_fwd_u2[slot] |= new_tag_q[prev];
        end
      end
    end
  end

  // Train slot 0
  assign hit0_u2 = train_u2[0] ? hit_fwd_u2[0] : '0;
  assign want_alloc0_u2 = train_u2[0] && !(|hit0_u2)
                          && (slot_u2_q[0].tage_taken != slot_u2_q[0].outcome);

  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      free0_u2[entry] = !entry_q[entry].valid || (entry_q[entry].age == '0);
    end
  end

  assign alloc0_u2 = want_alloc0_u2 ? lowest_set(free0_u2) : '0;
  assign age_down0_u2 = want_alloc0_u2 && !(|free0_u2);

  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      after0_u2[entry] =
        train_step(entry_q[entry], slot_u2_q[0], hit0_u2[entry], alloc0_u2[entry], age_down0_u2);
    end
  end

  // Train slot 1. Its tag differs from slot 0's in the offset bits, so it can
  // lose its hit to slot 0's allocation but never share an entry with slot 0.
  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      hit1_u2[entry]  = train_u2[1] && hit_fwd_u2[1][entry] && !alloc0_u2[entry];
      free1_u2[entry] = !after0_u2[entry].valid || (after0_u2[entry].age == '0);
    end
  end

  assign want_alloc1_u2 = train_u2[1] && !(|hit1_u2)
                          && (slot_u2_q[1].tage_taken != slot_u2_q[1].outcome);
  assign alloc1_u2 = want_alloc1_u2 ? lowest_set(free1_u2) : '0;
  assign age_down1_u2 = want_alloc1_u2 && !(|free1_u2);

  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      after1_u2[entry] =
        train_step(after0_u2[entry], slot_u2_q[1], hit1_u2[entry], alloc1_u2[entry], age_down1_u2);
    end
  end

  // Write the table. The sweep wins here rather than at the start of u2, to
  // keep it off the allocation path.
  assign entry_en = sweep_busy_i || valid_u2_q;
  assign entry_d  = sweep_busy_i ? '0 : after1_u2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (entry_en) begin
      entry_q <= entry_d;
    end
  end

  // Record the tag changes for the next commit's hits
  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      valid_before_u2[entry] = entry_q[entry].valid;
      valid_after_u2[entry]  = after1_u2[entry].valid;
    end
  end

  always_comb begin
    if (sweep_busy_i) begin
      changed_d = '1;
      new_tag_d = '0;
    end else if (valid_u2_q) begin
      changed_d    = alloc0_u2 | alloc1_u2 | (valid_before_u2 & ~valid_after_u2);
      new_tag_d[0] = alloc0_u2;
      new_tag_d[1] = alloc1_u2;
    end else begin
      changed_d = '0;
      new_tag_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q <= '0;
      new_tag_q <= '0;
    end else begin
      changed_q <= changed_d;
      new_tag_q <= new_tag_d;
    end
  end

  // Count the allocations of both slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_u3_q <= '0;
    end else if (sweep_busy_i) begin
      alloc_u3_q <= '0;
    end else begin
      alloc_u3_q <= slot_count_t'(|alloc0_u2) + slot_count_t'(|alloc1_u2);
    end
  end

  // Table as seen by the lookup
  always_comb begin
    for (int unsigned entry = 0; entry < LoopEntries; entry++) begin
      train_loop_valid_o[entry]     = entry_q[entry].valid;
      train_loop_tag_o[entry]       = entry_q[entry].tag;
      train_loop_dir_o[entry]       = entry_q[entry].dir;
      train_loop_trip_o[entry]      = entry_q[entry].trip;
      train_loop_confident_o[entry] = entry_q[entry].conf == ConfMax;
    end
  end

  assign train_loop_alloc_u2_o = alloc0_u2 | alloc1_u2;
  assign train_loop_alloc_u3_o = alloc_u3_q;

  // Fields of the commit that the loop predictor does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_update;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    unused_update = ^{ftq_loop_u1_i.idx, ftq_loop_u1_i.taken_cfi.kind, ftq_loop_u1_i.taken_cfi.rvc,
                      ftq_loop_u1_i.taken_cfi.target, ftq_loop_u1_i.meta.start_pc[OffsetWidth-1:0],
                      ftq_loop_u1_i.meta.en.ubtb, ftq_loop_u1_i.meta.en.ras, ftq_loop_u1_i.meta.bim,
                      ftq_loop_u1_i.meta.tage.row};
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      unused_update ^= ^{ftq_loop_u1_i.meta.btb.slot[slot].rvc,
                         ftq_loop_u1_i.meta.btb.slot[slot].target,
                         ftq_loop_u1_i.meta.btb.slot[slot].way,
                         ftq_loop_u1_i.meta.tage.slot[slot].provider,
                         ftq_loop_u1_i.meta.tage.slot[slot].alt,
                         ftq_loop_u1_i.meta.tage.slot[slot].provider_ctr,
                         ftq_loop_u1_i.meta.tage.slot[slot].provider_taken,
                         ftq_loop_u1_i.meta.tage.slot[slot].alt_taken};
    end
  end

endmodule
