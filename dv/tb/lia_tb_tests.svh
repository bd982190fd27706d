// helpers
task automatic wait_bx(int count);
  repeat (8 * count) @(posedge clk);
endtask

function automatic int current_bx();
  return (cycle < 0) ? 0 : cycle / 8;
endfunction

function automatic void check(bit condition, string message);
  if (!condition) begin
    test_errors++;
    $display("ERROR [cycle %0d] %s", cycle, message);
  end
endfunction

function automatic int min_width();
  return u_sb.fast.min_width();
endfunction

// write, then read back once the write is in effect
task automatic write_reg(int addr, bit [31:0] data);
  bit [31:0] expected;
  bit [31:0] seen;
  u_jtag.reg_write(addr, data);
  wait_bx(3);
  if (!u_sb.regs.known_value(addr, expected)) return;
  u_jtag.reg_read(addr, seen);
  check(
      seen === expected, $sformatf(
      "%s read %08x after write of %08x, expected %08x", u_sb.regs.name(addr), seen, data, expected
      ));
endtask

task automatic read_reg(int addr, output bit [31:0] data);
  u_jtag.reg_read(addr, data);
endtask

task automatic expect_reg(int addr, bit [31:0] expected);
  bit [31:0] data;
  read_reg(addr, data);
  check(data === expected, $sformatf(
        "%s read %08x, expected %08x", u_sb.regs.name(addr), data, expected));
endtask

task automatic expect_config(int addr);
  bit [31:0] expected;
  void'(u_sb.regs.known_value(addr, expected));
  expect_reg(addr, expected);
endtask

task automatic expect_counter(int addr);
  bit [31:0] data;
  read_reg(addr, data);
  check(data === u_sb.counter_expected(addr), $sformatf(
        "%s read %0d, model %0d", u_sb.regs.name(addr), data, u_sb.counter_expected(addr)));
endtask

