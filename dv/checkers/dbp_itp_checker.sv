// ITP lookup assertions

module dbp_itp_checker
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_busy_i,
    input itp_idx_t sweep_row_i,
    input logic read_s0_i,
    input pc_t pc_s0_i,
    input itp_folds_t folds_s0_i,
    input path_t path_s0_i,
    input logic [ItpTables-1:0] ram_rd_en_i,
    input itp_idx_t [ItpTables-1:0] ram_rd_addr_i,
    input itp_entry_t [ItpTables-1:0] ram_rd_entry_i,
    input logic [ItpTables-1:0] ram_wr_en_i,
    input itp_idx_t [ItpTables-1:0] ram_wr_addr_i,
    input itp_entry_t [ItpTables-1:0] ram_wr_entry_i,
    input logic [ItpTables-1:0] hit_s1_i,
    input logic [ItpTables-1:0] provider_s1_i,
    input logic [ItpTables-1:0] alt_s1_i,
    input itp_s2_t pred_s2_i,
    input logic [ItpTables-1:0] train_wr_en_u3_i,
    input itp_idx_t [ItpTables-1:0] train_row_u3_i,
    input itp_entry_t [ItpTables-1:0] train_entry_u3_i
);

  typedef logic [ItpTables-1:0] table_mask_t;

  itp_idx_t [ItpTables-1:0] expect_idx_s0;
  itp_tag_t [ItpTables-1:0] expect_tag_s0;
  itp_tag_t [ItpTables-1:0] expect_tag_s1_q;
  table_mask_t expect_provider_s1;
  table_mask_t expect_alt_s1;
  table_mask_t swept_match_s1;
  itp_entry_t [ItpTables-1:0] entry_s2_q;
  table_mask_t entry_hit_s2;
  table_mask_t longer_s2;
  table_mask_t between_s2;
  itp_entry_t provider_entry_s2;
  logic alt_valid_s2;
  itp_tag_t alt_tag_s2;
  pc_t alt_target_s2;
  logic read_s1_q;
  logic read_s2_q;

  // Hash bit by bit from the index and tag equations
  always_comb begin
    expect_idx_s0 = '0;
    expect_tag_s0 = '0;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      path_t masked;
      path_t swapped;
      for (int unsigned b = 0; b < PathWidth; b++) begin
        masked[b] = (b < itp_hist_len(t)) ? path_s0_i[b] : 1'b0;
      end
      for (int unsigned b = 0; b < PathWidth; b++) begin
        swapped[b] = (b < PathWidth / 2) ? masked[b+PathWidth/2] : masked[b-PathWidth/2];
      end
      for (int unsigned b = 0; b < ItpIdxWidth; b++) begin
        expect_idx_s0[t][b] = pc_s0_i[b] ^ pc_s0_i[8+b] ^ folds_s0_i[t].idx[b] ^ masked[b]
                            ^ masked[8+b];
      end
      for (int unsigned b = 0; b < itp_tag_width(t); b++) begin
        expect_tag_s0[t][b] = pc_s0_i[18+b] ^ folds_s0_i[t].tag[b] ^ swapped[b];
        if (b > 0) begin
          expect_tag_s0[t][b] ^= folds_s0_i[t].tag_short[b-1];
        end
      end
    end
  end

  // Find the longest and second longest hit by counting down
  always_comb begin
    int found;
    found = 0;
    expect_provider_s1 = '0;
    expect_alt_s1 = '0;
    for (int t = ItpTables - 1; t >= 0; t--) begin
      if (hit_s1_i[t]) begin
        if (found == 0) begin
          expect_provider_s1[t] = 1'b1;
        end else if (found == 1) begin
          expect_alt_s1[t] = 1'b1;
        end
        found++;
      end
    end
  end

  // Follow each read to the s2 flops it loads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
    end else begin
      read_s1_q <= read_s0_i;
      read_s2_q <= read_s1_q;
    end
  end

  // Keep the expected tags and the entries read beside the pipeline
  always_ff @(posedge clk_i) begin
    if (read_s0_i) begin
      expect_tag_s1_q <= expect_tag_s0;
    end
    if (read_s1_q) begin
      entry_s2_q <= ram_rd_entry_i;
    end
  end

  // Classify each table against the s2 meta
  always_comb begin
    provider_entry_s2 = '0;
    alt_valid_s2 = 1'b0;
    alt_tag_s2 = '0;
    alt_target_s2 = '0;
    for (int unsigned t = 0; t < ItpTables; t++) begin
      entry_hit_s2[t] = entry_s2_q[t].valid && entry_s2_q[t].tag == pred_s2_i.meta.tag[t];
      longer_s2[t] = itp_prov_t'(t + 1) > pred_s2_i.meta.provider;
      between_s2[t] = itp_prov_t'(t + 1) > pred_s2_i.meta.alt
                      && itp_prov_t'(t + 1) < pred_s2_i.meta.provider;
      if (itp_prov_t'(t + 1) == pred_s2_i.meta.provider) begin
        provider_entry_s2 = entry_s2_q[t];
      end
      if (itp_prov_t'(t + 1) == pred_s2_i.meta.alt) begin
        alt_valid_s2 = entry_s2_q[t].valid;
        alt_tag_s2 = entry_s2_q[t].tag;
        alt_target_s2 = entry_s2_q[t].target;
      end
    end
  end

  logic [1:0] history_q;
  logic past_valid;
  logic in_reset;

  // Hold every check off until the first reset, because a simulation from a
  // random state can see a clock edge at time zero with the reset released.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  // Count two cycles out of reset before comparing with past values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[0], 1'b1};
    end
  end

  assign past_valid = history_q[1];

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset   = !rst_ni || !reset_seen;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // Reads
  a_read_idle_in_sweep :
  assert property (read_s0_i |-> !sweep_busy_i)
  else $error("ITP read requested during the sweep");

  for (genvar t = 0; t < ItpTables; t++) begin : g_read
    a_read_enable :
    assert property (ram_rd_en_i[t] == read_s0_i)
    else $error("ITP T%0d memory read enable differs from the s0 read", t + 1);

    a_read_row :
    assert property (read_s0_i |-> ram_rd_addr_i[t] == expect_idx_s0[t])
    else $error("ITP T%0d read row differs from the hash of the s0 PC and histories", t + 1);

    assign swept_match_s1[t] = !ram_rd_entry_i[t].valid
                             && ram_rd_entry_i[t].tag == expect_tag_s1_q[t];

    a_hit_compare :
    assert property (read_s1_q |-> hit_s1_i[t] == (ram_rd_entry_i[t].valid
                     && ram_rd_entry_i[t].tag == expect_tag_s1_q[t]))
    else $error("ITP T%0d hit differs from the valid bit and tag compare", t + 1);

    a_index_hash :
    assert property (past_valid && read_s2_q |-> pred_s2_i.meta.idx[t] == $past(
        expect_idx_s0[t], 2
    ))
    else $error("ITP T%0d meta index differs from the hash of the s0 PC and histories", t + 1);

    a_tag_hash :
    assert property (past_valid && read_s2_q |-> pred_s2_i.meta.tag[t] == $past(
        expect_tag_s0[t], 2
    ))
    else $error("ITP T%0d meta tag differs from the hash of the s0 PC and histories", t + 1);

    a_longer_miss :
    assert property (read_s2_q && longer_s2[t] |-> !entry_hit_s2[t])
    else $error("ITP T%0d hit above the provider in the meta", t + 1);

    a_between_miss :
    assert property (read_s2_q && between_s2[t] |-> !entry_hit_s2[t])
    else $error("ITP T%0d hit between the alternate and the provider in the meta", t + 1);

    c_provider :
    cover property (read_s2_q && pred_s2_i.hit && pred_s2_i.meta.provider == itp_prov_t'(t + 1));
  end

  // Provider and alternate
  a_provider_longest :
  assert property (read_s1_q |-> provider_s1_i == expect_provider_s1)
  else $error("ITP provider is not the longest hit");

  a_alt_second :
  assert property (read_s1_q |-> alt_s1_i == expect_alt_s1)
  else $error("ITP alternate is not the second longest hit");

  a_provider_onehot :
  assert property (read_s1_q |-> $onehot0(provider_s1_i) && $onehot0(alt_s1_i))
  else $error("ITP selects more than one provider or alternate");

  a_alt_shorter :
  assert property (read_s1_q && alt_s1_i != '0 |-> provider_s1_i > alt_s1_i)
  else $error("ITP alternate is not shorter than the provider");

  // Result and meta in s2
  a_s2_held :
  assert property (past_valid && !read_s2_q |-> $stable(pred_s2_i))
  else $error("ITP s2 result changed without a read");

  a_provider_range :
  assert property (read_s2_q |-> pred_s2_i.meta.provider <= itp_prov_t'(ItpTables))
  else $error("ITP provider %0d out of range", pred_s2_i.meta.provider);

  a_alt_below_provider :
  assert property (read_s2_q |-> (pred_s2_i.meta.provider == '0 ? pred_s2_i.meta.alt == '0 :
                                  pred_s2_i.meta.alt < pred_s2_i.meta.provider))
  else
    $error(
        "ITP alternate T%0d not below provider T%0d", pred_s2_i.meta.alt, pred_s2_i.meta.provider
    );

  a_hit_provider :
  assert property (read_s2_q && pred_s2_i.hit |-> pred_s2_i.meta.provider != '0)
  else $error("ITP hit without a provider");

  a_hit_rule :
  assert property (read_s2_q |-> pred_s2_i.hit == (pred_s2_i.meta.provider != '0 &&
                                  (pred_s2_i.meta.provider_conf != '0 || pred_s2_i.meta.alt != '0)))
  else $error("ITP hit differs from the provider confidence and alternate");

  a_target :
  assert property (read_s2_q && pred_s2_i.hit |-> pred_s2_i.target ==
                   (pred_s2_i.meta.provider_conf != '0 ? pred_s2_i.meta.provider_target :
                    pred_s2_i.meta.alt_target))
  else $error("ITP target is neither the confident provider's nor the alternate's");

  a_provider_read :
  assert property (read_s2_q && pred_s2_i.meta.provider != '0 |-> provider_entry_s2.valid
                   && provider_entry_s2.tag == pred_s2_i.meta.tag[pred_s2_i.meta.provider-1]
                   && pred_s2_i.meta.provider_conf == provider_entry_s2.conf
                   && pred_s2_i.meta.provider_target == provider_entry_s2.target)
  else $error("ITP provider meta differs from the entry read");

  a_alt_read :
  assert property (read_s2_q && pred_s2_i.meta.alt != '0 |-> alt_valid_s2
                   && alt_tag_s2 == pred_s2_i.meta.tag[pred_s2_i.meta.alt-1]
                   && pred_s2_i.meta.alt_target == alt_target_s2)
  else $error("ITP alternate meta differs from the entry read");

  a_no_provider_zero :
  assert property (read_s2_q && pred_s2_i.meta.provider == '0 |->
                   pred_s2_i.meta.provider_conf == '0 && pred_s2_i.meta.provider_target == '0
                   && entry_hit_s2 == '0)
  else $error("ITP reports a provider entry, or a hit, with no provider");

  a_no_alt_zero :
  assert property (read_s2_q && pred_s2_i.meta.alt == '0 |-> pred_s2_i.meta.alt_target == '0)
  else $error("ITP reports an alternate target with no alternate");

  // Memory writes
  for (genvar t = 0; t < ItpTables; t++) begin : g_write
    localparam itp_tag_t TagMask = itp_tag_t'((1 << itp_tag_width(t)) - 1);

    a_sweep_write :
    assert property (sweep_busy_i |-> ram_wr_en_i[t]
                     && ram_wr_addr_i[t] == sweep_row_i
                     && ram_wr_entry_i[t] == '0)
    else $error("ITP T%0d sweep write is not a clear of the sweep row", t + 1);

    a_train_write :
    assert property (!sweep_busy_i |-> ram_wr_en_i[t] == train_wr_en_u3_i[t]
                     && (!ram_wr_en_i[t] || (ram_wr_addr_i[t] == train_row_u3_i[t]
                     && ram_wr_entry_i[t] == train_entry_u3_i[t])))
    else $error("ITP T%0d memory write differs from the u3 write of training", t + 1);

    a_train_valid :
    assert property (!sweep_busy_i && train_wr_en_u3_i[t] |-> train_entry_u3_i[t].valid)
    else $error("ITP T%0d u3 entry written with its valid bit clear", t + 1);

    a_train_tag_width :
    assert property (!sweep_busy_i && train_wr_en_u3_i[t] |->
                     (train_entry_u3_i[t].tag & ~TagMask) == '0)
    else $error("ITP T%0d u3 entry has tag bits above the table's width", t + 1);
  end

  c_alt_target :
  cover property (read_s2_q && pred_s2_i.hit && pred_s2_i.meta.provider_conf == '0);

  c_weak_alone :
  cover property (read_s2_q && pred_s2_i.meta.provider != '0 && !pred_s2_i.hit);

  c_all_hit :
  cover property (read_s1_q && hit_s1_i == '1);

  c_swept_match_two :
  cover property (read_s1_q && $countones(swept_match_s1) >= 2);

endmodule

bind dbp_itp dbp_itp_checker u_itp_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sweep_busy_i(sweep_busy_i),
    .sweep_row_i(sweep_row_i[ItpIdxWidth-1:0]),
    .read_s0_i(pred_itp_s0_read_i),
    .pc_s0_i(pred_itp_s0_pc_i),
    .folds_s0_i(hist_itp_s0_folds_i),
    .path_s0_i(hist_itp_s0_path_i),
    .ram_rd_en_i({
      g_table[4].u_ram.rd_en_i,
      g_table[3].u_ram.rd_en_i,
      g_table[2].u_ram.rd_en_i,
      g_table[1].u_ram.rd_en_i,
      g_table[0].u_ram.rd_en_i
    }),
    .ram_rd_addr_i({
      g_table[4].u_ram.rd_addr_i,
      g_table[3].u_ram.rd_addr_i,
      g_table[2].u_ram.rd_addr_i,
      g_table[1].u_ram.rd_addr_i,
      g_table[0].u_ram.rd_addr_i
    }),
    .ram_rd_entry_i({
      itp_entry_t'(g_table[4].ram_rd_data),
      itp_entry_t'(g_table[3].ram_rd_data),
      itp_entry_t'(g_table[2].ram_rd_data),
      itp_entry_t'(g_table[1].ram_rd_data),
      itp_entry_t'(g_table[0].ram_rd_data)
    }),
    .ram_wr_en_i({
      g_table[4].ram_wr_en,
      g_table[3].ram_wr_en,
      g_table[2].ram_wr_en,
      g_table[1].ram_wr_en,
      g_table[0].ram_wr_en
    }),
    .ram_wr_addr_i({
      g_table[4].ram_wr_addr,
      g_table[3].ram_wr_addr,
      g_table[2].ram_wr_addr,
      g_table[1].ram_wr_addr,
      g_table[0].ram_wr_addr
    }),
    .ram_wr_entry_i({
      itp_entry_t'(g_table[4].ram_wr_data),
      itp_entry_t'(g_table[3].ram_wr_data),
      itp_entry_t'(g_table[2].ram_wr_data),
      itp_entry_t'(g_table[1].ram_wr_data),
      itp_entry_t'(g_table[0].ram_wr_data)
    }),
    .hit_s1_i(hit_s1),
    .provider_s1_i(provider_s1),
    .alt_s1_i(alt_s1),
    .pred_s2_i(itp_pred_s2_o),
    .train_wr_en_u3_i(ram_u3_wr_en),
    .train_row_u3_i(ram_u3_row),
    .train_entry_u3_i(ram_u3_entry)
);
