// aligned BX of the tracks made now, far enough ahead for the largest delay and jitter
localparam int TRACK_LEAD = 24;

// what the traffic holds, in percent
typedef struct {
  int track;
  int jitter;
  int missing;
  int noise;
  int malformed;
  int bxn_error;
  int garbage;
  int moved;
  int resync;
  int bx0;
  int bc_reset;
} mix_t;

localparam mix_t MIX_CLEAN = '{
    track: 50,
    jitter: 20,
    missing: 10,
    noise: 10,
    malformed: 0,
    bxn_error: 0,
    garbage: 0,
    moved: 0,
    resync: 0,
    bx0: 0,
    bc_reset: 0
};

function automatic bit chance(int percent);
  return $urandom_range(99, 0) < percent;
endfunction

// keys of the latency test, unique over the span in which their LCTs are checked
int next_wire_group = 0;
int next_half_strip = 0;
bit unique_keys = 0;

function automatic lia_corr_pkg::alct_t make_alct(longint sender, mix_t mix);
  int bxn = segment_bxn(INPUT_ALCT, sender);
  int key = -1;
  if (chance(mix.malformed)) return source.malformed_alct(bxn);
  if (chance(mix.bxn_error)) begin
    bxn = (bxn + $urandom_range(31, 1)) % 32;
    source.bxn_errors_sent[INPUT_ALCT]++;
  end
  if (unique_keys) begin
    key = next_wire_group;
    next_wire_group = (next_wire_group + 1) % NUM_WIRE_GROUPS;
  end
  return source.random_alct(bxn, key);
endfunction

function automatic lia_corr_pkg::clct_t make_clct(longint sender, mix_t mix);
  int bxn = segment_bxn(INPUT_CLCT, sender);
  int key = -1;
  if (chance(mix.malformed)) return source.malformed_clct(bxn);
  if (chance(mix.bxn_error)) begin
    bxn = (bxn + $urandom_range(31, 1)) % 32;
    source.bxn_errors_sent[INPUT_CLCT]++;
  end
  if (unique_keys) begin
    key = next_half_strip;
    next_half_strip = (next_half_strip + 1) % NUM_HALF_STRIPS;
  end
  return source.random_clct(bxn, key);
endfunction

// CLCTs and ALCTs sent, by the output BX in which their LCT is due
int clcts_due[longint];
longint clct_due_of_key[int];
longint alct_due_of_key[int];
longint aligned_of_key[2][int];

function automatic void note_due(int n, longint t, int key);
  longint due = t + 2 * half_width() + LCT_OUTPUT_DELAY;
  aligned_of_key[n][key] = t;
  if (n == INPUT_CLCT) begin
    clcts_due[due] = clcts_due.exists(due) ? clcts_due[due] + 1 : 1;
    clct_due_of_key[key] = due;
  end else alct_due_of_key[key] = due;
endfunction

// tracks and noise of aligned BX t
function automatic void tracks_at(longint t, mix_t mix);
  for (int i = 0; i < SEGMENTS_PER_BX; i++) begin
    int jitter = 0;
    if (!chance(mix.track)) continue;
    if (chance(mix.jitter))
      jitter = $urandom_range(1, 0) ? $urandom_range(2, 1) : -$urandom_range(2, 1);
    if (!chance(mix.missing)) send_alct(t + jitter, mix);
    if (!chance(mix.missing)) send_clct(t, mix);
  end
  if (chance(mix.noise)) send_alct(t, mix);
  if (chance(mix.noise)) send_clct(t, mix);
endfunction