task automatic clear_counters();
  int addrs[$];
  u_sb.regs.counter_addresses(addrs);
  foreach (addrs[i]) u_jtag.reg_write(addrs[i], '0);
  wait_bx(3);
endtask

task automatic expect_counters();
  int addrs[$];
  u_sb.regs.counter_addresses(addrs);
  foreach (addrs[i]) expect_counter(addrs[i]);
endtask

function automatic void l1a_at(int bx, int phase = 0);
  strobes.nominal(STROBE_L1A, bx, phase, min_width());
endfunction

function automatic void strobe_at(int strobe, int bx, int phase = 0);
  strobes.nominal(strobe, bx, phase, min_width());
endfunction

// BXN the model predicts for a later BX when no strobe intervenes; the record of the previous BX may
// not be formed yet in phase 0, so the one before is used
function automatic int predicted_bxn(int bx);
  int last = current_bx() - 2;
  int orbit = int'(u_sb.cfg.cfg.orbit_length);
  lia_ref_bx_t rec;
  void'(u_sb.fast.get_bx(last, rec));
  return (rec.bxn + bx - last) % orbit;
endfunction

// first BX at least lead BX ahead whose BXN will be target
function automatic int bx_with_bxn(int target, int lead = 4);
  int bx = current_bx() + lead;
  int orbit = int'(u_sb.cfg.cfg.orbit_length);
  int now = predicted_bxn(bx);
  return bx + ((target - now) % orbit + orbit) % orbit;
endfunction

// random tracks and L1As; no L1A while busy is high
task automatic traffic(int count, int track_percent, int l1a_percent);
  for (int i = 0; i < count; i++) begin
    int bx = current_bx();
    if ($urandom_range(99, 0) < track_percent)
      void'(chamber.add_track(bx + 4, $urandom_range(chamber.num_keys() - 1, 0)));
    // random L1As keep two BX from any other, so that no two are accepted in one BX
    if (!busy && $urandom_range(
            99, 0
        ) < l1a_percent && strobes.quiet(
            STROBE_L1A, 8 * (bx + 1), 8 * (bx + 6)
        ))
      l1a_at(bx + 3, $urandom_range(7, 0));
    wait_bx(1);
  end
endtask

task automatic drain(int count = 260);
  chamber.noise_on = 0;
  wait_bx(count);
endtask

task automatic start_reset(int cycles = 12);
  @(negedge clk);
  reset_left = cycles;
  @(posedge clk);
  wait (rst_n == 1'b1);
  @(posedge clk);
endtask

task automatic finish_test(bit need_lcts = 0, bit need_events = 0);
  string reason = "";
  int total;
  u_sb.drain_check();
  total = test_errors + u_sb.errors + u_jtag.errors + u_sink.errors;
  $display(
      "summary %s: lct compared %0d (nonzero %0d, skipped %0d), latency checks %0d, events %0d (%0d words), order checks %0d, masked bits %0d, tdo_en checks %0d, cycles %0d",
      test_name, u_sb.lct_compared, u_sb.lct_nonzero, u_sb.lct_skipped, u_sb.latency_checked,
      u_sb.events_compared, u_sb.event_words_compared, u_sb.event_order_checked,
      u_sb.masked_checked, u_jtag.tdo_en_checks, cycles_run);
  if (total > 0) reason = $sformatf("%0d errors", total);
  else if (need_lcts && u_sb.lct_nonzero == 0) reason = "no LCT compared";
  else if (need_events && u_sb.events_compared == 0) reason = "no event compared";
  if (reason != "") begin
    $display("TEST %s FAILED: %s", test_name, reason);
    $fatal(1, "test failed");
  end
  $display("TEST %s PASSED", test_name);
  $finish;
endtask

// default traffic with every comparison
task automatic test_smoke();
  chamber.noise_on = 1;
  traffic(400, 15, 6);
  drain();
  finish_test(1, 1);
endtask

task automatic test_fast_consecutive_l1a();
  chamber.noise_on = 1;
  traffic(40, 20, 0);
  for (int burst = 0; burst < 4; burst++) begin
    int bx = current_bx() + 3;
    int phase = $urandom_range(7, 0);
    for (int i = 0; i <= burst + 1; i++) l1a_at(bx + i, phase);
    traffic(40, 20, 0);
  end
  drain();
  check(u_sb.fast.l1a_count() == 2 + 3 + 4 + 5, $sformatf(
        "model accepted %0d L1As", u_sb.fast.l1a_count()));
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  finish_test(1, 1);
endtask

// glitches, stretched, bounced and too-wide pulses on every strobe
task automatic test_fast_pulse_shapes();
  int start;
  traffic(20, 20, 0);
  for (int wmin = 2; wmin <= 4; wmin += 2) begin
    if (wmin != 2) write_reg(u_sb.regs.ADDR_FAST_CTRL, 32'h0000_0080 | wmin);
    for (int strobe = 0; strobe < NUM_STROBES; strobe++) begin
      for (int width = 1; width < wmin; width++) begin
        strobes.pulse(strobe, 8 * (current_bx() + 3) + $urandom_range(7, 0), width);
        traffic(3, 20, 0);
      end
      start = 8 * (current_bx() + 3) + $urandom_range(7, 0);
      strobes.pulse(strobe, start, wmin + 3);
      traffic(4, 20, 0);
      start = 8 * (current_bx() + 3) + $urandom_range(7, 0);
      strobes.bounced(strobe, start, wmin + 1, wmin - 1, 3);
      traffic(4, 20, 0);
      start = 8 * (current_bx() + 3) + 7 - (wmin - 1);
      strobes.bounced(strobe, start, wmin, wmin, wmin);
      traffic(4, 20, 0);
      start = 8 * (current_bx() + 3) + $urandom_range(7, 0);
      strobes.pulse(strobe, start, 19);
      traffic(6, 20, 0);
      start = 8 * (current_bx() + 3) + $urandom_range(7, 0);
      strobes.bounced(strobe, start, 7, 1, 7);
      traffic(6, 20, 0);
    end
  end
  drain();
  for (int strobe = 0; strobe < NUM_STROBES; strobe++) begin
    check(u_sb.fast.glitch[strobe] == 4, $sformatf(
          "model glitches %0d on strobe %0d", u_sb.fast.glitch[strobe], strobe));
    expect_counter(u_sb.regs.ADDR_CNT_GLITCH + strobe);
    expect_counter(u_sb.regs.ADDR_CNT_TOO_WIDE + strobe);
  end
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  expect_counter(u_sb.regs.ADDR_CNT_BX0_ERROR);
  finish_test(1, 1);
endtask

// two L1As accepted in one BX act once, and CNT_L1A counts both
task automatic test_fast_two_l1a_one_bx();
  chamber.noise_on = 1;
  traffic(30, 20, 0);
  for (int i = 0; i < 4; i++) begin
    strobes.bounced(STROBE_L1A, 8 * (current_bx() + 3) + (i % 2), 2, 2, 2);
    traffic(20, 20, 0);
  end
  l1a_at(current_bx() + 3, 3);
  drain();
  check(u_sb.fast.l1a_count() == 9, $sformatf("model accepted %0d L1As", u_sb.fast.l1a_count()));
  check(u_sb.fast.l1a_bx.size() == 5, $sformatf("model has %0d L1A notices", u_sb.fast.l1a_bx.size()
        ));
  check(u_sb.dut_events.size() == 5 && u_sb.dut_events[4][0] === 32'hA000_0004, $sformatf(
        "%0d events, the last one numbered %08x",
        u_sb.dut_events.size(),
        (u_sb.dut_events.size() > 0) ? u_sb.dut_events[$][0] : 32'h0
        ));
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  finish_test(1, 1);
endtask

// L1A accepted at every sample of the BX, at default, minimum and maximum L+P
task automatic test_fast_strobe_phases();
  int settings[3] = '{32'h0208_0078, 32'h0208_0004, 32'h1F20_01E0};
  chamber.noise_on = 1;
  foreach (settings[s]) begin
    if (s > 0) write_reg(u_sb.regs.ADDR_READOUT_CTRL, settings[s]);
    traffic(40, 25, 0);
    for (int phase = 0; phase < 8; phase++) begin
      l1a_at(current_bx() + 3, phase);
      traffic(7, 25, 0);
    end
    traffic((s == 2) ? 520 : 160, 25, 0);
  end
  drain();
  finish_test(1, 1);
endtask

// BC reset and resync in mid-traffic, also in the BX of an L1A or a BX0
task automatic test_fast_bc_reset_resync();
  int bx;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_L1A_OFFSET, 32'h0000_1234);
  write_reg(u_sb.regs.ADDR_ORBIT, 32'h0020_0DEC);
  traffic(60, 20, 8);
  for (int round = 0; round < 3; round++) begin
    bx = current_bx() + 3;
    strobe_at(STROBE_BC_RESET, bx, $urandom_range(7, 0));
    traffic(30, 20, 8);
    bx = current_bx() + 3;
    strobe_at(STROBE_RESYNC, bx, $urandom_range(7, 0));
    traffic(30, 20, 8);
    bx = current_bx() + 3;
    strobe_at(STROBE_RESYNC, bx, 1);
    l1a_at(bx, 5);
    traffic(30, 20, 8);
    bx = current_bx() + 3;
    strobe_at(STROBE_BC_RESET, bx, 2);
    strobe_at(STROBE_BX0, bx, 6);
    l1a_at(bx + 1, 0);
    traffic(30, 20, 8);
  end
  drain();
  check(u_sb.fast.bx0_errors == 0, "BX0 after BC reset counted as error by the model");
  expect_counter(u_sb.regs.ADDR_CNT_BX0_ERROR);
  finish_test(1, 1);
endtask

// BX0 at the right and at a wrong count, the wrong one while events are read out
task automatic test_fast_bx0_error();
  bit [31:0] status;
  int bx;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_ORBIT, 32'h0000_00C8);
  traffic(20, 20, 0);
  strobe_at(STROBE_BX0, bx_with_bxn(0), 3);
  traffic(250, 20, 0);
  check(u_sb.fast.bx0_errors == 0, "model counted a matching BX0");
  for (int i = 0; i < 5; i++) l1a_at(current_bx() + 3 + 2 * i, i);
  traffic(11, 30, 0);
  bx = current_bx() + 2;
  if (predicted_bxn(bx) == 0) bx++;
  strobe_at(STROBE_BX0, bx, 4);
  traffic(2, 30, 0);
  check(daq_valid === 1'b1 || u_sb.readout.events.size() < 5, "BX0 not placed during readout");
  traffic(30, 20, 6);
  drain(200);
  check(u_sb.fast.bx0_errors == 1, $sformatf("model counted %0d BX0 errors", u_sb.fast.bx0_errors));
  expect_counter(u_sb.regs.ADDR_CNT_BX0_ERROR);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[7] === 1'b1, $sformatf("STATUS %08x without bx0_error_flag", status));
  strobe_at(STROBE_RESYNC, current_bx() + 3, 0);
  wait_bx(6);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[7] === 1'b0, $sformatf("STATUS %08x keeps bx0_error_flag after resync", status));
  traffic(20, 20, 10);
  drain(200);
  finish_test(1, 1);
endtask

// auto resync: one stray BX0 is counted and changes no BXN
task automatic test_fast_stray_bx0();
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_ORBIT, 32'h0000_00C8);
  write_reg(u_sb.regs.ADDR_FAST_CTRL, 32'h0000_0162);
  for (int orbit = 0; orbit < 4; orbit++) begin
    strobe_at(STROBE_BX0, bx_with_bxn(0, 30), 2);
    if (orbit == 1) strobe_at(STROBE_BX0, bx_with_bxn(100, 30), 5);
    traffic(200, 15, 5);
  end
  drain(200);
  check(u_sb.fast.bx0_errors == 1, $sformatf("model counted %0d BX0 errors", u_sb.fast.bx0_errors));
  check(u_sb.fast.realignments == 0, "model realigned on a stray BX0");
  expect_counter(u_sb.regs.ADDR_CNT_BX0_ERROR);
  finish_test(1, 1);
endtask

// auto resync: a slip of the BX0 phase is corrected one orbit after it is seen
task automatic test_fast_slip();
  int bx;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_ORBIT, 32'h0000_00C8);
  write_reg(u_sb.regs.ADDR_FAST_CTRL, 32'h0000_0162);
  bx = bx_with_bxn(0, 30);
  for (int orbit = 0; orbit < 5; orbit++) begin
    int at = bx + 200 * orbit + ((orbit >= 2) ? 7 : 0);
    strobe_at(STROBE_BX0, at, 1);
  end
  for (int i = 0; i < 5; i++) traffic(200, 15, 5);
  drain(200);
  check(u_sb.fast.bx0_errors == 2, $sformatf("model counted %0d BX0 errors", u_sb.fast.bx0_errors));
  check(u_sb.fast.realignments == 1, $sformatf("model realigned %0d times", u_sb.fast.realignments
        ));
  expect_counter(u_sb.regs.ADDR_CNT_BX0_ERROR);
  finish_test(1, 1);
endtask

// One round on an orbit of 27 with offset 1: a BC reset, then mismatching BX0s one orbit apart from
// 32 BX later, each followed by an L1A two BX on, and a resync lead BX after the first BX0. A lead of
// 27 puts the resync in the BX of the second BX0, which then becomes the candidate, so a third BX0
// realigns.
task automatic fast_candidate_round(int lead, int bx0_phase, int resync_phase);
  localparam int ORBIT = 27;
  localparam int OFFSET = 1;
  int reset_bx = current_bx() + 6;
  int first = reset_bx + 32;
  int count = (lead == ORBIT) ? 3 : 2;
  int events = u_sb.dut_events.size();
  int errors = u_sb.fast.bx0_errors;
  int realignments = u_sb.fast.realignments;
  int unaligned = (OFFSET + 32) % ORBIT;
  int due[$];

  // strobes
  strobe_at(STROBE_BC_RESET, reset_bx, $urandom_range(7, 0));
  for (int i = 0; i < count; i++) begin
    strobe_at(STROBE_BX0, first + i * ORBIT, bx0_phase);
    l1a_at(first + i * ORBIT + 2, $urandom_range(7, 0));
    due.push_back(((i == count - 1) ? OFFSET + 2 : unaligned + 2) % ORBIT);
  end
  strobe_at(STROBE_RESYNC, first + lead, resync_phase);
  traffic(first + (count - 1) * ORBIT + 70 - current_bx(), 30, 0);

  // counter by the specification
  for (int i = 0; i < count; i++) begin
    lia_ref_bx_t rec;
    int bx = first + i * ORBIT;
    int bxn = (i == count - 1) ? OFFSET : unaligned;
    check(u_sb.fast.get_bx(bx, rec) && rec.bxn == bxn, $sformatf(
          "resync lead %0d: model BXN %0d in the BX of BX0 %0d, specification %0d",
          lead,
          rec.bxn,
          i,
          bxn
          ));
  end
  check(u_sb.fast.realignments == realignments + 1, $sformatf(
        "resync lead %0d: model realigned %0d times", lead, u_sb.fast.realignments - realignments));
  check(u_sb.fast.bx0_errors == errors + count, $sformatf(
        "resync lead %0d: model counted %0d BX0 errors", lead, u_sb.fast.bx0_errors - errors));

  // H1 of each L1A
  check(u_sb.dut_events.size() == events + count, $sformatf(
        "resync lead %0d: %0d events for %0d L1As", lead, u_sb.dut_events.size() - events, count));
  for (int i = 0; i < count && events + i < u_sb.dut_events.size(); i++) begin
    bit [31:0] h1 = u_sb.dut_events[events+i][1];
    check(h1[31:28] == 4'hB && int'(h1[11:0]) == due[i], $sformatf(
          "resync lead %0d: H1 %08x of L1A %0d, BXN %0d due", lead, h1, i, due[i]));
  end
endtask

// auto resync with a resync in the BX of a mismatching BX0, before it, and in the BX of the next
task automatic test_fast_resync_bx0_candidate();
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_ORBIT, 32'h0001_001B);
  write_reg(u_sb.regs.ADDR_FAST_CTRL, 32'h0000_0162);
  write_reg(u_sb.regs.ADDR_READOUT_CTRL, 32'h0001_0008);
  fast_candidate_round(0, 1, 6);
  fast_candidate_round(0, 6, 1);
  fast_candidate_round(-1, $urandom_range(7, 0), $urandom_range(7, 0));
  fast_candidate_round(-2, $urandom_range(7, 0), $urandom_range(7, 0));
  fast_candidate_round(27, $urandom_range(7, 0), $urandom_range(7, 0));
  drain(100);
  expect_counter(u_sb.regs.ADDR_CNT_BX0_ERROR);
  finish_test(1, 1);
endtask

// orbit length, BXN offset and L1A offset changed, counters wrapping
task automatic test_fast_orbit_offsets();
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_ORBIT, 32'h0011_012C);
  write_reg(u_sb.regs.ADDR_L1A_OFFSET, 32'h00FF_FFFD);
  strobe_at(STROBE_BC_RESET, current_bx() + 3, 4);
  strobe_at(STROBE_RESYNC, current_bx() + 3, 4);
  traffic(340, 15, 6);
  fork
    write_reg(u_sb.regs.ADDR_ORBIT, 32'h0005_0096);
    begin
      traffic(100, 15, 6);
      strobe_at(STROBE_BC_RESET, current_bx() + 3, 5);
    end
  join
  traffic(200, 15, 6);
  write_reg(u_sb.regs.ADDR_L1A_OFFSET, 32'h0000_0042);
  strobe_at(STROBE_RESYNC, current_bx() + 3, 7);
  strobe_at(STROBE_BC_RESET, current_bx() + 40, 0);
  traffic(200, 15, 6);
  drain();
  finish_test(1, 1);
endtask

// strobes during reset are ignored; a strobe high from the first cycle after reset counts
task automatic test_fast_reset_strobes();
  traffic(20, 0, 0);
  strobes.clear();
  @(negedge clk);
  reset_left = 16;
  @(posedge clk);
  wait (reset_left == 1);
  @(posedge clk);
  strobes.pulse(STROBE_L1A, 0, 4);
  strobes.pulse(STROBE_BX0, 0, 1);
  strobes.pulse(STROBE_BC_RESET, 0, 1);
  strobes.pulse(STROBE_RESYNC, 0, 1);
  strobes.pulse(STROBE_TEST_PULSE, 0, 1);
  reset_strobes_high = 1;
  wait (rst_n == 1'b1);
  reset_strobes_high = 0;
  traffic(200, 10, 0);
  for (int strobe = 0; strobe < NUM_STROBES; strobe++)
    expect_counter(u_sb.regs.ADDR_CNT_GLITCH + strobe);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  check(u_sb.fast.l1a_count() == 1, "model did not accept the L1A of cycle 0");
  drain(60);
  finish_test(0, 1);
endtask

// TAP: IDCODE, capture, BYPASS and every arc of the state machine
task automatic test_cfg_idcode_bypass();
  bit [31:0] idcode;
  bit [31:0] out;
  bit [3:0] captured;
  bit [3:0] codes[] = '{4'hF, 4'h0, 4'h7, 4'hA, 4'hE};
  u_jtag.read_idcode(idcode);
  check(idcode === 32'h1A1C_7001, $sformatf("IDCODE %08x", idcode));
  u_jtag.reset_trst();
  u_jtag.tms_sequence('{0});
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === 32'h1A1C_7001, $sformatf("IDCODE after i_trst_n %08x", idcode));
  foreach (codes[i]) begin
    bit [31:0] pattern = $urandom();
    u_jtag.half_period = $urandom_range(12, 8);
    u_jtag.scan_ir(codes[i], captured);
    check(captured === 4'b0101, $sformatf("Capture-IR gave %b", captured));
    u_jtag.scan_dr(17, pattern, out, $urandom_range(15, 1));
    check(out[16:0] === {pattern[15:0], 1'b0}, $sformatf(
          "BYPASS %h: shifted %05x, out %05x", codes[i], pattern[16:0], out[16:0]));
  end
  u_jtag.scan_ir(4'h1, captured, 2);
  u_jtag.scan_dr(32, '0, idcode, 9);
  check(idcode === 32'h1A1C_7001, $sformatf("IDCODE with pauses %08x", idcode));
  u_jtag.half_period = 8;
  u_jtag.walk_all_arcs();
  u_jtag.walk_all_arcs();
  u_jtag.tms_sequence('{0});
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === 32'h1A1C_7001, $sformatf("IDCODE after arc walk %08x", idcode));
  finish_test();
endtask

// runs of consecutive addresses, as first address and length
function automatic void address_runs(int addrs[$], ref int firsts[$], ref int lengths[$]);
  firsts.delete();
  lengths.delete();
  foreach (addrs[i]) begin
    if (i > 0 && addrs[i] == addrs[i-1] + 1) lengths[$]++;
    else begin
      firsts.push_back(addrs[i]);
      lengths.push_back(1);
    end
  end
endfunction

task automatic write_random_blocks(int addrs[$]);
  int firsts [$];
  int lengths[$];
  address_runs(addrs, firsts, lengths);
  foreach (firsts[r]) begin
    bit [31:0] data[$];
    for (int w = 0; w < lengths[r]; w++) data.push_back($urandom());
    u_jtag.reg_write_block(firsts[r], data);
  end
endtask

task automatic expect_config_blocks(int addrs[$]);
  int firsts [$];
  int lengths[$];
  address_runs(addrs, firsts, lengths);
  foreach (firsts[r]) begin
    bit [31:0] data[$];
    u_jtag.reg_read_block(firsts[r], lengths[r], data);
    foreach (data[w]) begin
      bit [31:0] expected;
      void'(u_sb.regs.known_value(firsts[r] + w, expected));
      check(data[w] === expected, $sformatf(
            "%s block read %08x, expected %08x", u_sb.regs.name(firsts[r] + w), data[w], expected));
    end
  end
endtask

// reset values, every register written and read back, read-only and unused addresses
task automatic test_cfg_registers();
  int addrs[$];
  int unused[] = '{
      'h0004,
      'h000F,
      'h0013,
      'h0023,
      'h0033,
      'h0042,
      'h0052,
      'h0100 + 6,
      'h0200 + 3 * NUM_SLICES,
      'h0240 + 3 * NUM_SLICES,
      'h0280 + 3 * NUM_SLICES,
      'h0309,
      'h0315,
      'h031D,
      'h0320,
      'h0400 + 3 * NUM_SLICES,
      'h0600,
      'h7FFF,
      'hFFFF
  };
  bit [31:0] status;
  u_sb.regs.rw_addresses(addrs);
  expect_config(u_sb.regs.ADDR_ID);
  expect_config_blocks(addrs);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status === 32'h0, $sformatf("STATUS after reset %08x", status));
  foreach (unused[i]) expect_reg(unused[i], '0);

  // random values everywhere through WRITE_INC, then read back through READ_INC
  write_random_blocks(addrs);
  wait_bx(3);
  expect_config_blocks(addrs);

  // writes to read-only and unused addresses change nothing
  u_jtag.reg_write(u_sb.regs.ADDR_ID, 32'hFFFF_FFFF);
  u_jtag.reg_write(u_sb.regs.ADDR_STATUS, 32'hFFFF_FFFF);
  u_jtag.reg_write(u_sb.regs.ADDR_SPY_STATUS, 32'hFFFF_FFFF);
  foreach (unused[i]) u_jtag.reg_write(unused[i], 32'hFFFF_FFFF);
  wait_bx(3);
  expect_config(u_sb.regs.ADDR_ID);
  foreach (unused[i]) expect_reg(unused[i], '0);
  expect_config_blocks(addrs);

  // single WRITE and READ of every register below the arrays
  foreach (addrs[i])
    if (addrs[i] < u_sb.regs.ADDR_PHASE_DELAY) u_jtag.reg_write(addrs[i], $urandom());
  wait_bx(3);
  foreach (addrs[i]) if (addrs[i] < u_sb.regs.ADDR_PHASE_DELAY) expect_config(addrs[i]);
  finish_test();
endtask

// five TMS high in the middle of a write commits nothing
task automatic test_cfg_tms_reset_mid_write();
  bit [31:0] out;
  bit [3:0] captured;
  bit bits_out[$];
  bit bits_in[$];
  write_reg(u_sb.regs.ADDR_SCRATCH, 32'hA5A5_0001);
  write_reg(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_1342);
  // the exit from Shift-DR shifts one more bit, so at most 31 bits reach the register
  for (int cut = 1; cut < 31; cut += 5) begin
    int addr = (cut % 2 == 1) ? u_sb.regs.ADDR_SCRATCH : u_sb.regs.ADDR_TRIG_CTRL;
    u_jtag.scan_ir(4'h2, captured);
    u_jtag.scan_dr(16, addr, out);
    u_jtag.scan_ir(4'h3, captured);
    u_jtag.tms_sequence('{1, 0, 0});
    bits_in.delete();
    for (int i = 0; i < cut; i++) bits_in.push_back(1'($urandom()));
    foreach (bits_in[i]) begin
      bit tdo_bit;
      u_jtag.clock_bit(1'b0, bits_in[i], tdo_bit);
    end
    u_jtag.tms_sequence('{1, 1, 1, 1, 1, 0});
    wait_bx(3);
    expect_reg(u_sb.regs.ADDR_SCRATCH, 32'hA5A5_0001);
    expect_reg(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_1342);
  end

  // and in the middle of an address scan
  u_jtag.scan_ir(4'h2, captured);
  u_jtag.scan_dr(16, u_sb.regs.ADDR_SCRATCH, out);
  u_jtag.scan_ir(4'h2, captured);
  u_jtag.tms_sequence('{1, 0, 0});
  for (int i = 0; i < 9; i++) begin
    bit tdo_bit;
    u_jtag.clock_bit(1'b0, 1'b1, tdo_bit);
  end
  u_jtag.tms_sequence('{1, 1, 1, 1, 1, 0});
  u_jtag.scan_ir(4'h4, captured);
  u_jtag.scan_dr(32, '0, out);
  check(out === 32'hA5A5_0001, $sformatf("address scan cut by TMS reset still moved: read %08x", out
        ));
  finish_test();
endtask

// i_trst_n alone in mid-traffic leaves trigger, readout and configuration alone
task automatic test_cfg_trst_traffic();
  bit [ 3:0] captured;
  bit [31:0] out;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_SCRATCH, 32'h1234_5678);
  fork
    traffic(500, 20, 6);
    begin
      for (int i = 0; i < 3; i++) begin
        u_jtag.scan_ir(4'h2, captured);
        u_jtag.scan_dr(16, u_sb.regs.ADDR_SCRATCH, out);
        u_jtag.scan_ir(4'h3, captured);
        u_jtag.tms_sequence('{1, 0, 0});
        for (int b = 0; b < 20; b++) begin
          bit tdo_bit;
          u_jtag.clock_bit(1'b0, 1'($urandom()), tdo_bit);
        end
        u_jtag.reset_trst($urandom_range(40, 3));
        u_jtag.tms_sequence('{0});
        u_jtag.scan_dr(32, '0, out);
        check(out === 32'h1A1C_7001, $sformatf("IDCODE after i_trst_n %08x", out));
        expect_config(u_sb.regs.ADDR_SCRATCH);
      end
    end
  join
  drain();
  finish_test(1, 1);
endtask

// BYPASS devices before and after the block in one chain
task automatic test_cfg_chain();
  int leading[] = '{2, 0, 1, 3};
  int trailing[] = '{3, 1, 0, 2};
  bit [31:0] idcode;
  bit [31:0] data[$];
  foreach (leading[i]) begin
    u_jtag.devices_before = leading[i];
    u_jtag.devices_after  = trailing[i];
    u_jtag.read_idcode(idcode);
    check(idcode === 32'h1A1C_7001, $sformatf(
          "IDCODE in chain %0d+%0d: %08x", leading[i], trailing[i], idcode));
    u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, $urandom());
    u_jtag.reg_write(u_sb.regs.ADDR_READOUT_ID, $urandom());
    u_jtag.reg_write(u_sb.regs.ADDR_HOT_MASK + 1, $urandom());
    u_jtag.reg_write(u_sb.regs.ADDR_HOT_MASK + 2, $urandom(), 1);
    wait_bx(3);
    expect_config(u_sb.regs.ADDR_SCRATCH);
    expect_config(u_sb.regs.ADDR_READOUT_ID);
    u_jtag.reg_read_block(u_sb.regs.ADDR_HOT_MASK + 1, 3, data);
    for (int w = 0; w < 3; w++) begin
      bit [31:0] expected;
      void'(u_sb.regs.known_value(u_sb.regs.ADDR_HOT_MASK + 1 + w, expected));
      check(data[w] === expected, $sformatf(
            "chain %0d+%0d HOT_MASK[%0d] read %08x, expected %08x",
            leading[i],
            trailing[i],
            1 + w,
            data[w],
            expected
            ));
    end
  end
  u_jtag.devices_before = 0;
  u_jtag.devices_after  = 0;
  finish_test();
endtask

// a TAP access in the first cycle after i_rst_n and after i_trst_n
task automatic test_cfg_first_cycle();
  bit [31:0] idcode;
  bit tdo_bit;
  write_reg(u_sb.regs.ADDR_SCRATCH, 32'h0BAD_CAFE);
  u_jtag.set_pins(1'b0, 1'b0);
  @(negedge clk);
  reset_left = 10;
  repeat (10) @(posedge clk);
  u_jtag.release_edge = 1;
  u_jtag.clock_bit(1'b0, 1'b0, tdo_bit, 0);
  u_jtag.release_edge = 0;
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === 32'h1A1C_7001, $sformatf("IDCODE from the first cycle after reset %08x", idcode
        ));
  expect_config(u_sb.regs.ADDR_SCRATCH);
  u_jtag.reset_tms();
  u_jtag.trst_then_edge(15);
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === 32'h1A1C_7001, $sformatf(
        "IDCODE from the first cycle after i_trst_n %08x", idcode));
  write_reg(u_sb.regs.ADDR_SCRATCH, 32'h600D_F00D);
  expect_config(u_sb.regs.ADDR_SCRATCH);
  finish_test();
endtask

// i_rst_n alone in mid-traffic, then strobe and TAP access in its first cycle
task automatic test_reset_mid_traffic();
  bit [31:0] idcode;
  bit tdo_bit;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_SCRATCH, 32'h0000_BEEF);
  write_reg(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_4343);
  for (int i = 0; i < 20; i++) l1a_at(current_bx() + 3 + 3 * i, i % 8);
  traffic(150, 20, 0);
  u_jtag.set_pins(1'b0, 1'b0);
  @(negedge clk);
  reset_left = $urandom_range(30, 5);
  repeat (reset_left) @(posedge clk);
  u_jtag.release_edge = 1;
  strobes.pulse(STROBE_L1A, 0, 4);
  u_jtag.clock_bit(1'b0, 1'b0, tdo_bit, 0);
  u_jtag.release_edge = 0;
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === 32'h1A1C_7001, $sformatf("IDCODE from the first cycle after reset %08x", idcode
        ));
  expect_config(u_sb.regs.ADDR_SCRATCH);
  expect_config(u_sb.regs.ADDR_TRIG_CTRL);
  traffic(200, 20, 6);
  drain();
  check(u_sb.fast.l1a_bx.size() > 0 && u_sb.fast.l1a_bx[0] == 0, "L1A of cycle 0 not in the model");
  finish_test(1, 1);
endtask

// counters against the model over a mixed run
task automatic test_cfg_counters();
  bit [671:0] automask;
  clear_counters();
  write_reg(u_sb.regs.ADDR_AUTOMASK_CTRL, 32'h0108_0040);
  chamber.noise_on = 1;
  chamber.add_bad(chamber.channel_of(37, 3), lia_tb_chamber::BAD_HOT, current_bx() + 50);
  chamber.add_bad(chamber.channel_of(5, 1), lia_tb_chamber::BAD_STUCK, current_bx() + 120);
  chamber.add_bad(chamber.channel_of(60 % chamber.num_keys(), 4), lia_tb_chamber::BAD_CHATTER,
                  current_bx() + 80);
  fork
    traffic(600, 20, 6);
    for (int i = 0; i < 40; i++) begin
      int strobe = $urandom_range(NUM_STROBES - 1, 0);
      int start = 8 * (current_bx() + 3) + $urandom_range(7, 0);
      if (strobe != STROBE_BC_RESET && strobe != STROBE_RESYNC)
        strobes.pulse(strobe, start, $urandom_range(9, 1));
      wait_bx(14);
    end
  join
  chamber.bad.delete();
  discriminator.restart();
  drain();
  expect_counters();
  for (int w = 0; w < 3 * NUM_SLICES; w++) begin
    automask = u_sb.trigger.automask_state();
    expect_reg(u_sb.regs.ADDR_AUTOMASK + w, automask[32*w+:32]);
  end
  check(u_sb.trigger.automasked_count >= 2, "model masked fewer than two channels");
  for (int w = 0; w < 3 * NUM_SLICES; w++) u_jtag.reg_write(u_sb.regs.ADDR_AUTOMASK + w, '1);
  wait_bx(3);
  for (int w = 0; w < 3 * NUM_SLICES; w++) expect_reg(u_sb.regs.ADDR_AUTOMASK + w, '0);
  clear_counters();
  expect_counters();
  finish_test(1, 1);
endtask

// SPY_STATUS, the spy bits of STATUS and every known slot against the spy model, once the model has
// passed the BX of the reads. No arm may take effect in the meantime.
// words: how many raw edge words of each slot are read, from word 0
task automatic spy_expect(output int rows, output int hits, input int words = 3 * NUM_SLICES);
  bit [31:0] spy_status;
  bit [31:0] status;
  bit [31:0] data[16][$];
  bit [31:0] expected;
  bit [31:0] defined;
  int read_bx;
  read_reg(u_sb.regs.ADDR_SPY_STATUS, spy_status);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  if (!spy_status[0])
    for (int slot = 0; slot < 16; slot++)
      u_jtag.reg_read_block(u_sb.regs.ADDR_SPY_DATA + 32 * slot, words, data[slot]);
  read_bx = current_bx();
  while (u_sb.readout_next <= read_bx) wait_bx(1);

  u_sb.spy.status(expected, defined);
  check((spy_status & defined) === (expected & defined), $sformatf(
        "SPY_STATUS %08x, model %08x (armed in BX %0d, trigger BX %0d, last BX %0d)",
        spy_status,
        expected,
        u_sb.spy.first_bx,
        u_sb.spy.trigger_bx,
        u_sb.spy.last_bx
        ));
  check(status[10:9] === expected[1:0], $sformatf(
        "STATUS %08x, spy model armed %b done %b", status, expected[0], expected[1]));
  rows = 0;
  hits = 0;
  if (spy_status[0] || expected[0]) return;
  for (int slot = 0; slot < 16; slot++) begin
    bit [31:0] word;
    int bx;
    if (!u_sb.spy.data(slot, 0, word, bx)) continue;
    foreach (data[slot][w]) begin
      void'(u_sb.spy.data(slot, w, word, bx));
      check(
          data[slot][w] === word, $sformatf(
          "SPY_DATA slot %0d (BX %0d) word %0d: %08x, model %08x", slot, bx, w, data[slot][w], word
          ));
      if (bx >= u_sb.spy.first_bx) hits += $countones(word);
    end
    if (bx >= u_sb.spy.first_bx) rows++;
  end
endtask

// spy: arm, send a track, find its hits at the reported trigger slot
task automatic spy_capture(bit [31:0] spy_ctrl, int track_bx, int key);
  bit [31:0] status;
  int trigger_bx = -1;
  int armed_bx;
  int rows;
  int hits;
  bit next_lct = (spy_ctrl[1:0] == 2'd1);
  write_reg(u_sb.regs.ADDR_SPY_CTRL, spy_ctrl);
  write_reg(u_sb.regs.ADDR_COMMAND, 32'h2);
  armed_bx = u_sb.last_write_bx;
  read_reg(u_sb.regs.ADDR_SPY_STATUS, status);
  check(status[1:0] === 2'b01, $sformatf("SPY_STATUS %08x after arm", status));
  if (next_lct) begin
    track_bx = current_bx() + 6;
    void'(chamber.add_track(track_bx, key, 0, 1));
  end
  while (current_bx() < track_bx + 40) wait_bx(1);
  if (next_lct) begin
    for (int bx = armed_bx; bx < current_bx() - 30 && trigger_bx < 0; bx++) begin
      bit [31:0] word;
      int pretrig;
      if (u_sb.trigger.get_lct(bx, word, pretrig) && word[0]) trigger_bx = pretrig;
    end
  end else trigger_bx = track_bx;
  check(trigger_bx >= 0, "model has no LCT for the spy track");
  spy_expect(rows, hits);
  $display("spy capture: armed in BX %0d, trigger BX %0d, last BX %0d, %0d rows, %0d hits",
           armed_bx, u_sb.spy.trigger_bx, u_sb.spy.last_bx, rows, hits);
  check(u_sb.spy.done && u_sb.spy.first_bx == armed_bx && u_sb.spy.trigger_bx == trigger_bx,
        $sformatf(
        "spy model armed in BX %0d with trigger BX %0d, test has %0d and %0d",
        u_sb.spy.first_bx,
        u_sb.spy.trigger_bx,
        armed_bx,
        trigger_bx
        ));
  check(hits >= 6, $sformatf(
        "spy holds %0d hits of the track (trigger BX %0d, track BX %0d)", hits, trigger_bx, track_bx
        ));
endtask

task automatic test_cfg_spy();
  int bx;
  wait_bx(20);
  spy_capture(32'h0000_0041, 0, 21);
  bx = current_bx() + 1000;
  void'(chamber.add_track(bx, 70 % chamber.num_keys(), 0, 1));
  spy_capture({4'h0, 12'(predicted_bxn(bx)), 8'h00, 8'h32}, bx, 0);
  finish_test(1, 0);
endtask

`include "tests_trigger.svh"
`include "tests_readout.svh"
`include "tests_changes.svh"

// register header against the register package and the register map
`define LIA_TB_PKG_VALUE(name) package_value[`"name`"] = longint'(lia_reg_pkg::name)

task automatic test_cfg_header();
  longint package_value[string];
  longint header_value[string];
  string header_macro[string];
  string path = "sw/lia_alct_regs.h";
  string line;
  int file;
  int addrs[$];
  int fixed[$];
  string prefixes[] = '{
      "INPUT_CTRL",
      "INJECT_CTRL",
      "AUTOMASK_CTRL",
      "TRIG_CTRL",
      "FAST_CTRL",
      "ORBIT",
      "L1A_OFFSET",
      "READOUT_CTRL",
      "READOUT_ID",
      "SPY_CTRL"
  };
  int prefix_addr[] = '{
      'h0010,
      'h0011,
      'h0012,
      'h0020,
      'h0030,
      'h0031,
      'h0032,
      'h0040,
      'h0041,
      'h0050
  };

  `LIA_TB_PKG_VALUE(LIA_ADDRESS_LENGTH);
  `LIA_TB_PKG_VALUE(LIA_AUTOMASK_CTRL_ENABLE_MASK);
  `LIA_TB_PKG_VALUE(LIA_AUTOMASK_CTRL_ENABLE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_AUTOMASK_CTRL_HOT_THRESHOLD_BITS);
  `LIA_TB_PKG_VALUE(LIA_AUTOMASK_CTRL_HOT_THRESHOLD_MASK);
  `LIA_TB_PKG_VALUE(LIA_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_AUTOMASK_CTRL_WINDOW_BITS);
  `LIA_TB_PKG_VALUE(LIA_AUTOMASK_CTRL_WINDOW_MASK);
  `LIA_TB_PKG_VALUE(LIA_AUTOMASK_CTRL_WINDOW_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_CHANNEL_WORDS_PER_SLICE);
  `LIA_TB_PKG_VALUE(LIA_COMMAND_CLEAR_UPSET_MASK);
  `LIA_TB_PKG_VALUE(LIA_COMMAND_CLEAR_UPSET_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_COMMAND_INJECT_FIRE_MASK);
  `LIA_TB_PKG_VALUE(LIA_COMMAND_INJECT_FIRE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_COMMAND_SPY_ARM_MASK);
  `LIA_TB_PKG_VALUE(LIA_COMMAND_SPY_ARM_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_DATA_LENGTH);
  `LIA_TB_PKG_VALUE(LIA_DUMP_MODE_FULL);
  `LIA_TB_PKG_VALUE(LIA_DUMP_MODE_FULL3);
  `LIA_TB_PKG_VALUE(LIA_DUMP_MODE_LOCAL);
  `LIA_TB_PKG_VALUE(LIA_DUMP_MODE_NONE);
  `LIA_TB_PKG_VALUE(LIA_ENVELOPE_BITS);
  `LIA_TB_PKG_VALUE(LIA_ENVELOPE_LAYER_BITS);
  `LIA_TB_PKG_VALUE(LIA_ENVELOPE_MASK);
  `LIA_TB_PKG_VALUE(LIA_ENVELOPE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_FAST_CTRL_AUTO_RESYNC_MASK);
  `LIA_TB_PKG_VALUE(LIA_FAST_CTRL_AUTO_RESYNC_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_FAST_CTRL_STROBE_MAX_WIDTH_BITS);
  `LIA_TB_PKG_VALUE(LIA_FAST_CTRL_STROBE_MAX_WIDTH_MASK);
  `LIA_TB_PKG_VALUE(LIA_FAST_CTRL_STROBE_MAX_WIDTH_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_FAST_CTRL_STROBE_MIN_WIDTH_BITS);
  `LIA_TB_PKG_VALUE(LIA_FAST_CTRL_STROBE_MIN_WIDTH_MASK);
  `LIA_TB_PKG_VALUE(LIA_FAST_CTRL_STROBE_MIN_WIDTH_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_IDCODE);
  `LIA_TB_PKG_VALUE(LIA_ID_NUM_SLICES_BITS);
  `LIA_TB_PKG_VALUE(LIA_ID_NUM_SLICES_MASK);
  `LIA_TB_PKG_VALUE(LIA_ID_NUM_SLICES_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_ID_REVISION_BITS);
  `LIA_TB_PKG_VALUE(LIA_ID_REVISION_MASK);
  `LIA_TB_PKG_VALUE(LIA_ID_REVISION_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_ID_REVISION_VALUE);
  `LIA_TB_PKG_VALUE(LIA_ID_SIGNATURE_BITS);
  `LIA_TB_PKG_VALUE(LIA_ID_SIGNATURE_MASK);
  `LIA_TB_PKG_VALUE(LIA_ID_SIGNATURE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_ID_SIGNATURE_VALUE);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_DELAY_BITS);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_DELAY_MASK);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_DELAY_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_KEY_BITS);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_KEY_MASK);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_KEY_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_MODE_BITS);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_MODE_MASK);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_MODE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_ON_TEST_PULSE_MASK);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_ON_TEST_PULSE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_SLICES_BITS);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_SLICES_MASK);
  `LIA_TB_PKG_VALUE(LIA_INJECT_CTRL_SLICES_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_INJECT_MODE_ACCEL);
  `LIA_TB_PKG_VALUE(LIA_INJECT_MODE_COLLISION);
  `LIA_TB_PKG_VALUE(LIA_INJECT_MODE_OFF);
  `LIA_TB_PKG_VALUE(LIA_INJECT_MODE_PATTERN);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_FILTER_WIDTH_BITS);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_FILTER_WIDTH_MASK);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_FILTER_WIDTH_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_LOCKOUT_BITS);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_LOCKOUT_MASK);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_LOCKOUT_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_MASK_ALL_MASK);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_MASK_ALL_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_STRETCH_BITS);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_STRETCH_MASK);
  `LIA_TB_PKG_VALUE(LIA_INPUT_CTRL_STRETCH_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_IR_ADDRESS);
  `LIA_TB_PKG_VALUE(LIA_IR_BYPASS);
  `LIA_TB_PKG_VALUE(LIA_IR_CAPTURE);
  `LIA_TB_PKG_VALUE(LIA_IR_IDCODE);
  `LIA_TB_PKG_VALUE(LIA_IR_LENGTH);
  `LIA_TB_PKG_VALUE(LIA_IR_READ);
  `LIA_TB_PKG_VALUE(LIA_IR_READ_INC);
  `LIA_TB_PKG_VALUE(LIA_IR_WRITE);
  `LIA_TB_PKG_VALUE(LIA_IR_WRITE_INC);
  `LIA_TB_PKG_VALUE(LIA_L1A_OFFSET_BITS);
  `LIA_TB_PKG_VALUE(LIA_L1A_OFFSET_MASK);
  `LIA_TB_PKG_VALUE(LIA_L1A_OFFSET_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_ORBIT_BXN_OFFSET_BITS);
  `LIA_TB_PKG_VALUE(LIA_ORBIT_BXN_OFFSET_MASK);
  `LIA_TB_PKG_VALUE(LIA_ORBIT_BXN_OFFSET_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_ORBIT_LENGTH_BITS);
  `LIA_TB_PKG_VALUE(LIA_ORBIT_LENGTH_MASK);
  `LIA_TB_PKG_VALUE(LIA_ORBIT_LENGTH_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_PHASE_DELAY_BITS);
  `LIA_TB_PKG_VALUE(LIA_PHASE_DELAY_GROUPS_PER_WORD);
  `LIA_TB_PKG_VALUE(LIA_PREF_MODE_ACCEL);
  `LIA_TB_PKG_VALUE(LIA_PREF_MODE_COLLISION);
  `LIA_TB_PKG_VALUE(LIA_PREF_MODE_IGNORE_ACCEL);
  `LIA_TB_PKG_VALUE(LIA_PREF_MODE_IGNORE_COLL);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_L1A_LATENCY_BITS);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_L1A_LATENCY_MASK);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_L1A_LATENCY_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_PRE_BINS_BITS);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_PRE_BINS_MASK);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_PRE_BINS_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_WINDOW_BITS);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_WINDOW_MASK);
  `LIA_TB_PKG_VALUE(LIA_READOUT_CTRL_WINDOW_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_READOUT_ID_CHAMBER_ID_BITS);
  `LIA_TB_PKG_VALUE(LIA_READOUT_ID_CHAMBER_ID_MASK);
  `LIA_TB_PKG_VALUE(LIA_READOUT_ID_CHAMBER_ID_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_READOUT_ID_DUMP_MODE_BITS);
  `LIA_TB_PKG_VALUE(LIA_READOUT_ID_DUMP_MODE_MASK);
  `LIA_TB_PKG_VALUE(LIA_READOUT_ID_DUMP_MODE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_REG_ACCEL_ENVELOPE);
  `LIA_TB_PKG_VALUE(LIA_REG_AUTOMASK);
  `LIA_TB_PKG_VALUE(LIA_REG_AUTOMASK_CTRL);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_AUTOMASKED);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_BX0_ERROR);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_EVENTS_SENT);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_GLITCH);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_L1A);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_LCT);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_LOST);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_OVERFLOW);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_PRETRIG);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_TOO_WIDE);
  `LIA_TB_PKG_VALUE(LIA_REG_CNT_UPSET);
  `LIA_TB_PKG_VALUE(LIA_REG_COLLISION_ENVELOPE);
  `LIA_TB_PKG_VALUE(LIA_REG_COMMAND);
  `LIA_TB_PKG_VALUE(LIA_REG_FAST_CTRL);
  `LIA_TB_PKG_VALUE(LIA_REG_HOT_MASK);
  `LIA_TB_PKG_VALUE(LIA_REG_ID);
  `LIA_TB_PKG_VALUE(LIA_REG_INJECT_CTRL);
  `LIA_TB_PKG_VALUE(LIA_REG_INJECT_PATTERN);
  `LIA_TB_PKG_VALUE(LIA_REG_INPUT_CTRL);
  `LIA_TB_PKG_VALUE(LIA_REG_L1A_OFFSET);
  `LIA_TB_PKG_VALUE(LIA_REG_ORBIT);
  `LIA_TB_PKG_VALUE(LIA_REG_PHASE_DELAY);
  `LIA_TB_PKG_VALUE(LIA_REG_READOUT_CTRL);
  `LIA_TB_PKG_VALUE(LIA_REG_READOUT_ID);
  `LIA_TB_PKG_VALUE(LIA_REG_SCRATCH);
  `LIA_TB_PKG_VALUE(LIA_REG_SPY_CTRL);
  `LIA_TB_PKG_VALUE(LIA_REG_SPY_DATA);
  `LIA_TB_PKG_VALUE(LIA_REG_SPY_STATUS);
  `LIA_TB_PKG_VALUE(LIA_REG_STATUS);
  `LIA_TB_PKG_VALUE(LIA_REG_TRIG_CTRL);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_BXN_BITS);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_BXN_MASK);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_BXN_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_POST_BITS);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_POST_MASK);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_POST_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_TRIGGER_BITS);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_TRIGGER_MASK);
  `LIA_TB_PKG_VALUE(LIA_SPY_CTRL_TRIGGER_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_SPY_SLOTS);
  `LIA_TB_PKG_VALUE(LIA_SPY_SLOT_STRIDE);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_ARMED_MASK);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_ARMED_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_DONE_MASK);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_DONE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_NEXT_SLOT_BITS);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_NEXT_SLOT_MASK);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_NEXT_SLOT_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_TRIGGER_SLOT_BITS);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_TRIGGER_SLOT_MASK);
  `LIA_TB_PKG_VALUE(LIA_SPY_STATUS_TRIGGER_SLOT_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_SPY_TRIGGER_BXN_MATCH);
  `LIA_TB_PKG_VALUE(LIA_SPY_TRIGGER_IMMEDIATE);
  `LIA_TB_PKG_VALUE(LIA_SPY_TRIGGER_NEVER);
  `LIA_TB_PKG_VALUE(LIA_SPY_TRIGGER_NEXT_LCT);
  `LIA_TB_PKG_VALUE(LIA_STATUS_BUSY_MASK);
  `LIA_TB_PKG_VALUE(LIA_STATUS_BUSY_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_STATUS_BX0_ERROR_MASK);
  `LIA_TB_PKG_VALUE(LIA_STATUS_BX0_ERROR_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_STATUS_PENDING_BITS);
  `LIA_TB_PKG_VALUE(LIA_STATUS_PENDING_MASK);
  `LIA_TB_PKG_VALUE(LIA_STATUS_PENDING_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_STATUS_SPY_ARMED_MASK);
  `LIA_TB_PKG_VALUE(LIA_STATUS_SPY_ARMED_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_STATUS_SPY_DONE_MASK);
  `LIA_TB_PKG_VALUE(LIA_STATUS_SPY_DONE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_STATUS_UPSET_MASK);
  `LIA_TB_PKG_VALUE(LIA_STATUS_UPSET_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_STROBE_BC_RESET);
  `LIA_TB_PKG_VALUE(LIA_STROBE_BX0);
  `LIA_TB_PKG_VALUE(LIA_STROBE_L1A);
  `LIA_TB_PKG_VALUE(LIA_STROBE_RESYNC);
  `LIA_TB_PKG_VALUE(LIA_STROBE_TEST_PULSE);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_DRIFT_DELAY_BITS);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_DRIFT_DELAY_MASK);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_DRIFT_DELAY_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_GHOST_DISTANCE_BITS);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_GHOST_DISTANCE_MASK);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_GHOST_DISTANCE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_PREF_MODE_BITS);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_PREF_MODE_MASK);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_PREF_MODE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_PRETRIG_THRESHOLD_BITS);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_PRETRIG_THRESHOLD_MASK);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_TRIG_MODE_BITS);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_TRIG_MODE_MASK);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_TRIG_MODE_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_VALID_THRESHOLD_BITS);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_VALID_THRESHOLD_MASK);
  `LIA_TB_PKG_VALUE(LIA_TRIG_CTRL_VALID_THRESHOLD_SHIFT);
  `LIA_TB_PKG_VALUE(LIA_TRIG_MODE_ACCEL_ONLY);
  `LIA_TB_PKG_VALUE(LIA_TRIG_MODE_ACCEL_VETO);
  `LIA_TB_PKG_VALUE(LIA_TRIG_MODE_COLL_ONLY);
  `LIA_TB_PKG_VALUE(LIA_TRIG_MODE_EITHER);

  // defines of the header
  void'($value$plusargs("REGS_H=%s", path));
  file = $fopen(path, "r");
  if (file == 0) begin
    check(0, $sformatf("cannot open %s", path));
    finish_test();
  end
  while ($fgets(
      line, file
  ) > 0) begin
    string name;
    string value;
    if ($sscanf(line, "#define %s %s", name, value) < 1) continue;
    if (name == "LIA_ALCT_REGS_H") continue;
    if (value.len() > 0 && value[0] == "(" || name.len() > 0 && name[name.len()-1] == ",") begin
      header_macro[name] = line;
      continue;
    end
    if (value.len() > 1 && value[value.len()-1] == "u") value = value.substr(0, value.len() - 2);
    if (value.len() > 2 && value.substr(0, 1) == "0x") begin
      bit [31:0] hex = value.substr(2, value.len() - 1).atohex();
      header_value[name] = {32'h0, hex};
    end else header_value[name] = longint'(value.atoi());
  end
  $fclose(file);

  // every value matches the package, and neither has a name the other lacks
  foreach (header_value[name]) begin
    if (!package_value.exists(name)) check(0, $sformatf("%s is in the header only", name));
    else
      check(header_value[name] == package_value[name], $sformatf(
            "%s is %0h in the header, %0h in the package",
            name,
            header_value[name],
            package_value[name]
            ));
  end
  foreach (package_value[name])
    check(header_value.exists(name), $sformatf("%s is missing from the header", name));

  // addresses and writable fields against the register map of the model
  for (int addr = 0; addr < 'h0400; addr++) begin
    string name = {"LIA_REG_", u_sb.regs.name(addr)};
    if (u_sb.regs.name(addr) == $sformatf("0x%04x", addr)) continue;
    if (u_sb.regs.name(
            addr
        ).len() > 0 && u_sb.regs.name(
            addr
        ) [u_sb.regs.name(
            addr
        ).len()-1] == "]")
      continue;
    fixed.push_back(addr);
    check(header_value.exists(name) && header_value[name] == longint'(addr), $sformatf(
          "%s not at %04x in the header", name, addr));
  end
  check(fixed.size() >= 26, $sformatf("only %0d named registers checked", fixed.size()));
  check(header_value["LIA_REG_PHASE_DELAY"] == longint'(u_sb.regs.ADDR_PHASE_DELAY),
        "PHASE_DELAY address");
  check(header_value["LIA_REG_HOT_MASK"] == longint'(u_sb.regs.ADDR_HOT_MASK), "HOT_MASK address");
  check(header_value["LIA_REG_INJECT_PATTERN"] == longint'(u_sb.regs.ADDR_INJECT_PATTERN),
        "INJECT_PATTERN address");
  check(header_value["LIA_REG_AUTOMASK"] == longint'(u_sb.regs.ADDR_AUTOMASK), "AUTOMASK address");
  check(header_value["LIA_REG_CNT_GLITCH"] == longint'(u_sb.regs.ADDR_CNT_GLITCH),
        "CNT_GLITCH address");
  check(header_value["LIA_REG_CNT_TOO_WIDE"] == longint'(u_sb.regs.ADDR_CNT_TOO_WIDE),
        "CNT_TOO_WIDE address");
  check(header_value["LIA_REG_SPY_DATA"] == longint'(u_sb.regs.ADDR_SPY_DATA), "SPY_DATA address");
  check(header_value["LIA_IDCODE"] == 64'h1A1C_7001, "IDCODE");
  check(header_value["LIA_ENVELOPE_MASK"] == {32'h0, u_sb.regs.rw_mask(
        u_sb.regs.ADDR_COLLISION_ENVELOPE)}, "envelope mask");
  foreach (prefixes[i]) begin
    string  prefix = {"LIA_", prefixes[i], "_"};
    longint mask = 0;
    foreach (header_value[name]) begin
      bit field = name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
      if (field && name.substr(name.len() - 5, name.len() - 1) == "_MASK")
        mask |= header_value[name];
    end
    check(mask == {32'h0, u_sb.regs.rw_mask(prefix_addr[i])}, $sformatf(
          "%s fields cover %08x in the header, %08x in the register map",
          prefixes[i],
          mask,
          u_sb.regs.rw_mask(
              prefix_addr[i]
          )
          ));
  end
  check(header_macro.size() == 7, $sformatf("%0d address macros in the header", header_macro.size()
        ));
  check(header_value.size() + header_macro.size() > 200, "header mostly unread");
  finish_test();
endtask

logic [MAX_CHANNELS-1:0] upset_value;

`include "lia_tb_force.svh"
`LIA_TB_FORCE_STATE(MAX_CHANNELS)

// forced registers
localparam int FORCE_SCRATCH = 0;
localparam int FORCE_TRIG_CTRL = 1;
localparam int FORCE_ORBIT = 2;
localparam int FORCE_PHASE = 3;
localparam int FORCE_BXN = 4;
localparam int FORCE_L1A_COUNT = 5;
localparam int FORCE_QUEUE_STATE = 6;
localparam int FORCE_AUTOMASK = 7;
localparam int FORCE_HOLD_VALID = 8;
localparam int FORCE_WRITE_REQUEST = 9;

`LIA_TB_FLIP_AGENT(FORCE_SCRATCH, dut.u_cfg.u_regs.u_scratch)
`LIA_TB_FLIP_AGENT(FORCE_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl)
`LIA_TB_FLIP_AGENT(FORCE_ORBIT, dut.u_cfg.u_regs.u_fast.u_orbit)
`LIA_TB_FLIP_AGENT(FORCE_PHASE, dut.u_fast.u_phase)
`LIA_TB_FLIP_AGENT(FORCE_BXN, dut.u_fast.u_bxn)
`LIA_TB_FLIP_AGENT(FORCE_L1A_COUNT, dut.u_fast.u_l1a_count)
`LIA_TB_FLIP_AGENT(FORCE_QUEUE_STATE, dut.u_match.u_queue.u_state)
`LIA_TB_FLIP_AGENT(FORCE_AUTOMASK, dut.u_input.u_automask.u_automask)
`LIA_TB_FLIP_AGENT(FORCE_HOLD_VALID, dut.u_cfg.u_access.u_hold.u_valid)
`LIA_TB_FLIP_AGENT(FORCE_WRITE_REQUEST, dut.u_cfg.u_access.u_tap.u_wr_req)
`LIA_TB_FORCE_AGENT(FORCE_SCRATCH, dut.u_cfg.u_regs.u_scratch)
`LIA_TB_FORCE_AGENT(FORCE_TRIG_CTRL, dut.u_cfg.u_regs.u_trig_ctrl)
`LIA_TB_FORCE_AGENT(FORCE_PHASE, dut.u_fast.u_phase)
`LIA_TB_FORCE_AGENT(FORCE_BXN, dut.u_fast.u_bxn)

// one copy of a voted register upset for one cycle: corrected, counted once, no effect
`define LIA_TB_UPSET(unit, copy, path, width, bit_index, cycle_var) \
    begin \
      @(negedge clk); \
      upset_value = '0; \
      upset_value[width-1:0] = path; \
      upset_value[bit_index] = !upset_value[bit_index]; \
      `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_FLIP, upset_value) \
      cycle_var = cycle; \
      #1; \
    end

