// Bimodal base predictor

module dbp_bim
  import dbp_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         sweep_busy_i,
    input  sweep_row_t   sweep_row_i,
    input  logic         pred_bim_s0_read_i,
    input  pc_t          pred_bim_s0_pc_i,
    output bim_ctr_row_t bim_pred_s1_o,
    input  update_t      ftq_bim_u1_i
);

  localparam int unsigned RowBits = BimCtrWidth * ChunkHalfwords;
  localparam bim_ctr_t CtrMax = '1;
  localparam bim_ctr_t CtrMin = '0;

  typedef logic [RowBits-1:0] row_bits_t;

  // Counter row write of one commit
  typedef struct packed {
    bim_row_t     row;
    bim_ctr_row_t ctr;
    row_bits_t    mask;
  } row_write_t;

  // Move a counter one step towards the outcome
  function automatic bim_ctr_t ctr_step(bim_ctr_t ctr, logic taken);
    bim_ctr_t result;
    if (taken) begin
      result = (ctr == CtrMax) ? ctr : ctr + bim_ctr_t'(1);
    end else begin
      result = (ctr == CtrMin) ? ctr : ctr - bim_ctr_t'(1);
    end
    return result;
  endfunction

  logic lookup_en;
  bim_row_t lookup_row_s0;

  logic [NumSlots-1:0] slot_tagged_u1;
  halfword_mask_t train_mask_u1;
  logic train_valid_u1;
  row_write_t write_u1;
  logic write_valid_u2;
  row_write_t write_u2_q;
  logic write_valid_u3;
  row_write_t write_u3_q;
  logic write_fire_u3;

  logic ram_wr_en;
  bim_row_t ram_wr_addr;
  row_bits_t ram_wr_data;
  row_bits_t ram_wr_mask;

  // Read the row of the s0 block. The enable carries no restart or override
  // of this cycle, which stay off the memory enable pins.
  assign lookup_en     = pred_bim_s0_read_i;
  assign lookup_row_s0 = bim_row(pred_bim_s0_pc_i);

  dbp_ram_1r1w #(
      .Depth(BimRows),
      .Width(RowBits)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (lookup_en),
      .rd_addr_i(lookup_row_s0),
      .rd_data_o(bim_pred_s1_o),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .wr_mask_i(ram_wr_mask)
  );

  // Leave out the slots whose TAGE provider is a tagged table, which train
  // that table instead. A block with TAGE disabled has no such slot.
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_tagged_u1[slot] = ftq_bim_u1_i.meta.en.tage
                          && ftq_bim_u1_i.meta.btb.slot[slot].valid
                          && (ftq_bim_u1_i.meta.btb.slot[slot].kind == CfiCond)
                          && (ftq_bim_u1_i.meta.btb.slot[slot].offset <= ftq_bim_u1_i.end_offset)
                          && ftq_bim_u1_i.cond_mask[ftq_bim_u1_i.meta.btb.slot[slot].offset]
                          && (ftq_bim_u1_i.meta.tage.slot[slot].provider != '0);
    end
  end

  // Take no offset from a commit with training off
  always_comb begin
    train_mask_u1 = ftq_bim_u1_i.train ? ftq_bim_u1_i.cond_mask : '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_tagged_u1[slot]) begin
        train_mask_u1[ftq_bim_u1_i.meta.btb.slot[slot].offset] = 1'b0;
      end
    end
  end

  // Step the counters read at prediction at the committed branches
  assign train_valid_u1 = ftq_bim_u1_i.valid && (|train_mask_u1) && !sweep_busy_i;

  always_comb begin
    write_u1.row = bim_row(ftq_bim_u1_i.meta.start_pc);
    for (int o = 0; o < ChunkHalfwords; o++) begin
      logic taken;
      taken = ftq_bim_u1_i.taken_cfi.valid && (ftq_bim_u1_i.taken_cfi.offset == offset_t'(o));
      write_u1.ctr[o] = ctr_step(ftq_bim_u1_i.meta.bim.ctr[o], taken);
      write_u1.mask[o*BimCtrWidth+:BimCtrWidth] = {BimCtrWidth{train_mask_u1[o]}};
    end
  end

  // Hold the write through u2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_u2 <= 1'b0;
    end else begin
      write_valid_u2 <= train_valid_u1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_u2_q <= '0;
    end else if (train_valid_u1) begin
      write_u2_q <= write_u1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_u3 <= 1'b0;
    end else begin
      write_valid_u3 <= write_valid_u2 && !sweep_busy_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_u3_q <= '0;
    end else if (write_valid_u2) begin
      write_u3_q <= write_u2_q;
    end
  end

  // Write in u3, or the initial value at the sweep row
  assign write_fire_u3 = write_valid_u3 && !sweep_busy_i;

  always_comb begin
    if (sweep_busy_i) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = sweep_row_i;
      ram_wr_data = {ChunkHalfwords{BimCtrInit}};
      ram_wr_mask = '1;
    end else begin
      ram_wr_en   = write_fire_u3;
      ram_wr_addr = write_u3_q.row;
      ram_wr_data = write_u3_q.ctr;
      ram_wr_mask = write_u3_q.mask;
    end
  end

  // Only the branch fields, the slots and the providers train this table
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_update;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_update = ^{
    ftq_bim_u1_i.idx,
    ftq_bim_u1_i.meta.en.ubtb,
    ftq_bim_u1_i.meta.en.loop,
    ftq_bim_u1_i.meta.en.ras,
    ftq_bim_u1_i.taken_cfi.kind,
    ftq_bim_u1_i.taken_cfi.rvc,
    ftq_bim_u1_i.taken_cfi.target,
    ftq_bim_u1_i.meta.btb,
    ftq_bim_u1_i.meta.tage,
    ftq_bim_u1_i.meta.loop
  };

endmodule
