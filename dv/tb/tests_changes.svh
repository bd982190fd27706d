// configuration changed under traffic, chamber ID, automatic resync candidate and spy triggers

int change_landings[$];

// Cycles from the call of a register write to the sample at which its falling TCK is seen. The
// access is the same every time, so one measured write places the next ones at a chosen phase.
int change_write_lead = -1;

// slice of the tracks that change_write aims at the BX of effect, none when negative
int change_aim_slice = -1;
int change_aimed = 0;

// distance of the key pair that change_write aims across the BX of effect, none when zero
int change_aim_ghost = 0;
int change_ghost_aimed = 0;

// a write whose falling TCK is seen at a random phase; returns the BX in which it takes effect
task automatic change_write(int addr, bit [31:0] data, output int landing);
  int previous = u_sb.last_write_bx;
  int predicted = -1;
  @(posedge clk);
  repeat ($urandom_range(7, 0)) @(posedge clk);
  if (change_write_lead >= 0) predicted = (cycle + change_write_lead + 12) / 8;
  if (change_aim_slice >= 0 && predicted >= 0) change_aim(predicted);
  if (change_aim_ghost > 0 && predicted >= 0) change_aim_pair(predicted, change_aim_ghost);
  u_jtag.reg_write(addr, data);
  wait (u_sb.last_write_bx != previous);
  landing = u_sb.last_write_bx;
  check(predicted < 0 || landing == predicted, $sformatf(
        "write in effect from BX %0d, predicted %0d", landing, predicted));
  change_landings.push_back(landing);
endtask

// Tracks with all layers through keys 2, 7 and 12 of one slice, validated in the BX before the BX
// of effect and in the BX on either side, so that the BX in which a mask change acts decides them.
function automatic void change_aim(int landing);
  int pretrig = landing - 1 - int'(u_sb.cfg.cfg.drift_delay);
  for (int i = 0; i < 3; i++) begin
    void'(chamber.add_track(pretrig - 1 + i, 16 * change_aim_slice + 2 + 5 * i, 0, 1));
  end
  change_aimed++;
endfunction

// Only a pair 3 keys apart stays clear of the other key's envelopes, so pairs are aimed only when
// the ghost distance after the change is 3.
function automatic int change_pair_distance(bit [1:0] ghost_distance);
  return (ghost_distance == 2'd3) ? 3 : 0;
endfunction

// Straight six-layer tracks at keys k and k + distance that pre-trigger in the BX before the BX of
// effect and in the BX of effect. Without the look-back the second one is a candidate of its own BX.
function automatic void change_aim_pair(int landing, int distance);
  int key = $urandom_range(chamber.num_keys() - 1 - distance, 0);
  void'(chamber.add_track(landing - 1, key, 1, 1));
  void'(chamber.add_track(landing, key + distance, 1, 1));
  change_ghost_aimed++;
endfunction

// the SCRATCH copies hold the old value up to the boundary and the new one from it
task automatic change_timing(int phase);
  bit [31:0] value = $urandom();
  bit [31:0] old_value = '0;
  int previous = u_sb.last_write_bx;
  void'(u_sb.regs.known_value(u_sb.regs.ADDR_SCRATCH, old_value));
  @(posedge clk);
  while ((cycle + change_write_lead) % 8 != phase) @(posedge clk);
  fork
    begin
      int landing;
      int t;
      while (u_sb.last_write_bx == previous) @(u_sb.last_write_bx);
      landing = u_sb.last_write_bx;
      t = u_sb.last_write_cycle;
      check(t % 8 == phase, $sformatf("falling TCK seen at sample %0d, aimed at phase %0d", t, phase
            ));
      check(8 * landing >= t + 5 && 8 * landing < t + 13, $sformatf(
            "write seen at sample %0d scheduled for BX %0d", t, landing));
      do @(negedge clk); while (cycle < 8 * landing - 1);
      check(dut.u_cfg.u_regs.u_scratch.u_copy_a.copy_r === old_value, $sformatf(
            "SCRATCH %08x in cycle %0d, before the write of sample %0d takes effect",
            dut.u_cfg.u_regs.u_scratch.u_copy_a.copy_r,
            cycle,
            t
            ));
      @(negedge clk);
      check(dut.u_cfg.u_regs.u_scratch.u_copy_a.copy_r === value, $sformatf(
            "SCRATCH %08x in cycle %0d, write of %08x at sample %0d not in effect",
            dut.u_cfg.u_regs.u_scratch.u_copy_a.copy_r,
            cycle,
            value,
            t
            ));
    end
  join_none
  u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, value);
  wait fork;
endtask

function automatic bit [31:0] change_envelope(bit [29:0] reference);
  bit [29:0] value = reference;
  for (int layer = 0; layer < 6; layer++) begin
    if ($urandom_range(1, 0) == 0) continue;
    value[5*layer+:5] = 5'($urandom_range(31, 1)) | 5'b00100;
  end
  return 32'(value);
endfunction

task automatic change_measure_lead();
  int previous = u_sb.last_write_bx;
  int start;
  u_jtag.goto_idle();
  @(posedge clk);
  start = cycle;
  u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, 32'h1234_5678);
  wait (u_sb.last_write_bx != previous);
  change_write_lead = u_sb.last_write_cycle - start;
  wait_bx(4);
endtask

// mask-all set or cleared, the one-shot settings kept
task automatic change_mask_all(bit value, output int landing);
  bit [31:0] input_ctrl;
  void'(u_sb.regs.known_value(u_sb.regs.ADDR_INPUT_CTRL, input_ctrl));
  input_ctrl[12] = value;
  change_write(u_sb.regs.ADDR_INPUT_CTRL, input_ctrl, landing);
endtask

localparam int CHANGE_ROUNDS = 8;

