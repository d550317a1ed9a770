// Return address stack checker

module dbp_ras_checker
  import dbp_pkg::*;
#(
  localparam int unsigned PosWidth  = 1 + FtqIdxWidth,
  localparam int unsigned SnapWidth = PosWidth + RasCountWidth
) (
  input logic clk_i,
  input logic rst_ni,

  // Ports
  input logic                         ras_pred_s1_valid_o,
  input pc_t                          ras_pred_s1_target_o,
  input logic                         pred_ras_s2_valid_i,
  input logic                         pred_ras_s2_en_i,
  input ftq_idx_t                     pred_ras_s2_idx_i,
  input ras_op_e                      pred_ras_s2_op_i,
  input pc_t                          pred_ras_s2_push_pc_i,
  // Only the fields that concern the stack are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input restore_t                     ftq_ras_restore_i,
  input update_t                      ftq_ras_u1_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input pc_t                          ras_top_o,
  input logic     [RasCountWidth-1:0] ras_count_o,
  input logic                         ras_pred_s2_underflow_o,

  // Stack state
  input logic [     PosWidth-1:0]                spec_top_q,
  input logic [RasCountWidth-1:0]                spec_count_q,
  input pc_t  [     FtqDepth-1:0]                slot_addr_q,
  input logic [     FtqDepth-1:0][ PosWidth-1:0] slot_link,
  input logic [     FtqDepth-1:0][SnapWidth-1:0] slot_snap_q,
  input logic [     FtqDepth-1:0]                slot_en_q,
  input pc_t  [     RasDepth-1:0]                commit_stack_q,
  input logic [  RasPtrWidth-1:0]                commit_ptr_q,
  input logic [RasCountWidth-1:0]                commit_count_q
);

  typedef logic [RasCountWidth-1:0] count_t;
  typedef logic [RasPtrWidth-1:0] ptr_t;

  typedef struct packed {
    logic     slot;
    ftq_idx_t idx;
  } pos_t;

  typedef struct packed {
    pos_t   top;
    count_t count;
  } snap_t;

  // Top and count after one operation
  typedef struct packed {
    pos_t   top;
    count_t count;
  } stack_t;

  function automatic pos_t slot_pos(ftq_idx_t idx);
    pos_t pos;
    pos.slot = 1'b1;
    pos.idx  = idx;
    return pos;
  endfunction

  function automatic pos_t stack_pos(ptr_t ptr);
    pos_t pos;
    pos.slot = 1'b0;
    pos.idx  = ftq_idx_t'(ptr);
    return pos;
  endfunction

  function automatic count_t incremented(count_t count);
    return (count == count_t'(RasDepth)) ? count : count + 1'b1;
  endfunction

  function automatic logic pushes(ras_op_e op);
    return (op == RasPush) || (op == RasPopPush);
  endfunction

  function automatic logic pops(ras_op_e op);
    return (op == RasPop) || (op == RasPopPush);
  endfunction

  function automatic ras_op_e kind_op(cfi_kind_e kind);
    case (kind)
      CfiCall, CfiIcall: return RasPush;
      CfiRet:            return RasPop;
      CfiPopPush:        return RasPopPush;
      default:           return RasNone;
    endcase
  endfunction

  function automatic pc_t after_call(pc_t pc, logic rvc);
    return pc + (rvc ? pc_t'(1) : pc_t'(2));
  endfunction

  logic in_reset;
  logic restore_valid_i;
  logic restore_valid_q;
  ftq_idx_t restore_idx_q;
  ras_op_e restore_op_q;
  pc_t restore_addr_q;
  logic upd_valid_u2_q;
  ftq_idx_t upd_idx_u2_q;
  ras_op_e upd_op_u2_q;
  pc_t upd_addr_u2_q;
  logic converting;
  ptr_t landing;
  pos_t landed;
  pos_t top;
  pos_t below_top;
  snap_t restore_snap;
  pos_t restore_top;
  pos_t restore_below;
  logic s2_applied;
  stack_t expect_next;
  pos_t expect_link;
  logic expect_push;
  ftq_idx_t expect_push_idx;
  pc_t expect_push_addr;
  ptr_t expect_ptr;
  count_t expect_commit_count;
  logic [FtqDepth-1:0] names_settled;
  pc_t top_read;
  pc_t below_read;
  pos_t settled_pos;
  logic s2_pushes;
  ras_op_e s2_block_op;
  ras_op_e restore_op;

  // Registered expectations for the next cycle
  logic seen_q;
  stack_t expect_next_q;
  logic expect_push_q;
  ftq_idx_t expect_push_idx_q;
  pc_t expect_push_addr_q;
  pos_t expect_link_q;
  logic snap_written_q;
  ftq_idx_t snap_idx_q;
  snap_t snap_expect_q;
  logic snap_en_q;
  logic commit_seen_q;
  ptr_t expect_ptr_q;
  count_t expect_commit_count_q;
  logic commit_wrote_q;
  pc_t commit_addr_q;
  logic settled_q;
  ftq_idx_t settled_idx_q;
  logic top_out_q;
  pc_t top_out_addr_q;

  assign in_reset = !rst_ni;
  assign restore_valid_i = ftq_ras_restore_i.valid;

  // Follow the redirect to the cycle it applies, and the commit to u2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_valid_q <= 1'b0;
      restore_idx_q   <= '0;
      restore_op_q    <= RasNone;
      restore_addr_q  <= '0;
      upd_valid_u2_q  <= 1'b0;
      upd_idx_u2_q    <= '0;
      upd_op_u2_q     <= RasNone;
      upd_addr_u2_q   <= '0;
    end else begin
      restore_valid_q <= ftq_ras_restore_i.valid;
      restore_idx_q <= ftq_ras_restore_i.idx;
      restore_op_q <= ftq_ras_restore_i.voided ? RasNone : kind_op(ftq_ras_restore_i.kind);
      restore_addr_q <= after_call(ftq_ras_restore_i.pc, ftq_ras_restore_i.rvc);
      upd_valid_u2_q <= ftq_ras_u1_i.valid && ftq_ras_u1_i.meta.en.ras;
      upd_idx_u2_q <= ftq_ras_u1_i.idx;
      upd_op_u2_q <= ftq_ras_u1_i.taken_cfi.valid ? kind_op(ftq_ras_u1_i.taken_cfi.kind) : RasNone;
      upd_addr_u2_q <= after_call(
        {
          ftq_ras_u1_i.meta.start_pc[PcWidth-1:OffsetWidth], ftq_ras_u1_i.taken_cfi.offset
        },
        ftq_ras_u1_i.taken_cfi.rvc
      );
    end
  end

  // Where the commit's push lands, found from the committed pointer and count
  assign converting = upd_valid_u2_q && pushes(upd_op_u2_q);
  assign landing = (upd_op_u2_q == RasPopPush && commit_count_q != '0) ? commit_ptr_q :
                                                                        commit_ptr_q + 1'b1;
  assign landed = stack_pos(landing);

  function automatic pos_t settled(pos_t pos, logic convert, ftq_idx_t idx, pos_t target);
    if (convert && pos == slot_pos(idx)) begin
      return target;
    end
    return pos;
  endfunction

  function automatic pos_t below(pos_t pos, logic [FtqDepth-1:0][PosWidth-1:0] links);
    if (pos.slot) begin
      return pos_t'(links[pos.idx]);
    end
    return stack_pos(ptr_t'(pos.idx) - 1'b1);
  endfunction

  function automatic pc_t address(pos_t pos, pc_t [FtqDepth-1:0] slots, pc_t [RasDepth-1:0] stack);
    if (pos.slot) begin
      return slots[pos.idx];
    end
    return stack[ptr_t'(pos.idx)];
  endfunction

  // Recompute the top, count and slot write of this cycle from the state
  always_comb begin
    top = pos_t'(spec_top_q);
    below_top = below(top, slot_link);
    restore_snap = snap_t'(slot_snap_q[restore_idx_q]);
    restore_op = slot_en_q[restore_idx_q] ? restore_op_q : RasNone;
    s2_block_op = pred_ras_s2_en_i ? pred_ras_s2_op_i : RasNone;
    restore_top = restore_snap.top;
    restore_below = below(restore_top, slot_link);
    top_read = address(top, slot_addr_q, commit_stack_q);
    below_read = address(below_top, slot_addr_q, commit_stack_q);
    s2_pushes = pred_ras_s2_valid_i && pushes(s2_block_op);
    s2_applied = pred_ras_s2_valid_i && !restore_valid_i && !restore_valid_q;

    expect_next.top = settled(top, converting, upd_idx_u2_q, landed);
    expect_next.count = spec_count_q;
    expect_link = '0;
    expect_push = 1'b0;
    expect_push_idx = pred_ras_s2_idx_i;
    expect_push_addr = pred_ras_s2_push_pc_i;

    if (restore_valid_q) begin
      expect_push_idx   = restore_idx_q;
      expect_push_addr  = restore_addr_q;
      expect_next.top   = settled(restore_top, converting, upd_idx_u2_q, landed);
      expect_next.count = restore_snap.count;
      if (pops(restore_op) && restore_snap.count != '0) begin
        expect_next.top   = settled(restore_below, converting, upd_idx_u2_q, landed);
        expect_next.count = restore_snap.count - 1'b1;
      end
      if (pushes(restore_op)) begin
        expect_push = 1'b1;
        expect_link = expect_next.top;
        expect_next.top = slot_pos(restore_idx_q);
        expect_next.count = incremented(expect_next.count);
      end
    end else if (s2_applied) begin
      if (pops(s2_block_op) && spec_count_q != '0) begin
        expect_next.top   = settled(below_top, converting, upd_idx_u2_q, landed);
        expect_next.count = spec_count_q - 1'b1;
      end
      if (pushes(s2_block_op)) begin
        expect_push = 1'b1;
        expect_link = expect_next.top;
        expect_next.top = slot_pos(pred_ras_s2_idx_i);
        expect_next.count = incremented(expect_next.count);
      end
    end
  end

  // Recompute the committed pointer and count
  always_comb begin
    expect_ptr = commit_ptr_q;
    expect_commit_count = commit_count_q;
    if (upd_valid_u2_q && pops(upd_op_u2_q) && commit_count_q != '0) begin
      expect_ptr = commit_ptr_q - 1'b1;
      expect_commit_count = commit_count_q - 1'b1;
    end
    if (upd_valid_u2_q && pushes(upd_op_u2_q)) begin
      expect_ptr = expect_ptr + 1'b1;
      expect_commit_count = incremented(expect_commit_count);
    end
  end

  // Find every position that still names the settled entry
  assign settled_pos = slot_pos(settled_idx_q);

  for (genvar entry = 0; entry < FtqDepth; entry++) begin : g_entry
    pos_t link;
    pos_t snap_top;
    assign link = slot_link[entry];
    assign snap_top = slot_snap_q[entry][SnapWidth-1-:PosWidth];
    assign names_settled[entry] = (link == settled_pos) || (snap_top == settled_pos);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q                <= 1'b0;
      expect_next_q         <= '0;
      expect_push_q         <= 1'b0;
      expect_push_idx_q     <= '0;
      expect_push_addr_q    <= '0;
      expect_link_q         <= '0;
      snap_written_q        <= 1'b0;
      snap_idx_q            <= '0;
      snap_expect_q         <= '0;
      snap_en_q             <= 1'b0;
      commit_seen_q         <= 1'b0;
      expect_ptr_q          <= '0;
      expect_commit_count_q <= '0;
      commit_wrote_q        <= 1'b0;
      commit_addr_q         <= '0;
      settled_q             <= 1'b0;
      settled_idx_q         <= '0;
      top_out_q             <= 1'b0;
      top_out_addr_q        <= '0;
    end else begin
      seen_q                <= 1'b1;
      expect_next_q         <= expect_next;
      expect_push_q         <= expect_push;
      expect_push_idx_q     <= expect_push_idx;
      expect_push_addr_q    <= expect_push_addr;
      expect_link_q         <= expect_link;
      snap_written_q        <= s2_applied;
      snap_idx_q            <= pred_ras_s2_idx_i;
      snap_expect_q.top     <= settled(top, converting, upd_idx_u2_q, landed);
      snap_expect_q.count   <= spec_count_q;
      snap_en_q             <= pred_ras_s2_en_i;
      commit_seen_q         <= upd_valid_u2_q;
      expect_ptr_q          <= expect_ptr;
      expect_commit_count_q <= expect_commit_count;
      commit_wrote_q        <= converting;
      commit_addr_q         <= upd_addr_u2_q;
      settled_q             <= converting;
      settled_idx_q         <= upd_idx_u2_q;
      top_out_q             <= ras_count_o != '0;
      top_out_addr_q        <= ras_top_o;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // Stage rules of the prediction pipeline and the queue
  a_s2_squashed_after_redirect :
  assert property (restore_valid_i |=> !pred_ras_s2_valid_i ##1 !pred_ras_s2_valid_i)
  else $error("s2 block valid within two cycles of a redirect");

  a_s2_entry_not_committing :
  assert property (pred_ras_s2_valid_i && upd_valid_u2_q |-> pred_ras_s2_idx_i != upd_idx_u2_q)
  else $error("s2 block %0d is the entry in u2", pred_ras_s2_idx_i);

  a_restore_entry_not_committing :
  assert property (restore_valid_q && upd_valid_u2_q |-> restore_idx_q != upd_idx_u2_q)
  else $error("redirected entry %0d is the entry in u2", restore_idx_q);

  // Counts and positions stay in range
  a_count_range :
  assert property (spec_count_q <= count_t'(RasDepth) && commit_count_q <= count_t'(RasDepth))
  else $error("stack count above %0d", RasDepth);

  a_top_form :
  assert property (top.slot || top.idx < ftq_idx_t'(RasDepth))
  else $error("committed position %0d out of range", top.idx);

  // No position names an entry once its push has landed in the committed stack
  a_settled :
  assert property (settled_q |-> top != settled_pos && names_settled == '0)
  else $error("a position still names committed entry %0d", settled_idx_q);

  // Speculative top and count follow the operation of the cycle before
  a_spec_step :
  assert property (seen_q |-> pos_t'(spec_top_q) == expect_next_q.top &&
                              spec_count_q == expect_next_q.count)
  else $error("stack top or count differs from the operation applied");

  a_slot_written :
  assert property (expect_push_q |-> slot_addr_q[expect_push_idx_q] == expect_push_addr_q &&
                                     pos_t'(slot_link[expect_push_idx_q]) == expect_link_q)
  else $error("slot %0d not written by its push", expect_push_idx_q);

  a_snapshot_written :
  assert property (snap_written_q |-> snap_t'(slot_snap_q[snap_idx_q]) == snap_expect_q &&
                                      slot_en_q[snap_idx_q] == snap_en_q)
  else $error("snapshot %0d not taken before the s2 update", snap_idx_q);

  // Committed stack follows the commits
  a_commit_step :
  assert property (commit_seen_q |-> commit_ptr_q == expect_ptr_q &&
                                     commit_count_q == expect_commit_count_q)
  else $error("committed pointer or count differs from the commit applied");

  a_commit_written :
  assert property (commit_wrote_q |-> commit_stack_q[commit_ptr_q] == commit_addr_q)
  else $error("committed push not written at the pointer");

  // Observed top and count are the state of the next cycle
  a_count_out :
  assert property (ras_count_o == expect_next.count)
  else $error("observed count %0d, expected %0d", ras_count_o, expect_next.count);

  a_top_out :
  assert property (top_out_q |-> top_read == top_out_addr_q)
  else $error("observed top differs from the top read a cycle later");

  a_top_out_empty :
  assert property (ras_count_o == '0 |-> ras_top_o == '0)
  else $error("observed top not zero on an empty stack");

  // s1 reads the top after the s2 block's operation
  a_s1_read_idle :
  assert property (!pred_ras_s2_valid_i |-> ras_pred_s1_valid_o == (spec_count_q != '0) &&
                                            (!ras_pred_s1_valid_o ||
                                             ras_pred_s1_target_o == top_read))
  else $error("s1 read differs from the top of stack");

  a_s1_read_push :
  assert property (s2_pushes |-> ras_pred_s1_valid_o &&
                                 ras_pred_s1_target_o == pred_ras_s2_push_pc_i)
  else $error("s1 read misses the s2 push");

  a_s1_read_pop :
  assert property (pred_ras_s2_valid_i && s2_block_op == RasPop |->
                   ras_pred_s1_valid_o == (spec_count_q > count_t'(1)) &&
                   (!ras_pred_s1_valid_o || ras_pred_s1_target_o == below_read))
  else $error("s1 read misses the s2 pop");

  a_underflow :
  assert property (ras_pred_s2_underflow_o == (s2_applied && pops(s2_block_op) && spec_count_q == '0))
  else $error("underflow event wrong");

  // A block with the stack disabled leaves the speculative stack alone
  a_disabled_quiet :
  assert property (s2_applied && !pred_ras_s2_en_i && !converting |=>
                   pos_t'(spec_top_q) == $past(top) && spec_count_q == $past(spec_count_q))
  else $error("stack changed by a block with the stack disabled");

  // Corners
  c_overflow :
  cover property (s2_applied && pushes(s2_block_op) && spec_count_q == count_t'(RasDepth));

  c_underflow :
  cover property (ras_pred_s2_underflow_o);

  c_disabled_return :
  cover property (s2_applied && !pred_ras_s2_en_i && pops(pred_ras_s2_op_i));

  c_restore_disabled :
  cover property (restore_valid_q && !slot_en_q[restore_idx_q] && restore_op_q != RasNone);

  c_commit_disabled :
  cover property (ftq_ras_u1_i.valid && !ftq_ras_u1_i.meta.en.ras && ftq_ras_u1_i.taken_cfi.valid &&
                  kind_op(ftq_ras_u1_i.taken_cfi.kind) != RasNone);

  c_restore_push :
  cover property (restore_valid_q && restore_op == RasPush);

  c_restore_indirect_call :
  cover property (ftq_ras_restore_i.valid && !ftq_ras_restore_i.voided &&
                  ftq_ras_restore_i.kind == CfiIcall);

  c_commit_indirect_call :
  cover property (ftq_ras_u1_i.valid && ftq_ras_u1_i.meta.en.ras && ftq_ras_u1_i.taken_cfi.valid &&
                  ftq_ras_u1_i.taken_cfi.kind == CfiIcall);

  c_restore_pop :
  cover property (restore_valid_q && restore_op == RasPop && restore_snap.count != '0);

  c_restore_pop_push :
  cover property (restore_valid_q && restore_op == RasPopPush);

  c_restore_meets_commit :
  cover property (restore_valid_q && converting);

  c_restore_top_settles :
  cover property (restore_valid_q && converting && restore_top == slot_pos(upd_idx_u2_q));

  c_s2_top_settles :
  cover property (s2_applied && converting && top == slot_pos(upd_idx_u2_q));

  c_redirect_meets_s2 :
  cover property (restore_valid_i && pred_ras_s2_valid_i);

  c_back_to_back_redirects :
  cover property (restore_valid_i ##1 restore_valid_i);

  c_commit_wraps :
  cover property (converting && commit_ptr_q == '1);

  c_commit_overflow :
  cover property (converting && commit_count_q == count_t'(RasDepth));

endmodule

bind dbp_ras dbp_ras_checker u_dbp_ras_checker (
  .clk_i                (clk_i),
  .rst_ni               (rst_ni),
  .ras_pred_s1_valid_o  (ras_pred_s1_valid_o),
  .ras_pred_s1_target_o (ras_pred_s1_target_o),
  .pred_ras_s2_valid_i  (pred_ras_s2_valid_i),
  .pred_ras_s2_en_i     (pred_ras_s2_en_i),
  .pred_ras_s2_idx_i    (pred_ras_s2_idx_i),
  .pred_ras_s2_op_i     (pred_ras_s2_op_i),
  .pred_ras_s2_push_pc_i(pred_ras_s2_push_pc_i),
  .ftq_ras_restore_i    (ftq_ras_restore_i),
  .ftq_ras_u1_i         (ftq_ras_u1_i),
  .ras_top_o            (ras_top_o),
  .ras_count_o          (ras_count_o),
  .ras_pred_s2_underflow_o(ras_pred_s2_underflow_o),
  .spec_top_q           (spec_top_q),
  .spec_count_q         (spec_count_q),
  .slot_addr_q          (slot_addr_q),
  .slot_link            (slot_link),
  .slot_snap_q          (slot_snap_q),
  .slot_en_q            (slot_en_q),
  .commit_stack_q       (commit_stack_q),
  .commit_ptr_q         (commit_ptr_q),
  .commit_count_q       (commit_count_q)
);
