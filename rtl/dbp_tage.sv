// TAGE direction predictor

module dbp_tage
  import dbp_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sweep_busy_i,
    input  sweep_row_t                 sweep_row_i,
    input  logic                       pred_tage_s0_read_i,
    input  pc_t                        pred_tage_s0_pc_i,
    input  folds_t                     hist_tage_s0_folds_i,
    input  logic        [NumSlots-1:0] pred_tage_s1_bim_taken_i,
    output tage_s2_t                   tage_pred_s2_o,
    input  update_t                    ftq_tage_u1_i,
    output slot_count_t                tage_alloc_o,
    output slot_count_t                tage_alloc_fail_o,
    output logic                       tage_useful_reset_o
);

  localparam int unsigned IdxHighLsb = TageIdxWidth;
  localparam int unsigned TagLsb = 2 * TageIdxWidth;
  localparam tage_ctr_t CtrWeakTaken = '0;
  localparam tage_ctr_t CtrWeakNotTaken = '1;

  typedef logic [TageTables-1:0] table_mask_t;
  typedef logic [TageAltCtrWidth-1:0] alt_ctr_t;

  // Per-table lookup state of one slot
  typedef struct packed {
    table_mask_t hit;
    table_mask_t taken;
    table_mask_t weak_ctr;
    tage_ctr_t [TageTables-1:0] ctr;
  } slot_lookup_t;

  function automatic logic ctr_weak(tage_ctr_t ctr);
    return (ctr == CtrWeakTaken) || (ctr == CtrWeakNotTaken);
  endfunction

  function automatic tage_prov_t table_number(table_mask_t onehot);
    tage_prov_t number;
    number = '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      if (onehot[t]) begin
        number |= tage_prov_t'(t + 1);
      end
    end
    return number;
  endfunction

  function automatic tage_ctr_t ctr_select(table_mask_t onehot, tage_ctr_t [TageTables-1:0] ctr);
    tage_ctr_t selected;
    selected = '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      selected |= ctr[t] & {TageCtrWidth{onehot[t]}};
    end
    return selected;
  endfunction

  logic lookup_en;
  logic lookup_en_s1_q;
  tage_idx_t [TageTables-1:0] idx_s0;
  tage_tag_t [TageTables-1:0] tag_s0;
  tage_idx_t [TageTables-1:0] idx_s1_q;
  tage_tag_t [TageTables-1:0] tag_s1_q;

  slot_lookup_t [NumSlots-1:0] lookup_s1;
  table_mask_t [NumSlots-1:0] provider_s1;
  table_mask_t [NumSlots-1:0] alt_s1;
  logic alt_preferred_s1;
  tage_s2_t pred_s1;
  tage_s2_t pred_s2_q;

  alt_ctr_t alt_use_ctr;
  logic [TageTables-1:0] ram_u3_wr_en;
  tage_idx_t [TageTables-1:0] ram_u3_row;
  tage_tag_t [TageTables-1:0] ram_u3_tag;
  logic [TageTables-1:0][NumSlots-1:0] ram_u3_slot_en;
  tage_ctr_t [TageTables-1:0][NumSlots-1:0] ram_u3_ctr;

  // Read the tables for the s0 block. The enable carries no restart or
  // override of this cycle, which stay off the memory enable pins.
  assign lookup_en = pred_tage_s0_read_i;

  for (genvar t = 0; t < TageTables; t++) begin : g_table
    localparam int unsigned TagWidth = tage_tag_width(t);
    localparam int unsigned EntryWidth = TagWidth + TageCtrWidth;
    localparam int unsigned RowWidth = NumSlots * EntryWidth;
    localparam logic [EntryWidth-1:0] EntryInit = {{TagWidth{1'b0}}, TageCtrInit};

    logic [TagWidth-1:0] tag_s0_bits;
    logic [RowWidth-1:0] ram_rd_data;
    logic ram_wr_en;
    tage_idx_t ram_wr_addr;
    logic [RowWidth-1:0] ram_wr_data;
    logic [RowWidth-1:0] ram_wr_mask;

    // Hash the start PC with the folded history
    assign idx_s0[t] = pred_tage_s0_pc_i[TageIdxWidth-1:0]
                     ^ pred_tage_s0_pc_i[IdxHighLsb+:TageIdxWidth]
                     ^ hist_tage_s0_folds_i[t].idx;

    assign tag_s0_bits = pred_tage_s0_pc_i[TagLsb+:TagWidth]
                       ^ hist_tage_s0_folds_i[t].tag[TagWidth-1:0]
                       ^ {hist_tage_s0_folds_i[t].tag_short[TagWidth-2:0], 1'b0};

    assign tag_s0[t] = tage_tag_t'(tag_s0_bits);

    dbp_ram_1r1w #(
        .Depth(TageRows),
        .Width(RowWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (lookup_en),
        .rd_addr_i(idx_s0[t]),
        .rd_data_o(ram_rd_data),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data),
        .wr_mask_i(ram_wr_mask)
    );

    // Compare the tags of both slot entries
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      logic [TagWidth-1:0] entry_tag;
      tage_ctr_t entry_ctr;

      assign entry_tag = ram_rd_data[slot*EntryWidth+TageCtrWidth+:TagWidth];
      assign entry_ctr = ram_rd_data[slot*EntryWidth+:TageCtrWidth];

      assign lookup_s1[slot].hit[t] = (entry_tag == tag_s1_q[t][TagWidth-1:0]);
      assign lookup_s1[slot].taken[t] = !entry_ctr[TageCtrWidth-1];
      assign lookup_s1[slot].weak_ctr[t] = ctr_weak(entry_ctr);
      assign lookup_s1[slot].ctr[t] = entry_ctr;
    end

    // Write the initial entries during the sweep, else the u3 merge
    always_comb begin
      if (sweep_busy_i) begin
        ram_wr_en   = 1'b1;
        ram_wr_addr = tage_idx_t'(sweep_row_i);
        ram_wr_data = {NumSlots{EntryInit}};
        ram_wr_mask = '1;
      end else begin
        ram_wr_en   = ram_u3_wr_en[t];
        ram_wr_addr = ram_u3_row[t];
        for (int unsigned slot = 0; slot < NumSlots; slot++) begin
          ram_wr_data[slot*EntryWidth+:EntryWidth] = {
            ram_u3_tag[t][TagWidth-1:0], ram_u3_ctr[t][slot]
          };
          ram_wr_mask[slot*EntryWidth+:EntryWidth] = {EntryWidth{ram_u3_slot_en[t][slot]}};
        end
      end
    end

    // Folds and tags above the table's tag width are zero
    if (TagWidth < TageTagMax) begin : g_narrow
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_wide;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_wide = ^{
        hist_tage_s0_folds_i[t].tag[TageTagMax-1:TagWidth],
        hist_tage_s0_folds_i[t].tag_short[TageTagMax-2:TagWidth-1],
        ram_u3_tag[t][TageTagMax-1:TagWidth]
      };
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

  // Pick provider and alternate, longest history first
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      logic found_provider;
      logic found_alt;
      found_provider = 1'b0;
      found_alt = 1'b0;
      provider_s1[slot] = '0;
      alt_s1[slot] = '0;
      for (int t = TageTables - 1; t >= 0; t--) begin
        provider_s1[slot][t] = lookup_s1[slot].hit[t] && !found_provider;
        alt_s1[slot][t] = lookup_s1[slot].hit[t] && found_provider && !found_alt;
        found_alt = found_alt || (lookup_s1[slot].hit[t] && found_provider);
        found_provider = found_provider || lookup_s1[slot].hit[t];
      end
    end
  end

  // The alternate wins on a newly allocated provider at 8 and above
  assign alt_preferred_s1 = alt_use_ctr[TageAltCtrWidth-1];

  // Form each slot's direction, T0 last because the bimodal pick arrives late
  always_comb begin
    pred_s1 = '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      pred_s1.meta.row[t].idx = idx_s1_q[t];
      pred_s1.meta.row[t].tag = tag_s1_q[t];
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      logic provider_tagged;
      logic alt_tagged;
      logic provider_ctr_taken;
      logic alt_ctr_taken;
      logic use_alt;
      logic bim_taken;

      provider_tagged = |provider_s1[slot];
      alt_tagged = |alt_s1[slot];
      provider_ctr_taken = |(provider_s1[slot] & lookup_s1[slot].taken);
      alt_ctr_taken = |(alt_s1[slot] & lookup_s1[slot].taken);
      use_alt = |(provider_s1[slot] & lookup_s1[slot].weak_ctr) && alt_preferred_s1;
      bim_taken = pred_tage_s1_bim_taken_i[slot];

      pred_s1.meta.slot[slot].provider = table_number(provider_s1[slot]);
      pred_s1.meta.slot[slot].alt = table_number(alt_s1[slot]);
      pred_s1.meta.slot[slot].provider_ctr = ctr_select(provider_s1[slot], lookup_s1[slot].ctr);
      pred_s1.meta.slot[slot].provider_taken = provider_tagged ? provider_ctr_taken : bim_taken;
      pred_s1.meta.slot[slot].alt_taken = alt_tagged ? alt_ctr_taken : bim_taken;

      if (use_alt) begin
        pred_s1.taken[slot] = alt_tagged ? alt_ctr_taken : bim_taken;
      end else begin
        pred_s1.taken[slot] = provider_tagged ? provider_ctr_taken : bim_taken;
      end
      pred_s1.meta.slot[slot].tage_taken = pred_s1.taken[slot];
    end
  end

  // Register the directions and meta into s2
  always_ff @(posedge clk_i) begin
    if (lookup_en_s1_q) begin
      pred_s2_q <= pred_s1;
    end
  end

  assign tage_pred_s2_o = pred_s2_q;

  // Training pipeline
  dbp_tage_train u_train (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sweep_busy_i          (sweep_busy_i),
      .ftq_tage_u1_i         (ftq_tage_u1_i),
      .train_lookup_alt_use_o(alt_use_ctr),
      .train_ram_u3_wr_en_o  (ram_u3_wr_en),
      .train_ram_u3_row_o    (ram_u3_row),
      .train_ram_u3_tag_o    (ram_u3_tag),
      .train_ram_u3_slot_en_o(ram_u3_slot_en),
      .train_ram_u3_ctr_o    (ram_u3_ctr),
      .tage_alloc_o          (tage_alloc_o),
      .tage_alloc_fail_o     (tage_alloc_fail_o),
      .tage_useful_reset_o   (tage_useful_reset_o)
  );

  // The tag hash takes PC bits up to the widest tag only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_pc;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_pc = ^pred_tage_s0_pc_i[PcWidth-1:TagLsb+TageTagMax];

endmodule