// hot mask, mask-all, envelopes, thresholds, modes, drift delay and one-shots changed under tracks
task automatic test_cfg_change_trigger();
  int stop;
  int landing;
  int dated = 0;
  int undated = 0;
  bit [671:0] hot = '0;
  bit [29:0] collision = 30'(lia_pkg::CFG_DEFAULT.collision_envelope);
  bit [29:0] accel = 30'(lia_pkg::CFG_DEFAULT.accel_envelope);
  int duration = 6000;
  int rounds = 0;
  void'($value$plusargs("CHANGE_BX=%d", duration));

  // apply time at each phase of the falling TCK
  wait_bx(2);
  change_measure_lead();
  for (int phase = 0; phase < 8; phase++) change_timing(phase);

  // Random settings can leave the trigger nearly idle for a whole round, so rounds of changes
  // go on until the LCT words compared reach 200, within a limit of rounds.
  do begin
    chamber.noise_on = 1;
    stop = current_bx() + duration;
    fork
      while (current_bx() < stop) traffic(1, 45, 4);
      while (current_bx() < stop - 200) begin
        case ($urandom_range(
            9, 0
        ))
          0: begin
            int word = $urandom_range(3 * NUM_SLICES - 1, 0);
            bit [31:0] bits = $urandom() & $urandom() & $urandom();
            if ($urandom_range(3, 0) == 0) bits = '0;
            hot[32*word+:32] = bits;
            change_write(u_sb.regs.ADDR_HOT_MASK + word, bits, landing);
            dated++;
          end
          1, 2: begin
            // layers 2 and 3 of one slice masked or unmasked under aimed tracks
            int word;
            change_aim_slice = $urandom_range(NUM_SLICES - 1, 0);
            word = 3 * change_aim_slice + 1;
            hot[32*word+:32] = (hot[32*word+:32] == '1) ? '0 : '1;
            change_write(u_sb.regs.ADDR_HOT_MASK + word, hot[32*word+:32], landing);
            change_aim_slice = -1;
            dated++;
          end
          3: begin
            change_aim_slice = $urandom_range(NUM_SLICES - 1, 0);
            change_mask_all(1, landing);
            change_mask_all(0, landing);
            change_aim_slice = -1;
            dated += 2;
          end
          4: begin
            change_aim_ghost = change_pair_distance(u_sb.cfg.cfg.ghost_distance);
            change_write(u_sb.regs.ADDR_COLLISION_ENVELOPE, change_envelope(collision), landing);
            undated++;
          end
          5: begin
            change_aim_ghost = change_pair_distance(u_sb.cfg.cfg.ghost_distance);
            change_write(u_sb.regs.ADDR_ACCEL_ENVELOPE, change_envelope(accel), landing);
            undated++;
          end
          6, 7: begin
            bit [31:0] value = $urandom_range(
                3, 2
            ) | ($urandom_range(
                5, 3
            ) << 4) | ($urandom_range(
                15, 0
            ) << 8) | ($urandom_range(
                3, 0
            ) << 12) | ($urandom_range(
                3, 0
            ) << 14) | ($urandom_range(
                3, 0
            ) << 16);
            change_aim_ghost = change_pair_distance(value[17:16]);
            change_write(u_sb.regs.ADDR_TRIG_CTRL, value, landing);
            undated++;
          end
          default: begin
            bit [31:0] value = 32'h2 | ($urandom_range(15, 1) << 4) | ($urandom_range(3, 1) << 8);
            change_aim_ghost = change_pair_distance(u_sb.cfg.cfg.ghost_distance);
            change_write(u_sb.regs.ADDR_INPUT_CTRL, value, landing);
            undated++;
          end
        endcase
        change_aim_ghost = 0;
      end
    join
    drain(120);
    rounds++;
  end while (u_sb.lct_nonzero < 200 && rounds < CHANGE_ROUNDS);
  $display("FIGURE cfg_change_trigger_rounds %0d", rounds);
  $display("FIGURE cfg_change_trigger_dated_writes %0d", dated);
  $display("FIGURE cfg_change_trigger_undated_writes %0d", undated);
  $display("FIGURE cfg_change_trigger_lcts_free %0d", u_sb.lct_skipped);
  $display("FIGURE cfg_change_trigger_aimed_writes %0d", change_aimed);
  $display("FIGURE cfg_change_trigger_pairs_aimed %0d", change_ghost_aimed);
  $display("FIGURE cfg_change_trigger_look_back_skipped %0d", u_sb.trigger.look_back_skipped);
  check(dated >= 10 && undated >= 5 && change_aimed >= 6, $sformatf(
        "%0d dated (%0d aimed) and %0d undated changes", dated, change_aimed, undated));
  check(u_sb.lct_nonzero >= 200, $sformatf(
        "only %0d LCT words compared in %0d rounds", u_sb.lct_nonzero, rounds));
  finish_test(1, 1);
endtask

// readout settings changed with events being copied and queued
task automatic test_cfg_change_readout();
  int bx;
  int stop;
  int in_copy = 0;
  int with_queue = 0;
  int writes = 0;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  u_sink.ready_percent = 25;
  readout_set(120, 8, 2);
  change_measure_lead();
  bx   = cycle / 8 + 130;
  stop = bx + 5000;
  change_landings.delete();
  fork
    while (bx < stop) begin
      if (!busy) begin
        readout_track_in_window(bx, $urandom_range(7, 0), int'(u_sb.cfg.cfg.l1a_latency),
                                int'(u_sb.cfg.cfg.pre_bins));
        readout_l1a(bx);
      end
      bx += $urandom_range(24, 4);
      readout_wait_bx(bx - 6);
    end
    while (cycle / 8 < stop - 300) begin
      int landing;
      int latency = $urandom_range(480, 10);
      int pre_bins = $urandom_range(31, 0);
      if (latency + pre_bins > 511) pre_bins = 511 - latency;
      if ($urandom_range(1, 0) == 0)
        change_write(u_sb.regs.ADDR_READOUT_CTRL, 32'(latency) | (32'($urandom_range(40, 0
                     )) << 16) | (32'(pre_bins) << 24), landing);
      else
        change_write(u_sb.regs.ADDR_READOUT_ID, 32'($urandom_range(3, 0)) | (32'h5A3 << 16),
                     landing);
      writes++;
    end
  join

  // where each change landed, from the model's events
  readout_drain();
  foreach (change_landings[i]) begin
    int at = change_landings[i];
    bit copying = 0;
    foreach (u_sb.readout.info[e]) begin
      lia_ref_event ev = u_sb.readout.info[e];
      if (!ev.overflow && at > ev.l1a_bx && at <= ev.l1a_bx + ev.window) copying = 1;
    end
    in_copy += copying;
    with_queue += (u_sb.readout.pending_at(8 * at) > 0);
  end
  $display("FIGURE cfg_change_readout_writes %0d", writes);
  $display("FIGURE cfg_change_readout_in_copy %0d", in_copy);
  $display("FIGURE cfg_change_readout_with_queue %0d", with_queue);
  if (in_copy < 3 || with_queue < 3)
    readout_fail($sformatf(
                 "of %0d changes %0d landed during a copy and %0d with events queued",
                 writes,
                 in_copy,
                 with_queue
                 ));
  if (u_sb.fast.l1a_bx.size() != readout_l1as_issued)
    readout_fail($sformatf(
                 "%0d L1As accepted for %0d issued", u_sb.fast.l1a_bx.size(), readout_l1as_issued));
  readout_end("cfg_change_readout", 150);
endtask

// Chamber ID changed while events wait. The rounds in turn leave the link alone, hold H1 across the
// change, take H0 so that H1 first shows near the change, and hold the previous T1 so that H0 first
// shows near the change.
task automatic test_readout_chamber_id_change();
  bit [3:0] captured;
  bit [31:0] unused;
  int bx;
  int stop;
  int stalled = 0;
  int rounds = 0;
  int near[int];
  int head_near[int];
  int released = 0;
  int aims[8] = '{-2, -1, 0, 1, 2, 3, 4, 5};
  readout_wait_reset_done();
  chamber.noise_on = 1;
  u_sink.ready_percent = 10;
  readout_set(120, 16, 4);
  bx   = cycle / 8 + 130;
  stop = bx + 9000;
  fork
    while (bx < stop) begin
      if (!busy) begin
        readout_track_in_window(bx, $urandom_range(15, 0), 120, 4);
        readout_l1a(bx);
      end
      bx += $urandom_range(30, 6);
      readout_wait_bx(bx - 6);
    end
    begin
      u_jtag.scan_ir(lia_tb_jtag::IR_ADDRESS, captured);
      u_jtag.scan_dr(16, u_sb.regs.ADDR_READOUT_ID, unused);
      u_jtag.scan_ir(lia_tb_jtag::IR_WRITE, captured);
      while (cycle / 8 < stop - 200) begin
        int previous = u_sb.last_write_bx;
        int kind = rounds % 4;
        int aim = aims[(rounds/4)%8];
        rounds++;
        u_jtag.wait_cycles($urandom_range(7, 0));
        if (kind == 2) u_sink.stop_before_head = 1;
        fork
          u_jtag.scan_dr(32, 32'h1 | (32'($urandom_range(4095, 0)) << 16), unused);
          if (kind == 1) begin
            while (!(u_jtag.dut_state == lia_tb_jtag::SH_DR && u_jtag.dut_shift_count >= 28)) @(posedge clk);
            u_sink.ready_percent   = 100;
            u_sink.hold_after_head = 1;
            while (u_sb.last_write_bx == previous) @(u_sb.last_write_bx);
            while (cycle < 8 * u_sb.last_write_bx + 16) @(posedge clk);
            if (u_sink.h1_cycle >= 0 && u_sink.h1_cycle < 8 * u_sb.last_write_bx &&
                u_sink.current.size() == 1)
              stalled++;
            u_sink.hold_after_head = 0;
            u_sink.ready_percent   = 10;
          end else if (kind == 2) begin
            int landing;
            while (u_sb.last_write_bx == previous) @(u_sb.last_write_bx);
            landing = u_sb.last_write_bx;
            u_sink.head_cycle = 8 * landing + aim - 1;
            while (cycle < 8 * landing + 12) @(posedge clk);
            if (u_sink.current.size() > 0 && u_sink.h1_cycle >= 0) begin
              int offset = u_sink.h1_cycle - 8 * landing;
              near[offset] = near.exists(offset) ? near[offset] + 1 : 1;
            end
            u_sink.stop_before_head = 0;
            u_sink.head_cycle = -1;
          end else if (kind == 3) begin
            int landing;
            int release_cycle;
            int head = -1;
            u_sink.stop_before_last = 1;
            while (u_sb.last_write_bx == previous) @(u_sb.last_write_bx);
            landing = u_sb.last_write_bx;

            // the next H0 shows five cycles after the held T1 is taken
            release_cycle = 8 * landing + aim - 5;
            if (release_cycle <= cycle + 1) release_cycle = cycle + 2;
            u_sink.last_cycle = release_cycle;
            while (cycle <= release_cycle) @(posedge clk);
            u_sink.stop_before_last = 0;
            u_sink.last_cycle = -1;
            while (cycle < 8 * landing + 16) @(posedge clk);
            foreach (u_sink.h0_cycles[i])
            if (head < 0 && u_sink.h0_cycles[i] > release_cycle) head = u_sink.h0_cycles[i];
            if (head < 0 && u_sink.h0_cycle > release_cycle) head = u_sink.h0_cycle;
            if (u_sink.done_cycles.size() > 0 && u_sink.done_cycles[$] == release_cycle) released++;
            if (head >= 0 && head - 8 * landing < 16) begin
              int offset = head - 8 * landing;
              head_near[offset] = head_near.exists(offset) ? head_near[offset] + 1 : 1;
            end
          end
        join
      end
    end
  join
  $display("FIGURE readout_chamber_id_change_writes %0d", rounds);
  $display("FIGURE readout_chamber_id_change_h1_stalled %0d", stalled);
  $display("FIGURE readout_chamber_id_change_spans_with_change %0d", u_sb.id_span_events);
  $display("FIGURE readout_chamber_id_change_later_id_taken %0d", u_sb.id_span_later);
  foreach (near[offset])
    $display("FIGURE readout_chamber_id_change_h1_at_%0d %0d", offset, near[offset]);
  $display("FIGURE readout_chamber_id_change_t1_released %0d", released);
  foreach (head_near[offset])
    $display("FIGURE readout_chamber_id_change_h0_at_%0d %0d", offset, head_near[offset]);
  if (stalled < 3)
    readout_fail($sformatf("H1 held across a change in %0d of %0d rounds", stalled, rounds / 4));
  for (int offset = -1; offset <= 2; offset++)
    if (!near.exists(offset))
      readout_fail($sformatf("no H1 first shown %0d cycles after a change", offset));
  for (int offset = 0; offset <= 1; offset++)
    if (!head_near.exists(offset))
      readout_fail($sformatf("no H0 first shown %0d cycles after a change", offset));
  readout_end("readout_chamber_id_change", 60);
endtask

// Chamber ID changed next to the start of an event's span, with events queued behind a slow link.
// Most rounds hold the previous event's T0 and let it go so that its T1 first shows from three
// cycles before to two after the change, then hold T1 so that the span is long. The others hold a
// T1 and let it go so that the next H0 first shows in the cycle of the change or the one before,
// just after that event's span. Apart from the scoreboard, every event whose span lies in the reign
// of one written ID must carry it.
task automatic test_readout_chamber_id_start();
  bit [3:0] captured;
  bit [31:0] unused;
  int start_aims[6] = '{-3, -2, -1, 0, 1, 2};
  int end_aims[2] = '{-1, 0};
  int start_near[int];
  int end_near[int];
  int landings[$];
  bit [11:0] ids[$];
  int t1_delay = 1;
  int h0_delay = 5;
  int rounds = 0;
  int bx;
  int stop;
  int setup_bx;
  int exact = 0;
  int exact_new_at_start = 0;
  int exact_old_at_end = 0;
  bit [11:0] id = 12'h5A3;
  readout_wait_reset_done();
  chamber.noise_on = 1;
  u_sink.ready_percent = 10;
  readout_set(120, 16, 4);
  wait_bx(3);
  setup_bx = u_sb.last_write_bx;
  landings.push_back(setup_bx);
  ids.push_back(id);
  bx   = cycle / 8 + 130;
  stop = bx + 7000;
  fork
    while (bx < stop) begin
      if (!busy) begin
        readout_track_in_window(bx, $urandom_range(15, 0), 120, 4);
        readout_l1a(bx);
      end
      bx += $urandom_range(30, 6);
      readout_wait_bx(bx - 6);
    end
    begin
      u_jtag.scan_ir(lia_tb_jtag::IR_ADDRESS, captured);
      u_jtag.scan_dr(16, u_sb.regs.ADDR_READOUT_ID, unused);
      u_jtag.scan_ir(lia_tb_jtag::IR_WRITE, captured);
      while (cycle / 8 < stop - 200) begin
        int previous = u_sb.last_write_bx;
        bit at_start = (rounds % 4 != 3);
        int aim = at_start ? start_aims[(rounds/4)%6] : end_aims[(rounds/4)%2];
        bit [11:0] next_id = 12'($urandom_range(4095, 0));
        if (next_id == id) next_id = ~id;
        rounds++;
        u_jtag.wait_cycles($urandom_range(7, 0));
        u_sink.trailer_cycle = -1;
        u_sink.last_cycle = -1;
        u_sink.stop_before_trailer = 1;
        fork
          u_jtag.scan_dr(32, 32'h1 | (32'(next_id) << 16), unused);
          begin
            int landing;
            int release_cycle;
            int done;
            while (u_sb.last_write_bx == previous) @(posedge clk);
            landing = u_sb.last_write_bx;
            landings.push_back(landing);
            ids.push_back(next_id);
            if (at_start) begin
              release_cycle = 8 * landing + aim - t1_delay;
              u_sink.trailer_cycle = release_cycle;
              u_sink.last_cycle = 8 * landing + aim + $urandom_range(120, 8);
            end else begin
              release_cycle = 8 * landing + aim - h0_delay;
              u_sink.trailer_cycle = 0;
              u_sink.last_cycle = release_cycle;
            end
            while (u_sink.stop_before_trailer && cycle < 8 * landing + 2000) @(posedge clk);
            u_sink.stop_before_trailer = 0;
            u_sink.trailer_cycle = -1;
            u_sink.last_cycle = -1;
            @(posedge clk);
            done = u_sink.events.size() - 1;

            // where the released T1, or the H0 after it, first showed
            if (at_start && done >= 0 && u_sink.done_cycles[done] >= release_cycle) begin
              int offset = u_sink.t1_cycles[done] - 8 * landing;
              int delay = u_sink.t1_cycles[done] - release_cycle;
              if (delay >= 1 && delay <= 3) t1_delay = delay;
              start_near[offset] = start_near.exists(offset) ? start_near[offset] + 1 : 1;
            end else if (!at_start && done >= 0 && u_sink.done_cycles[done] == release_cycle) begin
              int head = -1;
              while (cycle < release_cycle + 40 && head < 0) begin
                @(posedge clk);
                if (u_sink.h0_cycle > release_cycle) head = u_sink.h0_cycle;
                else if (u_sink.h0_cycles.size() > done + 1) head = u_sink.h0_cycles[done+1];
              end
              if (head >= 0) begin
                int offset = head - 8 * landing;
                if (head - release_cycle >= 1 && head - release_cycle <= 12)
                  h0_delay = head - release_cycle;
                end_near[offset] = end_near.exists(offset) ? end_near[offset] + 1 : 1;
              end
            end
          end
        join
        id = next_id;
      end
    end
  join
  readout_drain();

  // spans from the sink, IDs from the writes of this test
  for (int i = 1; i < u_sink.events.size(); i++) begin
    int first = u_sink.t1_cycles[i-1];
    int last = u_sink.h0_cycles[i] - 1;
    int reign = -1;
    bit single = 1;
    if (first / 8 < setup_bx) continue;
    foreach (landings[j]) begin
      if (landings[j] <= first / 8) reign = j;
      else if (landings[j] <= last / 8) single = 0;
    end
    if (!single || reign < 0) continue;
    exact++;
    check(u_sink.events[i][1][23:12] === ids[reign], $sformatf(
          "event %0d H1 %08x, span cycles %0d to %0d holds only chamber ID %03x",
          i,
          u_sink.events[i][1],
          first,
          last,
          ids[reign]
          ));
    if (reign > 0 && first >= 8 * landings[reign] && first < 8 * landings[reign] + 3)
      exact_new_at_start++;
    if (reign + 1 < landings.size() && last < 8 * landings[reign+1] &&
        last >= 8 * landings[reign+1] - 2)
      exact_old_at_end++;
  end

  $display("FIGURE readout_chamber_id_start_writes %0d", rounds);
  foreach (start_near[offset])
    $display("FIGURE readout_chamber_id_start_t1_at_%0d %0d", offset, start_near[offset]);
  foreach (end_near[offset])
    $display("FIGURE readout_chamber_id_start_h0_at_%0d %0d", offset, end_near[offset]);
  $display("FIGURE readout_chamber_id_start_exact_events %0d", exact);
  $display("FIGURE readout_chamber_id_start_new_at_span_start %0d", exact_new_at_start);
  $display("FIGURE readout_chamber_id_start_old_at_span_end %0d", exact_old_at_end);
  $display("FIGURE readout_chamber_id_start_spans_with_change %0d", u_sb.id_span_events);
  $display("FIGURE readout_chamber_id_start_later_id_taken %0d", u_sb.id_span_later);
  for (int offset = -2; offset <= 2; offset++)
    if (!start_near.exists(offset))
      readout_fail($sformatf("no T1 first shown %0d cycles after a change", offset));
  foreach (end_aims[i])
    if (!end_near.exists(end_aims[i]))
      readout_fail($sformatf("no H0 first shown %0d cycles after a change", end_aims[i]));
  if (exact_new_at_start < 3 || exact_old_at_end < 1)
    readout_fail($sformatf(
                 "%0d events with the new ID from the start of the span, %0d with the old ID to its end",
                 exact_new_at_start,
                 exact_old_at_end
                 ));
  readout_end("readout_chamber_id_start", 60);
