// Queue progress and ownership checker

module dbp_queue_checker
  import dbp_pkg::*;
#(
    localparam int unsigned PosWidth  = 1 + FtqIdxWidth,
    localparam int unsigned SnapWidth = PosWidth + RasCountWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_busy_i,

    // Queue
    input logic     restart_i,
    input logic     started_i,
    input logic     valid_s0_i,
    input logic     fire_s0_i,
    input ftq_idx_t reserve_idx_i,
    input logic     override_i,
    input logic     commit_ok_i,
    input logic     req_valid_i,
    input ftq_idx_t req_idx_i,
    input ftq_ptr_t bpu_ptr_i,
    input ftq_ptr_t commit_ptr_i,
    input logic     first_s0_i,
    input logic     u1_valid_i,
    input ftq_idx_t u1_idx_i,

    // Return stack
    input logic                                   s2_write_i,
    input ftq_idx_t                               s2_idx_i,
    input logic     [PosWidth-1:0]                top_i,
    input logic     [FtqDepth-1:0][ PosWidth-1:0] link_i,
    input logic     [FtqDepth-1:0][SnapWidth-1:0] snap_i,
    input logic                                   u2_valid_i,
    input ftq_idx_t                               u2_idx_i
);

  typedef logic [FtqDepth-1:0] entry_mask_t;

  typedef struct packed {
    logic     slot;
    ftq_idx_t idx;
  } pos_t;

  localparam ftq_ptr_t DepthCount = ftq_ptr_t'(FtqDepth);

  ftq_ptr_t live_count;
  ftq_idx_t commit_idx;
  entry_mask_t live;
  entry_mask_t written_q;
  entry_mask_t holder;
  entry_mask_t named;
  logic stalled;
  logic commit_frees;

  assign live_count = bpu_ptr_i - commit_ptr_i;
  assign commit_idx = commit_ptr_i[FtqIdxWidth-1:0];

  // s0 holds a block for want of room
  assign stalled = started_i && valid_s0_i && !fire_s0_i && !restart_i && !override_i
                && !sweep_busy_i;

  // The commit leaves room for the held block from the next cycle
  assign commit_frees = commit_ok_i
                     && live_count - ftq_ptr_t'(1) <= DepthCount - ftq_ptr_t'(first_s0_i ? 1 : 2);

  // Entries that hold return-stack state, from their s2 write to their commit
  // or rollback
  always_comb begin
    for (int unsigned entry = 0; entry < FtqDepth; entry++) begin
      live[entry] = ftq_ptr_t'(ftq_idx_t'(entry) - commit_idx) < live_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (fire_s0_i) begin
        written_q[reserve_idx_i] <= 1'b0;
      end
      if (s2_write_i) begin
        written_q[s2_idx_i] <= 1'b1;
      end
    end
  end

  assign holder = written_q & live;

  // Entries named by the top, by the links and snapshots of holders, and by
  // the commits in u1 and u2
  always_comb begin
    pos_t top;
    top   = pos_t'(top_i);
    named = '0;
    if (top.slot) begin
      named[top.idx] = 1'b1;
    end
    for (int unsigned entry = 0; entry < FtqDepth; entry++) begin
      pos_t link;
      pos_t snap_top;
      link = pos_t'(link_i[entry]);
      snap_top = pos_t'(snap_i[entry][SnapWidth-1-:PosWidth]);
      if (holder[entry] && link.slot) begin
        named[link.idx] = 1'b1;
      end
      if (holder[entry] && snap_top.slot) begin
        named[snap_top.idx] = 1'b1;
      end
    end
    if (u1_valid_i) begin
      named[u1_idx_i] = 1'b1;
    end
    if (u2_valid_i) begin
      named[u2_idx_i] = 1'b1;
    end
  end

  logic in_reset;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset = !rst_ni;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // The formatter splits every $past call over several lines, so the
  // properties below are laid out by hand.
  // verilog_format: off

  // Progress

  a_redirect_s0_next: assert property (
    restart_i |=> live_count == DepthCount || restart_i || sweep_busy_i || fire_s0_i)
  else $error("s0 did not fire in the cycle after a redirect with room");

  a_redirect_request: assert property (
    restart_i ##1 live_count != DepthCount && !restart_i && !sweep_busy_i
    |=> req_valid_i && req_idx_i == $past(reserve_idx_i))
  else $error("corrected request not valid two cycles after the redirect");

  a_commit_resumes_s0: assert property (
    stalled && commit_frees |=> restart_i || override_i || sweep_busy_i || fire_s0_i)
  else $error("s0 did not resume in the cycle after the commit that frees the queue");

  a_commit_resumes_request: assert property (
    stalled && commit_frees ##1 fire_s0_i |=> req_valid_i)
  else $error("no request two cycles after the commit that frees the queue");

  // Ownership

  a_takeover_unnamed: assert property (s2_write_i |-> !named[s2_idx_i])
  else $error("entry %0d taken by a new block while a position or commit still names it",
              s2_idx_i);

  // Cases the tests must reach

  c_redirect_request: cover property (
    restart_i ##1 live_count != DepthCount && !restart_i && !sweep_busy_i);

  c_commit_resumes: cover property (stalled && commit_frees ##1 fire_s0_i);

  c_takeover_after_commit: cover property (
    s2_write_i && $past(u2_valid_i, 1) && $past(u2_idx_i, 1) == s2_idx_i);

  // verilog_format: on

endmodule

bind dbp_top dbp_queue_checker u_queue_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .sweep_busy_i (sweep_busy),
    .restart_i    (ftq_pred_restart.valid),
    .started_i    (u_ftq.started_q),
    .valid_s0_i   (u_pred.valid_s0_q),
    .fire_s0_i    (pred_ftq_s0_fire),
    .reserve_idx_i(ftq_pred_idx),
    .override_i   (pred_ftq_s2.valid & pred_ftq_s2.mismatch),
    .commit_ok_i  (u_ftq.commit_legal_u0),
    .req_valid_i  (bpu_ifu_req_valid_o),
    .req_idx_i    (bpu_ifu_req_o.idx),
    .bpu_ptr_i    (u_ftq.bpu_ptr_q),
    .commit_ptr_i (u_ftq.commit_ptr_q),
    .first_s0_i   (u_pred.first_s0_q),
    .u1_valid_i   (ftq_upd_u1.valid),
    .u1_idx_i     (ftq_upd_u1.idx),
    .s2_write_i   (u_ras.s2_write),
    .s2_idx_i     (pred_ras_s2_idx),
    .top_i        (u_ras.spec_top_q),
    .link_i       (u_ras.slot_link),
    .snap_i       (u_ras.slot_snap_q),
    .u2_valid_i   (u_ras.upd_valid_u2_q),
    .u2_idx_i     (u_ras.upd_idx_u2_q)
);