function automatic void send_alct(longint t, mix_t mix);
  longint sender = sender_for(INPUT_ALCT, t);
  lia_corr_pkg::alct_t alct = make_alct(sender, mix);
  if (source.add_alct(sender, alct) && unique_keys) note_due(INPUT_ALCT, t, int'(alct.key));
endfunction

function automatic void send_clct(longint t, mix_t mix);
  longint sender = sender_for(INPUT_CLCT, t);
  lia_corr_pkg::clct_t clct = make_clct(sender, mix);
  if (source.add_clct(sender, clct) && unique_keys) note_due(INPUT_CLCT, t, int'(clct.key));
endfunction

// half of the moved transitions land on the sample, where they are caught
function automatic int moved_phase(int n);
  return chance(50) ? sample_phase(n) : $urandom_range(7, 0);
endfunction

// absent slots with random bits and moved transitions, once the words of aligned BX t are complete
function automatic void finish_words(longint t, mix_t mix);
  longint alct_sender = sender_for(INPUT_ALCT, t);
  longint clct_sender = sender_for(INPUT_CLCT, t);
  for (int slot = 0; slot < SEGMENTS_PER_BX; slot++) begin
    bit [CLCT_WORD_W-1:0] alct_word = source.word_of(INPUT_ALCT, alct_sender);
    bit [CLCT_WORD_W-1:0] clct_word = source.word_of(INPUT_CLCT, clct_sender);
    if (!alct_word[16*slot] && chance(mix.garbage))
      source.set_alct(alct_sender, slot, lia_corr_tb_source::absent_alct());
    if (!clct_word[20*slot] && chance(mix.garbage))
      source.set_clct(clct_sender, slot, lia_corr_tb_source::absent_clct());
  end
  if (chance(mix.moved))
    source.move_transition(INPUT_ALCT, alct_sender, 8 * alct_sender + moved_phase(INPUT_ALCT));
  if (chance(mix.moved))
    source.move_transition(INPUT_CLCT, clct_sender, 8 * clct_sender + moved_phase(INPUT_CLCT));
endfunction

task automatic traffic(int count, mix_t mix);
  for (int i = 0; i < count; i++) begin
    longint t = current_bx() + TRACK_LEAD;
    tracks_at(t, mix);
    finish_words(t - 2, mix);
    // resyncs clear the sync error flag, BX0s out of place set it
    if (chance(mix.resync)) strobes.nominal(STROBE_RESYNC, current_bx() + 3, $urandom_range(7, 0));
    if (chance(mix.bx0)) strobes.nominal(STROBE_BX0, current_bx() + 3, $urandom_range(7, 0));
    if (chance(mix.bc_reset))
      strobes.nominal(STROBE_BC_RESET, current_bx() + 3, $urandom_range(7, 0));
    wait_bx(1);
  end
endtask

// random sample phase, and a sender phase away from it so that its words are stable
task automatic random_input(int n, bit bxn_check);
  int phase = $urandom_range(7, 0);
  source.sender_phase[n] = (phase + $urandom_range(7, 1)) % 8;
  set_input(n, phase, $urandom_range(15, 0), 1, bxn_check, $urandom_range(40, 0));
endtask

// default settings, clean tracks
task automatic test_corr_smoke();
  source.sender_phase[INPUT_ALCT] = 4;
  source.sender_phase[INPUT_CLCT] = 4;
  wait_bx(4);
  traffic(200, MIX_CLEAN);
  drain();
  expect_counters();
  finish_test(1);
endtask

// with nothing flushed or lost, every delivered CLCT is in one sent LCT or counted as unmatched
task automatic check_clct_balance();
  bit [31:0] count[11];
  bit [31:0] data [ $];
  u_jtag.reg_read_block(ADDR_CNT_FIRST, 11, data);
  foreach (count[i]) count[i] = data[i];
  if (count[7] != 0 || count[8] != 0) return;
  check(count[1] == count[2] + count[4] + count[6], $sformatf(
        "CNT_CLCT_IN %0d, but %0d matched + %0d CLCT-only LCTs + %0d unmatched CLCTs",
        count[1],
        count[2],
        count[4],
        count[6]
        ));
  check(count[2] + count[4] > 0, "no LCT with a CLCT counted");
endtask

// LCTs on o_lct whose fields break the format, counted apart from the scoreboard's errors
longint malformed_lcts = 0;
longint lcts_inspected = 0;

function automatic bit lct_malformed(lia_corr_pkg::lct_t lct);
  if (!lct.valid) return lct != '0;
  if (lct.zero != 0 || lct.quality == 0) return 1;
  if (lct.quality == QUALITY_ALCT_ONLY && (lct.hs_key != 0 || lct.pattern != 0)) return 1;
  if (lct.quality == QUALITY_CLCT_ONLY && (lct.wg_key != 0 || lct.accel != 0)) return 1;
  if (lct.quality == QUALITY_ACCEL && !lct.accel) return 1;
  if (lct.quality >= QUALITY_COLLISION && lct.accel) return 1;
  return int'(lct.wg_key) >= NUM_WIRE_GROUPS || int'(lct.hs_key) >= NUM_HALF_STRIPS ||
      lct.pattern > lia_corr_pkg::MAX_CLCT_PATTERN;
endfunction

task automatic watch_form();
  forever begin
    lia_corr_pkg::lct_word_t word;
    bit out_of_order;
    wait_bx(1);
    word = lct;
    out_of_order = word.lct1.valid && (!word.lct0.valid || word.lct1.quality > word.lct0.quality);
    if (word.lct0.valid) lcts_inspected++;
    if (word.lct1.valid) lcts_inspected++;
    if (lct_malformed(word.lct0) || lct_malformed(word.lct1) || out_of_order) malformed_lcts++;
  end
endtask

// random streams at one half-width, in four rounds with every pair of only-enables
task automatic test_corr_random(int h);
  int occupancy[4] = '{30, 60, 100, 100};
  int first_round = $urandom_range(3, 0);
  longint shared = 0;
  longint alct_only_formed = 0;
  longint clct_only_formed = 0;
  longint capture_errors = 0;
  longint format_errors = 0;
  int alct_only = $urandom_range(1, 0);
  int clct_only = $urandom_range(1, 0);
  int round_bx = 300;
  longint injected[3][NUM_INPUTS];
  longint modelled[3][NUM_INPUTS];
  longint counted[3][NUM_INPUTS];
  longint unmatched[NUM_INPUTS];
  longint lost = 0;
  longint flushed = 0;
  real occupancy_max[NUM_INPUTS];
  void'($value$plusargs("ALCT_ONLY=%d", alct_only));
  void'($value$plusargs("CLCT_ONLY=%d", clct_only));
  void'($value$plusargs("ROUND_BX=%d", round_bx));
  // the watch is kept out of the list runs, because its fork would change their stimulus
  if ($test$plusargs("WATCH_FORM"))
    fork
      watch_form();
    join_none
  for (int n = 0; n < NUM_INPUTS; n++) begin
    foreach (injected[k]) begin
      injected[k][n] = 0;
      modelled[k][n] = 0;
      counted[k][n]  = 0;
    end
    unmatched[n] = 0;
    occupancy_max[n] = 0.0;
  end
  for (int round = 0; round < 4; round++) begin
    mix_t mix = '{
        track: occupancy[(first_round+round)%4],
        jitter: 30,
        missing: 15,
        noise: 20,
        malformed: 3,
        bxn_error: 2,
        garbage: 20,
        moved: 2,
        resync: 3,
        bx0: 1,
        bc_reset: 0
    };
    if (round > 0) start_reset();
    random_input(INPUT_ALCT, $urandom_range(1, 0));
    random_input(INPUT_CLCT, $urandom_range(1, 0));
    set_match(h, alct_only ^ (round % 2), clct_only ^ (round / 2 != round % 2));
    $display(
        "round %0d: MATCH_CTRL %08x, ALCT_CTRL %08x, CLCT_CTRL %08x, sender phases %0d %0d, tracks %0d%%",
        round, match_ctrl, input_ctrl[INPUT_ALCT], input_ctrl[INPUT_CLCT],
        source.sender_phase[INPUT_ALCT], source.sender_phase[INPUT_CLCT], mix.track);
    traffic(round_bx, mix);
    drain();
    expect_counters();
    check_clct_balance();
    tally_round(round_bx, injected, modelled, counted, unmatched, lost, flushed, occupancy_max);
    shared += sb.model.formed_shared;
    alct_only_formed += sb.model.formed_alct_only;
    clct_only_formed += sb.model.formed_clct_only;
    for (int n = 0; n < NUM_INPUTS; n++) begin
      capture_errors += sb.model.count_capture_error[n];
      format_errors += sb.model.count_format_error[n];
    end
  end
  $display(
      "rounds: %0d shared, %0d ALCT-only, %0d CLCT-only, %0d capture errors, %0d format errors",
      shared, alct_only_formed, clct_only_formed, capture_errors, format_errors);
  check(
      shared > 0 && alct_only_formed > 0 && clct_only_formed > 0 && capture_errors > 0 &&
        format_errors > 0,
      $sformatf(
      "streams too tame: %0d shared, %0d ALCT-only, %0d CLCT-only, %0d capture errors, %0d format errors",
      shared,
      alct_only_formed,
      clct_only_formed,
      capture_errors,
      format_errors
      ));
  random_figures(injected, modelled, counted, unmatched, lost, flushed, occupancy_max);
  finish_test(1);
endtask

// errors sent and counted by the block, its loss counters and the segments per BX of one round
task automatic tally_round(
    int round_bx, inout longint injected[3][NUM_INPUTS], inout longint modelled[3][NUM_INPUTS],
    inout longint counted[3][NUM_INPUTS], inout longint unmatched[NUM_INPUTS], inout longint lost,
    inout longint flushed, inout real occupancy_max[NUM_INPUTS]);
  bit [31:0] errors[$];
  bit [31:0] losses[$];
  u_jtag.reg_read_block(ADDR_CNT_CAPTURE_ERROR, 6, errors);
  u_jtag.reg_read_block(lia_corr_ref_regs::ADDR_CNT_ALCT_UNMATCHED, 4, losses);
  for (int n = 0; n < NUM_INPUTS; n++) begin
    real occupancy = real'(source.segments_sent[n]) / round_bx;
    injected[0][n] += source.moved_transitions[n];
    injected[1][n] += source.malformed_sent[n];
    injected[2][n] += source.bxn_errors_sent[n];
    modelled[0][n] += sb.model.count_capture_error[n];
    modelled[1][n] += sb.model.count_format_error[n];
    modelled[2][n] += sb.model.count_bxn_error[n];
    for (int k = 0; k < 3; k++) counted[k][n] += errors[2*k+n];
    unmatched[n] += losses[n];
    if (occupancy > occupancy_max[n]) occupancy_max[n] = occupancy;
  end
  lost += losses[2];
  flushed += losses[3];
endtask

// measured numbers of a random run, for the target list
task automatic random_figures(longint injected[3][NUM_INPUTS], longint modelled[3][NUM_INPUTS],
                              longint counted[3][NUM_INPUTS], longint unmatched[NUM_INPUTS],
                              longint lost, longint flushed, real occupancy_max[NUM_INPUTS]);
  string kinds[3] = '{"capture", "format", "bxn"};
  string inputs[NUM_INPUTS] = '{"alct", "clct"};
  $display("FIGURE %s_bx_compared %0d", test_name, sb.compared_bx);
  $display("FIGURE %s_lcts_checked %0d", test_name, sb.lcts_seen);
  $display("FIGURE %s_errors %0d", test_name, sb.errors + test_errors + u_jtag.errors);
  if ($test$plusargs("WATCH_FORM")) begin
    $display("FIGURE %s_lcts_inspected %0d", test_name, lcts_inspected);
    $display("FIGURE %s_malformed_lcts %0d", test_name, malformed_lcts);
  end
  $display("FIGURE %s_lcts_lost %0d", test_name, lost);
  $display("FIGURE %s_flushes %0d", test_name, flushed);
  for (int n = 0; n < NUM_INPUTS; n++) begin
    $display("FIGURE %s_%s_segments_per_bx_max %0.2f", test_name, inputs[n], occupancy_max[n]);
    $display("FIGURE %s_%s_unmatched %0d", test_name, inputs[n], unmatched[n]);
    for (int k = 0; k < 3; k++)
    $display(
        "FIGURE %s_%s_%s_errors_sent_model_block %0d %0d %0d",
        test_name,
        inputs[n],
        kinds[k],
        injected[k][n],
        modelled[k][n],
        counted[k][n]
    );
  end
endtask

// traffic in a process of its own, until stopped
bit traffic_on = 0;

task automatic traffic_until_stopped(mix_t mix);
  while (traffic_on) traffic(1, mix);
endtask

// a random new value of an input's control, its sample phase away from the sender's phase
function automatic bit [31:0] random_input_ctrl(int n);
  bit [31:0] value = input_ctrl[n];
  case ($urandom_range(
      4, 0
  ))
    0: value[2:0] = 3'((source.sender_phase[n] + $urandom_range(7, 1)) % 8);
    1: value[7:4] = 4'($urandom_range(15, 0));
    2: value[8] = !value[8];
    3: value[21:16] = 6'($urandom_range(40, 0));
    default: ;
  endcase
  return value;
endfunction

function automatic bit [31:0] random_match_ctrl(int h);
  bit [31:0] value = match_ctrl;
  case ($urandom_range(
      3, 0
  ))
    0: value[2:0] = 3'((h + $urandom_range(7, 0)) % 8);
    1: value[4] = !value[4];
    2: value[5] = !value[5];
    default: ;
  endcase
  return value;
endfunction

// random streams while the settings change under them, some changes flushing and some not
task automatic test_corr_random_changes();
  int h = $urandom_range(MAX_HALF_WIDTH, 0);
  mix_t mix = '{
      track: 60,
      jitter: 30,
      missing: 15,
      noise: 20,
      malformed: 3,
      bxn_error: 2,
      garbage: 20,
      moved: 2,
      resync: 3,
      bx0: 1,
      bc_reset: 1
  };
  int changes = 16;
  bit [31:0] losses[$];
  void'($value$plusargs("CHANGES=%d", changes));
  random_input(INPUT_ALCT, 1);
  random_input(INPUT_CLCT, 1);
  set_match(h, $urandom_range(1, 0), $urandom_range(1, 0));
  traffic_on = 1;
  fork
    traffic_until_stopped(mix);
  join_none
  for (int i = 0; i < changes; i++) begin
    int target = $urandom_range(4, 0);
    int orbit = $urandom_range(200, 20);
    int counters[$];
    wait_bx($urandom_range(40, 0));
    mix.track = $urandom_range(100, 20);
    // a counter cleared under traffic, by a write of any value
    lia_corr_ref_regs::addresses(counters);
    counters =
        counters.find(a) with (lia_corr_ref_regs::kind(a) == lia_corr_ref_regs::KIND_COUNTER);
    if (target == 4) write_reg(counters[$urandom_range(counters.size()-1, 0)], $urandom());
    // a short orbit wraps the BX counter between a segment's BX and its capture
    else if (target == 3)
      write_reg(ADDR_ORBIT, {4'h0, 12'($urandom_range(orbit - 1, 0)), 4'h0, 12'(orbit)});
    else if (target == 2) write_reg(ADDR_MATCH_CTRL, random_match_ctrl(h));
    else write_reg(ADDR_ALCT_CTRL + target, random_input_ctrl(target));
  end
  traffic_on = 0;
  wait_bx(2);
  drain();
  check(sb.model.flushes > 2, $sformatf("only %0d flushes", sb.model.flushes));
  expect_counters();
  u_jtag.reg_read_block(lia_corr_ref_regs::ADDR_CNT_LCT_LOST, 2, losses);
  $display("FIGURE %s_writes %0d", test_name, changes);
  $display("FIGURE %s_bx_compared %0d", test_name, sb.compared_bx);
  $display("FIGURE %s_lcts_checked %0d", test_name, sb.lcts_seen);
  $display("FIGURE %s_errors %0d", test_name, sb.errors + test_errors + u_jtag.errors);
  $display("FIGURE %s_flushes %0d", test_name, sb.model.flushes);
  $display("FIGURE %s_lost_flushed_since_last_clear %0d %0d", test_name, losses[0], losses[1]);
  finish_test(1);
