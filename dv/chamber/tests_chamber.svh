// power-up drift delays of the two senders and the correlator settings derived from them
localparam int ANODE_LATENCY = 3 + 4;
localparam int CATHODE_LATENCY = 2 + lia_clct_pkg::CLCT_OUTPUT_DELAY;
localparam int SAMPLE_PHASE = 4;
localparam int HALF_WIDTH = 1;
localparam int ALCT_DELAY = (CATHODE_LATENCY > ANODE_LATENCY) ? CATHODE_LATENCY - ANODE_LATENCY : 0;
localparam int CLCT_DELAY = (ANODE_LATENCY > CATHODE_LATENCY) ? ANODE_LATENCY - CATHODE_LATENCY : 0;
localparam int ALIGNED_LATENCY = ANODE_LATENCY + ALCT_DELAY;
localparam int LCT_LATENCY = ALIGNED_LATENCY + 2 * HALF_WIDTH + 3;

localparam real EFFICIENCY_TARGET = 0.98;
localparam real EFFICIENCY_EXPECTED = 0.9935;

localparam int ID_ALCT = 32'h4C41_0001 | (NUM_SLICES << 8);
localparam int ID_CLCT = 32'h434C_0001 | (NUM_CFEBS << 8);
localparam int ID_CORR = 32'h4352_0001;

localparam int ADDR_ORBIT = lia_corr_ref_pkg::lia_corr_ref_regs::ADDR_ORBIT;
localparam int ADDR_ALCT_CTRL = lia_corr_ref_pkg::lia_corr_ref_regs::ADDR_ALCT_CTRL;
localparam int ADDR_CLCT_CTRL = lia_corr_ref_pkg::lia_corr_ref_regs::ADDR_CLCT_CTRL;
localparam int ADDR_MATCH_CTRL = lia_corr_ref_pkg::lia_corr_ref_regs::ADDR_MATCH_CTRL;
localparam int ADDR_CORR_STATUS = lia_corr_ref_pkg::lia_corr_ref_regs::ADDR_STATUS;
localparam int ADDR_CORR_COUNTERS = lia_corr_ref_pkg::lia_corr_ref_regs::ADDR_CNT_ALCT_IN;
localparam int ADDR_CORR_ERRORS = lia_corr_ref_pkg::lia_corr_ref_regs::ADDR_CNT_CAPTURE_ERROR;
localparam int ADDR_CORR_TRANSITIONS = lia_corr_ref_pkg::lia_corr_ref_regs::ADDR_CNT_TRANSITIONS;

typedef struct {
  int bx;
  int wire_group;
  int half_strip;
  int anode_layers;
  int cathode_layers;
  bit directed;
} track_t;

// tracks waiting for their LCT BX, and the tallies of the tracks judged
track_t tracks_waiting[$];
int tracks_judged = 0;
int tracks_counted = 0;
int tracks_found = 0;
int anode_found = 0;
int cathode_found = 0;
int anode_found_counted = 0;
int cathode_found_counted = 0;
int segments_formed = 0;
int segments_paired = 0;
int bxn_checked = 0;
int found_by_layers[7][7];
int counted_by_layers[7][7];

// time
task automatic wait_bx(int count);
  repeat (8 * count) @(posedge clk);
endtask

function automatic int current_bx();
  return (cycle < 0) ? 0 : cycle / 8;
endfunction

