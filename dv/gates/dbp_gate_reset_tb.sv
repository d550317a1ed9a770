// Netlist reset from unknown values

module dbp_gate_reset_tb;
  import dbp_pkg::*;

  localparam int unsigned ClockPs = 1740;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ReleaseCycles = 2;
  localparam int unsigned ReadyCycle = ReleaseCycles + SweepRows;
  localparam int unsigned StartCycle = ReadyCycle + 50;
  localparam int unsigned StallCycles = 40;
  localparam int unsigned RunCycles = StartCycle + 200;
  localparam logic [PcWidth-1:0] StartPc = PcWidth'(39'h80000000 >> 1);

  logic clk;
  logic rst_n;

  logic req_valid;
  logic req_ready;
  fetch_req_t req;
  logic flush_valid;
  logic [FtqIdxWidth-1:0] flush_idx;
  logic redirect_valid;
  redirect_t redirect;
  logic redirect_ready;
  logic commit_ready;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic probe_valid;
  vline_t probe_line;
  logic probe_rsp_valid;
  probe_rsp_t probe_rsp;
  logic probe_seen;
  logic [ProbeLatency-1:0] probe_taken;
  logic miss_ready;
  logic l2_req_valid;
  l2_req_t l2_req;
  logic fill_ready;
  logic refill_valid;
  refill_t refill;
  logic inval_ready;

  int unsigned cycle;
  bit in_reset;
  bit started;
  bit fetched;
  int unsigned failures;
  int unsigned probes;

  // Every input known from time zero
  dbp_top u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .bpu_ifu_req_valid_o     (req_valid),
      .ifu_bpu_req_ready_i     (req_ready),
      .bpu_ifu_req_o           (req),
      .bpu_ifu_flush_valid_o   (flush_valid),
      .bpu_ifu_flush_idx_o     (flush_idx),
      .exu_bpu_redirect_valid_i(redirect_valid),
      .bpu_exu_redirect_ready_o(redirect_ready),
      .exu_bpu_redirect_i      (redirect),
      .rob_bpu_commit_valid_i  (1'b0),
      .bpu_rob_commit_ready_o  (commit_ready),
      .rob_bpu_commit_i        ('0),
      .apb_psel_i              (1'b0),
      .apb_penable_i           (1'b0),
      .apb_pwrite_i            (1'b0),
      .apb_paddr_i             ('0),
      .apb_pwdata_i            ('0),
      .apb_prdata_o            (prdata),
      .apb_pready_o            (pready),
      .apb_pslverr_o           (pslverr),
      .bpu_ic_probe_valid_o    (probe_valid),
      .ic_bpu_probe_ready_i    (1'b1),
      .bpu_ic_probe_o          (probe_line),
      .ic_bpu_probe_rsp_valid_i(probe_rsp_valid),
      .ic_bpu_probe_rsp_i      (probe_rsp),
      .ic_bpu_miss_valid_i     (1'b0),
      .bpu_ic_miss_ready_o     (miss_ready),
      .ic_bpu_miss_i           ('0),
      .bpu_l2_req_valid_o      (l2_req_valid),
      .l2_bpu_req_ready_i      (1'b1),
      .bpu_l2_req_o            (l2_req),
      .l2_bpu_fill_valid_i     (1'b0),
      .bpu_l2_fill_ready_o     (fill_ready),
      .l2_bpu_fill_i           ('0),
      .bpu_ic_refill_valid_o   (refill_valid),
      .ic_bpu_refill_ready_i   (1'b1),
      .bpu_ic_refill_o         (refill),
      .ic_bpu_inval_valid_i    (1'b0),
      .bpu_ic_inval_ready_o    (inval_ready)
  );

  // Answer every probe taken after reset as present, ProbeLatency cycles on.
  // The probe is sampled at the falling edge, because at the rising edge the
  // netlist's zero-delay cells race with this block.
  initial begin
    probe_seen  = 1'b0;
    probe_taken = '0;
  end

  always @(negedge clk) begin
    probe_seen <= rst_n && probe_valid === 1'b1;
  end

  always @(posedge clk) begin
    probe_taken <= {probe_taken[ProbeLatency-2:0], probe_seen};
  end

  always_comb begin
    probe_rsp_valid = probe_taken[ProbeLatency-1];
    probe_rsp = '0;
    probe_rsp.outcome = ProbePresent;
  end

  initial begin
    clk = 1'b0;
    forever #(ClockPs / 2 * 1ps) clk = ~clk;
  end

  // Report one wrong output
  task automatic fail(string text);
    failures++;
    $error("cycle %0d (%s): %s", cycle, in_reset ? "in reset" : "after reset", text);
  endtask

  // Check the control outputs at each falling edge
  task automatic check_outputs();
    if ($isunknown(req_valid)) fail("bpu_ifu_req_valid_o is unknown");
    if ($isunknown(flush_valid)) fail("bpu_ifu_flush_valid_o is unknown");
    if ($isunknown(redirect_ready)) fail("bpu_exu_redirect_ready_o is unknown");
    if ($isunknown(commit_ready)) fail("bpu_rob_commit_ready_o is unknown");
    if ($isunknown(pready)) fail("apb_pready_o is unknown");
    if ($isunknown(pslverr)) fail("apb_pslverr_o is unknown");
    if ($isunknown(probe_valid)) fail("bpu_ic_probe_valid_o is unknown");
    if ($isunknown(miss_ready)) fail("bpu_ic_miss_ready_o is unknown");
    if ($isunknown(l2_req_valid)) fail("bpu_l2_req_valid_o is unknown");
    if ($isunknown(fill_ready)) fail("bpu_l2_fill_ready_o is unknown");
    if ($isunknown(refill_valid)) fail("bpu_ic_refill_valid_o is unknown");
    if ($isunknown(inval_ready)) fail("bpu_ic_inval_ready_o is unknown");
    if (probe_valid === 1'b1 && $isunknown(probe_line)) fail("bpu_ic_probe_o is unknown");

    // Nothing is fetched or flushed before the start
    if (!started && req_valid === 1'b1) fail("fetch request valid before the start");
    if (!started && flush_valid === 1'b1) fail("fetch flush valid before the start");
    if (!started && probe_valid === 1'b1) fail("probe valid before the start");

    // No demand miss or fill is given, so no request or refill may appear
    if (l2_req_valid === 1'b1) fail("L2 request valid with no miss");
    if (refill_valid === 1'b1) fail("refill valid with no fill");

    // Ready signals rise in the cycle after the sweep and stay high
    if (in_reset || cycle < ReadyCycle) begin
      if (redirect_ready === 1'b1 || commit_ready === 1'b1)
        fail("ready high before the sweep ended");
    end else if (redirect_ready !== 1'b1 || commit_ready !== 1'b1) begin
      fail("ready not high after the sweep");
    end

    // The register port answers once the synchronized reset has ended
    if (pready !== (!in_reset && cycle >= ReleaseCycles))
      fail($sformatf("apb_pready_o is %b", pready));

    // Prefetch readys rise with the register port and skip the sweep
    if (fill_ready !== (!in_reset && cycle >= ReleaseCycles))
      fail($sformatf("bpu_l2_fill_ready_o is %b", fill_ready));
    if (inval_ready !== (!in_reset && cycle >= ReleaseCycles))
      fail($sformatf("bpu_ic_inval_ready_o is %b", inval_ready));

    // Every probe is answered present, so the queue stays empty and the miss
    // ready drops only in the cycle of a probe response
    if (miss_ready !== (!in_reset && cycle >= ReleaseCycles && !probe_rsp_valid))
      fail($sformatf("bpu_ic_miss_ready_o is %b", miss_ready));
  endtask

  // Hold reset from time zero, then release it between clock edges
  initial begin
    failures = 0;
    probes = 0;
    in_reset = 1'b1;
    started = 1'b0;
    fetched = 1'b0;
    rst_n = 1'b0;
    redirect_valid = 1'b0;
    req_ready = 1'b1;
    redirect = '0;
    cycle = 0;
    $display("gate-reset: reset held for %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_outputs();
      @(posedge clk);
      cycle++;
    end

    @(negedge clk);
    check_outputs();
    #(ClockPs / 4 * 1ps);
    rst_n = 1'b1;
    in_reset = 1'b0;
    cycle = 0;
    $display("gate-reset: reset released, checking %0d cycles", RunCycles);

    repeat (RunCycles) begin
      @(posedge clk);
      cycle++;
      redirect_valid <= 1'b0;

      // Start at a fixed PC once the sweep has ended, then let the queue fill
      if (cycle == StartCycle) begin
        redirect_valid  <= 1'b1;
        redirect.target <= StartPc;
      end

      // Stall fetch after the start, so that the queue fills and is probed
      req_ready <= !(cycle >= StartCycle && cycle < StartCycle + StallCycles);

      if (cycle == StartCycle + 1) begin
        started = 1'b1;
        $display("gate-reset: cycle %0d: start at %h", cycle, {StartPc, 1'b0});
      end

      @(negedge clk);
      check_outputs();
      if (started && req_valid === 1'b1 && !fetched) begin
        fetched = 1'b1;
        $display("gate-reset: cycle %0d: first fetch request at %h", cycle, {req.start_pc, 1'b0});
        if (req.start_pc !== StartPc) fail("first fetch request is not at the start PC");
      end
      if (probe_valid === 1'b1 && probes == 0)
        $display("gate-reset: cycle %0d: first probe, line %h", cycle, probe_line);
      if (probe_valid === 1'b1) probes++;
      if (cycle == ReadyCycle) $display("gate-reset: cycle %0d: sweep done, ready high", cycle);
      if (cycle % 100 == 0) $display("gate-reset: cycle %0d checked", cycle);
    end

    if (!fetched) fail("no fetch request after the start");
    $display("gate-reset: %0d probes taken after the start", probes);
    if (failures != 0) $fatal(1, "gate-reset: %0d failed checks", failures);
    $display("gate-reset: passed, every control output known for %0d cycles after reset",
             RunCycles);
    $finish;
  end

endmodule