endtask

// BX from the aligned BX of its segment to each LCT, by half-width
longint latency_min[MAX_HALF_WIDTH+1];
longint latency_max[MAX_HALF_WIDTH+1];
longint latency_lcts[MAX_HALF_WIDTH+1];

// every LCT in BX t + 2h + 3 after its aligned BX t, at every h and three occupancies
task automatic test_corr_latency();
  int occupancy[3] = '{20, 60, 100};
  mix_t mix = MIX_CLEAN;
  longint checked = 0;
  int step_bx = 110;
  int first_h = 0;
  int last_h = MAX_HALF_WIDTH;
  mix.noise   = 0;
  unique_keys = 1;
  void'($value$plusargs("STEP_BX=%d", step_bx));
  if ($value$plusargs("HALF_WIDTH=%d", first_h)) last_h = first_h;
  foreach (latency_min[h]) begin
    latency_min[h]  = -1;
    latency_max[h]  = -1;
    latency_lcts[h] = 0;
  end
  random_input(INPUT_ALCT, 0);
  random_input(INPUT_CLCT, 0);
  for (int h = first_h; h <= last_h; h++) begin
    set_match(h, 1, 1);
    foreach (occupancy[i]) begin
      longint first = current_bx();
      mix.track = occupancy[i];
      for (int b = 0; b < step_bx; b++) begin
        longint j = current_bx();
        if (b < step_bx - 50) begin
          longint t = j + TRACK_LEAD;
          tracks_at(t, mix);
        end
        check_latency(j - 1, h);
        checked++;
        wait_bx(1);
      end
    end
  end
  check(checked > 0, "no BX checked for latency");
  expect_counters();
  $display("FIGURE corr_latency_bx_checked %0d", checked);
  $display("FIGURE corr_latency_tracks_percent %0d %0d %0d", occupancy[0], occupancy[1],
           occupancy[2]);
  for (int h = first_h; h <= last_h; h++)
    $display(
        "FIGURE corr_latency_h%0d_lcts_min_max %0d %0d %0d",
        h,
        latency_lcts[h],
        latency_min[h],
        latency_max[h]
    );
  finish_test(1);
