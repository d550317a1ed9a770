// Loop predictor training assertions

module dbp_loop_train_checker
  import dbp_pkg::*;
#(
  parameter int unsigned EntryWidth = 43
) (
  input logic                                         clk_i,
  input logic                                         rst_ni,
  input logic                                         sweep_busy_i,
  input logic                                         update_valid_u1_i,
  input logic                                         update_trains_u1_i,
  input logic      [LoopEntries-1:0][ EntryWidth-1:0] entry_q,
  input logic                                         valid_u2_q,
  input logic      [   NumSlots-1:0]                  train_u2,
  input loop_tag_t [   NumSlots-1:0]                  tag_u2,
  input logic      [   NumSlots-1:0][LoopEntries-1:0] hit_u2_q,
  input logic      [   NumSlots-1:0][LoopEntries-1:0] hit_fwd_u2,
  input logic      [LoopEntries-1:0]                  alloc0_u2,
  input logic      [LoopEntries-1:0]                  alloc1_u2,
  input logic      [LoopEntries-1:0]                  free0_u2,
  input logic                                         age_down0_u2,
  input logic                                         age_down1_u2,
  input logic      [LoopEntries-1:0]                  valid_before_u2,
  input logic      [LoopEntries-1:0]                  valid_after_u2
);

  // Entry layout of the training module
  typedef struct packed {
    logic                     valid;
    loop_tag_t                tag;
    logic                     dir;
    loop_count_t              trip;
    loop_count_t              count;
    logic [LoopConfWidth-1:0] conf;
    logic [LoopAgeWidth-1:0]  age;
  } entry_t;

  entry_t [LoopEntries-1:0] entry;
  logic [NumSlots-1:0][LoopEntries-1:0] search_u2;
  logic [LoopEntries-1:0] age_zero;

  if ($bits(entry_t) != EntryWidth) begin : g_bad_layout
    $error("dbp_loop_train_checker: entry layout differs from the training module");
  end

  // Search the table as it is now, with no forwarding
  always_comb begin
    for (int unsigned index = 0; index < LoopEntries; index++) begin
      entry[index] = entry_t'(entry_q[index]);
      age_zero[index] = entry[index].age == '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        search_u2[slot][index] = entry[index].valid && (entry[index].tag == tag_u2[slot]);
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // The design resets asynchronously, and the assertions only sample it
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Forwarded hits equal a search of the current table
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    a_forward_exact :
    assert property (train_u2[slot] && !sweep_busy_i |-> hit_fwd_u2[slot] == search_u2[slot])
    else $error("slot %0d forwarded hits differ from a search of the table", slot);

    a_one_hit :
    assert property (train_u2[slot] |-> $onehot0(hit_fwd_u2[slot]))
    else $error("slot %0d hits several entries in u2", slot);

    c_forward_changed_hit :
    cover property (train_u2[slot] && (hit_u2_q[slot] != hit_fwd_u2[slot]));
  end

  a_slot_tags_differ :
  assert property (&train_u2 |-> tag_u2[0] != tag_u2[1])
  else $error("both slots of a commit carry one tag");

  // Allocation picks the lowest free entry, and only on a miss
  a_alloc_one :
  assert property ($onehot0(alloc0_u2) && $onehot0(alloc1_u2) && !(|(alloc0_u2 & alloc1_u2)))
  else $error("more than one entry allocated for a slot");

  a_alloc0_free :
  assert property (!(|(alloc0_u2 & valid_before_u2 & ~age_zero)))
  else $error("slot 0 allocates over a valid entry with a nonzero age");

  a_alloc0_lowest :
  assert property (|alloc0_u2 |-> ((alloc0_u2 - 1'b1) & free0_u2) == '0)
  else $error("slot 0 allocates above a free entry");

  a_alloc0_on_miss :
  assert property (|alloc0_u2 |-> !(|hit_fwd_u2[0]))
  else $error("slot 0 allocates on a hit");

  // Slot 1 loses its hit when slot 0 allocates over that entry
  a_alloc1_on_miss :
  assert property (|alloc1_u2 |-> !(|(hit_fwd_u2[1] & ~alloc0_u2)))
  else $error("slot 1 allocates on a hit");

  a_age_down_full :
  assert property (age_down0_u2 |-> &valid_before_u2 && !(|age_zero))
  else $error("ages count down while an entry is free");

  a_allocated_valid :
  assert property (|alloc1_u2 |-> |(alloc1_u2 & valid_after_u2))
  else $error("slot 1 allocation left the entry invalid");

  // A commit with training off, or from a block with the loop disabled, is
  // dropped before u2
  a_untrained_dropped :
  assert property (update_valid_u1_i && !update_trains_u1_i |=> !valid_u2_q)
  else $error("loop trained from a commit that may not train it");

  // Training writes only in u2
  a_quiet_without_commit :
  assert property (!valid_u2_q && !sweep_busy_i |=> $stable(entry_q))
  else $error("loop table changed with no commit in u2");

  // Cases the tests must reach
  c_age_down :
  cover property (age_down0_u2 || age_down1_u2);

  c_two_allocations :
  cover property (|alloc0_u2 && |alloc1_u2);

  c_invalidate :
  cover property (valid_u2_q && |(valid_before_u2 & ~valid_after_u2));

endmodule

bind dbp_loop_train dbp_loop_train_checker #(
  .EntryWidth($bits(entry_q[0]))
) u_dbp_loop_train_checker (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .sweep_busy_i   (sweep_busy_i),
  .update_valid_u1_i(ftq_loop_u1_i.valid),
  .update_trains_u1_i(ftq_loop_u1_i.train && ftq_loop_u1_i.meta.en.loop),
  .entry_q        (entry_q),
  .valid_u2_q     (valid_u2_q),
  .train_u2       (train_u2),
  .tag_u2         ({slot_u2_q[1].tag, slot_u2_q[0].tag}),
  .hit_u2_q       (hit_u2_q),
  .hit_fwd_u2     (hit_fwd_u2),
  .alloc0_u2      (alloc0_u2),
  .alloc1_u2      (alloc1_u2),
  .free0_u2       (free0_u2),
  .age_down0_u2   (age_down0_u2),
  .age_down1_u2   (age_down1_u2),
  .valid_before_u2(valid_before_u2),
  .valid_after_u2 (valid_after_u2)
);
