// Register unit checker

module dbp_regs_checker
  import dbp_pkg::*;
#(
    localparam int unsigned RegAddrWidth = 12,
    localparam int unsigned RegDataWidth = 32,
    localparam int unsigned NumCounters  = 34,
    localparam int unsigned CounterWidth = 64,
    localparam int unsigned NumErrPorts  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the unit
    input logic                          apb_psel_i,
    input logic                          apb_penable_i,
    input logic                          apb_pwrite_i,
    input logic       [RegAddrWidth-1:0] apb_paddr_i,
    input logic       [RegDataWidth-1:0] apb_pwdata_i,
    input logic       [RegDataWidth-1:0] apb_prdata_o,
    input logic                          apb_pready_o,
    input logic                          apb_pslverr_o,
    input ctrl_en_t                      reg_pred_en_o,
    input logic                          reg_pf_en_o,
    input logic                          reg_sweep_flush_o,
    input logic                          sweep_reg_busy_i,
    input logic                          pred_reg_running_i,
    input events_t                       top_reg_events_i,
    input err_event_t                    ftq_reg_err_i,
    input fill_err_t                     mq_reg_err_i,

    // Register state, counters as a read would see them
    input logic                        freeze_q,
    input logic     [ NumErrPorts-1:0] err_q,
    input ftq_idx_t [ NumErrPorts-1:0] err_idx_q,
    input logic     [RegDataWidth-1:0] hold_q,
    input logic     [CounterWidth-1:0] counter_sum[NumCounters]
);

  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [RegDataWidth-1:0] reg_data_t;
  typedef logic [CounterWidth-1:0] counter_t;

  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrCtrl = 12'h004;
  localparam reg_addr_t AddrCmd = 12'h008;
  localparam reg_addr_t AddrStatus = 12'h00C;
  localparam reg_addr_t AddrErr = 12'h010;
  localparam reg_addr_t AddrCntFirst = 12'h040;
  localparam reg_data_t BlockId = 32'h4442_0102;

  localparam int unsigned CmdFlushBit = 0;
  localparam int unsigned CmdClearBit = 1;
  localparam int unsigned CtrlPfEnBit = 5;
  localparam int unsigned CtrlFreezeBit = 8;
  localparam int unsigned ErrRedirect = 0;
  localparam int unsigned ErrCommit = 1;
  localparam int unsigned ErrFill = 2;

  // Counter number of a counter address, or NumCounters when there is none
  function automatic int unsigned counter_of(reg_addr_t addr);
    reg_addr_t offset;
    if (addr < AddrCntFirst || addr[1:0] != 2'b00) begin
      return NumCounters;
    end
    offset = (addr - AddrCntFirst) >> 3;
    return 32'(offset) < NumCounters ? 32'(offset) : NumCounters;
  endfunction

  function automatic logic mapped(reg_addr_t addr);
    return addr == AddrId || addr == AddrCtrl || addr == AddrCmd || addr == AddrStatus
        || addr == AddrErr || counter_of(addr) < NumCounters;
  endfunction

  // Count that an event of this cycle adds to counter n
  function automatic counter_t event_count(events_t events, err_event_t errors, int unsigned n);
    if (n >= 2 && n < 1 + NumCfiKinds) begin
      return counter_t'(events.redirect[n-2]);
    end
    case (n)
      0: return counter_t'(events.block);
      1: return counter_t'(events.guess_override);
      9: return counter_t'(events.commit);
      10: return counter_t'(events.btb_alloc);
      11: return counter_t'(events.tage_alloc);
      12: return counter_t'(events.tage_alloc_fail);
      13: return counter_t'(events.tage_useful_reset);
      14: return counter_t'(events.loop_override);
      15: return counter_t'(events.loop_alloc);
      16: return counter_t'(events.ras_underflow);
      17: return counter_t'(errors.redirect.valid);
      18: return counter_t'(errors.commit.valid);
      19: return counter_t'(events.redirect[CfiIcall]);
      20: return counter_t'(events.itp_provided);
      21: return counter_t'(events.itp_alloc);
      22: return counter_t'(events.itp_alloc_fail);
      23: return counter_t'(events.itp_useful_reset);
      24: return counter_t'(events.pf.probe);
      25: return counter_t'(events.pf.present);
      26: return counter_t'(events.pf.no_xlate);
      27: return counter_t'(events.mq.pf_issued);
      28: return counter_t'(events.mq.pf_flushed);
      29: return counter_t'(events.mq.demand_miss);
      30: return counter_t'(events.mq.demand_late);
      31: return counter_t'(events.mq.fill_error);
      32: return counter_t'(events.mq.stale_drop);
      33: return counter_t'(events.mq.fill_protocol_error);
      default: return '0;
    endcase
  endfunction

  logic in_reset;
  logic setup;
  logic access;
  logic done;
  logic read_done;
  logic write_done;
  int unsigned access_counter;
  logic cnt_lo_read;
  logic cnt_hi_read;
  logic flush_write;
  logic clear_write;
  logic ctrl_write;
  logic err_write;
  err_report_t [NumErrPorts-1:0] err_report;
  logic [NumErrPorts-1:0] err_clear;
  logic [NumErrPorts-1:0] err_capture;
  counter_t expect_q[NumCounters];
  counter_t setup_value_q;

  // Disable on a copy of the reset so that lint does not see it used as a synchronous input.
  assign in_reset = !rst_ni;

  // Transfers as the port sees them
  assign setup = apb_psel_i && !apb_penable_i;
  assign access = apb_psel_i && apb_penable_i;
  assign done = access && apb_pready_o;
  assign read_done = done && !apb_pwrite_i;
  assign write_done = done && apb_pwrite_i;
  assign access_counter = counter_of(apb_paddr_i);
  assign cnt_lo_read = read_done && access_counter < NumCounters && !apb_paddr_i[2];
  assign cnt_hi_read = read_done && access_counter < NumCounters && apb_paddr_i[2];

  assign flush_write = write_done && apb_paddr_i == AddrCmd && apb_pwdata_i[CmdFlushBit];
  assign clear_write = write_done && apb_paddr_i == AddrCmd && apb_pwdata_i[CmdClearBit];
  assign ctrl_write = write_done && apb_paddr_i == AddrCtrl;
  assign err_write = write_done && apb_paddr_i == AddrErr;

  assign err_report[ErrRedirect] = ftq_reg_err_i.redirect;
  assign err_report[ErrCommit] = ftq_reg_err_i.commit;
  assign err_report[ErrFill].valid = mq_reg_err_i.valid;
  assign err_report[ErrFill].idx = ftq_idx_t'(mq_reg_err_i.id);
  assign err_clear = {NumErrPorts{err_write}} & apb_pwdata_i[NumErrPorts-1:0];

  // Expected index captures
  always_comb begin
    for (int unsigned port = 0; port < NumErrPorts; port++) begin
      err_capture[port] = err_report[port].valid && (!err_q[port] || err_clear[port]);
    end
  end

  // Sample the addressed counter in the setup phase
  always_ff @(posedge clk_i) begin
    if (setup && counter_of(apb_paddr_i) < NumCounters) begin
      setup_value_q <= counter_sum[counter_of(apb_paddr_i)];
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // The formatter splits every $past call over several lines, so the
  // properties below are laid out by hand.
  // verilog_format: off

  // Register port

  // Check ready in reset too, which samples the reset as data. Skip the time
  // before the reset is first driven, when a simulator with unknown values
  // has neither.
  /* verilator lint_off SYNCASYNCNET */
  a_ready_reset: assert property (
    disable iff (1'b0) $isunknown(in_reset) || apb_pready_o == !in_reset)
  else $error("pready does not follow the reset");
  /* verilator lint_on SYNCASYNCNET */

  // A transfer in reset changes no register, so every one holds its reset
  // value in the first cycle out of reset
  a_reset_drops_transfer: assert property (
    disable iff (1'b0) $past(in_reset) && !in_reset
    |-> reg_pred_en_o == '1 && reg_pf_en_o && !freeze_q && err_q == '0 && hold_q == '0
        && !reg_sweep_flush_o)
  else $error("register changed by a transfer in reset");

  a_setup_then_access: assert property (
    apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  else $error("setup phase not followed by its access phase");

  a_error_in_access: assert property (apb_pslverr_o |-> access)
  else $error("pslverr outside an access phase");

  a_error_reads_zero: assert property (apb_pslverr_o |-> apb_prdata_o == '0)
  else $error("read data with pslverr");

  a_error_decode: assert property (done |-> apb_pslverr_o == !mapped(apb_paddr_i))
  else $error("pslverr %0b at address %03h", apb_pslverr_o, apb_paddr_i);

  // Read checks that look one cycle back skip a transfer whose access phase
  // waited through reset, because its setup lies further back
  a_read_id: assert property (read_done && apb_paddr_i == AddrId |-> apb_prdata_o == BlockId)
  else $error("ID reads %08h", apb_prdata_o);

  a_read_status: assert property (
    read_done && $past(setup) && apb_paddr_i == AddrStatus
    |-> apb_prdata_o == {30'b0, $past(pred_reg_running_i), $past(sweep_reg_busy_i)})
  else $error("STATUS reads %08h", apb_prdata_o);

  a_read_cmd: assert property (read_done && apb_paddr_i == AddrCmd |-> apb_prdata_o == '0)
  else $error("CMD reads %08h", apb_prdata_o);

  // Control register

  a_ctrl_write: assert property (
    ctrl_write
    |=> reg_pred_en_o == $past(apb_pwdata_i[$bits(ctrl_en_t)-1:0])
        && reg_pf_en_o == $past(apb_pwdata_i[CtrlPfEnBit])
        && freeze_q == $past(apb_pwdata_i[CtrlFreezeBit]))
  else $error("CTRL write not applied");

  a_ctrl_keep: assert property (
    !ctrl_write |=> reg_pred_en_o == $past(reg_pred_en_o) && reg_pf_en_o == $past(reg_pf_en_o)
        && freeze_q == $past(freeze_q))
  else $error("CTRL changed without a write");

  a_read_ctrl: assert property (
    read_done && $past(setup) && apb_paddr_i == AddrCtrl
    |-> apb_prdata_o == {23'b0, $past(freeze_q), 2'b0, $past(reg_pf_en_o), $past(reg_pred_en_o)})
  else $error("CTRL reads %08h", apb_prdata_o);

  // Table flush

  a_flush_pulse: assert property (reg_sweep_flush_o |=> !reg_sweep_flush_o)
  else $error("flush pulse longer than one cycle");

  a_flush_cause: assert property (
    reg_sweep_flush_o == $past(flush_write && !sweep_reg_busy_i && !in_reset))
  else $error("flush pulse does not follow an accepted CMD.FLUSH write");

  // Counters and their holding register

  // Step the expected values by the events of each cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < NumCounters; n++) begin
        expect_q[n] <= '0;
      end
    end else begin
      for (int unsigned n = 0; n < NumCounters; n++) begin
        if (clear_write) begin
          expect_q[n] <= '0;
        end else if (freeze_q) begin
          expect_q[n] <= counter_sum[n];
        end else begin
          expect_q[n] <= counter_sum[n] + event_count(top_reg_events_i, ftq_reg_err_i, n);
        end
      end
    end
  end

  // Refer only to signals of the module scope in the properties of a generate
  // block. Under $past and |=>, Verilator 5.052 mixes up the sampled values of
  // signals declared inside the blocks of one loop.
  for (genvar n = 0; n < NumCounters; n++) begin : g_counter
    a_count_step: assert property (counter_sum[n] == expect_q[n])
    else $error("counter %0d is %0d, expected %0d", n, counter_sum[n], expect_q[n]);
  end

  a_read_cnt_lo: assert property (
    cnt_lo_read |-> apb_prdata_o == setup_value_q[RegDataWidth-1:0])
  else $error("CNT_LO read %08h, sampled %08h", apb_prdata_o, setup_value_q[RegDataWidth-1:0]);

  a_hold_load: assert property (
    cnt_lo_read |=> hold_q == $past(setup_value_q[CounterWidth-1:RegDataWidth]))
  else $error("holding register missed the high half of the CNT_LO read");

  a_hold_keep: assert property (!cnt_lo_read |=> hold_q == $past(hold_q))
  else $error("holding register changed without a CNT_LO read");

  a_read_cnt_hi: assert property (
    cnt_hi_read && $past(setup) |-> apb_prdata_o == $past(hold_q))
  else $error("CNT_HI read %08h, held %08h", apb_prdata_o, $past(hold_q));

  // Error capture

  for (genvar port = 0; port < NumErrPorts; port++) begin : g_err
    a_err_set: assert property (err_report[port].valid |=> err_q[port])
    else $error("error %0d not set", port);

    a_err_clear: assert property (!err_report[port].valid && err_clear[port] |=> !err_q[port])
    else $error("error %0d not cleared", port);

    a_err_hold: assert property (
      !err_report[port].valid && !err_clear[port] |=> err_q[port] == $past(err_q[port]))
    else $error("error %0d changed on its own", port);

    a_err_capture: assert property (
      err_capture[port] |=> err_idx_q[port] == $past(err_report[port].idx))
    else $error("error %0d index not captured", port);

    a_err_keep_idx: assert property (
      !err_capture[port] |=> err_idx_q[port] == $past(err_idx_q[port]))
    else $error("error %0d index changed without a capture", port);

    c_err_clear_collision: cover property (
      err_report[port].valid && err_clear[port] && err_q[port]);
  end

  // The fill ID is narrower than the index flops that hold it
  a_fill_id_width: assert property (
    (err_idx_q[ErrFill] >> $bits(mq_id_t)) == '0)
  else $error("ERR.FILL_ID holds bits above the ID width");

  a_read_err: assert property (
    read_done && $past(setup) && apb_paddr_i == AddrErr
    |-> apb_prdata_o == {4'b0, $past(err_idx_q[ErrFill][$bits(mq_id_t)-1:0]), 2'b0,
                         $past(err_idx_q[ErrCommit]), 2'b0, $past(err_idx_q[ErrRedirect]),
                         5'b0, $past(err_q)})
  else $error("ERR reads %08h", apb_prdata_o);

  // Cases the tests must reach

  c_unmapped: cover property (done && apb_pslverr_o);

  c_flush_while_busy: cover property (flush_write && sweep_reg_busy_i);

  c_lo_then_hi: cover property (cnt_lo_read ##[1:4] cnt_hi_read);

  c_clear_with_event: cover property (clear_write && top_reg_events_i.commit);

  c_frozen_event: cover property (freeze_q && top_reg_events_i.block);

  c_two_slots: cover property (top_reg_events_i.tage_alloc == slot_count_t'(2));

  c_fill_error: cover property (mq_reg_err_i.valid && !err_q[ErrFill]);

  c_many_flushed: cover property (top_reg_events_i.mq.pf_flushed > mq_count_t'(2));

  // verilog_format: on

endmodule

bind dbp_regs dbp_regs_checker u_regs_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .apb_psel_i        (apb_psel_i),
    .apb_penable_i     (apb_penable_i),
    .apb_pwrite_i      (apb_pwrite_i),
    .apb_paddr_i       (apb_paddr_i),
    .apb_pwdata_i      (apb_pwdata_i),
    .apb_prdata_o      (apb_prdata_o),
    .apb_pready_o      (apb_pready_o),
    .apb_pslverr_o     (apb_pslverr_o),
    .reg_pred_en_o     (reg_pred_en_o),
    .reg_pf_en_o       (reg_pf_en_o),
    .reg_sweep_flush_o (reg_sweep_flush_o),
    .sweep_reg_busy_i  (sweep_reg_busy_i),
    .pred_reg_running_i(pred_reg_running_i),
    .top_reg_events_i  (top_reg_events_i),
    .ftq_reg_err_i     (ftq_reg_err_i),
    .mq_reg_err_i      (mq_reg_err_i),
    .freeze_q          (freeze_q),
    .err_q             (err_q),
    .err_idx_q         (err_idx_q),
    .hold_q            (hold_q),
    .counter_sum       (counter_sum)
);