`define LIA_TB_UPSET_ANY(unit, path, width, copy, bit_index, cycle_var) \
    case (copy) \
      0: `LIA_TB_UPSET(unit, 0, path.u_copy_a.copy_r, width, bit_index, cycle_var) \
      1: `LIA_TB_UPSET(unit, 1, path.u_copy_b.copy_r, width, bit_index, cycle_var) \
      default: `LIA_TB_UPSET(unit, 2, path.u_copy_c.copy_r, width, bit_index, cycle_var) \
    endcase

`define LIA_TB_COPIES_AGREE(path) \
    (path.u_copy_a.copy_r === path.u_copy_b.copy_r && path.u_copy_b.copy_r === path.u_copy_c.copy_r)

task automatic test_cfg_tmr_force();
  bit [31:0] status;
  int at;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_SCRATCH, 32'h5555_AAAA);
  clear_counters();
  traffic(100, 25, 8);
  traffic(12, 25, 0);
  `LIA_TB_UPSET(FORCE_TRIG_CTRL, 1, dut.u_cfg.u_regs.u_trig_ctrl.u_copy_b.copy_r, 16, 0, at)
  u_sb.upset_event(at, 1);
  @(negedge clk);
  check(
      dut.u_cfg.u_regs.u_trig_ctrl.u_copy_b.copy_r === dut.u_cfg.u_regs.u_trig_ctrl.u_copy_a.copy_r,
      "TRIG_CTRL copy not corrected within a cycle");
  traffic(12, 25, 0);
  traffic(100, 25, 8);
  traffic(12, 25, 0);
  `LIA_TB_UPSET(FORCE_ORBIT, 2, dut.u_cfg.u_regs.u_fast.u_orbit.u_copy_c.copy_r, 24, 3, at)
  u_sb.upset_event(at, 1);
  @(negedge clk);
  check(dut.u_cfg.u_regs.u_fast.u_orbit.u_copy_c.copy_r ===
        dut.u_cfg.u_regs.u_fast.u_orbit.u_copy_a.copy_r,
        "ORBIT copy not corrected within a cycle");
  traffic(12, 25, 0);
  traffic(100, 25, 8);
  traffic(12, 25, 0);
  `LIA_TB_UPSET(FORCE_SCRATCH, 0, dut.u_cfg.u_regs.u_scratch.u_copy_a.copy_r, 32, 31, at)
  u_sb.upset_event(at, 1);
  @(negedge clk);
  check(dut.u_cfg.u_regs.u_scratch.u_copy_a.copy_r === dut.u_cfg.u_regs.u_scratch.u_copy_b.copy_r,
        "SCRATCH copy not corrected within a cycle");
  traffic(100, 25, 8);
  drain();
  expect_config(u_sb.regs.ADDR_SCRATCH);
  expect_config(u_sb.regs.ADDR_TRIG_CTRL);
  expect_config(u_sb.regs.ADDR_ORBIT);
  expect_counters();
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[8] === 1'b1, $sformatf("STATUS %08x without the upset flag", status));
  u_jtag.reg_write(u_sb.regs.ADDR_COMMAND, 32'h4);
  wait_bx(3);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[8] === 1'b0, $sformatf("STATUS %08x keeps the upset flag after its clear", status));
  traffic(40, 25, 8);
  drain();
  finish_test(1, 1);
endtask

// one copy of triplicated control state upset for one cycle: corrected, not counted, no effect
task automatic upset_control(int unit, int bit_index);
  int at;
  int copy = $urandom_range(2, 0);
  bit agree;
  string name;
  case (unit)
    0: begin
      name = "phase counter";
      `LIA_TB_UPSET_ANY(FORCE_PHASE, dut.u_fast.u_phase, 3, copy, bit_index, at)
      @(negedge clk);
      agree = `LIA_TB_COPIES_AGREE(dut.u_fast.u_phase);
    end
    1: begin
      name = "BX counter";
      `LIA_TB_UPSET_ANY(FORCE_BXN, dut.u_fast.u_bxn, 12, copy, bit_index, at)
      @(negedge clk);
      agree = `LIA_TB_COPIES_AGREE(dut.u_fast.u_bxn);
    end
    2: begin
      name = "L1A counter";
      `LIA_TB_UPSET_ANY(FORCE_L1A_COUNT, dut.u_fast.u_l1a_count, 24, copy, bit_index, at)
      @(negedge clk);
      agree = `LIA_TB_COPIES_AGREE(dut.u_fast.u_l1a_count);
    end
    3: begin
      name = "event queue state";
      `LIA_TB_UPSET_ANY(FORCE_QUEUE_STATE, dut.u_match.u_queue.u_state, 26, copy, bit_index, at)
      @(negedge clk);
      agree = `LIA_TB_COPIES_AGREE(dut.u_match.u_queue.u_state);
    end
    default: begin
      name = "automatic mask";
      `LIA_TB_UPSET_ANY(FORCE_AUTOMASK, dut.u_input.u_automask.u_automask, NUM_CHANNELS, copy,
                        bit_index, at)
      @(negedge clk);
      agree = `LIA_TB_COPIES_AGREE(dut.u_input.u_automask.u_automask);
    end
  endcase
  check(agree, $sformatf(
        "%s copy %0d bit %0d upset in cycle %0d not corrected in the next cycle",
        name,
        copy,
        bit_index,
        at
        ));
endtask

task automatic test_cfg_tmr_control();
  int widths[5] = '{3, 12, 24, 26, NUM_CHANNELS};
  bit [31:0] status;
  chamber.noise_on = 1;
  clear_counters();
  traffic(60, 25, 8);
  fork
    traffic(420, 25, 8);
    for (int unit = 0; unit < 5; unit++) begin
      int flips = (unit < 4) ? widths[unit] : 16;
      for (int i = 0; i < flips; i++) begin
        int bit_index = (unit < 4) ? i : $urandom_range(widths[unit] - 1, 0);
        @(negedge clk);
        repeat ($urandom_range(30, 5)) @(negedge clk);
        upset_control(unit, bit_index);
      end
    end
  join
  drain();
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[8] === 1'b0, $sformatf("STATUS %08x has the upset flag after control upsets", status
        ));
  finish_test(1, 1);
