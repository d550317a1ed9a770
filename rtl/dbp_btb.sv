// Main BTB

module dbp_btb
  import dbp_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        sweep_busy_i,
    input  sweep_row_t  sweep_row_i,
    input  logic        pred_btb_s0_read_i,
    input  pc_t         pred_btb_s0_pc_i,
    output btb_lookup_t btb_pred_s1_o,
    input  update_t     ftq_btb_u1_i,
    output logic        btb_alloc_o
);

  typedef logic [BtbWays-1:0] way_mask_t;
  typedef logic [BtbWays-1:0][BtbWays-1:0] way_order_t;

  // Branch fields common to an entry and a slot
  typedef struct packed {
    offset_t   offset;
    cfi_kind_e kind;
    logic      rvc;
    pc_t       target;
  } branch_t;

  // Tree pseudo-LRU of one set
  typedef struct packed {
    logic upper;
    logic lower;
    logic root;
  } plru_t;

  // Recent allocation record
  typedef struct packed {
    logic     valid;
    btb_set_t set;
    btb_tag_t tag;
    offset_t  offset;
    btb_way_t way;
  } alloc_rec_t;

  typedef alloc_rec_t [BtbAllocBufDepth-1:0] alloc_buf_t;

  // Commit decoded in u1, decided in u2
  typedef struct packed {
    btb_set_t   set;
    btb_entry_t entry;
    logic       taken;
    way_mask_t  clear_ways;
    logic       hit;
    btb_way_t   hit_way;
    logic       hit_changed;
    way_mask_t  valid_row;
    plru_t      plru;
    logic       forward;
  } train_t;

  // Way memory writes in u3
  typedef struct packed {
    btb_set_t   set;
    btb_entry_t entry;
    way_mask_t  fill_ways;
    way_mask_t  clear_ways;
  } way_write_t;

  // The valid flag is the top field of an entry
  localparam logic [BtbEntryWidth-1:0] ValidFieldMask = {1'b1, {(BtbEntryWidth - 1) {1'b0}}};

  // Ways of the mask that rank ahead of every other way of the mask
  function automatic way_mask_t first_ways(way_mask_t mask, way_order_t ahead);
    way_mask_t first;
    for (int i = 0; i < BtbWays; i++) begin
      first[i] = mask[i];
      for (int j = 0; j < BtbWays; j++) begin
        if (j != i) begin
          first[i] &= !mask[j] || ahead[i][j];
        end
      end
    end
    return first;
  endfunction

  // Ways of the mask with another way of the mask at a lower offset
  function automatic way_mask_t later_ways(way_mask_t mask, way_order_t below);
    way_mask_t later;
    for (int i = 0; i < BtbWays; i++) begin
      later[i] = 1'b0;
      for (int j = 0; j < BtbWays; j++) begin
        later[i] |= mask[j] && below[j][i];
      end
      later[i] &= mask[i];
    end
    return later;
  endfunction

  function automatic btb_way_t way_index(way_mask_t onehot);
    btb_way_t way;
    way = '0;
    for (int w = 0; w < BtbWays; w++) begin
      way |= btb_way_t'(w) & {BtbWayWidth{onehot[w]}};
    end
    return way;
  endfunction

  function automatic way_mask_t way_decode(btb_way_t way);
    way_mask_t mask;
    mask = '0;
    mask[way] = 1'b1;
    return mask;
  endfunction

  function automatic btb_way_t lowest_way(way_mask_t mask);
    btb_way_t way;
    way = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = btb_way_t'(w);
      end
    end
    return way;
  endfunction

  function automatic btb_way_t plru_victim(plru_t plru);
    return plru.root ? {1'b1, plru.upper} : {1'b0, plru.lower};
  endfunction

  // Point the tree away from the way just used
  function automatic plru_t plru_touch(plru_t plru, btb_way_t way);
    plru_t next;
    next = plru;
    next.root = !way[1];
    if (way[1]) begin
      next.upper = !way[0];
    end else begin
      next.lower = !way[0];
    end
    return next;
  endfunction

  // Select one way onto a slot, all zero when none is selected
  function automatic btb_slot_t slot_from(way_mask_t select, btb_entry_t [BtbWays-1:0] entries);
    logic [$bits(branch_t)-1:0] bits;
    branch_t branch;
    btb_slot_t slot;
    bits = '0;
    for (int w = 0; w < BtbWays; w++) begin
      bits |= {$bits(branch_t) {select[w]}} &
          {entries[w].offset, entries[w].kind, entries[w].rvc, entries[w].target};
    end
    branch      = branch_t'(bits);
    slot.valid  = |select;
    slot.offset = branch.offset;
    slot.kind   = branch.kind;
    slot.rvc    = branch.rvc;
    slot.target = branch.target;
    slot.way    = way_index(select);
    return slot;
  endfunction

  logic lookup_en;
  btb_set_t lookup_set_s0;
  btb_tag_t lookup_tag_s1;
  offset_t lookup_offset_s1;
  btb_entry_t [BtbWays-1:0] way_entry_s1;
  way_mask_t way_hit_s1;
  way_order_t way_below_s1;
  way_order_t way_ahead_s1;
  way_mask_t slot0_ways_s1;
  way_mask_t later0_ways_s1;
  way_mask_t slot1_ways_s1;
  way_mask_t later1_ways_s1;

  logic ram_wr_en[BtbWays];
  btb_set_t ram_wr_addr;
  logic [BtbEntryWidth-1:0] ram_wr_data[BtbWays];
  logic [BtbEntryWidth-1:0] ram_wr_mask[BtbWays];

  way_mask_t [BtbSets-1:0] way_valid_q;
  plru_t [BtbSets-1:0] plru_q;
  logic [BtbSets-1:0] row_en;
  way_mask_t row_valid_d;
  plru_t row_plru_d;
  alloc_buf_t alloc_buf_q;
  alloc_buf_t alloc_buf_d;
  logic alloc_buf_en;

  logic train_valid_u1;
  btb_set_t set_u1;
  way_mask_t clear_ways_u1;
  train_t train_u1;
  btb_slot_t [NumSlots-1:0] meta_slot_u1;
  logic [NumSlots-1:0] slot_changed_u1;
  logic [NumSlots-1:0] slot_hit_u1;

  logic train_valid_u2;
  logic train_fire_u2;
  train_t train_u2_q;
  way_mask_t fwd_valid_row_q;
  plru_t fwd_plru_q;
  way_mask_t valid_row_u2;
  plru_t plru_u2;
  way_mask_t kept_row_u2;
  logic [BtbAllocBufDepth-1:0] rec_kept_u2;
  logic [BtbAllocBufDepth-1:0] rec_match_u2;
  logic recent_u2;
  btb_way_t recent_way_u2;
  logic alloc_u2;
  btb_way_t alloc_way_u2;
  btb_way_t used_way_u2;
  logic fill_u2;
  way_mask_t fill_ways_u2;
  way_mask_t new_row_u2;
  plru_t new_plru_u2;
  alloc_rec_t new_rec_u2;
  way_write_t write_u2;

  logic write_valid_u3;
  logic write_fire_u3;
  way_write_t write_u3_q;

  /////////////////////////////////////////////////////////////////////////////
  // Lookup
  /////////////////////////////////////////////////////////////////////////////

  // Read the set of the s0 block. The enable carries no restart or override
  // of this cycle, which stay off the memory enable pins.
  assign lookup_en     = pred_btb_s0_read_i;
  assign lookup_set_s0 = btb_set(pred_btb_s0_pc_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_tag_s1    <= '0;
      lookup_offset_s1 <= '0;
    end else if (lookup_en) begin
      lookup_tag_s1    <= btb_tag(pred_btb_s0_pc_i);
      lookup_offset_s1 <= pred_btb_s0_pc_i[OffsetWidth-1:0];
    end
  end

  // Way memories
  for (genvar w = 0; w < BtbWays; w++) begin : g_way
    dbp_ram_1r1w #(
        .Depth(BtbSets),
        .Width(BtbEntryWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (lookup_en),
        .rd_addr_i(lookup_set_s0),
        .rd_data_o(way_entry_s1[w]),
        .wr_en_i  (ram_wr_en[w]),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data[w]),
        .wr_mask_i(ram_wr_mask[w])
    );
  end

  // Compare tags and order the ways by offset
  always_comb begin
    for (int i = 0; i < BtbWays; i++) begin
      way_hit_s1[i] = way_entry_s1[i].valid
          && (way_entry_s1[i].tag == lookup_tag_s1)
          && (way_entry_s1[i].offset >= lookup_offset_s1);
      for (int j = 0; j < BtbWays; j++) begin
        way_below_s1[i][j] = way_entry_s1[i].offset < way_entry_s1[j].offset;
        way_ahead_s1[i][j] = way_below_s1[i][j]
            || ((way_entry_s1[i].offset == way_entry_s1[j].offset) && (i < j));
      end
    end
  end

  // Rank the hits into two slots and the cut flag
  assign slot0_ways_s1 = first_ways(way_hit_s1, way_ahead_s1);
  assign later0_ways_s1 = later_ways(way_hit_s1, way_below_s1);
  assign slot1_ways_s1 = first_ways(later0_ways_s1, way_ahead_s1);
  assign later1_ways_s1 = later_ways(later0_ways_s1, way_below_s1);

  assign btb_pred_s1_o.slot[0] = slot_from(slot0_ways_s1, way_entry_s1);
  assign btb_pred_s1_o.slot[1] = slot_from(slot1_ways_s1, way_entry_s1);
  assign btb_pred_s1_o.third = |later1_ways_s1;

  /////////////////////////////////////////////////////////////////////////////
  // Training u1: decode the commit and read the flop rows
  /////////////////////////////////////////////////////////////////////////////

  assign train_valid_u1 = ftq_btb_u1_i.valid && ftq_btb_u1_i.train && !sweep_busy_i;

  // Find unconfirmed slots and the slot of the taken branch
  assign meta_slot_u1 = ftq_btb_u1_i.meta.btb.slot;

  always_comb begin
    clear_ways_u1 = '0;
    for (int k = 0; k < NumSlots; k++) begin
      logic reached;
      logic confirmed;
      reached = meta_slot_u1[k].valid && (meta_slot_u1[k].offset <= ftq_btb_u1_i.end_offset);
      confirmed = ((meta_slot_u1[k].kind == CfiCond)
                   && ftq_btb_u1_i.cond_mask[meta_slot_u1[k].offset])
          || (ftq_btb_u1_i.taken_cfi.valid
              && (ftq_btb_u1_i.taken_cfi.offset == meta_slot_u1[k].offset));
      if (reached && !confirmed) begin
        clear_ways_u1 |= way_decode(meta_slot_u1[k].way);
      end
      slot_hit_u1[k] = ftq_btb_u1_i.taken_cfi.valid
          && meta_slot_u1[k].valid
          && (meta_slot_u1[k].offset == ftq_btb_u1_i.taken_cfi.offset);
      slot_changed_u1[k] = (meta_slot_u1[k].kind != ftq_btb_u1_i.taken_cfi.kind)
          || (meta_slot_u1[k].rvc != ftq_btb_u1_i.taken_cfi.rvc)
          || (meta_slot_u1[k].target != ftq_btb_u1_i.taken_cfi.target);
    end
  end

  // Read the set's valid bits and tree, and note a write to it now in u2
  assign set_u1 = btb_set(ftq_btb_u1_i.meta.start_pc);

  always_comb begin
    train_u1.set          = set_u1;
    train_u1.entry.valid  = 1'b1;
    train_u1.entry.tag    = btb_tag(ftq_btb_u1_i.meta.start_pc);
    train_u1.entry.offset = ftq_btb_u1_i.taken_cfi.offset;
    train_u1.entry.kind   = ftq_btb_u1_i.taken_cfi.kind;
    train_u1.entry.rvc    = ftq_btb_u1_i.taken_cfi.rvc;
    train_u1.entry.target = ftq_btb_u1_i.taken_cfi.target;
    train_u1.taken        = ftq_btb_u1_i.taken_cfi.valid;
    train_u1.clear_ways   = clear_ways_u1;
    train_u1.hit          = |slot_hit_u1;
    train_u1.hit_way      = slot_hit_u1[0] ? meta_slot_u1[0].way : meta_slot_u1[1].way;
    train_u1.hit_changed  = slot_hit_u1[0] ? slot_changed_u1[0] : slot_changed_u1[1];
    train_u1.valid_row    = way_valid_q[set_u1];
    train_u1.plru         = plru_q[set_u1];
    train_u1.forward      = train_fire_u2 && (train_u2_q.set == set_u1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_valid_u2 <= 1'b0;
    end else begin
      train_valid_u2 <= train_valid_u1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_u2_q <= '0;
    end else if (train_valid_u1) begin
      train_u2_q <= train_u1;
    end
  end

  /////////////////////////////////////////////////////////////////////////////
  // Training u2: decide and write the flops
  /////////////////////////////////////////////////////////////////////////////

  assign train_fire_u2 = train_valid_u2 && !sweep_busy_i;

  // Take the row written by the previous commit when it was the same set
  assign valid_row_u2  = train_u2_q.forward ? fwd_valid_row_q : train_u2_q.valid_row;
  assign plru_u2       = train_u2_q.forward ? fwd_plru_q : train_u2_q.plru;

  // Invalidate unconfirmed ways and drop their records
  assign kept_row_u2   = valid_row_u2 & ~train_u2_q.clear_ways;

  always_comb begin
    for (int r = 0; r < BtbAllocBufDepth; r++) begin
      logic same_set;
      same_set = alloc_buf_q[r].set == train_u2_q.set;
      rec_kept_u2[r] = alloc_buf_q[r].valid
          && !(same_set && train_u2_q.clear_ways[alloc_buf_q[r].way]);
      rec_match_u2[r] = rec_kept_u2[r]
          && same_set
          && (alloc_buf_q[r].tag == train_u2_q.entry.tag)
          && (alloc_buf_q[r].offset == train_u2_q.entry.offset);
    end
  end

  // Pick the newest matching record
  always_comb begin
    recent_way_u2 = '0;
    for (int r = BtbAllocBufDepth - 1; r >= 0; r--) begin
      if (rec_match_u2[r]) begin
        recent_way_u2 = alloc_buf_q[r].way;
      end
    end
  end

  // Choose the way: slot hit, recent allocation, or a new allocation
  assign recent_u2 = train_u2_q.taken && !train_u2_q.hit && |rec_match_u2;
  assign alloc_u2 = train_u2_q.taken && !train_u2_q.hit && !(|rec_match_u2);
  assign alloc_way_u2 = (&kept_row_u2) ? plru_victim(plru_u2) : lowest_way(~kept_row_u2);
  assign used_way_u2  = train_u2_q.hit ? train_u2_q.hit_way
                      : recent_u2      ? recent_way_u2
                      : alloc_way_u2;

  assign fill_u2 = (train_u2_q.hit && train_u2_q.hit_changed) || recent_u2 || alloc_u2;
  assign fill_ways_u2 = fill_u2 ? way_decode(used_way_u2) : '0;
  assign new_row_u2 = kept_row_u2 | fill_ways_u2;
  assign new_plru_u2 = train_u2_q.taken ? plru_touch(plru_u2, used_way_u2) : plru_u2;

  // Update the allocation buffer, newest record at index 0
  always_comb begin
    alloc_rec_t [BtbAllocBufDepth-1:0] kept;
    kept = alloc_buf_q;
    for (int r = 0; r < BtbAllocBufDepth; r++) begin
      kept[r].valid = rec_kept_u2[r]
          && !(alloc_u2
               && (alloc_buf_q[r].set == train_u2_q.set)
               && (alloc_buf_q[r].way == alloc_way_u2));
    end

    new_rec_u2.valid  = 1'b1;
    new_rec_u2.set    = train_u2_q.set;
    new_rec_u2.tag    = train_u2_q.entry.tag;
    new_rec_u2.offset = train_u2_q.entry.offset;
    new_rec_u2.way    = alloc_way_u2;

    if (alloc_u2) begin
      alloc_buf_d = {kept[BtbAllocBufDepth-2:0], new_rec_u2};
    end else begin
      alloc_buf_d = kept;
    end
  end

  // Write the flop rows, cleared as a whole during the sweep
  assign row_valid_d = sweep_busy_i ? '0 : new_row_u2;
  assign row_plru_d  = sweep_busy_i ? '0 : new_plru_u2;

  for (genvar s = 0; s < BtbSets; s++) begin : g_row_en
    assign row_en[s] = sweep_busy_i || (train_fire_u2 && (train_u2_q.set == btb_set_t'(s)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_valid_q <= '0;
      plru_q      <= '0;
    end else begin
      for (int s = 0; s < BtbSets; s++) begin
        if (row_en[s]) begin
          way_valid_q[s] <= row_valid_d;
          plru_q[s]      <= row_plru_d;
        end
      end
    end
  end

  assign alloc_buf_en = sweep_busy_i || train_fire_u2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_buf_q <= '0;
    end else if (alloc_buf_en) begin
      alloc_buf_q <= sweep_busy_i ? '0 : alloc_buf_d;
    end
  end

  // Keep the written row for a back-to-back commit to the same set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_row_q <= '0;
      fwd_plru_q      <= '0;
    end else if (train_fire_u2) begin
      fwd_valid_row_q <= new_row_u2;
      fwd_plru_q      <= new_plru_u2;
    end
  end

  // Count a new entry
  assign btb_alloc_o         = train_fire_u2 && alloc_u2;

  // Pass the way writes to u3
  assign write_u2.set        = train_u2_q.set;
  assign write_u2.entry      = train_u2_q.entry;
  assign write_u2.fill_ways  = fill_ways_u2;
  assign write_u2.clear_ways = train_u2_q.clear_ways & ~fill_ways_u2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_u3 <= 1'b0;
    end else begin
      write_valid_u3 <= train_fire_u2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_u3_q <= '0;
    end else if (train_fire_u2) begin
      write_u3_q <= write_u2;
    end
  end

  /////////////////////////////////////////////////////////////////////////////
  // Training u3: write the way memories
  /////////////////////////////////////////////////////////////////////////////

  assign write_fire_u3 = write_valid_u3 && !sweep_busy_i;
  assign ram_wr_addr   = sweep_busy_i ? sweep_row_i : write_u3_q.set;

  // Fill a way whole, or clear its valid bit alone
  always_comb begin
    for (int w = 0; w < BtbWays; w++) begin
      if (sweep_busy_i) begin
        ram_wr_en[w]   = 1'b1;
        ram_wr_data[w] = '0;
        ram_wr_mask[w] = '1;
      end else if (write_u3_q.fill_ways[w]) begin
        ram_wr_en[w]   = write_fire_u3;
        ram_wr_data[w] = write_u3_q.entry;
        ram_wr_mask[w] = '1;
      end else begin
        ram_wr_en[w]   = write_fire_u3 && write_u3_q.clear_ways[w];
        ram_wr_data[w] = '0;
        ram_wr_mask[w] = ValidFieldMask;
      end
    end
  end

  // The queue index, the enables and the direction meta are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_update;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_update = ^{
    ftq_btb_u1_i.idx, ftq_btb_u1_i.meta.en, ftq_btb_u1_i.meta.bim, ftq_btb_u1_i.meta.tage
  };

endmodule
