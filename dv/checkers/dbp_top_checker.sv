// Top-level assertions

module dbp_top_checker
  import dbp_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       sweep_busy_i,
    input logic       sweep_init_i,
    input sweep_row_t sweep_row_i,
    input logic       reg_sweep_flush_i,
    // Only the TAGE enable gates a memory read
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_en_t   reg_pred_en_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       valid_s0_i,
    input logic       first_s0_i,
    input logic       room_i,
    input logic       room_last_i,
    input logic       fire_s0_i,
    input logic       redirect_fire_i,
    input cfi_kind_e  redirect_kind_i,
    input logic       commit_fire_i,
    input err_event_t err_i,
    input logic       s3_valid_i,
    input logic       s2_override_i,
    // The BTB allocation and useful-counter reset events have their rules in
    // their own units
    /* verilator lint_off UNUSEDSIGNAL */
    input events_t    events_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [BtbWays-1:0] btb_read;
  logic bim_read;
  logic [TageTables-1:0] tage_read;
  logic s0_can_fire;

  // Read enables at the memory wrappers
  for (genvar way = 0; way < BtbWays; way++) begin : g_btb_way
    assign btb_read[way] = u_btb.g_way[way].u_ram.rd_en_i;
  end

  assign bim_read = u_bim.u_ram.rd_en_i;

  for (genvar table_idx = 0; table_idx < TageTables; table_idx++) begin : g_tage_table
    assign tage_read[table_idx] = u_tage.g_table[table_idx].u_ram.rd_en_i;
  end

  // Reasons known from flops at the start of the cycle
  assign s0_can_fire = valid_s0_i && (room_i || (first_s0_i && room_last_i)) && !sweep_busy_i;

  logic in_reset;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset = !rst_ni;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // verilog_format: off

  // Prediction memories read only for a block that can fire
  a_no_idle_read :
  assert property (!s0_can_fire |-> btb_read == '0 && !bim_read && tage_read == '0)
  else $error("prediction memory read in a cycle where s0 cannot fire");

  a_tage_off_no_read :
  assert property (!reg_pred_en_i.tage |-> tage_read == '0)
  else $error("TAGE memories read for a block with TAGE off");

  a_fire_reads :
  assert property (fire_s0_i |-> btb_read == '1 && bim_read)
  else $error("s0 fired without reading the BTB and bimodal memories");

  a_fire_reads_tage :
  assert property (fire_s0_i && reg_pred_en_i.tage |-> tage_read == '1)
  else $error("s0 fired with TAGE on without reading the TAGE memories");

  // Sweeps
  a_init_busy :
  assert property (sweep_init_i |-> sweep_busy_i)
  else $error("sweep after reset flagged without a sweep");

  a_init_once :
  assert property (!sweep_init_i |=> !sweep_init_i)
  else $error("sweep after reset flagged again outside reset");

  a_flush_start :
  assert property (reg_sweep_flush_i && !sweep_busy_i |=> sweep_busy_i && sweep_row_i == '0)
  else $error("table flush did not start a sweep from row 0");

  a_sweep_cause :
  assert property (!sweep_busy_i ##1 sweep_busy_i |-> $past(reg_sweep_flush_i))
  else $error("sweep started without a flush");

  // The disable reads the reset as it is after the edge, so an attempt in the
  // cycle that releases reset would start from a row held in reset
  a_sweep_step :
  assert property (sweep_busy_i && !$past(in_reset)
                   |=> sweep_row_i == $past(sweep_row_i) + sweep_row_t'(1))
  else $error("sweep skipped or held a row");

  a_sweep_end :
  assert property (sweep_busy_i ##1 !sweep_busy_i |-> $past(sweep_row_i) == sweep_row_t'(SweepRows - 1))
  else $error("sweep ended before its last row");

  a_sweep_no_fire :
  assert property (sweep_busy_i |-> !fire_s0_i)
  else $error("a block fired s0 during a sweep");

  // Events against the ports and the observation points
  a_evt_block :
  assert property (events_i.block == s3_valid_i)
  else $error("block event differs from the s3 write");

  a_evt_override :
  assert property (events_i.guess_override == s2_override_i)
  else $error("override event differs from the s2 override");

  a_evt_redirect :
  assert property (events_i.redirect
                   == ((redirect_fire_i && !err_i.redirect.valid) ?
                       NumCfiKinds'(1) << redirect_kind_i : NumCfiKinds'(0)))
  else $error("redirect events differ from the redirect applied");

  a_evt_commit :
  assert property (events_i.commit == (commit_fire_i && !err_i.commit.valid))
  else $error("commit event differs from the commit applied");

  a_evt_counts :
  assert property (events_i.tage_alloc <= slot_count_t'(NumSlots)
                   && events_i.tage_alloc_fail <= slot_count_t'(NumSlots)
                   && events_i.loop_override <= slot_count_t'(NumSlots)
                   && events_i.loop_alloc <= slot_count_t'(NumSlots))
  else $error("an event counts more than one per slot");

  a_evt_underflow :
  assert property (events_i.ras_underflow |-> s3_valid_i)
  else $error("underflow event without a block written in s3");

  // Cases the tests must reach
  c_flush_busy :
  cover property (reg_sweep_flush_i && sweep_busy_i);

  c_flush_sweep :
  cover property (reg_sweep_flush_i && !sweep_busy_i);

  c_redirect_in_flush :
  cover property (redirect_fire_i && sweep_busy_i && !sweep_init_i);

  c_tage_off_fire :
  cover property (fire_s0_i && !reg_pred_en_i.tage);

  // verilog_format: on

endmodule

bind dbp_top dbp_top_checker u_top_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .sweep_busy_i     (sweep_busy),
    .sweep_init_i     (sweep_init),
    .sweep_row_i      (sweep_row),
    .reg_sweep_flush_i(reg_sweep_flush),
    .reg_pred_en_i    (reg_pred_en),
    .valid_s0_i       (u_pred.valid_s0_q),
    .first_s0_i       (u_pred.first_s0_q),
    .room_i           (ftq_pred_room),
    .room_last_i      (ftq_pred_room_last),
    .fire_s0_i        (pred_ftq_s0_fire),
    .redirect_fire_i  (exu_bpu_redirect_valid_i & bpu_exu_redirect_ready_o),
    .redirect_kind_i  (exu_bpu_redirect_i.kind),
    .commit_fire_i    (rob_bpu_commit_valid_i & bpu_rob_commit_ready_o),
    .err_i            (trace.err),
    .s3_valid_i       (trace.s3_valid),
    .s2_override_i    (trace.s2_override),
    .events_i         (events)
);
