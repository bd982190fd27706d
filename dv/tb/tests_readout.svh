localparam int READOUT_BUSY_LEVEL = 6;

int readout_errors;
bit readout_busy_trace[$];
int readout_busy_checked;
longint readout_busy_cycles;
longint readout_busy_bx;
longint readout_bx_counted;
bit readout_busy_in_bx;
int readout_last_l1a_bx;
int readout_last_sample;
int readout_l1as_issued;
bit readout_measure;

// trigger source and its reaction to o_busy
int readout_source_busy_bx;
int readout_source_withheld;
bit readout_reaction_on;
bit readout_l1a_level;
int readout_l1a_starts[$];
int readout_reaction_checked;
int readout_l1a_in_busy;

initial begin
  readout_last_l1a_bx = -1;
  readout_last_sample = -100;
  readout_source_busy_bx = -1;
end

function automatic void readout_fail(string message);
  readout_errors++;
  if (readout_errors <= 30) $display("ERROR [cycle %0d] %s", cycle, message);
endfunction

// o_busy against the pending count of the model, once the model has stepped that far
function automatic void readout_check_busy();
  int limit = 8 * u_sb.readout_next + 4;
  if (limit > readout_busy_trace.size() - 1) limit = readout_busy_trace.size() - 1;
  for (int t = readout_busy_checked; t <= limit; t++) begin
    bit expected = (u_sb.readout.pending_at(t - 1) >= READOUT_BUSY_LEVEL);
    if (readout_busy_trace[t] !== expected)
      readout_fail($sformatf(
                   "o_busy %b in cycle %0d, expected %b (pending %0d)",
                   readout_busy_trace[t],
                   t,
                   expected,
                   u_sb.readout.pending_at(
                       t - 1
                   )
                   ));
  end
  if (limit + 1 > readout_busy_checked) readout_busy_checked = limit + 1;
endfunction