endtask

// a candidate BX0 is forgotten when auto_resync is cleared, even when it is set again in time
task automatic test_fast_auto_resync_clear();
  int bx;
  int stop;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_ORBIT, 32'd1000);
  write_reg(u_sb.regs.ADDR_FAST_CTRL, 32'h0000_0162);
  bx   = bx_with_bxn(0, 30);
  stop = bx + 5100;
  strobe_at(STROBE_BX0, bx, 3);
  strobe_at(STROBE_BX0, bx + 1000, 3);
  for (int orbit = 2; orbit < 6; orbit++) strobe_at(STROBE_BX0, bx + 1000 * orbit + 7, 3);
  fork
    while (current_bx() < stop) traffic(1, 15, 4);
    begin
      trig_wait_until(bx + 2010);
      write_reg(u_sb.regs.ADDR_FAST_CTRL, 32'h0000_0062);
      write_reg(u_sb.regs.ADDR_FAST_CTRL, 32'h0000_0162);
      check(current_bx() < bx + 2990, "auto_resync set again after the next BX0");
    end
  join
  drain(200);
  check(u_sb.fast.bx0_errors == 3, $sformatf("model counted %0d BX0 errors", u_sb.fast.bx0_errors));
  check(u_sb.fast.realignments == 1, $sformatf("model realigned %0d times", u_sb.fast.realignments
        ));
  expect_counter(u_sb.regs.ADDR_CNT_BX0_ERROR);
  finish_test(1, 1);
endtask

// a write aimed so that it takes effect in BX landing, at a random TCK phase
task automatic change_write_at(int addr, bit [31:0] data, int landing);
  int previous = u_sb.last_write_bx;
  int start = 8 * landing - 5 - change_write_lead - $urandom_range(7, 0);
  check(cycle < start, $sformatf("write for BX %0d cannot start in time", landing));
  while (cycle < start) @(posedge clk);
  u_jtag.reg_write(addr, data);
  wait (u_sb.last_write_bx != previous);
  check(u_sb.last_write_bx == landing, $sformatf(
        "write in effect from BX %0d, aimed at %0d", u_sb.last_write_bx, landing));
endtask

// Orbit length shortened from 3564 while the BX counter is one below, at or above the new length
// minus one, then a new BX counter offset with a BC reset in the BX before it takes effect. A track
// in every BX, so the BXN of every LCT and event is checked against the model.
task automatic test_fast_orbit_change();
  int aims[4] = '{-1, 0, 1, 23};
  int wrapped = 0;
  bit done = 0;
  chamber.noise_on = 1;
  change_measure_lead();
  fork
    while (!done) traffic(1, 100, 6);
    begin
      for (int round = 0; round < 8; round++) begin
        int length = 60 + 7 * round;
        int landing;
        lia_ref_bx_t rec;
        int reset_bx;
        write_reg(u_sb.regs.ADDR_ORBIT, 32'd3564);

        // BXN of BX landing - 1 by the old length is length - 1 + aim, counted from a BC reset
        landing  = current_bx() + 12 + (change_write_lead + 12) / 8;
        reset_bx = landing - length - aims[round%4];
        strobe_at(STROBE_BC_RESET, reset_bx, $urandom_range(7, 0));
        change_write_at(u_sb.regs.ADDR_ORBIT, 32'(length), landing);
        trig_wait_until(landing + 2);
        check(u_sb.fast.get_bx(landing - 1, rec), $sformatf("no record of BX %0d", landing - 1));
        if (aims[round%4] >= 1 && rec.bxn == 0) wrapped++;
        wait_bx(2 * length);
      end

      // a BC reset of BX landing - 1 loads the offset in effect from BX landing
      for (int round = 0; round < 4; round++) begin
        int landing = current_bx() + 8 + (change_write_lead + 12) / 8;
        int offset = 5 + 11 * round;
        lia_ref_bx_t rec;
        strobe_at(STROBE_BC_RESET, landing - 1, $urandom_range(7, 0));
        change_write_at(u_sb.regs.ADDR_ORBIT, (32'(offset) << 16) | 32'd200, landing);
        trig_wait_until(landing + 2);
        void'(u_sb.fast.get_bx(landing - 1, rec));
        check(rec.bxn == offset, $sformatf(
              "model BXN %0d after a BC reset, offset %0d", rec.bxn, offset));
        wait_bx(60);
      end
      done = 1;
    end
  join
  $display("FIGURE fast_orbit_change_early_wraps %0d", wrapped);
  check(wrapped == 4, $sformatf("model wrapped early in %0d of 4 rounds", wrapped));
  drain(200);
  finish_test(1, 1);
endtask

// a finished capture against the spy model, whose arm, trigger and last BX stored must be those the
// test worked out
task automatic spy_check_rows(int armed_bx, int trigger_bx, int post, output int rows,
                              output int hits);
  spy_expect(rows, hits);
  check(
      u_sb.spy.done && u_sb.spy.first_bx == armed_bx && u_sb.spy.trigger_bx == trigger_bx &&
        u_sb.spy.last_bx == trigger_bx + post,
      $sformatf(
      "spy model armed in BX %0d, trigger BX %0d, last BX %0d; test has %0d, %0d and %0d",
      u_sb.spy.first_bx,
      u_sb.spy.trigger_bx,
      u_sb.spy.last_bx,
      armed_bx,
      trigger_bx,
      trigger_bx + post
      ));
endtask

// first BX from bx on with the given BXN, from the fast-control model
function automatic int spy_bxn_bx(int bx, int bxn);
  lia_ref_bx_t rec;
  while (u_sb.fast.get_bx(
      bx, rec
  )) begin
    if (rec.bxn == bxn) return bx;
    bx++;
  end
  return -1;
endfunction

task automatic spy_arm(output int armed_bx);
  int previous = u_sb.last_write_bx;
  u_jtag.reg_write(u_sb.regs.ADDR_COMMAND, 32'h2);
  wait (u_sb.last_write_bx != previous);
  armed_bx = u_sb.last_write_bx;
endtask

// BXN-match trigger far from the arm, close to it, and with post lengths 15, 4 and 0
task automatic test_cfg_spy_bxn_match();
  int leads[3] = '{300, 4, 100};
  int posts[3] = '{15, 4, 0};
  int write_bx;
  int rows_total = 0;
  int hits_total = 0;
  chamber.noise_on = 1;
  wait_bx(10);
  write_bx = current_bx();
  u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, 32'h0);
  write_bx = current_bx() - write_bx;
  foreach (leads[round]) begin
    int armed_bx;
    int target = predicted_bxn(current_bx() + 2 * write_bx + leads[round]);
    int trigger_bx = -1;
    int rows;
    int hits;
    fork
      begin
        u_jtag.reg_write(u_sb.regs.ADDR_SPY_CTRL,
                         (32'(target) << 16) | (32'(posts[round]) << 4) | 32'h2);
        spy_arm(armed_bx);
      end
      traffic(2 * write_bx, 30, 0);
    join
    while (trigger_bx < 0 && current_bx() < armed_bx + 4000) begin
      traffic(1, 30, 0);
      trigger_bx = spy_bxn_bx(armed_bx, target);
    end
    check(trigger_bx >= armed_bx, $sformatf(
          "BXN %0d not seen after the arm in BX %0d", target, armed_bx));
    while (current_bx() < trigger_bx + posts[round] + 4) traffic(1, 30, 0);
    spy_check_rows(armed_bx, trigger_bx, posts[round], rows, hits);
    $display("spy round %0d: armed in BX %0d, trigger BX %0d, post %0d, %0d rows, %0d hits", round,
             armed_bx, trigger_bx, posts[round], rows, hits);
    rows_total += rows;
    hits_total += hits;
  end
  $display("FIGURE cfg_spy_bxn_match_rows %0d", rows_total);
  $display("FIGURE cfg_spy_bxn_match_hits %0d", hits_total);
  check(hits_total >= 20, $sformatf("only %0d hits read back from the spy", hits_total));
  drain(60);
  finish_test(1, 0);
endtask

// orbit length changed at a random TCK phase under traffic, the BX counter running on
task automatic spy_set_orbit(int orbit);
  int landing;
  change_write(u_sb.regs.ADDR_ORBIT, 32'(orbit), landing);
  wait_bx(4);
endtask

// never trigger: still armed after LCTs and every BXN, then a BXN match ends the capture
task automatic test_cfg_spy_never();
  bit [31:0] status;
  int armed_bx;
  int trigger_bx;
  int rows;
  int hits;
  int lcts_before;
  spy_set_orbit(100);
  write_reg(u_sb.regs.ADDR_SPY_CTRL, (32'd40 << 16) | (32'd4 << 4) | 32'h3);
  spy_arm(armed_bx);
  lcts_before = u_sb.trigger.lct_count;
  for (int round = 0; round < 3; round++) begin
    traffic(150, 40, 0);
    read_reg(u_sb.regs.ADDR_SPY_STATUS, status);
    check(status[1:0] === 2'b01, $sformatf("SPY_STATUS %08x with the never trigger", status));
    read_reg(u_sb.regs.ADDR_STATUS, status);
    check(status[10:9] === 2'b01, $sformatf("STATUS %08x with the never trigger", status));
  end
  check(u_sb.trigger.lct_count > lcts_before && current_bx() - armed_bx > 200,
        "no LCT or no full orbit while the spy waited");

  // BXN 150 cannot occur before the orbit grows again, so the match BX is the first after that
  write_reg(u_sb.regs.ADDR_SPY_CTRL, (32'd150 << 16) | (32'd9 << 4) | 32'h2);
  spy_set_orbit(3564);
  trigger_bx = -1;
  while (trigger_bx < 0 && current_bx() < armed_bx + 4000) begin
    traffic(1, 40, 0);
    trigger_bx = spy_bxn_bx(armed_bx, 150);
  end
  check(trigger_bx > armed_bx, "BXN 150 not seen after the orbit grew");
  while (current_bx() < trigger_bx + 9 + 4) traffic(1, 40, 0);
  spy_check_rows(armed_bx, trigger_bx, 9, rows, hits);
  $display("FIGURE cfg_spy_never_rows %0d", rows);
  $display("FIGURE cfg_spy_never_hits %0d", hits);
  check(rows == 16 && hits >= 6, $sformatf("%0d rows with %0d hits read back", rows, hits));
  drain(60);
  finish_test(1, 0);
endtask

// Layer 0 alone never pre-triggers, so these hits give every BX its own edges without an LCT and
// show which BX each slot holds. They stay in slice 1 beside the tracks of slice 0, so the first
// SPY_SLICE_WORDS words of a slot hold every edge of the test.
localparam int SPY_SLICE_WORDS = 6;

function automatic void spy_marks(int first_bx, int last_bx);
  for (int bx = first_bx; bx <= last_bx; bx++) begin
    if (bx <= current_bx() + 1) continue;
    for (int i = 0; i < 2; i++) begin
      trig_hit($urandom_range(31, 16), 0, bx, $urandom_range(4, 0), 4);
    end
  end
endfunction

// An arm aimed by the measured write lead, with straight tracks in slice 0 whose LCT words are on
// o_lct the given number of BX after the BX in which the arm takes effect.
task automatic spy_arm_aimed(int offsets[$], output int armed_bx);
  int previous = u_sb.last_write_bx;
  int predicted;
  @(posedge clk);
  repeat ($urandom_range(7, 0)) @(posedge clk);
  predicted = (cycle + change_write_lead + 12) / 8;
  foreach (offsets[i]) begin
    int pretrig = predicted + offsets[i] - trig_drift() - 4;
    check(pretrig > current_bx() + 1, $sformatf("track of BX %0d placed too late", pretrig));
    void'(trig_track(pretrig, 3 + 5 * i, 0));
  end
  spy_marks(predicted - 20, predicted + 60);
  u_jtag.reg_write(u_sb.regs.ADDR_COMMAND, 32'h2);
  wait (u_sb.last_write_bx != previous);
  armed_bx = u_sb.last_write_bx;
  check(armed_bx == predicted, $sformatf(
        "arm in effect from BX %0d, predicted %0d", armed_bx, predicted));
endtask

// first BX from bx on with a valid LCT word in the model
function automatic int spy_next_lct(int bx, int limit);
  for (; bx <= limit; bx++) begin
    bit [31:0] word;
    int pretrig;
    if (u_sb.trigger.get_lct(bx, word, pretrig) && word[0]) return bx;
  end
  return -1;
endfunction

// The triggering LCT word is on o_lct in the BX of the arm or soon after, so BX t + spy_post may have
// been stored already. The last BX stored is then v - 2 for the word of BX v, or the arm BX if later.
// One word comes the BX before the arm and must not trigger. Then an arm in the middle of a capture
// starts it again.
task automatic test_cfg_spy_arm_lct_in_flight();
  int offsets[8][$] = '{'{0}, '{1}, '{1}, '{2}, '{6}, '{12}, '{12}, '{-1, 20}};
  int posts[8] = '{0, 0, 4, 0, 0, 4, 9, 0};
  int rearm_offsets[$] = '{-4, 20};
  int drift = trig_drift();
  int rows_total = 0;
  int armed_bx;
  int lct_bx;
  int trigger_bx;
  int last_bx;
  int rows;
  int hits;
  change_measure_lead();
  foreach (posts[round]) begin
    write_reg(u_sb.regs.ADDR_SPY_CTRL, (32'(posts[round]) << 4) | 32'h1);
    spy_arm_aimed(offsets[round], armed_bx);
    lct_bx = armed_bx + offsets[round][$];
    trigger_bx = lct_bx - drift - 4;
    last_bx = trigger_bx + posts[round];
    if (last_bx < lct_bx - 2) last_bx = lct_bx - 2;
    if (last_bx < armed_bx) last_bx = armed_bx;
    while (current_bx() < lct_bx + posts[round] + 20) wait_bx(1);
    foreach (offsets[round][i]) begin
      int bx = armed_bx + offsets[round][i];
      check(spy_next_lct(bx, bx) == bx, $sformatf("no LCT word in BX %0d", bx));
    end
    check(spy_next_lct(armed_bx, current_bx() - 20) == lct_bx, $sformatf(
          "first LCT word after the arm in BX %0d not in BX %0d", armed_bx, lct_bx));
    spy_expect(rows, hits, SPY_SLICE_WORDS);
    $display("spy round %0d: armed in BX %0d, LCT in BX %0d, post %0d, last BX %0d, %0d rows",
             round, armed_bx, lct_bx, posts[round], u_sb.spy.last_bx, rows);
    check(
        u_sb.spy.done && u_sb.spy.first_bx == armed_bx && u_sb.spy.trigger_bx == trigger_bx &&
          u_sb.spy.last_bx == last_bx,
        $sformatf(
        "spy model armed in BX %0d, trigger BX %0d, last BX %0d; test has %0d, %0d and %0d",
        u_sb.spy.first_bx,
        u_sb.spy.trigger_bx,
        u_sb.spy.last_bx,
        armed_bx,
        trigger_bx,
        last_bx
        ));
    rows_total += rows;
  end

  // The first capture is still storing when the second arm takes effect, four BX after the LCT
  // word that triggered it. The second capture waits for the word 20 BX after its arm.
  write_reg(u_sb.regs.ADDR_SPY_CTRL, (32'd15 << 4) | 32'h1);
  spy_arm(armed_bx);
  spy_arm_aimed(rearm_offsets, armed_bx);
  lct_bx = armed_bx + 20;
  trigger_bx = lct_bx - drift - 4;
  last_bx = trigger_bx + 15;
  while (current_bx() < last_bx + 20) wait_bx(1);
  check(spy_next_lct(armed_bx - 4, armed_bx - 4) == armed_bx - 4, $sformatf(
        "no LCT word in BX %0d", armed_bx - 4));
  check(spy_next_lct(armed_bx, current_bx() - 20) == lct_bx, $sformatf(
        "first LCT word after the second arm in BX %0d not in BX %0d", armed_bx, lct_bx));
  spy_expect(rows, hits, SPY_SLICE_WORDS);
  $display("spy rearm: armed again in BX %0d, LCT in BX %0d, last BX %0d, %0d rows", armed_bx,
           lct_bx, u_sb.spy.last_bx, rows);
  check(
      u_sb.spy.done && u_sb.spy.first_bx == armed_bx && u_sb.spy.trigger_bx == trigger_bx &&
        u_sb.spy.last_bx == last_bx && rows == 16,
      $sformatf(
      "spy model armed in BX %0d, trigger BX %0d, last BX %0d, %0d rows; test has %0d, %0d, %0d",
      u_sb.spy.first_bx,
      u_sb.spy.trigger_bx,
      u_sb.spy.last_bx,
      rows,
      armed_bx,
      trigger_bx,
      last_bx
      ));
  rows_total += rows;
  $display("FIGURE cfg_spy_arm_lct_in_flight_rows %0d", rows_total);
  drain(60);
  finish_test(1, 0);
endtask

// Filter width and phase delays written under tracks, noise and L1As. Around each BX of effect
// short and bounced pulses start and end on either side of the first sample, tracks pre-trigger
// from the BX before to two after, and an L1A reads out BX landing - 4 to landing + 5.
localparam int FILTER_LATENCY = 120;
localparam int FILTER_WINDOW = 10;
localparam int FILTER_PRE_BINS = 2;
localparam int FILTER_FIRST_BIN = -4;

int filter_landings[$];
int filter_l1as[$];
int filter_edges_near = 0;
int filter_tallied = 0;

function automatic void filter_aim(int landing, int first_group, int last_group);
  for (int i = 0; i < 24; i++) begin
    int channel = 16 * $urandom_range(last_group, first_group) + $urandom_range(15, 0);
    int start = 8 * landing + $urandom_range(24, 0) - 20;
    int length = $urandom_range(10, 1);
    if (start <= cycle + 2) continue;
    discriminator.add_pulse(channel, start, length);
    if ($urandom_range(2, 0) == 0)
      discriminator.add_pulse(channel, start + length + $urandom_range(3, 1), $urandom_range(10, 1));
  end
  for (int bx = landing - 1; bx <= landing + 2; bx++)
    void'(chamber.add_track(bx, $urandom_range(chamber.num_keys() - 1, 0), 0, 1));
endfunction

// model edges in the BX before, of and after each change, once the model has them
function automatic void filter_tally();
  while (filter_tallied < filter_landings.size()) begin
    int landing = filter_landings[filter_tallied];
    if (landing + 3 > current_bx()) break;
    for (int bx = landing - 1; bx <= landing + 1; bx++)
      if (u_sb.trigger.raw_edges.exists(bx))
        filter_edges_near += $countones(u_sb.trigger.raw_edges[bx]);
    filter_tallied++;
  end
endfunction

// a write aimed at the BX that the measured lead predicts, then the L1A that reads it out
task automatic filter_write(int addr, bit [31:0] data, int first_group, int last_group,
                            output int landing);
  int previous = u_sb.last_write_bx;
  int predicted;
  int l1a_bx;
  @(posedge clk);
  repeat ($urandom_range(7, 0)) @(posedge clk);
  predicted = (cycle + change_write_lead + 12) / 8;
  filter_aim(predicted, first_group, last_group);
  u_jtag.reg_write(addr, data);
  while (u_sb.last_write_bx == previous) @(posedge clk);
  landing = u_sb.last_write_bx;
  check(landing == predicted, $sformatf(
        "%s write in effect from BX %0d, predicted %0d", u_sb.regs.name(addr), landing, predicted));
  filter_landings.push_back(landing);
  $display("%s %08x in effect from BX %0d", u_sb.regs.name(addr), data, landing);
  l1a_bx = landing - FILTER_FIRST_BIN + FILTER_LATENCY + FILTER_PRE_BINS;
  if (strobes.quiet(STROBE_L1A, 8 * (l1a_bx - 2), 8 * (l1a_bx + 3))) begin
    l1a_at(l1a_bx, $urandom_range(7, 0));
    filter_l1as.push_back(l1a_bx);
  end
  filter_tally();
endtask

// counters and automatic mask bits read in blocks and compared with the model
task automatic filter_expect_counters();
  int addrs[$];
  int firsts[$];
  int lengths[$];
  bit [31:0] data[$];
  bit [671:0] automask = u_sb.trigger.automask_state();
  u_sb.regs.counter_addresses(addrs);
  address_runs(addrs, firsts, lengths);
  foreach (firsts[r]) begin
    u_jtag.reg_read_block(firsts[r], lengths[r], data);
    foreach (data[i])
      check(data[i] === u_sb.counter_expected(firsts[r] + i), $sformatf(
            "%s read %0d, model %0d",
            u_sb.regs.name(firsts[r] + i),
            data[i],
            u_sb.counter_expected(firsts[r] + i)
            ));
  end
  u_jtag.reg_read_block(u_sb.regs.ADDR_AUTOMASK, 3 * NUM_SLICES, data);
  foreach (data[w])
    check(data[w] === automask[32*w+:32], $sformatf(
          "AUTOMASK[%0d] read %08x, model %08x", w, data[w], automask[32*w+:32]));
endtask

task automatic test_cfg_change_filter();
  int widths[16] = '{0, 8, 1, 0, 8, 5, 1, 7, 0, 1, 8, 4, 0, 6, 8, 2};
  int groups = 6 * NUM_SLICES;
  int rounds = 30;
  int width_writes = 0;
  int zero_writes = 0;
  int eight_writes = 0;
  int phase_writes = 0;
  int read_out = 0;
  int lcts_after;
  bit done = 0;
  void'($value$plusargs("FILTER_ROUNDS=%d", rounds));

  readout_set(FILTER_LATENCY, FILTER_WINDOW, FILTER_PRE_BINS);
  wait_bx(2);
  change_measure_lead();
  chamber.noise_on = 1;
  fork
    while (!done) traffic(1, 40, 2);
    begin
      for (int round = 0; round < rounds; round++) begin
        int landing;

        // width alone, delays alone, or both in turn
        if (round % 3 != 1) begin
          int width = widths[width_writes%16];
          filter_write(u_sb.regs.ADDR_INPUT_CTRL, 32'(width) | (32'h6 << 4) | (32'h1 << 8), 0,
                       groups - 1, landing);
          chamber.filter_width = width;
          width_writes++;
          zero_writes += (width == 0);
          eight_writes += (width == 8);
        end
        if (round % 3 != 0) begin
          int word = $urandom_range((groups + 7) / 8 - 1, 0);
          int first = 8 * word;
          int last = (first + 7 < groups) ? first + 7 : groups - 1;
          bit [31:0] value = '0;
          for (int g = first; g <= last; g++) value[3*(g-first)+:3] = 3'($urandom_range(7, 0));
          filter_write(u_sb.regs.ADDR_PHASE_DELAY + word, value, first, last, landing);
          for (int g = first; g <= last; g++) chamber.phase_delay[g] = int'(value[3*(g-first)+:3]);
          phase_writes++;
        end
      end
      wait_bx(FILTER_LATENCY + 20);
      done = 1;
    end
  join
  filter_tally();

  // LCT counters restarted once no window is open, then a clean run counted against the model
  drain(60);
  u_jtag.reg_write(u_sb.regs.ADDR_CNT_PRETRIG, '0);
  u_jtag.reg_write(u_sb.regs.ADDR_CNT_LCT, '0);
  wait_bx(3);
  chamber.noise_on = 1;
  lcts_after = u_sb.trigger.lct_count;
  traffic(400, 40, 0);
  lcts_after = u_sb.trigger.lct_count - lcts_after;
  drain();
  filter_expect_counters();

  foreach (filter_l1as[i]) begin
    foreach (u_sb.readout.info[e]) begin
      if (u_sb.readout.info[e].l1a_bx == filter_l1as[i] && !u_sb.readout.info[e].overflow) begin
        read_out++;
        break;
      end
    end
  end
  $display("FIGURE cfg_change_filter_width_writes %0d", width_writes);
  $display("FIGURE cfg_change_filter_phase_writes %0d", phase_writes);
  $display("FIGURE cfg_change_filter_changes_read_out %0d", read_out);
  $display("FIGURE cfg_change_filter_edges_near_change %0d", filter_edges_near);
  $display("FIGURE cfg_change_filter_lcts_free %0d", u_sb.lct_skipped);
  $display("FIGURE cfg_change_filter_lcts_counted %0d", lcts_after);
  check(zero_writes >= 2 && eight_writes >= 2 && phase_writes >= 10, $sformatf(
        "%0d width writes (%0d of 0, %0d of 8) and %0d phase delay writes",
        width_writes,
        zero_writes,
        eight_writes,
        phase_writes
        ));
  check(read_out * 4 >= 3 * filter_landings.size(), $sformatf(
        "%0d of %0d changes read out in a data event", read_out, filter_landings.size()));
  check(filter_edges_near >= 10 * filter_landings.size(), $sformatf(
        "%0d edges next to %0d changes", filter_edges_near, filter_landings.size()));
  check(lcts_after >= 20, $sformatf("%0d LCTs counted after the changes", lcts_after));
  check(u_sb.lct_nonzero >= 200, $sformatf("only %0d LCT words compared", u_sb.lct_nonzero));
  finish_test(1, 1);
endtask

// dispatch, found = 0 when the name is not handled here
task automatic changes_test(string name, output bit found);
  found = 1;
  case (name)
    "cfg_change_trigger":
    fork
      test_cfg_change_trigger();
    join
    "cfg_change_readout":
    fork
      test_cfg_change_readout();
    join
    "readout_chamber_id_change":
    fork
      test_readout_chamber_id_change();
    join
    "fast_auto_resync_clear":
    fork
      test_fast_auto_resync_clear();
    join
    "cfg_spy_bxn_match":
    fork
      test_cfg_spy_bxn_match();
    join
    "cfg_spy_never":
    fork
      test_cfg_spy_never();
    join
    "cfg_spy_arm_lct_in_flight":
    fork
      test_cfg_spy_arm_lct_in_flight();
    join
    "fast_orbit_change":
    fork
      test_fast_orbit_change();
    join
    "readout_chamber_id_start":
    fork
      test_readout_chamber_id_start();
    join
    "cfg_change_filter":
    fork
      test_cfg_change_filter();
    join
    default: found = 0;
  endcase
endtask

