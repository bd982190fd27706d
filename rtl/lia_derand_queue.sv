module lia_derand_queue
  import lia_pkg::*;
#(
    parameter int QUEUE_DEPTH = DESC_DEPTH,
    parameter int DATA_DEPTH = MAX_DATA_EVENTS,
    parameter int BUSY_THRESHOLD = BUSY_LEVEL,
    parameter int BIN_W = BIN_ADDR_W
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [   PHASE_W-1:0] i_phase,
    // only the l1a fields of the record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bx_rec_t                        i_bx_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_upset_flag,
    input  logic          [  WINDOW_W-1:0] i_window,
    input  logic          [PRE_BINS_W-1:0] i_pre_bins,
    input  dump_mode_e                     i_dump_mode,
    input  logic          [       BIN_W:0] i_write_ptr,
    input  logic          [       BIN_W:0] i_fill_ptr,
    output logic                           o_notice_data,
    output logic                           o_desc_valid,
    output desc_t                          o_desc,
    input  logic                           i_event_done,
    output logic          [ PENDING_W-1:0] o_pending,
    output logic                           o_busy,
    output match_events_t                  o_events
);

  localparam logic [PHASE_W-1:0] NOTICE_PHASE = 3'd4;
  localparam int QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int DATA_ADDR_W = $clog2(DATA_DEPTH);
  localparam int DATA_COUNT_W = DATA_ADDR_W + 1;
  localparam int PTR_W = BIN_W + 1;
  localparam logic [PENDING_W-1:0] QUEUE_SIZE = PENDING_W'(QUEUE_DEPTH);
  localparam logic [PENDING_W-1:0] BUSY_PENDING = PENDING_W'(BUSY_THRESHOLD);
  localparam logic [DATA_COUNT_W-1:0] DATA_SIZE = DATA_COUNT_W'(DATA_DEPTH);
  localparam logic [PTR_W-1:0] BIN_SIZE = PTR_W'(2 ** BIN_W);
  localparam logic [PTR_W-1:0] PTR_ONE = PTR_W'(1'b1);

  typedef struct packed {
    logic [QUEUE_ADDR_W-1:0] desc_head;
    logic [QUEUE_ADDR_W-1:0] desc_tail;
    logic [PENDING_W-1:0]    pending;
    logic [DATA_ADDR_W-1:0]  data_head;
    logic [DATA_ADDR_W-1:0]  data_tail;
    logic [DATA_COUNT_W-1:0] data_pending;
  } queue_state_t;

  queue_state_t state_q;
  queue_state_t [2:0] state_vote;
  queue_state_t [2:0] state_d;

  logic notice;
  logic queue_full;
  logic data_full;
  logic notice_lost;
  logic notice_overflow;
  logic create;
  logic release_data;
  logic lost_r;
  logic [PENDING_W-1:0] pending_nxt;

  desc_t desc_new;
  desc_t desc_mem[QUEUE_DEPTH];
  desc_t desc_head;
  logic [PTR_W-1:0] data_end_mem[DATA_DEPTH];
  logic [PTR_W-1:0] fill_behind;
  logic head_ready;
  logic desc_valid_nxt;

  // notice classification
  assign notice = (i_phase == NOTICE_PHASE) && i_bx_rec.l1a;
  assign queue_full = (state_q.pending == QUEUE_SIZE);
  assign data_full = (state_q.data_pending == DATA_SIZE);
  assign notice_lost = notice && queue_full;
  assign notice_overflow = notice && !queue_full && data_full;
  assign o_notice_data = notice && !queue_full && !data_full;
  assign create = notice && !queue_full;
  assign release_data = i_event_done && !o_desc.overflow;

  // new descriptor
  always_comb begin
    desc_new.l1a_number = i_bx_rec.l1a_number;
    desc_new.bxn = i_bx_rec.bxn;
    desc_new.overflow = data_full;
    desc_new.lost = lost_r;
    desc_new.bx0_error = i_bx_rec.bx0_error_flag;
    desc_new.upset = i_upset_flag;
    desc_new.window = i_window;
    desc_new.pre_bins = i_pre_bins;
    desc_new.dump_mode = i_dump_mode;
    desc_new.first_bin = '0;
    desc_new.first_bin[BIN_W-1:0] = i_write_ptr[BIN_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (create) begin
      desc_mem[state_q.desc_tail] <= desc_new;
    end
    if (o_notice_data) begin
      data_end_mem[state_q.data_tail] <= i_write_ptr + PTR_W'(i_window);
    end
  end

  // pointers and counts
  // A release in the cycle of a notice is applied after the notice is classified, so the leaving event
  // still counts as pending for it.
  function automatic queue_state_t queue_next(input queue_state_t state, input logic notice_now,
                                              input logic done, input logic release_now);
    logic add;
    logic add_data;
    queue_state_t next;

    add = notice_now && (state.pending != QUEUE_SIZE);
    add_data = add && (state.data_pending != DATA_SIZE);

    next = state;
    if (add) begin
      next.desc_tail = state.desc_tail + QUEUE_ADDR_W'(1'b1);
    end
    if (done) begin
      next.desc_head = state.desc_head + QUEUE_ADDR_W'(1'b1);
    end
    next.pending = state.pending + PENDING_W'(add) - PENDING_W'(done);
    if (add_data) begin
      next.data_tail = state.data_tail + DATA_ADDR_W'(1'b1);
    end
    if (release_now) begin
      next.data_head = state.data_head + DATA_ADDR_W'(1'b1);
    end
    next.data_pending = state.data_pending + DATA_COUNT_W'(add_data) - DATA_COUNT_W'(release_now);
    return next;
  endfunction

  assign pending_nxt = state_q.pending + PENDING_W'(create) - PENDING_W'(i_event_done);

  // each copy steps from its own vote, and with nothing to do its next state is its vote
  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign state_d[k] = queue_next(state_vote[k], notice, i_event_done, release_data);
  end

  // corrections of readout pointers are not configuration upsets and are not counted
  /* verilator lint_off UNUSEDSIGNAL */
  logic state_upset;
  /* verilator lint_on UNUSEDSIGNAL */

  lia_tmr_reg #(
      .WIDTH($bits(queue_state_t)),
      .RESET_VALUE('0)
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(state_d),
      .o_q(state_q),
      .o_vote(state_vote),
      .o_mismatch(state_upset)
  );

  // lost flag for the next descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
    end else if (notice_lost) begin
      lost_r <= 1'b1;
    end else if (create) begin
      lost_r <= 1'b0;
    end
  end

  // head descriptor
  // A data event is ready once the fill pointer has reached its end, which the lap bit of the
  // pointers tells apart from a full lap because fewer bins than the buffer holds are ever filled past
  // it.
  assign desc_head = desc_mem[state_q.desc_head];
  assign fill_behind = i_fill_ptr - data_end_mem[state_q.data_head];
  assign head_ready = desc_head.overflow || !fill_behind[PTR_W-1];
  assign desc_valid_nxt = (state_q.pending != '0) && !i_event_done && head_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_desc_valid <= 1'b0;
    end else begin
      o_desc_valid <= desc_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_desc <= '0;
    end else if (desc_valid_nxt && !o_desc_valid) begin
      o_desc <= desc_head;
    end
  end

  // busy and event pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_busy   <= 1'b0;
      o_events <= '0;
    end else begin
      o_busy <= (pending_nxt >= BUSY_PENDING);
      o_events.l1a_with_data <= o_notice_data;
      o_events.overflow <= notice_overflow;
      o_events.lost <= notice_lost;
    end
  end

  assign o_pending = state_q.pending;

`ifndef SYNTHESIS
  logic [PTR_W-1:0] data_first_mem[DATA_DEPTH];
  logic [PTR_W-1:0] write_ahead;

  always_ff @(posedge i_clk) begin
    if (o_notice_data) begin
      data_first_mem[state_q.data_tail] <= i_write_ptr;
    end
  end

  assign write_ahead = i_write_ptr - data_first_mem[state_q.data_head];

  a_done_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_done |-> o_desc_valid);

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      o_desc_valid
  ) && !$past(
      i_event_done
  ) |-> o_desc_valid && $stable(
      o_desc
  ));

  a_pending_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_q.pending <= QUEUE_SIZE
      && state_q.data_pending <= DATA_SIZE
      && PENDING_W'(state_q.data_pending) <= state_q.pending);

  a_desc_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_q.desc_tail - state_q.desc_head == QUEUE_ADDR_W'(state_q.pending));

  a_data_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_q.data_tail - state_q.data_head == DATA_ADDR_W'(state_q.data_pending));

  a_release_data_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_data |-> state_q.data_pending != '0);

  // the bin write pointer never passes the first bin of the oldest pending event with data
  a_write_behind_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_q.data_pending != '0 |-> write_ahead <= BIN_SIZE);

  a_fill_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_ptr - i_fill_ptr <= PTR_ONE);

  a_busy_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_busy == (state_q.pending >= BUSY_PENDING));
`endif

endmodule
