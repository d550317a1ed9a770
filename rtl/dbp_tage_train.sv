// TAGE training pipeline

module dbp_tage_train
  import dbp_pkg::*;
#(
    parameter int unsigned Rows = TageRows
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            sweep_busy_i,
    input  update_t                                         ftq_tage_u1_i,
    output logic        [TageAltCtrWidth-1:0]               train_lookup_alt_use_o,
    output logic        [     TageTables-1:0]               train_ram_u3_wr_en_o,
    output tage_idx_t   [     TageTables-1:0]               train_ram_u3_row_o,
    output tage_tag_t   [     TageTables-1:0]               train_ram_u3_tag_o,
    output logic        [     TageTables-1:0][NumSlots-1:0] train_ram_u3_slot_en_o,
    output tage_ctr_t   [     TageTables-1:0][NumSlots-1:0] train_ram_u3_ctr_o,
    output slot_count_t                                     tage_alloc_o,
    output slot_count_t                                     tage_alloc_fail_o,
    output logic                                            tage_useful_reset_o
);

  typedef logic [TageTables-1:0] table_mask_t;
  typedef logic [TageUsefulWidth-1:0] useful_t;
  typedef logic [TageAltCtrWidth-1:0] alt_ctr_t;
  typedef logic [TageFailCtrWidth-1:0] fail_ctr_t;
  typedef logic [TageLfsrWidth-1:0] lfsr_t;

  localparam tage_ctr_t CtrMax = {1'b0, {(TageCtrWidth - 1) {1'b1}}};
  localparam tage_ctr_t CtrMin = {1'b1, {(TageCtrWidth - 1) {1'b0}}};
  localparam tage_ctr_t CtrWeakTaken = '0;
  localparam tage_ctr_t CtrWeakNotTaken = '1;
  localparam useful_t UsefulMax = '1;
  localparam alt_ctr_t AltUseMax = '1;
  localparam fail_ctr_t FailCtrLast = fail_ctr_t'((1 << TageFailCtrWidth) - 2);
  localparam tage_prov_t ProviderLongest = tage_prov_t'(TageTables);

  // Work of one slot that needs no flop-held state
  typedef struct packed {
    logic        train;
    logic        taken;
    table_mask_t provider;
    table_mask_t longer;
    logic        ctr_en;
    tage_ctr_t   ctr;
    logic        useful_en;
    logic        useful_up;
    logic        alt_use_en;
    logic        alt_use_up;
    logic        alloc;
  } slot_plan_t;

  typedef struct packed {
    slot_plan_t [NumSlots-1:0]  slot;
    tage_idx_t [TageTables-1:0] row;
    tage_tag_t [TageTables-1:0] tag;
  } plan_t;

  // Useful-counter writes and allocation of one slot
  typedef struct packed {
    table_mask_t              useful_wr;
    useful_t [TageTables-1:0] useful;
    table_mask_t              alloc;
    logic                     fail;
  } slot_result_t;

  // Memory writes of one commit
  typedef struct packed {
    logic [TageTables-1:0][NumSlots-1:0]      slot_en;
    tage_ctr_t [TageTables-1:0][NumSlots-1:0] ctr;
    tage_idx_t [TageTables-1:0]               row;
    tage_tag_t [TageTables-1:0]               tag;
  } ram_write_t;

  function automatic tage_ctr_t ctr_step(tage_ctr_t ctr, logic taken);
    tage_ctr_t result;
    if (taken) begin
      result = (ctr == CtrMax) ? ctr : ctr + tage_ctr_t'(1);
    end else begin
      result = (ctr == CtrMin) ? ctr : ctr - tage_ctr_t'(1);
    end
    return result;
  endfunction

  function automatic logic ctr_weak(tage_ctr_t ctr);
    return (ctr == CtrWeakTaken) || (ctr == CtrWeakNotTaken);
  endfunction

  function automatic useful_t useful_step(useful_t useful, logic up);
    useful_t result;
    if (up) begin
      result = (useful == UsefulMax) ? useful : useful + useful_t'(1);
    end else begin
      result = (useful == '0) ? useful : useful - useful_t'(1);
    end
    return result;
  endfunction

  function automatic alt_ctr_t alt_use_step(alt_ctr_t ctr, logic en, logic up);
    alt_ctr_t result;
    if (!en) begin
      result = ctr;
    end else if (up) begin
      result = (ctr == AltUseMax) ? ctr : ctr + alt_ctr_t'(1);
    end else begin
      result = (ctr == '0) ? ctr : ctr - alt_ctr_t'(1);
    end
    return result;
  endfunction

  function automatic table_mask_t lowest_set(table_mask_t mask);
    return mask & (~mask + table_mask_t'(1));
  endfunction

  // Next value of one useful counter under the u2 writes
  function automatic useful_t useful_next(useful_t current, logic clear_first, logic write,
                                          useful_t value, logic clear_after);
    useful_t result;
    if (clear_first) begin
      result = '0;
    end else if (write) begin
      result = value;
    end else if (clear_after) begin
      result = '0;
    end else begin
      result = current;
    end
    return result;
  endfunction

  // Decide the useful counters and the allocation of one slot
  function automatic slot_result_t slot_decide(table_mask_t provider, table_mask_t longer,
                                               logic alloc, logic useful_en, logic useful_up,
                                               useful_t [TageTables-1:0] useful, logic pick_second);
    slot_result_t result;
    table_mask_t  free;
    table_mask_t  first;
    table_mask_t  rest;

    for (int unsigned t = 0; t < TageTables; t++) begin
      free[t] = alloc && longer[t] && (useful[t] == '0);
    end
    first = lowest_set(free);
    rest = free & ~first;

    result.alloc = (pick_second && (rest != '0)) ? lowest_set(rest) : first;
    result.fail = alloc && (free == '0);

    for (int unsigned t = 0; t < TageTables; t++) begin
      if (provider[t]) begin
        result.useful_wr[t] = useful_en;
        result.useful[t]    = useful_step(useful[t], useful_up);
      end else begin
        result.useful_wr[t] = result.fail && longer[t];
        result.useful[t]    = useful_step(useful[t], 1'b0);
      end
    end
    return result;
  endfunction

  // Useful counters, one row of both slots per table row
  useful_t [NumSlots-1:0] useful_q[TageTables][Rows];

  alt_ctr_t alt_use_q;
  fail_ctr_t fail_ctr_q;
  lfsr_t lfsr_q;

  plan_t plan_u1;
  logic train_valid_u1;
  useful_t [TageTables-1:0][NumSlots-1:0] useful_u1;

  logic valid_u2_q;
  plan_t plan_u2_q;
  useful_t [TageTables-1:0][NumSlots-1:0] useful_u2_q;
  logic fire_u2;
  slot_result_t [NumSlots-1:0] result_u2;
  slot_result_t result_slot0_u2;
  slot_result_t result_slot1_u2;
  slot_result_t result_kept_u2;
  slot_result_t result_cleared_u2;
  logic pick_second_slot1_u2;
  logic reset_slot0_u2;
  logic reset_slot1_u2;
  logic useful_reset_u2;
  fail_ctr_t fail_ctr_slot0_u2;
  fail_ctr_t fail_ctr_u2;
  alt_ctr_t alt_use_u2;
  lfsr_t lfsr_slot0_u2;
  lfsr_t lfsr_u2;
  table_mask_t [NumSlots-1:0] alloc_u2;
  logic [NumSlots-1:0] fail_u2;
  logic [TageTables-1:0][NumSlots-1:0] useful_wr_u2;
  useful_t [TageTables-1:0][NumSlots-1:0] useful_value_u2;
  logic [NumSlots-1:0] useful_clear_first_u2;
  logic [NumSlots-1:0] useful_clear_after_u2;
  logic useful_clear_rows_u2;
  useful_t [TageTables-1:0][NumSlots-1:0] row_next_u2;
  ram_write_t ram_write_u2;

  logic state_en;
  logic valid_u3_q;
  ram_write_t ram_write_u3_q;

  // Stage u1

  // Plan each confirmed conditional slot from the commit and its meta
  always_comb begin
    plan_u1 = '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      plan_u1.row[t] = ftq_tage_u1_i.meta.tage.row[t].idx;
      plan_u1.tag[t] = ftq_tage_u1_i.meta.tage.row[t].tag;
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      logic slot_valid;
      cfi_kind_e slot_kind;
      offset_t slot_offset;
      tage_prov_t provider;
      tage_ctr_t provider_ctr;
      logic from_table;
      logic disagree;
      slot_plan_t plan;

      slot_valid = ftq_tage_u1_i.meta.btb.slot[slot].valid;
      slot_kind = ftq_tage_u1_i.meta.btb.slot[slot].kind;
      slot_offset = ftq_tage_u1_i.meta.btb.slot[slot].offset;
      provider = ftq_tage_u1_i.meta.tage.slot[slot].provider;
      provider_ctr = ftq_tage_u1_i.meta.tage.slot[slot].provider_ctr;
      from_table = (provider != '0);
      disagree = (ftq_tage_u1_i.meta.tage.slot[slot].provider_taken
          != ftq_tage_u1_i.meta.tage.slot[slot].alt_taken);

      plan.train = slot_valid && (slot_kind == CfiCond)
                && (slot_offset <= ftq_tage_u1_i.end_offset)
                && ftq_tage_u1_i.cond_mask[slot_offset];
      plan.taken = ftq_tage_u1_i.taken_cfi.valid && (ftq_tage_u1_i.taken_cfi.offset == slot_offset);

      for (int unsigned t = 0; t < TageTables; t++) begin
        plan.provider[t] = (provider == tage_prov_t'(t + 1));
        plan.longer[t]   = (provider <= tage_prov_t'(t));
      end

      plan.ctr_en = plan.train && from_table;
      plan.ctr = ctr_step(provider_ctr, plan.taken);
      plan.useful_en = plan.train && from_table && disagree;
      plan.useful_up = (ftq_tage_u1_i.meta.tage.slot[slot].provider_taken == plan.taken);
      plan.alt_use_en = plan.useful_en && ctr_weak(provider_ctr);
      plan.alt_use_up = (ftq_tage_u1_i.meta.tage.slot[slot].alt_taken == plan.taken);
      plan.alloc = plan.train && (provider != ProviderLongest)
          && (ftq_tage_u1_i.meta.tage.slot[slot].tage_taken != plan.taken);

      plan_u1.slot[slot] = plan;
    end
  end

  // A block with TAGE disabled leaves every tagged-table state alone
  assign train_valid_u1 = ftq_tage_u1_i.valid && ftq_tage_u1_i.train && ftq_tage_u1_i.meta.en.tage
                       && !sweep_busy_i && (plan_u1.slot[0].train || plan_u1.slot[1].train);

  // Read the useful rows, taking what the commit in u2 writes this cycle
  always_comb begin
    for (int unsigned t = 0; t < TageTables; t++) begin
      logic row_match;
      row_match = (plan_u2_q.row[t] == plan_u1.row[t]);
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        useful_u1[t][slot] = useful_next(
          useful_q[t][plan_u1.row[t]][slot],
          useful_clear_first_u2[slot],
          row_match && useful_wr_u2[t][slot],
          useful_value_u2[t][slot],
          useful_clear_after_u2[slot]
        );
      end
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

  assign fire_u2 = valid_u2_q && !sweep_busy_i;

  // Slot 1 draws the LFSR bit after slot 0's step
  assign lfsr_slot0_u2 = plan_u2_q.slot[0].alloc ? alloc_lfsr_step(lfsr_q) : lfsr_q;
  assign pick_second_slot1_u2 = lfsr_slot0_u2[0];

  // Decide slot 1 both ways so that slot 0's reset only selects
  always_comb begin
    useful_t [TageTables-1:0] useful_slot0;
    useful_t [TageTables-1:0] useful_slot1;
    for (int unsigned t = 0; t < TageTables; t++) begin
      useful_slot0[t] = useful_u2_q[t][0];
      useful_slot1[t] = useful_u2_q[t][1];
    end
    result_slot0_u2 = slot_decide(
      plan_u2_q.slot[0].provider,
      plan_u2_q.slot[0].longer,
      plan_u2_q.slot[0].alloc,
      plan_u2_q.slot[0].useful_en,
      plan_u2_q.slot[0].useful_up,
      useful_slot0,
      lfsr_q[0]
    );
    result_kept_u2 = slot_decide(
      plan_u2_q.slot[1].provider,
      plan_u2_q.slot[1].longer,
      plan_u2_q.slot[1].alloc,
      plan_u2_q.slot[1].useful_en,
      plan_u2_q.slot[1].useful_up,
      useful_slot1,
      pick_second_slot1_u2
    );
    result_cleared_u2 = slot_decide(
      plan_u2_q.slot[1].provider,
      plan_u2_q.slot[1].longer,
      plan_u2_q.slot[1].alloc,
      plan_u2_q.slot[1].useful_en,
      plan_u2_q.slot[1].useful_up,
      '0,
      pick_second_slot1_u2
    );
  end

  // Count failed allocations, clearing every useful counter at the limit
  assign reset_slot0_u2 = result_slot0_u2.fail && (fail_ctr_q == FailCtrLast);
  assign fail_ctr_slot0_u2 = reset_slot0_u2 ? '0 : fail_ctr_q + fail_ctr_t'(result_slot0_u2.fail);
  assign result_slot1_u2 = reset_slot0_u2 ? result_cleared_u2 : result_kept_u2;
  assign reset_slot1_u2 = result_slot1_u2.fail && (fail_ctr_slot0_u2 == FailCtrLast);
  assign fail_ctr_u2 = reset_slot1_u2 ? '0 : fail_ctr_slot0_u2 + fail_ctr_t'(result_slot1_u2.fail);

  assign result_u2[0] = result_slot0_u2;
  assign result_u2[1] = result_slot1_u2;

  // Step the alternate-use counter and the LFSR after slot 1
  assign alt_use_u2 = alt_use_step(
      alt_use_step(
          alt_use_q, plan_u2_q.slot[0].alt_use_en, plan_u2_q.slot[0].alt_use_up
      ),
      plan_u2_q.slot[1].alt_use_en,
      plan_u2_q.slot[1].alt_use_up
  );

  assign lfsr_u2 = plan_u2_q.slot[1].alloc ? alloc_lfsr_step(lfsr_slot0_u2) : lfsr_slot0_u2;

  // Gather the useful-counter writes per table and slot
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      alloc_u2[slot] = result_u2[slot].alloc & {TageTables{fire_u2}};
      for (int unsigned t = 0; t < TageTables; t++) begin
        useful_wr_u2[t][slot]    = fire_u2 && result_u2[slot].useful_wr[t];
        useful_value_u2[t][slot] = result_u2[slot].useful[t];
      end
    end
  end

  assign useful_reset_u2 = fire_u2 && (reset_slot0_u2 || reset_slot1_u2);

  // A reset from slot 1 also drops slot 0's writes, and a reset from slot 0
  // comes before slot 1's writes, so slot 1 entries clear after the write.
  assign useful_clear_first_u2[0] = sweep_busy_i || useful_reset_u2;
  assign useful_clear_after_u2[0] = 1'b0;
  assign useful_clear_first_u2[1] = sweep_busy_i || (fire_u2 && reset_slot1_u2);
  assign useful_clear_after_u2[1] = fire_u2 && reset_slot0_u2;
  assign useful_clear_rows_u2 = sweep_busy_i || useful_reset_u2;

  // Next useful row of each table under the u2 writes
  always_comb begin
    for (int unsigned t = 0; t < TageTables; t++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        row_next_u2[t][slot] = useful_next(
          useful_q[t][plan_u2_q.row[t]][slot],
          useful_clear_first_u2[slot],
          useful_wr_u2[t][slot],
          useful_value_u2[t][slot],
          useful_clear_after_u2[slot]
        );
      end
    end
  end

  // Write the useful counters. A clear empties every row, and the rows that
  // the commit writes take their next value on top.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      useful_q <= '{default: '0};
    end else begin
      if (useful_clear_rows_u2) begin
        useful_q <= '{default: '0};
      end
      for (int unsigned t = 0; t < TageTables; t++) begin
        if (useful_clear_rows_u2 || |useful_wr_u2[t]) begin
          useful_q[t][plan_u2_q.row[t]] <= row_next_u2[t];
        end
      end
    end
  end

  // Write the shared counters, or their initial values during the sweep
  assign state_en = sweep_busy_i || fire_u2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alt_use_q  <= TageAltCtrInit;
      fail_ctr_q <= '0;
    end else if (state_en) begin
      if (sweep_busy_i) begin
        alt_use_q  <= TageAltCtrInit;
        fail_ctr_q <= '0;
      end else begin
        alt_use_q  <= alt_use_u2;
        fail_ctr_q <= fail_ctr_u2;
      end
    end
  end

  // Step the LFSR, which only reset seeds. A table flush keeps its value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= TageLfsrSeed;
    end else if (fire_u2) begin
      lfsr_q <= lfsr_u2;
    end
  end

  assign train_lookup_alt_use_o = alt_use_q;

  // Merge both slots' entry writes per table
  always_comb begin
    ram_write_u2.row = plan_u2_q.row;
    ram_write_u2.tag = plan_u2_q.tag;
    for (int unsigned t = 0; t < TageTables; t++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        logic provider_write;
        provider_write = plan_u2_q.slot[slot].ctr_en && plan_u2_q.slot[slot].provider[t];
        ram_write_u2.slot_en[t][slot] = provider_write || result_u2[slot].alloc[t];
        if (result_u2[slot].alloc[t]) begin
          ram_write_u2.ctr[t][slot] = plan_u2_q.slot[slot].taken ? CtrWeakTaken : CtrWeakNotTaken;
        end else begin
          ram_write_u2.ctr[t][slot] = plan_u2_q.slot[slot].ctr;
        end
      end
    end
  end

  // Count the events of both slots
  assign tage_alloc_o = slot_count_t'(|alloc_u2[0]) + slot_count_t'(|alloc_u2[1]);
  assign fail_u2 = {result_u2[1].fail, result_u2[0].fail} & {NumSlots{fire_u2}};
  assign tage_alloc_fail_o = slot_count_t'(fail_u2[0]) + slot_count_t'(fail_u2[1]);
  assign tage_useful_reset_o = useful_reset_u2;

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
    for (int unsigned t = 0; t < TageTables; t++) begin
      train_ram_u3_wr_en_o[t] = valid_u3_q && !sweep_busy_i && |ram_write_u3_q.slot_en[t];
    end
  end

  assign train_ram_u3_row_o     = ram_write_u3_q.row;
  assign train_ram_u3_tag_o     = ram_write_u3_q.tag;
  assign train_ram_u3_slot_en_o = ram_write_u3_q.slot_en;
  assign train_ram_u3_ctr_o     = ram_write_u3_q.ctr;

  // Only the commit outcome and the slot and TAGE meta train these tables
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_update;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_update = ^{
    ftq_tage_u1_i.idx,
    ftq_tage_u1_i.meta.en.ubtb,
    ftq_tage_u1_i.meta.en.loop,
    ftq_tage_u1_i.meta.en.ras,
    ftq_tage_u1_i.taken_cfi.kind,
    ftq_tage_u1_i.taken_cfi.rvc,
    ftq_tage_u1_i.taken_cfi.target,
    ftq_tage_u1_i.meta.start_pc,
    ftq_tage_u1_i.meta.bim,
    ftq_tage_u1_i.meta.loop,
    ftq_tage_u1_i.meta.tage.slot[0].alt,
    ftq_tage_u1_i.meta.tage.slot[1].alt,
    ftq_tage_u1_i.meta.btb.slot[0].rvc,
    ftq_tage_u1_i.meta.btb.slot[0].target,
    ftq_tage_u1_i.meta.btb.slot[0].way,
    ftq_tage_u1_i.meta.btb.slot[1].rvc,
    ftq_tage_u1_i.meta.btb.slot[1].target,
    ftq_tage_u1_i.meta.btb.slot[1].way
  };

endmodule