// An L1A dated to BX d is late when o_busy was high in every cycle from phase 7 of BX d - 2 to
// the cycle before its pulse began. The source then still saw a busy that it had first seen in
// BX d - 2 or earlier. L1As pair with pulses in order, so every pulse must make exactly one L1A.
function automatic void readout_check_reaction();
  while (readout_reaction_checked < u_sb.fast.l1a_bx.size() &&
         readout_reaction_checked < readout_l1a_starts.size()) begin
    int dated = u_sb.fast.l1a_bx[readout_reaction_checked];
    int start = readout_l1a_starts[readout_reaction_checked];
    bit late = 1'b1;
    readout_reaction_checked++;
    if (start < 8 * dated - 7 || start > 8 * dated + 7) begin
      readout_fail($sformatf("L1A of BX %0d paired with a pulse from sample %0d", dated, start));
      continue;
    end
    if (start > 0 && readout_busy_trace[start-1] === 1'b1) readout_l1a_in_busy++;
    for (int t = 8 * dated - 9; t < start; t++)
    if (t < 0 || readout_busy_trace[t] !== 1'b1) late = 1'b0;
    if (late)
      readout_fail($sformatf(
                   "L1A of BX %0d from sample %0d, o_busy high since BX %0d or earlier",
                   dated,
                   start,
                   dated - 2
                   ));
  end
endfunction

function automatic void readout_reaction_final();
  readout_check_reaction();
  if (readout_reaction_checked == 0) readout_fail("no L1A for the reaction check");
  if (readout_reaction_checked != u_sb.fast.l1a_bx.size() ||
      readout_reaction_checked != readout_l1a_starts.size())
    readout_fail($sformatf(
                 "reaction checked on %0d L1As, %0d accepted from %0d pulses",
                 readout_reaction_checked,
                 u_sb.fast.l1a_bx.size(),
                 readout_l1a_starts.size()
                 ));
endfunction

// o_busy of every cycle since reset, busy BX while measuring, the first sample of every L1A pulse
function automatic void readout_sample();
  if (!rst_n) begin
    readout_busy_trace.delete();
    readout_busy_checked = 1;
    readout_busy_in_bx = 0;
    readout_last_sample = -100;
    readout_l1a_level = 1'b0;
    readout_l1a_starts.delete();
    readout_reaction_checked = 0;
    return;
  end
  readout_busy_trace.push_back(busy);
  if (l1a === 1'b1 && !readout_l1a_level) readout_l1a_starts.push_back(cycle);
  readout_l1a_level = (l1a === 1'b1);
  if (busy === 1'b1) begin
    readout_busy_in_bx = 1;
    if (readout_measure) readout_busy_cycles++;
  end
  if (cycle % 8 == 7) begin
    if (readout_measure) begin
      readout_bx_counted++;
      if (readout_busy_in_bx) readout_busy_bx++;
    end
    readout_busy_in_bx = 0;
    readout_check_busy();
    if (readout_reaction_on) readout_check_reaction();
  end
endfunction

always @(posedge clk) readout_sample();

task automatic readout_wait_bx(int bx);
  while (rst_n !== 1'b1 || cycle / 8 < bx) @(posedge clk);
endtask

task automatic readout_wait_reset_done();
  while (rst_n !== 1'b1 || cycle < 0) @(posedge clk);
endtask

// L1A accepted at sample phase of BX bx, random when negative. Pulses stay eight samples apart so
// that L1As on consecutive BX never merge into one strobe.
function automatic void readout_l1a(int bx, int phase = -1);
  if (phase < 0) phase = $urandom_range(7, 0);
  if (8 * bx + phase < readout_last_sample + 8) phase = readout_last_sample + 8 - 8 * bx;
  if (phase > 7) readout_fail($sformatf("L1A of BX %0d cannot be placed", bx));
  strobes.nominal(STROBE_L1A, bx, phase);
  readout_last_sample = 8 * bx + phase;
  if (bx > readout_last_l1a_bx) readout_last_l1a_bx = bx;
  readout_l1as_issued++;
endfunction

// One cycle of the trigger source, called just after the edge that ends the cycle. It reads o_busy
// of that cycle and, with throttle, issues no L1A dated later than one BX after the BX in which it
// first saw o_busy high. The pins of the next cycle can already be driven at this edge, so a wanted
// pulse starts two samples later, and the L1A is accepted at its second sample.
function automatic void readout_source_step(bit throttle, bit want);
  int start = cycle + 2;
  int dated = (start + 1) / 8;
  if (busy !== 1'b1) readout_source_busy_bx = -1;
  else if (readout_source_busy_bx < 0) readout_source_busy_bx = cycle / 8;
  if (!want || start + 1 < readout_last_sample + 8) return;
  if (throttle && readout_source_busy_bx >= 0 && dated > readout_source_busy_bx + 1) begin
    readout_source_withheld++;
    return;
  end
  strobes.pulse(STROBE_L1A, start, 4);
  readout_last_sample = start + 1;
  if (dated > readout_last_l1a_bx) readout_last_l1a_bx = dated;
  readout_l1as_issued++;
endfunction

// a track in the BX that bin i of an L1A at bx sees, with the current readout setting
function automatic void readout_track_in_window(int l1a_bx, int bin, int latency, int pre_bins);
  int crossing = l1a_bx - latency - pre_bins + bin;
  if (crossing > cycle / 8 + 2)
    void'(chamber.add_track(crossing, $urandom_range(chamber.num_keys() - 1, 0)));
endfunction

task automatic readout_set(int latency, int window, int pre_bins, int dump_mode = 1,
                           int chamber_id = 'h5A3);
  u_jtag.reg_write(regs_addr_readout_ctrl(),
                   32'(latency) | (32'(window) << 16) | (32'(pre_bins) << 24));
  u_jtag.reg_write(regs_addr_readout_id(), 32'(dump_mode) | (32'(chamber_id) << 16));
endtask

function automatic int regs_addr_readout_ctrl();
  return u_sb.regs.ADDR_READOUT_CTRL;
endfunction

function automatic int regs_addr_readout_id();
  return u_sb.regs.ADDR_READOUT_ID;
endfunction

task automatic readout_set_drift(int drift);
  bit [31:0] value = 32'h2 | (32'h4 << 4) | (32'(drift) << 8) | (32'h1 << 14) | (32'h2 << 16);
  u_jtag.reg_write(u_sb.regs.ADDR_TRIG_CTRL, value);
endtask

// every L1A's event received and compared, the link idle
task automatic readout_drain(int max_bx = 40000);
  int limit = cycle / 8 + max_bx;
  forever begin
    @(posedge clk);
    if (rst_n !== 1'b1) continue;
    if (cycle / 8 > readout_last_l1a_bx + 40 && strobes.idle_after(
            cycle
        ) && u_sb.readout_next > readout_last_l1a_bx + 2 && u_sb.dut_events.size() +
            u_sb.readout.count_lost == u_sb.fast.l1a_bx.size() && daq_valid !== 1'b1)
      break;
    if (cycle / 8 > limit) begin
      readout_fail($sformatf(
                   "no drain within %0d BX: %0d events for %0d L1As (%0d lost)",
                   max_bx,
                   u_sb.dut_events.size(),
                   u_sb.fast.l1a_bx.size(),
                   u_sb.readout.count_lost
                   ));
      break;
    end
  end
  repeat (8 * 30) @(posedge clk);
  readout_check_busy();
endtask

// min_events counts L1As sent; with lost_allowed, the L1As that the model counts as lost are taken off
task automatic readout_settle(int min_events = 1, bit lost_allowed = 0);
  int required;
  readout_drain();
  u_sb.drain_check();
  if (readout_reaction_on) readout_reaction_final();
  required = lost_allowed ? min_events - u_sb.readout.count_lost : min_events;
  if (u_sb.events_compared < required)
    readout_fail($sformatf("only %0d events compared, %0d required", u_sb.events_compared, required));
endtask

task automatic readout_verdict(string name);
  int total = readout_errors + u_sb.errors + u_sink.errors + u_jtag.errors;
  $display("FIGURE %s_events %0d", name, u_sb.events_compared);
  $display("FIGURE %s_words %0d", name, u_sb.event_words_compared);
  $display("FIGURE %s_overflow %0d", name, u_sb.readout.count_overflow);
  $display("FIGURE %s_lost %0d", name, u_sb.readout.count_lost);
  if (readout_reaction_on) $display("FIGURE %s_l1a_in_busy %0d", name, readout_l1a_in_busy);
  if (total == 0) begin
    $display("TEST %s PASSED", name);
    $finish;
  end else begin
    $display("TEST %s FAILED: %0d errors", name, total);
    $fatal(1, "readout test failed");
  end
endtask

task automatic readout_end(string name, int min_events = 1, bit lost_allowed = 0);
  readout_settle(min_events, lost_allowed);
  readout_verdict(name);
endtask

// one L1A with a track in its window
task automatic test_readout_single();
  readout_wait_reset_done();
  chamber.noise_on = 1;
  readout_track_in_window(400, 2, 120, 2);
  readout_l1a(400);
  readout_end("readout_single");
endtask

// bursts of L1As on consecutive BX
task automatic test_readout_consecutive();
  readout_wait_reset_done();
  chamber.noise_on = 1;
  for (int burst = 0; burst < 10; burst++) begin
    int start = 300 + 120 * burst;
    for (int i = 0; i < 2 + burst % 5; i++) begin
      readout_track_in_window(start + i, 2, 120, 2);
      readout_l1a(start + i);
    end
  end
  readout_end("readout_consecutive", 30);
endtask

// overlapping windows of 16 bins, L1As 1 to 12 BX apart
task automatic test_readout_overlap();
  int bx;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  readout_set(100, 16, 5);
  bx = cycle / 8 + 150;
  repeat (60) begin
    readout_track_in_window(bx, $urandom_range(15, 0), 100, 5);
    readout_l1a(bx);
    bx += $urandom_range(12, 1);
  end
  // a burst of short gaps can fill the queue, and the L1As it then loses are specified
  readout_end("readout_overlap", 60, 1);
endtask

// L = 480 with N = 32 and P = 31, then the smallest L + P (drift delay 3 plus 3)
task automatic test_readout_limits();
  int bx;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  readout_set(480, 32, 31);
  bx = cycle / 8 + 520;
  for (int i = 0; i < 12; i++) begin
    readout_track_in_window(bx, $urandom_range(31, 0), 480, 31);
    readout_l1a(bx);
    bx += $urandom_range(40, 1);
  end
  readout_wait_bx(bx + 40);
  readout_set(3, 8, 3);
  bx = cycle / 8 + 20;
  for (int i = 0; i < 20; i++) begin
    readout_track_in_window(bx, $urandom_range(7, 0), 3, 3);
    readout_l1a(bx);
    bx += $urandom_range(15, 1);
  end
  readout_end("readout_limits", 32);
endtask

// L1As accepted at every sample of the BX, at the smallest and largest L + P
task automatic test_readout_l1a_phase();
  int bx;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  readout_set(3, 8, 3);
  bx = cycle / 8 + 20;
  for (int phase = 0; phase < 8; phase++) begin
    readout_track_in_window(bx, 0, 3, 3);
    readout_l1a(bx, phase);
    bx += 9 + phase;
  end
  readout_wait_bx(bx + 40);
  readout_set(480, 32, 31);
  bx = cycle / 8 + 520;
  for (int phase = 0; phase < 8; phase++) begin
    readout_track_in_window(bx, 0, 480, 31);
    readout_l1a(bx, phase);
    bx += 33 + phase;
  end
  readout_end("readout_l1a_phase", 16);
endtask

// link stalled, N = 32, L1As 32 BX apart fill the bin buffer, then the link resumes
task automatic test_readout_derand_full();
  int bx;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  readout_set(120, 32, 4);
  u_sink.ready_percent = 0;
  bx = cycle / 8 + 150;
  for (int i = 0; i < 14; i++) begin
    for (int bin = 0; bin < 32; bin += 5) readout_track_in_window(bx, bin, 120, 4);
    readout_l1a(bx);
    bx += 32;
  end
  readout_wait_bx(bx + 100);
  if (u_sb.readout.count_overflow == 0)
    readout_fail("no overflow event while the link was stalled");
  u_sink.ready_percent = 50;
  bx = cycle / 8 + 20;
  for (int i = 0; i < 6; i++) begin
    readout_l1a(bx);
    bx += 40;
  end
  readout_end("readout_derand_full", 20);
endtask

// descriptor queue full: the lost L1A is reported in the next header
task automatic test_readout_queue_full();
  int bx;
  readout_wait_reset_done();
  readout_set(120, 4, 1);
  u_sink.ready_percent = 0;
  bx = cycle / 8 + 150;
  for (int i = 0; i < 40; i++) begin
    readout_l1a(bx);
    bx += 3;
  end
  readout_wait_bx(bx + 60);
  if (u_sb.readout.count_lost == 0) readout_fail("no L1A lost with the queue full");
  u_sink.ready_percent = 50;
  readout_wait_bx(bx + 400);
  bx = cycle / 8 + 20;
  for (int i = 0; i < 4; i++) begin
    readout_l1a(bx);
    bx += 30;
  end
  readout_end("readout_queue_full", 30);
endtask

// a BX0 at a wrong count while events are read out, later a resync
task automatic test_readout_bx0_error();
  int bx;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  bx = cycle / 8 + 150;
  for (int i = 0; i < 30; i++) begin
    readout_l1a(bx);
    if (i == 10) strobes.nominal(STROBE_BX0, bx + 1);
    if (i == 20) strobes.nominal(STROBE_RESYNC, bx + 2);
    bx += $urandom_range(8, 2);
  end
  readout_end("readout_bx0_error", 30);
endtask

// window, pre-bins, latency and dump mode changed with events in copy and queued
task automatic test_readout_mode_change();
  int bx;
  int stop;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  u_sink.ready_percent = 60;
  readout_set(120, 8, 2);
  bx   = cycle / 8 + 130;
  stop = bx + 4000;
  fork
    begin
      while (bx < stop) begin
        readout_track_in_window(bx, $urandom_range(7, 0), 120, 2);
        readout_l1a(bx);
        bx += $urandom_range(30, 3);
        readout_wait_bx(bx - 6);
      end
    end
    begin
      while (cycle / 8 < stop - 300) begin
        int latency = $urandom_range(480, 20);
        int pre_bins = $urandom_range(31, 0);
        if (latency + pre_bins > 511) pre_bins = 511 - latency;
        readout_set(latency, $urandom_range(40, 0), pre_bins, $urandom_range(3, 0));
      end
    end
  join
  readout_end("readout_mode_change", 200);
endtask

// drift delay lowered from 3 to 0: skipped history entries read as zero, also a lap later
task automatic test_readout_drift_lower();
  int write_bx;
  int first_track;
  int change_bx;
  readout_wait_reset_done();
  readout_set(120, 32, 0);
  write_bx = cycle / 8;
  readout_set_drift(3);
  write_bx = cycle / 8 - write_bx;
  first_track = cycle / 8 + 10;
  for (int n = first_track; n < first_track + 40; n++)
    void'(chamber.add_track(n, $urandom_range(chamber.num_keys() - 1, 0), 0, 1));
  readout_wait_bx(first_track + 532 - write_bx);
  readout_set_drift(0);
  change_bx = (cycle + 7) / 8;

  // the skipped pre-trigger BX change-7 .. change-5 held LCTs one lap earlier
  if (change_bx - 7 - 512 < first_track || change_bx - 5 - 512 >= first_track + 40)
    readout_fail($sformatf(
                 "drift change in BX %0d misses the tracks of BX %0d to %0d",
                 change_bx,
                 first_track,
                 first_track + 39
                 ));
  for (int n = change_bx + 20; n < change_bx + 120; n += 3)
    void'(chamber.add_track(n, $urandom_range(chamber.num_keys() - 1, 0), 0, 1));
  for (int l = change_bx + 80; l < change_bx + 260; l += 9) readout_l1a(l);
  for (int l = change_bx + 592; l < change_bx + 780; l += 9) readout_l1a(l);
  readout_end("readout_drift_lower", 30);
endtask

// each dump mode with tracks in a few slices
task automatic test_readout_dump_modes();
  int bx;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  for (int mode = 0; mode < 4; mode++) begin
    readout_set(120, 8, 2, mode);
    bx = cycle / 8 + 130;
    for (int i = 0; i < 10; i++) begin
      readout_track_in_window(bx, $urandom_range(7, 0), 120, 2);
      readout_l1a(bx);
      bx += $urandom_range(20, 4);
    end
    readout_wait_bx(bx + 20);
  end
  readout_end("readout_dump_modes", 40);
endtask

// random ready at several duty cycles
task automatic test_readout_random_ready();
  int bx;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  for (int step = 0; step < 4; step++) begin
    u_sink.ready_percent = (step == 0) ? 10 : (step == 1) ? 50 : (step == 2) ? 90 : 100;
    bx = cycle / 8 + 130;
    for (int i = 0; i < 40; i++) begin
      readout_track_in_window(bx, $urandom_range(7, 0), 120, 2);
      readout_l1a(bx);
      bx += $urandom_range(30, 1);
    end
    readout_wait_bx(bx + 20);
  end
  readout_end("readout_random_ready", 150);
endtask

// reset while an event is on the link, then an L1A in the first cycle after it
task automatic test_readout_reset();
  int bx;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  u_sink.ready_percent = 20;
  bx = cycle / 8 + 130;
  for (int i = 0; i < 12; i++) begin
    readout_l1a(bx);
    bx += 3;
  end
  while (!(daq_valid === 1'b1 && u_sink.events.size() >= 2)) @(posedge clk);
  repeat (3) @(posedge clk);
  reset_left = 6;
  while (reset_left > 0) @(negedge clk);

  // scheduled before the edge that releases reset drives cycle 0
  strobes.pulse(STROBE_L1A, 0, 4);
  readout_last_l1a_bx = 0;
  readout_wait_reset_done();
  bx = 4;
  for (int i = 0; i < 20; i++) begin
    readout_l1a(bx);
    bx += $urandom_range(20, 1);
  end
  readout_end("readout_reset", 20);
endtask

// a 24-bin window across the orbit wrap, LCTs in most bins so 5-bit BXNs repeat
task automatic test_readout_orbit_wrap();
  int wrap_bx = 3564;
  int l1a_bx;
  readout_wait_reset_done();
  readout_set(120, 24, 12);
  l1a_bx = wrap_bx + 120;
  for (int bin = 0; bin < 24; bin++)
    void'(chamber.add_track(
        l1a_bx - 120 - 12 + bin, $urandom_range(chamber.num_keys() - 1, 0), 0, 1
    ));
  readout_l1a(l1a_bx);
  readout_l1a(l1a_bx + 3);
  readout_end("readout_orbit_wrap", 2);
endtask

// power-up defaults, mean L1A spacing 20 BX, ready in half the cycles, noise and tracks
task automatic test_readout_target(bit throttle);
  string name = throttle ? "readout_target" : "readout_target_unthrottled";
  int length_bx = 200_000;
  int stop;
  int overflow_flags = 0;
  int lost_flags = 0;
  bit scratch_done = 0;
  void'($value$plusargs("READOUT_BX=%d", length_bx));
  readout_wait_reset_done();
  chamber.noise_on = 1;
  u_sink.ready_percent = 50;
  readout_reaction_on = throttle;
  readout_wait_bx(130);
  readout_measure = 1;
  stop = 8 * (cycle / 8 + length_bx);

  // Scratch writes give the scoreboard a recent configuration snapshot, because its lookup of the
  // configuration in effect walks back BX by BX to the last write.
  fork
    begin
      int value = 0;
      while (readout_measure) begin
        u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, 32'(value));
        value++;
      end
      scratch_done = 1;
    end
  join_none

  // a pulse wanted in one cycle in 152, and none within eight samples of the last
  while (cycle < stop) begin
    if (cycle % 8 == 0 && $urandom_range(99, 0) < 2)
      void'(chamber.add_track(cycle / 8 + 4, $urandom_range(chamber.num_keys() - 1, 0)));
    readout_source_step(throttle, $urandom_range(151, 0) == 0);
    @(posedge clk);
  end
  readout_measure = 0;
  wait (scratch_done);
  readout_settle(length_bx / 40);

  // targets, on the model's counts and on the flags of the received events
  foreach (u_sb.dut_events[i]) begin
    if (u_sb.dut_events[i].size() > 2) begin
      if (u_sb.dut_events[i][2][0]) overflow_flags++;
      if (u_sb.dut_events[i][2][1]) lost_flags++;
    end
  end
  $display("FIGURE %s_l1a %0d", name, u_sb.fast.l1a_bx.size());
  $display("FIGURE %s_l1a_withheld %0d", name, readout_source_withheld);
  $display("FIGURE %s_busy_bx_percent %0.4f", name,
           100.0 * readout_busy_bx / (readout_bx_counted == 0 ? 1 : readout_bx_counted));
  $display("FIGURE %s_busy_cycle_percent %0.4f", name,
           100.0 * readout_busy_cycles / (8 * (readout_bx_counted == 0 ? 1 : readout_bx_counted)));
  if (u_sb.readout.count_overflow != 0 || overflow_flags != 0)
    readout_fail($sformatf(
                 "%0d overflow events in the model, %0d flagged in the events received",
                 u_sb.readout.count_overflow,
                 overflow_flags
                 ));
  if (u_sb.readout.count_lost != 0 || lost_flags != 0)
    readout_fail($sformatf(
                 "%0d L1As lost in the model, %0d lost flags in the events received",
                 u_sb.readout.count_lost,
                 lost_flags
                 ));
  if (readout_bx_counted == 0) readout_fail("no BX measured");
  else if (100.0 * readout_busy_bx >= 1.0 * readout_bx_counted)
    readout_fail($sformatf("busy in %0d of %0d BX", readout_busy_bx, readout_bx_counted));
  readout_verdict(name);
endtask

// Link stalled with five events pending, then a source that honours o_busy at the bound and wants
// an L1A in every BX from l on. The L1A of BX l makes the sixth pending event, so o_busy rises in
// phase 5 of BX l + 1 and the source stops after BX l + 2 with eight events pending.
task automatic test_readout_busy_reaction();
  int bx;
  int first;
  int phase;
  int rise;
  int most_pending = 0;
  int accepted[$];
  readout_wait_reset_done();
  chamber.noise_on = 1;
  u_sink.ready_percent = 0;
  readout_reaction_on = 1;

  // five events pending
  bx = cycle / 8 + 150;
  for (int i = 0; i < 5; i++) begin
    readout_track_in_window(bx, $urandom_range(7, 0), 120, 2);
    readout_l1a(bx);
    bx += $urandom_range(12, 2);
  end

  // an L1A wanted at one phase of every BX from l to l + 12
  first = bx + 20;
  phase = $urandom_range(7, 0);
  rise  = 8 * (first + 1) + 5;
  $display("L1As wanted in BX %0d to %0d at phase %0d, o_busy expected from cycle %0d", first,
           first + 12, phase, rise);
  for (int b = first; b < first + 3; b++) readout_track_in_window(b, $urandom_range(7, 0), 120, 2);
  readout_wait_bx(first - 2);
  while (cycle < 8 * (first + 13)) begin
    int wanted_bx = (cycle + 3) / 8;
    readout_source_step(1,
                        (cycle + 3) % 8 == phase && wanted_bx >= first && wanted_bx < first + 13);
    @(posedge clk);
  end
  readout_wait_bx(first + 60);

  // o_busy, pending events and L1As against the specification, once the model has them
  for (int t = 8 * (first - 2); t < 8 * (first + 58); t++) begin
    bit expected = (t >= rise);
    if (readout_busy_trace[t] !== expected) begin
      readout_fail(
          $sformatf(
          "o_busy %b in cycle %0d, rise expected in cycle %0d", readout_busy_trace[t], t, rise));
      break;
    end
    if (u_sb.readout.pending_at(t) > most_pending) most_pending = u_sb.readout.pending_at(t);
  end
  if (most_pending != 8)
    readout_fail($sformatf("%0d events pending at most, 8 expected", most_pending));
  if (u_sb.readout.count_overflow != 0 || u_sb.readout.count_lost != 0)
    readout_fail(
        $sformatf(
        "%0d overflow and %0d lost events", u_sb.readout.count_overflow, u_sb.readout.count_lost));
  accepted = u_sb.fast.l1a_bx;
  if (accepted.size() != 8)
    readout_fail($sformatf("%0d L1As accepted, 8 expected", accepted.size()));
  else
    for (int i = 0; i < 3; i++)
      if (accepted[5+i] != first + i)
        readout_fail($sformatf(
                     "L1A %0d dated to BX %0d, expected %0d", 5 + i, accepted[5+i], first + i));
  if (readout_source_withheld != 10)
    readout_fail($sformatf("%0d L1As withheld, 10 expected", readout_source_withheld));

  // link released, every event against the model
  u_sink.ready_percent = 50;
  readout_end("readout_busy_reaction", 8);
endtask

// noise of per_million per channel and BX from BX 0 of a fresh reset
task automatic readout_noise_from_reset(int per_million);
  chamber.noise_per_million = per_million;
  chamber.noise_on = 1;
  @(negedge clk);
  reset_left = 12;

  // The pin driver restarts the discriminator at this edge and schedules noise from BX 3 on.
  @(posedge clk);
  #1;
  for (int b = 0; b < 3; b++) chamber.step_bx(b);
  readout_wait_reset_done();
endtask

// a register write from the idle TAP; lead is the cycles from the call to the falling TCK it gives
task automatic readout_write(int addr, bit [31:0] data, output int landing, output int lead);
  int previous = u_sb.last_write_bx;
  int start;
  u_jtag.goto_idle();
  @(posedge clk);
  start = cycle;
  u_jtag.reg_write(addr, data);
  wait (u_sb.last_write_bx != previous);
  landing = u_sb.last_write_bx;
  lead = u_sb.last_write_cycle - start;
endtask

// a register write placed to take effect in BX target, with the lead of an earlier write
task automatic readout_write_in_bx(int addr, bit [31:0] data, int target, int lead);
  int previous = u_sb.last_write_bx;
  int start = 8 * target - 12 - lead + 3;
  if (cycle >= start) readout_fail($sformatf("write for BX %0d placed too late", target));
  while (cycle < start) @(posedge clk);
  u_jtag.reg_write(addr, data);
  wait (u_sb.last_write_bx != previous);
  if (u_sb.last_write_bx != target)
    readout_fail($sformatf("write in effect from BX %0d, aimed at %0d", u_sb.last_write_bx, target));
endtask

function automatic bit [31:0] readout_ctrl_value(int latency, int window, int pre_bins);
  return 32'(latency) | (32'(window) << 16) | (32'(pre_bins) << 24);
endfunction

function automatic void readout_free_figures(string name);
  $display("FIGURE %s_lct_free_bins %0d", name, u_sb.readout.lct_free_bins);
  $display("FIGURE %s_lct_free_words %0d", name, u_sb.readout.lct_free_words);
  $display("FIGURE %s_lct_free_missing %0d", name, u_sb.readout.lct_free_missing);
endfunction

// L = 0 and P = 0 with window 4 under 3 % noise from reset on, in the first lap of the ring and
// after it, then P = 1
task automatic test_readout_latency_zero();
  int bx;
  int landing;
  int lead;
  readout_noise_from_reset(30_000);
  u_sink.ready_percent = 100;
  readout_write(regs_addr_readout_ctrl(), readout_ctrl_value(0, 4, 0), landing, lead);

  // first lap, one pair on consecutive BX
  bx = cycle / 8 + 3;
  while (bx < 500) begin
    readout_l1a(bx);
    if (bx > 300 && bx < 320) begin
      readout_l1a(bx + 1);
      bx++;
    end
    bx += $urandom_range(30, 6);
  end

  // second lap
  bx = $urandom_range(620, 601);
  for (int i = 0; i < 4; i++) readout_l1a(bx + 12 * i);
  readout_wait_bx(bx + 60);

  readout_write(regs_addr_readout_ctrl(), readout_ctrl_value(0, 4, 1), landing, lead);
  bx = cycle / 8 + 3;
  for (int i = 0; i < 4; i++) readout_l1a(bx + 12 * i);
  bx += 48;
  for (int i = 0; i < 6; i++) begin
    bx += $urandom_range(20, 2);
    readout_l1a(bx);
  end
  readout_drain();
  if (u_sb.readout.lct_free_words == 0)
    readout_fail("no event read an LCT word before it was stored");
  readout_free_figures("readout_latency_zero");
  readout_end("readout_latency_zero", readout_l1as_issued);
endtask

// a six-layer track in nearly every BX, keys six apart and each reused after 18 BX
function automatic void readout_track_run(int first, int count);
  int slots = chamber.num_keys() / 6;
  for (int n = first; n < first + count; n++)
    void'(chamber.add_track(n, 3 + 6 * (n % slots), 0, 1));
endfunction

// bins whose model LCT word is nonzero among first .. last
function automatic int readout_words_in(int first, int last);
  int count = 0;
  for (int b = first; b <= last; b++)
    if (u_sb.lct_by_pretrig.exists(b) && u_sb.lct_by_pretrig[b] != 0) count++;
  return count;
endfunction

// Ring entries skipped by a lowered drift delay in two successive laps. The directed form lowers
// 14 to 0 in BX B, raises it again, lowers it in BX B + 512 and reads bins B + 498 to B + 513 at
// L + P = 20. The random form lowers once and reads the entries skipped a lap earlier before their
// own words are stored.
task automatic test_readout_lct_two_laps(bit randomised);
  string name = randomised ? "readout_lct_two_laps_random" : "readout_lct_two_laps";
  int high = 14;
  int low = 0;
  int latency = 20;
  int window = 16;
  int pre_bins = 0;
  int dump_mode = 0;
  int landing;
  int lead;
  int first_track;
  int drop;
  int l1a_bx;
  readout_wait_reset_done();
  if (randomised) begin
    int sum;
    high = $urandom_range(14, 3);
    low = $urandom_range(high - 1, 0);
    sum = $urandom_range(low + 2, 0);
    window = $urandom_range(32, 1);
    pre_bins = $urandom_range((sum < window - 1) ? sum : window - 1, 0);
    latency = sum - pre_bins;
    dump_mode = $urandom_range(3, 0);
    chamber.noise_on = 1;
  end
  $display("%s: drift %0d to %0d, L %0d, N %0d, P %0d, dump mode %0d", name, high, low, latency,
           window, pre_bins, dump_mode);

  // settings, automatic masking off so that the track channels stay live
  readout_write(u_sb.regs.ADDR_AUTOMASK_CTRL, 32'h0014_0400, landing, lead);
  u_jtag.reg_write(u_sb.regs.ADDR_INPUT_CTRL, 32'h0000_01F2);
  readout_set(latency, window, pre_bins, dump_mode);
  readout_write(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_4042 | (32'(high) << 8), landing, lead);
  first_track = landing + 30;
  readout_track_run(first_track, randomised ? 200 : 600);

  if (!randomised) begin
    drop = first_track + 640;
    readout_write_in_bx(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_4042, drop, lead);
    u_jtag.reg_write(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_4042 | (32'(high) << 8));
    l1a_bx = drop + 518;
    readout_l1a(l1a_bx);
    readout_write_in_bx(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_4042, drop + 512, lead);
    if (readout_words_in(drop - 526, drop - 515) < 10)
      readout_fail($sformatf(
                   "%0d of bins %0d to %0d hold an LCT word",
                   readout_words_in(drop - 526, drop - 515),
                   drop - 526,
                   drop - 515
                   ));
    readout_drain();
    foreach (u_sb.readout.info[i])
    if (u_sb.readout.info[i].l1a_bx == l1a_bx && u_sb.readout.info[i].words.size() != 6)
      readout_fail($sformatf(
                   "model event for BX %0d has %0d words, the specification gives 6",
                   l1a_bx,
                   u_sb.readout.info[i].words.size()
                   ));
  end else begin
    int first_skipped;
    int last_skipped;
    int first_bin;
    drop = first_track + 512 + high + 2 + $urandom_range(160 - high - 2, 10);
    readout_write_in_bx(u_sb.regs.ADDR_TRIG_CTRL, 32'h0002_4042 | (32'(low) << 8), drop, lead);
    first_skipped = drop - high - 2;
    last_skipped = drop - low - 3;

    // windows over the entries skipped a lap earlier, each read before its word is stored
    first_bin = first_skipped + 512 - window + 1;
    while (first_bin <= last_skipped + 512) begin
      readout_l1a(first_bin + latency + pre_bins);
      first_bin += $urandom_range(window, 1);
    end
    readout_wait_bx(drop + 512);
    if (readout_words_in(first_skipped - 512, last_skipped - 512) == 0)
      readout_fail($sformatf(
                   "no LCT word in bins %0d to %0d", first_skipped - 512, last_skipped - 512));
    readout_drain();
  end
  readout_free_figures(name);
  readout_end(name, readout_l1as_issued);
endtask

// readout test by name; found is 0 for a name not handled here
task automatic readout_test(string name, output bit found);
  found = 1;
  // Each test runs in a process of its own. Verilator copies a called task into its caller, and
  // one process holding every test made a single C++ function too large to compile.
  case (name)
    "readout_single":
    fork
      test_readout_single();
    join
    "readout_consecutive":
    fork
      test_readout_consecutive();
    join
    "readout_overlap":
    fork
      test_readout_overlap();
    join
    "readout_limits":
    fork
      test_readout_limits();
    join
    "readout_l1a_phase":
    fork
      test_readout_l1a_phase();
    join
    "readout_derand_full":
    fork
      test_readout_derand_full();
    join
    "readout_queue_full":
    fork
      test_readout_queue_full();
    join
    "readout_bx0_error":
    fork
      test_readout_bx0_error();
    join
    "readout_mode_change":
    fork
      test_readout_mode_change();
    join
    "readout_drift_lower":
    fork
      test_readout_drift_lower();
    join
    "readout_dump_modes":
    fork
      test_readout_dump_modes();
    join
    "readout_random_ready":
    fork
      test_readout_random_ready();
    join
    "readout_reset":
    fork
      test_readout_reset();
    join
    "readout_orbit_wrap":
    fork
      test_readout_orbit_wrap();
    join
    "readout_latency_zero":
    fork
      test_readout_latency_zero();
    join
    "readout_lct_two_laps":
    fork
      test_readout_lct_two_laps(0);
    join
    "readout_lct_two_laps_random":
    fork
      test_readout_lct_two_laps(1);
    join
    "readout_target":
    fork
      test_readout_target(1);
    join
    "readout_target_unthrottled":
    fork
      test_readout_target(0);
    join
    "readout_busy_reaction":
    fork
      test_readout_busy_reaction();
    join
    default: found = 0;
  endcase
endtask
