// Micro-BTB assertions

module dbp_ubtb_checker
  import dbp_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          sweep_busy_i,
    input logic        [UbtbEntries-1:0] valid_i,
    input pc_t         [UbtbEntries-1:0] start_pc_i,
    input block_pred_t [UbtbEntries-1:0] pred_i,
    input pc_t                           lookup_pc_i,
    input logic                          lookup_hit_i,
    input block_pred_t                   lookup_pred_i,
    input logic        [UbtbEntries-1:0] lookup_match_i,
    input logic                          train_valid_i,
    input pc_t                           train_pc_i,
    input block_pred_t                   train_pred_i,
    input logic        [UbtbEntries-1:0] victim_i,
    input logic        [UbtbEntries-1:0] write_en_i
);

  logic duplicate;
  logic expect_hit;
  block_pred_t expect_pred;

  // Look for two valid entries of one start PC
  always_comb begin
    duplicate = 1'b0;
    for (int unsigned first = 0; first < UbtbEntries; first++) begin
      for (int unsigned second = first + 1; second < UbtbEntries; second++) begin
        if (valid_i[first] && valid_i[second] && start_pc_i[first] == start_pc_i[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // Search the table entry by entry
  always_comb begin
    expect_hit  = 1'b0;
    expect_pred = '0;
    for (int unsigned entry = 0; entry < UbtbEntries; entry++) begin
      if (valid_i[entry] && start_pc_i[entry] == lookup_pc_i) begin
        expect_hit  = 1'b1;
        expect_pred = pred_i[entry];
      end
    end
  end

  // Report whether an entry holds a given block
  function automatic logic holds(logic [UbtbEntries-1:0] valid, pc_t [UbtbEntries-1:0] start_pc,
                                 block_pred_t [UbtbEntries-1:0] pred, pc_t pc, block_pred_t block);
    for (int unsigned entry = 0; entry < UbtbEntries; entry++) begin
      if (valid[entry] && start_pc[entry] == pc && pred[entry] == block) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic in_reset;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset = !rst_ni;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // The formatter breaks lines inside $past, so the properties keep their own layout.
  // verilog_format: off

  // Table invariants
  a_unique_start_pc :
  assert property (!duplicate)
  else $error("micro-BTB holds two valid entries of one start PC");

  a_lookup_onehot :
  assert property ($onehot0(lookup_match_i))
  else $error("micro-BTB lookup matched %0d entries", $countones(lookup_match_i));

  a_victim_onehot :
  assert property ($onehot(victim_i))
  else $error("micro-BTB pseudo-LRU names %0d victims", $countones(victim_i));

  a_write_onehot :
  assert property ($onehot0(write_en_i))
  else $error("micro-BTB writes %0d entries at once", $countones(write_en_i));

  // Lookup result
  a_lookup_hit :
  assert property (lookup_hit_i == expect_hit)
  else $error("micro-BTB hit %0b, table search gives %0b", lookup_hit_i, expect_hit);

  a_lookup_pred :
  assert property (lookup_hit_i |-> lookup_pred_i == expect_pred)
  else $error("micro-BTB hit returns the wrong entry");

  // Training
  a_train_visible :
  assert property (train_valid_i && !sweep_busy_i
                   |=> holds(valid_i, start_pc_i, pred_i, $past(train_pc_i), $past(train_pred_i)))
  else $error("micro-BTB training write is not visible in the next cycle");

  a_train_only :
  assert property (!train_valid_i || sweep_busy_i |-> write_en_i == '0)
  else $error("micro-BTB wrote an entry without training");

  a_victim_not_newest :
  assert property (|write_en_i |=> (victim_i & $past(write_en_i)) == '0)
  else $error("micro-BTB victim is the entry written last");

  a_sweep_clears :
  assert property (sweep_busy_i |=> valid_i == '0)
  else $error("micro-BTB kept a valid entry through the sweep");

  // verilog_format: on

endmodule

bind dbp_ubtb dbp_ubtb_checker u_ubtb_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sweep_busy_i  (sweep_busy_i),
    .valid_i       (valid_q),
    .start_pc_i    (start_pc_q),
    .pred_i        (pred_q),
    .lookup_pc_i   (pred_ubtb_s0_pc_i),
    .lookup_hit_i  (ubtb_pred_s0_hit_o),
    .lookup_pred_i (ubtb_pred_s0_pred_o),
    .lookup_match_i(hit_s0),
    .train_valid_i (pred_ubtb_s3_valid_i),
    .train_pc_i    (pred_ubtb_s3_pc_i),
    .train_pred_i  (pred_ubtb_s3_pred_i),
    .victim_i      (victim_s3),
    .write_en_i    (write_en_s3)
);
