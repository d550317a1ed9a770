// ITP allocation proof harness

module dbp_itp_train_formal
  import dbp_pkg::*;
#(
    parameter int unsigned Rows = 4
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    sweep_busy_i,
    input update_t ftq_itp_u1_i
);

  logic [ItpTables-1:0] ram_wr_en;
  itp_idx_t [ItpTables-1:0] ram_row;
  itp_entry_t [ItpTables-1:0] ram_entry;
  logic alloc_event;
  logic alloc_fail_event;
  logic useful_reset_event;

  dbp_itp_train #(
      .Rows(Rows)
  ) u_train (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sweep_busy_i        (sweep_busy_i),
      .ftq_itp_u1_i        (ftq_itp_u1_i),
      .train_ram_u3_wr_en_o(ram_wr_en),
      .train_ram_u3_row_o  (ram_row),
      .train_ram_u3_entry_o(ram_entry),
      .itp_alloc_o         (alloc_event),
      .itp_alloc_fail_o    (alloc_fail_event),
      .itp_useful_reset_o  (useful_reset_event)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Start in reset
  m_reset_first :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  // Rows of tables this small
  for (genvar t = 0; t < ItpTables; t++) begin : g_row
    m_row :
    assume property (@(posedge clk_i) ftq_itp_u1_i.meta.itp.idx[t] < Rows);

    // Induction lemma: a commit in u2 names a row of the table
    l_row_in_table :
    assert property (@(posedge clk_i) u_train.plan_u2_q.row[t] < Rows);
  end

  for (genvar t = 0; t < ItpTables; t++) begin : g_table
    logic alloc;
    logic useful_now;
    logic alloc_q;
    itp_idx_t row_q;

    assign alloc = u_train.alloc_u2[t];
    assign useful_now = u_train.useful_q[t][u_train.plan_u2_q.row[t]];

    always_ff @(posedge clk_i) begin
      alloc_q <= alloc && rst_ni;
      row_q   <= u_train.plan_u2_q.row[t];
    end

    a_alloc_useful_zero :
    assert property (@(posedge clk_i) !rst_ni || !alloc || !useful_now);

    a_alloc_useful_zero_at_write :
    assert property (@(posedge clk_i) first_q || !alloc_q || !u_train.useful_q[t][row_q]);

    // The useful bit read in u1 is the one in the flops at u2, which is also
    // what closes the induction
    a_forward :
    assert property (@(posedge clk_i)
        !rst_ni || !u_train.valid_u2_q || u_train.useful_u2_q[t] == useful_now);

    // Every training write marks its entry as written
    a_write_valid :
    assert property (@(posedge clk_i) !ram_wr_en[t] || ram_entry[t].valid);

    c_alloc :
    cover property (@(posedge clk_i) rst_ni && alloc);
  end

  // One allocation per commit, in a table longer than a provider other than T5
  a_alloc_onehot :
  assert property (@(posedge clk_i) (u_train.alloc_u2 & (u_train.alloc_u2 - 1'b1)) == '0);

  a_alloc_longer :
  assert property (@(posedge clk_i) (u_train.alloc_u2 & ~u_train.plan_u2_q.longer) == '0);

  a_alloc_not_longest :
  assert property (@(posedge clk_i)
      !u_train.plan_u2_q.provider[ItpTables-1] || (u_train.alloc_u2 == '0 && !alloc_fail_event));

  // Induction lemma: the provider is no longer table of its own plan
  l_plan_consistent :
  assert property (@(posedge clk_i) (u_train.plan_u2_q.provider & u_train.plan_u2_q.longer) == '0);

endmodule
