// Indirect target predictor

module dbp_itp
  import dbp_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       sweep_busy_i,
    input  sweep_row_t sweep_row_i,
    input  logic       pred_itp_s0_read_i,
    input  pc_t        pred_itp_s0_pc_i,
    input  itp_folds_t hist_itp_s0_folds_i,
    input  path_t      hist_itp_s0_path_i,
    output itp_s2_t    itp_pred_s2_o,
    input  update_t    ftq_itp_u1_i,
    output logic       itp_alloc_o,
    output logic       itp_alloc_fail_o,
    output logic       itp_useful_reset_o
);

  localparam int unsigned PathHalf = PathWidth / 2;
  localparam int unsigned TagLsb = 18;
  localparam int unsigned ConfLsb = 1;
  localparam int unsigned TargetLsb = ConfLsb + ItpConfWidth;

  typedef logic [ItpTables-1:0] table_mask_t;

  function automatic itp_prov_t table_number(table_mask_t onehot);
    itp_prov_t number;
    number = '0;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      if (onehot[t]) begin
        number |= itp_prov_t'(t + 1);
      end
    end
    return number;
  endfunction

  function automatic pc_t target_select(table_mask_t onehot, pc_t [ItpTables-1:0] target);
    pc_t selected;
    selected = '0;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      selected |= target[t] & {PcWidth{onehot[t]}};
    end
    return selected;
  endfunction

  function automatic itp_conf_t conf_select(table_mask_t onehot, itp_conf_t [ItpTables-1:0] conf);
    itp_conf_t selected;
    selected = '0;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      selected |= conf[t] & {ItpConfWidth{onehot[t]}};
    end
    return selected;
  endfunction

  logic lookup_en;
  logic lookup_en_s1_q;
  itp_idx_t [ItpTables-1:0] idx_s0;
  itp_tag_t [ItpTables-1:0] tag_s0;
  itp_idx_t [ItpTables-1:0] idx_s1_q;
  itp_tag_t [ItpTables-1:0] tag_s1_q;

  table_mask_t hit_s1;
  table_mask_t conf_set_s1;
  itp_conf_t [ItpTables-1:0] conf_s1;
  pc_t [ItpTables-1:0] target_s1;
  table_mask_t provider_s1;
  table_mask_t alt_s1;
  table_mask_t chosen_s1;
  itp_s2_t pred_s1;
  itp_s2_t pred_s2_q;

  logic [ItpTables-1:0] ram_u3_wr_en;
  itp_idx_t [ItpTables-1:0] ram_u3_row;
  itp_entry_t [ItpTables-1:0] ram_u3_entry;

  // Read the tables for the s0 block. The enable carries no restart or
  // override of this cycle, which stay off the memory enable pins.
  assign lookup_en = pred_itp_s0_read_i;

  for (genvar t = 0; t < ItpTables; t++) begin : g_table
    localparam int unsigned TagWidth = itp_tag_width(t);
    localparam int unsigned TagFieldLsb = TargetLsb + PcWidth;
    localparam int unsigned EntryWidth = TagFieldLsb + TagWidth;

    path_t path_masked;
    path_t path_swapped;
    logic [TagWidth-1:0] tag_s0_bits;
    logic [EntryWidth-1:0] ram_rd_data;
    logic [TagWidth-1:0] entry_tag;
    logic entry_valid;
    logic ram_wr_en;
    itp_idx_t ram_wr_addr;
    logic [EntryWidth-1:0] ram_wr_data;

    // Mask the path history to the table's length
    assign path_masked = itp_path_mask(t, hist_itp_s0_path_i);
    assign path_swapped = {path_masked[PathHalf-1:0], path_masked[PathWidth-1:PathHalf]};

    // Hash the start PC with the folded and path histories
    assign idx_s0[t] = pred_itp_s0_pc_i[ItpIdxWidth-1:0]
                     ^ pred_itp_s0_pc_i[ItpIdxWidth+:ItpIdxWidth]
                     ^ hist_itp_s0_folds_i[t].idx
                     ^ path_masked[PathHalf-1:0]
                     ^ path_masked[PathWidth-1:PathHalf];

    assign tag_s0_bits = pred_itp_s0_pc_i[TagLsb+:TagWidth]
                       ^ hist_itp_s0_folds_i[t].tag[TagWidth-1:0]
                       ^ {hist_itp_s0_folds_i[t].tag_short[TagWidth-2:0], 1'b0}
                       ^ path_swapped[TagWidth-1:0];

    assign tag_s0[t] = itp_tag_t'(tag_s0_bits);

    dbp_ram_1r1w #(
        .Depth(ItpRows),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (lookup_en),
        .rd_addr_i(idx_s0[t]),
        .rd_data_o(ram_rd_data),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data),
        .wr_mask_i('1)
    );

    // Split the entry and compare its tag. The sweep clears the valid bit, so
    // an entry that training never wrote cannot hit.
    assign entry_tag = ram_rd_data[TagFieldLsb+:TagWidth];
    assign target_s1[t] = ram_rd_data[TargetLsb+:PcWidth];
    assign conf_s1[t] = ram_rd_data[ConfLsb+:ItpConfWidth];
    assign entry_valid = ram_rd_data[0];
    assign hit_s1[t] = entry_valid && (entry_tag == tag_s1_q[t][TagWidth-1:0]);
    assign conf_set_s1[t] = |conf_s1[t];

    // Clear every row during the sweep, else take the u3 write
    always_comb begin
      if (sweep_busy_i) begin
        ram_wr_en   = 1'b1;
        ram_wr_addr = sweep_row_i[ItpIdxWidth-1:0];
        ram_wr_data = '0;
      end else begin
        ram_wr_en = ram_u3_wr_en[t];
        ram_wr_addr = ram_u3_row[t];
        ram_wr_data = {
          ram_u3_entry[t].tag[TagWidth-1:0],
          ram_u3_entry[t].target,
          ram_u3_entry[t].conf,
          ram_u3_entry[t].valid
        };
      end
    end

    // Folds and tags above the table's tag width are zero
    if (TagWidth < ItpTagMax) begin : g_narrow
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_wide;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_wide = ^{
        hist_itp_s0_folds_i[t].tag[ItpTagMax-1:TagWidth],
        hist_itp_s0_folds_i[t].tag_short[ItpTagMax-2:TagWidth-1],
        path_swapped[PathWidth-1:TagWidth],
        ram_u3_entry[t].tag[ItpTagMax-1:TagWidth]
      };
    end else begin : g_widest
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_wide;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_wide = ^path_swapped[PathWidth-1:TagWidth];
    end
  end

  // Carry the indices and tags to s1
  always_ff @(posedge clk_i) begin
    if (lookup_en) begin
      idx_s1_q <= idx_s0;
      tag_s1_q <= tag_s0;
    end
  end

  // Load s2 for a block that was read in s0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_en_s1_q <= 1'b0;
    end else begin
      lookup_en_s1_q <= lookup_en;
    end
  end

  // Decode provider, alternate and the table whose target is used, each
  // straight from the hits, so no choice waits on another. The alternate's
  // target is used only when the single longer hit has zero confidence.
  always_comb begin
    for (int t = 0; t < ItpTables; t++) begin
      logic longer_clear;
      table_mask_t sole_longer;
      longer_clear = 1'b1;
      sole_longer  = '0;
      for (int longer = t + 1; longer < ItpTables; longer++) begin
        longer_clear &= !hit_s1[longer];
        sole_longer[longer] = hit_s1[longer];
        for (int other = t + 1; other < ItpTables; other++) begin
          if (other != longer) begin
            sole_longer[longer] &= !hit_s1[other];
          end
        end
      end
      provider_s1[t] = hit_s1[t] && longer_clear;
      alt_s1[t] = hit_s1[t] && |sole_longer;
      chosen_s1[t] = (provider_s1[t] && conf_set_s1[t])
                   || (hit_s1[t] && |(sole_longer & ~conf_set_s1));
    end
  end

  // Form the target and the meta
  always_comb begin
    pred_s1 = '0;
    pred_s1.hit = |chosen_s1;
    pred_s1.target = target_select(chosen_s1, target_s1);
    pred_s1.meta.idx = idx_s1_q;
    pred_s1.meta.tag = tag_s1_q;
    pred_s1.meta.provider = table_number(provider_s1);
    pred_s1.meta.alt = table_number(alt_s1);
    pred_s1.meta.provider_conf = conf_select(provider_s1, conf_s1);
    pred_s1.meta.provider_target = target_select(provider_s1, target_s1);
    pred_s1.meta.alt_target = target_select(alt_s1, target_s1);
  end

  // Register the target and meta into s2
  always_ff @(posedge clk_i) begin
    if (lookup_en_s1_q) begin
      pred_s2_q <= pred_s1;
    end
  end

  assign itp_pred_s2_o = pred_s2_q;

  // Training pipeline
  dbp_itp_train u_train (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sweep_busy_i        (sweep_busy_i),
      .ftq_itp_u1_i        (ftq_itp_u1_i),
      .train_ram_u3_wr_en_o(ram_u3_wr_en),
      .train_ram_u3_row_o  (ram_u3_row),
      .train_ram_u3_entry_o(ram_u3_entry),
      .itp_alloc_o         (itp_alloc_o),
      .itp_alloc_fail_o    (itp_alloc_fail_o),
      .itp_useful_reset_o  (itp_useful_reset_o)
  );

  // The hashes take only part of the PC, and the sweep runs over more rows
  // than a table holds
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_bits = ^{
    pred_itp_s0_pc_i[PcWidth-1:TagLsb+ItpTagMax],
    pred_itp_s0_pc_i[TagLsb-1:2*ItpIdxWidth],
    sweep_row_i[SweepRowWidth-1:ItpIdxWidth]
  };

endmodule
