// Fetch target queue proof harness

module dbp_ftq_formal
  import dbp_pkg::*;
#(
    parameter  int unsigned Depth     = 4,
    parameter  bit          MetaCheck = 1'b0,
    localparam int unsigned IdxWidth  = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_init_i,
    input logic sweep_busy_i,
    input logic reg_ftq_flush_i,

    input logic      ifu_bpu_req_ready_i,
    input logic      exu_bpu_redirect_valid_i,
    input redirect_t exu_bpu_redirect_i,
    input logic      rob_bpu_commit_valid_i,
    input commit_t   rob_bpu_commit_i,

    // Free choices of the prediction stages
    input logic        s2_mismatch_i,
    input pc_t         s1_start_pc_i,
    input block_pred_t s1_pred_i,
    input block_pred_t s2_pred_i,
    input final_pred_t s3_final_i,
    input ftq_meta_t   s3_meta_i
);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [IdxWidth:0] count_t;

  // ITP part and enables of the training meta
  typedef struct packed {
    ctrl_en_t  en;
    itp_meta_t itp;
  } itp_train_t;

  localparam count_t DepthCount = count_t'(Depth);

  // Queue ports
  logic req_valid;
  fetch_req_t req;
  logic flush_valid;
  ftq_idx_t flush_idx;
  logic redirect_ready;
  logic commit_ready;
  restart_t restart;
  logic room;
  logic room_last;
  ftq_idx_t pred_idx;
  update_t upd_u1;
  logic upd_u2_valid;
  ftq_idx_t upd_u2_idx;
  logic upd_u3_valid;
  ftq_idx_t upd_u3_idx;
  restore_t restore;
  err_event_t err;
  logic redirect_taken;
  cfi_kind_e redirect_kind;
  logic commit_taken;

  // Prediction stages as the stage checker requires them
  logic valid_s0_q;
  logic first_s0_q;
  logic fire_s0;
  logic valid_s1_q;
  idx_t idx_s1_q;
  logic advance_s1;
  logic valid_s2_q;
  idx_t idx_s2_q;
  logic advance_s2;
  logic override;
  logic valid_s3_q;
  idx_t idx_s3_q;
  pred_s1_t pred_s1;
  pred_s2_t pred_s2;
  pred_s3_t pred_s3;

  dbp_ftq #(
      .Depth(Depth)
  ) u_ftq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .sweep_init_i            (sweep_init_i),
      .reg_ftq_flush_i         (reg_ftq_flush_i),
      .bpu_ifu_req_valid_o     (req_valid),
      .ifu_bpu_req_ready_i     (ifu_bpu_req_ready_i),
      .bpu_ifu_req_o           (req),
      .bpu_ifu_flush_valid_o   (flush_valid),
      .bpu_ifu_flush_idx_o     (flush_idx),
      .exu_bpu_redirect_valid_i(exu_bpu_redirect_valid_i),
      .bpu_exu_redirect_ready_o(redirect_ready),
      .exu_bpu_redirect_i      (exu_bpu_redirect_i),
      .rob_bpu_commit_valid_i  (rob_bpu_commit_valid_i),
      .bpu_rob_commit_ready_o  (commit_ready),
      .rob_bpu_commit_i        (rob_bpu_commit_i),
      .ftq_pred_restart_o      (restart),
      .ftq_pred_room_o         (room),
      .ftq_pred_room_last_o    (room_last),
      .ftq_pred_idx_o          (pred_idx),
      .pred_ftq_s0_fire_i      (fire_s0),
      .pred_ftq_s1_i           (pred_s1),
      .pred_ftq_s2_i           (pred_s2),
      .pred_ftq_s3_i           (pred_s3),
      .ftq_upd_u1_o            (upd_u1),
      .ftq_upd_u2_valid_o      (upd_u2_valid),
      .ftq_upd_u2_idx_o        (upd_u2_idx),
      .ftq_upd_u3_valid_o      (upd_u3_valid),
      .ftq_upd_u3_idx_o        (upd_u3_idx),
      .ftq_restore_o           (restore),
      .ftq_err_o               (err),
      .ftq_redirect_taken_o    (redirect_taken),
      .ftq_redirect_kind_o     (redirect_kind),
      .ftq_commit_taken_o      (commit_taken)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Prediction stages

  assign override = valid_s2_q && s2_mismatch_i;
  assign fire_s0 = valid_s0_q && (room || (first_s0_q && room_last)) && !restart.valid
                && !override && !sweep_busy_i;
  assign advance_s1 = valid_s1_q && !restart.valid && !override;
  assign advance_s2 = valid_s2_q && !restart.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s0_q <= 1'b0;
      first_s0_q <= 1'b0;
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s0_q <= valid_s0_q || restart.valid;
      if (restart.valid || override || fire_s0) begin
        first_s0_q <= restart.valid;
      end
      valid_s1_q <= fire_s0;
      valid_s2_q <= advance_s1;
      valid_s3_q <= advance_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_s0) begin
      idx_s1_q <= idx_t'(pred_idx);
    end
    if (advance_s1) begin
      idx_s2_q <= idx_s1_q;
    end
    if (advance_s2) begin
      idx_s3_q <= idx_s2_q;
    end
  end

  always_comb begin
    pred_s1            = '0;
    pred_s1.valid      = advance_s1;
    pred_s1.idx        = ftq_idx_t'(idx_s1_q);
    pred_s1.start_pc   = s1_start_pc_i;
    pred_s1.pred       = s1_pred_i;

    pred_s2            = '0;
    pred_s2.valid      = valid_s2_q && !restart.valid;
    pred_s2.idx        = ftq_idx_t'(idx_s2_q);
    pred_s2.mismatch   = override;
    pred_s2.pred       = s2_pred_i;

    pred_s3            = '0;
    pred_s3.valid      = valid_s3_q && !restart.valid;
    pred_s3.idx        = ftq_idx_t'(idx_s3_q);
    pred_s3.final_pred = s3_final_i;
    pred_s3.meta       = s3_meta_i;
  end

  // Environment

  m_reset_first :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  // The sweep after reset is one of the sweeps that hold s0
  m_init_sweep :
  assume property (@(posedge clk_i) !sweep_init_i || sweep_busy_i);

  // Indices of a queue this small
  m_redirect_idx :
  assume property (@(posedge clk_i)
      exu_bpu_redirect_i.idx == ftq_idx_t'(idx_t'(exu_bpu_redirect_i.idx)));

  m_commit_idx :
  assume property (@(posedge clk_i)
      rob_bpu_commit_i.idx == ftq_idx_t'(idx_t'(rob_bpu_commit_i.idx)));

  // Reference queue

  logic redirect_fire;
  logic commit_fire;
  logic started_q;
  logic [Depth-1:0] held_q;
  idx_t oldest_q;
  count_t live_q;
  offset_t start_offset_q[Depth];

  logic commit_ok;
  idx_t redirect_idx;
  count_t redirect_age;
  logic redirect_ok;
  logic redirect_void;
  count_t corrected_age;
  idx_t corrected_idx;
  logic start;
  logic restart_expected;
  count_t override_age;
  count_t live_d;
  logic [Depth-1:0] held_d;

  assign redirect_fire = exu_bpu_redirect_valid_i && redirect_ready;
  assign commit_fire = rob_bpu_commit_valid_i && commit_ready;

  assign commit_ok = commit_fire && live_q != '0 && idx_t'(rob_bpu_commit_i.idx) == oldest_q;

  assign redirect_idx = idx_t'(exu_bpu_redirect_i.idx);
  assign redirect_age = count_t'(idx_t'(redirect_idx - oldest_q));
  assign redirect_ok = redirect_age < live_q && !(commit_ok && redirect_age == '0);
  assign redirect_void = exu_bpu_redirect_i.kind == CfiNone && exu_bpu_redirect_i.replay
                      && (exu_bpu_redirect_i.empty
                          || exu_bpu_redirect_i.offset == start_offset_q[redirect_idx]);
  assign corrected_age = redirect_age + count_t'(!redirect_void);
  assign start = redirect_fire && !started_q;
  assign corrected_idx = start ? '0 : idx_t'(oldest_q + idx_t'(corrected_age));
  assign restart_expected = start || (redirect_fire && redirect_ok);
  assign override_age = count_t'(idx_t'(idx_s2_q - oldest_q));

  // Free every entry at or past the first one that no longer holds a block
  function automatic logic [Depth-1:0] keep_below(idx_t oldest, count_t age);
    logic [Depth-1:0] keep;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      keep[entry] = count_t'(idx_t'(idx_t'(entry) - oldest)) < age;
    end
    return keep;
  endfunction

  always_comb begin
    held_d = held_q;
    live_d = live_q;
    if (start) begin
      held_d = '0;
      live_d = '0;
    end else if (restart_expected) begin
      held_d = held_q & keep_below(oldest_q, corrected_age);
      live_d = corrected_age;
    end else if (override) begin
      held_d = held_q & keep_below(oldest_q, override_age + count_t'(1));
      live_d = override_age + count_t'(1);
    end else if (fire_s0) begin
      held_d[idx_t'(pred_idx)] = 1'b1;
      live_d = live_q + count_t'(1);
    end
    if (commit_ok && !start) begin
      held_d[oldest_q] = 1'b0;
      live_d = live_d - count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      held_q    <= '0;
      oldest_q  <= '0;
      live_q    <= '0;
    end else begin
      started_q <= started_q || redirect_fire;
      held_q    <= held_d;
      live_q    <= live_d;
      if (start) begin
        oldest_q <= '0;
      end else if (commit_ok) begin
        oldest_q <= oldest_q + idx_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_s1.valid) begin
      start_offset_q[idx_s1_q] <= s1_start_pc_i[OffsetWidth-1:0];
    end
  end

  // Cycles since each entry's request was taken, counted to four
  localparam logic [2:0] TakenWait = 3'd4;

  logic [Depth-1:0] taken_q;
  logic [2:0] taken_age_q[Depth];
  logic req_fire;
  count_t flush_age;

  assign req_fire  = req_valid && ifu_bpu_req_ready_i;
  assign flush_age = count_t'(idx_t'(idx_t'(flush_idx) - oldest_q));

  for (genvar entry = 0; entry < Depth; entry++) begin : g_taken
    logic flushed;

    // A flush voids the requests of its entry and every younger one
    assign flushed = flush_valid && count_t'(idx_t'(idx_t'(entry) - oldest_q)) >= flush_age;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_q[entry]     <= 1'b0;
        taken_age_q[entry] <= '0;
      end else if (fire_s0 && idx_t'(pred_idx) == idx_t'(entry)) begin
        taken_q[entry] <= 1'b0;
      end else if (req_fire && idx_t'(req.idx) == idx_t'(entry)) begin
        taken_q[entry]     <= 1'b1;
        taken_age_q[entry] <= 3'd1;
      end else if (flushed) begin
        taken_q[entry] <= 1'b0;
      end else if (taken_age_q[entry] != TakenWait) begin
        taken_age_q[entry] <= taken_age_q[entry] + 3'd1;
      end
    end
  end

  // A redirect or commit of a live entry comes four cycles after its request
  m_redirect_after_request :
  assume property (@(posedge clk_i)
      !(redirect_fire && started_q && redirect_ok)
      || (taken_q[redirect_idx] && taken_age_q[redirect_idx] == TakenWait));

  m_commit_after_request :
  assume property (@(posedge clk_i)
      !commit_ok || (taken_q[oldest_q] && taken_age_q[oldest_q] == TakenWait));

  // Entries reserved up to a table flush pulse never train
  logic [Depth-1:0] stale_q;
  logic commit_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (reg_ftq_flush_i) begin
      stale_q <= '1;
    end else if (fire_s0) begin
      stale_q[idx_t'(pred_idx)] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    commit_stale_q <= stale_q[oldest_q] || reg_ftq_flush_i;
  end

  // Previous cycles
  logic commit_ok_q;
  idx_t commit_idx_q;
  logic upd_u1_valid_q;
  idx_t upd_u1_idx_q;
  logic upd_u2_valid_q;
  idx_t upd_u2_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ok_q    <= 1'b0;
      upd_u1_valid_q <= 1'b0;
      upd_u2_valid_q <= 1'b0;
    end else begin
      commit_ok_q    <= commit_ok && started_q;
      upd_u1_valid_q <= upd_u1.valid;
      upd_u2_valid_q <= upd_u2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    commit_idx_q <= oldest_q;
    upd_u1_idx_q <= idx_t'(upd_u1.idx);
    upd_u2_idx_q <= idx_t'(upd_u2_idx);
  end

  // Queue pointers from the design
  count_t live_count;
  count_t fetch_count;

  assign live_count  = count_t'(u_ftq.bpu_ptr_q - u_ftq.commit_ptr_q);
  assign fetch_count = count_t'(u_ftq.fetch_ptr_q - u_ftq.commit_ptr_q);

  // Ports

  a_ready :
  assert property (@(posedge clk_i)
      redirect_ready == (rst_ni && !sweep_init_i) && commit_ready == (rst_ni && !sweep_init_i));

  // Ordering

  a_live_max :
  assert property (@(posedge clk_i) !rst_ni || live_count <= DepthCount);

  a_fetch_order :
  assert property (@(posedge clk_i) !rst_ni || fetch_count <= live_count);

  a_idle_before_start :
  assert property (@(posedge clk_i)
      !rst_ni || started_q
      || (u_ftq.bpu_ptr_q == '0 && u_ftq.fetch_ptr_q == '0 && u_ftq.commit_ptr_q == '0));

  // Nothing lost or duplicated

  a_reserved_live :
  assert property (@(posedge clk_i)
      !rst_ni || (live_count == live_q && idx_t'(u_ftq.commit_ptr_q) == oldest_q
                  && held_q == keep_below(
      oldest_q, live_q
  )));

  a_reserve_free :
  assert property (@(posedge clk_i) !rst_ni || !fire_s0 || !held_q[idx_t'(pred_idx)]);

  a_reserve_in_order :
  assert property (@(posedge clk_i)
      !rst_ni || !fire_s0 || idx_t'(pred_idx) == idx_t'(oldest_q + idx_t'(live_q)));

  a_redirect_legal :
  assert property (@(posedge clk_i)
      !rst_ni || (restart.valid == restart_expected
                  && err.redirect.valid == (redirect_fire && started_q && !redirect_ok)));

  a_commit_legal :
  assert property (@(posedge clk_i)
      !rst_ni || err.commit.valid == (commit_fire && !(commit_ok && started_q)));

  a_train_reserved :
  assert property (@(posedge clk_i)
      !rst_ni || first_q
      || (upd_u1.valid == commit_ok_q && (!upd_u1.valid || idx_t'(upd_u1.idx) == commit_idx_q)));

  a_train_once :
  assert property (@(posedge clk_i)
      !rst_ni || first_q
      || (upd_u2_valid == upd_u1_valid_q && upd_u3_valid == upd_u2_valid_q
          && (!upd_u2_valid || idx_t'(upd_u2_idx) == upd_u1_idx_q)
          && (!upd_u3_valid || idx_t'(upd_u3_idx) == upd_u2_idx_q)));

  // A commit trains unless its entry was reserved up to a flush pulse or the
  // pulse comes in its u1 cycle
  a_train_flag :
  assert property (@(posedge clk_i)
      !rst_ni || first_q || upd_u1.train == (upd_u1.valid && !commit_stale_q && !reg_ftq_flush_i));

  // Progress

  logic redirect_room_q;
  logic redirect_check_q;
  idx_t redirect_target_q;
  idx_t redirect_target2_q;
  logic stalled;
  logic commit_room_q;
  logic commit_check_q;

  assign stalled = valid_s0_q && !fire_s0 && !restart.valid && !override && !sweep_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_room_q  <= 1'b0;
      redirect_check_q <= 1'b0;
      commit_room_q    <= 1'b0;
      commit_check_q   <= 1'b0;
    end else begin
      redirect_room_q  <= restart_expected && (start || corrected_age - count_t'(commit_ok) < DepthCount);
      redirect_check_q <= redirect_room_q && !restart.valid && !sweep_busy_i;
      commit_room_q    <= stalled && commit_ok && started_q
                       && live_q - count_t'(1) <= DepthCount - count_t'(first_s0_q ? 1 : 2);
      commit_check_q <= commit_room_q && fire_s0;
    end
  end

  always_ff @(posedge clk_i) begin
    redirect_target_q  <= corrected_idx;
    redirect_target2_q <= redirect_target_q;
  end

  a_redirect_s0_next :
  assert property (@(posedge clk_i)
      !rst_ni || !redirect_room_q || restart.valid || sweep_busy_i || fire_s0);

  a_redirect_request :
  assert property (@(posedge clk_i)
      !rst_ni || !redirect_check_q || (req_valid && idx_t'(req.idx) == redirect_target2_q));

  a_commit_resumes_s0 :
  assert property (@(posedge clk_i)
      !rst_ni || !commit_room_q || restart.valid || override || sweep_busy_i || fire_s0);

  a_commit_resumes_request :
  assert property (@(posedge clk_i) !rst_ni || !commit_check_q || req_valid);

  // Induction lemmas

  function automatic count_t age_of(idx_t idx, idx_t oldest);
    return count_t'(idx_t'(idx - oldest));
  endfunction

  l_started_matches :
  assert property (@(posedge clk_i) !rst_ni || started_q == u_ftq.started_q);

  l_stages_match :
  assert property (@(posedge clk_i)
      !rst_ni || (u_ftq.busy_s1_q == valid_s1_q && u_ftq.busy_s2_q == valid_s2_q
                  && (!valid_s1_q || idx_t'(u_ftq.idx_s1_q) == idx_s1_q)
                  && (!valid_s2_q || idx_t'(u_ftq.idx_s2_q) == idx_s2_q)));

  l_stages_youngest :
  assert property (@(posedge clk_i) !rst_ni || ((!valid_s1_q || (live_q != '0 && age_of(
      idx_s1_q, oldest_q
  ) == live_q - count_t'(1) && fetch_count < live_q)) &&
      (!valid_s2_q || (live_q > count_t'(valid_s1_q) && age_of(
      idx_s2_q, oldest_q
  ) == live_q - count_t'(1) - count_t'(valid_s1_q)))));

  l_stages_started :
  assert property (@(posedge clk_i) !rst_ni || valid_s0_q == started_q);

  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    offset_t model_offset;
    pc_t design_start_pc;

    assign model_offset = start_offset_q[entry];
    assign design_start_pc = u_ftq.start_pc_q[entry];

    l_start_offset_matches :
    assert property (@(posedge clk_i)
        !rst_ni || !held_q[entry] || (valid_s1_q && idx_s1_q == idx_t'(entry))
        || model_offset == design_start_pc[OffsetWidth-1:0]);

    // A request that a flush in this cycle voids may lie past the fetch pointer
    l_taken_fetched :
    assert property (@(posedge clk_i) !rst_ni || !taken_q[entry] || !held_q[entry] || age_of(
        idx_t'(entry), oldest_q
    ) < fetch_count || (flush_valid && age_of(
        idx_t'(entry), oldest_q
    ) >= flush_age));
  end

  l_trainable_matches :
  assert property (@(posedge clk_i)
      !rst_ni || (((u_ftq.trainable_q ^ ~stale_q) & held_q) == '0
                  && (!u_ftq.valid_u1_q || u_ftq.train_u1_q == !commit_stale_q)));

  l_redirect_room_state :
  assert property (@(posedge clk_i)
      !rst_ni || !redirect_room_q
      || (valid_s0_q && first_s0_q && !valid_s1_q && !valid_s2_q && live_q < DepthCount
          && fetch_count == live_count && redirect_target_q == idx_t'(oldest_q + idx_t'(live_q))));

  l_redirect_check_state :
  assert property (@(posedge clk_i)
      !rst_ni || !redirect_check_q
      || (valid_s1_q && idx_s1_q == redirect_target2_q
          && idx_t'(u_ftq.fetch_ptr_q) == redirect_target2_q));

  l_commit_room_state :
  assert property (@(posedge clk_i)
      !rst_ni || !commit_room_q
      || (valid_s0_q && live_q <= DepthCount - count_t'(first_s0_q ? 1 : 2)));

  l_commit_check_state :
  assert property (@(posedge clk_i) !rst_ni || !commit_check_q || valid_s1_q);

  // Reachability
  c_full :
  cover property (@(posedge clk_i) rst_ni && live_q == DepthCount);

  c_commit_resumes :
  cover property (@(posedge clk_i) rst_ni && commit_check_q);

  c_redirect_request :
  cover property (@(posedge clk_i) rst_ni && redirect_check_q);

  c_override :
  cover property (@(posedge clk_i) rst_ni && override);

  // Training meta

  // Leave the meta out unless asked for. The stack proof instantiates this
  // harness, and the meta memory in its cone makes that proof ten times slower.
  if (MetaCheck) begin : g_meta_check
    logic [Depth-1:0] meta_written_q;
    itp_train_t meta_ref_q[Depth];
    logic commit_written_q;
    itp_train_t commit_meta_q;
    itp_train_t upd_meta;
    count_t age_s3;
    count_t younger_s3;

    // Mark the entries that s3 wrote since their reservation
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_written_q <= '0;
      end else begin
        if (fire_s0) begin
          meta_written_q[idx_t'(pred_idx)] <= 1'b0;
        end
        if (pred_s3.valid) begin
          meta_written_q[idx_s3_q] <= 1'b1;
        end
      end
    end

    // Copy the enables and ITP meta as s3 writes them
    always_ff @(posedge clk_i) begin
      if (pred_s3.valid) begin
        meta_ref_q[idx_s3_q] <= '{en: s3_meta_i.en, itp: s3_meta_i.itp};
      end
    end

    // Take the entry's meta when its commit is accepted at u0
    always_ff @(posedge clk_i) begin
      if (commit_ok) begin
        commit_written_q <= meta_written_q[oldest_q];
        commit_meta_q    <= meta_ref_q[oldest_q];
      end
    end

    assign upd_meta = '{en: upd_u1.meta.en, itp: upd_u1.meta.itp};

    // A commit in u1 trains with the meta that s3 wrote for its entry since
    // the entry was reserved
    a_train_meta :
    assert property (@(posedge clk_i)
        !rst_ni || first_q || !upd_u1.valid || (commit_written_q && upd_meta == commit_meta_q));

    // The s3 block is the youngest after the blocks in s1 and s2
    assign age_s3 = age_of(idx_s3_q, oldest_q);
    assign younger_s3 = count_t'(valid_s1_q) + count_t'(valid_s2_q);

    l_stage_s3_youngest :
    assert property (@(posedge clk_i)
        !rst_ni || !valid_s3_q || (live_q > younger_s3 && age_s3 == live_q - count_t'(1) - younger_s3));

    // Requests of the blocks in s1 to s3 were taken too recently to commit
    l_stages_recent :
    assert property (@(posedge clk_i)
        !rst_ni || ((!valid_s1_q || !taken_q[idx_s1_q])
                    && (!valid_s2_q || !taken_q[idx_s2_q] || taken_age_q[idx_s2_q] <= 3'd1)
                    && (!valid_s3_q || !taken_q[idx_s3_q] || taken_age_q[idx_s3_q] <= 3'd2)));

    // Entries past s3 hold their meta, in the design as in the reference
    for (genvar entry = 0; entry < Depth; entry++) begin : g_meta
      ftq_meta_t design_meta;
      itp_train_t model_meta;
      logic in_stages;

      assign design_meta = u_ftq.u_meta_ram.g_flop.mem_q[entry];
      assign model_meta = meta_ref_q[entry];
      assign in_stages = (valid_s1_q && idx_s1_q == idx_t'(entry))
                      || (valid_s2_q && idx_s2_q == idx_t'(entry))
                      || (valid_s3_q && idx_s3_q == idx_t'(entry));

      l_meta_written :
      assert property (@(posedge clk_i)
          !rst_ni || !held_q[entry] || in_stages || meta_written_q[entry]);

      l_meta_matches :
      assert property (@(posedge clk_i)
          !rst_ni || !meta_written_q[entry]
          || (design_meta.en == model_meta.en && design_meta.itp == model_meta.itp));
    end

    c_train_itp :
    cover property (@(posedge clk_i) rst_ni && upd_u1.valid && upd_u1.meta.en.itp);
  end

endmodule
