// Netlist reset from unknown values

module dbp_gate_reset_tb;
  import dbp_pkg::*;

  localparam int unsigned ClockPs = 1740;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ReleaseCycles = 2;
  localparam int unsigned ReadyCycle = ReleaseCycles + SweepRows;
  localparam int unsigned StartCycle = ReadyCycle + 50;
  localparam int unsigned RunCycles = StartCycle + 200;
  localparam logic [PcWidth-1:0] StartPc = PcWidth'(39'h80000000 >> 1);

  logic clk;
  logic rst_n;

  logic req_valid;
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

  int unsigned cycle;
  bit in_reset;
  bit started;
  bit fetched;
  int unsigned failures;

  // Every input known from time zero
  dbp_top u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .bpu_ifu_req_valid_o     (req_valid),
      .ifu_bpu_req_ready_i     (1'b1),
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
      .apb_pslverr_o           (pslverr)
  );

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

    // Nothing is fetched or flushed before the start
    if (!started && req_valid === 1'b1) fail("fetch request valid before the start");
    if (!started && flush_valid === 1'b1) fail("fetch flush valid before the start");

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
  endtask

  // Hold reset from time zero, then release it between clock edges
  initial begin
    failures = 0;
    in_reset = 1'b1;
    started = 1'b0;
    fetched = 1'b0;
    rst_n = 1'b0;
    redirect_valid = 1'b0;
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
      if (cycle == ReadyCycle) $display("gate-reset: cycle %0d: sweep done, ready high", cycle);
      if (cycle % 100 == 0) $display("gate-reset: cycle %0d checked", cycle);
    end

    if (!fetched) fail("no fetch request after the start");
    if (failures != 0) $fatal(1, "gate-reset: %0d failed checks", failures);
    $display("gate-reset: passed, every control output known for %0d cycles after reset",
             RunCycles);
    $finish;
  end

endmodule
