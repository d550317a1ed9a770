// One-read one-write memory

module dbp_ram_1r1w #(
  parameter  int unsigned Depth     = 512,
  parameter  int unsigned Width     = 32,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [    Width-1:0] rd_data_o,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [    Width-1:0] wr_data_i,
  input  logic [    Width-1:0] wr_mask_i
);

  // Arrays above this size go to register file macros
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = (Depth * Width) > FlopMaxBits;

  // Macro tiling
  // Only the 64-row macro is used. The M4 power straps of the 128-row macro
  // end 24 nm from its signal pins, and the router left hundreds of spacing
  // violations at every such macro.
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Banks = Depth / MacroDepth;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Columns * MacroWidth;

  if (Depth < 2) begin : g_bad_depth
    $error("dbp_ram_1r1w: Depth must be at least 2");
  end

  if (UseMacro) begin : g_macro

    if (Depth % MacroDepth != 0) begin : g_bad_shape
      $error("dbp_ram_1r1w: no macro tiling for Depth %0d", Depth);
    end

    logic [PadWidth-1:0] wr_data_pad;
    logic [PadWidth-1:0] wr_mask_pad;
    logic [Banks-1:0] bank_rd_en;
    logic [Banks-1:0] bank_wr_en;
    logic [PadWidth-1:0] bank_rd_data[Banks];
    logic [PadWidth-1:0] rd_data_pad;
    logic [MacroAddrWidth-1:0] macro_rd_addr;
    logic [MacroAddrWidth-1:0] macro_wr_addr;

    // Pad the word to whole macros
    assign wr_data_pad   = PadWidth'(wr_data_i);
    assign wr_mask_pad   = PadWidth'(wr_mask_i);
    assign macro_rd_addr = rd_addr_i[MacroAddrWidth-1:0];
    assign macro_wr_addr = wr_addr_i[MacroAddrWidth-1:0];

    if (Banks == 1) begin : g_one_bank
      assign bank_rd_en  = rd_en_i;
      assign bank_wr_en  = wr_en_i;
      assign rd_data_pad = bank_rd_data[0];
    end else begin : g_banks
      logic [BankWidth-1:0] rd_bank;
      logic [BankWidth-1:0] wr_bank;
      logic [Banks-1:0] rd_bank_sel;
      logic [Banks-1:0] rd_bank_sel_q;

      assign rd_bank = rd_addr_i[AddrWidth-1:MacroAddrWidth];
      assign wr_bank = wr_addr_i[AddrWidth-1:MacroAddrWidth];

      // Decode the bank enables
      for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_en
        assign rd_bank_sel[bank] = rd_bank == BankWidth'(bank);
        assign bank_rd_en[bank]  = rd_en_i && rd_bank_sel[bank];
        assign bank_wr_en[bank]  = wr_en_i && (wr_bank == BankWidth'(bank));
      end

      // Remember the bank of the last read, decoded. The select fans out to
      // every data bit, so a decode behind the flops would sit on the read path.
      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_bank_sel_q <= rd_bank_sel;
        end
      end

      // Only the bank that was read drives the output, and every bank holds its
      // data while not read, so the selected word stays until the next read.
      always_comb begin
        rd_data_pad = '0;
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          rd_data_pad |= {PadWidth{rd_bank_sel_q[bank]}} & bank_rd_data[bank];
        end
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic [PadWidth-1:0] rd_data_row;

      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (bank_rd_en[bank]),
          .raddr_in (macro_rd_addr),
          .rdata_out(rd_data_row[column*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (bank_wr_en[bank]),
          .waddr_in (macro_wr_addr),
          .wdata_in (wr_data_pad[column*MacroWidth+:MacroWidth]),
          .wmask_in (wr_mask_pad[column*MacroWidth+:MacroWidth])
        );
      end

      assign bank_rd_data[bank] = rd_data_row;
    end

    assign rd_data_o = rd_data_pad[Width-1:0];

    if (PadWidth > Width) begin : g_pad_unused
      // The pad bits of the last column are written as zero and never used
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_pad = ^rd_data_pad[PadWidth-1:Width];
    end

  end else begin : g_flop

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    // Write each row under its own enable
    for (genvar row = 0; row < Depth; row++) begin : g_row
      logic row_wr_en;

      assign row_wr_en = wr_en_i && (wr_addr_i == AddrWidth'(row));

      always_ff @(posedge clk_i) begin
        if (row_wr_en) begin
          mem_q[row] <= (mem_q[row] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
        end
      end
    end

    // Read the row, old contents on a same-row write
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end

endmodule
