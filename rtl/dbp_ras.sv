// Return address stack

module dbp_ras
  import dbp_pkg::*;
#(
  parameter  int unsigned QueueDepth    = FtqDepth,
  parameter  int unsigned Depth         = RasDepth,
  parameter  int unsigned PtrWidth      = RasPtrWidth,
  localparam int unsigned QueueIdxWidth = $clog2(QueueDepth),
  localparam int unsigned CountWidth    = PtrWidth + 1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // s1: top of stack for a return in the s1 block
  output logic                         ras_pred_s1_valid_o,
  output pc_t                          ras_pred_s1_target_o,
  // s2: the block's own operation from its final prediction
  input  logic                         pred_ras_s2_valid_i,
  input  logic                         pred_ras_s2_en_i,
  input  ftq_idx_t                     pred_ras_s2_idx_i,
  input  ras_op_e                      pred_ras_s2_op_i,
  input  pc_t                          pred_ras_s2_push_pc_i,
  // Offsets, directions, masks and most of the meta do not concern the stack
  /* verilator lint_off UNUSEDSIGNAL */
  // accepted redirect (not the start)
  input  restore_t                     ftq_ras_restore_i,
  // commit broadcast at u1
  input  update_t                      ftq_ras_u1_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // observation: top of stack and count after this cycle's updates
  output pc_t                          ras_top_o,
  output logic     [   CountWidth-1:0] ras_count_o,
  // events: a return predicted with an empty stack
  output logic                         ras_pred_s2_underflow_o
);

  typedef logic [QueueIdxWidth-1:0] queue_idx_t;
  typedef logic [CountWidth-1:0] ras_count_t;
  typedef logic [PtrWidth-1:0] ras_ptr_t;

  // A position names a queue entry's slot, or a committed stack entry in the low bits
  typedef struct packed {
    logic       slot;
    queue_idx_t idx;
  } ras_pos_t;

  typedef struct packed {
    ras_pos_t   top;
    ras_count_t count;
  } ras_snap_t;

  // Outcome of one stack operation
  typedef struct packed {
    ras_pos_t   top;
    ras_count_t count;
    logic       push;
  } ras_step_t;

  localparam ras_count_t CountFull = ras_count_t'(Depth);

  // The pointer runs modulo the depth, and a committed position keeps it in
  // the queue index field
  if (Depth != (1 << PtrWidth) || PtrWidth > QueueIdxWidth) begin : g_bad_depth
    $error("dbp_ras: Depth must be 2 ** PtrWidth and at most QueueDepth");
  end

  // Position of a committed stack entry
  function automatic ras_pos_t committed_pos(ras_ptr_t ptr);
    ras_pos_t pos;
    pos.slot = 1'b0;
    pos.idx  = queue_idx_t'(ptr);
    return pos;
  endfunction

  // Committed entry below a committed position
  function automatic ras_pos_t committed_below(ras_ptr_t ptr);
    return committed_pos(ptr - ras_ptr_t'(1));
  endfunction

  function automatic ras_count_t count_up(ras_count_t count);
    return (count == CountFull) ? count : count + ras_count_t'(1);
  endfunction

  function automatic ras_count_t count_down(ras_count_t count);
    return (count == '0) ? count : count - ras_count_t'(1);
  endfunction

  // Switch a position that names the committing entry to where its push landed
  function automatic ras_pos_t settle(ras_pos_t pos, logic convert, queue_idx_t idx,
                                      ras_pos_t landed);
    return (convert && pos.slot && (pos.idx == idx)) ? landed : pos;
  endfunction

  // Stack operation of a control-flow kind
  function automatic ras_op_e cfi_op(cfi_kind_e kind);
    ras_op_e op;
    case (kind)
      CfiCall, CfiIcall: op = RasPush;
      CfiRet:            op = RasPop;
      CfiPopPush:        op = RasPopPush;
      default:           op = RasNone;
    endcase
    return op;
  endfunction

  // Address of the instruction after a call
  function automatic pc_t return_addr(pc_t pc, logic rvc);
    return pc + (rvc ? pc_t'(1) : pc_t'(2));
  endfunction

  // Apply one operation to a top and count, given the top after a pop
  function automatic ras_step_t stack_step(ras_pos_t top, ras_count_t count, ras_pos_t popped,
                                           ras_op_e op, queue_idx_t idx);
    ras_pos_t  pushed;
    ras_step_t step;
    pushed.slot = 1'b1;
    pushed.idx  = idx;
    step.top    = top;
    step.count  = count;
    step.push   = 1'b0;
    case (op)
      RasPush: begin
        step.top   = pushed;
        step.count = count_up(count);
        step.push  = 1'b1;
      end
      RasPop: begin
        step.top   = popped;
        step.count = count_down(count);
      end
      RasPopPush: begin
        step.top   = pushed;
        step.count = count_up(count_down(count));
        step.push  = 1'b1;
      end
      default: ;
    endcase
    return step;
  endfunction

  // Speculative stack
  ras_pos_t spec_top_q;
  ras_count_t spec_count_q;
  logic spec_en;
  ras_step_t spec_step;
  pc_t [QueueDepth-1:0] slot_addr_q;
  ras_pos_t [QueueDepth-1:0] slot_link;
  ras_pos_t [QueueDepth-1:0] slot_link_push_q;
  ras_pos_t [QueueDepth-1:0] slot_link_pop_push_q;
  logic [QueueDepth-1:0] slot_pop_push_q;
  ras_snap_t [QueueDepth-1:0] slot_snap_q;
  logic [QueueDepth-1:0] slot_en_q;
  logic [QueueDepth-1:0] slot_en_wr;
  logic [QueueDepth-1:0] slot_push_en;
  logic [QueueDepth-1:0] slot_link_push_en;
  ras_pos_t [QueueDepth-1:0] slot_link_push_d;
  logic [QueueDepth-1:0] slot_link_pop_push_en;
  ras_pos_t [QueueDepth-1:0] slot_link_pop_push_d;
  logic [QueueDepth-1:0] slot_snap_en;
  ras_snap_t [QueueDepth-1:0] slot_snap_d;
  pc_t push_addr;
  ras_pos_t push_link;
  ras_pos_t pop_push_link;
  logic pop_push;

  // Committed stack
  pc_t [Depth-1:0] commit_stack_q;
  ras_ptr_t commit_ptr_q;
  ras_count_t commit_count_q;
  ras_ptr_t commit_ptr_d;
  ras_count_t commit_count_d;
  ras_ptr_t commit_popped_ptr;
  ras_ptr_t commit_land;
  logic commit_push;
  logic commit_en;
  pc_t commit_addr;
  ras_pos_t commit_landed;

  // Commit at u2
  logic upd_valid_u2_q;
  queue_idx_t upd_idx_u2_q;
  ras_op_e upd_op_u2_q;
  pc_t upd_pc_u2_q;
  logic upd_rvc_u2_q;

  // Redirect, applied in the cycle after it is taken
  logic restore_valid_q;
  queue_idx_t restore_idx_q;
  ras_op_e restore_op_q;
  ras_op_e restore_op;
  pc_t restore_pc_q;
  logic restore_rvc_q;
  ras_snap_t restore_snap;
  ras_pos_t restore_below;
  ras_pos_t restore_top;
  ras_pos_t restore_popped;
  ras_step_t restore_step;

  // Block in s2
  queue_idx_t s2_idx;
  logic s2_write;
  logic s2_apply;
  ras_op_e s2_block_op;
  ras_op_e s2_op;
  ras_pos_t s2_top;
  ras_pos_t s2_below_raw;
  ras_pos_t s2_below;
  ras_step_t s2_step;
  ras_pos_t s2_popped;
  logic s2_pop_first;
  pc_t s1_keep_target;
  pc_t s1_pop_target;
  pc_t top_addr;

  // Register the commit's stack operation for u2. The table flush does not
  // gate it, and a block with the stack disabled carries no operation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_u2_q <= 1'b0;
    end else begin
      upd_valid_u2_q <= ftq_ras_u1_i.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_idx_u2_q <= '0;
      upd_op_u2_q  <= RasNone;
      upd_pc_u2_q  <= '0;
      upd_rvc_u2_q <= 1'b0;
    end else if (ftq_ras_u1_i.valid) begin
      upd_idx_u2_q <= queue_idx_t'(ftq_ras_u1_i.idx);
      upd_op_u2_q <= (ftq_ras_u1_i.taken_cfi.valid && ftq_ras_u1_i.meta.en.ras) ?
          cfi_op(ftq_ras_u1_i.taken_cfi.kind) : RasNone;
      upd_pc_u2_q <= {
        ftq_ras_u1_i.meta.start_pc[PcWidth-1:OffsetWidth], ftq_ras_u1_i.taken_cfi.offset
      };
      upd_rvc_u2_q <= ftq_ras_u1_i.taken_cfi.rvc;
    end
  end

  // Register the redirect, a voided entry applies nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_valid_q <= 1'b0;
    end else begin
      restore_valid_q <= ftq_ras_restore_i.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_idx_q <= '0;
      restore_op_q  <= RasNone;
      restore_pc_q  <= '0;
      restore_rvc_q <= 1'b0;
    end else if (ftq_ras_restore_i.valid) begin
      restore_idx_q <= queue_idx_t'(ftq_ras_restore_i.idx);
      restore_op_q  <= ftq_ras_restore_i.voided ? RasNone : cfi_op(ftq_ras_restore_i.kind);
      restore_pc_q  <= ftq_ras_restore_i.pc;
      restore_rvc_q <= ftq_ras_restore_i.rvc;
    end
  end

  // Apply the commit to the committed stack
  assign commit_popped_ptr = (commit_count_q == '0) ? commit_ptr_q : commit_ptr_q - ras_ptr_t'(1);
  assign commit_addr = return_addr(upd_pc_u2_q, upd_rvc_u2_q);

  always_comb begin
    commit_ptr_d   = commit_ptr_q;
    commit_count_d = commit_count_q;
    commit_land    = commit_ptr_q + ras_ptr_t'(1);
    commit_push    = 1'b0;
    if (upd_valid_u2_q) begin
      case (upd_op_u2_q)
        RasPush: begin
          commit_push    = 1'b1;
          commit_ptr_d   = commit_land;
          commit_count_d = count_up(commit_count_q);
        end
        RasPop: begin
          commit_ptr_d   = commit_popped_ptr;
          commit_count_d = count_down(commit_count_q);
        end
        RasPopPush: begin
          commit_push    = 1'b1;
          commit_land    = commit_popped_ptr + ras_ptr_t'(1);
          commit_ptr_d   = commit_land;
          commit_count_d = count_up(count_down(commit_count_q));
        end
        default: ;
      endcase
    end
  end

  assign commit_en = upd_valid_u2_q && (upd_op_u2_q != RasNone);
  assign commit_landed = committed_pos(commit_land);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ptr_q   <= '0;
      commit_count_q <= '0;
    end else if (commit_en) begin
      commit_ptr_q   <= commit_ptr_d;
      commit_count_q <= commit_count_d;
    end
  end

  // Reset so that the top read of an empty stack is known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_stack_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (commit_push && (commit_land == ras_ptr_t'(entry))) begin
          commit_stack_q[entry] <= commit_addr;
        end
      end
    end
  end

  // Step the s2 block's operation from the current top. A redirect in the same cycle squashes
  // the block, which keeps the top, but its slot and snapshot are still written to keep the
  // redirect off the write enables. The entry is freed, and rewritten before anything reads it.
  assign s2_idx = queue_idx_t'(pred_ras_s2_idx_i);
  assign s2_write = pred_ras_s2_valid_i && !restore_valid_q;
  assign s2_apply = s2_write && !ftq_ras_restore_i.valid;
  assign s2_block_op = pred_ras_s2_en_i ? pred_ras_s2_op_i : RasNone;
  assign s2_op = s2_apply ? s2_block_op : RasNone;
  assign s2_below_raw = spec_top_q.slot ? slot_link[spec_top_q.idx] : committed_below(
    ras_ptr_t'(spec_top_q.idx)
  );
  assign s2_top = settle(spec_top_q, commit_push, upd_idx_u2_q, commit_landed);
  assign s2_below = settle(s2_below_raw, commit_push, upd_idx_u2_q, commit_landed);
  assign s2_popped = (spec_count_q == '0) ? s2_top : s2_below;
  assign s2_step = stack_step(s2_top, spec_count_q, s2_popped, s2_op, s2_idx);
  assign s2_pop_first = s2_block_op == RasPopPush;

  // Step the redirected entry's actual operation from its snapshot, or none
  // when the entry had the stack disabled
  assign restore_snap = slot_snap_q[restore_idx_q];
  assign restore_op = slot_en_q[restore_idx_q] ? restore_op_q : RasNone;
  assign restore_below = restore_snap.top.slot ? slot_link[restore_snap.top.idx] : committed_below(
    ras_ptr_t'(restore_snap.top.idx)
  );
  assign restore_top = settle(restore_snap.top, commit_push, upd_idx_u2_q, commit_landed);
  assign restore_popped = (restore_snap.count == '0) ? restore_top : settle(
    restore_below, commit_push, upd_idx_u2_q, commit_landed
  );
  assign restore_step = stack_step(
    restore_top, restore_snap.count, restore_popped, restore_op, restore_idx_q
  );

  // Pick the new top, the redirect wins over the s2 block
  assign spec_step = restore_valid_q ? restore_step : s2_step;
  assign spec_en = restore_valid_q || s2_apply || commit_push;
  assign push_addr = restore_valid_q ? return_addr(
    restore_pc_q, restore_rvc_q
  ) : pred_ras_s2_push_pc_i;

  // A slot keeps the position below it for a push and for a pop-then-push, and a flag picks one
  // when it is read. The s2 operation then only writes the flag, off the link fan-out.
  assign push_link = restore_valid_q ? restore_top : s2_top;
  assign pop_push_link = restore_valid_q ? restore_popped : s2_popped;
  assign pop_push = restore_valid_q ? (restore_op == RasPopPush) : s2_pop_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_top_q   <= committed_pos('0);
      spec_count_q <= '0;
    end else if (spec_en) begin
      spec_top_q   <= spec_step.top;
      spec_count_q <= spec_step.count;
    end
  end

  // Write each queue entry's slot and snapshot
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    logic push_settles;
    logic pop_push_settles;
    logic snap_here;
    logic snap_settles;

    // The s2 block writes its slot whatever its operation, to keep the late operation off the
    // write enables. No position names a newly reserved entry, so an unused write is never read.
    assign slot_push_en[entry] = restore_valid_q ?
        (restore_step.push && (restore_idx_q == queue_idx_t'(entry))) :
        (s2_write && (s2_idx == queue_idx_t'(entry)));

    assign slot_link[entry] = slot_pop_push_q[entry] ? slot_link_pop_push_q[entry] :
                                                       slot_link_push_q[entry];

    assign push_settles = commit_push && slot_link_push_q[entry].slot &&
                          (slot_link_push_q[entry].idx == upd_idx_u2_q);
    assign slot_link_push_en[entry] = slot_push_en[entry] || push_settles;
    assign slot_link_push_d[entry] = slot_push_en[entry] ? push_link : commit_landed;

    assign pop_push_settles = commit_push && slot_link_pop_push_q[entry].slot &&
                              (slot_link_pop_push_q[entry].idx == upd_idx_u2_q);
    assign slot_link_pop_push_en[entry] = slot_push_en[entry] || pop_push_settles;
    assign slot_link_pop_push_d[entry] = slot_push_en[entry] ? pop_push_link : commit_landed;

    assign snap_here = s2_write && (s2_idx == queue_idx_t'(entry));
    assign snap_settles = commit_push && slot_snap_q[entry].top.slot &&
                          (slot_snap_q[entry].top.idx == upd_idx_u2_q);
    assign slot_snap_en[entry] = snap_here || snap_settles;
    assign slot_en_wr[entry] = snap_here;

    always_comb begin
      slot_snap_d[entry] = slot_snap_q[entry];
      if (snap_here) begin
        slot_snap_d[entry].top   = s2_top;
        slot_snap_d[entry].count = spec_count_q;
      end else begin
        slot_snap_d[entry].top = commit_landed;
      end
    end
  end

  // Leave the addresses unreset, a slot is read only after a push wrote it
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (slot_push_en[entry]) begin
        slot_addr_q[entry] <= push_addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_link_push_q     <= '0;
      slot_link_pop_push_q <= '0;
      slot_pop_push_q      <= '0;
    end else begin
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        if (slot_link_push_en[entry]) begin
          slot_link_push_q[entry] <= slot_link_push_d[entry];
        end
        if (slot_link_pop_push_en[entry]) begin
          slot_link_pop_push_q[entry] <= slot_link_pop_push_d[entry];
        end
        if (slot_push_en[entry]) begin
          slot_pop_push_q[entry] <= pop_push;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_snap_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        if (slot_snap_en[entry]) begin
          slot_snap_q[entry] <= slot_snap_d[entry];
        end
      end
    end
  end

  // Keep each block's enable beside its snapshot for the restore
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_en_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        if (slot_en_wr[entry]) begin
          slot_en_q[entry] <= pred_ras_s2_en_i;
        end
      end
    end
  end

  // Read the top for s1, forwarding the s2 block's operation
  assign s1_keep_target = spec_top_q.slot ? slot_addr_q[spec_top_q.idx] :
                                             commit_stack_q[ras_ptr_t'(spec_top_q.idx)];
  assign s1_pop_target = s2_below_raw.slot ? slot_addr_q[s2_below_raw.idx] :
                                              commit_stack_q[ras_ptr_t'(s2_below_raw.idx)];

  // The redirect cycle squashes the s1 block, so only the s2 valid gates the forward
  always_comb begin
    ras_pred_s1_valid_o  = spec_count_q != '0;
    ras_pred_s1_target_o = s1_keep_target;
    if (pred_ras_s2_valid_i) begin
      case (s2_block_op)
        RasPush, RasPopPush: begin
          ras_pred_s1_valid_o  = 1'b1;
          ras_pred_s1_target_o = pred_ras_s2_push_pc_i;
        end
        RasPop: begin
          ras_pred_s1_valid_o  = spec_count_q > ras_count_t'(1);
          ras_pred_s1_target_o = s1_pop_target;
        end
        default: ;
      endcase
    end
  end

  // Flag a return predicted with an empty stack
  assign ras_pred_s2_underflow_o = s2_apply && (spec_count_q == '0) &&
                                   ((s2_block_op == RasPop) || (s2_block_op == RasPopPush));

  // Read the settled top through this cycle's writes
  always_comb begin
    if (spec_step.push) begin
      top_addr = push_addr;
    end else if (spec_step.top.slot) begin
      top_addr = slot_addr_q[spec_step.top.idx];
    end else if (commit_push && (ras_ptr_t'(spec_step.top.idx) == commit_land)) begin
      top_addr = commit_addr;
    end else begin
      top_addr = commit_stack_q[ras_ptr_t'(spec_step.top.idx)];
    end
  end

  assign ras_top_o   = (spec_step.count == '0) ? '0 : top_addr;
  assign ras_count_o = spec_step.count;

endmodule
