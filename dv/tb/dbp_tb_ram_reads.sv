// RAM read log

module dbp_tb_ram_reads #(
    parameter  int unsigned Depth     = 512,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input logic                 clk_i,
    input logic                 rd_en_i,
    input logic [AddrWidth-1:0] rd_addr_i
);

  int    log_file = 0;
  string log_path;

  // Open the log named by +ram_read_log and list this memory
  initial begin
    if ($value$plusargs("ram_read_log=%s", log_path)) begin
      // Every memory appends to the same file, one flushed line at a time
      log_file = $fopen(log_path, "a");
      $fwrite(log_file, "memory %m %0d %0d\n", Depth, Width);
      $fflush(log_file);
    end
  end

  // Log each read with the time of the edge that takes it, in picoseconds
  always @(posedge clk_i) begin
    if (log_file != 0 && rd_en_i) begin
      $fwrite(log_file, "read %0d %m %0d\n", longint'($realtime * 1000.0), rd_addr_i);
      $fflush(log_file);
    end
  end

endmodule

bind dbp_ram_1r1w dbp_tb_ram_reads #(
    .Depth(Depth),
    .Width(Width)
) u_tb_ram_reads (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_addr_i)
);
