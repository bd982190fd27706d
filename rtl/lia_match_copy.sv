module lia_match_copy
  import lia_pkg::*;
#(
    parameter int WINDOW_MAX = MAX_WINDOW,
    parameter int BIN_W = BIN_ADDR_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [   PHASE_W-1:0] i_phase,
    input  logic       [ BX_FREE_W-1:0] i_bx_free,
    input  logic       [ LATENCY_W-1:0] i_latency,
    input  logic       [  WINDOW_W-1:0] i_window,
    input  logic       [PRE_BINS_W-1:0] i_pre_bins,
    input  dump_mode_e                  i_dump_mode,
    input  logic                        i_notice_data,
    output logic       [  WINDOW_W-1:0] o_window,
    output logic       [PRE_BINS_W-1:0] o_pre_bins,
    output dump_mode_e                  o_dump_mode,
    output logic       [       BIN_W:0] o_write_ptr,
    output logic                        o_copy,
    output logic       [     BIN_W-1:0] o_copy_slot,
    output logic       [ BX_FREE_W-1:0] o_bin,
    output logic                        o_bin_valid,
    output logic                        o_bin_bypass
);

  localparam logic [PHASE_W-1:0] LOAD_PHASE = 3'd3;
  localparam logic [PHASE_W-1:0] DECIDE_PHASE = 3'd4;
  localparam int LEFT_W = $clog2(WINDOW_MAX);
  localparam int REACH_W = LATENCY_W + 2;
  localparam int AGE_W = BX_FREE_W;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [WINDOW_W-1:0] WINDOW_LIMIT = WINDOW_W'(WINDOW_MAX);

  typedef struct packed {
    logic [LATENCY_W-1:0]  latency;
    logic [WINDOW_W-1:0]   window;
    logic [PRE_BINS_W-1:0] pre_bins;
    dump_mode_e            dump_mode;
  } engine_t;

  // reset window clamped as a loaded one would be
  localparam logic [WINDOW_W-1:0] WINDOW_RESET =
      (CFG_DEFAULT.window > WINDOW_LIMIT) ? WINDOW_LIMIT : CFG_DEFAULT.window;
  localparam logic [PRE_BINS_W-1:0] PRE_BINS_RESET =
      (WINDOW_W'(CFG_DEFAULT.pre_bins) >= WINDOW_RESET) ?
      PRE_BINS_W'(WINDOW_RESET - WINDOW_W'(1'b1)) : CFG_DEFAULT.pre_bins;

  localparam engine_t ENGINE_RESET = '{
      latency: CFG_DEFAULT.l1a_latency,
      window: WINDOW_RESET,
      pre_bins: PRE_BINS_RESET,
      dump_mode: CFG_DEFAULT.dump_mode
  };

  engine_t engine_nxt;
  engine_t engine_q;
  engine_t [2:0] engine_vote;
  logic [2:0] engine_load;

  logic [LEFT_W-1:0] left_q;
  logic [2:0][LEFT_W-1:0] left_vote;
  logic [2:0][LEFT_W-1:0] left_d;
  logic window_open;
  logic decide;
  logic copy_nxt;

  logic [BIN_W:0] write_ptr_q;
  logic [2:0][BIN_W:0] write_ptr_vote;
  logic [2:0][BIN_W:0] write_ptr_d;
  logic [2:0] write_ptr_load;

  logic [REACH_W-1:0] reach;
  logic [AGE_W-1:0] age_r;

  // corrections of readout pointers are not configuration upsets and are not counted
  /* verilator lint_off UNUSEDSIGNAL */
  logic engine_upset;
  logic left_upset;
  logic write_ptr_upset;
  /* verilator lint_on UNUSEDSIGNAL */

  // window and pre-bins as they act
  always_comb begin
    engine_nxt.latency   = i_latency;
    engine_nxt.dump_mode = i_dump_mode;
    if (i_window == '0) begin
      engine_nxt.window = WINDOW_W'(1'b1);
    end else if (i_window > WINDOW_LIMIT) begin
      engine_nxt.window = WINDOW_LIMIT;
    end else begin
      engine_nxt.window = i_window;
    end
    if (WINDOW_W'(i_pre_bins) >= engine_nxt.window) begin
      engine_nxt.pre_bins = PRE_BINS_W'(engine_nxt.window - WINDOW_W'(1'b1));
    end else begin
      engine_nxt.pre_bins = i_pre_bins;
    end
  end

  // copy decision
  // A new window always ends after every open one because all open windows share its length, so the
  // bins left to copy are simply the new window minus the bin copied now.
  assign window_open = (left_q != '0);
  assign decide = (i_phase == DECIDE_PHASE);
  assign copy_nxt = i_notice_data || window_open;

  // each copy of the engine state steps from its own vote
  for (genvar k = 0; k < 3; k++) begin : g_copy
    logic copy_window_open;

    assign copy_window_open = (left_vote[k] != '0);

    // settings reload only between windows
    assign engine_load[k]   = (i_phase == LOAD_PHASE) && !copy_window_open;

    always_comb begin
      if (i_notice_data) begin
        left_d[k] = LEFT_W'(engine_vote[k].window - WINDOW_W'(1'b1));
      end else if (copy_window_open) begin
        left_d[k] = left_vote[k] - LEFT_W'(1'b1);
      end else begin
        left_d[k] = '0;
      end
    end

    // bin slot pointer, one lap bit above the slot
    assign write_ptr_load[k] = decide && (i_notice_data || copy_window_open);
    assign write_ptr_d[k] = write_ptr_vote[k] + (BIN_W + 1)'(1'b1);
  end

  lia_tmr_reg #(
      .WIDTH($bits(engine_t)),
      .RESET_VALUE(ENGINE_RESET)
  ) u_engine (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(engine_load),
      .i_d({3{engine_nxt}}),
      .o_q(engine_q),
      .o_vote(engine_vote),
      .o_mismatch(engine_upset)
  );

  lia_tmr_reg #(
      .WIDTH(LEFT_W),
      .RESET_VALUE('0)
  ) u_left (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load({3{decide}}),
      .i_d(left_d),
      .o_q(left_q),
      .o_vote(left_vote),
      .o_mismatch(left_upset)
  );

  lia_tmr_reg #(
      .WIDTH(BIN_W + 1),
      .RESET_VALUE('0)
  ) u_write_ptr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(write_ptr_load),
      .i_d(write_ptr_d),
      .o_q(write_ptr_q),
      .o_vote(write_ptr_vote),
      .o_mismatch(write_ptr_upset)
  );

  // bx since reset, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (i_phase == LAST_PHASE && age_r != AGE_MAX) begin
      age_r <= age_r + AGE_W'(1'b1);
    end
  end

  // bin read this BX, held until the next decision
  assign reach = REACH_W'(engine_q.latency) + REACH_W'(engine_q.pre_bins) + REACH_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_copy <= 1'b0;
      o_copy_slot <= '0;
      o_bin <= '0;
      o_bin_valid <= 1'b0;
      o_bin_bypass <= 1'b0;
    end else if (decide) begin
      o_copy <= copy_nxt;
      o_copy_slot <= write_ptr_q[BIN_W-1:0];
      o_bin <= i_bx_free - BX_FREE_W'(reach);
      o_bin_valid <= (REACH_W'(age_r) >= reach);
      o_bin_bypass <= (engine_q.latency == '0) && (engine_q.pre_bins == '0);
    end
  end

  assign o_window = engine_q.window;
  assign o_pre_bins = engine_q.pre_bins;
  assign o_dump_mode = engine_q.dump_mode;
  assign o_write_ptr = write_ptr_q;

`ifndef SYNTHESIS
  a_notice_at_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_notice_data |-> decide);

  a_left_below_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_open |-> WINDOW_W'(left_q) < engine_q.window);

  a_engine_held_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      window_open
  ) |-> $stable(
      engine_q
  ));

  a_engine_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> engine_q.window >= WINDOW_W'(1'b1) && engine_q.window <= WINDOW_LIMIT &&
      WINDOW_W'(engine_q.pre_bins) < engine_q.window);

  a_bypass_bin_of_last_bx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bin_bypass && i_phase > DECIDE_PHASE |-> o_bin == i_bx_free - BX_FREE_W'(1'b1));
`endif

endmodule
