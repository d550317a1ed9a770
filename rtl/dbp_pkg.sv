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
    CfiPopPush = 3'd6
  } cfi_kind_e;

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
    hist_bits_t hist;
  } block_pred_t;

  // Fetch request payload
  typedef struct packed {
    ftq_idx_t idx;
    pc_t start_pc;
    offset_t end_offset;
    logic taken;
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

  typedef struct packed {
    pc_t start_pc;
    btb_meta_t btb;
    bim_meta_t bim;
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
    logic override;
    block_pred_t pred;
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
    ftq_idx_t idx;
    halfword_mask_t cond_mask;
    cfi_t taken_cfi;
    offset_t end_offset;
    ftq_meta_t meta;
  } update_t;

  // Dropped redirect or commit
  typedef enum logic [1:0] {
    ErrNone         = 2'd0,
    ErrRedirectIdx  = 2'd1,
    ErrCommitIdx    = 2'd2
  } err_kind_e;

  typedef struct packed {
    logic valid;
    err_kind_e kind;
    ftq_idx_t idx;
  } err_event_t;

  // Observation points for the testbench
  typedef struct packed {
    logic s0_fire;
    ftq_idx_t s0_idx;
    logic s2_override;
    logic s3_valid;
    ftq_idx_t s3_idx;
    final_pred_t s3_final;
    logic u2_valid;
    ftq_idx_t u2_idx;
    logic u3_valid;
    ftq_idx_t u3_idx;
    logic sweep_busy;
    err_event_t err;
  } trace_t;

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

  // Start of the next chunk
  function automatic pc_t next_chunk_pc(pc_t pc);
    return {pc[PcWidth-1:OffsetWidth] + chunk_t'(1), offset_t'(0)};
  endfunction

endpackage
