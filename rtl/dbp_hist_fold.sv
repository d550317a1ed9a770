// Folded history of one tagged table

module dbp_hist_fold
  import dbp_pkg::*;
#(
    parameter  int unsigned Length    = 4,
    parameter  int unsigned IdxWidth  = TageIdxWidth,
    parameter  int unsigned TagWidth  = 8,
    // Tag field width of the package fold, upper bits zero
    parameter  int unsigned TagMax    = TageTagMax,
    localparam int unsigned FoldWidth = IdxWidth + 2 * TagMax - 1
) (
    // Registered history, head, folds and outgoing bits
    input  logic       [     GhrLen-1:0] ghr_i,
    input  ghr_ptr_t                     head_i,
    input  logic       [  FoldWidth-1:0] fold_i,
    input  logic       [   NumSlots-1:0] outgoing_i,
    // Source of the next state
    input  logic                         restore_sel_i,
    input  logic                         override_sel_i,
    // Checkpoint of the redirected block and its actual bits
    input  logic       [  FoldWidth-1:0] restore_fold_i,
    input  logic       [HistOutBits-1:0] restore_outgoing_i,
    input  hist_bits_t                   restore_bits_i,
    // s2 override
    input  ghr_ptr_t                     override_head_i,
    input  logic       [  FoldWidth-1:0] override_fold_i,
    input  hist_bits_t                   override_bits_i,
    // s0 block bits, a count of zero when s0 does not fire
    input  hist_bits_t                   shift_bits_i,
    // s3 checkpoint completion
    input  ghr_ptr_t                     complete_head_i,
    output logic       [HistOutBits-1:0] complete_outgoing_o,
    // Restored and next state
    output logic       [  FoldWidth-1:0] restored_fold_o,
    output logic       [  FoldWidth-1:0] fold_next_o,
    output logic       [   NumSlots-1:0] outgoing_next_o
);

  localparam int unsigned ShortWidth = TagWidth - 1;

  // Positions the outgoing bit reaches after the rotate
  localparam int unsigned IdxOutPos = Length % IdxWidth;
  localparam int unsigned TagOutPos = Length % TagWidth;
  localparam int unsigned ShortOutPos = Length % ShortWidth;

  // A history that fits every register is held bit for bit, so each
  // register supplies its own outgoing bit and no window is read.
  localparam bit Exact = (Length <= IdxWidth) && (Length <= ShortWidth);
  localparam int unsigned ExactOutPos = Exact ? Length - 1 : 0;

  // Outgoing bits of this cycle's shifts and the next cycle's
  localparam int unsigned ShiftWindow = 2 * NumSlots;

  // History bits that can still wait to be written at the head
  localparam int unsigned PendingBits = 2 * NumSlots;

  if (TagWidth > TagMax) begin : g_bad_tag_width
    $error("dbp_hist_fold: tag width above the package field");
  end

  typedef struct packed {
    logic [IdxWidth-1:0] idx;
    logic [TagMax-1:0]   tag;
    logic [TagMax-2:0]   tag_short;
  } padded_fold_t;

  typedef struct packed {
    logic [IdxWidth-1:0]   idx;
    logic [TagWidth-1:0]   tag;
    logic [ShortWidth-1:0] tag_short;
  } table_fold_t;

  typedef logic [NumSlots-1:0] step_bits_t;

  // Take this table's bits of a package fold
  function automatic table_fold_t narrow(padded_fold_t fold);
    table_fold_t result;
    result.idx       = fold.idx;
    result.tag       = fold.tag[TagWidth-1:0];
    result.tag_short = fold.tag_short[ShortWidth-1:0];
    return result;
  endfunction

  // Pad to the package fold with zeros
  function automatic padded_fold_t widen(table_fold_t fold);
    padded_fold_t result;
    result                           = '0;
    result.idx                       = fold.idx;
    result.tag[TagWidth-1:0]         = fold.tag;
    result.tag_short[ShortWidth-1:0] = fold.tag_short;
    return result;
  endfunction

  // Rotate left by one, bring in the new bit and cancel the outgoing one
  function automatic table_fold_t fold_step(table_fold_t fold, logic new_bit, logic old_bit);
    table_fold_t result;
    logic idx_old;
    logic tag_old;
    logic short_old;
    if (Exact) begin
      idx_old   = fold.idx[ExactOutPos];
      tag_old   = fold.tag[ExactOutPos];
      short_old = fold.tag_short[ExactOutPos];
    end else begin
      idx_old   = old_bit;
      tag_old   = old_bit;
      short_old = old_bit;
    end
    result.idx = {fold.idx[IdxWidth-2:0], fold.idx[IdxWidth-1]};
    result.tag = {fold.tag[TagWidth-2:0], fold.tag[TagWidth-1]};
    result.tag_short = {fold.tag_short[ShortWidth-2:0], fold.tag_short[ShortWidth-1]};
    result.idx[0] = result.idx[0] ^ new_bit;
    result.tag[0] = result.tag[0] ^ new_bit;
    result.tag_short[0] = result.tag_short[0] ^ new_bit;
    result.idx[IdxOutPos] = result.idx[IdxOutPos] ^ idx_old;
    result.tag[TagOutPos] = result.tag[TagOutPos] ^ tag_old;
    result.tag_short[ShortOutPos] = result.tag_short[ShortOutPos] ^ short_old;
    return result;
  endfunction

  // Shift in the bits of one block, first slot first
  function automatic table_fold_t fold_shift(table_fold_t fold, hist_bits_t bits,
                                             step_bits_t outgoing);
    table_fold_t first;
    table_fold_t second;
    table_fold_t result;
    first  = fold_step(fold, bits.bits[0], outgoing[0]);
    second = fold_step(first, bits.bits[1], outgoing[1]);
    case (bits.count)
      2'd0: result = fold;
      2'd1: result = first;
      default: result = second;
    endcase
    return result;
  endfunction

  padded_fold_t fold_in;
  padded_fold_t restore_fold_in;
  padded_fold_t override_fold_in;
  table_fold_t restored;
  table_fold_t restore_next;
  table_fold_t override_next;
  table_fold_t shift_next;
  table_fold_t fold_next;
  logic [HistOutBits-1:0] restore_ahead;
  logic [ShiftWindow-1:0] override_ahead;
  logic [ShiftWindow-1:0] shift_ahead;
  step_bits_t restore_outgoing_next;
  step_bits_t override_outgoing_next;
  step_bits_t shift_outgoing_next;

  assign fold_in = fold_i;
  assign restore_fold_in = restore_fold_i;
  assign override_fold_in = override_fold_i;

  // Restore the checkpoint, shift the redirected block, then the s0 block
  assign restored = fold_shift(
      narrow(restore_fold_in), restore_bits_i, restore_outgoing_i[NumSlots-1:0]
  );
  assign restore_ahead = restore_outgoing_i >> restore_bits_i.count;
  assign restore_next = fold_shift(restored, shift_bits_i, restore_ahead[NumSlots-1:0]);
  assign restore_outgoing_next = NumSlots'(restore_ahead >> shift_bits_i.count);

  // Restore the s2 snapshot and shift the final bits
  assign override_next = fold_shift(
      narrow(override_fold_in), override_bits_i, override_ahead[NumSlots-1:0]
  );
  assign override_outgoing_next = NumSlots'(override_ahead >> override_bits_i.count);

  // Shift the s0 block with the bits read a cycle early
  assign shift_next = fold_shift(narrow(fold_in), shift_bits_i, outgoing_i);
  assign shift_outgoing_next = NumSlots'(shift_ahead >> shift_bits_i.count);

  // Select the next state
  always_comb begin
    if (restore_sel_i) begin
      fold_next       = restore_next;
      outgoing_next_o = restore_outgoing_next;
    end else if (override_sel_i) begin
      fold_next       = override_next;
      outgoing_next_o = override_outgoing_next;
    end else begin
      fold_next       = shift_next;
      outgoing_next_o = shift_outgoing_next;
    end
  end

  assign restored_fold_o = widen(restored);
  assign fold_next_o = widen(fold_next);

  if (Exact) begin : g_exact

    // Registers give their own outgoing bits, so none are read or stored
    assign override_ahead = '0;
    assign shift_ahead = '0;
    assign complete_outgoing_o = '0;

    // The history, pointers and stored outgoing bits are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_window_inputs;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_window_inputs = ^{ghr_i, head_i, outgoing_i, restore_outgoing_i,
                                    override_head_i, complete_head_i};

  end else begin : g_windowed

    // Every window must start behind the bits of the last cycle's write
    if (Length < HistOutBits + PendingBits) begin : g_bad_length
      $error("dbp_hist_fold: history too short for its window reads");
    end

    // Window starts, the oldest bit a window holds first
    localparam ghr_ptr_t ShiftOffset = ghr_ptr_t'(Length - ShiftWindow);
    localparam ghr_ptr_t CompleteOffset = ghr_ptr_t'(Length - HistOutBits);

    ghr_ptr_t shift_start;
    ghr_ptr_t override_start;
    ghr_ptr_t complete_start;
    logic [ShiftWindow-1:0] shift_window;
    logic [ShiftWindow-1:0] override_window;
    logic [HistOutBits-1:0] complete_window;

    assign shift_start = head_i + ShiftOffset;
    assign override_start = override_head_i + ShiftOffset;
    assign complete_start = complete_head_i + CompleteOffset;

    // Read the next outgoing bits from the registered head
    dbp_hist_window #(
        .Width(ShiftWindow)
    ) u_shift_window (
        .ghr_i   (ghr_i),
        .start_i (shift_start),
        .window_o(shift_window)
    );

    // Read the outgoing bits of an overriding block from its own head
    dbp_hist_window #(
        .Width(ShiftWindow)
    ) u_override_window (
        .ghr_i   (ghr_i),
        .start_i (override_start),
        .window_o(override_window)
    );

    // Read the stored outgoing bits of an s3 block from its own head
    dbp_hist_window #(
        .Width(HistOutBits)
    ) u_complete_window (
        .ghr_i   (ghr_i),
        .start_i (complete_start),
        .window_o(complete_window)
    );

    // Order each window by shift, the next outgoing bit first
    for (genvar step = 0; step < ShiftWindow; step++) begin : g_shift_step
      assign shift_ahead[step]    = shift_window[ShiftWindow-1-step];
      assign override_ahead[step] = override_window[ShiftWindow-1-step];
    end

    for (genvar step = 0; step < HistOutBits; step++) begin : g_complete_step
      assign complete_outgoing_o[step] = complete_window[HistOutBits-1-step];
    end

  end

  if (TagWidth < TagMax) begin : g_pad
    // Fold pad bits above this table's tag widths are zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_pad = ^{fold_in.tag[TagMax-1:TagWidth],
                          fold_in.tag_short[TagMax-2:ShortWidth],
                          restore_fold_in.tag[TagMax-1:TagWidth],
                          restore_fold_in.tag_short[TagMax-2:ShortWidth],
                          override_fold_in.tag[TagMax-1:TagWidth],
                          override_fold_in.tag_short[TagMax-2:ShortWidth]};
  end

endmodule
