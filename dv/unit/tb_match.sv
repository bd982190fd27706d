`include "lia_defines.svh"

module tb_match;
  import lia_pkg::*;
  import lia_ref_pkg::*;

  localparam int NUM_SLICES = `LIA_NUM_SLICES;
  localparam int NCH = NUM_SLICES * SLICE_CHANNELS;
  localparam int NWG = NUM_SLICES * SLICE_WIRE_GROUPS;
  localparam int WATCHDOG_BX = 200_000;

  // dut ports
  logic                           i_clk;
  logic                           i_rst_n;
  cfg_t                           i_cfg;
  logic          [   PHASE_W-1:0] i_phase;
  logic          [ BX_FREE_W-1:0] i_bx_free;
  logic          [       NCH-1:0] i_hits;
  lct_word_t                      i_lct;
  logic          [ BX_FREE_W-1:0] i_lct_bx_free;
  bx_rec_t                        i_bx_rec;
  logic                           i_upset_flag;
  logic                           o_desc_valid;
  desc_t                          o_desc;
  logic                           i_event_done;
  logic          [BIN_ADDR_W-1:0] i_sum_bin;
  bin_summary_t                   o_sum;
  logic                           i_lct_rd_req;
  logic          [BIN_ADDR_W-1:0] i_lct_rd_bin;
  logic                           o_lct_rd_valid;
  lct_word_t                      o_lct_rd_data;
  logic                           i_hit_rd_req;
  logic          [BIN_ADDR_W-1:0] i_hit_rd_bin;
  logic                           o_hit_rd_valid;
  logic          [       NCH-1:0] o_hit_rd_data;
  logic          [ PENDING_W-1:0] o_pending;
  logic                           o_busy;
  match_events_t                  o_events;

  lia_match #(
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_phase       (i_phase),
      .i_bx_free     (i_bx_free),
      .i_hits        (i_hits),
      .i_lct         (i_lct),
      .i_lct_bx_free (i_lct_bx_free),
      .i_bx_rec      (i_bx_rec),
      .i_upset_flag  (i_upset_flag),
      .o_desc_valid  (o_desc_valid),
      .o_desc        (o_desc),
      .i_event_done  (i_event_done),
      .i_sum_bin     (i_sum_bin),
      .o_sum         (o_sum),
      .i_lct_rd_req  (i_lct_rd_req),
      .i_lct_rd_bin  (i_lct_rd_bin),
      .o_lct_rd_valid(o_lct_rd_valid),
      .o_lct_rd_data (o_lct_rd_data),
      .i_hit_rd_req  (i_hit_rd_req),
      .i_hit_rd_bin  (i_hit_rd_bin),
      .o_hit_rd_valid(o_hit_rd_valid),
      .o_hit_rd_data (o_hit_rd_data),
      .o_pending     (o_pending),
      .o_busy        (o_busy),
      .o_events      (o_events)
  );

  initial begin
    i_clk = 1'b0;
    forever #2 i_clk = ~i_clk;
  end

  // stimulus state
  lia_ref_readout model;
  string test_name;
  int seed;
  int t;
  int bx;
  int failures;
  int max_failures;
  int run_bx;
  int reset_at_bx;
  bit reset_done;
  bit upset_level;
  bit bx0_error_level;
  int l1a_counter;
  bit [671:0] hits_at[int];
  bit [31:0] lct_at[int];
  bx_rec_t rec_at[int];
  cfg_t cfg_now;
  int busy_cycles;
  int cycles_total;
  int dut_overflow;
  int dut_lost;
  int dut_data;
  int carry_overflow;
  int carry_lost;
  int carry_data;

  `include "tb_match_plan.svh"
  `include "tb_match_formatter.svh"

  function automatic void fail(string text);
    failures++;
    if (failures <= max_failures) $display("ERROR t=%0d bx=%0d: %s", t, t / 8, text);
  endfunction

  function automatic int bxn_of(int m);
    int orbit = int'(cfg_now.orbit_length);
    return m % (orbit == 0 ? 1 : orbit);
  endfunction

  // a bit pattern of one BX: a few noise hits, sometimes a slanted track
  function automatic bit [671:0] make_hits();
    bit [671:0] hits = '0;
    if ($urandom_range(99) < hit_percent) begin
      int count = $urandom_range(1, 6);
      repeat (count) hits[$urandom_range(NCH-1)] = 1'b1;
      if ($urandom_range(3) == 0) begin
        int key = $urandom_range(NWG - 1);
        for (int layer = 0; layer < 6; layer++) begin
          int wg = key + layer - 2;
          if (wg >= 0 && wg < NWG) hits[(wg/16*6+layer)*16+wg%16] = 1'b1;
        end
      end
    end
    return hits;
  endfunction

  function automatic bit [15:0] make_lct(int m, bit allow);
    lct_t lct;
    lct = '0;
    if (!allow) return 16'(lct);
    lct.valid = 1'b1;
    lct.quality = 2'($urandom_range(3));
    lct.accel = 1'($urandom_range(1));
    lct.key = 7'($urandom_range(NWG - 1));
    lct.bxn = 5'(bxn_of(m));
    return 16'(lct);
  endfunction

  function automatic bit [31:0] make_lct_word(int m);
    bit [15:0] lct0;
    bit [15:0] lct1;
    if ($urandom_range(99) >= lct_percent) return '0;
    lct0 = make_lct(m, 1'b1);
    lct1 = make_lct(m, $urandom_range(2) == 0);
    return {lct1, lct0};
  endfunction

  // BX in which the LCT word of pre-trigger BX n is first stored, -1 if no BX outputs it
  function automatic int lct_stored_bx(int n);
    for (int v = n + 4; v <= n + 19; v++) if (v - drift_at(v) - 4 == n) return v;
    return -1;
  endfunction

  // BX m's stimulus, made once in BX m+1 phase 4 and stepped into the model
  task automatic prepare_bx(int m);
    bx_rec_t rec;
    lia_ref_bx_t ref_rec;
    bit [31:0] word;
    int stored_bx;
    hits_at[m] = make_hits();
    word = make_lct_word(m);
    lct_at[m] = word;
    rec = '0;
    rec.bx_free = BX_FREE_W'(m);
    rec.bxn = BXN_W'(bxn_of(m));
    if (bx0_toggle_at.exists(m)) bx0_error_level = bx0_toggle_at[m];
    rec.bx0_error_flag = bx0_error_level;
    if (resync_at.exists(m)) begin
      rec.resync  = 1'b1;
      l1a_counter = int'(cfg_now.l1a_offset);
    end
    if (m < run_bx && l1a_at.exists(m)) begin
      rec.l1a = 1'b1;
      rec.l1a_number = L1A_NUM_W'(l1a_counter);
      l1a_counter++;
    end
    rec_at[m] = rec;
    if (hits_at.exists(m - 600)) hits_at.delete(m - 600);
    if (lct_at.exists(m - 600)) lct_at.delete(m - 600);
    if (rec_at.exists(m - 600)) rec_at.delete(m - 600);
    ref_rec.bxn = int'(rec.bxn);
    ref_rec.l1a = rec.l1a;
    ref_rec.l1a_number = int'(rec.l1a_number);
    ref_rec.bx0 = 1'b0;
    ref_rec.bc_reset = 1'b0;
    ref_rec.resync = rec.resync;
    ref_rec.test_pulse = 1'b0;
    ref_rec.bx0_error_flag = rec.bx0_error_flag;
    model.cfg = cfg_now;
    stored_bx = lct_stored_bx(m);
    model.step_bx(m, hits_at[m], (stored_bx >= 0) ? word : 32'h0, ref_rec, upset_level, stored_bx);
  endtask

  // inputs of cycle t
  task automatic drive_cycle();
    int phase = t % 8;
    int hits_bx = (phase >= 5) ? bx - 1 : bx - 2;
    int rec_bx = (phase >= 4) ? bx - 1 : bx - 2;
    int lct_bx = bx - drift_at(bx) - 4;
    formatter_drive();
    if (phase == 0) begin
      if (cfg_at.exists(bx)) cfg_now = cfg_at[bx];
      if ($urandom_range(999) < upset_permille) upset_level = ~upset_level;
    end
    i_cfg = cfg_now;
    i_phase = PHASE_W'(phase);
    i_bx_free = BX_FREE_W'(bx);
    i_upset_flag = upset_level;
    if (phase == 4 && bx >= 1) prepare_bx(bx - 1);
    i_hits = (hits_bx >= 0) ? NCH'(hits_at[hits_bx]) : '0;
    i_bx_rec = (rec_bx >= 0) ? rec_at[rec_bx] : '0;
    i_lct = (lct_bx >= 0) ? lct_word_t'(lct_at[lct_bx]) : '0;
    i_lct_bx_free = BX_FREE_W'(lct_bx);
  endtask

  task automatic apply_reset(int cycles);
    i_rst_n = 1'b0;
    i_cfg = CFG_DEFAULT;
    i_phase = '0;
    i_bx_free = '0;
    i_hits = '0;
    i_lct = '0;
    i_lct_bx_free = '0;
    i_bx_rec = '0;
    i_upset_flag = 1'b0;
    formatter_reset();
    @(posedge i_clk);
    repeat (cycles - 1) begin
      @(negedge i_clk);
      if (o_busy !== 1'b0) fail("o_busy not low in reset");
      @(posedge i_clk);
    end
    #1;
    i_rst_n = 1'b1;
    model.reset();
    cfg_now = CFG_DEFAULT;
    upset_level = 1'b0;
    bx0_error_level = 1'b0;
    l1a_counter = 0;
    hits_at.delete();
    lct_at.delete();
    rec_at.delete();
    t = 0;
  endtask

  task automatic check_cycle();
    bit busy_expected;
    busy_expected = (t >= 1) && (model.pending_at(t - 1) >= BUSY_LEVEL);
    if (o_busy !== busy_expected)
      fail($sformatf(
           "o_busy %b, expected %b (pending %0d)", o_busy, busy_expected, model.pending_at(t - 1)));
    if (o_busy === 1'b1) busy_cycles++;
    if (t >= 2 && int'(o_pending) != model.pending_at(
            t - 1
        ) && int'(o_pending) != model.pending_at(
            t - 2
        ) && int'(o_pending) != model.pending_at(
            t
        ))
      fail($sformatf("o_pending %0d, model %0d", o_pending, model.pending_at(t - 1)));
    cycles_total++;
    if (o_events.overflow === 1'b1) dut_overflow++;
    if (o_events.lost === 1'b1) dut_lost++;
    if (o_events.l1a_with_data === 1'b1) dut_data++;
    formatter_cycle();
  endtask

  function automatic bit drained();
    return formatter_events == model.info.size() && formatter_state == F_IDLE;
  endfunction

  initial begin
    max_failures = 20;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(NUM_SLICES);
    i_event_done = 1'b0;
    i_sum_bin = '0;
    i_lct_rd_req = 1'b0;
    i_lct_rd_bin = '0;
    i_hit_rd_req = 1'b0;
    i_hit_rd_bin = '0;
    plan_test(test_name);
    if (!plan_known) begin
      $display("TEST %s FAILED: unknown test", test_name);
      $fatal(1);
    end

    reset_done = 0;
    apply_reset(4);
    forever begin
      bx = t / 8;
      drive_cycle();
      @(negedge i_clk);
      check_cycle();
      @(posedge i_clk);
      #1;
      t++;
      if (reset_at_bx >= 0 && !reset_done && t == 8 * reset_at_bx + 3) begin
        reset_done = 1;
        carry_overflow = model.count_overflow;
        carry_lost = model.count_lost;
        carry_data = model.count_data;
        apply_reset(5);
        run_bx = run_after_reset;
        l1a_at = l1a_after_reset;
        continue;
      end
      if (t / 8 >= run_bx + 520 && drained()) break;
      if (t / 8 >= run_bx + WATCHDOG_BX) begin
        fail($sformatf("watchdog: %0d of %0d events read", formatter_events, model.info.size()));
        break;
      end
    end

    // totals against the model
    if (dut_overflow != carry_overflow + model.count_overflow)
      fail($sformatf("overflow pulses %0d, model %0d", dut_overflow, model.count_overflow));
    if (dut_lost != carry_lost + model.count_lost)
      fail($sformatf("lost pulses %0d, model %0d", dut_lost, model.count_lost));
    if (dut_data != carry_data + model.count_data)
      fail($sformatf("data events %0d, model %0d", dut_data, model.count_data));
    if (model.count_l1a < min_l1a)
      fail($sformatf("only %0d L1As reached the model", model.count_l1a));
    if (must_overflow && model.count_overflow == 0) fail("the test made no overflow event");
    if (must_lose && model.count_lost == 0) fail("the test lost no L1A");
    if (test_name == "release_at_notice" && model.count_overflow != 1)
      fail($sformatf("model made %0d overflow events, the plan needs 1", model.count_overflow));
    if (model.count_data > 0 && (bins_with_hits == 0 || bins_with_lct == 0))
      fail($sformatf(
           "bins checked %0d, with hits %0d, with LCTs %0d",
           bins_checked,
           bins_with_hits,
           bins_with_lct
           ));
    $display("FIGURE match_%s_events %0d", test_name, formatter_events);
    $display("FIGURE match_%s_bins %0d", test_name, bins_checked);
    $display("FIGURE match_%s_overflow %0d", test_name, model.count_overflow);
    $display("FIGURE match_%s_lost %0d", test_name, model.count_lost);
    $display("FIGURE match_%s_busy_cycles %0d", test_name, busy_cycles);
    if (failures == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %0d errors", test_name, failures);
      $fatal(1);
    end
  end

endmodule
