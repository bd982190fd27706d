module lia_derand_queue_check
  import lia_pkg::*;
#(
    parameter int QUEUE_DEPTH = DESC_DEPTH,
    parameter int DATA_DEPTH = MAX_DATA_EVENTS,
    parameter int BUSY_THRESHOLD = BUSY_LEVEL,
    parameter int WINDOW_MAX = MAX_WINDOW,
    parameter int BIN_W = BIN_ADDR_W
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [PHASE_W-1:0] NOTICE_PHASE = 3'd4;
  localparam int QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = QUEUE_ADDR_W + 1;
  localparam int PTR_W = BIN_W + 1;
  localparam int DATA_ADDR_W = $clog2(DATA_DEPTH);
  localparam int DATA_COUNT_W = DATA_ADDR_W + 1;
  localparam logic [PENDING_W-1:0] QUEUE_SIZE = PENDING_W'(QUEUE_DEPTH);
  localparam logic [PENDING_W-1:0] BUSY_PENDING = PENDING_W'(BUSY_THRESHOLD);
  localparam logic [DATA_COUNT_W-1:0] DATA_SIZE = DATA_COUNT_W'(DATA_DEPTH);
  localparam logic [PTR_W-1:0] BIN_SIZE = PTR_W'(2 ** BIN_W);

  // environment
  logic    [PHASE_W-1:0] phase_r;
  bx_rec_t               bx_rec;
  logic                  upset_flag;
  logic                  event_done;
  logic    [  PTR_W-1:0] fill_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + PHASE_W'(1'b1);
    end
  end

  always_comb begin
    bx_rec = '0;
    bx_rec.l1a = i_stim[0];
    bx_rec.l1a_number = i_stim[31:8];
    bx_rec.bxn = i_stim[43:32];
    bx_rec.bx0_error_flag = i_stim[1];
  end

  assign upset_flag = i_stim[2];

  // the formatter ends only an offered event
  logic  desc_valid;
  desc_t desc;

  assign event_done = desc_valid && (&i_stim[7:4]);

  logic [LATENCY_W-1:0] latency;
  logic [WINDOW_W-1:0] window_cfg;
  logic [PRE_BINS_W-1:0] pre_bins_cfg;
  dump_mode_e dump_mode_cfg;

  assign latency = i_stim[52:44];
  assign window_cfg = i_stim[58:53];
  assign pre_bins_cfg = i_stim[63:59];
  assign dump_mode_cfg = dump_mode_e'(i_stim[65:64]);

  // copy engine and queue
  logic notice_data;
  logic [WINDOW_W-1:0] window;
  logic [PRE_BINS_W-1:0] pre_bins;
  dump_mode_e dump_mode;
  logic [PTR_W-1:0] write_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic copy;
  logic [BIN_W-1:0] copy_slot;
  logic [BX_FREE_W-1:0] bin;
  logic bin_valid;
  logic bin_bypass;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PENDING_W-1:0] pending;
  logic busy;
  match_events_t events;

  lia_match_copy #(
      .WINDOW_MAX(WINDOW_MAX),
      .BIN_W(BIN_W)
  ) u_copy (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase_r),
      .i_bx_free(i_stim[75:66]),
      .i_latency(latency),
      .i_window(window_cfg),
      .i_pre_bins(pre_bins_cfg),
      .i_dump_mode(dump_mode_cfg),
      .i_notice_data(notice_data),
      .o_window(window),
      .o_pre_bins(pre_bins),
      .o_dump_mode(dump_mode),
      .o_write_ptr(write_ptr),
      .o_copy(copy),
      .o_copy_slot(copy_slot),
      .o_bin(bin),
      .o_bin_valid(bin_valid),
      .o_bin_bypass(bin_bypass)
  );

  lia_derand_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .DATA_DEPTH(DATA_DEPTH),
      .BUSY_THRESHOLD(BUSY_THRESHOLD),
      .BIN_W(BIN_W)
  ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase_r),
      .i_bx_rec(bx_rec),
      .i_upset_flag(upset_flag),
      .i_window(window),
      .i_pre_bins(pre_bins),
      .i_dump_mode(dump_mode),
      .i_write_ptr(write_ptr),
      .i_fill_ptr(fill_ptr_r),
      .o_notice_data(notice_data),
      .o_desc_valid(desc_valid),
      .o_desc(desc),
      .i_event_done(event_done),
      .o_pending(pending),
      .o_busy(busy),
      .o_events(events)
  );

  // The bin buffer fills each copied bin within its BX, so the fill pointer lags the write pointer by
  // at most one bin and catches up before the next decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_ptr_r <= '0;
    end else if (phase_r == NOTICE_PHASE || (i_stim[76] && fill_ptr_r != write_ptr)) begin
      fill_ptr_r <= write_ptr;
    end
  end

  // expected classification of every l1a
  logic notice;
  logic [PENDING_W-1:0] model_pending_r;
  logic [DATA_COUNT_W-1:0] model_data_r;
  logic model_lost_r;
  logic expect_create;
  logic expect_data;
  logic expect_overflow;
  logic expect_lost;
  logic release_data;

  assign notice = (phase_r == NOTICE_PHASE) && bx_rec.l1a;
  assign expect_create = notice && model_pending_r != QUEUE_SIZE;
  assign expect_data = expect_create && model_data_r != DATA_SIZE;
  assign expect_overflow = expect_create && model_data_r == DATA_SIZE;
  assign expect_lost = notice && model_pending_r == QUEUE_SIZE;

  // event kinds in creation order, indexed by the creation count
  logic [COUNT_W-1:0] created_r;
  logic [COUNT_W-1:0] released_r;
  logic [QUEUE_DEPTH-1:0] is_data_r;

  assign release_data = event_done && is_data_r[released_r[QUEUE_ADDR_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_pending_r <= '0;
      model_data_r <= '0;
      model_lost_r <= 1'b0;
      created_r <= '0;
      released_r <= '0;
      is_data_r <= '0;
    end else begin
      model_pending_r <= model_pending_r + PENDING_W'(expect_create) - PENDING_W'(event_done);
      model_data_r <= model_data_r + DATA_COUNT_W'(expect_data) - DATA_COUNT_W'(release_data);
      created_r <= created_r + COUNT_W'(expect_create);
      released_r <= released_r + COUNT_W'(event_done);
      if (expect_create) begin
        is_data_r[created_r[QUEUE_ADDR_W-1:0]] <= expect_data;
      end
      if (expect_lost) begin
        model_lost_r <= 1'b1;
      end else if (expect_create) begin
        model_lost_r <= 1'b0;
      end
    end
  end

  // first bins of the pending data events, oldest first
  logic [PTR_W-1:0] first_bin_r[DATA_DEPTH];
  logic [DATA_ADDR_W-1:0] data_head_r;
  logic [DATA_ADDR_W-1:0] data_tail_r;
  logic [PTR_W-1:0] oldest_first;
  logic [PTR_W-1:0] write_ahead;
  logic copy_decision;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_head_r <= '0;
      data_tail_r <= '0;
    end else begin
      if (expect_data) begin
        first_bin_r[data_tail_r] <= write_ptr;
        data_tail_r <= data_tail_r + DATA_ADDR_W'(1'b1);
      end
      if (release_data) begin
        data_head_r <= data_head_r + DATA_ADDR_W'(1'b1);
      end
    end
  end

  assign oldest_first  = first_bin_r[data_head_r];
  assign write_ahead   = write_ptr - oldest_first;
  assign copy_decision = u_copy.decide && u_copy.copy_nxt;

  // one event, picked during reset, followed from its l1a to its release
  logic [COUNT_W-1:0] track_index_r;
  logic track_pending_r;
  desc_t track_desc_r;
  desc_t expect_desc;
  logic track_create;
  logic track_release;

  always_comb begin
    expect_desc.l1a_number = bx_rec.l1a_number;
    expect_desc.bxn = bx_rec.bxn;
    expect_desc.overflow = !expect_data;
    expect_desc.lost = model_lost_r;
    expect_desc.bx0_error = bx_rec.bx0_error_flag;
    expect_desc.upset = upset_flag;
    expect_desc.window = window;
    expect_desc.pre_bins = pre_bins;
    expect_desc.dump_mode = dump_mode;
    expect_desc.first_bin = '0;
    expect_desc.first_bin[BIN_W-1:0] = write_ptr[BIN_W-1:0];
  end

  assign track_create  = expect_create && created_r == track_index_r;
  assign track_release = event_done && released_r == track_index_r && track_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_index_r <= i_stim[122+:COUNT_W];
      track_pending_r <= 1'b0;
      track_desc_r <= '0;
    end else begin
      if (track_create) begin
        track_pending_r <= 1'b1;
        track_desc_r <= expect_desc;
      end
      if (track_release) begin
        track_pending_r <= 1'b0;
      end
    end
  end

  // Invariants that tie the queue to the model. They hold in every state reached from reset and
  // make the unbounded proof inductive.
  localparam logic [PTR_W-1:0] SPAN_MAX = PTR_W'(WINDOW_MAX);

  logic copies_agree;
  logic counts_match;
  logic slots_match;
  logic track_match;
  logic head_match;
  logic bins_ordered;
  logic head_ready_held;
  logic [PENDING_W-1:0] data_slots;
  logic [COUNT_W-1:0] track_offset;
  logic [PTR_W-1:0] end_at[DATA_DEPTH];
  logic [PTR_W-1:0] first_at[DATA_DEPTH];
  logic [PTR_W-1:0] newest_end;
  logic [PTR_W-1:0] newest_first;
  logic [PTR_W-1:0] span;
  logic [PTR_W-1:0] step;
  logic [PTR_W-1:0] head_fill;

  assign copies_agree =
      u_queue.u_state.copy_a == u_queue.u_state.copy_b
      && u_queue.u_state.copy_b == u_queue.u_state.copy_c
      && u_copy.u_engine.copy_a == u_copy.u_engine.copy_b
      && u_copy.u_engine.copy_b == u_copy.u_engine.copy_c
      && u_copy.u_left.copy_a == u_copy.u_left.copy_b
      && u_copy.u_left.copy_b == u_copy.u_left.copy_c
      && u_copy.u_write_ptr.copy_a == u_copy.u_write_ptr.copy_b
      && u_copy.u_write_ptr.copy_b == u_copy.u_write_ptr.copy_c;

  assign counts_match =
      u_queue.state_q.pending == model_pending_r
      && PENDING_W'(u_queue.state_q.data_pending) == PENDING_W'(model_data_r)
      && model_pending_r <= QUEUE_SIZE
      && model_data_r <= DATA_SIZE
      && PENDING_W'(model_data_r) <= model_pending_r
      && u_queue.state_q.desc_head == released_r[QUEUE_ADDR_W-1:0]
      && u_queue.state_q.desc_tail == created_r[QUEUE_ADDR_W-1:0]
      && PENDING_W'(COUNT_W'(created_r - released_r)) == model_pending_r
      && u_queue.state_q.data_head == data_head_r
      && u_queue.state_q.data_tail == data_tail_r
      && DATA_ADDR_W'(data_tail_r - data_head_r) == DATA_ADDR_W'(model_data_r)
      && u_queue.lost_r == model_lost_r;

  // pending slots hold the kind they were created with, and the data slots add up
  logic [QUEUE_ADDR_W-1:0] slot_offset;

  always_comb begin
    slots_match = 1'b1;
    data_slots  = '0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      slot_offset = QUEUE_ADDR_W'(slot) - released_r[QUEUE_ADDR_W-1:0];
      if (PENDING_W'(slot_offset) < model_pending_r) begin
        data_slots = data_slots + PENDING_W'(is_data_r[slot]);
        if (u_queue.desc_mem[slot].overflow == is_data_r[slot]) begin
          slots_match = 1'b0;
        end
      end
    end
    if (data_slots != PENDING_W'(model_data_r)) begin
      slots_match = 1'b0;
    end
  end

  // the followed event is pending exactly while it is in the queue, with its descriptor
  assign track_offset = track_index_r - released_r;

  always_comb begin
    track_match = track_pending_r == (PENDING_W'(track_offset) < model_pending_r);
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (track_pending_r && track_index_r[QUEUE_ADDR_W-1:0] == QUEUE_ADDR_W'(slot)
          && u_queue.desc_mem[slot] != track_desc_r) begin
        track_match = 1'b0;
      end
    end
  end

  // the offered descriptor is the head of the queue
  assign head_match = !desc_valid || (model_pending_r != '0 && desc == u_queue.desc_head);

  // bins of the pending data events, oldest first
  always_comb begin
    for (int offset = 0; offset < DATA_DEPTH; offset++) begin
      end_at[offset]   = '0;
      first_at[offset] = '0;
      for (int slot = 0; slot < DATA_DEPTH; slot++) begin
        if (DATA_ADDR_W'(data_head_r + DATA_ADDR_W'(offset)) == DATA_ADDR_W'(slot)) begin
          end_at[offset]   = u_queue.data_end_mem[slot];
          first_at[offset] = first_bin_r[slot];
        end
      end
    end
  end

  always_comb begin
    bins_ordered = 1'b1;
    newest_end   = '0;
    newest_first = '0;
    span         = '0;
    step         = '0;
    for (int offset = 0; offset < DATA_DEPTH; offset++) begin
      span = end_at[offset] - first_at[offset];
      if (DATA_COUNT_W'(offset) < model_data_r) begin
        newest_end   = end_at[offset];
        newest_first = first_at[offset];
        if (span == '0 || span > SPAN_MAX) begin
          bins_ordered = 1'b0;
        end
      end
      if (offset + 1 < DATA_DEPTH && DATA_COUNT_W'(offset + 1) < model_data_r) begin
        step = first_at[(offset+1)%DATA_DEPTH] - first_at[offset];
        if (step == '0 || step > span) begin
          bins_ordered = 1'b0;
        end
      end
    end
    if (model_data_r == '0) begin
      bins_ordered = bins_ordered && u_copy.left_q == '0;
    end else begin
      bins_ordered = bins_ordered && write_ptr == newest_end - PTR_W'(u_copy.left_q);
      if (u_copy.left_q != '0) begin
        bins_ordered = bins_ordered && newest_end - newest_first == PTR_W'(u_copy.engine_q.window);
      end
    end
    bins_ordered = bins_ordered && u_copy.engine_q.window != '0
        && u_copy.engine_q.window <= WINDOW_W'(WINDOW_MAX)
        && WINDOW_W'(u_copy.left_q) < u_copy.engine_q.window
        && write_ptr - fill_ptr_r <= PTR_W'(1'b1);
  end

  // an offered data event has all its bins filled
  assign head_fill = fill_ptr_r - end_at[0];
  assign head_ready_held = !desc_valid || desc.overflow || !head_fill[PTR_W-1];

  // a loss seen since reset, for the drain cover
  logic lost_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_seen_r <= 1'b0;
    end else if (expect_lost) begin
      lost_seen_r <= 1'b1;
    end
  end

`ifdef FORMAL
  // previous cycle
  logic rst_n_r;
  logic expect_data_r;
  logic expect_overflow_r;
  logic expect_lost_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    expect_data_r <= expect_data;
    expect_overflow_r <= expect_overflow;
    expect_lost_r <= expect_lost;
  end

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // classification, counts and busy
      assert (notice_data == expect_data);
      assert (pending == model_pending_r);
      assert (model_pending_r <= QUEUE_SIZE && model_data_r <= DATA_SIZE);
      assert (busy == (model_pending_r >= BUSY_PENDING));
      if (rst_n_r) begin
        assert (events.l1a_with_data == expect_data_r && events.overflow == expect_overflow_r
                && events.lost == expect_lost_r);
      end

      // order and contents
      if (track_release) begin
        assert (desc == track_desc_r);
      end

      // bins of pending events are never overwritten
      if (model_data_r != '0) begin
        assert (write_ahead <= BIN_SIZE);
      end
      if (model_data_r != '0 && copy_decision) begin
        assert (write_ahead < BIN_SIZE);
      end

      // invariants
      assert (copies_agree);
      assert (counts_match);
      assert (slots_match);
      assert (track_match);
      assert (head_match);
      assert (bins_ordered);
      assert (head_ready_held);

      // full, busy, overflow, loss, drain and a full bin buffer
      cover (model_pending_r == QUEUE_SIZE);
      cover (busy);
      cover (expect_overflow);
      cover (expect_lost);
      cover (lost_seen_r && model_pending_r == '0);
      cover (model_data_r != '0 && write_ahead == BIN_SIZE);
    end
  end
`else
  a_classified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notice_data == expect_data);

  a_pending_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending == model_pending_r);

  a_pending_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      model_pending_r <= QUEUE_SIZE && model_data_r <= DATA_SIZE);

  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy == (model_pending_r >= BUSY_PENDING));

  a_event_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> events.l1a_with_data == $past(
      expect_data
  ) && events.overflow == $past(
      expect_overflow
  ) && events.lost == $past(
      expect_lost
  ));

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_release |-> desc == track_desc_r);

  a_write_behind_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      model_data_r != '0 |-> write_ahead <= BIN_SIZE);

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      model_data_r != '0 && copy_decision |-> write_ahead < BIN_SIZE);

  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copies_agree);

  a_counts_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_match);

  a_slots_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_match);

  a_track_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_match);

  a_head_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_match);

  a_bins_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bins_ordered);

  a_head_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_ready_held);

  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) model_pending_r == QUEUE_SIZE);

  c_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) busy);

  c_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) expect_overflow);

  c_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) expect_lost);

  c_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lost_seen_r && model_pending_r == '0);

  c_bins_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      model_data_r != '0 && write_ahead == BIN_SIZE);
`endif

endmodule