endtask

// shift the TAP so that its next Update-DR falls in the given phase; every TCK period is two BX
task automatic align_update_dr(int phase);
  check(u_jtag.half_period == 8 && u_sb.last_write_cycle >= 0, "TAP alignment without a write");
  u_jtag.wait_cycles((phase - u_sb.last_write_cycle % 8 + 8) % 8);
endtask

// flip one SCRATCH copy in the last cycle before the pending write takes effect
task automatic upset_before_landing(int copy, int bit_index, int previous_bx, output int at);
  int landing;
  wait (u_sb.last_write_bx != previous_bx);
  landing = u_sb.last_write_bx;
  while (cycle < 8 * landing - 2) @(posedge clk);
  `LIA_TB_UPSET_ANY(FORCE_SCRATCH, dut.u_cfg.u_regs.u_scratch, 32, copy, bit_index, at)
  check(at == 8 * landing - 1, $sformatf("upset in cycle %0d, write lands at %0d", at, 8 * landing
        ));
endtask

// a write and a scrub of one register in one cycle: the write wins and no correction is counted
task automatic test_cfg_tmr_write_scrub();
  bit [31:0] status;
  bit [31:0] value = 32'h0F0F_3C3C;
  int at;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_SCRATCH, value);
  clear_counters();
  traffic(10, 25, 8);
  for (int round = 0; round < 3; round++) begin
    int bit_index = $urandom_range(31, 0);
    int previous_bx = u_sb.last_write_bx;
    bit [31:0] next_value = $urandom();
    next_value[bit_index] = value[bit_index];
    align_update_dr(1);
    fork
      u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, next_value);
      upset_before_landing(round, bit_index, previous_bx, at);
    join_any
    @(negedge clk);
    check(dut.u_cfg.u_regs.u_scratch.u_copy_a.copy_r === next_value &&
          `LIA_TB_COPIES_AGREE(dut.u_cfg.u_regs.u_scratch), $sformatf(
          "SCRATCH copies %08x %08x %08x after a write of %08x met an upset",
          dut.u_cfg.u_regs.u_scratch.u_copy_a.copy_r,
          dut.u_cfg.u_regs.u_scratch.u_copy_b.copy_r,
          dut.u_cfg.u_regs.u_scratch.u_copy_c.copy_r,
          next_value
          ));
    wait fork;
    value = next_value;
    expect_config(u_sb.regs.ADDR_SCRATCH);
    traffic(4, 25, 8);
  end
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[8] === 1'b0, $sformatf(
        "STATUS %08x has the upset flag after write-time upsets", status));
  drain(120);
  finish_test(1, 1);