endtask

function automatic void note_latency(int n, int key, longint j, int h);
  longint latency;
  if (!aligned_of_key[n].exists(key)) return;
  latency = j - aligned_of_key[n][key];
  if (latency_lcts[h] == 0 || latency < latency_min[h]) latency_min[h] = latency;
  if (latency_lcts[h] == 0 || latency > latency_max[h]) latency_max[h] = latency;
  latency_lcts[h]++;
endfunction

// every LCT of BX j is due in j by the keys sent, and every CLCT due in j is there
function automatic void check_latency(longint j, int h);
  lia_corr_pkg::lct_word_t word = sb.seen_at(j);
  lia_corr_pkg::lct_t lcts[2] = '{word.lct0, word.lct1};
  int with_clct = 0;
  foreach (lcts[i]) begin
    if (!lcts[i].valid) continue;
    if (lcts[i].quality == QUALITY_ALCT_ONLY) begin
      note_latency(INPUT_ALCT, int'(lcts[i].wg_key), j, h);
      check(alct_due_of_key.exists(int'(lcts[i].wg_key)
            ) && alct_due_of_key[int'(lcts[i].wg_key)] == j, $sformatf(
            "BX %0d ALCT-only LCT of wire group %0d, due in BX %0d",
            j,
            lcts[i].wg_key,
            alct_due_of_key.exists(
                int'(lcts[i].wg_key)
            ) ? alct_due_of_key[int'(lcts[i].wg_key)] : -1
            ));
    end else begin
      with_clct++;
      note_latency(INPUT_CLCT, int'(lcts[i].hs_key), j, h);
      check(clct_due_of_key.exists(int'(lcts[i].hs_key)
            ) && clct_due_of_key[int'(lcts[i].hs_key)] == j, $sformatf(
            "BX %0d LCT of half-strip %0d, due in BX %0d (h %0d)",
            j,
            lcts[i].hs_key,
            clct_due_of_key.exists(
                int'(lcts[i].hs_key)
            ) ? clct_due_of_key[int'(lcts[i].hs_key)] : -1,
            h
            ));
    end
  end
  check(with_clct == (clcts_due.exists(j) ? clcts_due[j] : 0), $sformatf(
        "BX %0d holds %0d LCTs with a CLCT, %0d CLCTs due",
        j,
        with_clct,
        clcts_due.exists(
            j
        ) ? clcts_due[j] : 0
        ));
  if (clcts_due.exists(j)) clcts_due.delete(j);
endfunction

task automatic corr_random_test(string name, output bit handled);
  handled = 1;
  case (name)
    "corr_smoke": test_corr_smoke();
    "corr_latency": test_corr_latency();
    "corr_random_changes": test_corr_random_changes();
    "corr_random_h0": test_corr_random(0);
    "corr_random_h1": test_corr_random(1);
    "corr_random_h2": test_corr_random(2);
    "corr_random_h3": test_corr_random(3);
    "corr_random_h4": test_corr_random(4);
    "corr_random_h5": test_corr_random(5);
    "corr_random_h6": test_corr_random(6);
    "corr_random_h7": test_corr_random(7);
    default: handled = 0;
  endcase
endtask
