// ITP training pipeline

module dbp_itp_train
  import dbp_pkg::*;
#(
    parameter int unsigned Rows = ItpRows
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sweep_busy_i,
    input  update_t                    ftq_itp_u1_i,
    output logic       [ItpTables-1:0] train_ram_u3_wr_en_o,
    output itp_idx_t   [ItpTables-1:0] train_ram_u3_row_o,
    output itp_entry_t [ItpTables-1:0] train_ram_u3_entry_o,
    output logic                       itp_alloc_o,
    output logic                       itp_alloc_fail_o,
    output logic                       itp_useful_reset_o
);

  typedef logic [ItpTables-1:0] table_mask_t;
  typedef logic [ItpFailCtrWidth-1:0] fail_ctr_t;
  typedef logic [ItpLfsrWidth-1:0] lfsr_t;

  localparam itp_conf_t ConfMax = '1;
  localparam fail_ctr_t FailCtrLast = fail_ctr_t'((1 << ItpFailCtrWidth) - 2);
  localparam itp_prov_t ProviderLongest = itp_prov_t'(ItpTables);

  // Work of one commit that needs no flop-held state
  typedef struct packed {
    table_mask_t              provider;
    table_mask_t              longer;
    logic                     useful_set;
    logic                     alloc;
    pc_t                      target;
    pc_t                      provider_target;
    itp_conf_t                provider_conf;
    itp_idx_t [ItpTables-1:0] row;
    itp_tag_t [ItpTables-1:0] tag;
  } plan_t;

  // Memory writes of one commit
  typedef struct packed {
    table_mask_t                wr_en;
    itp_idx_t [ItpTables-1:0]   row;
    itp_entry_t [ItpTables-1:0] entry;
  } ram_write_t;

  function automatic logic indirect_kind(cfi_kind_e kind);
    return (kind == CfiIjump) || (kind == CfiIcall);
  endfunction

  function automatic table_mask_t lowest_set(table_mask_t mask);
    return mask & (~mask + table_mask_t'(1));
  endfunction

  // Next value of one useful bit under the u2 writes
  function automatic logic useful_next(logic current, logic clear, logic write, logic value);
    logic result;
    if (clear) begin
      result = 1'b0;
    end else if (write) begin
      result = value;
    end else begin
      result = current;
    end
    return result;
  endfunction

  // Useful bits, one per entry
  logic useful_q[ItpTables][Rows];

  fail_ctr_t fail_ctr_q;
  lfsr_t lfsr_q;

  logic [NumSlots-1:0] slot_indirect_u1;
  logic [NumSlots-1:0] slot_at_cfi_u1;
  logic slot_trains_u1;
  logic taken_indirect_u1;
  logic trains_u1;
  plan_t plan_u1;
  logic train_valid_u1;
  table_mask_t useful_u1;

  logic valid_u2_q;
  plan_t plan_u2_q;
  table_mask_t useful_u2_q;
  logic fire_u2;
  table_mask_t free_u2;
  table_mask_t first_u2;
  table_mask_t rest_u2;
  table_mask_t pick_u2;
  table_mask_t alloc_u2;
  logic fail_u2;
  logic step_u2;
  logic useful_reset_u2;
  logic useful_clear_u2;
  table_mask_t useful_wr_u2;
  table_mask_t useful_value_u2;
  logic fail_ctr_en;
  fail_ctr_t fail_ctr_u2;
  ram_write_t ram_write_u2;

  logic valid_u3_q;
  ram_write_t ram_write_u3_q;

  // Stage u1

  // Find the indirect slots and the slot at the taken CFI
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_indirect_u1[slot] = ftq_itp_u1_i.meta.btb.slot[slot].valid
                            && indirect_kind(ftq_itp_u1_i.meta.btb.slot[slot].kind);
      slot_at_cfi_u1[slot] = ftq_itp_u1_i.meta.btb.slot[slot].offset
                          == ftq_itp_u1_i.taken_cfi.offset;
    end
  end

  // Train when the block's first indirect slot is the taken CFI
  assign slot_trains_u1 = slot_indirect_u1[0] ? slot_at_cfi_u1[0]
                                              : slot_indirect_u1[1] && slot_at_cfi_u1[1];

  assign taken_indirect_u1 = indirect_kind(ftq_itp_u1_i.taken_cfi.kind);
  assign trains_u1 = ftq_itp_u1_i.taken_cfi.valid && taken_indirect_u1 && slot_trains_u1;

  // Plan the provider write, the useful bit and the allocation. Both target
  // compares are made here so that u2 only picks the table.
  always_comb begin
    itp_prov_t provider;
    itp_conf_t conf;
    pc_t       target;
    logic      provider_hit;
    logic      alt_hit;
    logic      predicted_hit;

    provider = ftq_itp_u1_i.meta.itp.provider;
    conf = ftq_itp_u1_i.meta.itp.provider_conf;
    target = ftq_itp_u1_i.taken_cfi.target;
    provider_hit = (ftq_itp_u1_i.meta.itp.provider_target == target);
    alt_hit = (ftq_itp_u1_i.meta.itp.alt_target == target);
    predicted_hit = ((provider != '0) && (conf != '0)) ? provider_hit : alt_hit;

    for (int unsigned t = 0; t < ItpTables; t++) begin
      plan_u1.provider[t] = (provider == itp_prov_t'(t + 1));
      plan_u1.longer[t]   = (provider <= itp_prov_t'(t));
      plan_u1.row[t]      = ftq_itp_u1_i.meta.itp.idx[t];
      plan_u1.tag[t]      = ftq_itp_u1_i.meta.itp.tag[t];
    end

    plan_u1.useful_set = (provider != '0) && provider_hit && !alt_hit;
    plan_u1.alloc = !predicted_hit && (provider != ProviderLongest);
    plan_u1.target = target;

    if (provider_hit) begin
      plan_u1.provider_target = ftq_itp_u1_i.meta.itp.provider_target;
      plan_u1.provider_conf   = (conf == ConfMax) ? conf : conf + itp_conf_t'(1);
    end else if (conf == '0) begin
      plan_u1.provider_target = target;
      plan_u1.provider_conf   = '0;
    end else begin
      plan_u1.provider_target = ftq_itp_u1_i.meta.itp.provider_target;
      plan_u1.provider_conf   = conf - itp_conf_t'(1);
    end
  end

  // A block with the ITP disabled leaves every ITP state alone
  assign train_valid_u1 = ftq_itp_u1_i.valid && ftq_itp_u1_i.train && ftq_itp_u1_i.meta.en.itp
                       && !sweep_busy_i && trains_u1
                       && ((ftq_itp_u1_i.meta.itp.provider != '0) || plan_u1.alloc);

  // Read the useful bits, taking what the commit in u2 writes this cycle
  always_comb begin
    for (int unsigned t = 0; t < ItpTables; t++) begin
      useful_u1[t] = useful_next(
        useful_q[t][plan_u1.row[t]],
        useful_clear_u2,
        (plan_u2_q.row[t] == plan_u1.row[t]) && useful_wr_u2[t],
        useful_value_u2[t]
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_u2_q <= 1'b0;
    end else begin
      valid_u2_q <= train_valid_u1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_u2_q   <= '0;
      useful_u2_q <= '0;
    end else if (train_valid_u1) begin
      plan_u2_q   <= plan_u1;
      useful_u2_q <= useful_u1;
    end
  end

  // Stage u2

  assign fire_u2  = valid_u2_q && !sweep_busy_i;

  // Pick among the longer tables whose useful bit is clear
  assign free_u2  = {ItpTables{plan_u2_q.alloc}} & plan_u2_q.longer & ~useful_u2_q;
  assign first_u2 = lowest_set(free_u2);
  assign rest_u2  = free_u2 & ~first_u2;
  assign pick_u2  = (lfsr_q[0] && (rest_u2 != '0)) ? lowest_set(rest_u2) : first_u2;

  assign alloc_u2 = pick_u2 & {ItpTables{fire_u2}};
  assign fail_u2  = fire_u2 && plan_u2_q.alloc && (free_u2 == '0);
  assign step_u2  = fire_u2 && plan_u2_q.alloc;

  // Set the provider's useful bit, or clear the longer tables' bits on a failure
  always_comb begin
    for (int unsigned t = 0; t < ItpTables; t++) begin
      useful_wr_u2[t] = fire_u2 && ((plan_u2_q.provider[t] && plan_u2_q.useful_set)
                                 || (plan_u2_q.longer[t] && fail_u2));
      useful_value_u2[t] = plan_u2_q.provider[t];
    end
  end

  // Count failed allocations, clearing every useful bit at the limit
  assign useful_reset_u2 = fail_u2 && (fail_ctr_q == FailCtrLast);
  assign fail_ctr_u2 = useful_reset_u2 ? '0 : fail_ctr_q + fail_ctr_t'(1);

  // A clear also drops this commit's own useful writes
  assign useful_clear_u2 = sweep_busy_i || useful_reset_u2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      useful_q <= '{default: '0};
    end else if (useful_clear_u2) begin
      useful_q <= '{default: '0};
    end else begin
      for (int unsigned t = 0; t < ItpTables; t++) begin
        if (useful_wr_u2[t]) begin
          useful_q[t][plan_u2_q.row[t]] <= useful_value_u2[t];
        end
      end
    end
  end

  // Write the failed-allocation counter, or zero during the sweep
  assign fail_ctr_en = sweep_busy_i || fail_u2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_ctr_q <= '0;
    end else if (fail_ctr_en) begin
      fail_ctr_q <= sweep_busy_i ? '0 : fail_ctr_u2;
    end
  end

  // Step the LFSR, which only reset seeds. A table flush keeps its value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= ItpLfsrSeed;
    end else if (step_u2) begin
      lfsr_q <= alloc_lfsr_step(lfsr_q);
    end
  end

  // Write the provider entry back, or the allocated one
  always_comb begin
    ram_write_u2.row = plan_u2_q.row;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      ram_write_u2.wr_en[t] = plan_u2_q.provider[t] || alloc_u2[t];
      ram_write_u2.entry[t].tag = plan_u2_q.tag[t];
      ram_write_u2.entry[t].valid = 1'b1;
      if (alloc_u2[t]) begin
        ram_write_u2.entry[t].target = plan_u2_q.target;
        ram_write_u2.entry[t].conf   = '0;
      end else begin
        ram_write_u2.entry[t].target = plan_u2_q.provider_target;
        ram_write_u2.entry[t].conf   = plan_u2_q.provider_conf;
      end
    end
  end

  assign itp_alloc_o = alloc_u2 != '0;
  assign itp_alloc_fail_o = fail_u2;
  assign itp_useful_reset_o = useful_reset_u2;

  // Stage u3

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_u3_q <= 1'b0;
    end else begin
      valid_u3_q <= fire_u2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write_u3_q <= '0;
    end else if (fire_u2) begin
      ram_write_u3_q <= ram_write_u2;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < ItpTables; t++) begin
      train_ram_u3_wr_en_o[t] = valid_u3_q && !sweep_busy_i && ram_write_u3_q.wr_en[t];
    end
  end

  assign train_ram_u3_row_o   = ram_write_u3_q.row;
  assign train_ram_u3_entry_o = ram_write_u3_q.entry;

  // Only the taken CFI, the slots as looked up and the ITP meta train the ITP
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_update;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_update = ^{
    ftq_itp_u1_i.idx,
    ftq_itp_u1_i.cond_mask,
    ftq_itp_u1_i.end_offset,
    ftq_itp_u1_i.taken_cfi.rvc,
    ftq_itp_u1_i.meta.start_pc,
    ftq_itp_u1_i.meta.en.ubtb,
    ftq_itp_u1_i.meta.en.tage,
    ftq_itp_u1_i.meta.en.loop,
    ftq_itp_u1_i.meta.en.ras,
    ftq_itp_u1_i.meta.btb.slot[0].rvc,
    ftq_itp_u1_i.meta.btb.slot[0].target,
    ftq_itp_u1_i.meta.btb.slot[0].way,
    ftq_itp_u1_i.meta.btb.slot[1].rvc,
    ftq_itp_u1_i.meta.btb.slot[1].target,
    ftq_itp_u1_i.meta.btb.slot[1].way,
    ftq_itp_u1_i.meta.bim,
    ftq_itp_u1_i.meta.tage,
    ftq_itp_u1_i.meta.loop,
    ftq_itp_u1_i.meta.itp.alt
  };

endmodule
