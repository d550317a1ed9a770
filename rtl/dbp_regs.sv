// Register unit

module dbp_regs
  import dbp_pkg::*;
#(
    localparam int unsigned RegAddrWidth = 12,
    localparam int unsigned RegDataWidth = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Register port
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [RegAddrWidth-1:0] apb_paddr_i,
    input  logic [RegDataWidth-1:0] apb_pwdata_i,
    output logic [RegDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    // Control
    output ctrl_en_t reg_pred_en_o,
    output logic     reg_pf_en_o,
    output logic     reg_sweep_flush_o,

    // Status, events and errors
    input logic       sweep_reg_busy_i,
    input logic       pred_reg_running_i,
    input events_t    top_reg_events_i,
    input err_event_t ftq_reg_err_i,
    input fill_err_t  mq_reg_err_i
);

  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [RegDataWidth-1:0] reg_data_t;

  // Register map
  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrCtrl = 12'h004;
  localparam reg_addr_t AddrCmd = 12'h008;
  localparam reg_addr_t AddrStatus = 12'h00C;
  localparam reg_addr_t AddrErr = 12'h010;
  localparam reg_addr_t AddrCntFirst = 12'h040;
  localparam reg_addr_t AddrCntLast = 12'h14C;
  localparam int unsigned AddrAlignWidth = 2;
  localparam int unsigned CntStrideShift = 3;
  localparam int unsigned CntHighBit = 2;

  // Block identifier and release
  localparam logic [15:0] IdPart = 16'h4442;
  localparam logic [7:0] IdMajor = 8'd1;
  localparam logic [7:0] IdMinor = 8'd2;
  localparam reg_data_t BlockId = {IdPart, IdMajor, IdMinor};

  // Counters
  localparam int unsigned NumCounters = 34;
  localparam int unsigned CounterIdxWidth = 6;
  localparam int unsigned CounterHalfWidth = 32;
  // A redirect can free up to 16 prefetch entries in one cycle, so every
  // event count is as wide as the miss queue's entry count
  localparam int unsigned EventCountWidth = $bits(mq_count_t);

  localparam int unsigned CntBlocks = 0;
  localparam int unsigned CntOverrides = 1;
  localparam int unsigned CntRedirects = 2;
  localparam int unsigned CntCommits = 9;
  localparam int unsigned CntBtbAllocs = 10;
  localparam int unsigned CntTageAllocs = 11;
  localparam int unsigned CntTageAllocFails = 12;
  localparam int unsigned CntUsefulResets = 13;
  localparam int unsigned CntLoopOverrides = 14;
  localparam int unsigned CntLoopAllocs = 15;
  localparam int unsigned CntRasUnderflows = 16;
  localparam int unsigned CntRedirectErrors = 17;
  localparam int unsigned CntCommitErrors = 18;
  localparam int unsigned CntRedirectsIcall = 19;
  localparam int unsigned CntItpProvided = 20;
  localparam int unsigned CntItpAllocs = 21;
  localparam int unsigned CntItpAllocFails = 22;
  localparam int unsigned CntItpUsefulResets = 23;
  localparam int unsigned CntPfProbes = 24;
  localparam int unsigned CntPfPresent = 25;
  localparam int unsigned CntPfNoXlate = 26;
  localparam int unsigned CntPfIssued = 27;
  localparam int unsigned CntPfFlushed = 28;
  localparam int unsigned CntDemandMisses = 29;
  localparam int unsigned CntDemandLate = 30;
  localparam int unsigned CntFillErrors = 31;
  localparam int unsigned CntStaleDrops = 32;
  localparam int unsigned CntFillProtocolErrors = 33;

  // Kinds counted from CntRedirects, the indirect call after the release 1.0 counters
  localparam int unsigned NumLowKinds = NumCfiKinds - 1;

  // Error ports
  localparam int unsigned NumErrPorts = 3;
  localparam int unsigned ErrRedirect = 0;
  localparam int unsigned ErrCommit = 1;
  localparam int unsigned ErrFill = 2;

  typedef logic [CounterIdxWidth-1:0] counter_idx_t;
  typedef logic [CounterHalfWidth-1:0] counter_half_t;
  typedef logic [EventCountWidth-1:0] event_count_t;
  typedef logic [CounterHalfWidth-EventCountWidth-1:0] lo_upper_t;

  typedef struct packed {
    counter_half_t hi;
    counter_half_t lo;
  } counter_t;

  typedef enum logic [2:0] {
    RegNone,
    RegId,
    RegCtrl,
    RegCmd,
    RegStatus,
    RegErr,
    RegCntLo,
    RegCntHi
  } reg_sel_e;

  // Transfer as decoded in its setup phase
  typedef struct packed {
    logic     write;
    reg_sel_e sel;
  } reg_access_t;

  // Register layouts
  typedef struct packed {
    logic [22:0] reserved_hi;
    logic        freeze;
    logic [1:0]  reserved_lo;
    logic        pf_en;
    ctrl_en_t    en;
  } ctrl_reg_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic        clear;
    logic        flush;
  } cmd_reg_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic        running;
    logic        busy;
  } status_reg_t;

  typedef struct packed {
    logic [3:0] reserved_top;
    mq_id_t     fill_id;
    logic [1:0] reserved_hi;
    ftq_idx_t   commit_idx;
    logic [1:0] reserved_mid;
    ftq_idx_t   redirect_idx;
    logic [4:0] reserved_lo;
    logic       fill;
    logic       commit;
    logic       redirect;
  } err_reg_t;

  // Transfer phases
  logic setup;
  logic access;

  // Setup decode and capture
  reg_sel_e setup_sel;
  reg_addr_t counter_offset;
  counter_idx_t setup_counter;
  reg_access_t setup_access;
  reg_access_t access_q;
  reg_data_t read_value;
  reg_data_t read_data_q;
  counter_t read_counter;
  counter_half_t read_high_q;

  // Writes
  logic ctrl_write;
  logic cmd_write;
  logic err_write;
  logic cnt_lo_read;
  // Reserved bits of a write are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_reg_t write_ctrl;
  cmd_reg_t write_cmd;
  err_reg_t write_err;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register state
  ctrl_en_t en_q;
  logic pf_en_q;
  logic freeze_q;
  logic flush_q;
  logic flush_d;
  counter_half_t hold_q;
  ctrl_reg_t ctrl_value;
  status_reg_t status_value;
  err_reg_t err_value;

  // Errors
  err_report_t [NumErrPorts-1:0] err_report;
  logic [NumErrPorts-1:0] err_clear;
  logic [NumErrPorts-1:0] err_q;
  ftq_idx_t [NumErrPorts-1:0] err_idx_q;

  // Counters
  event_count_t [NumCounters-1:0] event_count;
  event_count_t [NumCounters-1:0] event_q;
  logic counter_clear;
  counter_t counter_q[NumCounters];
  counter_t counter_sum[NumCounters];

  // Follow the transfer phases

  assign setup = apb_psel_i & ~apb_penable_i;
  assign access = apb_psel_i & apb_penable_i;

  assign apb_pready_o = rst_ni;

  // Decode the address

  assign counter_offset = apb_paddr_i - AddrCntFirst;
  assign setup_counter = counter_idx_t'(counter_offset >> CntStrideShift);

  always_comb begin
    setup_sel = RegNone;
    if (apb_paddr_i[AddrAlignWidth-1:0] == '0) begin
      if (apb_paddr_i == AddrId) begin
        setup_sel = RegId;
      end else if (apb_paddr_i == AddrCtrl) begin
        setup_sel = RegCtrl;
      end else if (apb_paddr_i == AddrCmd) begin
        setup_sel = RegCmd;
      end else if (apb_paddr_i == AddrStatus) begin
        setup_sel = RegStatus;
      end else if (apb_paddr_i == AddrErr) begin
        setup_sel = RegErr;
      end else if (apb_paddr_i >= AddrCntFirst && apb_paddr_i <= AddrCntLast) begin
        setup_sel = apb_paddr_i[CntHighBit] ? RegCntHi : RegCntLo;
      end
    end
  end

  assign setup_access.write = apb_pwrite_i;
  assign setup_access.sel   = setup_sel;

  // Assemble the readable registers

  always_comb begin
    ctrl_value        = '0;
    ctrl_value.en     = en_q;
    ctrl_value.pf_en  = pf_en_q;
    ctrl_value.freeze = freeze_q;
  end

  always_comb begin
    status_value         = '0;
    status_value.busy    = sweep_reg_busy_i;
    status_value.running = pred_reg_running_i;
  end

  always_comb begin
    err_value              = '0;
    err_value.redirect     = err_q[ErrRedirect];
    err_value.commit       = err_q[ErrCommit];
    err_value.fill         = err_q[ErrFill];
    err_value.redirect_idx = err_idx_q[ErrRedirect];
    err_value.commit_idx   = err_idx_q[ErrCommit];
    err_value.fill_id      = mq_id_t'(err_idx_q[ErrFill]);
  end

  // Select the addressed counter
  always_comb begin
    read_counter = '0;
    for (int unsigned n = 0; n < NumCounters; n++) begin
      if (setup_counter == counter_idx_t'(n)) begin
        read_counter = counter_sum[n];
      end
    end
  end

  // Read the counters at their next value, since events reach them one
  // cycle late through event_q
  always_comb begin
    read_value = '0;
    if (!apb_pwrite_i) begin
      case (setup_sel)
        RegId:     read_value = BlockId;
        RegCtrl:   read_value = ctrl_value;
        RegStatus: read_value = status_value;
        RegErr:    read_value = err_value;
        RegCntLo:  read_value = read_counter.lo;
        RegCntHi:  read_value = hold_q;
        default:   read_value = '0;
      endcase
    end
  end

  // Capture the transfer in its setup phase. These flops are not reset and
  // also load in reset, so that a transfer whose access phase waits through
  // reset returns the state of its setup cycle. The outputs are gated with
  // the access phase instead.
  always_ff @(posedge clk_i) begin
    if (setup) begin
      access_q    <= setup_access;
      read_data_q <= read_value;
      read_high_q <= read_counter.hi;
    end
  end

  assign apb_prdata_o = access ? read_data_q : '0;
  assign apb_pslverr_o = access & (access_q.sel == RegNone);

  // Strobe the writes. Ready is left out, because every register that a
  // transfer reaches is held in reset while ready is low, and this keeps the
  // reset off the data paths.

  assign ctrl_write = access & access_q.write & (access_q.sel == RegCtrl);
  assign cmd_write = access & access_q.write & (access_q.sel == RegCmd);
  assign err_write = access & access_q.write & (access_q.sel == RegErr);
  assign cnt_lo_read = access & ~access_q.write & (access_q.sel == RegCntLo);

  assign write_ctrl = ctrl_reg_t'(apb_pwdata_i);
  assign write_cmd = cmd_reg_t'(apb_pwdata_i);
  assign write_err = err_reg_t'(apb_pwdata_i);

  // Hold the enables and the freeze

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q     <= '1;
      pf_en_q  <= 1'b1;
      freeze_q <= 1'b0;
    end else if (ctrl_write) begin
      en_q     <= write_ctrl.en;
      pf_en_q  <= write_ctrl.pf_en;
      freeze_q <= write_ctrl.freeze;
    end
  end

  assign reg_pred_en_o = en_q;
  assign reg_pf_en_o = pf_en_q;

  // Send the table flush

  // Drop a flush while a sweep runs, so the queue keeps its training flags
  assign flush_d = cmd_write & write_cmd.flush & ~sweep_reg_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_d;
    end
  end

  assign reg_sweep_flush_o = flush_q;

  // Record the sticky errors

  assign err_report[ErrRedirect] = ftq_reg_err_i.redirect;
  assign err_report[ErrCommit] = ftq_reg_err_i.commit;
  // The fill ID is held in the low bits of an index register
  assign err_report[ErrFill].valid = mq_reg_err_i.valid;
  assign err_report[ErrFill].idx = ftq_idx_t'(mq_reg_err_i.id);
  assign err_clear[ErrRedirect] = err_write & write_err.redirect;
  assign err_clear[ErrCommit] = err_write & write_err.commit;
  assign err_clear[ErrFill] = err_write & write_err.fill;

  for (genvar port = 0; port < NumErrPorts; port++) begin : g_err
    logic set_en;
    logic capture;

    // An error in the cycle of a clearing write sets the bit and takes its index
    assign set_en  = err_report[port].valid | err_clear[port];
    assign capture = err_report[port].valid & (~err_q[port] | err_clear[port]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_q[port] <= 1'b0;
      end else if (set_en) begin
        err_q[port] <= err_report[port].valid;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_idx_q[port] <= '0;
      end else if (capture) begin
        err_idx_q[port] <= err_report[port].idx;
      end
    end
  end

  // Map the events of this cycle to the counters

  always_comb begin
    event_count = '0;
    event_count[CntBlocks] = event_count_t'(top_reg_events_i.block);
    event_count[CntOverrides] = event_count_t'(top_reg_events_i.guess_override);
    for (int unsigned kind = 0; kind < NumLowKinds; kind++) begin
      event_count[CntRedirects+kind] = event_count_t'(top_reg_events_i.redirect[kind]);
    end
    event_count[CntRedirectsIcall] = event_count_t'(top_reg_events_i.redirect[CfiIcall]);
    event_count[CntCommits] = event_count_t'(top_reg_events_i.commit);
    event_count[CntBtbAllocs] = event_count_t'(top_reg_events_i.btb_alloc);
    event_count[CntTageAllocs] = event_count_t'(top_reg_events_i.tage_alloc);
    event_count[CntTageAllocFails] = event_count_t'(top_reg_events_i.tage_alloc_fail);
    event_count[CntUsefulResets] = event_count_t'(top_reg_events_i.tage_useful_reset);
    event_count[CntLoopOverrides] = event_count_t'(top_reg_events_i.loop_override);
    event_count[CntLoopAllocs] = event_count_t'(top_reg_events_i.loop_alloc);
    event_count[CntRasUnderflows] = event_count_t'(top_reg_events_i.ras_underflow);
    event_count[CntRedirectErrors] = event_count_t'(err_report[ErrRedirect].valid);
    event_count[CntCommitErrors] = event_count_t'(err_report[ErrCommit].valid);
    event_count[CntItpProvided] = event_count_t'(top_reg_events_i.itp_provided);
    event_count[CntItpAllocs] = event_count_t'(top_reg_events_i.itp_alloc);
    event_count[CntItpAllocFails] = event_count_t'(top_reg_events_i.itp_alloc_fail);
    event_count[CntItpUsefulResets] = event_count_t'(top_reg_events_i.itp_useful_reset);
    event_count[CntPfProbes] = event_count_t'(top_reg_events_i.pf.probe);
    event_count[CntPfPresent] = event_count_t'(top_reg_events_i.pf.present);
    event_count[CntPfNoXlate] = event_count_t'(top_reg_events_i.pf.no_xlate);
    event_count[CntPfIssued] = event_count_t'(top_reg_events_i.mq.pf_issued);
    event_count[CntPfFlushed] = event_count_t'(top_reg_events_i.mq.pf_flushed);
    event_count[CntDemandMisses] = event_count_t'(top_reg_events_i.mq.demand_miss);
    event_count[CntDemandLate] = event_count_t'(top_reg_events_i.mq.demand_late);
    event_count[CntFillErrors] = event_count_t'(top_reg_events_i.mq.fill_error);
    event_count[CntStaleDrops] = event_count_t'(top_reg_events_i.mq.stale_drop);
    event_count[CntFillProtocolErrors] = event_count_t'(top_reg_events_i.mq.fill_protocol_error);
  end

  // Register the events first, so every counter adds from flops. Events of a
  // frozen cycle or of a clearing cycle are dropped here.
  assign counter_clear = cmd_write & write_cmd.clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else if (freeze_q || counter_clear) begin
      event_q <= '0;
    end else begin
      event_q <= event_count;
    end
  end

  // Step the counters

  for (genvar n = 0; n < NumCounters; n++) begin : g_counter
    logic [EventCountWidth:0] low_sum;
    lo_upper_t lo_upper;
    lo_upper_t lo_upper_next;
    logic hi_carry;
    counter_half_t hi_next;
    logic counter_en;

    // Add the count to the low bits only and let its carry select the
    // incremented upper bits and high half, which are formed from flops
    assign low_sum = {1'b0, counter_q[n].lo[EventCountWidth-1:0]} + {1'b0, event_q[n]};
    assign lo_upper = counter_q[n].lo[CounterHalfWidth-1:EventCountWidth];
    assign lo_upper_next = low_sum[EventCountWidth] ? lo_upper + lo_upper_t'(1) : lo_upper;
    assign hi_carry = low_sum[EventCountWidth] & (&lo_upper);
    assign hi_next = hi_carry ? counter_q[n].hi + counter_half_t'(1) : counter_q[n].hi;

    assign counter_sum[n].hi = hi_next;
    assign counter_sum[n].lo = {lo_upper_next, low_sum[EventCountWidth-1:0]};
    assign counter_en = counter_clear | (event_q[n] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[n] <= '0;
      end else if (counter_en) begin
        counter_q[n] <= counter_clear ? '0 : counter_sum[n];
      end
    end
  end

  // Hold the high half for CNT_HI

  // Load the high half at the end of the transfer from its setup sample, so
  // the pair stays whole even when the access phase waits through reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (cnt_lo_read) begin
      hold_q <= read_high_q;
    end
  end

endmodule
