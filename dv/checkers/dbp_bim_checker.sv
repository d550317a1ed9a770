// Bimodal base predictor assertions

module dbp_bim_checker
  import dbp_pkg::*;
#(
    localparam int unsigned RowBits = BimCtrWidth * ChunkHalfwords
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     sweep_busy_i,
    input sweep_row_t               sweep_row_i,
    input update_t                  ftq_bim_u1_i,
    input logic                     ram_wr_en_i,
    input bim_row_t                 ram_wr_addr_i,
    input logic       [RowBits-1:0] ram_wr_data_i,
    input logic       [RowBits-1:0] ram_wr_mask_i
);

  // Counter after one step towards the outcome, saturating at both ends
  function automatic bim_ctr_t stepped(bim_ctr_t ctr, logic taken);
    int value;
    value = int'(ctr) + (taken ? 1 : -1);
    if (value < 0) begin
      value = 0;
    end
    if (value > (1 << BimCtrWidth) - 1) begin
      value = (1 << BimCtrWidth) - 1;
    end
    return bim_ctr_t'(value);
  endfunction

  // Offsets that train: committed conditionals but the slots with a tagged provider
  function automatic halfword_mask_t trained_mask(update_t update);
    halfword_mask_t mask;
    mask = update.cond_mask;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (update.meta.en.tage
          && update.meta.btb.slot[slot].valid && (update.meta.btb.slot[slot].kind == CfiCond)
          && (update.meta.btb.slot[slot].offset <= update.end_offset)
          && update.cond_mask[update.meta.btb.slot[slot].offset]
          && (update.meta.tage.slot[slot].provider != '0)) begin
        mask[update.meta.btb.slot[slot].offset] = 1'b0;
      end
    end
    return mask;
  endfunction

  logic in_reset;
  logic trained_u1;
  update_t update_u2_q;
  // Only the fields this table trains from are checked
  /* verilator lint_off UNUSEDSIGNAL */
  update_t update_u3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic trained_u3;
  bim_ctr_row_t write_ctr;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset = !rst_ni;

  // Follow each commit to its memory write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_u2_q <= '0;
      update_u3_q <= '0;
    end else begin
      update_u2_q <= ftq_bim_u1_i;
      update_u3_q <= update_u2_q;
    end
  end

  assign trained_u1 = ftq_bim_u1_i.valid && ftq_bim_u1_i.train
                   && (trained_mask(ftq_bim_u1_i) != '0);
  assign trained_u3 = update_u3_q.valid && update_u3_q.train && (trained_mask(update_u3_q) != '0);
  assign write_ctr  = ram_wr_data_i;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // The sweep writes the initial value to its row
  a_sweep_write :
  assert property (
    sweep_busy_i |->
      ram_wr_en_i
      && (ram_wr_addr_i == sweep_row_i)
      && (ram_wr_data_i == {ChunkHalfwords{BimCtrInit}})
      && (ram_wr_mask_i == '1))
  else $error("bimodal sweep write is wrong");

  // Every trained commit writes in u3 unless a sweep in u1, u2 or u3 drops it
  a_commit_written :
  assert property (
    ((trained_u1 && !sweep_busy_i) ##1 !sweep_busy_i ##1 !sweep_busy_i) |-> ram_wr_en_i)
  else $error("bimodal commit was not written");

  // A training write is the row of the commit two cycles earlier
  a_write_row :
  assert property ((ram_wr_en_i && !sweep_busy_i) |-> trained_u3 && (ram_wr_addr_i == bim_row(
      update_u3_q.meta.start_pc
  )))
  else $error("bimodal write at row %0d without a commit", ram_wr_addr_i);

  for (genvar o = 0; o < ChunkHalfwords; o++) begin : g_offset
    logic [BimCtrWidth-1:0] mask;
    logic taken;
    bim_ctr_t expect_ctr;

    assign mask = ram_wr_mask_i[o*BimCtrWidth+:BimCtrWidth];
    assign taken = update_u3_q.taken_cfi.valid && (update_u3_q.taken_cfi.offset == offset_t'(o));
    assign expect_ctr = stepped(update_u3_q.meta.bim.ctr[o], taken);

    // Only the committed conditional branches that train the base are written
    a_write_mask :
    assert property ((ram_wr_en_i && !sweep_busy_i) |->
                     (mask == {BimCtrWidth{trained_mask(update_u3_q)[o]}}))
    else $error("bimodal write mask wrong at offset %0d", o);

    // A written counter moved one step from the value read at prediction
    a_write_step :
    assert property ((ram_wr_en_i && !sweep_busy_i && (mask != '0)) |->
                     (write_ctr[o] == expect_ctr))
    else $error("bimodal counter at offset %0d did not step", o);
  end

  c_saturate_taken :
  cover property (ram_wr_en_i && !sweep_busy_i && (ram_wr_mask_i[1:0] != '0) &&
                  (write_ctr[0] == '1) && (update_u3_q.meta.bim.ctr[0] == '1));

  c_back_to_back :
  cover property (trained_u1 ##1 trained_u1);

  c_tage_disabled :
  cover property (trained_u1 && !ftq_bim_u1_i.meta.en.tage);

endmodule

bind dbp_bim dbp_bim_checker u_bim_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sweep_busy_i (sweep_busy_i),
    .sweep_row_i  (sweep_row_i),
    .ftq_bim_u1_i (ftq_bim_u1_i),
    .ram_wr_en_i  (ram_wr_en),
    .ram_wr_addr_i(ram_wr_addr),
    .ram_wr_data_i(ram_wr_data),
    .ram_wr_mask_i(ram_wr_mask)
);
