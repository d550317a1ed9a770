// Fetch target queue

module dbp_ftq
  import dbp_pkg::*;
#(
    parameter  int unsigned Depth    = FtqDepth,
    localparam int unsigned IdxWidth = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_init_i,

    // Table flush pulse
    input logic reg_ftq_flush_i,

    // Fetch requests
    output logic       bpu_ifu_req_valid_o,
    input  logic       ifu_bpu_req_ready_i,
    output fetch_req_t bpu_ifu_req_o,

    // Fetch flush
    output logic     bpu_ifu_flush_valid_o,
    output ftq_idx_t bpu_ifu_flush_idx_o,

    // Redirect from execute
    input  logic      exu_bpu_redirect_valid_i,
    output logic      bpu_exu_redirect_ready_o,
    input  redirect_t exu_bpu_redirect_i,

    // Commit from the reorder buffer
    input  logic    rob_bpu_commit_valid_i,
    output logic    bpu_rob_commit_ready_o,
    input  commit_t rob_bpu_commit_i,

    // Prediction pipeline
    output restart_t ftq_pred_restart_o,
    output logic     ftq_pred_room_o,
    output logic     ftq_pred_room_last_o,
    output ftq_idx_t ftq_pred_idx_o,
    input  logic     pred_ftq_s0_fire_i,
    input  pred_s1_t pred_ftq_s1_i,
    input  pred_s2_t pred_ftq_s2_i,
    input  pred_s3_t pred_ftq_s3_i,

    // Update pipeline
    output update_t  ftq_upd_u1_o,
    output logic     ftq_upd_u2_valid_o,
    output ftq_idx_t ftq_upd_u2_idx_o,
    output logic     ftq_upd_u3_valid_o,
    output ftq_idx_t ftq_upd_u3_idx_o,

    // Accepted redirect for the speculative units, and the same redirect a
    // cycle later for the restores from their checkpoint reads
    output restore_t ftq_restore_o,
    output restore_t ftq_restore_held_o,

    // Dropped redirects and commits
    output err_event_t ftq_err_o,

    // Events for the counters
    output logic      ftq_redirect_taken_o,
    output cfi_kind_e ftq_redirect_kind_o,
    output logic      ftq_commit_taken_o,

    // Prefetch scan
    output ftq_scan_ptrs_t  ftq_pf_ptrs_o,
    input  ftq_idx_t        pf_ftq_rd_idx_i,
    input  logic            pf_ftq_scan_load_i,
    output ftq_scan_entry_t ftq_pf_rd_entry_o,

    // Entries freed by a redirect, for the miss queue
    output ftq_release_t ftq_mq_release_o
);

  // Queue index and pointer, with a wrap bit above the index
  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [IdxWidth:0] ptr_t;

  // Fields that a redirect or s2 can rewrite
  typedef struct packed {
    offset_t   end_offset;
    logic      taken;
    cfi_kind_e kind;
    logic      rvc;
    logic      end_wide;
    pc_t       next_pc;
  } block_end_t;

  // Live-entry limits for s0
  localparam ptr_t RoomLiveMax = ptr_t'(Depth - 2);
  localparam ptr_t RoomLastLiveMax = ptr_t'(Depth - 1);

  localparam logic [FtqMetaWidth-1:0] MetaFullMask = '1;

  logic port_ready;

  // Pointers
  logic started_q;
  logic started_en;
  ptr_t bpu_ptr_q;
  ptr_t bpu_ptr_d;
  logic bpu_ptr_en;
  ptr_t fetch_ptr_q;
  ptr_t fetch_ptr_d;
  logic fetch_ptr_en;
  ptr_t commit_ptr_q;
  ptr_t commit_ptr_d;
  logic commit_ptr_en;
  idx_t commit_idx;
  idx_t fetch_idx;
  idx_t bpu_idx;
  logic queue_empty;
  logic queue_wraps;
  ptr_t live_count;
  ptr_t fetch_count;

  // Entry fields
  pc_t start_pc_q[Depth];
  block_end_t block_end_q[Depth];

  // Commit at u0
  logic commit_fire;
  logic commit_legal_u0;
  logic commit_drop;

  // Redirect
  logic redirect_fire;
  logic redirect_start;
  idx_t redirect_idx;
  logic redirect_from_commit;
  logic redirect_before_bpu;
  logic redirect_in_queue;
  logic redirect_live;
  logic redirect_legal;
  logic redirect_drop;
  logic redirect_replay;
  offset_t redirect_start_offset;
  logic redirect_void;
  ptr_t redirect_ptr;
  ptr_t redirect_next_ptr;
  ptr_t redirect_bpu_ptr;
  block_end_t redirect_block_end;
  logic restart;

  // Override at s2
  logic override_s2;
  idx_t override_age_s2;
  ptr_t override_ptr_s2;
  logic override_fetch_past_s2;

  // Blocks in s1 and s2
  logic busy_s1_q;
  idx_t idx_s1_q;
  block_end_t block_end_s1;
  logic busy_s2_q;
  logic busy_s2_d;
  idx_t idx_s2_q;
  block_end_t block_end_s2;

  // Accepted redirect held for the restore
  logic restore_valid_q;
  restore_t restore_q;

  // Entry rewrite by a redirect
  logic rewrite_valid_q;
  logic rewrite_valid_d;
  idx_t rewrite_idx_q;
  block_end_t rewrite_block_end_q;
  logic rewrite_commit_hit;
  offset_t end_offset_u0;

  // Fetch request
  logic req_valid;
  logic req_bypass;
  logic req_fire;

  // Flush
  logic redirect_youngest;
  logic flush_valid_q;
  logic flush_valid_d;
  idx_t flush_idx_q;
  idx_t flush_idx_d;

  // Trainable flags
  logic [Depth-1:0] trainable_q;
  logic [Depth-1:0] trainable_d;
  logic trainable_en;
  logic train_u0;

  // Update pipeline
  logic valid_u1_q;
  idx_t idx_u1_q;
  logic train_u1_q;
  halfword_mask_t cond_mask_u1_q;
  cfi_t taken_cfi_u1_q;
  offset_t end_offset_u1_q;
  ftq_meta_t meta_u1;
  logic valid_u2_q;
  idx_t idx_u2_q;
  logic valid_u3_q;
  idx_t idx_u3_q;

  // Prefetch scan
  ptr_t final_ptr_q;
  ptr_t final_ptr_d;
  logic final_ptr_en;
  idx_t scan_idx;
  ftq_scan_entry_t scan_entry_q;

  // Release of voided entries
  ptr_t release_count;
  logic release_valid_q;
  idx_t release_first_q;
  ptr_t release_count_q;

  // Both ports take transfers once reset and the sweep after it are over. A
  // table flush sweep leaves them ready.
  assign port_ready = rst_ni & ~sweep_init_i;

  assign bpu_exu_redirect_ready_o = port_ready;
  assign bpu_rob_commit_ready_o = port_ready;

  // Queue occupancy
  assign commit_idx = commit_ptr_q[IdxWidth-1:0];
  assign fetch_idx = fetch_ptr_q[IdxWidth-1:0];
  assign queue_empty = bpu_ptr_q == commit_ptr_q;
  assign queue_wraps = bpu_ptr_q[IdxWidth] != commit_ptr_q[IdxWidth];
  assign live_count = bpu_ptr_q - commit_ptr_q;
  assign fetch_count = fetch_ptr_q - commit_ptr_q;

  // Commit legality

  assign commit_fire = rob_bpu_commit_valid_i & port_ready;
  assign commit_legal_u0 = commit_fire & ~queue_empty & (idx_t'(rob_bpu_commit_i.idx) == commit_idx);
  assign commit_drop = commit_fire & ~commit_legal_u0;

  // Redirect legality

  assign redirect_fire = exu_bpu_redirect_valid_i & port_ready;
  assign redirect_idx = idx_t'(exu_bpu_redirect_i.idx);
  assign redirect_start = redirect_fire & ~started_q;

  // Compare the index with both ends of the live range rather than
  // subtracting, which keeps the restart path short. The wrap bits tell a full
  // queue from an empty one.
  assign redirect_from_commit = redirect_idx >= commit_idx;
  assign redirect_before_bpu = redirect_idx < ftq_pred_idx_o;
  assign redirect_in_queue = queue_wraps ? redirect_from_commit | redirect_before_bpu
                                         : redirect_from_commit & redirect_before_bpu;

  // Check the live range after a commit of the same cycle has left it
  assign redirect_live = redirect_in_queue & ~(commit_legal_u0 & (redirect_idx == commit_idx));
  assign redirect_legal = redirect_fire & started_q & redirect_live;
  assign redirect_drop = redirect_fire & started_q & ~redirect_live;

  assign restart = redirect_start | redirect_legal;

  // Hand the restart straight to the next-PC mux
  assign ftq_pred_restart_o.valid = restart;
  assign ftq_pred_restart_o.target = exu_bpu_redirect_i.target;

  // Void a replay that leaves nothing of the entry
  assign redirect_replay = (exu_bpu_redirect_i.kind == CfiNone) & exu_bpu_redirect_i.replay;
  assign redirect_start_offset = start_pc_q[redirect_idx][OffsetWidth-1:0];
  assign redirect_void         = redirect_replay
                               & (exu_bpu_redirect_i.empty
                                  | (exu_bpu_redirect_i.offset == redirect_start_offset));

  // Place the corrected block at X, or at X + 1 when X keeps its instructions
  assign redirect_ptr = {commit_ptr_q[IdxWidth] ^ ~redirect_from_commit, redirect_idx};
  assign redirect_next_ptr = redirect_ptr + ptr_t'(1);
  assign redirect_bpu_ptr = redirect_void ? redirect_ptr : redirect_next_ptr;

  // End X at the redirecting instruction, before it for a replay
  always_comb begin
    redirect_block_end            = '0;
    redirect_block_end.end_offset = exu_bpu_redirect_i.offset;
    redirect_block_end.taken      = (exu_bpu_redirect_i.kind != CfiNone) & exu_bpu_redirect_i.taken;
    redirect_block_end.end_wide   = redirect_block_end.taken & ~exu_bpu_redirect_i.rvc;
    redirect_block_end.next_pc    = exu_bpu_redirect_i.target;
    if (redirect_block_end.taken) begin
      redirect_block_end.kind = exu_bpu_redirect_i.kind;
      redirect_block_end.rvc  = exu_bpu_redirect_i.rvc;
    end
    if (redirect_replay) begin
      redirect_block_end.end_offset = exu_bpu_redirect_i.offset - offset_t'(1);
    end
  end

  // Override at s2

  assign override_s2 = pred_ftq_s2_i.valid & pred_ftq_s2_i.mismatch;
  assign override_age_s2 = idx_t'(pred_ftq_s2_i.idx) - commit_idx;
  assign override_ptr_s2 = commit_ptr_q + ptr_t'(override_age_s2);

  // Compare against the fetch pointer after this cycle's request
  assign override_fetch_past_s2 = req_fire ? (fetch_count >= ptr_t'(override_age_s2))
                                           : (fetch_count > ptr_t'(override_age_s2));

  // Reservation at s0

  assign bpu_idx = bpu_ptr_q[IdxWidth-1:0];
  assign ftq_pred_idx_o = ftq_idx_t'(bpu_idx);

  assign ftq_pred_room_o = live_count <= RoomLiveMax;
  assign ftq_pred_room_last_o = live_count <= RoomLastLiveMax;

  // Write the blocks in s1 and s2 even when they are squashed in this cycle.
  // This keeps the late squash off the entry enables, and the rollback of the
  // same cycle frees those entries. The entries come from the queue's own
  // reservations, because a squashed stage may present any index.
  assign busy_s2_d = busy_s1_q & ~restart & ~override_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_s1_q <= 1'b0;
      busy_s2_q <= 1'b0;
    end else begin
      busy_s1_q <= pred_ftq_s0_fire_i;
      busy_s2_q <= busy_s2_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_ftq_s0_fire_i) begin
      idx_s1_q <= idx_t'(ftq_pred_idx_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_s2_d) begin
      idx_s2_q <= idx_s1_q;
    end
  end

  assign block_end_s1.end_offset = pred_ftq_s1_i.pred.end_offset;
  assign block_end_s1.taken = pred_ftq_s1_i.pred.taken;
  assign block_end_s1.kind = pred_ftq_s1_i.pred.kind;
  assign block_end_s1.rvc = pred_ftq_s1_i.pred.rvc;
  assign block_end_s1.end_wide = 1'b0;
  assign block_end_s1.next_pc = pred_ftq_s1_i.pred.next_pc;

  assign block_end_s2.end_offset = pred_ftq_s2_i.pred.end_offset;
  assign block_end_s2.taken = pred_ftq_s2_i.pred.taken;
  assign block_end_s2.kind = pred_ftq_s2_i.pred.kind;
  assign block_end_s2.rvc = pred_ftq_s2_i.pred.rvc;
  assign block_end_s2.end_wide = pred_ftq_s2_i.end_wide;
  assign block_end_s2.next_pc = pred_ftq_s2_i.pred.next_pc;

  // Rewrite the redirected entry in the next cycle, off the restart path.
  // Nothing reads it then but a commit, which takes the pending end offset. A
  // voided entry is rewritten too, since its corrected block writes it again
  // at s1 before anything reads it.
  assign rewrite_valid_d = redirect_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewrite_valid_q <= 1'b0;
    end else begin
      rewrite_valid_q <= rewrite_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rewrite_valid_d) begin
      rewrite_idx_q       <= redirect_idx;
      rewrite_block_end_q <= redirect_block_end;
    end
  end

  // Entry fields

  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    logic s1_write;
    logic s2_write;
    logic redirect_write;
    logic block_end_en;
    block_end_t block_end_d;

    assign s1_write = busy_s1_q & (idx_s1_q == idx_t'(entry));
    assign s2_write = busy_s2_q & (idx_s2_q == idx_t'(entry));
    assign redirect_write = rewrite_valid_q & (rewrite_idx_q == idx_t'(entry));
    assign block_end_en = s1_write | s2_write | redirect_write;

    always_comb begin
      block_end_d = block_end_s1;
      if (redirect_write) begin
        block_end_d = rewrite_block_end_q;
      end else if (s2_write) begin
        block_end_d = block_end_s2;
      end
    end

    always_ff @(posedge clk_i) begin
      if (s1_write) begin
        start_pc_q[entry] <= pred_ftq_s1_i.start_pc;
      end
    end

    always_ff @(posedge clk_i) begin
      if (block_end_en) begin
        block_end_q[entry] <= block_end_d;
      end
    end
  end

  // Fetch request

  // Send the entry at the fetch pointer, taking the s1 data as it is written
  assign req_valid  = fetch_ptr_q != bpu_ptr_q;
  assign req_bypass = busy_s1_q & (idx_s1_q == fetch_idx);
  assign req_fire   = req_valid & ifu_bpu_req_ready_i;

  always_comb begin
    bpu_ifu_req_o.idx = ftq_idx_t'(fetch_idx);
    if (req_bypass) begin
      bpu_ifu_req_o.start_pc   = pred_ftq_s1_i.start_pc;
      bpu_ifu_req_o.end_offset = block_end_s1.end_offset;
      bpu_ifu_req_o.taken      = block_end_s1.taken;
      bpu_ifu_req_o.kind       = block_end_s1.kind;
      bpu_ifu_req_o.rvc        = block_end_s1.rvc;
      bpu_ifu_req_o.next_pc    = block_end_s1.next_pc;
    end else begin
      bpu_ifu_req_o.start_pc   = start_pc_q[fetch_idx];
      bpu_ifu_req_o.end_offset = block_end_q[fetch_idx].end_offset;
      bpu_ifu_req_o.taken      = block_end_q[fetch_idx].taken;
      bpu_ifu_req_o.kind       = block_end_q[fetch_idx].kind;
      bpu_ifu_req_o.rvc        = block_end_q[fetch_idx].rvc;
      bpu_ifu_req_o.next_pc    = block_end_q[fetch_idx].next_pc;
    end
  end

  assign bpu_ifu_req_valid_o = req_valid;

  // Pointer updates

  // Move the BPU pointer, the redirect first, then the override, then s0
  always_comb begin
    bpu_ptr_d = bpu_ptr_q + ptr_t'(1);
    if (redirect_start) begin
      bpu_ptr_d = '0;
    end else if (redirect_legal) begin
      bpu_ptr_d = redirect_bpu_ptr;
    end else if (override_s2) begin
      bpu_ptr_d = override_ptr_s2 + ptr_t'(1);
    end
  end

  assign bpu_ptr_en = restart | override_s2 | pred_ftq_s0_fire_i;

  always_comb begin
    fetch_ptr_d = fetch_ptr_q + ptr_t'(req_fire);
    if (redirect_start) begin
      fetch_ptr_d = '0;
    end else if (redirect_legal) begin
      fetch_ptr_d = redirect_bpu_ptr;
    end else if (override_s2 && override_fetch_past_s2) begin
      fetch_ptr_d = override_ptr_s2;
    end
  end

  assign fetch_ptr_en = restart | override_s2 | req_fire;

  // Retire one entry per legal commit
  assign commit_ptr_d = redirect_start ? '0 : commit_ptr_q + ptr_t'(1);
  assign commit_ptr_en = redirect_start | commit_legal_u0;

  assign started_en = redirect_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (started_en) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bpu_ptr_q <= '0;
    end else if (bpu_ptr_en) begin
      bpu_ptr_q <= bpu_ptr_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ptr_q <= '0;
    end else if (fetch_ptr_en) begin
      fetch_ptr_q <= fetch_ptr_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ptr_q <= '0;
    end else if (commit_ptr_en) begin
      commit_ptr_q <= commit_ptr_d;
    end
  end

  // Prefetch scan

  // Track the entries whose s2 prediction is final. A restart or an override
  // empties s1 and s2, so the final pointer then equals the new BPU pointer.
  // Otherwise it steps over the block that leaves s2.
  assign final_ptr_d  = (restart | override_s2) ? bpu_ptr_d : final_ptr_q + ptr_t'(1);
  assign final_ptr_en = restart | override_s2 | busy_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_ptr_q <= '0;
    end else if (final_ptr_en) begin
      final_ptr_q <= final_ptr_d;
    end
  end

  assign ftq_pf_ptrs_o.fetch_ptr = ftq_ptr_t'(fetch_ptr_q);
  assign ftq_pf_ptrs_o.final_ptr = ftq_ptr_t'(final_ptr_q);

  // Read the fetch fields of one entry for the scan
  assign scan_idx = idx_t'(pf_ftq_rd_idx_i);

  always_ff @(posedge clk_i) begin
    if (pf_ftq_scan_load_i) begin
      scan_entry_q.start_pc   <= start_pc_q[scan_idx];
      scan_entry_q.end_offset <= block_end_q[scan_idx].end_offset;
      scan_entry_q.taken      <= block_end_q[scan_idx].taken;
      scan_entry_q.end_wide   <= block_end_q[scan_idx].end_wide;
    end
  end

  assign ftq_pf_rd_entry_o = scan_entry_q;

  // Release

  // Report the entries that a redirect frees in the next cycle, from the
  // first void entry up to the BPU pointer before the redirect
  assign release_count = bpu_ptr_q - redirect_bpu_ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= redirect_legal & ~redirect_youngest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_first_q <= '0;
      release_count_q <= '0;
    end else if (redirect_legal) begin
      release_first_q <= redirect_bpu_ptr[IdxWidth-1:0];
      release_count_q <= release_count;
    end
  end

  assign ftq_mq_release_o.valid = release_valid_q;
  assign ftq_mq_release_o.first = ftq_idx_t'(release_first_q);
  assign ftq_mq_release_o.count = ftq_ptr_t'(release_count_q);

  // Flush

  // Flush fetch from the first void entry in the next cycle. A redirect that
  // keeps the youngest entry voids nothing and sends no flush, because X + 1
  // would name the oldest entry of a full queue.
  assign redirect_youngest = ~redirect_void & (redirect_idx + idx_t'(1) == bpu_idx);
  assign flush_valid_d = (redirect_legal & ~redirect_youngest) | override_s2;
  assign flush_idx_d = redirect_legal ? redirect_bpu_ptr[IdxWidth-1:0] : idx_t'(pred_ftq_s2_i.idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_q <= 1'b0;
    end else begin
      flush_valid_q <= flush_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_idx_q <= '0;
    end else if (flush_valid_d) begin
      flush_idx_q <= flush_idx_d;
    end
  end

  assign bpu_ifu_flush_valid_o = flush_valid_q;
  assign bpu_ifu_flush_idx_o = ftq_idx_t'(flush_idx_q);

  // Counted events

  assign ftq_redirect_taken_o = restart;
  assign ftq_redirect_kind_o = exu_bpu_redirect_i.kind;
  assign ftq_commit_taken_o = commit_legal_u0;

  // Error events

  assign ftq_err_o.redirect.valid = redirect_drop;
  assign ftq_err_o.redirect.idx = exu_bpu_redirect_i.idx;
  assign ftq_err_o.commit.valid = commit_drop;
  assign ftq_err_o.commit.idx = rob_bpu_commit_i.idx;

  // Restore of the speculative units

  assign ftq_restore_o.valid = redirect_legal;
  assign ftq_restore_o.idx = ftq_idx_t'(redirect_idx);
  assign ftq_restore_o.offset = exu_bpu_redirect_i.offset;
  assign ftq_restore_o.kind = exu_bpu_redirect_i.kind;
  assign ftq_restore_o.taken = exu_bpu_redirect_i.taken;
  assign ftq_restore_o.rvc = exu_bpu_redirect_i.rvc;
  assign ftq_restore_o.voided = redirect_void;
  assign ftq_restore_o.pc = {
    start_pc_q[redirect_idx][PcWidth-1:OffsetWidth], exu_bpu_redirect_i.offset
  };
  assign ftq_restore_o.target = exu_bpu_redirect_i.target;

  // Hold the redirect for the cycle in which the checkpoint reads return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_valid_q <= 1'b0;
    end else begin
      restore_valid_q <= redirect_legal;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q <= '0;
    end else if (redirect_legal) begin
      restore_q <= ftq_restore_o;
    end
  end

  always_comb begin
    ftq_restore_held_o       = restore_q;
    ftq_restore_held_o.valid = restore_valid_q;
  end

  // Trainable flags

  // Set a flag when s0 reserves its entry and clear every flag at a table
  // flush, the clear winning. An entry reserved up to the flush pulse read
  // the tables that the sweep is about to clear, so it must never train.
  assign trainable_en = reg_ftq_flush_i | pred_ftq_s0_fire_i;

  always_comb begin
    trainable_d = trainable_q;
    if (pred_ftq_s0_fire_i) begin
      trainable_d[idx_t'(ftq_pred_idx_o)] = 1'b1;
    end
    if (reg_ftq_flush_i) begin
      trainable_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trainable_q <= '0;
    end else if (trainable_en) begin
      trainable_q <= trainable_d;
    end
  end

  // A commit trains only when its u2 comes before the sweep, so the flush
  // pulse also drops the commits in u0 and u1 of the pulse cycle
  assign train_u0 = trainable_q[commit_idx] & ~reg_ftq_flush_i;

  // Training meta

  // Write the meta at s3 and read it for the commit at u0
  dbp_ram_1r1w #(
      .Depth(Depth),
      .Width(FtqMetaWidth)
  ) u_meta_ram (
      .clk_i    (clk_i),
      .rd_en_i  (commit_legal_u0),
      .rd_addr_i(commit_idx),
      .rd_data_o(meta_u1),
      .wr_en_i  (pred_ftq_s3_i.valid),
      .wr_addr_i(idx_t'(pred_ftq_s3_i.idx)),
      .wr_data_i(pred_ftq_s3_i.meta),
      .wr_mask_i(MetaFullMask)
  );

  // Update pipeline

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_u1_q <= 1'b0;
      valid_u2_q <= 1'b0;
      valid_u3_q <= 1'b0;
    end else begin
      valid_u1_q <= commit_legal_u0;
      valid_u2_q <= valid_u1_q;
      valid_u3_q <= valid_u2_q;
    end
  end

  // Take the end offset of a redirect still being written
  assign rewrite_commit_hit = rewrite_valid_q & (rewrite_idx_q == commit_idx);
  assign end_offset_u0 = rewrite_commit_hit ? rewrite_block_end_q.end_offset
                                            : block_end_q[commit_idx].end_offset;

  // Latch the commit with the entry's end offset at u0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_u1_q <= '0;
    end else if (commit_legal_u0) begin
      idx_u1_q <= commit_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_u1_q <= 1'b0;
    end else if (commit_legal_u0) begin
      train_u1_q <= train_u0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_legal_u0) begin
      cond_mask_u1_q  <= rob_bpu_commit_i.cond_mask;
      taken_cfi_u1_q  <= rob_bpu_commit_i.taken_cfi;
      end_offset_u1_q <= end_offset_u0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_u2_q <= '0;
      idx_u3_q <= '0;
    end else begin
      if (valid_u1_q) begin
        idx_u2_q <= idx_u1_q;
      end
      if (valid_u2_q) begin
        idx_u3_q <= idx_u2_q;
      end
    end
  end

  assign ftq_upd_u1_o.valid      = valid_u1_q;
  assign ftq_upd_u1_o.train      = valid_u1_q & train_u1_q & ~reg_ftq_flush_i;
  assign ftq_upd_u1_o.idx        = ftq_idx_t'(idx_u1_q);
  assign ftq_upd_u1_o.cond_mask  = cond_mask_u1_q;
  assign ftq_upd_u1_o.taken_cfi  = taken_cfi_u1_q;
  assign ftq_upd_u1_o.end_offset = end_offset_u1_q;
  assign ftq_upd_u1_o.meta       = meta_u1;

  assign ftq_upd_u2_valid_o      = valid_u2_q;
  assign ftq_upd_u2_idx_o        = ftq_idx_t'(idx_u2_q);
  assign ftq_upd_u3_valid_o      = valid_u3_q;
  assign ftq_upd_u3_idx_o        = ftq_idx_t'(idx_u3_q);

  // The queue tracks the s1 and s2 blocks from its own reservations, and the
  // history bits are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{pred_ftq_s1_i.valid,
                           pred_ftq_s1_i.idx,
                           pred_ftq_s1_i.pred.hist,
                           pred_ftq_s2_i.valid,
                           pred_ftq_s2_i.pred.hist,
                           pred_ftq_s3_i.final_pred};

endmodule
