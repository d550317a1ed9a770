// Fetch target queue checker

module dbp_ftq_checker
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_init_i,
    input logic reg_ftq_flush_i,

    // Ports of the queue
    input logic       bpu_ifu_req_valid_o,
    input logic       ifu_bpu_req_ready_i,
    input fetch_req_t bpu_ifu_req_o,
    input logic       bpu_ifu_flush_valid_o,
    input ftq_idx_t   bpu_ifu_flush_idx_o,
    input logic       exu_bpu_redirect_valid_i,
    input logic       bpu_exu_redirect_ready_o,
    input redirect_t  exu_bpu_redirect_i,
    input logic       rob_bpu_commit_valid_i,
    input logic       bpu_rob_commit_ready_o,
    input commit_t    rob_bpu_commit_i,
    input restart_t   ftq_pred_restart_o,
    input logic       ftq_pred_room_o,
    input logic       ftq_pred_room_last_o,
    input ftq_idx_t   ftq_pred_idx_o,
    input logic       pred_ftq_s0_fire_i,
    input pred_s1_t   pred_ftq_s1_i,
    input pred_s2_t   pred_ftq_s2_i,
    // The queue keeps only the training meta of s3
    /* verilator lint_off UNUSEDSIGNAL */
    input pred_s3_t   pred_ftq_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input update_t    ftq_upd_u1_o,
    input logic       ftq_upd_u2_valid_o,
    input ftq_idx_t   ftq_upd_u2_idx_o,
    input logic       ftq_upd_u3_valid_o,
    input ftq_idx_t   ftq_upd_u3_idx_o,
    input err_event_t ftq_err_o,
    input logic       ftq_redirect_taken_o,
    input cfi_kind_e  ftq_redirect_kind_o,
    input logic       ftq_commit_taken_o,

    // Prefetch scan and release
    input ftq_scan_ptrs_t  ftq_pf_ptrs_o,
    input ftq_idx_t        pf_ftq_rd_idx_i,
    input logic            pf_ftq_scan_load_i,
    input ftq_scan_entry_t ftq_pf_rd_entry_o,
    input ftq_release_t    ftq_mq_release_o,

    // Queue state
    input logic     started_q,
    input ftq_ptr_t bpu_ptr_q,
    input ftq_ptr_t fetch_ptr_q,
    input ftq_ptr_t commit_ptr_q
);

  typedef logic [FtqDepth-1:0] entry_mask_t;

  localparam ftq_ptr_t DepthCount = ftq_ptr_t'(FtqDepth);

  ftq_idx_t commit_idx;
  ftq_ptr_t live_count;
  ftq_ptr_t fetch_count;
  ftq_idx_t entry_age[FtqDepth];
  entry_mask_t live_mask;

  logic req_fire;
  logic redirect_fire;
  logic commit_fire;
  logic commit_ok;
  logic restart;
  logic override;

  ftq_idx_t redirect_age;
  logic redirect_ok;
  logic redirect_dropped;
  logic redirect_void;
  ftq_idx_t corrected_idx;
  ftq_ptr_t corrected_age;
  logic redirect_keeps_youngest;

  ftq_idx_t override_age;
  ftq_ptr_t fetch_after_req;
  logic override_fetch_past;

  offset_t start_offset_q[FtqDepth];
  offset_t end_offset_q[FtqDepth];
  ftq_meta_t meta_q[FtqDepth];
  offset_t redirect_end_offset;
  offset_t commit_end_offset;
  ftq_meta_t commit_meta;
  entry_mask_t written_q;
  entry_mask_t meta_written_q;
  entry_mask_t reserved_q;
  entry_mask_t reserved_d;
  logic first_after_restart_q;
  entry_mask_t stale_q;
  entry_mask_t stale_d;
  logic commit_stale;

  logic taken_q[FtqDepth];
  logic end_wide_q[FtqDepth];
  cfi_kind_e kind_q[FtqDepth];
  logic rvc_q[FtqDepth];
  logic redirect_taken;
  logic req_bypass;
  ftq_ptr_t final_ptr;
  ftq_ptr_t final_count;
  ftq_ptr_t scan_window;
  ftq_idx_t scan_age;
  logic scan_in_window;
  ftq_scan_entry_t scan_expect;

  // Entry of the corrected block
  function automatic ftq_idx_t corrected_entry(ftq_idx_t idx, logic void_entry);
    return void_entry ? idx : idx + ftq_idx_t'(1);
  endfunction

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Queue occupancy from the pointers
  assign commit_idx  = commit_ptr_q[FtqIdxWidth-1:0];
  assign live_count  = bpu_ptr_q - commit_ptr_q;
  assign fetch_count = fetch_ptr_q - commit_ptr_q;

  always_comb begin
    for (int unsigned entry = 0; entry < FtqDepth; entry++) begin
      entry_age[entry] = ftq_idx_t'(entry) - commit_idx;
      live_mask[entry] = ftq_ptr_t'(entry_age[entry]) < live_count;
    end
  end

  // Handshakes
  assign req_fire = bpu_ifu_req_valid_o & ifu_bpu_req_ready_i;
  assign redirect_fire = exu_bpu_redirect_valid_i & bpu_exu_redirect_ready_o;
  assign commit_fire = rob_bpu_commit_valid_i & bpu_rob_commit_ready_o;
  assign restart = ftq_pred_restart_o.valid;
  assign override = pred_ftq_s2_i.valid & pred_ftq_s2_i.mismatch;

  // Expected commit and redirect legality
  assign commit_ok = commit_fire & (live_count != '0) & (rob_bpu_commit_i.idx == commit_idx);

  assign redirect_age = exu_bpu_redirect_i.idx - commit_idx;
  assign redirect_ok      = (ftq_ptr_t'(redirect_age) < live_count)
                          & ~(commit_ok & (redirect_age == '0));
  assign redirect_dropped = redirect_fire & started_q & ~redirect_ok;

  // Expected void rule, from the start offsets seen at s1
  assign redirect_void = (exu_bpu_redirect_i.kind == CfiNone) & exu_bpu_redirect_i.replay
                       & (exu_bpu_redirect_i.empty
                          | (exu_bpu_redirect_i.offset == start_offset_q[exu_bpu_redirect_i.idx]));
  assign corrected_idx = corrected_entry(exu_bpu_redirect_i.idx, redirect_void);

  // Count the age in pointer width, because the corrected block of a full
  // queue lands 64 entries after the oldest
  assign corrected_age = ftq_ptr_t'(redirect_age) + ftq_ptr_t'(!redirect_void);

  // A redirect that keeps the youngest entry voids nothing and is not flushed
  assign redirect_keeps_youngest = ftq_ptr_t'(redirect_age) + ftq_ptr_t'(1) == live_count
                                   && !redirect_void;

  // Fetch pointer against an overriding entry
  assign override_age = pred_ftq_s2_i.idx - commit_idx;
  assign fetch_after_req = fetch_count + ftq_ptr_t'(req_fire);
  assign override_fetch_past = fetch_after_req > ftq_ptr_t'(override_age);

  // Shadow state

  // Record start offsets and written entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (pred_ftq_s0_fire_i) begin
        written_q[ftq_pred_idx_o] <= 1'b0;
      end
      if (pred_ftq_s1_i.valid) begin
        written_q[pred_ftq_s1_i.idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_ftq_s1_i.valid) begin
      start_offset_q[pred_ftq_s1_i.idx] <= pred_ftq_s1_i.start_pc[OffsetWidth-1:0];
    end
  end

  // Record end offsets and training meta as each writer leaves them
  assign redirect_end_offset = (exu_bpu_redirect_i.kind == CfiNone) && exu_bpu_redirect_i.replay
                             ? exu_bpu_redirect_i.offset - offset_t'(1)
                             : exu_bpu_redirect_i.offset;

  always_ff @(posedge clk_i) begin
    if (pred_ftq_s1_i.valid) begin
      end_offset_q[pred_ftq_s1_i.idx] <= pred_ftq_s1_i.pred.end_offset;
    end
    if (pred_ftq_s2_i.valid) begin
      end_offset_q[pred_ftq_s2_i.idx] <= pred_ftq_s2_i.pred.end_offset;
    end
    if (restart && started_q) begin
      end_offset_q[exu_bpu_redirect_i.idx] <= redirect_end_offset;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_ftq_s3_i.valid) begin
      meta_q[pred_ftq_s3_i.idx] <= pred_ftq_s3_i.meta;
    end
  end

  // Mark the entries that s3 wrote since their reservation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_written_q <= '0;
    end else begin
      if (pred_ftq_s0_fire_i) begin
        meta_written_q[ftq_pred_idx_o] <= 1'b0;
      end
      if (pred_ftq_s3_i.valid) begin
        meta_written_q[pred_ftq_s3_i.idx] <= 1'b1;
      end
    end
  end

  // Record the block end flags that the scan and the fetch request read
  assign redirect_taken = exu_bpu_redirect_i.kind != CfiNone && exu_bpu_redirect_i.taken;

  always_ff @(posedge clk_i) begin
    if (pred_ftq_s1_i.valid) begin
      taken_q[pred_ftq_s1_i.idx]    <= pred_ftq_s1_i.pred.taken;
      end_wide_q[pred_ftq_s1_i.idx] <= 1'b0;
      kind_q[pred_ftq_s1_i.idx]     <= pred_ftq_s1_i.pred.kind;
      rvc_q[pred_ftq_s1_i.idx]      <= pred_ftq_s1_i.pred.rvc;
    end
    if (pred_ftq_s2_i.valid) begin
      taken_q[pred_ftq_s2_i.idx]    <= pred_ftq_s2_i.pred.taken;
      end_wide_q[pred_ftq_s2_i.idx] <= pred_ftq_s2_i.end_wide;
      kind_q[pred_ftq_s2_i.idx]     <= pred_ftq_s2_i.pred.kind;
      rvc_q[pred_ftq_s2_i.idx]      <= pred_ftq_s2_i.pred.rvc;
    end
    if (restart && started_q) begin
      taken_q[exu_bpu_redirect_i.idx]    <= redirect_taken;
      end_wide_q[exu_bpu_redirect_i.idx] <= redirect_taken && !exu_bpu_redirect_i.rvc;
      kind_q[exu_bpu_redirect_i.idx]     <= redirect_taken ? exu_bpu_redirect_i.kind : CfiNone;
      rvc_q[exu_bpu_redirect_i.idx]      <= redirect_taken && exu_bpu_redirect_i.rvc;
    end
  end

  // A request of the block in s1 bypasses the entry
  assign req_bypass = pred_ftq_s1_i.valid && pred_ftq_s1_i.idx == bpu_ifu_req_o.idx;

  // Entries that the scan may read
  assign final_ptr = ftq_pf_ptrs_o.final_ptr;
  assign final_count = final_ptr - commit_ptr_q;
  assign scan_window = final_ptr - fetch_ptr_q;
  assign scan_age = pf_ftq_rd_idx_i - fetch_ptr_q[FtqIdxWidth-1:0];
  assign scan_in_window = scan_window <= DepthCount && ftq_ptr_t'(scan_age) < scan_window;

  // Fields the read port must return, the start PC checked by its offset
  always_comb begin
    scan_expect = '0;
    scan_expect.start_pc[OffsetWidth-1:0] = start_offset_q[pf_ftq_rd_idx_i];
    scan_expect.end_offset = end_offset_q[pf_ftq_rd_idx_i];
    scan_expect.taken = taken_q[pf_ftq_rd_idx_i];
    scan_expect.end_wide = end_wide_q[pf_ftq_rd_idx_i];
  end

  assign commit_end_offset = end_offset_q[commit_idx];
  assign commit_meta       = meta_q[commit_idx];

  // Follow reservations, commits and rollbacks event by event
  always_comb begin
    reserved_d = reserved_q;
    if (redirect_fire && !started_q) begin
      reserved_d = '0;
    end else if (restart) begin
      for (int unsigned entry = 0; entry < FtqDepth; entry++) begin
        if (live_mask[entry] && ftq_ptr_t'(entry_age[entry]) >= corrected_age) begin
          reserved_d[entry] = 1'b0;
        end
      end
    end else if (override) begin
      for (int unsigned entry = 0; entry < FtqDepth; entry++) begin
        if (live_mask[entry] && entry_age[entry] > override_age) begin
          reserved_d[entry] = 1'b0;
        end
      end
    end else if (pred_ftq_s0_fire_i) begin
      reserved_d[ftq_pred_idx_o] = 1'b1;
    end
    if (commit_ok) begin
      reserved_d[commit_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_after_restart_q <= 1'b0;
    end else if (restart) begin
      first_after_restart_q <= 1'b1;
    end else if (pred_ftq_s0_fire_i) begin
      first_after_restart_q <= 1'b0;
    end
  end

  // Mark every entry at a table flush and unmark an entry when s0 reserves it
  // after the flush pulse
  always_comb begin
    stale_d = stale_q;
    if (reg_ftq_flush_i) begin
      stale_d = '1;
    end else if (pred_ftq_s0_fire_i) begin
      stale_d[ftq_pred_idx_o] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      stale_q <= stale_d;
    end
  end

  // A commit trains unless its entry was reserved before a flush pulse in or
  // before its u1 cycle
  assign commit_stale = stale_q[commit_idx] || reg_ftq_flush_i;

  // The formatter splits every $past call over several lines, so the
  // properties below are laid out by hand.
  // verilog_format: off

  // Ready and the sweep

  a_ready: assert property (
    bpu_exu_redirect_ready_o == !sweep_init_i && bpu_rob_commit_ready_o == !sweep_init_i);

  a_sweep_quiet: assert property (
    sweep_init_i |-> !bpu_ifu_req_valid_o && !bpu_ifu_flush_valid_o && !restart
                     && !ftq_err_o.redirect.valid && !ftq_err_o.commit.valid
                     && !ftq_upd_u1_o.valid);

  // Training after a table flush

  a_train: assert property (
    commit_ok |=> ftq_upd_u1_o.train == !($past(commit_stale) || reg_ftq_flush_i));

  a_train_valid: assert property (ftq_upd_u1_o.train |-> ftq_upd_u1_o.valid);

  // Counted events

  a_redirect_taken: assert property (
    ftq_redirect_taken_o == (redirect_fire & ~redirect_dropped)
    && (ftq_redirect_taken_o -> ftq_redirect_kind_o == exu_bpu_redirect_i.kind));

  a_commit_taken: assert property (ftq_commit_taken_o == commit_ok);

  // Pointers

  a_live_max: assert property (live_count <= DepthCount);

  a_fetch_order: assert property (fetch_count <= live_count);

  a_idle_before_start: assert property (
    !started_q |-> bpu_ptr_q == '0 && fetch_ptr_q == '0 && commit_ptr_q == '0);

  a_room: assert property (
    ftq_pred_room_o == (live_count <= DepthCount - 2)
    && ftq_pred_room_last_o == (live_count <= DepthCount - 1));

  a_reserve_idx: assert property (ftq_pred_idx_o == bpu_ptr_q[FtqIdxWidth-1:0]);

  a_bpu_step: assert property (
    !restart && !override
    |=> bpu_ptr_q == $past(bpu_ptr_q) + ftq_ptr_t'($past(pred_ftq_s0_fire_i)));

  a_commit_step: assert property (
    !(redirect_fire && !started_q)
    |=> commit_ptr_q == $past(commit_ptr_q) + ftq_ptr_t'($past(commit_ok)));

  a_fetch_step: assert property (
    !restart && !override
    |=> fetch_ptr_q == $past(fetch_ptr_q) + ftq_ptr_t'($past(req_fire)));

  // Prediction stages

  a_s0_fire_allowed: assert property (
    pred_ftq_s0_fire_i |-> started_q && !restart && !override && ftq_pred_room_last_o);

  a_s0_fire_room: assert property (
    pred_ftq_s0_fire_i && !first_after_restart_q |-> ftq_pred_room_o);

  a_s1_order: assert property (
    pred_ftq_s1_i.valid
    |-> $past(pred_ftq_s0_fire_i) && pred_ftq_s1_i.idx == $past(ftq_pred_idx_o));

  a_s2_order: assert property (
    pred_ftq_s2_i.valid
    |-> $past(pred_ftq_s1_i.valid) && pred_ftq_s2_i.idx == $past(pred_ftq_s1_i.idx));

  a_s3_order: assert property (
    pred_ftq_s3_i.valid
    |-> $past(pred_ftq_s2_i.valid) && pred_ftq_s3_i.idx == $past(pred_ftq_s2_i.idx));

  a_restart_squash: assert property (
    restart |-> !pred_ftq_s1_i.valid && !pred_ftq_s2_i.valid && !pred_ftq_s3_i.valid);

  a_override_squash: assert property (override |-> !pred_ftq_s1_i.valid);

  a_s2_live: assert property (pred_ftq_s2_i.valid |-> live_mask[pred_ftq_s2_i.idx]);

  // Fetch request

  a_req_live: assert property (bpu_ifu_req_valid_o |-> live_mask[bpu_ifu_req_o.idx]);

  a_req_in_order: assert property (
    bpu_ifu_req_valid_o |-> bpu_ifu_req_o.idx == fetch_ptr_q[FtqIdxWidth-1:0]);

  a_req_written: assert property (
    bpu_ifu_req_valid_o && !restart && !override
    |-> written_q[bpu_ifu_req_o.idx]
        || (pred_ftq_s1_i.valid && pred_ftq_s1_i.idx == bpu_ifu_req_o.idx));

  a_req_bypass: assert property (
    bpu_ifu_req_valid_o && req_bypass
    |-> bpu_ifu_req_o.start_pc == pred_ftq_s1_i.start_pc
        && bpu_ifu_req_o.end_offset == pred_ftq_s1_i.pred.end_offset
        && bpu_ifu_req_o.taken == pred_ftq_s1_i.pred.taken
        && bpu_ifu_req_o.kind == pred_ftq_s1_i.pred.kind
        && bpu_ifu_req_o.rvc == pred_ftq_s1_i.pred.rvc
        && bpu_ifu_req_o.next_pc == pred_ftq_s1_i.pred.next_pc);

  a_req_block_end: assert property (
    bpu_ifu_req_valid_o && written_q[bpu_ifu_req_o.idx] && !req_bypass
    |-> bpu_ifu_req_o.end_offset == end_offset_q[bpu_ifu_req_o.idx]
        && bpu_ifu_req_o.taken == taken_q[bpu_ifu_req_o.idx]
        && bpu_ifu_req_o.kind == kind_q[bpu_ifu_req_o.idx]
        && bpu_ifu_req_o.rvc == rvc_q[bpu_ifu_req_o.idx]);

  // A request in a restart or override cycle can carry a squashed s1 block, and the flush voids it
  a_req_not_taken: assert property (
    bpu_ifu_req_valid_o && !restart && !override && !bpu_ifu_req_o.taken
    |-> bpu_ifu_req_o.kind == CfiNone && !bpu_ifu_req_o.rvc);

  a_req_start_offset: assert property (
    bpu_ifu_req_valid_o && written_q[bpu_ifu_req_o.idx]
    |-> bpu_ifu_req_o.start_pc[OffsetWidth-1:0] == start_offset_q[bpu_ifu_req_o.idx]);

  // Redirect

  a_restart_handshake: assert property (restart |-> redirect_fire);

  a_restart_target: assert property (
    restart |-> ftq_pred_restart_o.target == exu_bpu_redirect_i.target);

  a_start: assert property (redirect_fire && !started_q |-> restart);

  a_start_state: assert property (
    redirect_fire && !started_q
    |=> started_q && bpu_ptr_q == '0 && fetch_ptr_q == '0 && commit_ptr_q == '0
        && !bpu_ifu_flush_valid_o);

  a_redirect_legal: assert property (redirect_fire && started_q |-> restart == redirect_ok);

  a_redirect_state: assert property (
    restart && started_q
    |=> bpu_ptr_q[FtqIdxWidth-1:0] == $past(corrected_idx) && fetch_ptr_q == bpu_ptr_q);

  a_redirect_flush: assert property (
    restart && started_q && !redirect_keeps_youngest
    |=> bpu_ifu_flush_valid_o && bpu_ifu_flush_idx_o == $past(corrected_idx));

  a_kept_redirect_quiet: assert property (
    restart && started_q && redirect_keeps_youngest |=> !bpu_ifu_flush_valid_o);

  a_redirect_dropped: assert property (
    redirect_dropped
    |-> ftq_err_o.redirect.valid && ftq_err_o.redirect.idx == exu_bpu_redirect_i.idx);

  // Override

  a_override_state: assert property (
    override && !restart
    |=> bpu_ptr_q[FtqIdxWidth-1:0] == $past(pred_ftq_s2_i.idx) + ftq_idx_t'(1)
        && bpu_ifu_flush_valid_o && bpu_ifu_flush_idx_o == $past(pred_ftq_s2_i.idx));

  a_override_fetch_back: assert property (
    override && !restart && override_fetch_past |=> fetch_ptr_q == bpu_ptr_q - ftq_ptr_t'(1));

  a_override_fetch_keep: assert property (
    override && !restart && !override_fetch_past
    |=> fetch_ptr_q == $past(fetch_ptr_q) + ftq_ptr_t'($past(req_fire)));

  // Flush

  a_flush_cause: assert property (
    bpu_ifu_flush_valid_o
    |-> $past(restart && started_q && !redirect_keeps_youngest) || $past(override));

  a_override_flush: assert property (override |=> bpu_ifu_flush_valid_o);

  // Commit and the update pipeline

  a_commit_accepted: assert property (
    commit_ok
    |=> ftq_upd_u1_o.valid && ftq_upd_u1_o.idx == $past(rob_bpu_commit_i.idx)
        && ftq_upd_u1_o.cond_mask == $past(rob_bpu_commit_i.cond_mask)
        && ftq_upd_u1_o.taken_cfi == $past(rob_bpu_commit_i.taken_cfi));

  a_commit_end_offset: assert property (
    commit_ok |=> ftq_upd_u1_o.end_offset == $past(commit_end_offset));

  a_commit_meta: assert property (commit_ok |=> ftq_upd_u1_o.meta == $past(commit_meta));

  // The enables and ITP meta of a commit are the ones s3 wrote for its entry
  a_train_meta: assert property (
    commit_ok |-> meta_written_q[commit_idx]
    ##1 ftq_upd_u1_o.meta.en == $past(commit_meta.en)
        && ftq_upd_u1_o.meta.itp == $past(commit_meta.itp));

  // The backend commits only blocks that fetch has taken
  a_commit_fetched: assert property (commit_ok |-> fetch_count != '0);

  a_u1_cause: assert property (ftq_upd_u1_o.valid |-> $past(commit_ok));

  a_commit_dropped: assert property (
    commit_fire && !commit_ok
    |-> ftq_err_o.commit.valid && ftq_err_o.commit.idx == rob_bpu_commit_i.idx);

  a_redirect_err_cause: assert property (ftq_err_o.redirect.valid |-> redirect_dropped);

  a_commit_err_cause: assert property (ftq_err_o.commit.valid |-> commit_fire && !commit_ok);

  a_u2: assert property (
    ftq_upd_u2_valid_o == $past(ftq_upd_u1_o.valid)
    && (ftq_upd_u2_valid_o -> ftq_upd_u2_idx_o == $past(ftq_upd_u1_o.idx)));

  a_u3: assert property (
    ftq_upd_u3_valid_o == $past(ftq_upd_u2_valid_o)
    && (ftq_upd_u3_valid_o -> ftq_upd_u3_idx_o == $past(ftq_upd_u2_idx_o)));

  // Every entry trains once or is voided

  a_reserve_free: assert property (pred_ftq_s0_fire_i |-> !reserved_q[ftq_pred_idx_o]);

  a_train_reserved: assert property (commit_ok |-> reserved_q[commit_idx]);

  a_reserved_live: assert property (reserved_q == live_mask);

  // Pointers seen by the prefetch scan

  a_scan_fetch_ptr: assert property (ftq_pf_ptrs_o.fetch_ptr == fetch_ptr_q);

  a_final_bounds: assert property (final_count <= live_count && live_count - final_count <= 2);

  a_final_restart: assert property (restart || override |=> final_ptr == bpu_ptr_q);

  a_final_step: assert property (
    !restart && !override
    |=> final_ptr == $past(final_ptr) + ftq_ptr_t'($past(pred_ftq_s2_i.valid)));

  a_s2_not_final: assert property (
    pred_ftq_s2_i.valid |-> ftq_ptr_t'(pred_ftq_s2_i.idx - final_ptr[FtqIdxWidth-1:0])
                            < bpu_ptr_q - final_ptr);

  // Scan read port

  a_scan_entry: assert property (
    scan_in_window && pf_ftq_scan_load_i
    |=> ftq_pf_rd_entry_o.start_pc[OffsetWidth-1:0] == $past(scan_expect.start_pc[OffsetWidth-1:0])
        && ftq_pf_rd_entry_o.end_offset == $past(scan_expect.end_offset)
        && ftq_pf_rd_entry_o.taken == $past(scan_expect.taken)
        && ftq_pf_rd_entry_o.end_wide == $past(scan_expect.end_wide));

  a_scan_hold: assert property (!pf_ftq_scan_load_i |=> $stable(ftq_pf_rd_entry_o));

  // Release of the entries a redirect frees

  a_release: assert property (
    restart && started_q && !redirect_keeps_youngest
    |=> ftq_mq_release_o.valid && ftq_mq_release_o.first == $past(corrected_idx)
        && ftq_mq_release_o.count == $past(live_count - corrected_age));

  a_release_cause: assert property (
    ftq_mq_release_o.valid |-> $past(restart && started_q && !redirect_keeps_youngest));

  a_release_range: assert property (
    ftq_mq_release_o.valid |-> ftq_mq_release_o.count != '0 && ftq_mq_release_o.count <= DepthCount);

  // Cases the tests must reach

  c_release_all: cover property (ftq_mq_release_o.valid && ftq_mq_release_o.count == DepthCount);

  c_scan_full: cover property (scan_window == DepthCount);

  c_fetch_ahead_of_final: cover property (scan_window > DepthCount);

  c_queue_full: cover property (live_count == DepthCount);

  c_full_redirect: cover property (live_count == DepthCount && restart);

  c_full_redirect_kept: cover property (
    restart && started_q && redirect_keeps_youngest && live_count == DepthCount);

  c_youngest_redirect_kept: cover property (restart && started_q && redirect_keeps_youngest);

  c_void_redirect: cover property (restart && started_q && redirect_void);

  c_override_fetch_back: cover property (override && override_fetch_past);

  c_redirect_commit_same: cover property (
    redirect_fire && commit_ok && exu_bpu_redirect_i.idx == commit_idx);

  c_redirect_commit_other: cover property (restart && started_q && commit_ok);

  c_commit_drop: cover property (commit_fire && !commit_ok);

  c_commit_after_redirect: cover property (
    restart && started_q && !redirect_void
    ##1 commit_ok && commit_idx == $past(exu_bpu_redirect_i.idx));

  c_flush_full: cover property (reg_ftq_flush_i && live_count == DepthCount);

  c_train_dropped: cover property (ftq_upd_u1_o.valid && !ftq_upd_u1_o.train);

  c_train_flush_u1: cover property (
    reg_ftq_flush_i && ftq_upd_u1_o.valid && !ftq_upd_u1_o.train);

  c_req_bypass: cover property (
    req_fire && pred_ftq_s1_i.valid && pred_ftq_s1_i.idx == bpu_ifu_req_o.idx);

  // verilog_format: on

endmodule

bind dbp_ftq dbp_ftq_checker u_ftq_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .sweep_init_i            (sweep_init_i),
    .reg_ftq_flush_i         (reg_ftq_flush_i),
    .bpu_ifu_req_valid_o     (bpu_ifu_req_valid_o),
    .ifu_bpu_req_ready_i     (ifu_bpu_req_ready_i),
    .bpu_ifu_req_o           (bpu_ifu_req_o),
    .bpu_ifu_flush_valid_o   (bpu_ifu_flush_valid_o),
    .bpu_ifu_flush_idx_o     (bpu_ifu_flush_idx_o),
    .exu_bpu_redirect_valid_i(exu_bpu_redirect_valid_i),
    .bpu_exu_redirect_ready_o(bpu_exu_redirect_ready_o),
    .exu_bpu_redirect_i      (exu_bpu_redirect_i),
    .rob_bpu_commit_valid_i  (rob_bpu_commit_valid_i),
    .bpu_rob_commit_ready_o  (bpu_rob_commit_ready_o),
    .rob_bpu_commit_i        (rob_bpu_commit_i),
    .ftq_pred_restart_o      (ftq_pred_restart_o),
    .ftq_pred_room_o         (ftq_pred_room_o),
    .ftq_pred_room_last_o    (ftq_pred_room_last_o),
    .ftq_pred_idx_o          (ftq_pred_idx_o),
    .pred_ftq_s0_fire_i      (pred_ftq_s0_fire_i),
    .pred_ftq_s1_i           (pred_ftq_s1_i),
    .pred_ftq_s2_i           (pred_ftq_s2_i),
    .pred_ftq_s3_i           (pred_ftq_s3_i),
    .ftq_upd_u1_o            (ftq_upd_u1_o),
    .ftq_upd_u2_valid_o      (ftq_upd_u2_valid_o),
    .ftq_upd_u2_idx_o        (ftq_upd_u2_idx_o),
    .ftq_upd_u3_valid_o      (ftq_upd_u3_valid_o),
    .ftq_upd_u3_idx_o        (ftq_upd_u3_idx_o),
    .ftq_err_o               (ftq_err_o),
    .ftq_redirect_taken_o    (ftq_redirect_taken_o),
    .ftq_redirect_kind_o     (ftq_redirect_kind_o),
    .ftq_commit_taken_o      (ftq_commit_taken_o),
    .ftq_pf_ptrs_o           (ftq_pf_ptrs_o),
    .pf_ftq_rd_idx_i         (pf_ftq_rd_idx_i),
    .pf_ftq_scan_load_i      (pf_ftq_scan_load_i),
    .ftq_pf_rd_entry_o       (ftq_pf_rd_entry_o),
    .ftq_mq_release_o        (ftq_mq_release_o),
    .started_q               (started_q),
    .bpu_ptr_q               (bpu_ptr_q),
    .fetch_ptr_q             (fetch_ptr_q),
    .commit_ptr_q            (commit_ptr_q)
);
