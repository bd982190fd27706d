module lia_tb_scoreboard
  import lia_ref_pkg::*;
#(
    parameter  int NUM_SLICES   = 7,
    localparam int NUM_CHANNELS = 96 * NUM_SLICES
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input int                      i_cycle,
    input logic [NUM_CHANNELS-1:0] i_wire,
    input logic                    i_bx0,
    input logic                    i_bc_reset,
    input logic                    i_l1a,
    input logic                    i_resync,
    input logic                    i_test_pulse,
    input logic [            31:0] i_lct,
    input logic                    i_bx_strobe,
    input logic                    i_busy,
    input logic                    i_tdo_en
);

  localparam int MAX_CHANNELS = 672;
  localparam int READOUT_LAG = 40;
  localparam int CHANGE_WINDOW = 20;
  localparam int LCT_LAG = CHANGE_WINDOW - 3;
  localparam int MAX_REPORTS = 30;

  typedef struct {
    int addr;
    bit [31:0] data;
  } write_t;

  typedef struct {
    int bx;
    int drift_before;
    int drift_after;
  } change_t;

  typedef lia_pkg::lct_t lct_t;

  // models
  lia_ref_cfg cfg;
  lia_ref_regs regs;
  lia_ref_fast fast;
  lia_ref_trigger trigger;
  lia_ref_readout readout;
  lia_ref_spy spy;

  // configuration writes by BX of effect, configuration in effect per BX
  write_t scheduled[int][$];
  lia_ref_cfg cfg_at[int];
  int cfg_changes[$];
  int apply_latency = 5;

  // observed and expected trigger words
  bit [31:0] lct_seen[int];
  bit [31:0] lct_by_pretrig[int];
  bit [31:0] lct_sent[int];
  int lct_sent_pretrig[int];
  int lct_waiting[$];
  change_t trigger_changes[$];
  lia_ref_bx_t records[int];

  // readout
  int readout_next = 0;
  bit [31:0] dut_events[$][$];
  int events_compared = 0;
  int event_words_compared = 0;
  int upset_corrections = 0;
  int upset_changes[$];
  int invariants_checked = 0;
  int notice_next = 0;
  int id_first[$];
  int id_last[$];
  int id_span_start = 0;
  int id_span_events = 0;
  int id_span_later = 0;

  // automatic mask for each BX, kept only where a bit is set
  bit [MAX_CHANNELS-1:0] automask_at[int];

  // counter baselines at the last clear
  int counter_base[int];

  // check tallies
  int errors = 0;
  int lct_compared = 0;
  int lct_nonzero = 0;
  int lct_skipped = 0;
  int latency_checked = 0;
  int masked_checked = 0;
  int event_order_checked = 0;
  int reset_cycles_seen = 0;
  int last_write_bx = -1;
  int last_write_cycle = -1;

  initial begin
    cfg = new(NUM_SLICES);
    regs = new(cfg);
    fast = new(cfg);
    trigger = new(cfg);
    readout = new(NUM_SLICES);
    spy = new();
    restart();
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR [cycle %0d] %s", i_cycle, message);
  endfunction

  function automatic lia_ref_cfg snapshot();
    lia_ref_cfg copy = new(NUM_SLICES);
    copy.copy_from(cfg);
    return copy;
  endfunction

  // state after i_rst_n: configuration defaults, models from cycle 0
  function automatic void restart();
    regs.reset();
    fast.reset();
    trigger.reset();
    readout.reset();
    spy.reset();
    scheduled.delete();
    cfg_at.delete();
    cfg_changes.delete();
    lct_seen.delete();
    lct_by_pretrig.delete();
    lct_sent.delete();
    lct_sent_pretrig.delete();
    lct_waiting.delete();
    records.delete();
    readout_next = 0;
    dut_events.delete();
    events_compared = 0;
    invariants_checked = 0;
    notice_next = 0;
    automask_at.delete();
    last_write_bx = -1;
    last_write_cycle = -1;
    upset_changes.delete();
    upset_corrections = 0;
    trigger_changes.delete();
    id_first.delete();
    id_last.delete();
    id_span_start = 0;
    counter_base.delete();
  endfunction

  function automatic lia_ref_cfg cfg_of(int bx);
    int low = 0;
    int high = cfg_changes.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (cfg_changes[middle] <= bx) low = middle + 1;
      else high = middle;
    end
    if (low == 0) return cfg;
    return cfg_at[cfg_changes[low-1]];
  endfunction

  // trigger settings that the specification does not date to a BX
  function automatic bit undated_differ(lia_ref_cfg old_cfg, lia_ref_cfg new_cfg);
    lia_pkg::cfg_t a = old_cfg.cfg;
    lia_pkg::cfg_t b = new_cfg.cfg;
    if (lia_ref_trigger::clamp(int'(a.filter_width), 1, 8) !=
        lia_ref_trigger::clamp(int'(b.filter_width), 1, 8))
      return 1;
    if (a.stretch != b.stretch || a.lockout != b.lockout) return 1;
    if (a.collision_envelope != b.collision_envelope || a.accel_envelope != b.accel_envelope)
      return 1;
    if (a.pretrig_threshold != b.pretrig_threshold || a.valid_threshold != b.valid_threshold)
      return 1;
    if (a.drift_delay != b.drift_delay || a.trig_mode != b.trig_mode || a.pref_mode != b.pref_mode)
      return 1;
    if (a.ghost_distance != b.ghost_distance) return 1;
    return old_cfg.phase_delay != new_cfg.phase_delay;
  endfunction

  // a committed TAP write whose falling TCK is first seen at pin sample t
  function automatic void tap_write(int addr, bit [31:0] data, int t);
    write_t entry;
    int bx = (t + apply_latency + 7) / 8;
    entry.addr = addr;
    entry.data = data;
    scheduled[bx].push_back(entry);
    last_write_bx = bx;
    last_write_cycle = t;
  endfunction

  // LCTs pre-triggered in the window before a change of an undated trigger setting are free
  function automatic bit in_change_window(int bx);
    foreach (trigger_changes[i]) begin
      int drifts[2] = '{trigger_changes[i].drift_before, trigger_changes[i].drift_after};
      foreach (drifts[j]) begin
        int pretrig = bx - drifts[j] - 4;
        if (pretrig >= trigger_changes[i].bx - CHANGE_WINDOW && pretrig < trigger_changes[i].bx)
          return 1;
      end
    end
    return 0;
  endfunction

  // modelled value of a counter since reset
  function automatic int counter_total(int addr);
    case (addr)
      regs.ADDR_CNT_PRETRIG: return trigger.pretrig_counted;
      regs.ADDR_CNT_LCT: return trigger.lct_counted;
      regs.ADDR_CNT_L1A: return fast.accepted[lia_pkg::STROBE_L1A];
      regs.ADDR_CNT_EVENTS_SENT: return readout.count_sent;
      regs.ADDR_CNT_OVERFLOW: return readout.count_overflow;
      regs.ADDR_CNT_LOST: return readout.count_lost;
      regs.ADDR_CNT_BX0_ERROR: return fast.bx0_errors;
      regs.ADDR_CNT_UPSET: return upset_corrections;
      regs.ADDR_CNT_AUTOMASKED: return trigger.automasked_count;
      default: ;
    endcase
    if (addr >= regs.ADDR_CNT_TOO_WIDE) return fast.too_wide[addr-regs.ADDR_CNT_TOO_WIDE];
    return fast.glitch[addr-regs.ADDR_CNT_GLITCH];
  endfunction

  function automatic bit [31:0] counter_expected(int addr);
    return counter_total(addr) - (counter_base.exists(addr) ? counter_base[addr] : 0);
  endfunction

  function automatic void apply_write(int bx, write_t entry);
    int addr = entry.addr;
    if (regs.rw_mask(addr) != '0) begin
      regs.write(addr, entry.data);
    end else if (regs.is_counter(addr)) begin
      counter_base[addr] = counter_total(addr);
    end else if (addr >= regs.ADDR_AUTOMASK && addr < regs.ADDR_AUTOMASK + 3 * NUM_SLICES) begin
      bit [MAX_CHANNELS-1:0] bits = '0;
      bits[32*(addr-regs.ADDR_AUTOMASK)+:32] = entry.data;
      trigger.clear_automask(bits);
    end else if (addr == regs.ADDR_COMMAND) begin
      if (entry.data[regs.COMMAND_INJECT_FIRE]) trigger.fire_inject(bx);
      if (entry.data[regs.COMMAND_SPY_ARM]) spy.arm(bx);
      if (entry.data[regs.COMMAND_CLEAR_UPSET]) upset_event(8 * bx, 0);
    end
  endfunction

  // upset flag set by a correction or cleared by command, from cycle on
  function automatic void upset_event(int at_cycle, bit value);
    upset_changes.push_back(at_cycle);
    upset_changes.push_back(int'(value));
    if (value) upset_corrections++;
  endfunction

  // A correction in the cycle of a clear leaves the flag set, whichever was noted first.
  function automatic bit upset_at(int at_cycle);
    int last_set = -1;
    int last_clear = -1;
    for (int i = 0; i < upset_changes.size(); i += 2) begin
      if (upset_changes[i] > at_cycle) continue;
      if (upset_changes[i+1] == 0) begin
        if (upset_changes[i] > last_clear) last_clear = upset_changes[i];
      end else if (upset_changes[i] > last_set) begin
        last_set = upset_changes[i];
      end
    end
    return last_set >= 0 && last_set >= last_clear;
  endfunction

  // readout model, one BX once its LCT word is known
  function automatic void step_readout(int bx);
    bit [MAX_CHANNELS-1:0] hits;
    bit [MAX_CHANNELS-1:0] raw;
    bit [31:0] word;
    lia_ref_cfg in_effect = cfg_of(bx + 1);
    if (!trigger.get_hits(bx, hits, raw)) begin
      fail($sformatf("trigger model has no hits for BX %0d", bx));
      hits = '0;
    end
    word = lct_by_pretrig.exists(bx) ? lct_by_pretrig[bx] : '0;
    readout.cfg = in_effect.cfg;

    // The header takes the upset flag with the corrections up to phase 1 of BX bx + 1, three
    // cycles before the notice, and with a clear that takes effect in that BX.
    readout.step_bx(bx, hits, word, records[bx], upset_at(8 * bx + 9));
    if (lct_by_pretrig.exists(bx - 1100)) lct_by_pretrig.delete(bx - 1100);
    step_spy(bx);
    if (trigger.automask_for_bx.exists(bx) && trigger.automask_for_bx[bx] != '0)
      automask_at[bx] = trigger.automask_for_bx[bx];
    if (automask_at.exists(bx - 4096)) automask_at.delete(bx - 4096);
  endfunction

  // spy model, one BX once its LCT word and the edges it stores are known
  function automatic void step_spy(int bx);
    bit [MAX_CHANNELS-1:0] hits;
    bit [MAX_CHANNELS-1:0] raw = '0;
    bit [31:0] word = '0;
    int pretrig = -1;
    int stored = bx - lia_ref_spy::STORE_LAG;
    if (stored >= 0 && !trigger.get_hits(stored, hits, raw))
      fail($sformatf("trigger model has no edges of BX %0d for the spy", stored));
    if (lct_sent.exists(bx)) begin
      word = lct_sent[bx];
      pretrig = lct_sent_pretrig[bx];
      lct_sent.delete(bx);
      lct_sent_pretrig.delete(bx);
    end else begin
      fail($sformatf("no LCT word of BX %0d for the spy", bx));
    end
    spy.step(bx, cfg_of(bx).cfg, records[bx].bxn, word, pretrig, raw);
  endfunction

  // the word of o_lct in BX bx as the ring stores it for bin, for the readout and the spy
  function automatic void keep_sent(int bx, int bin, bit [31:0] word);
    lct_by_pretrig[bin] = word;
    readout.lct_stored(bin, bx, word);
    lct_sent[bx] = word;
    lct_sent_pretrig[bx] = bin;
  endfunction

  // every change that frees o_lct of BX bx is in effect by BX bx + LCT_LAG
  function automatic void compare_lcts(int now_bx);
    while (lct_waiting.size() > 0) begin
      int bx = lct_waiting[0];
      bit [31:0] word;
      int pretrig;
      if (bx > now_bx - LCT_LAG) break;
      if (!trigger.get_lct(bx, word, pretrig)) break;
      void'(lct_waiting.pop_front());

      // the ring keeps what was sent, in the bin of the drift delay in effect two BX earlier
      if (in_change_window(bx)) begin
        keep_sent(bx, bx - int'(cfg_of(bx - 2).cfg.drift_delay) - 4, lct_seen[bx]);
        lct_skipped++;
        continue;
      end
      keep_sent(bx, pretrig, word);
      lct_compared++;
      if (word != 0) lct_nonzero++;
      if (lct_seen[bx] !== word)
        fail($sformatf("o_lct in BX %0d: expected %08x, seen %08x", bx, word, lct_seen[bx]));
      check_latency(bx);
      lct_seen.delete(bx - 64);
    end
  endfunction

  // fixed latency: each valid LCT carries the BXN of BX (output BX - drift delay - 4)
  function automatic void check_latency(int bx);
    int d = int'(cfg_of(bx).cfg.drift_delay);
    int pretrig = bx - d - 4;
    lct_t lcts[2];
    lcts[0] = lct_seen[bx][15:0];
    lcts[1] = lct_seen[bx][31:16];
    if (pretrig < 0 || !records.exists(pretrig)) return;
    for (int i = 0; i < 2; i++) begin
      if (!lcts[i].valid) continue;
      latency_checked++;
      if (lcts[i].bxn != 5'(records[pretrig].bxn))
        fail($sformatf(
             "LCT%0d in BX %0d has BXN %0d, BX %0d had %0d",
             i,
             bx,
             lcts[i].bxn,
             pretrig,
             records[pretrig].bxn % 32
             ));
    end
  endfunction

  function automatic bit masked_at(int bx, lia_ref_cfg in_effect, int channel);
    if (in_effect.cfg.mask_all || in_effect.hot_mask[channel]) return 1;
    return automask_at.exists(bx) && automask_at[bx][channel];
  endfunction

  // Event i belongs to the L1A that the readout model gave it. The L1A notices of the fast model
  // that it passes over are lost ones, so the event must carry the lost flag exactly then.
  function automatic void check_event_invariants(int index, bit [31:0] words[$]);
    int l1a_bx;
    int skipped = 0;
    lia_ref_cfg in_effect;
    int pre_bins;
    int latency;
    int position;
    bit [31:0] map;
    if (words.size() < 5) begin
      fail($sformatf("event %0d has %0d words", index, words.size()));
      return;
    end
    l1a_bx = readout.info[index].l1a_bx;
    while (notice_next < fast.l1a_bx.size() && fast.l1a_bx[notice_next] != l1a_bx) begin
      notice_next++;
      skipped++;
    end
    if (notice_next >= fast.l1a_bx.size()) begin
      fail($sformatf("event %0d for BX %0d matches no later L1A notice", index, l1a_bx));
      return;
    end
    notice_next++;
    event_order_checked++;
    if (words[2][1] !== (skipped > 0))
      fail($sformatf("event %0d H2 %08x after %0d lost L1As", index, words[2], skipped));
    if (words[0] !== {4'hA, 4'h0, 24'(records[l1a_bx].l1a_number)})
      fail($sformatf(
           "event %0d H0 %08x, L1A of BX %0d has number %0d",
           index,
           words[0],
           l1a_bx,
           records[l1a_bx].l1a_number
           ));
    if (words[1][11:0] !== 12'(records[l1a_bx].bxn))
      fail($sformatf(
           "event %0d H1 %08x, L1A BX %0d has BXN %0d", index, words[1], l1a_bx, records[l1a_bx].bxn
           ));
    if (words[2][0]) return;

    // frames of a data event
    pre_bins = int'(words[2][21:17]);
    in_effect = cfg_of(l1a_bx + 1);
    latency = int'(in_effect.cfg.l1a_latency);
    map = words[3];
    position = 4 + $countones(map);
    while (position < words.size() - 2) begin
      bit [31:0] frame = words[position];
      int bin_bx;
      lia_ref_cfg bin_cfg;
      position++;
      if (frame[31:28] != 4'hD) break;
      bin_bx  = l1a_bx - latency - pre_bins + int'(frame[20:16]);
      bin_cfg = cfg_of(bin_bx + 1);
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (!frame[s]) continue;
        for (int k = 0; k < 3; k++) begin
          bit [31:0] data = words[position];
          for (int b = 0; b < 32; b++) begin
            int channel = 96 * s + 32 * k + b;
            if (!data[b]) continue;
            masked_checked++;
            if (masked_at(bin_bx, bin_cfg, channel))
              fail($sformatf(
                   "event %0d bin BX %0d has a hit on masked channel %0d", index, bin_bx, channel));
          end
          position++;
        end
      end
    end
  endfunction

  // chamber IDs in effect at some cycle of the span in which H1 of event index is formed
  function automatic void span_ids(int index, output bit [11:0] ids[$]);
    ids.delete();
    for (int bx = id_first[index] / 8; bx <= id_last[index] / 8; bx++) begin
      bit [11:0] id = cfg_of(bx).cfg.chamber_id;
      if (ids.size() == 0 || ids[$] != id) ids.push_back(id);
    end
  endfunction

  function automatic int first_difference(bit [31:0] expected[$], bit [31:0] seen[$]);
    for (int i = 0; i < expected.size() || i < seen.size(); i++) begin
      if (i >= seen.size() || i >= expected.size() || seen[i] !== expected[i]) return i;
    end
    return -1;
  endfunction

  // Any chamber ID in effect within the span is accepted, with its own CRC. Outside the span the
  // ID is exact because the span then holds one ID.
  function automatic void compare_events();
    while (events_compared < dut_events.size() && events_compared < readout.events.size()) begin
      bit [31:0] expected[$];
      bit [31:0] seen[$] = dut_events[events_compared];
      bit [11:0] ids[$];
      int matched = -1;
      int difference = 0;
      if (readout.events[events_compared].size() == 0) break;
      readout.match_free_lcts(events_compared, seen);
      span_ids(events_compared, ids);
      for (int j = 0; j < ids.size() && matched < 0; j++) begin
        readout.set_chamber_id(events_compared, ids[j]);
        expected = readout.events[events_compared];
        if (first_difference(expected, seen) < 0) matched = j;
      end
      if (ids.size() > 1) id_span_events++;
      if (matched > 0) id_span_later++;
      if (matched < 0) begin
        // the report shows the seen ID where the span allows it, so that it names a later word
        int shown = 0;
        foreach (ids[j]) if (seen.size() > 1 && ids[j] == seen[1][23:12]) shown = j;
        readout.set_chamber_id(events_compared, ids[shown]);
        expected   = readout.events[events_compared];
        difference = first_difference(expected, seen);
        fail($sformatf(
             "event %0d word %0d: expected %08x, seen %08x (%0d chamber IDs in cycles %0d to %0d)",
             events_compared,
             difference,
             (difference < expected.size()) ? expected[difference] : 32'hx,
             (difference < seen.size()) ? seen[difference] : 32'hx,
             ids.size(),
             id_first[events_compared],
             id_last[events_compared]
             ));
      end else begin
        event_words_compared += seen.size();
      end
      events_compared++;
    end
  endfunction

  // an event received by the link sink, with the cycles in which its H0 and T1 first showed and its
  // last word was taken
  function automatic void event_received(bit [31:0] words[$], int at_cycle, int h0_cycle,
                                         int t1_cycle);
    dut_events.push_back(words);
    id_first.push_back(id_span_start);
    id_last.push_back(h0_cycle - 1);
    id_span_start = t1_cycle;
    readout.event_done(at_cycle);
    check_invariants();
  endfunction

  // invariants of each received event once the readout model has created it
  function automatic void check_invariants();
    while (invariants_checked < dut_events.size() && invariants_checked < readout.info.size()) begin
      check_event_invariants(invariants_checked, dut_events[invariants_checked]);
      invariants_checked++;
    end
  endfunction

  always @(posedge i_clk) begin
    automatic int t = i_cycle;
    automatic bit [MAX_CHANNELS-1:0] pins;
    if (!i_rst_n) begin
      reset_cycles_seen++;
      if (reset_cycles_seen > 1) begin
        if (i_lct !== '0) fail("o_lct not zero in reset");
        if (i_busy !== 1'b0) fail("o_busy high in reset");
        if (i_tdo_en !== 1'b0) fail("o_tdo_en high in reset");
        if (i_bx_strobe !== 1'b1) fail("o_bx_strobe low in reset");
      end
      if (reset_cycles_seen == 1) restart();
    end else begin
      automatic int bx = t / 8;
      automatic int phase = t % 8;
      reset_cycles_seen = 0;

      // configuration changes at the BX boundary
      if (phase == 0) begin
        if (scheduled.exists(bx)) begin
          automatic lia_ref_cfg old_cfg = snapshot();
          for (int i = 0; i < scheduled[bx].size(); i++) apply_write(bx, scheduled[bx][i]);
          scheduled.delete(bx);
          cfg_at[bx] = snapshot();
          cfg_changes.push_back(bx);
          if (undated_differ(old_cfg, cfg_at[bx])) begin
            change_t change;
            change.bx = bx;
            change.drift_before = int'(old_cfg.cfg.drift_delay);
            change.drift_after = int'(cfg.cfg.drift_delay);
            trigger_changes.push_back(change);
          end
          while (trigger_changes.size() > 0 && trigger_changes[0].bx < bx - 64)
          void'(trigger_changes.pop_front());
        end else if (bx == 0) begin
          cfg_at[0] = snapshot();
          cfg_changes.push_back(0);
        end
      end

      // models
      fast.step(t, i_bx0, i_bc_reset, i_l1a, i_resync, i_test_pulse);
      if (phase == 0 && bx >= 1) begin
        lia_ref_bx_t rec;
        if (!fast.get_bx(bx - 1, rec))
          fail($sformatf("fast model has no record of BX %0d", bx - 1));
        records[bx-1] = rec;
        trigger.set_bx(bx - 1, rec.bxn, rec.test_pulse);
        if (records.exists(bx - 2049)) records.delete(bx - 2049);
      end
      pins = '0;
      pins[NUM_CHANNELS-1:0] = i_wire;
      trigger.step(t, pins);
      if (phase == 7) begin
        while (readout_next <= bx - READOUT_LAG) begin
          step_readout(readout_next);
          readout_next++;
        end
      end

      // outputs
      if (i_bx_strobe !== (phase == 0))
        fail($sformatf("o_bx_strobe %b in phase %0d", i_bx_strobe, phase));
      if (phase == 0) begin
        lct_seen[bx] = i_lct;
        lct_waiting.push_back(bx);
      end else if (lct_seen.exists(bx) && i_lct !== lct_seen[bx]) begin
        fail($sformatf("o_lct changed in phase %0d of BX %0d", phase, bx));
      end
      compare_lcts(bx);
      compare_events();
      check_invariants();
    end
  end

  // all expected events seen and compared at the end of a test
  function automatic void drain_check();
    int model_events = 0;
    foreach (readout.events[i]) if (readout.events[i].size() > 0) model_events++;
    compare_events();
    check_invariants();
    if (invariants_checked != dut_events.size())
      fail($sformatf(
           "invariants checked on %0d of %0d events", invariants_checked, dut_events.size()));
    if (dut_events.size() != model_events)
      fail($sformatf("%0d events received, model expects %0d", dut_events.size(), model_events));
    if (dut_events.size() != fast.l1a_bx.size() - readout.count_lost)
      fail($sformatf("%0d events received for %0d L1As", dut_events.size(), fast.l1a_bx.size()));
  endfunction

endmodule
