// Instruction miss queue

module dbp_mq
  import dbp_pkg::*;
#(
    parameter  int unsigned Entries   = MqEntries,
    parameter  int unsigned LineWidth = PlineWidth,
    parameter  int unsigned DataWidth = BeatWidth,
    localparam int unsigned IdWidth   = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   ic_bpu_miss_valid_i,
    output logic   bpu_ic_miss_ready_o,
    input  pline_t ic_bpu_miss_i,

    input  pf_line_t                        pf_mq_line_i,
    input  logic     [ProbeFlightWidth-1:0] pf_mq_inflight_i,
    input  logic                            pf_mq_due_i,
    output logic                            mq_pf_room_o,
    output logic                            mq_pf_inval_o,

    input ftq_release_t ftq_mq_release_i,

    output logic    bpu_l2_req_valid_o,
    input  logic    l2_bpu_req_ready_i,
    output l2_req_t bpu_l2_req_o,

    input  logic     l2_bpu_fill_valid_i,
    output logic     bpu_l2_fill_ready_o,
    input  l2_fill_t l2_bpu_fill_i,

    output logic    bpu_ic_refill_valid_o,
    input  logic    ic_bpu_refill_ready_i,
    output refill_t bpu_ic_refill_o,

    input  logic ic_bpu_inval_valid_i,
    output logic bpu_ic_inval_ready_o,

    output mq_events_t mq_reg_events_o,
    output fill_err_t  mq_reg_err_o
);

  localparam int unsigned CountWidth = IdWidth + 1;
  localparam int unsigned SpareWidth = CountWidth + 1;
  localparam int unsigned RetireWidth = (MqRetireCycles > 1) ? $clog2(MqRetireCycles) : 1;
  localparam int unsigned SkidPtrWidth = (SkidDepth > 1) ? $clog2(SkidDepth) : 1;
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);

  typedef enum logic [2:0] {
    StateFree     = 3'd0,
    StateWait     = 3'd1,
    StateIssued   = 3'd2,
    StateFill1    = 3'd3,
    StateFilled   = 3'd4,
    StateRetiring = 3'd5
  } state_e;

  typedef logic [Entries-1:0] mask_t;
  typedef logic [IdWidth-1:0] id_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic signed [SpareWidth-1:0] spare_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [RetireWidth-1:0] retire_t;
  typedef logic [SkidPtrWidth-1:0] skid_ptr_t;
  typedef logic [SkidCountWidth-1:0] skid_count_t;

  typedef struct packed {
    state_e   state;
    line_t    line;
    ftq_idx_t idx;
    logic     demand;
    logic     prefetch;
    logic     stale;
    logic     error;
    retire_t  retire;
  } entry_t;

  // Decision of the compare stage, written in the next cycle
  typedef struct packed {
    logic     open;
    logic     merge;
    id_t      entry;
    line_t    pline;
    logic     demand;
    ftq_idx_t idx;
  } write_t;

  // Beat in the skid buffer, data kept apart
  typedef struct packed {
    id_t  id;
    logic beat;
    logic last;
    logic error;
  } beat_t;

  localparam retire_t RetireLast = retire_t'(MqRetireCycles - 1);
  localparam spare_t RoomSpare = spare_t'(1 + MqDemandReserve);
  localparam skid_ptr_t SkidLast = skid_ptr_t'(SkidDepth - 1);

  function automatic mask_t onehot(id_t id);
    mask_t mask;
    mask = '0;
    mask[id] = 1'b1;
    return mask;
  endfunction

  function automatic id_t encode(mask_t mask);
    id_t id;
    id = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (mask[entry]) begin
        id = id | id_t'(entry);
      end
    end
    return id;
  endfunction

  entry_t entry_q[Entries];
  entry_t entry_d[Entries];
  mask_t older_q[Entries];
  count_t free_count_q;
  write_t write_w_q;
  logic req_valid_q;
  l2_req_t req_q;
  beat_t skid_q[SkidDepth];
  data_t skid_data_q[SkidDepth];
  skid_ptr_t skid_rd_q;
  skid_ptr_t skid_wr_q;
  skid_count_t skid_count_q;
  logic mid_line_q;
  logic inval_seen_q;
  logic demand_wait_q;

  // Decode the entry states
  mask_t free_mask;
  mask_t wait_mask;
  mask_t issued_mask;
  mask_t fill1_mask;
  mask_t filled_mask;
  mask_t retiring_mask;
  mask_t demand_mask;
  mask_t stale_mask;
  pline_t [Entries-1:0] line_table;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_mask[entry]     = entry_q[entry].state == StateFree;
      wait_mask[entry]     = entry_q[entry].state == StateWait;
      issued_mask[entry]   = entry_q[entry].state == StateIssued;
      fill1_mask[entry]    = entry_q[entry].state == StateFill1;
      filled_mask[entry]   = entry_q[entry].state == StateFilled;
      retiring_mask[entry] = entry_q[entry].state == StateRetiring;
      demand_mask[entry]   = entry_q[entry].demand;
      stale_mask[entry]    = entry_q[entry].stale;
      line_table[entry]    = pline_t'(entry_q[entry].line);
    end
  end

  // Count the entries to spare
  spare_t spare;
  logic   miss_ready;

  assign spare = spare_t'(free_count_q) - spare_t'(write_w_q.open) - spare_t'(pf_mq_inflight_i);
  assign miss_ready = rst_ni && !pf_mq_due_i && spare >= spare_t'(1);
  assign bpu_ic_miss_ready_o = miss_ready;
  assign mq_pf_room_o = spare >= RoomSpare && !demand_wait_q;

  // Compare the new line with the queue
  logic   miss_fire;
  logic   valid_c;
  line_t  line_c;
  mask_t  match_c;
  logic   write_match_c;
  mask_t  merge_hit_c;
  mask_t  block_hit_c;
  logic   drop_c;
  logic   merge_c;
  logic   open_c;
  mask_t  free_pick_c;
  mask_t  demand_keep_c;
  mask_t  merge_keep;
  write_t write_d;

  assign miss_fire = ic_bpu_miss_valid_i && miss_ready;
  assign valid_c = miss_fire || pf_mq_line_i.valid;

  // Select the line with the due flop rather than the demand handshake, to keep
  // the miss valid off the compares. The demand ready is low while a response is due.
  assign line_c = pf_mq_due_i ? line_t'(pf_mq_line_i.pline) : line_t'(ic_bpu_miss_i);

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      match_c[entry] = !free_mask[entry] && entry_q[entry].line == line_c;
    end
  end

  // A prefetch also matches a merge in W, whose entry may have turned stale
  // in the cycle before its demand flag is written
  assign write_match_c = (write_w_q.open || write_w_q.merge) && write_w_q.pline == line_c;
  assign merge_hit_c = match_c & ~stale_mask & ~retiring_mask;
  assign block_hit_c = match_c & ~(stale_mask & ~demand_mask);
  assign drop_c = valid_c && !miss_fire && (write_match_c || block_hit_c != '0);
  assign merge_c = miss_fire && ((write_w_q.open && write_match_c) || merge_hit_c != '0);
  assign open_c = valid_c && !drop_c && !merge_c;

  // Pick the lowest free entry other than the one W opens
  always_comb begin
    mask_t candidates;
    candidates  = free_mask & ~(write_w_q.open ? onehot(write_w_q.entry) : '0);
    free_pick_c = candidates & (~candidates + mask_t'(1));
  end

  // Keep the entries that a demand line in C or W names
  assign demand_keep_c = miss_fire ? match_c : '0;
  assign merge_keep = write_w_q.merge ? onehot(write_w_q.entry) : '0;

  always_comb begin
    write_d        = '0;
    write_d.open   = open_c;
    write_d.merge  = merge_c;
    write_d.pline  = line_c;
    write_d.demand = miss_fire;
    write_d.idx    = pf_mq_due_i ? pf_mq_line_i.idx : '0;
    if (open_c) begin
      write_d.entry = encode(free_pick_c);
    end else if (write_w_q.open && write_match_c) begin
      write_d.entry = write_w_q.entry;
    end else begin
      write_d.entry = encode(merge_hit_c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_w_q <= '0;
    end else begin
      write_w_q.open  <= write_d.open;
      write_w_q.merge <= write_d.merge;
      if (valid_c) begin
        write_w_q.entry  <= write_d.entry;
        write_w_q.pline  <= write_d.pline;
        write_w_q.demand <= write_d.demand;
        write_w_q.idx    <= write_d.idx;
      end
    end
  end

  // Free entries on a redirect or an invalidation
  logic  inval_fire;
  logic  inval_ready;
  mask_t release_hit;
  mask_t inval_hit;
  mask_t redirect_free;
  mask_t inval_free;
  mask_t stale_set;

  assign inval_fire = ic_bpu_inval_valid_i && inval_ready;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      ftq_idx_t offset;
      offset = entry_q[entry].idx - ftq_mq_release_i.first;
      release_hit[entry] = ftq_mq_release_i.valid && wait_mask[entry] && entry_q[entry].prefetch
                        && !demand_mask[entry] && ftq_ptr_t'(offset) < ftq_mq_release_i.count
                        && !merge_keep[entry];
    end
  end

  assign inval_hit = inval_fire ? wait_mask & ~demand_mask & ~merge_keep : '0;
  assign redirect_free = release_hit & ~demand_keep_c;
  assign inval_free = inval_hit & ~demand_keep_c;
  assign stale_set = inval_fire ? issued_mask | fill1_mask | filled_mask : '0;

  // Issue demand entries first, then the oldest
  logic  req_free;
  mask_t eligible;
  mask_t pool;
  mask_t pick;
  logic  issue_load;
  id_t   issue_entry;

  assign req_free = !req_valid_q || l2_bpu_req_ready_i;
  assign eligible = wait_mask & ~redirect_free & ~inval_free;
  assign pool = (eligible & demand_mask) != '0 ? eligible & demand_mask : eligible;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      mask_t older;
      for (int unsigned other = 0; other < Entries; other++) begin
        older[other] = older_q[other][entry];
      end
      pick[entry] = pool[entry] && (pool & older) == '0;
    end
  end

  assign issue_load  = req_free && pool != '0;
  assign issue_entry = encode(pick);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      if (req_free) begin
        req_valid_q <= issue_load;
      end
      if (issue_load) begin
        req_q.pline    <= pline_t'(entry_q[issue_entry].line);
        req_q.id       <= mq_id_t'(issue_entry);
        req_q.prefetch <= !entry_q[issue_entry].demand;
      end
    end
  end

  assign bpu_l2_req_valid_o = req_valid_q;
  assign bpu_l2_req_o = req_q;

  // Accept fill beats from the L2
  logic fill_ready;
  logic fill_fire;
  logic fill_known;
  id_t fill_entry;
  state_e fill_state;
  logic fill_unasked;
  logic fill_legal;
  logic fill_bad;

  assign fill_ready = rst_ni && skid_count_q < skid_count_t'(SkidDepth);
  assign bpu_l2_fill_ready_o = fill_ready;
  assign fill_fire = l2_bpu_fill_valid_i && fill_ready;

  // Refuse IDs past the last entry, which only a queue smaller than the ID space can see
  if (Entries < (1 << MqIdWidth)) begin : g_id_check
    assign fill_known = l2_bpu_fill_i.id < mq_id_t'(Entries);
  end else begin : g_id_full
    assign fill_known = 1'b1;
  end

  assign fill_entry = id_t'(l2_bpu_fill_i.id);
  assign fill_state = entry_q[fill_entry].state;
  // The L2 cannot answer the request it has not taken yet
  assign fill_unasked = req_valid_q && req_q.id == l2_bpu_fill_i.id;

  assign fill_legal = fill_fire && fill_known && !fill_unasked
                   && ((fill_state == StateIssued && !l2_bpu_fill_i.last)
                       || (fill_state == StateFill1 && l2_bpu_fill_i.last));
  assign fill_bad = fill_fire && !fill_legal;

  // Present the head of the skid buffer
  beat_t skid_head;
  logic  skid_head_valid;
  id_t   skid_head_id;
  logic  head_stale;
  logic  head_merge;
  logic  first_held;
  logic  refill_valid;
  logic  refill_fire;
  logic  head_drop;
  logic  skid_pop;
  logic  last_leave;

  assign skid_head = skid_q[skid_rd_q];
  assign skid_head_valid = skid_count_q != '0;
  assign skid_head_id = skid_head.id;
  assign head_stale = stale_mask[skid_head_id];

  // Hold the head while W merges a demand miss into its entry, so that the
  // last beat leaves with the demand flag that covers the merged miss
  assign head_merge = write_w_q.merge && write_w_q.entry == skid_head_id;
  assign first_held = !skid_head.beat && inval_seen_q;
  assign refill_valid = skid_head_valid && !head_stale && !head_merge && !first_held;
  assign head_drop = skid_head_valid && head_stale && !head_merge;
  assign refill_fire = refill_valid && ic_bpu_refill_ready_i;
  assign skid_pop = refill_fire || head_drop;
  assign last_leave = skid_pop && skid_head.last;

  assign bpu_ic_refill_valid_o = refill_valid;
  assign bpu_ic_refill_o = '{
          pline: line_table[skid_head_id],
          beat: skid_head.beat,
          data: beat_data_t'(skid_data_q[skid_rd_q]),
          last: skid_head.last,
          error: skid_head.error,
          demand: demand_mask[skid_head_id]
      };

  // Invalidations only between lines and never beside a first beat
  assign inval_ready = rst_ni && !mid_line_q && !(refill_valid && !skid_head.beat);
  assign bpu_ic_inval_ready_o = inval_ready;
  assign mq_pf_inval_o = inval_fire;

  // Push and pop the skid buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_rd_q    <= '0;
      skid_wr_q    <= '0;
      skid_count_q <= '0;
      for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
        skid_q[slot] <= '0;
      end
    end else begin
      if (fill_legal) begin
        skid_q[skid_wr_q] <= '{
            id: fill_entry,
            beat: l2_bpu_fill_i.last,
            last: l2_bpu_fill_i.last,
            error: l2_bpu_fill_i.error
        };
        skid_wr_q <= skid_wr_q == SkidLast ? '0 : skid_wr_q + skid_ptr_t'(1);
      end
      if (skid_pop) begin
        skid_rd_q <= skid_rd_q == SkidLast ? '0 : skid_rd_q + skid_ptr_t'(1);
      end
      if (fill_legal != skid_pop) begin
        skid_count_q <= fill_legal ? skid_count_q + skid_count_t'(1) : skid_count_q - skid_count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_legal) begin
      skid_data_q[skid_wr_q] <= data_t'(l2_bpu_fill_i.data);
    end
  end

  // Find the entries that each stage acts on
  mask_t open_hit;
  mask_t fill_hit;
  mask_t leave_hit;
  mask_t issue_hit;

  assign open_hit  = write_w_q.open ? onehot(write_w_q.entry) : '0;
  assign fill_hit  = fill_legal ? onehot(fill_entry) : '0;
  assign leave_hit = last_leave ? onehot(skid_head_id) : '0;
  assign issue_hit = issue_load ? onehot(issue_entry) : '0;

  // Step the entry states
  mask_t entry_load;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      entry_d[entry] = entry_q[entry];
      entry_load[entry] = open_hit[entry] || merge_keep[entry] || stale_set[entry]
                       || fill_hit[entry];

      if (open_hit[entry]) begin
        entry_d[entry] = '{
            state: StateWait,
            line: write_w_q.pline,
            idx: write_w_q.idx,
            demand: write_w_q.demand,
            prefetch: !write_w_q.demand,
            stale: 1'b0,
            error: 1'b0,
            retire: '0
        };
      end else begin
        if (stale_set[entry]) begin
          entry_d[entry].stale = 1'b1;
        end
        if (fill_hit[entry]) begin
          entry_d[entry].error = entry_q[entry].error || l2_bpu_fill_i.error;
        end

        case (entry_q[entry].state)
          StateWait: begin
            // Enable on the raw frees and a free request register, to keep the
            // demand match and the age select off the enable
            entry_load[entry] = entry_load[entry] || release_hit[entry] || inval_hit[entry]
                             || req_free;
            if (redirect_free[entry] || inval_free[entry]) begin
              entry_d[entry].state = StateFree;
            end else if (issue_hit[entry]) begin
              entry_d[entry].state = StateIssued;
            end
          end
          StateIssued: begin
            if (fill_hit[entry]) begin
              entry_d[entry].state = StateFill1;
            end
          end
          StateFill1: begin
            if (fill_hit[entry]) begin
              entry_d[entry].state = StateFilled;
            end
          end
          StateFilled: begin
            entry_load[entry] = entry_load[entry] || leave_hit[entry];
            if (leave_hit[entry] && refill_fire) begin
              entry_d[entry].state  = entry_q[entry].error ? StateFree : StateRetiring;
              entry_d[entry].retire = RetireLast;
            end else if (leave_hit[entry] && entry_q[entry].demand) begin
              // Send a stale demand line out again with fresh flags
              entry_d[entry].state = StateWait;
              entry_d[entry].stale = 1'b0;
              entry_d[entry].error = 1'b0;
            end else if (leave_hit[entry]) begin
              entry_d[entry].state = StateFree;
            end
          end
          StateRetiring: begin
            entry_load[entry] = 1'b1;
            if (inval_fire || entry_q[entry].retire == '0) begin
              entry_d[entry].state = StateFree;
            end else begin
              entry_d[entry].retire = entry_q[entry].retire - retire_t'(1);
            end
          end
          default: begin
            entry_d[entry].state = StateFree;
            entry_load[entry] = 1'b1;
          end
        endcase

        if (merge_keep[entry]) begin
          entry_d[entry].demand = 1'b1;
        end
      end
    end
  end

  // Count the free entries of the next cycle
  // Count as if every release and invalidation went ahead, and take one back
  // when the demand line in C keeps its entry, to keep the miss valid off the
  // adder. WAIT entries hold unique lines, so that line keeps at most one.
  mask_t  free_next;
  count_t free_count_all;
  count_t free_count_less;
  logic   free_kept;
  count_t free_count_d;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      case (entry_q[entry].state)
        StateFree: free_next[entry] = 1'b1;
        StateWait: free_next[entry] = release_hit[entry] || inval_hit[entry];
        StateIssued, StateFill1: free_next[entry] = 1'b0;
        StateFilled: begin
          free_next[entry] = leave_hit[entry]
                          && (refill_fire ? entry_q[entry].error : !entry_q[entry].demand);
        end
        StateRetiring: free_next[entry] = inval_fire || entry_q[entry].retire == '0;
        default: free_next[entry] = 1'b1;
      endcase
      free_next[entry] = free_next[entry] && !open_hit[entry];
    end
  end

  always_comb begin
    free_count_all = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_count_all = free_count_all + count_t'(free_next[entry]);
    end
  end

  assign free_count_less = free_count_all - count_t'(1);
  assign free_kept = ((release_hit | inval_hit) & demand_keep_c) != '0;
  assign free_count_d = free_kept ? free_count_less : free_count_all;

  // Load an entry only when a stage acts on it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= count_t'(Entries);
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        entry_q[entry] <= '0;
      end
    end else begin
      free_count_q <= free_count_d;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (entry_load[entry]) begin
          entry_q[entry] <= entry_d[entry];
        end
      end
    end
  end

  // Make an opened entry the youngest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        older_q[entry] <= '0;
      end
    end else if (write_w_q.open) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (id_t'(entry) == write_w_q.entry) begin
          older_q[entry] <= '0;
        end else begin
          older_q[entry][write_w_q.entry] <= 1'b1;
        end
      end
    end
  end

  // Track the refill port and waiting misses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_line_q    <= 1'b0;
      inval_seen_q  <= 1'b0;
      demand_wait_q <= 1'b0;
    end else begin
      if (refill_fire) begin
        mid_line_q <= !skid_head.last;
      end
      inval_seen_q  <= ic_bpu_inval_valid_i;
      demand_wait_q <= ic_bpu_miss_valid_i && !miss_ready;
    end
  end

  // Report events and the fill error
  mq_events_t events_d;
  count_t flushed;
  mask_t late_mask;

  assign late_mask = (issued_mask | fill1_mask | filled_mask) & ~demand_mask;

  always_comb begin
    flushed = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      flushed = flushed + count_t'(redirect_free[entry]);
    end
  end

  always_comb begin
    events_d = '0;
    events_d.pf_issued = req_valid_q && l2_bpu_req_ready_i && req_q.prefetch;
    events_d.pf_flushed = mq_count_t'(flushed);
    events_d.demand_miss = miss_fire;
    events_d.demand_late = write_w_q.merge && late_mask[write_w_q.entry];
    events_d.fill_error = fill_legal && l2_bpu_fill_i.last
                       && (entry_q[fill_entry].error || l2_bpu_fill_i.error);
    events_d.stale_drop = head_drop && skid_head.last;
    events_d.fill_protocol_error = fill_bad;
  end

  assign mq_reg_events_o = events_d;
  assign mq_reg_err_o.valid = fill_bad;
  assign mq_reg_err_o.id = l2_bpu_fill_i.id;

endmodule
