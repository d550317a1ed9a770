// Micro-BTB

module dbp_ubtb
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_busy_i,

    // Lookup from the PC register
    input  pc_t         pred_ubtb_s0_pc_i,
    output logic        ubtb_pred_s0_hit_o,
    output block_pred_t ubtb_pred_s0_pred_o,

    // Training with the final block
    input logic        pred_ubtb_s3_valid_i,
    input pc_t         pred_ubtb_s3_pc_i,
    input block_pred_t pred_ubtb_s3_pred_i
);

  localparam int unsigned PlruLevels = UbtbIdxWidth;
  localparam int unsigned PlruNodes = UbtbEntries - 1;
  localparam int unsigned BlockPredWidth = $bits(block_pred_t);

  typedef logic [UbtbEntries-1:0] entry_mask_t;
  typedef logic [UbtbIdxWidth-1:0] entry_idx_t;
  typedef logic [PlruNodes-1:0] plru_t;

  // Heap position of the tree node above an entry at a given depth
  function automatic int unsigned plru_node(int unsigned level, entry_idx_t entry);
    return (32'd1 << level) - 32'd1 + (32'(entry) >> (PlruLevels - level));
  endfunction

  entry_mask_t valid_q;
  entry_mask_t valid_d;
  logic valid_en;
  pc_t [UbtbEntries-1:0] start_pc_q;
  block_pred_t [UbtbEntries-1:0] pred_q;
  plru_t plru_q;
  plru_t plru_d;
  logic plru_en;

  entry_mask_t hit_s0;
  block_pred_t pred_s0;

  logic write_s3;
  entry_mask_t hit_s3;
  logic hit_any_s3;
  entry_mask_t victim_s3;
  entry_mask_t write_sel_s3;
  entry_mask_t write_en_s3;
  entry_idx_t write_idx_s3;

  // Match the PC register against every entry
  always_comb begin
    for (int unsigned entry = 0; entry < UbtbEntries; entry++) begin
      hit_s0[entry] = valid_q[entry] & (start_pc_q[entry] == pred_ubtb_s0_pc_i);
    end
  end

  // Select the hit entry
  always_comb begin
    pred_s0 = '0;
    for (int unsigned entry = 0; entry < UbtbEntries; entry++) begin
      pred_s0 = block_pred_t'(pred_s0 | ({BlockPredWidth{hit_s0[entry]}} & pred_q[entry]));
    end
  end

  assign ubtb_pred_s0_hit_o = |hit_s0;
  assign ubtb_pred_s0_pred_o = pred_s0;

  // Training is dropped while the table is swept
  assign write_s3 = pred_ubtb_s3_valid_i & ~sweep_busy_i;

  // Search again at write time
  always_comb begin
    for (int unsigned entry = 0; entry < UbtbEntries; entry++) begin
      hit_s3[entry] = valid_q[entry] & (start_pc_q[entry] == pred_ubtb_s3_pc_i);
    end
  end

  assign hit_any_s3 = |hit_s3;

  // Decode the pseudo-LRU victim
  always_comb begin
    for (int unsigned entry = 0; entry < UbtbEntries; entry++) begin
      victim_s3[entry] = 1'b1;
      for (int unsigned level = 0; level < PlruLevels; level++) begin
        if (plru_q[plru_node(level, entry_idx_t'(entry))] != entry[PlruLevels-1-level]) begin
          victim_s3[entry] = 1'b0;
        end
      end
    end
  end

  // Update the matching entry, else replace the victim
  assign write_sel_s3 = hit_any_s3 ? hit_s3 : victim_s3;
  assign write_en_s3  = write_s3 ? write_sel_s3 : '0;

  always_comb begin
    write_idx_s3 = '0;
    for (int unsigned entry = 0; entry < UbtbEntries; entry++) begin
      write_idx_s3 |= write_sel_s3[entry] ? entry_idx_t'(entry) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < UbtbEntries; entry++) begin
      if (write_en_s3[entry]) begin
        start_pc_q[entry] <= pred_ubtb_s3_pc_i;
        pred_q[entry]     <= pred_ubtb_s3_pred_i;
      end
    end
  end

  // Valid bits
  assign valid_en = sweep_busy_i | write_s3;
  assign valid_d  = sweep_busy_i ? '0 : valid_q | write_en_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (valid_en) begin
      valid_q <= valid_d;
    end
  end

  // Point the tree away from the written entry
  always_comb begin
    plru_d = plru_q;
    for (int unsigned level = 0; level < PlruLevels; level++) begin
      plru_d[plru_node(level, write_idx_s3)] = ~write_idx_s3[PlruLevels-1-level];
    end
    if (sweep_busy_i) begin
      plru_d = '0;
    end
  end

  assign plru_en = sweep_busy_i | write_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else if (plru_en) begin
      plru_q <= plru_d;
    end
  end

endmodule
