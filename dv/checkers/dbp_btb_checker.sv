// Main BTB assertions

module dbp_btb_checker
  import dbp_pkg::*;
#(
    localparam int unsigned PlruWidth = BtbWays - 1,
    localparam int unsigned RecWidth  = 1 + BtbSetWidth + BtbTagWidth + OffsetWidth + BtbWayWidth
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              sweep_busy_i,
    input sweep_row_t                                        sweep_row_i,
    input logic                                              read_s0_i,
    input update_t                                           ftq_btb_u1_i,
    input btb_lookup_t                                       btb_pred_s1_i,
    input offset_t                                           lookup_offset_s1_i,
    input btb_entry_t  [         BtbWays-1:0]                way_entry_s1_i,
    input logic        [         BtbWays-1:0]                way_hit_s1_i,
    input logic        [         BtbSets-1:0][  BtbWays-1:0] way_valid_i,
    input logic        [         BtbSets-1:0][PlruWidth-1:0] plru_i,
    input logic        [BtbAllocBufDepth-1:0][ RecWidth-1:0] alloc_buf_i,
    input logic                                              train_fire_u2_i,
    input btb_set_t                                          train_set_u2_i,
    input logic                                              train_taken_u2_i,
    input logic        [         BtbWays-1:0]                valid_row_u2_i,
    input logic        [       PlruWidth-1:0]                plru_u2_i,
    input logic        [         BtbWays-1:0]                kept_row_u2_i,
    input logic                                              alloc_u2_i,
    input btb_way_t                                          alloc_way_u2_i,
    input btb_way_t                                          used_way_u2_i,
    input logic        [         BtbWays-1:0]                fill_ways_u2_i,
    input logic        [         BtbWays-1:0]                new_row_u2_i,
    input logic        [       PlruWidth-1:0]                new_plru_u2_i,
    input logic                                              recent_u2_i,
    input logic                                              forward_u2_i,
    input logic                                              ram_wr_en_i       [BtbWays],
    input btb_set_t                                          ram_wr_addr_i,
    input logic        [   BtbEntryWidth-1:0]                ram_wr_data_i     [BtbWays],
    input logic        [   BtbEntryWidth-1:0]                ram_wr_mask_i     [BtbWays],
    input logic                                              alloc_event_i
);

  typedef struct packed {
    logic upper;
    logic lower;
    logic root;
  } plru_t;

  typedef struct packed {
    logic     valid;
    btb_set_t set;
    btb_tag_t tag;
    offset_t  offset;
    btb_way_t way;
  } alloc_rec_t;

  localparam int unsigned ValidBit = BtbEntryWidth - 1;

  function automatic btb_way_t victim_of(plru_t plru);
    if (plru.root) begin
      return {1'b1, plru.upper};
    end
    return {1'b0, plru.lower};
  endfunction

  // Every way below the given one is set in the mask
  function automatic logic valid_below(logic [BtbWays-1:0] mask, btb_way_t way);
    logic below;
    below = 1'b1;
    for (int w = 0; w < BtbWays; w++) begin
      if (btb_way_t'(w) < way) begin
        below &= mask[w];
      end
    end
    return below;
  endfunction

  alloc_rec_t [BtbAllocBufDepth-1:0] alloc_buf;
  plru_t plru_u2;
  plru_t new_plru_u2;
  logic in_reset;
  logic read_s1_q;
  logic lookup_known;
  update_t update_u2_q;
  // Only the fields this table trains from are checked
  /* verilator lint_off UNUSEDSIGNAL */
  update_t update_u3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  btb_set_t train_set_u3_q;
  btb_slot_t [NumSlots-1:0] slot_u3;

  assign alloc_buf   = alloc_buf_i;
  assign plru_u2     = plru_u2_i;
  assign new_plru_u2 = new_plru_u2_i;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset    = !rst_ni;

  // The read data is unknown until the first read after reset, so a lookup is
  // checked in the cycle after its read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1_q <= 1'b0;
    end else begin
      read_s1_q <= read_s0_i;
    end
  end

  assign lookup_known = read_s1_q;

  // Follow each commit to its memory write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_u2_q    <= '0;
      update_u3_q    <= '0;
      train_set_u3_q <= '0;
    end else begin
      update_u2_q    <= ftq_btb_u1_i;
      update_u3_q    <= update_u2_q;
      train_set_u3_q <= train_set_u2_i;
    end
  end

  assign slot_u3 = update_u3_q.meta.btb.slot;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  /////////////////////////////////////////////////////////////////////////////
  // Lookup
  /////////////////////////////////////////////////////////////////////////////

  // Slot 1 follows slot 0, and a cut block has slot 1
  a_slot1_after_slot0 :
  assert property (
    (lookup_known && btb_pred_s1_i.slot[1].valid) |->
      btb_pred_s1_i.slot[0].valid
      && (btb_pred_s1_i.slot[1].offset > btb_pred_s1_i.slot[0].offset)
      && (btb_pred_s1_i.slot[1].way != btb_pred_s1_i.slot[0].way))
  else $error("BTB slot 1 without an earlier slot 0");

  a_cut_has_slot1 :
  assert property ((lookup_known && btb_pred_s1_i.third) |-> btb_pred_s1_i.slot[1].valid)
  else $error("BTB cut flag without slot 1");

  for (genvar k = 0; k < NumSlots; k++) begin : g_slot
    btb_slot_t slot;

    assign slot = btb_pred_s1_i.slot[k];

    // An empty slot is all zero
    a_empty_slot_zero :
    assert property ((lookup_known && !slot.valid) |-> (slot == '0))
    else $error("BTB empty slot %0d is not zero", k);

    // A slot is a hit copied from its way
    a_slot_from_hit :
    assert property (
      (lookup_known && slot.valid) |->
        way_hit_s1_i[slot.way]
        && (slot.offset >= lookup_offset_s1_i)
        && (slot.offset == way_entry_s1_i[slot.way].offset)
        && (slot.kind == way_entry_s1_i[slot.way].kind)
        && (slot.rvc == way_entry_s1_i[slot.way].rvc)
        && (slot.target == way_entry_s1_i[slot.way].target))
    else $error("BTB slot %0d does not match way %0d", k, slot.way);
  end

  for (genvar w = 0; w < BtbWays; w++) begin : g_rank
    offset_t offset;
    logic after0;
    logic after1;

    // Rank of this way against each slot, lower way first on equal offsets
    assign offset = way_entry_s1_i[w].offset;
    assign after0 = (offset > btb_pred_s1_i.slot[0].offset)
        || ((offset == btb_pred_s1_i.slot[0].offset) && (int'(btb_pred_s1_i.slot[0].way) <= w));
    assign after1 = (offset > btb_pred_s1_i.slot[1].offset)
        || ((offset == btb_pred_s1_i.slot[1].offset) && (int'(btb_pred_s1_i.slot[1].way) <= w));

    // No hit ranks ahead of slot 0
    a_slot0_first :
    assert property ((lookup_known && way_hit_s1_i[w]) |-> btb_pred_s1_i.slot[0].valid && after0)
    else $error("BTB way %0d ranks ahead of slot 0", w);

    // No hit beyond slot 0 ranks ahead of slot 1
    a_slot1_second :
    assert property (
      (lookup_known && way_hit_s1_i[w] && (offset > btb_pred_s1_i.slot[0].offset)) |->
        btb_pred_s1_i.slot[1].valid && after1)
    else $error("BTB way %0d ranks ahead of slot 1", w);

    // A hit beyond slot 1 cuts the block
    a_cut_beyond_slot1 :
    assert property (
      (lookup_known
       && way_hit_s1_i[w]
       && btb_pred_s1_i.slot[1].valid
       && (offset > btb_pred_s1_i.slot[1].offset)) |-> btb_pred_s1_i.third)
    else $error("BTB way %0d lies beyond slot 1 but the block is not cut", w);
  end

  // No lookup reads a row that the sweep is writing
  a_no_read_in_sweep :
  assert property (read_s0_i |-> !sweep_busy_i)
  else $error("BTB read during the sweep");

  /////////////////////////////////////////////////////////////////////////////
  // Training decisions
  /////////////////////////////////////////////////////////////////////////////

  // A commit that may not train leaves the flops alone
  a_untrained_quiet :
  assert property ((ftq_btb_u1_i.valid && !ftq_btb_u1_i.train) |=> !train_fire_u2_i)
  else $error("BTB trained from a commit with training off");

  // A new entry is counted exactly when one is allocated
  a_alloc_event :
  assert property (alloc_event_i == (train_fire_u2_i && alloc_u2_i))
  else $error("BTB allocation event differs from the u2 allocation");

  // The forwarded row equals the flop row a full read would give now
  a_u2_row_current :
  assert property (
    train_fire_u2_i |->
      (valid_row_u2_i == way_valid_i[train_set_u2_i]) && (plru_u2_i == plru_i[train_set_u2_i]))
  else $error("BTB u2 row of set %0d is stale", train_set_u2_i);

  // Allocate the lowest invalid way, or the victim when all are valid
  a_alloc_lowest_invalid :
  assert property (
    (train_fire_u2_i && alloc_u2_i && !(&kept_row_u2_i)) |->
      !kept_row_u2_i[alloc_way_u2_i] && valid_below(
      kept_row_u2_i, alloc_way_u2_i
  ))
  else $error("BTB allocation over a valid way in set %0d", train_set_u2_i);

  a_alloc_victim :
  assert property (
    (train_fire_u2_i && alloc_u2_i && (&kept_row_u2_i)) |-> (alloc_way_u2_i == victim_of(
      plru_u2
  )))
  else $error("BTB allocation missed the pseudo-LRU victim");

  // A touched way is never the next victim
  a_touch_not_victim :
  assert property ((train_fire_u2_i && train_taken_u2_i) |-> (victim_of(
      new_plru_u2
  ) != used_way_u2_i))
  else $error("BTB touched way %0d is still the victim", used_way_u2_i);

  // Without a taken branch nothing is filled and the tree stays
  a_no_taken_no_fill :
  assert property (
    (train_fire_u2_i && !train_taken_u2_i) |->
      (fill_ways_u2_i == '0) && (new_plru_u2_i == plru_u2_i))
  else $error("BTB fill without a taken branch");

  a_one_fill :
  assert property (train_fire_u2_i |-> $onehot0(fill_ways_u2_i))
  else $error("BTB fills %0d ways at once", $countones(fill_ways_u2_i));

  /////////////////////////////////////////////////////////////////////////////
  // Allocation buffer
  /////////////////////////////////////////////////////////////////////////////

  for (genvar r = 0; r < BtbAllocBufDepth; r++) begin : g_rec
    // A record names a valid way
    a_record_valid_way :
    assert property (alloc_buf[r].valid |-> way_valid_i[alloc_buf[r].set][alloc_buf[r].way])
    else $error("BTB allocation record %0d names an invalid way", r);

    for (genvar q = r + 1; q < BtbAllocBufDepth; q++) begin : g_pair
      // Records never share a way or a branch
      a_records_distinct :
      assert property (
        (alloc_buf[r].valid && alloc_buf[q].valid && (alloc_buf[r].set == alloc_buf[q].set)) |->
          (alloc_buf[r].way != alloc_buf[q].way)
          && ((alloc_buf[r].tag != alloc_buf[q].tag)
              || (alloc_buf[r].offset != alloc_buf[q].offset)))
      else $error("BTB allocation records %0d and %0d overlap", r, q);
    end
  end

  /////////////////////////////////////////////////////////////////////////////
  // Way memory writes
  /////////////////////////////////////////////////////////////////////////////

  for (genvar w = 0; w < BtbWays; w++) begin : g_write
    btb_entry_t data;
    logic full;
    logic clear;

    assign data  = ram_wr_data_i[w];
    assign full  = ram_wr_mask_i[w] == '1;
    assign clear = ram_wr_mask_i[w] == (BtbEntryWidth)'(1) << ValidBit;

    // The sweep zeroes the sweep row of every way
    a_sweep_write :
    assert property (
      sweep_busy_i |-> ram_wr_en_i[w] && full && (data == '0) && (ram_wr_addr_i == sweep_row_i))
    else $error("BTB sweep write of way %0d is wrong", w);

    // The memory valid bit follows the flop valid bit
    a_memory_valid_tracks_flop :
    assert property (
      (ram_wr_en_i[w] && !sweep_busy_i) |->
        (full || clear) && (data.valid == way_valid_i[ram_wr_addr_i][w]))
    else $error("BTB memory valid of set %0d way %0d differs from its flop", ram_wr_addr_i, w);

    a_flop_change_written :
    assert property ((train_fire_u2_i && (new_row_u2_i[w] != way_valid_i[train_set_u2_i][w])) |=>
                     sweep_busy_i || (ram_wr_en_i[w] && (ram_wr_addr_i == train_set_u3_q)))
    else $error("BTB flop valid of way %0d changed without a memory write", w);

    // A training write comes from the commit two cycles earlier
    a_write_from_commit :
    assert property ((ram_wr_en_i[w] && !sweep_busy_i) |->
                     update_u3_q.valid && update_u3_q.train && (ram_wr_addr_i == btb_set(
        update_u3_q.meta.start_pc
    )))
    else $error("BTB way %0d written without a commit", w);

    // A fill writes the committed branch whole
    a_fill_is_branch :
    assert property ((ram_wr_en_i[w] && !sweep_busy_i && full) |->
                     data.valid && (data.tag == btb_tag(
        update_u3_q.meta.start_pc
    )) && update_u3_q.taken_cfi.valid && (data.offset == update_u3_q.taken_cfi.offset) &&
        (data.kind == update_u3_q.taken_cfi.kind) && (data.rvc == update_u3_q.taken_cfi.rvc) &&
        (data.target == update_u3_q.taken_cfi.target))
    else $error("BTB fill of way %0d is not the committed branch", w);

    // A clear names the way of a slot the block reached
    a_clear_reached_slot :
    assert property ((ram_wr_en_i[w] && !sweep_busy_i && clear) |->
                     (slot_u3[0].valid && (slot_u3[0].way == btb_way_t'(w)) &&
                      (slot_u3[0].offset <= update_u3_q.end_offset)) ||
                     (slot_u3[1].valid && (slot_u3[1].way == btb_way_t'(w)) &&
                      (slot_u3[1].offset <= update_u3_q.end_offset)))
    else $error("BTB way %0d cleared without a reached slot", w);
  end

  /////////////////////////////////////////////////////////////////////////////
  // Cover points
  /////////////////////////////////////////////////////////////////////////////

  c_cut_block :
  cover property (lookup_known && btb_pred_s1_i.third);

  c_alloc :
  cover property (alloc_event_i);

  c_forward :
  cover property (train_fire_u2_i && forward_u2_i);

  c_recent_allocation :
  cover property (train_fire_u2_i && recent_u2_i);

  c_victim_allocation :
  cover property (train_fire_u2_i && alloc_u2_i && (&kept_row_u2_i));

  c_fill_and_clear :
  cover property (train_fire_u2_i && (fill_ways_u2_i != '0) && ((valid_row_u2_i & ~kept_row_u2_i) != '0));

endmodule

bind dbp_btb dbp_btb_checker u_btb_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .sweep_busy_i      (sweep_busy_i),
    .sweep_row_i       (sweep_row_i),
    .read_s0_i         (pred_btb_s0_read_i),
    .ftq_btb_u1_i      (ftq_btb_u1_i),
    .btb_pred_s1_i     (btb_pred_s1_o),
    .lookup_offset_s1_i(lookup_offset_s1),
    .way_entry_s1_i    (way_entry_s1),
    .way_hit_s1_i      (way_hit_s1),
    .way_valid_i       (way_valid_q),
    .plru_i            (plru_q),
    .alloc_buf_i       (alloc_buf_q),
    .train_fire_u2_i   (train_fire_u2),
    .train_set_u2_i    (train_u2_q.set),
    .train_taken_u2_i  (train_u2_q.taken),
    .valid_row_u2_i    (valid_row_u2),
    .plru_u2_i         (plru_u2),
    .kept_row_u2_i     (kept_row_u2),
    .alloc_u2_i        (alloc_u2),
    .alloc_way_u2_i    (alloc_way_u2),
    .used_way_u2_i     (used_way_u2),
    .fill_ways_u2_i    (fill_ways_u2),
    .new_row_u2_i      (new_row_u2),
    .new_plru_u2_i     (new_plru_u2),
    .recent_u2_i       (recent_u2),
    .forward_u2_i      (train_u2_q.forward),
    .ram_wr_en_i       (ram_wr_en),
    .ram_wr_addr_i     (ram_wr_addr),
    .ram_wr_data_i     (ram_wr_data),
    .ram_wr_mask_i     (ram_wr_mask),
    .alloc_event_i     (btb_alloc_o)
);