task automatic wait_until_bx(int bx);
  while (rst_n !== 1'b1 || current_bx() < bx) @(posedge clk);
endtask

function automatic void check(bit condition, string message);
  if (!condition) begin
    test_errors++;
    if (test_errors <= 30) $display("ERROR [cycle %0d] %s", cycle, message);
  end
endfunction

task automatic start_reset(int cycles = 12);
  @(negedge clk);
  reset_left = cycles;
  wait (rst_n == 1'b0);
  wait (rst_n == 1'b1);
  @(posedge clk);
endtask

// register access of one block; the models follow every committed write by themselves
task automatic expect_reg(int block, int addr, bit [31:0] expected, string what);
  bit [31:0] data;
  jtag[block].reg_read(addr, data);
  check(data === expected, $sformatf("%s read %08x, expected %08x", what, data, expected));
endtask

task automatic expect_corr(int addr, int count = 1);
  bit [31:0] data[$];
  jtag[CORRELATOR].reg_read_block(addr, count, data);
  foreach (data[i]) begin
    bit [31:0] expected = lct_sb.read(addr + i);
    string name = lia_corr_ref_pkg::lia_corr_ref_regs::name(addr + i);
    check(data[i] === expected, $sformatf(
          "correlator %s read %08x, model %08x", name, data[i], expected));
  end
endtask

function automatic bit [31:0] input_ctrl(int delay, int diff);
  return 32'(SAMPLE_PHASE) | (32'(delay) << 4) | (32'h1 << 8) | (32'h1 << 9) | (32'(diff) << 16);
endfunction

// identities, one orbit for all three blocks, and the correlator's capture, delays and BXN check
task automatic set_up_chip(int orbit_length, int bxn_offset);
  bit [31:0] orbit = 32'(orbit_length) | (32'(bxn_offset) << 16);
  fork
    begin
      expect_reg(ANODE, 'h0000, ID_ALCT, "anode ID");
      jtag[ANODE].reg_write(ADDR_ORBIT, orbit);
    end
    begin
      expect_reg(CATHODE, 'h0000, ID_CLCT, "cathode ID");
      jtag[CATHODE].reg_write(ADDR_ORBIT, orbit);
    end
    begin
      expect_reg(CORRELATOR, 'h0000, ID_CORR, "correlator ID");
      jtag[CORRELATOR].reg_write(ADDR_ALCT_CTRL, input_ctrl(ALCT_DELAY, ANODE_LATENCY));
      jtag[CORRELATOR].reg_write(ADDR_CLCT_CTRL, input_ctrl(CLCT_DELAY, CATHODE_LATENCY));
      jtag[CORRELATOR].reg_write(ADDR_MATCH_CTRL, 32'(HALF_WIDTH));
      jtag[CORRELATOR].reg_write(ADDR_ORBIT, orbit);
    end
  join
  wait_bx(3);
  fork
    expect_reg(ANODE, ADDR_ORBIT, orbit, "anode ORBIT");
    expect_reg(CATHODE, ADDR_ORBIT, orbit, "cathode ORBIT");
    expect_corr(ADDR_ALCT_CTRL, 2);
  join
endtask

// one track crossing both planes in BX bx
function automatic void add_track(int bx, int wire_group, int half_strip, bit directed,
                                  bit accel = 0, int bend = -1);
  track_t track;
  lia_tb_pkg::lia_tb_chamber::track_t anode;
  lia_clct_tb_pkg::lia_clct_tb_chamber::track_t cathode;
  anode = wires.add_track(bx, wire_group, accel, directed);
  cathode = strips.add_track(bx, half_strip, bend);
  track.bx = bx;
  track.wire_group = wire_group;
  track.half_strip = half_strip;
  track.anode_layers = anode.layers;
  track.cathode_layers = cathode.layers;
  track.directed = directed;
  tracks_waiting.push_back(track);
endfunction

function automatic bit near(int value, int key, int reach);
  return value >= key - reach && value <= key + reach;
endfunction

function automatic bit alct_near(int bx, int key);
  alct_word_t word = alct_seen.exists(bx) ? alct_word_t'(alct_seen[bx]) : '0;
  bit first = word.alct0.valid && near(int'(word.alct0.key), key, 1);
  bit second = word.alct1.valid && near(int'(word.alct1.key), key, 1);
  return first || second;
endfunction

function automatic int clct_near(int bx, int key);
  clct_word_t word = clct_seen.exists(bx) ? clct_word_t'(clct_seen[bx]) : '0;
  if (word.clct0.valid && near(int'(word.clct0.key), key, 1)) return int'(word.clct0.key);
  if (word.clct1.valid && near(int'(word.clct1.key), key, 1)) return int'(word.clct1.key);
  return -1;
endfunction

// A track whose ALCT and CLCT both left at the right BX near its keys must give a matched LCT with
// that CLCT at the LCT BX and with the BXN of the crossing.
function automatic void judge(track_t track);
  int out_bx = track.bx + LCT_LATENCY;
  lct_word_t word = lct_seen.exists(out_bx) ? lct_word_t'(lct_seen[out_bx]) : '0;
  lct_t lcts[2] = '{word.lct0, word.lct1};
  bit alct_ok = alct_near(track.bx + ANODE_LATENCY, track.wire_group);
  int clct_key = clct_near(track.bx + CATHODE_LATENCY, track.half_strip);
  bit found = 0;
  bit paired = 0;
  int bxn = u_alct_sb.records.exists(track.bx) ? u_alct_sb.records[track.bx].bxn % 32 : -1;
  for (int i = 0; i < 2; i++) begin
    bit wire_close = near(int'(lcts[i].wg_key), track.wire_group, 1);
    bit strip_close = near(int'(lcts[i].hs_key), track.half_strip, 2);
    if (!lcts[i].valid || lcts[i].quality < QUALITY_ACCEL) continue;
    if (wire_close && strip_close) found = 1;
    if (clct_key >= 0 && int'(lcts[i].hs_key) == clct_key) begin
      paired = 1;
      bxn_checked++;
      check(int'(lcts[i].bxn) == bxn, $sformatf(
            "track of BX %0d: LCT in BX %0d has BXN %0d, the crossing had %0d",
            track.bx,
            out_bx,
            lcts[i].bxn,
            bxn
            ));
    end
  end
  tracks_judged++;
  anode_found += alct_ok;
  cathode_found += (clct_key >= 0);
  if (alct_ok && clct_key >= 0) begin
    segments_formed++;
    segments_paired += paired;
    check(paired, $sformatf(
          "track of BX %0d (wire group %0d, half-strip %0d): ALCT and CLCT sent, no LCT of that CLCT in BX %0d",
          track.bx,
          track.wire_group,
          track.half_strip,
          out_bx
          ));
  end
  if (track.directed)
    check(found, $sformatf(
          "directed track of BX %0d (wire group %0d, half-strip %0d) gave no LCT in BX %0d",
          track.bx,
          track.wire_group,
          track.half_strip,
          out_bx
          ));
  counted_by_layers[track.anode_layers][track.cathode_layers]++;
  found_by_layers[track.anode_layers][track.cathode_layers] += found;
  if (track.anode_layers < 4 || track.cathode_layers < 4) return;
  tracks_counted++;
  tracks_found += found;
  anode_found_counted += alct_ok;
  cathode_found_counted += (clct_key >= 0);
endfunction

// tracks judged once their LCT BX is over, while the crossing's BX counter is still kept
always @(negedge clk) begin
  if (rst_n && cycle >= 0 && cycle % 8 == 1) begin
    while (tracks_waiting.size() > 0 && tracks_waiting[0].bx + LCT_LATENCY < cycle / 8) begin
      judge(tracks_waiting.pop_front());
    end
    if (alct_seen.exists(cycle / 8 - 64)) alct_seen.delete(cycle / 8 - 64);
    if (clct_seen.exists(cycle / 8 - 64)) clct_seen.delete(cycle / 8 - 64);
    if (lct_seen.exists(cycle / 8 - 64)) lct_seen.delete(cycle / 8 - 64);
  end
end

// the chamber law of the two blocks' efficiency runs, the dead layers rotating through every pair
function automatic void chamber_law(int track_number);
  wires.noise_per_million = 1000;
  wires.missing_per_mille = 20;
  wires.dead_layer = track_number % 6;
  strips.noise_per_million = 1000;
  strips.missing_permille = 20;
  strips.neighbour_percent = 10;
  strips.late_percent = 5;
  strips.dead_layer = (track_number / 6 + track_number) % 6;
endfunction

function automatic void quiet_chamber();
  wires.noise_on = 0;
  wires.dead_layer = -1;
  strips.noise_on = 0;
  strips.dead_layer = -1;
  strips.missing_permille = 0;
  strips.neighbour_percent = 0;
  strips.late_percent = 0;
endfunction

function automatic void wilson(int found, int total, output real low, output real high);
  real z = 1.959964;
  real p;
  real centre;
  real half;
  real scale;
  if (total <= 0) begin
    low  = 0.0;
    high = 1.0;
    return;
  end
  p = real'(found) / total;
  scale = 1.0 + z * z / total;
  centre = (p + z * z / (2.0 * total)) / scale;
  half = z * $sqrt(p * (1.0 - p) / total + z * z / (4.0 * total * total)) / scale;
  low = centre - half;
  high = centre + half;
endfunction

// efficiency figures of the tracks with four or more layers in both planes
task automatic report_efficiency(output real efficiency, output real error);
  real low;
  real high;
  efficiency = (tracks_counted > 0) ? real'(tracks_found) / tracks_counted : 0.0;
  error = (tracks_counted > 0) ? $sqrt(efficiency * (1.0 - efficiency) / tracks_counted) : 1.0;
  wilson(tracks_found, tracks_counted, low, high);
  for (int a = 4; a <= 6; a++)
    for (int c = 4; c <= 6; c++)
      if (counted_by_layers[a][c] > 0)
        $display(
            "FIGURE chamber_efficiency_layers%0d_%0d %0.4f of %0d",
            a,
            c,
            real'(found_by_layers[a][c]) / counted_by_layers[a][c],
            counted_by_layers[a][c]
        );
  $display("FIGURE chamber_efficiency_tracks %0d", tracks_counted);
  $display("FIGURE chamber_efficiency %0.4f +- %0.4f", efficiency, error);
  $display(
      "FIGURE chamber_efficiency_interval %0.2f%% of %0d tracks, 95%% Wilson interval %0.2f%% to %0.2f%%",
      100.0 * efficiency, tracks_counted, 100.0 * low, 100.0 * high);
  $display(
      "FIGURE chamber_segments %0d of %0d tracks with an ALCT, %0d with a CLCT, %0d paired of %0d with both",
      anode_found, tracks_judged, cathode_found, segments_paired, segments_formed);
  $display(
      "FIGURE chamber_senders ALCT at the right BX for %0.4f, CLCT for %0.4f of the %0d tracks",
      real'(anode_found_counted) / (tracks_counted > 0 ? tracks_counted : 1),
      real'(cathode_found_counted) / (tracks_counted > 0 ? tracks_counted : 1), tracks_counted);
  $display("FIGURE chamber_efficiency_expected %0.4f", EFFICIENCY_EXPECTED);
  $display("FIGURE chamber_efficiency_target %0.2f", EFFICIENCY_TARGET);
endtask

// every counter of the correlator, its status and the error counts of all three blocks
task automatic expect_counters();
  bit [31:0] anode_lcts;
  bit [31:0] cathode_clcts;
  expect_corr(ADDR_CORR_STATUS);
  expect_corr(ADDR_CORR_COUNTERS, 11);
  expect_corr(ADDR_CORR_ERRORS, 6);
  expect_corr(ADDR_CORR_TRANSITIONS, 16);
  check(lct_sb.read(ADDR_CORR_ERRORS + 4) == 0 && lct_sb.read(ADDR_CORR_ERRORS + 5) == 0,
        "the model counts BXN mismatches");
  check(lct_sb.read(ADDR_CORR_ERRORS) == 0 && lct_sb.read(ADDR_CORR_ERRORS + 1) == 0,
        "the model counts capture errors");
  check(lct_sb.read(ADDR_CORR_STATUS) == 0, "the model sets a correlator flag");
  anode_lcts = u_alct_sb.counter_expected(u_alct_sb.regs.ADDR_CNT_LCT);
  cathode_clcts = clct_sb.read(clct_sb.model.regs.ADDR_CNT_CLCT);
  expect_reg(ANODE, u_alct_sb.regs.ADDR_CNT_LCT, anode_lcts, "anode CNT_LCT");
  expect_reg(ANODE, u_alct_sb.regs.ADDR_CNT_BX0_ERROR, 0, "anode CNT_BX0_ERROR");
  expect_reg(CATHODE, clct_sb.model.regs.ADDR_CNT_CLCT, cathode_clcts, "cathode CNT_CLCT");
  expect_reg(CATHODE, clct_sb.model.regs.ADDR_CNT_BX0_ERROR, 0, "cathode CNT_BX0_ERROR");
endtask

task automatic finish_test(int need_matched);
  string reason = "";
  int total;
  wait_bx(LCT_LATENCY + 40);
  u_alct_sb.drain_check();
  total = test_errors + prediction_errors + u_alct_sb.errors + u_sink.errors + clct_sb.errors +
      lct_sb.errors + jtag[ANODE].errors + jtag[CATHODE].errors + jtag[CORRELATOR].errors;
  $display(
      "summary %s: ALCT words compared %0d (%0d nonzero, %0d skipped), CLCT BX compared %0d (%0d nonzero), LCT BX compared %0d (%0d nonzero), LCTs %0d (matched %0d, ALCT-only %0d, CLCT-only %0d), tracks judged %0d, BXN checked %0d, cycles %0d",
      test_name, u_alct_sb.lct_compared, u_alct_sb.lct_nonzero, u_alct_sb.lct_skipped,
      clct_sb.compared_bx, clct_sb.nonzero_bx, lct_sb.compared_bx, lct_sb.nonzero_bx,
      lct_sb.lcts_seen, lct_sb.lcts_by_kind[0], lct_sb.lcts_by_kind[1], lct_sb.lcts_by_kind[2],
      tracks_judged, bxn_checked, cycles_run);
  if (total > 0) reason = $sformatf("%0d errors", total);
  else if (u_alct_sb.lct_nonzero == 0 || clct_sb.nonzero_bx == 0) reason = "no segment compared";
  else if (u_alct_sb.lct_skipped > 0) reason = "anode words left uncompared";
  else if (lct_sb.lcts_by_kind[0] < need_matched)
    reason = $sformatf(
        "%0d matched LCTs compared, %0d wanted", lct_sb.lcts_by_kind[0], need_matched
    );
  if (reason != "") begin
    $display("TEST %s FAILED: %s", test_name, reason);
    $fatal(1, "test failed");
  end
  $display("TEST %s PASSED", test_name);
  $finish;
endtask

// directed tracks at the chamber ends and seams, then random tracks under the chamber law, with a
// short orbit, a BC reset and BX0s shared by the three blocks
task automatic test_chamber_smoke();
  localparam int ORBIT_LENGTH = 700;
  localparam int BXN_OFFSET = 9;
  int  wire_groups [$] = '{0, 1, 15, 16, 47, 48, 63, 95, 110, 111};
  int  half_strips [$] = '{0, 223, 31, 32, 64, 95, 96, 160, 1, 222};
  int  count = 400;
  int  bx;
  int  bc_reset_bx;
  real efficiency;
  real error;
  void'($value$plusargs("TRACKS=%d", count));
  set_up_chip(ORBIT_LENGTH, BXN_OFFSET);

  // BC reset and BX0s on the orbit that it starts
  bc_reset_bx = current_bx() + 10;
  strobes.nominal(STROBE_BC_RESET, bc_reset_bx);
  for (int b = bc_reset_bx + ORBIT_LENGTH; b < bc_reset_bx + 20 * ORBIT_LENGTH; b += ORBIT_LENGTH)
    strobes.nominal(STROBE_BX0, b);

  // directed, every layer present and no noise
  quiet_chamber();
  bx = current_bx() + 20;
  foreach (wire_groups[i]) begin
    wait_until_bx(bx - 6);
    add_track(bx, wire_groups[i] % NUM_WIRE_GROUPS, half_strips[i] % NUM_HALF_STRIPS, 1, i % 3 == 2,
              4);
    bx += 12;
  end

  // random tracks, some of them accelerator tracks
  wires.noise_on  = 1;
  strips.noise_on = 1;
  for (int i = 0; i < count; i++) begin
    wait_until_bx(bx - 6);
    chamber_law(i);
    add_track(bx, $urandom_range(NUM_WIRE_GROUPS - 1, 0), $urandom_range(NUM_HALF_STRIPS - 1, 0), 0,
              $urandom_range(9, 0) == 0);
    bx += 12;
  end
  wait_until_bx(bx + 30);
  quiet_chamber();
  wait_until_bx(bx + LCT_LATENCY + 10);
  report_efficiency(efficiency, error);
  check(tracks_counted > 0 && efficiency >= EFFICIENCY_EXPECTED - 3.0 * error, $sformatf(
        "efficiency %0d of %0d tracks, more than three deviations below the expectation",
        tracks_found,
        tracks_counted
        ));
  check(segments_formed > count / 2, $sformatf("only %0d tracks had both segments", segments_formed
        ));
  expect_counters();
  finish_test(300);
endtask

// the chamber target at the power-up settings of the two senders
task automatic test_chamber_efficiency();
  int  count = 500;
  int  bx;
  real efficiency;
  real error;
  void'($value$plusargs("TRACKS=%d", count));
  set_up_chip(3564, 0);
  wires.noise_on = 1;
  strips.noise_on = 1;
  bx = current_bx() + 20;
  for (int i = 0; i < count; i++) begin
    wait_until_bx(bx - 6);
    chamber_law(i);
    add_track(bx, $urandom_range(NUM_WIRE_GROUPS - 1, 0), $urandom_range(NUM_HALF_STRIPS - 1, 0),
              0);
    bx += 12;
  end
  wait_until_bx(bx + 30);
  quiet_chamber();
  wait_until_bx(bx + LCT_LATENCY + 10);
  report_efficiency(efficiency, error);
  // the long run holds the point figure to the target, the short one checks the expectation
  if ($test$plusargs("TARGET"))
    check(tracks_counted > 0 && efficiency >= EFFICIENCY_TARGET, $sformatf(
          "efficiency %0d of %0d tracks below the target", tracks_found, tracks_counted));
  else
    check(tracks_counted > 0 && efficiency >= EFFICIENCY_EXPECTED - 3.0 * error, $sformatf(
          "efficiency %0d of %0d tracks, more than three deviations below the expectation",
          tracks_found,
          tracks_counted
          ));
  finish_test(1);
endtask

task automatic run_test(string name);
  start_reset(12);
  case (name)
    "chamber_smoke": test_chamber_smoke();
    "chamber_efficiency": test_chamber_efficiency();
    default: begin
      $display("TEST %s FAILED: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