endtask

// a correction of SCRATCH in the cycle in which a clear of CNT_UPSET takes effect: the clear wins
task automatic test_cfg_counter_clear_increment();
  bit [31:0] status;
  int at;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_SCRATCH, 32'h0F0F_3C3C);
  clear_counters();
  traffic(10, 25, 8);
  for (int round = 0; round < 2; round++) begin
    int previous_bx = u_sb.last_write_bx;
    align_update_dr(1);
    fork
      u_jtag.reg_write(u_sb.regs.ADDR_CNT_UPSET, '0);
      begin
        upset_before_landing(2 - round, $urandom_range(31, 0), previous_bx, at);
        u_sb.upset_event(at, 1);
      end
    join
    @(negedge clk);
    check(`LIA_TB_COPIES_AGREE(dut.u_cfg.u_regs.u_scratch),
          "SCRATCH copy not corrected in the cycle of a counter clear");
    expect_counter(u_sb.regs.ADDR_CNT_UPSET);
    traffic(4, 25, 8);
  end
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[8] === 1'b1, $sformatf("STATUS %08x without the upset flag", status));

  // the counter still counts a later correction
  `LIA_TB_UPSET(FORCE_SCRATCH, 1, dut.u_cfg.u_regs.u_scratch.u_copy_b.copy_r, 32, 5, at)
  u_sb.upset_event(at, 1);
  traffic(20, 25, 8);
  // one L1A of its own, so that the run always compares an event
  l1a_at(current_bx() + 3, 2);
  drain(160);
  expect_config(u_sb.regs.ADDR_SCRATCH);
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  finish_test(1, 1);
endtask

`include "tests_upsets.svh"
`include "tests_counter_boundary.svh"
`include "tests_hardening.svh"

task automatic run_test(string name);
  start_reset(12);
  // Each test runs in a process of its own. Verilator copies a called task into its caller, and
  // one process holding every test made a single C++ function too large to compile.
  case (name)
    "smoke":
    fork
      test_smoke();
    join
    "fast_consecutive_l1a":
    fork
      test_fast_consecutive_l1a();
    join
    "fast_pulse_shapes":
    fork
      test_fast_pulse_shapes();
    join
    "fast_strobe_phases":
    fork
      test_fast_strobe_phases();
    join
    "fast_two_l1a_one_bx":
    fork
      test_fast_two_l1a_one_bx();
    join
    "fast_bc_reset_resync":
    fork
      test_fast_bc_reset_resync();
    join
    "fast_bx0_error":
    fork
      test_fast_bx0_error();
    join
    "fast_stray_bx0":
    fork
      test_fast_stray_bx0();
    join
    "fast_slip":
    fork
      test_fast_slip();
    join
    "fast_resync_bx0_candidate":
    fork
      test_fast_resync_bx0_candidate();
    join
    "fast_orbit_offsets":
    fork
      test_fast_orbit_offsets();
    join
    "fast_reset_strobes":
    fork
      test_fast_reset_strobes();
    join
    "cfg_idcode_bypass":
    fork
      test_cfg_idcode_bypass();
    join
    "cfg_registers":
    fork
      test_cfg_registers();
    join
    "cfg_header":
    fork
      test_cfg_header();
    join
    "cfg_tms_reset_mid_write":
    fork
      test_cfg_tms_reset_mid_write();
    join
    "cfg_trst_traffic":
    fork
      test_cfg_trst_traffic();
    join
    "cfg_chain":
    fork
      test_cfg_chain();
    join
    "cfg_first_cycle":
    fork
      test_cfg_first_cycle();
    join
    "cfg_counters":
    fork
      test_cfg_counters();
    join
    "cfg_spy":
    fork
      test_cfg_spy();
    join
    "cfg_tmr_force":
    fork
      test_cfg_tmr_force();
    join
    "cfg_tmr_control":
    fork
      test_cfg_tmr_control();
    join
    "cfg_tmr_write_scrub":
    fork
      test_cfg_tmr_write_scrub();
    join
    "cfg_counter_clear_increment":
    fork
      test_cfg_counter_clear_increment();
    join
    "reset_mid_traffic":
    fork
      test_reset_mid_traffic();
    join
    default: begin
      bit handled;
      trig_run(name, handled);
      if (handled) return;
      readout_test(name, handled);
      if (handled) return;
      changes_test(name, handled);
      if (handled) return;
      upsets_test(name, handled);
      if (handled) return;
      counter_boundary_test(name, handled);
      if (handled) return;
      hardening_test(name, handled);
      if (handled) return;
      $display("TEST %s FAILED: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
