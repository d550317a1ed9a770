// Desert-BPU shared types

package dbp_pkg;

  // Addresses
  localparam int unsigned PcWidth = 38;
  localparam int unsigned OffsetWidth = 4;
  localparam int unsigned ChunkWidth = PcWidth - OffsetWidth;
  localparam int unsigned ChunkHalfwords = 16;
  localparam int unsigned LastOffset = ChunkHalfwords - 1;

  typedef logic [PcWidth-1:0] pc_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [ChunkHalfwords-1:0] halfword_mask_t;

  // Fetch target queue
  localparam int unsigned FtqDepth = 64;
  localparam int unsigned FtqIdxWidth = 6;
  localparam int unsigned FtqPtrWidth = FtqIdxWidth + 1;

  typedef logic [FtqIdxWidth-1:0] ftq_idx_t;
  typedef logic [FtqPtrWidth-1:0] ftq_ptr_t;

  // Branch slots per block
  localparam int unsigned NumSlots = 2;

  // Main BTB
  localparam int unsigned BtbSets = 512;
  localparam int unsigned BtbSetWidth = 9;
  localparam int unsigned BtbWays = 4;
  localparam int unsigned BtbWayWidth = 2;
  localparam int unsigned BtbTagWidth = 16;
  localparam int unsigned BtbAllocBufDepth = 4;

  typedef logic [BtbSetWidth-1:0] btb_set_t;
  typedef logic [BtbWayWidth-1:0] btb_way_t;
  typedef logic [BtbTagWidth-1:0] btb_tag_t;

  // Bimodal base
  localparam int unsigned BimRows = 512;
  localparam int unsigned BimRowWidth = 9;
  localparam int unsigned BimCtrWidth = 2;
  localparam logic [BimCtrWidth-1:0] BimCtrInit = 2'b01;

  typedef logic [BimRowWidth-1:0] bim_row_t;
  typedef logic [BimCtrWidth-1:0] bim_ctr_t;
  typedef bim_ctr_t [ChunkHalfwords-1:0] bim_ctr_row_t;

  // Micro-BTB
  localparam int unsigned UbtbEntries = 32;
  localparam int unsigned UbtbIdxWidth = 5;

  // Initialization sweep
  localparam int unsigned SweepRows = 512;
  localparam int unsigned SweepRowWidth = 9;

  typedef logic [SweepRowWidth-1:0] sweep_row_t;

  // Control-flow instruction kinds
  typedef enum logic [2:0] {
    CfiNone    = 3'd0,
    CfiCond    = 3'd1,
    CfiJump    = 3'd2,
    CfiIjump   = 3'd3,
    CfiCall    = 3'd4,
    CfiRet     = 3'd5,
    CfiPopPush = 3'd6,
    CfiIcall   = 3'd7
  } cfi_kind_e;

  localparam int unsigned NumCfiKinds = 8;

  // Allocation LFSRs of TAGE and the ITP, Fibonacci with taps 16, 14, 13 and 11
  localparam int unsigned LfsrWidth = 16;

  function automatic logic [LfsrWidth-1:0] alloc_lfsr_step(logic [LfsrWidth-1:0] lfsr);
    return {lfsr[LfsrWidth-2:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  endfunction

  // TAGE tagged tables
  localparam int unsigned TageTables = 6;
  localparam int unsigned TageRows = 512;
  localparam int unsigned TageIdxWidth = 9;
  localparam int unsigned TageTagMax = 13;
  localparam int unsigned TageCtrWidth = 3;
  localparam int unsigned TageUsefulWidth = 2;
  localparam int unsigned TageProvWidth = 3;
  localparam int unsigned TageAltCtrWidth = 4;
  localparam int unsigned TageFailCtrWidth = 8;
  localparam int unsigned TageLfsrWidth = LfsrWidth;
  localparam logic [TageLfsrWidth-1:0] TageLfsrSeed = 16'hACE1;
  localparam logic [TageCtrWidth-1:0] TageCtrInit = 3'b111;
  localparam logic [TageAltCtrWidth-1:0] TageAltCtrInit = 4'd8;

  typedef logic [TageIdxWidth-1:0] tage_idx_t;
  typedef logic [TageTagMax-1:0] tage_tag_t;
  typedef logic [TageCtrWidth-1:0] tage_ctr_t;
  typedef logic [TageProvWidth-1:0] tage_prov_t;

  // History length of tagged table i, counted from 0 for T1
  function automatic int unsigned tage_hist_len(int unsigned table_idx);
    int unsigned length;
    case (table_idx)
      0: length = 4;
      1: length = 11;
      2: length = 30;
      3: length = 84;
      4: length = 232;
      default: length = 640;
    endcase
    return length;
  endfunction

  // Tag width of tagged table i, counted from 0 for T1
  function automatic int unsigned tage_tag_width(int unsigned table_idx);
    return 8 + table_idx;
  endfunction

  // Indirect target predictor tables
  localparam int unsigned ItpTables = 5;
  localparam int unsigned ItpRows = 256;
  localparam int unsigned ItpIdxWidth = 8;
  localparam int unsigned ItpTagMax = 13;
  localparam int unsigned ItpConfWidth = 2;
  localparam int unsigned ItpProvWidth = 3;
  localparam int unsigned ItpFailCtrWidth = 8;
  localparam int unsigned ItpLfsrWidth = LfsrWidth;
  localparam logic [ItpLfsrWidth-1:0] ItpLfsrSeed = 16'h9E37;

  typedef logic [ItpIdxWidth-1:0] itp_idx_t;
  typedef logic [ItpTagMax-1:0] itp_tag_t;
  typedef logic [ItpConfWidth-1:0] itp_conf_t;
  typedef logic [ItpProvWidth-1:0] itp_prov_t;

  // History length of ITP table i, counted from 0 for T1
  function automatic int unsigned itp_hist_len(int unsigned table_idx);
    int unsigned length;
    case (table_idx)
      0: length = 4;
      1: length = 14;
      2: length = 51;
      3: length = 180;
      default: length = 640;
    endcase
    return length;
  endfunction

  // Tag width of ITP table i, counted from 0 for T1
  function automatic int unsigned itp_tag_width(int unsigned table_idx);
    return 9 + table_idx;
  endfunction

  // Path history
  localparam int unsigned PathWidth = 16;
  localparam int unsigned PathStepBits = 2;

  typedef logic [PathWidth-1:0] path_t;

  // Taken target of one block, shifted into the path history
  typedef struct packed {
    logic taken;
    pc_t target;
  } path_step_t;

  // Positions of each table's folds in a history checkpoint, which stores
  // them without their pad bits
  function automatic int unsigned tage_fold_offset(int unsigned table_idx);
    int unsigned offset;
    offset = 0;
    for (int unsigned lower = 0; lower < table_idx; lower++) begin
      offset += TageIdxWidth + 2 * tage_tag_width(lower) - 1;
    end
    return offset;
  endfunction

  function automatic int unsigned itp_fold_offset(int unsigned table_idx);
    int unsigned offset;
    offset = 0;
    for (int unsigned lower = 0; lower < table_idx; lower++) begin
      offset += ItpIdxWidth + 2 * itp_tag_width(lower) - 1;
    end
    return offset;
  endfunction

  // Global history
  localparam int unsigned GhrLen = 1024;
  localparam int unsigned GhrPtrWidth = 10;
  localparam int unsigned HistOutBits = 6;

  typedef logic [GhrPtrWidth-1:0] ghr_ptr_t;

  // Folded histories of one table, unused upper bits zero
  typedef struct packed {
    logic [TageIdxWidth-1:0] idx;
    logic [TageTagMax-1:0] tag;
    logic [TageTagMax-2:0] tag_short;
  } fold_t;

  typedef fold_t [TageTables-1:0] folds_t;

  // Folded histories of one ITP table, unused upper tag bits zero
  typedef struct packed {
    logic [ItpIdxWidth-1:0] idx;
    logic [ItpTagMax-1:0] tag;
    logic [ItpTagMax-2:0] tag_short;
  } itp_fold_t;

  typedef itp_fold_t [ItpTables-1:0] itp_folds_t;

  // History snapshot taken before a block shifts
  typedef struct packed {
    ghr_ptr_t head;
    folds_t folds;
    logic [TageTables-1:0][HistOutBits-1:0] outgoing;
    itp_folds_t itp_folds;
    logic [ItpTables-1:0][HistOutBits-1:0] itp_outgoing;
    path_t path;
  } hist_snap_t;

  // Slot layout kept for the redirect restore
  typedef struct packed {
    logic [NumSlots-1:0] valid;
    offset_t [NumSlots-1:0] offset;
    logic [NumSlots-1:0] cond;
  } slot_layout_t;

  // Accepted redirect as seen by the speculative units
  typedef struct packed {
    logic valid;
    ftq_idx_t idx;
    offset_t offset;
    cfi_kind_e kind;
    logic taken;
    logic rvc;
    logic voided;
    pc_t pc;
    pc_t target;
  } restore_t;

  // TAGE training meta
  typedef struct packed {
    tage_idx_t idx;
    tage_tag_t tag;
  } tage_row_meta_t;

  typedef struct packed {
    tage_prov_t provider;
    tage_prov_t alt;
    tage_ctr_t provider_ctr;
    logic provider_taken;
    logic alt_taken;
    logic tage_taken;
  } tage_slot_meta_t;

  typedef struct packed {
    tage_row_meta_t [TageTables-1:0] row;
    tage_slot_meta_t [NumSlots-1:0] slot;
  } tage_meta_t;

  // TAGE result of one block at s2
  typedef struct packed {
    logic [NumSlots-1:0] taken;
    tage_meta_t meta;
  } tage_s2_t;

  // ITP entry as written by training, tag bits above the table's width zero.
  // The sweep clears valid, and only a valid entry can hit.
  typedef struct packed {
    itp_tag_t tag;
    pc_t target;
    itp_conf_t conf;
    logic valid;
  } itp_entry_t;

  // ITP training meta. With no provider the provider target is zero, and
  // with no alternate the alternate target is the BTB target of the block's
  // indirect slot (zero when it has none).
  typedef struct packed {
    itp_idx_t [ItpTables-1:0] idx;
    itp_tag_t [ItpTables-1:0] tag;
    itp_prov_t provider;
    itp_prov_t alt;
    itp_conf_t provider_conf;
    pc_t provider_target;
    pc_t alt_target;
  } itp_meta_t;

  // ITP result of one block at s2: the target from a tagged table, if any
  typedef struct packed {
    logic hit;
    pc_t target;
    itp_meta_t meta;
  } itp_s2_t;

  // Loop predictor
  localparam int unsigned LoopEntries = 32;
  localparam int unsigned LoopIdxWidth = 5;
  localparam int unsigned LoopTagWidth = 16;
  localparam int unsigned LoopCountWidth = 10;
  localparam int unsigned LoopConfWidth = 2;
  localparam int unsigned LoopAgeWidth = 3;

  typedef logic [LoopIdxWidth-1:0] loop_idx_t;
  typedef logic [LoopTagWidth-1:0] loop_tag_t;
  typedef logic [LoopCountWidth-1:0] loop_count_t;

  // Loop lookup of one slot, registered into s2
  typedef struct packed {
    logic hit;
    loop_idx_t idx;
    logic confident;
    logic taken;
  } loop_slot_t;

  typedef loop_slot_t [NumSlots-1:0] loop_s2_t;

  // Loop training meta
  typedef struct packed {
    logic [NumSlots-1:0] used;
    logic [NumSlots-1:0] taken;
  } loop_meta_t;

  // Return address stack
  localparam int unsigned RasDepth = 16;
  localparam int unsigned RasPtrWidth = 4;
  localparam int unsigned RasCountWidth = 5;

  typedef enum logic [1:0] {
    RasNone    = 2'd0,
    RasPush    = 2'd1,
    RasPop     = 2'd2,
    RasPopPush = 2'd3
  } ras_op_e;

  // Global history bits of one block, first slot in bit 0
  typedef struct packed {
    logic [1:0] count;
    logic [NumSlots-1:0] bits;
  } hist_bits_t;

  // Block prediction as seen by fetch and the micro-BTB
  typedef struct packed {
    pc_t next_pc;
    offset_t end_offset;
    logic taken;
    cfi_kind_e kind;
    logic rvc;
    hist_bits_t hist;
  } block_pred_t;

  // Fetch request payload
  typedef struct packed {
    ftq_idx_t idx;
    pc_t start_pc;
    offset_t end_offset;
    logic taken;
    cfi_kind_e kind;
    logic rvc;
    pc_t next_pc;
  } fetch_req_t;

  // Redirect payload from execute
  typedef struct packed {
    ftq_idx_t idx;
    offset_t offset;
    cfi_kind_e kind;
    logic taken;
    logic rvc;
    logic replay;
    logic empty;
    pc_t target;
  } redirect_t;

  // Taken control-flow instruction that ended a committed block
  typedef struct packed {
    logic valid;
    offset_t offset;
    cfi_kind_e kind;
    logic rvc;
    pc_t target;
  } cfi_t;

  // Commit payload from the reorder buffer
  typedef struct packed {
    ftq_idx_t idx;
    halfword_mask_t cond_mask;
    cfi_t taken_cfi;
  } commit_t;

  // Main BTB entry as stored
  typedef struct packed {
    logic valid;
    btb_tag_t tag;
    offset_t offset;
    cfi_kind_e kind;
    logic rvc;
    pc_t target;
  } btb_entry_t;

  localparam int unsigned BtbEntryWidth = $bits(btb_entry_t);

  // Branch slot found by the BTB lookup
  typedef struct packed {
    logic valid;
    offset_t offset;
    cfi_kind_e kind;
    logic rvc;
    pc_t target;
    btb_way_t way;
  } btb_slot_t;

  // BTB lookup result at s1
  typedef struct packed {
    btb_slot_t [NumSlots-1:0] slot;
    logic third;
  } btb_lookup_t;

  // Training meta kept per queue entry
  typedef struct packed {
    btb_slot_t [NumSlots-1:0] slot;
  } btb_meta_t;

  typedef struct packed {
    bim_ctr_row_t ctr;
  } bim_meta_t;

  // Enables of the control register, as applied to one block
  typedef struct packed {
    logic itp;
    logic ras;
    logic loop;
    logic tage;
    logic ubtb;
  } ctrl_en_t;

  typedef struct packed {
    pc_t start_pc;
    ctrl_en_t en;
    btb_meta_t btb;
    bim_meta_t bim;
    tage_meta_t tage;
    loop_meta_t loop;
    itp_meta_t itp;
  } ftq_meta_t;

  localparam int unsigned FtqMetaWidth = $bits(ftq_meta_t);

  // Final prediction of one block with its slot directions
  typedef struct packed {
    pc_t start_pc;
    block_pred_t pred;
    logic [NumSlots-1:0] slot_valid;
    offset_t [NumSlots-1:0] slot_offset;
    cfi_kind_e [NumSlots-1:0] slot_kind;
    logic [NumSlots-1:0] slot_taken;
  } final_pred_t;

  // Prediction pipeline to queue
  typedef struct packed {
    logic valid;
    ftq_idx_t idx;
    pc_t start_pc;
    block_pred_t pred;
  } pred_s1_t;

  typedef struct packed {
    logic valid;
    ftq_idx_t idx;
    logic mismatch;
    block_pred_t pred;
    logic end_wide;
  } pred_s2_t;

  typedef struct packed {
    logic valid;
    ftq_idx_t idx;
    final_pred_t final_pred;
    ftq_meta_t meta;
  } pred_s3_t;

  // Accepted redirect, queue to prediction pipeline
  typedef struct packed {
    logic valid;
    pc_t target;
  } restart_t;

  // Commit broadcast to the tables at u1
  typedef struct packed {
    logic valid;
    logic train;
    ftq_idx_t idx;
    halfword_mask_t cond_mask;
    cfi_t taken_cfi;
    offset_t end_offset;
    ftq_meta_t meta;
  } update_t;

  // Dropped redirect or commit, one report for each port
  typedef struct packed {
    logic valid;
    ftq_idx_t idx;
  } err_report_t;

  typedef struct packed {
    err_report_t redirect;
    err_report_t commit;
  } err_event_t;

  // Instruction prefetch: lines, probe port and L2 port
  localparam int unsigned LineOffsetWidth = 5;
  localparam int unsigned VlineWidth = PcWidth - LineOffsetWidth;
  localparam int unsigned PlineWidth = 50;
  localparam int unsigned ProbeLatency = 2;
  localparam int unsigned ProbeFlightWidth = $clog2(ProbeLatency + 1);
  localparam int unsigned PfFilterDepth = 8;
  localparam int unsigned MqEntries = 16;
  localparam int unsigned MqIdWidth = 4;
  localparam int unsigned MqCountWidth = MqIdWidth + 1;
  localparam int unsigned MqDemandReserve = 2;
  localparam int unsigned MqRetireCycles = ProbeLatency;
  localparam int unsigned BeatWidth = 256;
  localparam int unsigned SkidDepth = 2;

  typedef logic [VlineWidth-1:0] vline_t;
  typedef logic [PlineWidth-1:0] pline_t;
  typedef logic [MqIdWidth-1:0] mq_id_t;
  typedef logic [MqCountWidth-1:0] mq_count_t;
  typedef logic [BeatWidth-1:0] beat_data_t;

  typedef enum logic [1:0] {
    ProbePresent = 2'd0,
    ProbeMissing = 2'd1,
    ProbeNoXlate = 2'd2
  } probe_outcome_e;

  // Probe response from the instruction cache
  typedef struct packed {
    probe_outcome_e outcome;
    pline_t pline;
  } probe_rsp_t;

  // Line request to the L2
  typedef struct packed {
    pline_t pline;
    mq_id_t id;
    logic   prefetch;
  } l2_req_t;

  // Fill beat from the L2
  typedef struct packed {
    mq_id_t     id;
    beat_data_t data;
    logic       last;
    logic       error;
  } l2_fill_t;

  // Refill beat to the instruction cache
  typedef struct packed {
    pline_t     pline;
    logic       beat;
    beat_data_t data;
    logic       last;
    logic       error;
    logic       demand;
  } refill_t;

  // Queue pointers that bound the prefetch scan
  typedef struct packed {
    ftq_ptr_t fetch_ptr;
    ftq_ptr_t final_ptr;
  } ftq_scan_ptrs_t;

  // Fetch fields of one entry, read by the prefetch scan
  typedef struct packed {
    pc_t     start_pc;
    offset_t end_offset;
    logic    taken;
    logic    end_wide;
  } ftq_scan_entry_t;

  // Entries freed by an accepted redirect, a cycle after it
  typedef struct packed {
    logic     valid;
    ftq_idx_t first;
    ftq_ptr_t count;
  } ftq_release_t;

  // Missing line from a probe, with the queue entry that asked for it
  typedef struct packed {
    logic     valid;
    ftq_idx_t idx;
    pline_t   pline;
  } pf_line_t;

  // Fill protocol error
  typedef struct packed {
    logic   valid;
    mq_id_t id;
  } fill_err_t;

  // Prefetch scan events
  typedef struct packed {
    logic probe;
    logic present;
    logic no_xlate;
  } pf_events_t;

  // Miss queue events
  typedef struct packed {
    logic      pf_issued;
    mq_count_t pf_flushed;
    logic      demand_miss;
    logic      demand_late;
    logic      fill_error;
    logic      stale_drop;
    logic      fill_protocol_error;
  } mq_events_t;

  // Speculative state seen by a block, for the testbench
  typedef struct packed {
    folds_t folds;
    itp_folds_t itp_folds;
    path_t path;
    logic ras_valid;
    pc_t ras_top;
    logic [NumSlots-1:0] loop_used;
  } block_obs_t;

  // Events of one cycle for the counters, with a count where a source can fire
  // for both slots
  typedef logic [1:0] slot_count_t;

  typedef struct packed {
    logic block;
    logic guess_override;
    logic [NumCfiKinds-1:0] redirect;
    logic commit;
    logic btb_alloc;
    slot_count_t tage_alloc;
    slot_count_t tage_alloc_fail;
    logic tage_useful_reset;
    slot_count_t loop_override;
    slot_count_t loop_alloc;
    logic ras_underflow;
    logic itp_provided;
    logic itp_alloc;
    logic itp_alloc_fail;
    logic itp_useful_reset;
    pf_events_t pf;
    mq_events_t mq;
  } events_t;

  // Observation points for the testbench
  typedef struct packed {
    logic s0_fire;
    ftq_idx_t s0_idx;
    logic s2_override;
    logic s3_valid;
    ftq_idx_t s3_idx;
    final_pred_t s3_final;
    block_obs_t s3_obs;
    logic u2_valid;
    ftq_idx_t u2_idx;
    logic u3_valid;
    ftq_idx_t u3_idx;
    logic sweep_busy;
    err_event_t err;
    events_t events;
    pc_t ras_top;
    logic [RasCountWidth-1:0] ras_count;
    logic pf_probe;
    ftq_idx_t pf_probe_idx;
    ftq_release_t ftq_release;
    ftq_scan_ptrs_t scan_ptrs;
  } trace_t;

  // Hashes use only part of the address
  /* verilator lint_off UNUSEDSIGNAL */

  // BTB set and tag of a chunk
  function automatic btb_set_t btb_set(pc_t pc);
    chunk_t chunk;
    chunk = pc[PcWidth-1:OffsetWidth];
    return chunk[BtbSetWidth-1:0];
  endfunction

  function automatic btb_tag_t btb_tag(pc_t pc);
    chunk_t chunk;
    chunk = pc[PcWidth-1:OffsetWidth];
    return chunk[BtbSetWidth+:BtbTagWidth] ^ btb_tag_t'(chunk[ChunkWidth-1:BtbSetWidth+BtbTagWidth]);
  endfunction

  // Bimodal row of a chunk
  function automatic bim_row_t bim_row(pc_t pc);
    chunk_t chunk;
    chunk = pc[PcWidth-1:OffsetWidth];
    return chunk[BimRowWidth-1:0] ^ chunk[BimRowWidth+:BimRowWidth];
  endfunction

  // Path history bits that ITP table i hashes
  function automatic path_t itp_path_mask(int unsigned table_idx, path_t path);
    int unsigned length;
    length = itp_hist_len(table_idx);
    return (length >= PathWidth) ? path : path & path_t'((1 << length) - 1);
  endfunction

  // Two bits folded from the low eight bits of a taken target
  function automatic logic [PathStepBits-1:0] path_bits(pc_t target);
    return target[1:0] ^ target[3:2] ^ target[5:4] ^ target[7:6];
  endfunction

  // Path history after one block
  function automatic path_t path_shift(path_t path, path_step_t step);
    return step.taken ? {path[PathWidth-PathStepBits-1:0], path_bits(step.target)} : path;
  endfunction

  // Start of the next chunk
  function automatic pc_t next_chunk_pc(pc_t pc);
    return {pc[PcWidth-1:OffsetWidth] + chunk_t'(1), offset_t'(0)};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
