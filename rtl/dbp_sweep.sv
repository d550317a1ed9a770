// Table initialization sweep

module dbp_sweep
  import dbp_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  output logic       sweep_busy_o,
  output sweep_row_t sweep_row_o
);

  logic busy_q;
  sweep_row_t row_q;
  logic row_en;
  logic last_row;

  assign last_row = (row_q == sweep_row_t'(SweepRows - 1));
  assign row_en   = busy_q;

  // Walk every row once after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (row_en) begin
      row_q <= row_q + sweep_row_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
    end else if (busy_q && last_row) begin
      busy_q <= 1'b0;
    end
  end

  assign sweep_busy_o = busy_q;
  assign sweep_row_o  = row_q;

endmodule
