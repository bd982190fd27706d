module lia_fast
  import lia_common_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_bx0,
    input  logic                         i_bc_reset,
    input  logic                         i_l1a,
    input  logic                         i_resync,
    input  logic                         i_test_pulse,
    input  fast_cfg_t                    i_cfg,
    output logic         [  PHASE_W-1:0] o_phase,
    output logic         [BX_FREE_W-1:0] o_bx_free,
    output bx_rec_t                      o_bx_rec,
    output logic                         o_bx_strobe,
    output fast_events_t                 o_events
);

  // a strobe accepted at sample a reaches the dating register in cycle a+3
  localparam logic [PHASE_W-1:0] DATE_PHASE = PHASE_W'(3);
  localparam int CAND_W = BXN_W + 1;

  logic [PHASE_W-1:0] phase;
  logic [BX_FREE_W-1:0] bx_free;

  // each copy's own vote, and its next value computed from that vote
  logic [2:0][PHASE_W-1:0] phase_vote;
  logic [2:0][PHASE_W-1:0] phase_d;
  logic [2:0][BX_FREE_W-1:0] bx_free_vote;
  logic [2:0][BX_FREE_W-1:0] bx_free_d;
  logic [2:0] bx_free_load;
  logic [2:0] dating_vote;
  logic [2:0] dating_load;
  logic [2:0] date_now_copies;
  logic [2:0][BXN_W-1:0] bxn_vote;
  logic [2:0][BXN_W-1:0] bxn_d;
  logic [2:0][L1A_NUM_W-1:0] l1a_count_vote;
  logic [2:0][L1A_NUM_W-1:0] l1a_count_d;
  logic [2:0][CAND_W-1:0] cand_vote;
  logic [2:0][CAND_W-1:0] cand_d;

  // Each copy steps from its own vote, and corrections of timing state are not configuration
  // upsets, so output votes and mismatch flags that nothing reads are left open.
  /* verilator lint_off PINCONNECTEMPTY */

  // phase and free-running bx index
  for (genvar k = 0; k < 3; k++) begin : g_phase_copy
    assign phase_d[k] = phase_vote[k] + PHASE_W'(1);
    assign bx_free_load[k] = (phase_vote[k] == PHASE_W'(PHASES - 1));
    assign bx_free_d[k] = bx_free_vote[k] + BX_FREE_W'(1);
    assign dating_load[k] = (phase_vote[k] == DATE_PHASE);
    assign date_now_copies[k] = dating_load[k] && dating_vote[k];
  end

  lia_tmr_reg #(
      .WIDTH(PHASE_W),
      .RESET_VALUE('0)
  ) u_phase (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(phase_d),
      .o_q(phase),
      .o_vote(phase_vote),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(BX_FREE_W),
      .RESET_VALUE('0)
  ) u_bx_free (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(bx_free_load),
      .i_d(bx_free_d),
      .o_q(bx_free),
      .o_vote(bx_free_vote),
      .o_mismatch()
  );

  // the dating phase of bx 0 belongs to no bx, so it is skipped
  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_dating (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(dating_load),
      .i_d('1),
      .o_q(),
      .o_vote(dating_vote),
      .o_mismatch()
  );

  // strobe filters
  logic [2:0][NUM_STROBES-1:0] strobe_sync;
  logic [NUM_STROBES-1:0][2:0] strobe_samples;
  logic [NUM_STROBES-1:0] accept;
  logic [NUM_STROBES-1:0][2:0] accept_votes;
  logic [NUM_STROBES-1:0] glitch;
  logic [NUM_STROBES-1:0] too_wide;
  logic [3:0] min_width;
  logic [3:0] max_width;

  // One synchronizer per filter copy, kept as separate instances so that synthesis cannot join
  // their flops. A single synchronizer could drop a strobe: an upset there makes a one-sample dip,
  // which a minimum width of 3 or more turns into a glitch.
  for (genvar k = 0; k < 3; k++) begin : g_sync_copy
    (* keep_hierarchy = "yes" *)
    lia_sync #(
        .WIDTH(NUM_STROBES)
    ) u_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_async({i_test_pulse, i_resync, i_l1a, i_bc_reset, i_bx0}),
        .o_sync (strobe_sync[k])
    );

    for (genvar s = 0; s < NUM_STROBES; s++) begin : g_sample
      assign strobe_samples[s][k] = strobe_sync[k][s];
    end
  end

  always_comb begin
    min_width = i_cfg.strobe_min_width;
    if (min_width == 4'd0) begin
      min_width = 4'd1;
    end else if (min_width > 4'd8) begin
      min_width = 4'd8;
    end
    max_width = (i_cfg.strobe_max_width < min_width) ? min_width : i_cfg.strobe_max_width;
  end

  for (genvar s = 0; s < NUM_STROBES; s++) begin : g_strobe
    lia_fast_strobe u_strobe (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_sample(strobe_samples[s]),
        .i_min_width(min_width),
        .i_max_width(max_width),
        .o_accept(accept[s]),
        .o_accept_votes(accept_votes[s]),
        .o_glitch(glitch[s]),
        .o_too_wide(too_wide[s])
    );
  end

  // dating: acceptances of bx m arrive in cycles 8m+3 .. 8m+10
  // Copy k of the dating register takes copy k of each filter's accepted strobe and feeds copy k
  // of the counters, so that one upset in the strobe path reaches one copy of the counters at most.
  logic [2:0][NUM_STROBES-1:0] seen_vote;
  logic [2:0][NUM_STROBES-1:0] seen_d;

  for (genvar k = 0; k < 3; k++) begin : g_seen_copy
    logic [NUM_STROBES-1:0] accept_copy;

    for (genvar s = 0; s < NUM_STROBES; s++) begin : g_accept
      assign accept_copy[s] = accept_votes[s][k];
    end

    assign seen_d[k] = (dating_load[k] ? '0 : seen_vote[k]) | accept_copy;
  end

  lia_tmr_reg #(
      .WIDTH(NUM_STROBES),
      .RESET_VALUE('0)
  ) u_seen (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(seen_d),
      .o_q(),
      .o_vote(seen_vote),
      .o_mismatch()
  );

  // bx m, evaluated in phase 3 of bx m+1
  // Each copy of the counters, the error flag, the error pulse and the record takes these values
  // from its own votes, so that a transient in this logic reaches one copy at most.
  typedef struct packed {
    logic [BXN_W-1:0]     bxn;
    logic [L1A_NUM_W-1:0] l1a_count;
    logic [CAND_W-1:0]    cand;
    logic                 bx0_mismatch;
  } bx_next_t;

  // the strobe widths of the configuration are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bx_next_t bx_next(
      input logic [BXN_W-1:0] bxn_q, input logic [L1A_NUM_W-1:0] l1a_count_q,
      input logic [CAND_W-1:0] cand_q, input logic [NUM_STROBES-1:0] strobes, input fast_cfg_t cfg);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BXN_W:0] bxn_plus_one;
    logic [BXN_W:0] cand_age_plus_one;
    logic [BXN_W-1:0] bxn_base;
    logic cand_valid;
    logic cand_due;
    logic cand_keep;
    logic bx0_seen;
    logic bc_reset_seen;
    logic l1a_seen;
    logic resync_seen;
    logic bx0_match;
    logic bx0_wrong;
    logic realign;
    bx_next_t next;

    bx0_seen = strobes[STROBE_BX0];
    bc_reset_seen = strobes[STROBE_BC_RESET];
    l1a_seen = strobes[STROBE_L1A];
    resync_seen = strobes[STROBE_RESYNC];

    bxn_plus_one = {1'b0, bxn_q} + (BXN_W + 1)'(1);
    cand_valid = cand_q[BXN_W];
    cand_age_plus_one = {1'b0, cand_q[BXN_W-1:0]} + (BXN_W + 1)'(1);
    bxn_base = (bxn_plus_one >= {1'b0, cfg.orbit_length}) ? '0 : bxn_plus_one[BXN_W-1:0];
    cand_due = cand_valid && (cand_age_plus_one == {1'b0, cfg.orbit_length});
    cand_keep = cand_valid && (cand_age_plus_one < {1'b0, cfg.orbit_length});

    // a bc reset in the same bx is applied before the check
    bx0_match = bx0_seen && (bc_reset_seen || (bxn_base == cfg.bxn_offset));
    bx0_wrong = bx0_seen && !bx0_match;

    // resync clears the candidate before this bx0 is looked at
    realign = cfg.auto_resync && bx0_wrong && cand_due && !resync_seen;

    next.bxn = (bc_reset_seen || realign) ? cfg.bxn_offset : bxn_base;
    next.bx0_mismatch = bx0_wrong;

    // resync acts before an l1a of the same bx
    if (resync_seen) begin
      next.l1a_count = l1a_seen ? cfg.l1a_offset + L1A_NUM_W'(1) : cfg.l1a_offset;
    end else begin
      next.l1a_count = l1a_seen ? l1a_count_q + L1A_NUM_W'(1) : l1a_count_q;
    end

    // a resync clears only what was kept from earlier bx, so a wrong bx0 of its own bx is kept
    next.cand = '0;
    if (!cfg.auto_resync || realign || bx0_match || bc_reset_seen) begin
      next.cand = '0;
    end else if (bx0_wrong) begin
      next.cand = {1'b1, BXN_W'(0)};
    end else if (cand_keep && !resync_seen) begin
      next.cand = {1'b1, cand_age_plus_one[BXN_W-1:0]};
    end
    return next;
  endfunction

  logic [2:0] bx0_error_flag_vote;
  logic [2:0] bx0_error_flag_d;
  logic [2:0] bx0_error_d;
  bx_rec_t [2:0] record_d;

  // triplicated counters and record, loaded once per bx
  for (genvar k = 0; k < 3; k++) begin : g_bx_copy
    logic [NUM_STROBES-1:0] seen_copy;
    bx_next_t copy_next;
    bx_rec_t record;

    assign seen_copy = seen_vote[k];
    assign copy_next = bx_next(bxn_vote[k], l1a_count_vote[k], cand_vote[k], seen_copy, i_cfg);
    assign bxn_d[k] = copy_next.bxn;
    assign l1a_count_d[k] = copy_next.l1a_count;
    assign cand_d[k] = copy_next.cand;
    assign bx0_error_flag_d[k] = (bx0_error_flag_vote[k] && !seen_copy[STROBE_RESYNC])
        || copy_next.bx0_mismatch;
    assign bx0_error_d[k] = date_now_copies[k] && copy_next.bx0_mismatch;

    always_comb begin
      record = '0;
      record.bx_free = bx_free_vote[k] - BX_FREE_W'(1);
      record.bxn = copy_next.bxn;
      record.l1a = seen_copy[STROBE_L1A];
      record.l1a_number = seen_copy[STROBE_RESYNC] ? i_cfg.l1a_offset : l1a_count_vote[k];
      record.bx0 = seen_copy[STROBE_BX0];
      record.bc_reset = seen_copy[STROBE_BC_RESET];
      record.resync = seen_copy[STROBE_RESYNC];
      record.test_pulse = seen_copy[STROBE_TEST_PULSE];
      record.bx0_error_flag = bx0_error_flag_d[k];
    end

    assign record_d[k] = record;
  end

  lia_tmr_reg #(
      .WIDTH(BXN_W),
      .RESET_VALUE('1)
  ) u_bxn (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(date_now_copies),
      .i_d(bxn_d),
      .o_q(),
      .o_vote(bxn_vote),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(L1A_NUM_W),
      .RESET_VALUE(FAST_CFG_DEFAULT.l1a_offset)
  ) u_l1a_count (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(date_now_copies),
      .i_d(l1a_count_d),
      .o_q(),
      .o_vote(l1a_count_vote),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(CAND_W),
      .RESET_VALUE('0)
  ) u_cand (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(date_now_copies),
      .i_d(cand_d),
      .o_q(),
      .o_vote(cand_vote),
      .o_mismatch()
  );

  // sticky, cleared by resync
  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_bx0_error_flag (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(date_now_copies),
      .i_d(bx0_error_flag_d),
      .o_q(),
      .o_vote(bx0_error_flag_vote),
      .o_mismatch()
  );

  // record of bx m, out from phase 4 of bx m+1
  bx_rec_t bx_rec;
  logic bx0_error;

  lia_tmr_reg #(
      .WIDTH($bits(bx_rec_t)),
      .RESET_VALUE('0)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(date_now_copies),
      .i_d(record_d),
      .o_q(bx_rec),
      .o_vote(),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_bx0_error (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(bx0_error_d),
      .o_q(bx0_error),
      .o_vote(),
      .o_mismatch()
  );

  // bx strobe, loaded in the last phase and set during reset
  logic bx_strobe;

  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_bx_strobe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(bx_free_load),
      .o_q(bx_strobe),
      .o_vote(),
      .o_mismatch()
  );

  // outputs
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_phase = phase;
  assign o_bx_free = bx_free;
  assign o_bx_rec = bx_rec;
  assign o_bx_strobe = bx_strobe;

  always_comb begin
    o_events = '0;
    o_events.accepted = accept;
    o_events.glitch = glitch;
    o_events.too_wide = too_wide;
    o_events.bx0_error = bx0_error;
  end

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_phase_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase == PHASE_W'(PHASES - 1)) |=> (phase == '0));

  a_phase_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      phase != PHASE_W'(PHASES - 1) |=> phase == $past(phase) + PHASE_W'(1));

  a_bx_free_at_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bx_free != $past(
      bx_free
  )) |-> (phase == '0));

  a_record_in_phase4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      o_bx_rec != $past(o_bx_rec) |-> phase == PHASE_W'(4));

  a_bx_strobe_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bx_strobe == (phase == '0));

  a_bx0_error_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_events.bx0_error |-> (phase == PHASE_W'(4)));
`endif

endmodule
