// Register port proof harness

module dbp_regs_formal
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input logic [11:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,

    input logic       sweep_reg_busy_i,
    input logic       pred_reg_running_i,
    input events_t    top_reg_events_i,
    input err_event_t ftq_reg_err_i,
    input fill_err_t  mq_reg_err_i
);

  typedef logic [11:0] reg_addr_t;
  typedef logic [31:0] reg_data_t;

  localparam reg_addr_t AddrCtrl = 12'h004;
  localparam reg_addr_t AddrCmd = 12'h008;
  localparam reg_addr_t AddrErr = 12'h010;
  localparam reg_addr_t AddrCntLast = 12'h14C;
  localparam int unsigned NumErrPorts = 3;
  localparam int unsigned ErrFill = 2;
  localparam int unsigned CtrlPfEnBit = 5;
  localparam int unsigned NumEnables = $bits(ctrl_en_t);

  // Mapped words: ID, CTRL, CMD, STATUS, ERR, then the counter pairs
  function automatic logic mapped(reg_addr_t addr);
    return addr[1:0] == 2'b00 && (addr <= AddrErr || (addr >= 12'h040 && addr <= AddrCntLast));
  endfunction

  logic rst_n;
  reg_data_t apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  ctrl_en_t pred_en;
  logic pf_en;
  logic sweep_flush;

  // Block reset as the top level releases it
  dbp_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  dbp_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_prdata_o      (apb_prdata),
      .apb_pready_o      (apb_pready),
      .apb_pslverr_o     (apb_pslverr),
      .reg_pred_en_o     (pred_en),
      .reg_pf_en_o       (pf_en),
      .reg_sweep_flush_o (sweep_flush),
      .sweep_reg_busy_i  (sweep_reg_busy_i),
      .pred_reg_running_i(pred_reg_running_i),
      .top_reg_events_i  (top_reg_events_i),
      .ftq_reg_err_i     (ftq_reg_err_i),
      .mq_reg_err_i      (mq_reg_err_i)
  );

  // Transfer phases
  logic setup;
  logic access;
  logic done;
  logic write_done;

  assign setup = apb_psel_i && !apb_penable_i;
  assign access = apb_psel_i && apb_penable_i;
  assign done = access && apb_pready;
  assign write_done = done && apb_pwrite_i;

  // Error capture as the error rule gives it
  logic err_write_done;
  logic fill_capture;

  logic [NumErrPorts-1:0] err_report;

  assign err_write_done = write_done && apb_paddr_i == AddrErr;
  assign err_report = {
    mq_reg_err_i.valid, ftq_reg_err_i.commit.valid, ftq_reg_err_i.redirect.valid
  };
  assign fill_capture = mq_reg_err_i.valid
                      && (!u_regs.err_q[ErrFill] || (err_write_done && apb_pwdata_i[ErrFill]));

  // Previous cycle
  logic first_q = 1'b1;
  logic setup_q = 1'b0;
  logic wait_q = 1'b0;
  reg_addr_t addr_q;
  logic write_q;
  reg_data_t wdata_q;
  logic rst_n_q;
  logic ctrl_done_q;
  logic flush_done_q;
  logic [NumErrPorts-1:0] err_clear_done_q;
  logic busy_q;
  ctrl_en_t pred_en_q;
  logic pf_en_q;
  logic freeze_q;
  logic [NumErrPorts-1:0] err_q;
  logic fill_capture_q;
  mq_id_t fill_id_q;
  ftq_idx_t fill_idx_q;
  logic [NumErrPorts-1:0] err_report_q;
  mq_count_t flushed_q;
  logic counter_clear_q;

  always_ff @(posedge clk_i) begin
    first_q          <= 1'b0;
    setup_q          <= setup;
    wait_q           <= access && !apb_pready;
    addr_q           <= apb_paddr_i;
    write_q          <= apb_pwrite_i;
    wdata_q          <= apb_pwdata_i;
    rst_n_q          <= rst_n;
    ctrl_done_q      <= write_done && apb_paddr_i == AddrCtrl;
    flush_done_q     <= write_done && apb_paddr_i == AddrCmd && apb_pwdata_i[0];
    err_clear_done_q <= {NumErrPorts{err_write_done}} & apb_pwdata_i[NumErrPorts-1:0];
    busy_q           <= sweep_reg_busy_i;
    pred_en_q        <= pred_en;
    pf_en_q          <= pf_en;
    freeze_q         <= u_regs.freeze_q;
    err_q            <= u_regs.err_q;
    fill_capture_q   <= fill_capture;
    fill_id_q        <= mq_reg_err_i.id;
    fill_idx_q       <= u_regs.err_idx_q[ErrFill];
    err_report_q     <= err_report;
    flushed_q        <= top_reg_events_i.mq.pf_flushed;
    counter_clear_q  <= u_regs.counter_clear;
  end

  // Environment

  // Start in reset
  m_reset_first :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  // APB3 requester: an access phase follows its setup phase and holds its
  // signals while it waits. A requester may drop a waiting transfer, as one
  // does that is itself reset.
  m_access_follows_setup :
  assume property (@(posedge clk_i) !access || setup_q || wait_q);

  m_setup_then_access :
  assume property (@(posedge clk_i) !setup_q || access);

  m_wait_holds :
  assume property (@(posedge clk_i) !wait_q || access || !apb_psel_i);

  m_access_stable :
  assume property (@(posedge clk_i)
      !access || (apb_paddr_i == addr_q && apb_pwrite_i == write_q && apb_pwdata_i == wdata_q));

  // No transfer in reset

  a_ready_reset :
  assert property (@(posedge clk_i) !apb_pready || (rst_n && rst_ni));

  // A transfer in reset leaves every register at its reset value
  a_reset_drops_transfer :
  assert property (@(posedge clk_i)
      first_q || !rst_n || rst_n_q
      || (pred_en == '1 && pf_en && !u_regs.freeze_q && u_regs.err_q == '0 && u_regs.hold_q == '0
          && !sweep_flush));

  a_ctrl_by_transfer :
  assert property (@(posedge clk_i)
      first_q || !rst_n || !rst_n_q
      || (ctrl_done_q ? (pred_en == wdata_q[NumEnables-1:0] && pf_en == wdata_q[CtrlPfEnBit]
                         && u_regs.freeze_q == wdata_q[8])
          : (pred_en == pred_en_q && pf_en == pf_en_q && u_regs.freeze_q == freeze_q)));

  a_flush_cause :
  assert property (@(posedge clk_i)
      first_q || !rst_n || sweep_flush == (rst_n_q && flush_done_q && !busy_q));

  a_err_clear_by_transfer :
  assert property (@(posedge clk_i)
      first_q || !rst_n || !rst_n_q || (err_q & ~u_regs.err_q & ~err_clear_done_q) == '0);

  a_err_cleared :
  assert property (@(posedge clk_i)
      first_q || !rst_n || !rst_n_q || (err_clear_done_q & ~err_report_q & u_regs.err_q) == '0);

  // A fill error takes its ID when the bit was clear or is being cleared,
  // and the ID stays otherwise
  a_fill_id_capture :
  assert property (@(posedge clk_i)
      first_q || !rst_n || !rst_n_q
      || u_regs.err_idx_q[ErrFill] == (fill_capture_q ? ftq_idx_t'(fill_id_q) : fill_idx_q));

  // Error response

  // Checked in every access phase, waiting ones included, which also makes
  // the property inductive
  a_error_decode :
  assert property (@(posedge clk_i) !access || apb_pslverr == !mapped(apb_paddr_i));

  a_error_in_access :
  assert property (@(posedge clk_i) !apb_pslverr || access);

  a_error_reads_zero :
  assert property (@(posedge clk_i) !apb_pslverr || apb_prdata == '0);

  // Induction lemma: the transfer captured in setup is the one in its access phase
  l_capture_matches :
  assert property (@(posedge clk_i)
      !access || (u_regs.access_q.write == apb_pwrite_i && u_regs.access_q.sel == u_regs.setup_sel));

  // Counters add their registered count, with the carry into the high half.
  // The counters start from any value, so the carry out of bit 31 and the
  // wrap at bit 63 are inside the proof. Counter 0 takes one event a cycle
  // and counter 11 up to two, counter 28 up to sixteen.
  localparam int unsigned NumCheckedCounters = 3;
  localparam int unsigned CheckedCounter[NumCheckedCounters] = '{0, 11, 28};

  for (genvar c = 0; c < NumCheckedCounters; c++) begin : g_counter_step
    logic [63:0] value_q;
    mq_count_t add_q;
    logic clear_q;

    always_ff @(posedge clk_i) begin
      value_q <= u_regs.counter_q[CheckedCounter[c]];
      add_q   <= u_regs.event_q[CheckedCounter[c]];
      clear_q <= u_regs.counter_clear;
    end

    a_counter_step :
    assert property (@(posedge clk_i)
        first_q || !rst_n || !rst_n_q
        || u_regs.counter_q[CheckedCounter[c]] == (clear_q ? 64'd0 : value_q + 64'(add_q)));
  end

  // The prefetch entries freed by a redirect reach their counter whole
  a_flushed_event :
  assert property (@(posedge clk_i)
      first_q || !rst_n || !rst_n_q
      || u_regs.event_q[28] == ((freeze_q || counter_clear_q) ? '0 : flushed_q));

  // Reachability of the cases above
  c_unmapped_done :
  cover property (@(posedge clk_i) done && apb_pslverr);

  c_ctrl_write_done :
  cover property (@(posedge clk_i) write_done && apb_paddr_i == AddrCtrl);

  c_flush_sent :
  cover property (@(posedge clk_i) sweep_flush);

  c_write_lost_in_reset :
  cover property (@(posedge clk_i) access && !rst_n && apb_pwrite_i && apb_paddr_i == AddrCtrl);

  c_counter_adds_two :
  cover property (@(posedge clk_i) rst_n && u_regs.event_q[11] == mq_count_t'(2));

  c_counter_adds_sixteen :
  cover property (@(posedge clk_i) rst_n && u_regs.event_q[28] == mq_count_t'(MqEntries));

  c_fill_error_set :
  cover property (@(posedge clk_i) rst_n && u_regs.err_q[ErrFill]);

  c_wait_then_done :
  cover property (@(posedge clk_i) done && wait_q);

endmodule
