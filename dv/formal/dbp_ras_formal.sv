// Return stack ownership proof harness

module dbp_ras_formal
  import dbp_pkg::*;
#(
    parameter  int unsigned QueueDepth = 4,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned IdxWidth   = $clog2(QueueDepth),
    localparam int unsigned PtrWidth   = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_init_i,
    input logic sweep_busy_i,
    input logic reg_ftq_flush_i,

    input logic      ifu_bpu_req_ready_i,
    input logic      exu_bpu_redirect_valid_i,
    input redirect_t exu_bpu_redirect_i,
    input logic      rob_bpu_commit_valid_i,
    input commit_t   rob_bpu_commit_i,

    // Free choices of the prediction stages
    input logic        s2_mismatch_i,
    input pc_t         s1_start_pc_i,
    input block_pred_t s1_pred_i,
    input block_pred_t s2_pred_i,
    input final_pred_t s3_final_i,
    input ftq_meta_t   s3_meta_i,
    input logic        s2_ras_en_i,
    input ras_op_e     s2_ras_op_i,
    input pc_t         s2_push_pc_i
);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [IdxWidth:0] count_t;
  typedef logic [QueueDepth-1:0] entry_mask_t;

  // Position as the stack keeps it
  typedef struct packed {
    logic slot;
    idx_t idx;
  } pos_t;

  // Stack operation of a control-flow kind
  function automatic ras_op_e kind_op(cfi_kind_e kind);
    case (kind)
      CfiCall, CfiIcall: return RasPush;
      CfiRet:            return RasPop;
      CfiPopPush:        return RasPopPush;
      default:           return RasNone;
    endcase
  endfunction

  function automatic logic pushes(ras_op_e op);
    return op == RasPush || op == RasPopPush;
  endfunction

  // Queue with the prediction stages and its reference model
  dbp_ftq_formal #(
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .sweep_init_i            (sweep_init_i),
      .sweep_busy_i            (sweep_busy_i),
      .reg_ftq_flush_i         (reg_ftq_flush_i),
      .ifu_bpu_req_ready_i     (ifu_bpu_req_ready_i),
      .exu_bpu_redirect_valid_i(exu_bpu_redirect_valid_i),
      .exu_bpu_redirect_i      (exu_bpu_redirect_i),
      .rob_bpu_commit_valid_i  (rob_bpu_commit_valid_i),
      .rob_bpu_commit_i        (rob_bpu_commit_i),
      .s2_mismatch_i           (s2_mismatch_i),
      .s1_start_pc_i           (s1_start_pc_i),
      .s1_pred_i               (s1_pred_i),
      .s2_pred_i               (s2_pred_i),
      .s3_final_i              (s3_final_i),
      .s3_meta_i               (s3_meta_i)
  );

  // Each entry's stack operation and enable as its block predicted it, or as
  // its last redirect corrected it
  ras_op_e [QueueDepth-1:0] entry_op_q;
  entry_mask_t entry_en_q;
  logic s2_final;

  assign s2_final = u_queue.valid_s2_q && !u_queue.restart.valid;

  always_ff @(posedge clk_i) begin
    if (u_queue.restore.valid && !u_queue.restore.voided) begin
      entry_op_q[idx_t'(u_queue.restore.idx)] <= kind_op(u_queue.restore.kind);
    end
    if (s2_final) begin
      entry_op_q[u_queue.idx_s2_q] <= s2_ras_op_i;
      entry_en_q[u_queue.idx_s2_q] <= s2_ras_en_i;
    end
  end

  logic ras_s1_valid;
  pc_t ras_s1_target;
  pc_t ras_top;
  logic [PtrWidth:0] ras_count;
  logic ras_underflow;
  ras_op_e s2_op;
  update_t ras_u1;

  // The stage sends no operation for a block with the stack off
  assign s2_op = s2_ras_en_i ? s2_ras_op_i : RasNone;

  // Take the enable of a commit from its block. The queue returns the meta
  // that s3 wrote, which the queue checker asserts in every simulation, so
  // the proof leaves the meta memory out.
  always_comb begin
    ras_u1 = u_queue.upd_u1;
    ras_u1.meta.en.ras = entry_en_q[idx_t'(u_queue.upd_u1.idx)];
  end

  dbp_ras #(
      .QueueDepth(QueueDepth),
      .Depth     (Depth),
      .PtrWidth  (PtrWidth)
  ) u_ras (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ras_pred_s1_valid_o    (ras_s1_valid),
      .ras_pred_s1_target_o   (ras_s1_target),
      .pred_ras_s2_valid_i    (u_queue.valid_s2_q),
      .pred_ras_s2_en_i       (s2_ras_en_i),
      .pred_ras_s2_idx_i      (ftq_idx_t'(u_queue.idx_s2_q)),
      .pred_ras_s2_op_i       (s2_op),
      .pred_ras_s2_push_pc_i  (s2_push_pc_i),
      .ftq_ras_restore_i      (u_queue.restore),
      .ftq_ras_u1_i           (ras_u1),
      .ras_top_o              (ras_top),
      .ras_count_o            (ras_count),
      .ras_pred_s2_underflow_o(ras_underflow)
  );

  // Environment

  // Commit rule of the interface. A commit agrees with the kind of its block
  // as predicted or as last redirected, so it applies its entry's last operation.
  m_commit_agrees: assume property (@(posedge clk_i)
      !u_queue.commit_ok
      || kind_op(rob_bpu_commit_i.taken_cfi.valid ? rob_bpu_commit_i.taken_cfi.kind : CfiNone)
         == entry_op_q[u_queue.oldest_q]);

  // Holders and the positions they keep

  entry_mask_t written_q;
  entry_mask_t holder;
  entry_mask_t pushed;
  entry_mask_t pending;
  entry_mask_t pending_push;
  entry_mask_t named;
  logic takeover;
  idx_t takeover_idx;
  pos_t top;
  pos_t restore_snap_top;
  logic upd_u2_valid;
  idx_t upd_u2_idx;
  idx_t upd_u1_idx;

  // An entry holds stack state from its s2 write until it leaves the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (u_queue.fire_s0) begin
        written_q[idx_t'(u_queue.pred_idx)] <= 1'b0;
      end
      if (u_ras.s2_write) begin
        written_q[u_queue.idx_s2_q] <= 1'b1;
      end
    end
  end

  assign holder = written_q & u_queue.held_q;
  assign top = pos_t'(u_ras.spec_top_q);
  assign upd_u1_idx = idx_t'(u_queue.upd_u1.idx);
  assign upd_u2_valid = u_ras.upd_valid_u2_q;
  assign upd_u2_idx = u_ras.upd_idx_u2_q;
  assign restore_snap_top = pos_t'(u_ras.restore_snap.top);

  // Entries whose block pushes, and commits in u1 and u2 whose push has not
  // landed yet
  always_comb begin
    pending = '0;
    pending_push = '0;
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      pushed[entry] = entry_en_q[entry] && pushes(entry_op_q[entry]);
    end
    if (u_queue.upd_u1.valid) begin
      pending[upd_u1_idx] = 1'b1;
      pending_push[upd_u1_idx] = u_queue.upd_u1.taken_cfi.valid && entry_en_q[upd_u1_idx]
                              && pushes(kind_op(u_queue.upd_u1.taken_cfi.kind));
    end
    if (upd_u2_valid) begin
      pending[upd_u2_idx] = 1'b1;
      pending_push[upd_u2_idx] = pushes(u_ras.upd_op_u2_q);
    end
  end

  // Every entry that a position or a training record names
  always_comb begin
    named = pending;
    if (top.slot) begin
      named[top.idx] = 1'b1;
    end
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      pos_t link;
      pos_t snap_top;
      link = pos_t'(u_ras.slot_link[entry]);
      snap_top = pos_t'(u_ras.slot_snap_q[entry].top);
      if (holder[entry] && link.slot) begin
        named[link.idx] = 1'b1;
      end
      if (holder[entry] && snap_top.slot) begin
        named[snap_top.idx] = 1'b1;
      end
    end
  end

  // A new block takes an entry's slot and snapshot in its s2 cycle
  assign takeover = u_ras.s2_write;
  assign takeover_idx = u_queue.idx_s2_q;

  a_takeover_unnamed: assert property (@(posedge clk_i)
      !rst_ni || !takeover || !named[takeover_idx]);

  // Induction lemmas

  function automatic count_t age_of(idx_t idx);
    return count_t'(idx_t'(idx - u_queue.oldest_q));
  endfunction

  // A position may name an entry that pushed and is older than its holder,
  // or a commit whose push has not landed
  function automatic logic may_name(pos_t pos, count_t holder_age);
    return !pos.slot || pending_push[pos.idx]
        || (holder[pos.idx] && pushed[pos.idx] && age_of(pos.idx) < holder_age);
  endfunction

  l_stage_unwritten: assert property (@(posedge clk_i)
      !rst_ni || ((!u_queue.valid_s1_q || !written_q[u_queue.idx_s1_q])
                  && (!u_queue.valid_s2_q || !written_q[u_queue.idx_s2_q])));

  l_pending_not_in_stage: assert property (@(posedge clk_i)
      !rst_ni
      || ((!u_queue.upd_u1.valid || !u_queue.valid_s1_q || upd_u1_idx != u_queue.idx_s1_q)
          && (!u_queue.upd_u1.valid || !u_queue.valid_s2_q || upd_u1_idx != u_queue.idx_s2_q)
          && (!upd_u2_valid || !u_queue.valid_s2_q || upd_u2_idx != u_queue.idx_s2_q)));

  l_pending_not_holder: assert property (@(posedge clk_i)
      !rst_ni || (pending & holder) == '0);

  l_u2_follows_u1: assert property (@(posedge clk_i)
      !rst_ni || (upd_u2_valid == u_queue.upd_u2_valid
                  && (!upd_u2_valid || upd_u2_idx == idx_t'(u_queue.upd_u2_idx))));

  l_enable_matches: assert property (@(posedge clk_i)
      !rst_ni || ((u_ras.slot_en_q ^ entry_en_q) & holder) == '0);

  l_top_named: assert property (@(posedge clk_i)
      !rst_ni || u_ras.restore_valid_q || may_name(top, count_t'(QueueDepth)));

  l_restore_named: assert property (@(posedge clk_i)
      !rst_ni || !u_ras.restore_valid_q || may_name(restore_snap_top, count_t'(QueueDepth)));

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry
    // A live entry that has left s2 has written its slot
    l_held_written: assert property (@(posedge clk_i)
        !rst_ni || !u_queue.held_q[entry] || written_q[entry]
        || (u_queue.valid_s1_q && u_queue.idx_s1_q == idx_t'(entry))
        || (u_queue.valid_s2_q && u_queue.idx_s2_q == idx_t'(entry)));

    // A commit whose push has not landed links only to older such commits or
    // to the committed stack
    l_pending_link_named: assert property (@(posedge clk_i)
        !rst_ni || !pending_push[entry] || !pos_t'(u_ras.slot_link[entry]).slot
        || pending_push[pos_t'(u_ras.slot_link[entry]).idx]);

    l_link_named: assert property (@(posedge clk_i)
        !rst_ni || !holder[entry]
        || may_name(pos_t'(u_ras.slot_link[entry]), age_of(idx_t'(entry))));

    l_snapshot_named: assert property (@(posedge clk_i)
        !rst_ni || !holder[entry]
        || may_name(pos_t'(u_ras.slot_snap_q[entry].top), age_of(idx_t'(entry))));
  end

  // Reachability
  logic taken_before_q[QueueDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        taken_before_q[entry] <= 1'b0;
      end
    end else if (takeover) begin
      taken_before_q[takeover_idx] <= 1'b1;
    end
  end

  c_second_takeover: cover property (@(posedge clk_i)
      rst_ni && takeover && taken_before_q[takeover_idx] && top.slot);

  c_settle: cover property (@(posedge clk_i) rst_ni && u_ras.commit_push && top.slot);

endmodule
