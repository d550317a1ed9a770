// Global history window read

module dbp_hist_window
  import dbp_pkg::*;
#(
    parameter int unsigned Width = 4
) (
    input  logic     [GhrLen-1:0] ghr_i,
    input  ghr_ptr_t              start_i,
    output logic     [ Width-1:0] window_o
);

  // Rows of eight bits, even and odd rows in separate banks
  localparam int unsigned RowBits = 8;
  localparam int unsigned RowSelWidth = $clog2(RowBits);
  localparam int unsigned Rows = GhrLen / RowBits;
  localparam int unsigned BankRows = Rows / 2;
  localparam int unsigned BankSelWidth = $clog2(BankRows);
  localparam int unsigned RowIdxWidth = BankSelWidth + 1;

  typedef logic [RowBits-1:0] row_t;

  if (Width > RowBits + 1) begin : g_bad_width
    $error("dbp_hist_window: a window must fit in two rows");
  end

  if (GhrPtrWidth != RowIdxWidth + RowSelWidth) begin : g_bad_shape
    $error("dbp_hist_window: history length must be a power of two");
  end

  row_t even_rows[BankRows];
  row_t odd_rows[BankRows];
  logic [RowIdxWidth-1:0] first_row;
  logic [RowSelWidth-1:0] first_bit;
  logic [BankSelWidth-1:0] even_sel;
  logic [BankSelWidth-1:0] odd_sel;
  row_t even_row;
  row_t odd_row;
  logic [2*RowBits-1:0] row_pair;

  // Split the history into banks
  for (genvar row = 0; row < BankRows; row++) begin : g_row
    assign even_rows[row] = ghr_i[2*row*RowBits+:RowBits];
    assign odd_rows[row]  = ghr_i[(2*row+1)*RowBits+:RowBits];
  end

  // Select the row of the first bit and the row after it
  assign first_row = start_i[GhrPtrWidth-1:RowSelWidth];
  assign first_bit = start_i[RowSelWidth-1:0];
  assign odd_sel   = first_row[RowIdxWidth-1:1];
  assign even_sel  = first_row[RowIdxWidth-1:1] + BankSelWidth'(first_row[0]);
  assign even_row  = even_rows[even_sel];
  assign odd_row   = odd_rows[odd_sel];

  // Funnel the pair down to the window
  assign row_pair  = first_row[0] ? {even_row, odd_row} : {odd_row, even_row};
  assign window_o  = Width'(row_pair >> first_bit);

endmodule
