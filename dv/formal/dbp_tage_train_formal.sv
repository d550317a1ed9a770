// TAGE allocation proof harness

module dbp_tage_train_formal
  import dbp_pkg::*;
#(
    parameter int unsigned Rows = 4
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    sweep_busy_i,
    input update_t ftq_tage_u1_i
);

  typedef logic [TageUsefulWidth-1:0] useful_t;

  logic [TageAltCtrWidth-1:0] alt_use;
  logic [TageTables-1:0] ram_wr_en;
  tage_idx_t [TageTables-1:0] ram_row;
  tage_tag_t [TageTables-1:0] ram_tag;
  logic [TageTables-1:0][NumSlots-1:0] ram_slot_en;
  tage_ctr_t [TageTables-1:0][NumSlots-1:0] ram_ctr;
  slot_count_t alloc_event;
  slot_count_t alloc_fail_event;
  logic useful_reset_event;

  dbp_tage_train #(
      .Rows(Rows)
  ) u_train (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sweep_busy_i          (sweep_busy_i),
      .ftq_tage_u1_i         (ftq_tage_u1_i),
      .train_lookup_alt_use_o(alt_use),
      .train_ram_u3_wr_en_o  (ram_wr_en),
      .train_ram_u3_row_o    (ram_row),
      .train_ram_u3_tag_o    (ram_tag),
      .train_ram_u3_slot_en_o(ram_slot_en),
      .train_ram_u3_ctr_o    (ram_ctr),
      .tage_alloc_o          (alloc_event),
      .tage_alloc_fail_o     (alloc_fail_event),
      .tage_useful_reset_o   (useful_reset_event)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Start in reset
  m_reset_first :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  // Rows of tables this small
  for (genvar t = 0; t < TageTables; t++) begin : g_row
    m_row :
    assume property (@(posedge clk_i) ftq_tage_u1_i.meta.tage.row[t].idx < Rows);

    // Induction lemma: a commit in u2 names a row of the table
    l_row_in_table :
    assert property (@(posedge clk_i) u_train.plan_u2_q.row[t] < Rows);
  end

  for (genvar t = 0; t < TageTables; t++) begin : g_table
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      logic alloc;
      useful_t useful_now;
      useful_t useful_before;
      logic alloc_q;
      tage_idx_t row_q;

      assign alloc = u_train.alloc_u2[slot][t];
      assign useful_now = u_train.useful_q[t][u_train.plan_u2_q.row[t]][slot];

      // Slot 1 trains after slot 0, so a useful reset raised by slot 0 has
      // already cleared its entry. A slot that allocates did not fail, so a
      // reset of a commit in which slot 1 allocates comes from slot 0.
      if (slot == 0) begin : g_first
        assign useful_before = useful_now;
      end else begin : g_second
        assign useful_before = useful_reset_event ? '0 : useful_now;
      end

      always_ff @(posedge clk_i) begin
        alloc_q <= alloc && rst_ni;
        row_q   <= u_train.plan_u2_q.row[t];
      end

      a_alloc_useful_zero :
      assert property (@(posedge clk_i) !rst_ni || !alloc || useful_before == '0);

      a_alloc_useful_zero_at_write :
      assert property (@(posedge clk_i)
          first_q || !alloc_q || u_train.useful_q[t][row_q][slot] == '0);

      // The useful counters read in u1 are those in the flops at u2, which is
      // also what closes the induction
      a_forward :
      assert property (@(posedge clk_i)
          !rst_ni || !u_train.valid_u2_q || u_train.useful_u2_q[t][slot] == useful_now);

      // Induction lemma: a plan names at most one provider, below every longer table
      l_plan_consistent :
      assert property (@(posedge clk_i)
          (u_train.plan_u2_q.slot[slot].provider & u_train.plan_u2_q.slot[slot].longer) == '0
          && (u_train.plan_u2_q.slot[slot].provider
              & (u_train.plan_u2_q.slot[slot].provider - 1'b1)) == '0);

      c_alloc :
      cover property (@(posedge clk_i) rst_ni && alloc);
    end
  end

endmodule
