// Global history manager

module dbp_hist
  import dbp_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // s0 block shift
    input  logic         pred_hist_s0_fire_i,
    input  hist_bits_t   pred_hist_s0_bits_i,
    input  path_step_t   pred_hist_s0_path_i,
    output hist_snap_t   hist_pred_s0_snap_o,
    // s2 override
    input  logic         pred_hist_s2_override_i,
    input  hist_snap_t   pred_hist_s2_snap_i,
    input  hist_bits_t   pred_hist_s2_bits_i,
    input  path_step_t   pred_hist_s2_path_i,
    // s3 checkpoint write
    input  logic         pred_hist_s3_valid_i,
    input  ftq_idx_t     pred_hist_s3_idx_i,
    input  hist_snap_t   pred_hist_s3_snap_i,
    input  slot_layout_t pred_hist_s3_layout_i,
    // Accepted redirect: checkpoint read, then the restore a cycle later
    input  logic         ftq_hist_read_valid_i,
    input  ftq_idx_t     ftq_hist_read_idx_i,
    input  restore_t     ftq_hist_restore_i
);

  localparam int unsigned TageFoldBits = tage_fold_offset(TageTables);
  localparam int unsigned ItpFoldBits = itp_fold_offset(ItpTables);

  // Checkpoint entry
  typedef struct packed {
    ghr_ptr_t                               head;
    logic [TageFoldBits-1:0]                folds;
    logic [TageTables-1:0][HistOutBits-1:0] outgoing;
    logic [ItpFoldBits-1:0]                 itp_folds;
    logic [ItpTables-1:0][HistOutBits-1:0]  itp_outgoing;
    path_t                                  path;
    slot_layout_t                           layout;
  } checkpoint_t;

  localparam int unsigned CheckpointWidth = $bits(checkpoint_t);

  // Target bits that a path step folds
  localparam int unsigned PathTargetBits = 4 * PathStepBits;

  // A restore cycle writes the redirected block's bits and the s0 block's
  localparam int unsigned WriteBits = 2 * NumSlots;
  localparam int unsigned WriteCountWidth = $clog2(WriteBits + 1);

  typedef logic [WriteCountWidth-1:0] write_count_t;
  typedef logic [TageTables-1:0][NumSlots-1:0] table_outgoing_t;
  typedef logic [ItpTables-1:0][NumSlots-1:0] itp_table_outgoing_t;

  // History state
  logic [GhrLen-1:0] ghr_q;
  logic [GhrLen-1:0] ghr_next;
  ghr_ptr_t head_q;
  ghr_ptr_t head_next;
  folds_t folds_q;
  folds_t folds_next;
  table_outgoing_t outgoing_q;
  table_outgoing_t outgoing_next;
  itp_folds_t itp_folds_q;
  itp_folds_t itp_folds_next;
  itp_table_outgoing_t itp_outgoing_q;
  itp_table_outgoing_t itp_outgoing_next;
  path_t path_q;
  path_t path_next;
  logic state_en;

  // Redirect in its restore cycle
  logic restore_cond;

  // Checkpoint read and write
  checkpoint_t checkpoint_rd;
  hist_snap_t restore_snap;
  slot_layout_t restore_layout;
  checkpoint_t checkpoint_wr;
  logic [TageTables-1:0][HistOutBits-1:0] complete_outgoing;
  logic [ItpTables-1:0][HistOutBits-1:0] itp_complete_outgoing;

  // Next-state selects
  logic restore_sel;
  logic override_sel;
  hist_bits_t shift_bits;

  // Redirected block's actual bits
  logic [NumSlots-1:0] slot_before;
  logic [NumSlots-1:0] slot_at;
  logic restore_dir_valid;
  logic [1:0] restore_zero_count;
  hist_bits_t restore_bits;
  ghr_ptr_t restored_head;
  folds_t restored_folds;
  itp_folds_t restored_itp_folds;

  // Path history steps
  path_step_t restore_path_step;
  path_t restored_path;
  path_t shift_path_base;
  path_step_t shift_path_step;
  path_t shift_path;
  path_t override_path;

  // History write
  ghr_ptr_t write_base;
  logic [WriteBits-1:0] write_bits;
  write_count_t write_count;
  logic write_valid_q;
  ghr_ptr_t write_base_q;
  logic [WriteBits-1:0] write_bits_q;
  write_count_t write_count_q;
  logic [GhrLen-1:0] write_base_onehot;
  logic [WriteBits-1:0][GhrLen-1:0] write_sel;

  // Pick the source of the next state
  assign restore_sel = ftq_hist_restore_i.valid;
  assign override_sel = pred_hist_s2_override_i && !ftq_hist_restore_i.valid;
  assign shift_bits = pred_hist_s0_fire_i ? pred_hist_s0_bits_i : '0;

  // A redirect accepted now replaces the whole state in the next cycle
  assign state_en = !ftq_hist_read_valid_i &&
                    (ftq_hist_restore_i.valid || pred_hist_s2_override_i || pred_hist_s0_fire_i);

  // Checkpoint memory, one entry per queue entry
  dbp_ram_1r1w #(
      .Depth(FtqDepth),
      .Width(CheckpointWidth)
  ) u_checkpoint (
      .clk_i    (clk_i),
      .rd_en_i  (ftq_hist_read_valid_i),
      .rd_addr_i(ftq_hist_read_idx_i),
      .rd_data_o(checkpoint_rd),
      .wr_en_i  (pred_hist_s3_valid_i),
      .wr_addr_i(pred_hist_s3_idx_i),
      .wr_data_i(checkpoint_wr),
      .wr_mask_i({CheckpointWidth{1'b1}})
  );

  // Complete the s3 snapshot with the outgoing bits read at its own head
  assign checkpoint_wr.head = pred_hist_s3_snap_i.head;
  assign checkpoint_wr.outgoing = complete_outgoing;
  assign checkpoint_wr.itp_outgoing = itp_complete_outgoing;
  assign checkpoint_wr.path = pred_hist_s3_snap_i.path;
  assign checkpoint_wr.layout = pred_hist_s3_layout_i;

  // Unpack the checkpoint read
  assign restore_snap.head = checkpoint_rd.head;
  assign restore_snap.outgoing = checkpoint_rd.outgoing;
  assign restore_snap.itp_outgoing = checkpoint_rd.itp_outgoing;
  assign restore_snap.path = checkpoint_rd.path;
  assign restore_layout = checkpoint_rd.layout;

  // Find the conditional slots before the redirect and the slot at it
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    assign slot_before[slot] = restore_layout.valid[slot] && restore_layout.cond[slot] &&
                               (restore_layout.offset[slot] < ftq_hist_restore_i.offset);
    assign slot_at[slot] = restore_layout.valid[slot] &&
                           (restore_layout.offset[slot] == ftq_hist_restore_i.offset);
  end

  // Build the redirected block's bits, zeros first, then its direction
  assign restore_cond = ftq_hist_restore_i.kind == CfiCond;
  assign restore_dir_valid = restore_cond && |slot_at;
  assign restore_zero_count = 2'(slot_before[0]) + 2'(slot_before[1]);

  always_comb begin
    restore_bits = '0;
    if (!ftq_hist_restore_i.voided) begin
      restore_bits.count = restore_zero_count + 2'(restore_dir_valid);
      restore_bits.bits[0] = restore_dir_valid && ftq_hist_restore_i.taken &&
          (restore_zero_count == 2'd0);
      restore_bits.bits[1] = restore_dir_valid && ftq_hist_restore_i.taken &&
          (restore_zero_count == 2'd1);
    end
  end

  assign restored_head = restore_snap.head - ghr_ptr_t'(restore_bits.count);

  // Fold registers of every TAGE table
  for (genvar table_idx = 0; table_idx < TageTables; table_idx++) begin : g_table
    localparam int unsigned TagWidth = tage_tag_width(table_idx);
    localparam int unsigned Offset = tage_fold_offset(table_idx);
    localparam int unsigned TagBase = Offset + TagWidth - 1;
    localparam int unsigned IdxBase = TagBase + TagWidth;

    dbp_hist_fold #(
        .Length  (tage_hist_len(table_idx)),
        .IdxWidth(TageIdxWidth),
        .TagWidth(TagWidth),
        .TagMax  (TageTagMax)
    ) u_fold (
        .ghr_i              (ghr_q),
        .head_i             (head_q),
        .fold_i             (folds_q[table_idx]),
        .outgoing_i         (outgoing_q[table_idx]),
        .restore_sel_i      (restore_sel),
        .override_sel_i     (override_sel),
        .restore_fold_i     (restore_snap.folds[table_idx]),
        .restore_outgoing_i (restore_snap.outgoing[table_idx]),
        .restore_bits_i     (restore_bits),
        .override_head_i    (pred_hist_s2_snap_i.head),
        .override_fold_i    (pred_hist_s2_snap_i.folds[table_idx]),
        .override_bits_i    (pred_hist_s2_bits_i),
        .shift_bits_i       (shift_bits),
        .complete_head_i    (pred_hist_s3_snap_i.head),
        .complete_outgoing_o(complete_outgoing[table_idx]),
        .restored_fold_o    (restored_folds[table_idx]),
        .fold_next_o        (folds_next[table_idx]),
        .outgoing_next_o    (outgoing_next[table_idx])
    );

    // Store the fold without its pad bits
    assign checkpoint_wr.folds[Offset+:TageIdxWidth+2*TagWidth-1] = {
      pred_hist_s3_snap_i.folds[table_idx].idx,
      pred_hist_s3_snap_i.folds[table_idx].tag[TagWidth-1:0],
      pred_hist_s3_snap_i.folds[table_idx].tag_short[TagWidth-2:0]
    };

    assign restore_snap.folds[table_idx].idx = checkpoint_rd.folds[IdxBase+:TageIdxWidth];
    assign restore_snap.folds[table_idx].tag = TageTagMax'(checkpoint_rd.folds[TagBase+:TagWidth]);
    assign restore_snap.folds[table_idx].tag_short = (TageTagMax - 1)'(
        checkpoint_rd.folds[Offset+:TagWidth-1]
    );

    if (TagWidth < TageTagMax) begin : g_pad
      // Pad bits of the s3 snapshot are zero and not stored
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_pad = ^{
        pred_hist_s3_snap_i.folds[table_idx].tag[TageTagMax-1:TagWidth],
        pred_hist_s3_snap_i.folds[table_idx].tag_short[TageTagMax-2:TagWidth-1]
      };
    end
  end

  // Fold registers of every ITP table, beside TAGE's
  for (genvar table_idx = 0; table_idx < ItpTables; table_idx++) begin : g_itp_table
    localparam int unsigned TagWidth = itp_tag_width(table_idx);
    localparam int unsigned Offset = itp_fold_offset(table_idx);
    localparam int unsigned TagBase = Offset + TagWidth - 1;
    localparam int unsigned IdxBase = TagBase + TagWidth;

    dbp_hist_fold #(
        .Length  (itp_hist_len(table_idx)),
        .IdxWidth(ItpIdxWidth),
        .TagWidth(TagWidth),
        .TagMax  (ItpTagMax)
    ) u_fold (
        .ghr_i              (ghr_q),
        .head_i             (head_q),
        .fold_i             (itp_folds_q[table_idx]),
        .outgoing_i         (itp_outgoing_q[table_idx]),
        .restore_sel_i      (restore_sel),
        .override_sel_i     (override_sel),
        .restore_fold_i     (restore_snap.itp_folds[table_idx]),
        .restore_outgoing_i (restore_snap.itp_outgoing[table_idx]),
        .restore_bits_i     (restore_bits),
        .override_head_i    (pred_hist_s2_snap_i.head),
        .override_fold_i    (pred_hist_s2_snap_i.itp_folds[table_idx]),
        .override_bits_i    (pred_hist_s2_bits_i),
        .shift_bits_i       (shift_bits),
        .complete_head_i    (pred_hist_s3_snap_i.head),
        .complete_outgoing_o(itp_complete_outgoing[table_idx]),
        .restored_fold_o    (restored_itp_folds[table_idx]),
        .fold_next_o        (itp_folds_next[table_idx]),
        .outgoing_next_o    (itp_outgoing_next[table_idx])
    );

    // Store the fold without its pad bits
    assign checkpoint_wr.itp_folds[Offset+:ItpIdxWidth+2*TagWidth-1] = {
      pred_hist_s3_snap_i.itp_folds[table_idx].idx,
      pred_hist_s3_snap_i.itp_folds[table_idx].tag[TagWidth-1:0],
      pred_hist_s3_snap_i.itp_folds[table_idx].tag_short[TagWidth-2:0]
    };

    assign restore_snap.itp_folds[table_idx].idx = checkpoint_rd.itp_folds[IdxBase+:ItpIdxWidth];
    assign restore_snap.itp_folds[table_idx].tag = ItpTagMax'(
        checkpoint_rd.itp_folds[TagBase+:TagWidth]
    );
    assign restore_snap.itp_folds[table_idx].tag_short = (ItpTagMax - 1)'(
        checkpoint_rd.itp_folds[Offset+:TagWidth-1]
    );

    if (TagWidth < ItpTagMax) begin : g_pad
      // Pad bits of the s3 snapshot are zero and not stored
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_pad = ^{
        pred_hist_s3_snap_i.itp_folds[table_idx].tag[ItpTagMax-1:TagWidth],
        pred_hist_s3_snap_i.itp_folds[table_idx].tag_short[ItpTagMax-2:TagWidth-1]
      };
    end
  end

  // Shift the path history like the folds: the redirected block's step on
  // its checkpoint path, then the s0 block's, or the s2 block's final step
  assign restore_path_step.taken = ftq_hist_restore_i.taken &&
      ftq_hist_restore_i.kind != CfiNone && !ftq_hist_restore_i.voided;
  assign restore_path_step.target = ftq_hist_restore_i.target;
  assign restored_path = path_shift(restore_snap.path, restore_path_step);
  assign shift_path_base = restore_sel ? restored_path : path_q;
  assign shift_path_step.taken = pred_hist_s0_fire_i && pred_hist_s0_path_i.taken;
  assign shift_path_step.target = pred_hist_s0_path_i.target;
  assign shift_path = path_shift(shift_path_base, shift_path_step);
  assign override_path = path_shift(pred_hist_s2_snap_i.path, pred_hist_s2_path_i);
  assign path_next = override_sel ? override_path : shift_path;

  // Choose the head and the bits written into the history
  always_comb begin
    if (restore_sel) begin
      write_base  = restore_snap.head;
      write_count = write_count_t'(restore_bits.count) + write_count_t'(shift_bits.count);
      case (restore_bits.count)
        2'd0: write_bits = WriteBits'(shift_bits.bits);
        2'd1: write_bits = WriteBits'({shift_bits.bits, restore_bits.bits[0]});
        default: write_bits = {shift_bits.bits, restore_bits.bits};
      endcase
      head_next = restored_head - ghr_ptr_t'(shift_bits.count);
    end else if (override_sel) begin
      write_base  = pred_hist_s2_snap_i.head;
      write_count = write_count_t'(pred_hist_s2_bits_i.count);
      write_bits  = WriteBits'(pred_hist_s2_bits_i.bits);
      head_next   = pred_hist_s2_snap_i.head - ghr_ptr_t'(pred_hist_s2_bits_i.count);
    end else begin
      write_base  = head_q;
      write_count = write_count_t'(shift_bits.count);
      write_bits  = WriteBits'(shift_bits.bits);
      head_next   = head_q - ghr_ptr_t'(shift_bits.count);
    end
  end

  // The history is written a cycle late to keep the decoder and the fanout to
  // every bit off the s0 loop. Window reads start at least four bits behind
  // the head, so they never need the bits still pending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= state_en;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_base_q  <= '0;
      write_bits_q  <= '0;
      write_count_q <= '0;
    end else if (state_en) begin
      write_base_q  <= write_base;
      write_bits_q  <= write_bits;
      write_count_q <= write_count;
    end
  end

  // Decode the base once and rotate it onto each written position below it
  assign write_base_onehot = {{(GhrLen - 1) {1'b0}}, 1'b1} << write_base_q;

  for (genvar step = 0; step < WriteBits; step++) begin : g_write
    logic [GhrLen-1:0] position;
    assign position = {write_base_onehot[step:0], write_base_onehot[GhrLen-1:step+1]};
    assign write_sel[step] = (write_count_q > write_count_t'(step)) ? position : '0;
  end

  always_comb begin
    ghr_next = ghr_q;
    for (int unsigned step = 0; step < WriteBits; step++) begin
      ghr_next = (ghr_next & ~write_sel[step]) | ({GhrLen{write_bits_q[step]}} & write_sel[step]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghr_q <= '0;
    end else if (write_valid_q) begin
      ghr_q <= ghr_next;
    end
  end

  // Update the head and folds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      folds_q        <= '0;
      outgoing_q     <= '0;
      itp_folds_q    <= '0;
      itp_outgoing_q <= '0;
      path_q         <= '0;
    end else if (state_en) begin
      head_q         <= head_next;
      folds_q        <= folds_next;
      outgoing_q     <= outgoing_next;
      itp_folds_q    <= itp_folds_next;
      itp_outgoing_q <= itp_outgoing_next;
      path_q         <= path_next;
    end
  end

  // Bypass the restored history to the corrected block
  assign hist_pred_s0_snap_o.head = restore_sel ? restored_head : head_q;
  assign hist_pred_s0_snap_o.folds = restore_sel ? restored_folds : folds_q;
  assign hist_pred_s0_snap_o.outgoing = '0;
  assign hist_pred_s0_snap_o.itp_folds = restore_sel ? restored_itp_folds : itp_folds_q;
  assign hist_pred_s0_snap_o.itp_outgoing = '0;
  assign hist_pred_s0_snap_o.path = restore_sel ? restored_path : path_q;

  // Snapshots arrive without outgoing bits, which are read here instead, the
  // queue index and return address of a restore serve only the return stack,
  // and the path step takes only the low bits of the target
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_snap_outgoing;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_snap_outgoing = ^{
    pred_hist_s2_snap_i.outgoing,
    pred_hist_s3_snap_i.outgoing,
    pred_hist_s2_snap_i.itp_outgoing,
    pred_hist_s3_snap_i.itp_outgoing,
    ftq_hist_restore_i.idx,
    ftq_hist_restore_i.rvc,
    ftq_hist_restore_i.pc,
    ftq_hist_restore_i.target[PcWidth-1:PathTargetBits]
  };

endmodule
