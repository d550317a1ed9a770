// Table initialization sweep

module dbp_sweep
  import dbp_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       reg_sweep_flush_i,
    output logic       sweep_busy_o,
    output logic       sweep_init_o,
    output sweep_row_t sweep_row_o
);

  logic busy_q;
  logic busy_d;
  logic busy_en;
  logic init_q;
  logic init_en;
  sweep_row_t row_q;
  logic row_en;
  logic last_row;
  logic flush_start;

  assign last_row = (row_q == sweep_row_t'(SweepRows - 1));

  // Start a flush sweep only from idle, a pulse while busy is dropped
  assign flush_start = reg_sweep_flush_i & ~busy_q;

  // Walk every row once. The row wraps back to zero at the end of each
  // sweep, so a flush sweep starts from row zero without a load.
  assign row_en = busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (row_en) begin
      row_q <= row_q + sweep_row_t'(1);
    end
  end

  // Busy from reset or a flush until the last row
  assign busy_en = flush_start | (busy_q & last_row);
  assign busy_d  = flush_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
    end else if (busy_en) begin
      busy_q <= busy_d;
    end
  end

  // Mark the sweep that follows reset
  assign init_en = init_q & last_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
    end else if (init_en) begin
      init_q <= 1'b0;
    end
  end

  assign sweep_busy_o = busy_q;
  assign sweep_init_o = init_q;
  assign sweep_row_o  = row_q;

endmodule
