// trigger tests at the top level

localparam int TRIG_DEFAULT_DRIFT = 3;
localparam int TRIG_DEFAULT_WINDOW = 1024;
localparam real TRIG_EFFICIENCY_EXPECTED = 0.991;
localparam real TRIG_EFFICIENCY_TARGET = 0.99;
localparam real TRIG_NOISE_TARGET = 1.0e-4;

// valid LCTs on the pins, by output BX
lct_t trig_seen[int][$];
int trig_directed = 0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && cycle >= 0 && cycle % 8 == 4) begin
    for (int i = 0; i < 2; i++) begin
      automatic lct_t entry = lct[16*i+:16];
      if (entry.valid) trig_seen[cycle/8].push_back(entry);
    end
  end
end

task automatic trig_wait_until(int bx);
  while (rst_n !== 1'b1 || cycle / 8 < bx) @(posedge clk);
endtask

// settings, also handed to the chamber model where it places crossings
task automatic trig_set_ctrl(int drift = TRIG_DEFAULT_DRIFT, int pref = 1, int ghost = 2,
                             int valid = 4, int pretrig = 2, int mode = 0);
  write_reg(u_sb.regs.ADDR_TRIG_CTRL,
            pretrig | (valid << 4) | (drift << 8) | (mode << 12) | (pref << 14) | (ghost << 16));
endtask

task automatic trig_set_input(int filter_width = 2, int stretch = 6, int lockout = 1,
                              bit mask_all = 0);
  write_reg(u_sb.regs.ADDR_INPUT_CTRL,
            filter_width | (stretch << 4) | (lockout << 8) | (32'(mask_all) << 12));
  chamber.filter_width = filter_width;
endtask

task automatic trig_set_inject(int mode, bit on_test_pulse, int key, bit [6:0] slices, int delay);
  write_reg(u_sb.regs.ADDR_INJECT_CTRL,
            mode | (32'(on_test_pulse) << 2) | (key << 4) | (32'(slices) << 8) | (delay << 16));
endtask

task automatic trig_write_channels(int base, bit [671:0] bits);
  for (int w = 0; w < 3 * NUM_SLICES; w++) write_reg(base + w, bits[32*w+:32]);
endtask

function automatic int trig_drift();
  return int'(u_sb.cfg.cfg.drift_delay);
endfunction

// one discriminator pulse accepted late samples after the first sample of bx
function automatic void trig_hit(int wire_group, int layer, int bx, int late = 0, int length = 10);
  int channel;
  if (wire_group < 0 || wire_group >= chamber.num_keys()) return;
  channel = chamber.channel_of(wire_group, layer);
  discriminator.add_pulse(channel, chamber.crossing_sample(bx, channel) + late, length);
endfunction

function automatic int trig_offset(bit sloped, int layer);
  if (!sloped) return 0;
  case (layer)
    0: return -2;
    1: return -1;
    4: return 1;
    5: return 2;
    default: return 0;
  endcase
endfunction

// track with fixed arrival; returns the number of its layers inside the chamber
function automatic int trig_track(int bx, int key, bit sloped, bit [5:0] layers = 6'h3F,
                                  int late = 0);
  int in_chamber = 0;
  for (int layer = 0; layer < 6; layer++) begin
    int wire_group = key + trig_offset(sloped, layer);
    if (!layers[layer] || wire_group < 0 || wire_group >= chamber.num_keys()) continue;
    trig_hit(wire_group, layer, bx, late);
    in_chamber++;
  end
  return in_chamber;
endfunction

function automatic int trig_quality(int layers);
  return (layers >= 4) ? layers - 3 : 0;
endfunction

// quality of the LCT at key in output BX bx, -1 when there is none
function automatic int trig_find(int bx, int key);
  if (!trig_seen.exists(bx)) return -1;
  foreach (trig_seen[bx][i]) begin
    if (int'(trig_seen[bx][i].key) == key) return int'(trig_seen[bx][i].quality);
  end
  return -1;
endfunction

function automatic bit trig_near(int bx, int key, int slack = 1);
  if (!trig_seen.exists(bx)) return 0;
  foreach (trig_seen[bx][i]) begin
    int k = int'(trig_seen[bx][i].key);
    if (k >= key - slack && k <= key + slack) return 1;
  end
  return 0;
endfunction

function automatic int trig_count(int from_bx, int to_bx);
  int total = 0;
  for (int bx = from_bx; bx <= to_bx; bx++) if (trig_seen.exists(bx)) total += trig_seen[bx].size();
  return total;
endfunction

function automatic void trig_expect(int bx, int key, int quality, string what);
  int seen = trig_find(bx, key);
  trig_directed++;
  check(seen == quality, $sformatf(
        "%s: LCT key %0d in BX %0d has quality %0d, expected %0d", what, key, bx, seen, quality));
endfunction

function automatic void trig_expect_count(int from_bx, int to_bx, int expected, string what);
  int seen = trig_count(from_bx, to_bx);
  trig_directed++;
  check(seen == expected, $sformatf(
        "%s: %0d valid LCTs in BX %0d..%0d, expected %0d", what, seen, from_bx, to_bx, expected));
endfunction

// random chamber tracks, spacing_low to spacing_high BX apart
task automatic trig_random_tracks(int count, int spacing_low, int spacing_high, bit noise = 1);
  int bx = current_bx() + 8;
  chamber.noise_on = noise;
  for (int i = 0; i < count; i++) begin
    trig_wait_until(bx - 6);
    void'(chamber.add_track(
        bx, $urandom_range(chamber.num_keys() - 1, 0), $urandom_range(3, 0) == 0
    ));
    bx += $urandom_range(spacing_high, spacing_low);
  end
  trig_wait_until(bx + 10);
  chamber.noise_on = 0;
endtask

task automatic trig_finish(bit need_lcts = 1);
  wait_bx(40);
  $display("FIGURE %s_valid_lcts %0d", test_name, trig_count(0, current_bx()));
  $display("FIGURE %s_directed_checks %0d", test_name, trig_directed);
  finish_test(need_lcts, 0);
endtask

// first and last wire groups, and tracks across every slice seam
task automatic test_trig_edges();
  int keys[$];
  int bx;
  int last = chamber.num_keys() - 1;
  keys = '{0, 1, last - 1, last};
  for (int s = 1; s < NUM_SLICES; s++) begin
    keys.push_back(16 * s - 1);
    keys.push_back(16 * s);
    keys.push_back(16 * s + 1);
  end
  wait_bx(4);
  bx = current_bx() + 10;
  foreach (keys[i]) begin
    for (int sloped = 0; sloped < 2; sloped++) begin
      int layers = trig_track(bx, keys[i], sloped[0]);
      int out = bx + trig_drift() + 4;
      trig_wait_until(out + 2);
      trig_expect(out, keys[i], trig_quality(layers), $sformatf(
                  "%s track", (sloped != 0) ? "sloped" : "straight"));
      trig_expect_count(out - 2, out + 2, 1, $sformatf("track at key %0d", keys[i]));
      bx = out + 8;
    end
  end
  trig_random_tracks(200, 4, 12);
  trig_finish();
endtask

// adjacent keys in the same and the next BX, expectations worked out from the ghost rule
typedef struct {
  int distance;
  int later;
  int keys[2];
  int delays[2];
} trig_ghost_case_t;

task automatic test_trig_ghosts();
  trig_ghost_case_t cases[6] = '{
      '{1, 0, '{1, -1}, '{0, 0}},
      '{2, 0, '{2, -1}, '{0, 0}},
      '{3, 0, '{3, 0}, '{0, 0}},
      '{1, 1, '{1, -1}, '{0, 0}},
      '{2, 1, '{0, -1}, '{0, 0}},
      '{3, 1, '{0, 3}, '{0, 1}}
  };
  int bx;
  wait_bx(4);
  bx = current_bx() + 10;
  for (int round = 0; round < 4; round++) begin
    foreach (cases[c]) begin
      int key = $urandom_range(chamber.num_keys() - 8, 3);
      int out = bx + trig_drift() + 4;
      int expected = 0;
      void'(trig_track(bx, key, 0));
      void'(trig_track(bx + cases[c].later, key + cases[c].distance, 0));
      trig_wait_until(out + 6);
      for (int i = 0; i < 2; i++) begin
        if (cases[c].keys[i] < 0) continue;
        expected++;
        trig_expect(
            out + cases[c].delays[i], key + cases[c].keys[i], 3, $sformatf(
            "ghost pair distance %0d, second %0d BX later", cases[c].distance, cases[c].later));
      end
      trig_expect_count(out - 2, out + 4, expected, $sformatf(
                        "ghost pair at key %0d distance %0d, second %0d BX later",
                        key,
                        cases[c].distance,
                        cases[c].later
                        ));
      bx = out + 10;
    end
  end
  // random sloped neighbours, compared with the model only
  bx = current_bx() + 10;
  chamber.noise_on = 1;
  for (int i = 0; i < 80; i++) begin
    int key = $urandom_range(chamber.num_keys() - 6, 2);
    trig_wait_until(bx - 6);
    void'(chamber.add_track(bx, key, i % 3 == 0, 1));
    void'(chamber.add_track(bx + i % 2, key + 1 + (i / 2) % 3, i % 3 == 1, 1));
    bx += 14;
  end
  trig_wait_until(bx + 10);
  chamber.noise_on = 0;
  trig_finish();
endtask

// drift delay: two early layers and four one BX later tell the validation BX apart
task automatic test_trig_drift(int drift);
  int bx;
  int out;
  int stretch = (drift > 6) ? 15 : 6;
  wait_bx(2);
  if (stretch != 6) trig_set_input(2, stretch, 1);
  trig_set_ctrl(drift);
  wait_bx(30);
  for (int round = 0; round < 8; round++) begin
    int key = $urandom_range(chamber.num_keys() - 1, 0);
    bx  = current_bx() + 10;
    out = bx + drift + 4;
    void'(trig_track(bx, key, 0, 6'b000011));
    void'(trig_track(bx, key, 0, 6'b111100, 8));
    trig_wait_until(out + 4);
    if (drift == 0) trig_expect_count(out - 2, out + 4, 0, "two layers at validation");
    else if (drift < stretch) trig_expect(out, key, 3, "early and late layers");
    else trig_expect(out, key, 1, "late layers only at validation");
    key = $urandom_range(chamber.num_keys() - 1, 0);
    bx  = current_bx() + 10;
    out = bx + drift + 4;
    void'(trig_track(bx, key, 1));
    trig_wait_until(out + 4);
    if (drift < stretch)
      trig_expect(out, key, trig_quality(trig_track_layers(key, 1)), "in-time track");
    else trig_expect_count(out - 2, out + 4, 0, "in-time track past its stretch");
  end
  trig_random_tracks(150, 3, 20);
  trig_finish();
endtask

function automatic int trig_track_layers(int key, bit sloped);
  int in_chamber = 0;
  for (int layer = 0; layer < 6; layer++) begin
    int wire_group = key + trig_offset(sloped, layer);
    if (wire_group >= 0 && wire_group < chamber.num_keys()) in_chamber++;
  end
  return in_chamber;
endfunction

// one-shot length: a hit is present for exactly stretch BX
task automatic test_trig_stretch(int stretch);
  int bx;
  int out;
  int drift = (stretch == 1) ? 0 : stretch - 1;
  wait_bx(2);
  trig_set_input(2, stretch, 1);
  trig_set_ctrl(drift);
  wait_bx(30);
  for (int round = 0; round < 8; round++) begin
    int key = $urandom_range(chamber.num_keys() - 1, 0);
    bx  = current_bx() + 10;
    out = bx + drift + 4;
    void'(trig_track(bx, key, 0));
    trig_wait_until(out + 4);
    trig_expect(out, key, 3, "track at the last BX of its stretch");
    trig_expect_count(out - 2, out + 4, 1, "track at the last BX of its stretch");
    key = $urandom_range(chamber.num_keys() - 1, 0);
    bx  = current_bx() + 10;
    out = bx + drift + 4;
    void'(trig_track(bx, key, 0, 6'b000111));
    void'(trig_track(bx, key, 0, 6'b111000, 8 * stretch));
    trig_wait_until(out + stretch + 6);
    trig_expect_count(out - 2, out + stretch + 6, 0, "layers split by the stretch");
  end
  trig_random_tracks(150, 3, 20);
  trig_finish();
endtask

// noise then a track edge on one channel, and chattering channels, at lockout 1 and 3
task automatic test_trig_lockout();
  int bx;
  int out;
  int key;
  wait_bx(4);
  for (int lockout = 1; lockout <= 3; lockout += 2) begin
    if (lockout != 1) trig_set_input(2, 6, lockout);
    wait_bx(30);

    // one noise pulse on layer 3 three BX ahead of the track
    for (int round = 0; round < 4; round++) begin
      key = $urandom_range(chamber.num_keys() - 1, 0);
      bx  = current_bx() + 12;
      out = bx + trig_drift() + 4;
      trig_hit(key, 3, bx - 3, 0, 8);
      void'(trig_track(bx, key, 0));
      trig_wait_until(out + 4);
      trig_expect(out, key, (lockout == 1) ? 3 : 2, $sformatf(
                  "noise then track, lockout %0d", lockout));
    end

    // layers 0 and 1 chatter for 15 BX, layers 2 to 5 arrive 10 BX after the onset
    for (int gap = 2; gap <= 10; gap += 8) begin
      bit retrigger = (gap + 1 >= 8 * lockout);
      key = (10 + 25 * (2 * (lockout / 2) + gap / 8)) % chamber.num_keys();
      bx  = current_bx() + 12;
      for (int layer = 0; layer < 2; layer++) begin
        int channel = chamber.channel_of(key, layer);
        for (
            int start = chamber.crossing_sample(bx, channel);
            start < 8 * (bx + 15);
            start += 6 + gap
        )
        discriminator.add_pulse(channel, start, 6);
      end
      void'(trig_track(bx + 10, key, 0, 6'b111100));
      out = bx + 10 + trig_drift() + 4;
      trig_wait_until(out + 4);
      if (retrigger) trig_expect_count(out - 2, out + 2, 0, "track beside a retriggering channel");
      else
        trig_expect(out, key, 1, $sformatf("chatter with %0d-sample gaps, lockout %0d", gap, lockout
                    ));
      wait_bx(20);
    end
  end
  trig_random_tracks(100, 3, 20);
  trig_finish();
endtask

// phase alignment and filter widths with bounced and short pulses
task automatic test_trig_phase();
  int widths[3] = '{1, 4, 8};
  bit [31:0] word;
  wait_bx(2);
  for (int w = 0; w < (6 * NUM_SLICES + 7) / 8; w++) begin
    word = '0;
    for (int j = 0; j < 8; j++) begin
      int group = 8 * w + j;
      if (group >= 6 * NUM_SLICES) continue;
      chamber.phase_delay[group] = $urandom_range(7, 0);
      word[3*j+:3] = 3'(chamber.phase_delay[group]);
    end
    write_reg(u_sb.regs.ADDR_PHASE_DELAY + w, word);
  end
  discriminator.bounce_percent = 50;
  foreach (widths[i]) begin
    int width = widths[i];
    trig_set_input(width, 6, 1);
    wait_bx(30);
    for (int round = 0; round < 4; round++) begin
      int key = $urandom_range(chamber.num_keys() - 1, 0);
      int bx = current_bx() + 12;
      int out = bx + trig_drift() + 4;

      // accepted in the last sample of bx, then in the first of the next BX
      void'(trig_track(bx, key, 0, 6'h3F, 7));
      trig_wait_until(out + 4);
      trig_expect(out, key, 3, $sformatf("edge in sample 7, width %0d", width));
      bx  = current_bx() + 12;
      out = bx + trig_drift() + 4;
      void'(trig_track(bx, key, 0, 6'h3F, 8));
      trig_wait_until(out + 5);
      trig_expect(out + 1, key, 3, $sformatf("edge in sample 8, width %0d", width));
      trig_expect_count(out - 2, out + 5, 1, "edge in sample 8");

      // pulses one sample shorter than the filter, then exactly as long, each bounced
      bx  = current_bx() + 12;
      out = bx + trig_drift() + 4;
      for (int layer = 0; layer < 6; layer++) begin
        int channel = chamber.channel_of(key, layer);
        int start = chamber.crossing_sample(bx, channel);
        if (width > 1) begin
          discriminator.add_pulse(channel, start - 40, width - 1);
          discriminator.add_pulse(channel, start - 40 + width, width - 1);
        end
        discriminator.add_pulse(channel, start, width);
        discriminator.add_pulse(channel, start + width + 1, width + 2);
      end
      trig_wait_until(out + 5);
      trig_expect(out, key, 3, $sformatf("bounced pulse of width %0d", width));
      trig_expect_count(out - 8, out + 5, 1, $sformatf("glitches and bounce, width %0d", width));
    end
    trig_random_tracks(80, 3, 16);
  end
  trig_finish();
endtask

// injector modes, fired by register and by test pulse
task automatic test_trig_inject();
  int last = chamber.num_keys() - 1;
  int bx;
  int out;
  bit [671:0] pattern = '0;
  wait_bx(4);

  // collision tracks in every slice on a test pulse
  trig_set_inject(1, 1, 5, 7'h7F, 0);
  bx = current_bx() + 4;
  strobe_at(STROBE_TEST_PULSE, bx);
  out = bx + 1 + trig_drift() + 4;
  trig_wait_until(out + 4);
  trig_expect(out, last - 10, 3, "collision injection, top slice");
  trig_expect(out, last - 26, 3, "collision injection, next slice");
  trig_expect_count(out - 8, out + 4, 2, "collision injection");

  // accelerator tracks in the first and last slice, preferred, after a delay
  trig_set_ctrl(TRIG_DEFAULT_DRIFT, 2);
  trig_set_inject(2, 1, 15, 7'h01 | 7'(1 << (NUM_SLICES - 1)), 7);
  bx = current_bx() + 4;
  strobe_at(STROBE_TEST_PULSE, bx);
  out = bx + 8 + trig_drift() + 4;
  trig_wait_until(out + 4);
  trig_expect(out, 16 * (NUM_SLICES - 1) + 15, 3, "accelerator injection, last slice");
  trig_expect(out, 15, 3, "accelerator injection, first slice");
  check(trig_seen.exists(out) && trig_seen[out][0].accel, "accelerator injection without the flag");
  trig_expect_count(out - 12, out + 4, 2, "accelerator injection");
  trig_set_ctrl();

  // a second test pulse replaces a waiting fire
  trig_set_inject(1, 1, 9, 7'h01, 20);
  bx = current_bx() + 4;
  strobe_at(STROBE_TEST_PULSE, bx);
  strobe_at(STROBE_TEST_PULSE, bx + 5);
  out = bx + 5 + 21 + trig_drift() + 4;
  trig_wait_until(out + 4);
  trig_expect(out, 9, 3, "replacing test pulse");
  trig_expect_count(out - 30, out + 4, 1, "two test pulses inside the delay");

  // register fire, track cut by the chamber end
  trig_set_inject(1, 0, 15, 7'(1 << (NUM_SLICES - 1)), 0);
  bx = current_bx();
  u_jtag.reg_write(u_sb.regs.ADDR_COMMAND, 32'h1);
  wait_bx(30);
  trig_expect_count(bx, current_bx(), 1, "register fire");
  check(trig_find_any(bx, current_bx(), last) == 1, "register fire at the last key");
  strobe_at(STROBE_TEST_PULSE, current_bx() + 4);
  wait_bx(30);
  trig_expect_count(current_bx() - 30, current_bx(), 0, "test pulse with inject_on_test_pulse low");

  // register fire with a delay, pattern mode
  for (int layer = 0; layer < 6; layer++)
    if (layer != 1 && layer != 4) pattern[chamber.channel_of(40%chamber.num_keys(), layer)] = 1;
  pattern[chamber.channel_of(3, 5)] = 1;
  trig_write_channels(u_sb.regs.ADDR_INJECT_PATTERN, pattern);
  trig_set_inject(3, 0, 0, 0, 30);
  bx = current_bx();
  u_jtag.reg_write(u_sb.regs.ADDR_COMMAND, 32'h1);
  wait_bx(60);
  trig_expect_count(bx, current_bx(), 1, "pattern injection");
  check(trig_find_any(bx, current_bx(), 40 % chamber.num_keys()) == 1, "pattern injection key");
  check(trig_first_bx(bx, current_bx()) >= bx + 31 + trig_drift() + 4,
        "pattern injection before its delay");

  // mode off: a test pulse fires nothing
  trig_set_inject(0, 1, 5, 7'h7F, 0);
  strobe_at(STROBE_TEST_PULSE, current_bx() + 4);
  wait_bx(30);
  trig_expect_count(current_bx() - 30, current_bx(), 0, "injector off");
  trig_finish();
endtask

// collision tracks cut by the chamber ends, read out so that every injected channel is compared
task automatic test_trig_inject_edges();
  int keys[4] = '{0, 1, 14, 15};
  int bx;
  wait_bx(4);
  foreach (keys[i]) begin
    trig_set_inject(1, 1, keys[i], 7'h7F, 0);
    bx = current_bx() + 4;
    strobe_at(STROBE_TEST_PULSE, bx);
    // latency 120 and two pre-bins put the injected BX in the first bin of the window
    l1a_at(bx + 1 + 122);
    trig_wait_until(bx + 1 + 122 + 12);
  end
  trig_set_inject(0, 0, 5, 7'h7F, 0);
  drain();
  finish_test(1, 1);
endtask

function automatic int trig_find_any(int from_bx, int to_bx, int key);
  for (int bx = from_bx; bx <= to_bx; bx++) if (trig_find(bx, key) >= 0) return trig_find(bx, key);
  return -1;
endfunction

function automatic int trig_first_bx(int from_bx, int to_bx);
  for (int bx = from_bx; bx <= to_bx; bx++) if (trig_seen.exists(bx)) return bx;
  return -1;
endfunction

// hot mask, mask-all, automatic mask and injected hits on masked channels
task automatic test_trig_mask();
  bit [671:0] mask = '0;
  bit [671:0] pattern = '0;
  bit [671:0] automask;
  int keys[4];
  int bx;
  int out;
  wait_bx(4);

  // one key in each quarter of the chamber, so that no two share a masked channel at two slices
  foreach (keys[i]) keys[i] = i * chamber.num_keys() / 4 + chamber.num_keys() / 8 + $urandom_range(2, 0);

  // two masked layers at keys 0 and 2, three at keys 1 and 3
  foreach (keys[i]) begin
    for (int layer = 0; layer < ((i % 2 == 1) ? 3 : 2); layer++) begin
      mask[chamber.channel_of(keys[i]%chamber.num_keys(), 2*layer+1)] = 1;
    end
  end
  trig_write_channels(u_sb.regs.ADDR_HOT_MASK, mask);
  foreach (keys[i]) begin
    int key = keys[i] % chamber.num_keys();
    bx  = current_bx() + 10;
    out = bx + trig_drift() + 4;
    void'(trig_track(bx, key, 0));
    trig_wait_until(out + 4);
    if (i % 2 == 1) trig_expect_count(out - 2, out + 4, 0, "track with three masked layers");
    else trig_expect(out, key, 1, "track with two masked layers");
    if (i < 2) l1a_at(bx + int'(u_sb.cfg.cfg.l1a_latency), 3);
  end

  // injected pattern on the same channels
  foreach (keys[i]) begin
    int key = keys[i] % chamber.num_keys();
    for (int layer = 0; layer < 6; layer++) pattern[chamber.channel_of(key, layer)] = 1;
  end
  trig_write_channels(u_sb.regs.ADDR_INJECT_PATTERN, pattern);
  trig_set_inject(3, 1, 0, 0, 0);
  bx = current_bx() + 4;
  strobe_at(STROBE_TEST_PULSE, bx);
  out = bx + 1 + trig_drift() + 4;
  trig_wait_until(out + 4);
  trig_expect(out, keys[2] % chamber.num_keys(), 1, "injection on masked channels");
  trig_expect(out, keys[0] % chamber.num_keys(), 1, "injection on masked channels");
  trig_expect_count(out - 4, out + 4, 2, "injection on masked channels");

  // mask-all: neither tracks nor injection
  trig_set_input(2, 6, 1, 1);
  bx = current_bx() + 4;
  strobe_at(STROBE_TEST_PULSE, bx);
  chamber.noise_on = 1;
  for (int i = 0; i < 20; i++) begin
    void'(trig_track(current_bx() + 10, $urandom_range(chamber.num_keys() - 1, 0), i % 2 == 1));
    wait_bx(6);
  end
  chamber.noise_on = 0;
  wait_bx(20);
  trig_expect_count(bx, current_bx(), 0, "mask-all");
  trig_set_input();
  trig_write_channels(u_sb.regs.ADDR_HOT_MASK, '0);
  trig_set_inject(0, 0, 5, 7'h7F, 0);

  // automatic mask: a stuck and a hot channel lose their layer
  begin
    int stuck_key = 50 % chamber.num_keys();
    int hot_key = 70 % chamber.num_keys();
    int stuck = chamber.channel_of(stuck_key, 2);
    int hot = chamber.channel_of(hot_key, 4);
    chamber.add_bad(stuck, lia_tb_chamber::BAD_STUCK, current_bx() + 5);
    chamber.add_bad(hot, lia_tb_chamber::BAD_HOT, current_bx() + 5);
    wait_bx(TRIG_DEFAULT_WINDOW + 20);
    automask = u_sb.trigger.automask_state();
    check(automask[stuck] && automask[hot], "model has not masked the stuck and hot channels");
    foreach (keys[i]) begin
      int key = (i % 2 == 1) ? hot_key : stuck_key;
      bx  = current_bx() + 10;
      out = bx + trig_drift() + 4;
      void'(trig_track(bx, key, 0));
      trig_wait_until(out + 4);
      trig_expect(out, key, 2, "track over an automatically masked channel");
      if (i == 0) l1a_at(bx + int'(u_sb.cfg.cfg.l1a_latency), 5);
    end
    automask = u_sb.trigger.automask_state();
    expect_reg(u_sb.regs.ADDR_AUTOMASK + stuck / 32, automask[32*(stuck/32)+:32]);
    expect_reg(u_sb.regs.ADDR_AUTOMASK + hot / 32, automask[32*(hot/32)+:32]);
  end
  drain(200);
  trig_finish();
endtask

// a late key-layer hit lifts the accelerator count to the threshold two BX after the collision
// count: one LCT, not a second one two BX later
task automatic test_trig_dr1();
  int bx;
  int out;
  wait_bx(4);
  for (int round = 0; round < 16; round++) begin
    int key = $urandom_range(chamber.num_keys() - 3, 2);
    bx  = current_bx() + 10;
    out = bx + trig_drift() + 4;
    void'(trig_track(bx, key, 1, 6'b110111));
    void'(trig_track(bx, key, 1, 6'b001000, 16));
    trig_wait_until(out + 8);
    trig_expect(out, key, 3, "late key-layer track");
    trig_expect_count(out - 2, out + 8, 1, "late key-layer track");
  end

  // random tracks without noise: no second LCT at the same key within the stretch. Noise is left
  // out because a noise pre-trigger a few BX ahead of a track lawfully gives a second LCT.
  trig_random_tracks(300, 8, 16, 0);
  trig_check_duplicates(current_bx() - 300 * 16, current_bx());
  trig_finish();
endtask

function automatic void trig_check_duplicates(int from_bx, int to_bx);
  int last_at[int];
  int duplicates = 0;
  for (int bx = from_bx; bx <= to_bx; bx++) begin
    if (!trig_seen.exists(bx)) continue;
    foreach (trig_seen[bx][i]) begin
      int key = int'(trig_seen[bx][i].key);
      if (last_at.exists(key) && bx - last_at[key] <= int'(u_sb.cfg.cfg.stretch)) begin
        duplicates++;
        $display("repeated LCT at key %0d in BX %0d and %0d", key, last_at[key], bx);
      end
      last_at[key] = bx;
    end
  end
  $display("FIGURE %s_duplicate_lcts %0d", test_name, duplicates);
  check(duplicates == 0, $sformatf("%0d LCTs repeat a key within the stretch", duplicates));
endfunction

// latency of every LCT, read from its BXN, at rising occupancy
int trig_latency_measured = 0;
int trig_latency_low = 1000;
int trig_latency_high = -1;
int trig_latency_wrong = 0;

// pre-trigger BX of each LCT output in bx, found from the BXN the fast control model recorded
function automatic void trig_measure_latency(int bx);
  if (!trig_seen.exists(bx)) return;
  foreach (trig_seen[bx][i]) begin
    int latency = -1;
    for (int back = 0; back < 32 && latency < 0; back++) begin
      if (u_sb.records.exists(bx - back) && 5'(u_sb.records[bx-back].bxn) == trig_seen[bx][i].bxn)
        latency = back;
    end
    trig_latency_measured++;
    if (latency < trig_latency_low) trig_latency_low = latency;
    if (latency > trig_latency_high) trig_latency_high = latency;
    if (latency != trig_drift() + 4) trig_latency_wrong++;
  end
endfunction

task automatic test_trig_latency();
  int count = 2000;
  int percent[3] = '{10, 50, 100};
  int next;
  void'($value$plusargs("TRACKS=%d", count));
  wait_bx(2);
  next = current_bx() + 8;
  chamber.noise_on = 1;
  foreach (percent[p]) begin
    for (int i = 0; i < count / 3; i++) begin
      int bx = current_bx() + 8;
      if ($urandom_range(99, 0) < percent[p])
        void'(chamber.add_track(
            bx, $urandom_range(chamber.num_keys() - 1, 0), $urandom_range(3, 0) == 0
        ));
      if (percent[p] == 100 && $urandom_range(1, 0) == 1)
        void'(chamber.add_track(bx, $urandom_range(chamber.num_keys() - 1, 0)));
      wait_bx(1);
      while (next < current_bx() - 2) trig_measure_latency(next++);
    end
  end
  chamber.noise_on = 0;
  wait_bx(40);
  while (next < current_bx() - 2) trig_measure_latency(next++);
  $display("FIGURE trig_latency_lcts %0d", trig_latency_measured);
  $display("FIGURE trig_latency_min_bx %0d", trig_latency_low);
  $display("FIGURE trig_latency_max_bx %0d", trig_latency_high);
  $display("FIGURE trig_latency_expected_bx %0d", trig_drift() + 4);
  check(trig_latency_measured > 0 && trig_latency_wrong == 0, $sformatf(
        "%0d of %0d LCTs off the fixed latency", trig_latency_wrong, trig_latency_measured));
  trig_finish();
endtask

// 95% Wilson score interval of a binomial fraction
function automatic void trig_wilson(int found, int total, output real low, output real high);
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

// efficiency at the defaults with noise and one dead layer
task automatic test_trig_efficiency();
  int count = 1000;
  int crossing[$];
  int key[$];
  int layers[$];
  int tally[7];
  int found_by_layers[7];
  int counted = 0;
  int found = 0;
  int bx;
  real efficiency;
  real error;
  real low;
  real high;
  void'($value$plusargs("TRACKS=%d", count));
  foreach (tally[n]) begin
    tally[n] = 0;
    found_by_layers[n] = 0;
  end
  wait_bx(2);
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  bx = current_bx() + 20;
  for (int i = 0; i < count; i++) begin
    lia_tb_chamber::track_t track;
    chamber.dead_layer = i % 6;
    trig_wait_until(bx - 6);
    track = chamber.add_track(bx, $urandom_range(chamber.num_keys() - 1, 0));
    crossing.push_back(bx);
    key.push_back(track.key);
    layers.push_back(track.layers);
    bx += 12;
  end
  trig_wait_until(bx + 30);
  chamber.noise_on = 0;
  foreach (crossing[i]) begin
    bit hit = trig_near(crossing[i] + TRIG_DEFAULT_DRIFT + 4, key[i]);
    tally[layers[i]]++;
    found_by_layers[layers[i]] += hit;
    if (layers[i] < 4) continue;
    counted++;
    found += hit;
  end
  efficiency = (counted > 0) ? real'(found) / counted : 0.0;
  error = (counted > 0) ? $sqrt(efficiency * (1.0 - efficiency) / counted) : 1.0;
  trig_wilson(found, counted, low, high);
  for (int n = 4; n <= 6; n++)
    if (tally[n] > 0)
      $display(
          "FIGURE trig_efficiency_layers%0d %0.4f of %0d",
          n,
          real'(found_by_layers[n]) / tally[n],
          tally[n]
      );
  $display("FIGURE trig_efficiency_tracks %0d", counted);
  $display("FIGURE trig_efficiency %0.4f +- %0.4f", efficiency, error);
  $display(
      "FIGURE trig_efficiency_interval %0.2f%% of %0d tracks, 95%% Wilson interval %0.2f%% to %0.2f%%",
      100.0 * efficiency, counted, 100.0 * low, 100.0 * high);
  $display("FIGURE trig_efficiency_expected %0.3f", TRIG_EFFICIENCY_EXPECTED);
  $display("FIGURE trig_efficiency_target %0.2f", TRIG_EFFICIENCY_TARGET);
  // the short run checks agreement with the expectation, the long run the target itself
  if ($test$plusargs("TARGET"))
    check(counted > 0 && efficiency >= TRIG_EFFICIENCY_TARGET, $sformatf(
          "efficiency %0d of %0d tracks below the target", found, counted));
  else
    check(counted > 0 && efficiency >= TRIG_EFFICIENCY_EXPECTED - 3.0 * error, $sformatf(
          "efficiency %0d of %0d tracks, more than three deviations below the expectation",
          found,
          counted
          ));
  trig_finish();
endtask

// 95% upper limit of a Poisson mean after observing count events
function automatic real trig_poisson_upper(int count);
  real mean = 0.0;
  real step = 0.01;
  forever begin
    real term = $exp(-mean);
    real sum = term;
    for (int k = 1; k <= count; k++) begin
      term = term * mean / k;
      sum += term;
    end
    if (sum <= 0.05) return mean;
    mean += step;
  end
endfunction

// noise alone at validation threshold 4
task automatic test_trig_noise_rate();
  int  bx_count = 30_000;
  int  start;
  int  lcts;
  real upper;
  void'($value$plusargs("BX=%d", bx_count));
  wait_bx(2);
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  start = current_bx() + 10;
  trig_wait_until(start + bx_count);
  chamber.noise_on = 0;
  lcts = trig_count(start, start + bx_count - 1);
  upper = trig_poisson_upper(lcts) / bx_count;
  $display("FIGURE trig_noise_bx %0d", bx_count);
  $display("FIGURE trig_noise_lcts %0d", lcts);
  $display("FIGURE trig_noise_lct_per_bx %0.3e", real'(lcts) / bx_count);
  $display("FIGURE trig_noise_lct_per_bx_upper95 %0.3e", upper);
  $display("FIGURE trig_noise_target %0.1e", TRIG_NOISE_TARGET);
  check(real'(lcts) / bx_count <= TRIG_NOISE_TARGET, $sformatf("%0d LCTs in %0d BX", lcts, bx_count
        ));
  if ($test$plusargs("CONFIDENT"))
    check(upper <= TRIG_NOISE_TARGET, $sformatf(
          "95%% upper limit %0.3e above the target after %0d BX", upper, bx_count));
  trig_finish(0);
endtask

// hot, stuck and chattering channels from random phases of the window: masked within the
// window, and a probe track then gets no layer from them
task automatic test_trig_robustness();
  int count = 6;
  int window = int'(u_sb.cfg.cfg.automask_window);
  int worst = 0;
  int late = 0;
  int probes = 0;
  int keys[$];
  bit [671:0] automask;
  void'($value$plusargs("CHANNELS=%d", count));
  for (int k = 2; k < chamber.num_keys() - 2; k += 6) keys.push_back(k);
  keys.shuffle();
  wait_bx(4);
  for (int i = 0; i < count; i++) begin
    int key = keys[i%keys.size()];
    int layer = ((i / keys.size()) % 2 == 1) ? 4 : 1;
    int channel = chamber.channel_of(key, layer);
    lia_tb_chamber::bad_kind_e kind = lia_tb_chamber::bad_kind_e'(i % 3);
    int onset = current_bx() + 10 + $urandom_range(window - 1, 0);
    int masked_at = -1;
    bit [5:0] probe = (layer == 1) ? 6'b001101 : 6'b101100;
    chamber.add_bad(channel, kind, onset);

    // before the mask a hot channel adds its layer to a three-layer probe
    if (kind == lia_tb_chamber::BAD_HOT) begin
      int bx = onset + 8;
      trig_wait_until(bx - 4);
      void'(trig_track(bx, key, 0, probe));
      trig_wait_until(bx + trig_drift() + 6);
      check(trig_near(bx + trig_drift() + 4, key, 0),
            "probe beside an unmasked hot channel unseen");
    end
    while (current_bx() <= onset + window) begin
      automask = u_sb.trigger.automask_state();
      if (masked_at < 0 && automask[channel]) masked_at = current_bx();
      wait_bx(1);
    end
    if (masked_at < 0) late++;
    else if (masked_at - onset > worst) worst = masked_at - onset;
    check(masked_at >= 0, $sformatf(
          "channel %0d (%s) not masked %0d BX after its onset", channel, kind.name(), window));

    // three other layers at the channel's key: no LCT once it is masked
    for (int p = 0; p < 3; p++) begin
      int bx = current_bx() + 6;
      void'(trig_track(bx, key, 0, probe));
      trig_wait_until(bx + trig_drift() + 6);
      check(!trig_near(bx + trig_drift() + 4, key, 1), $sformatf(
            "LCT at key %0d from masked %s channel %0d", key, kind.name(), channel));
      probes++;
    end
  end
  wait_bx(20);
  automask = u_sb.trigger.automask_state();
  for (int w = 0; w < 3 * NUM_SLICES; w++)
    expect_reg(u_sb.regs.ADDR_AUTOMASK + w, automask[32*w+:32]);
  expect_counter(u_sb.regs.ADDR_CNT_AUTOMASKED);
  $display("FIGURE trig_robustness_channels %0d", count);
  $display("FIGURE trig_robustness_window_bx %0d", window);
  $display("FIGURE trig_robustness_worst_mask_delay_bx %0d", worst);
  $display("FIGURE trig_robustness_unmasked %0d", late);
  $display("FIGURE trig_robustness_probes %0d", probes);
  trig_finish(0);
endtask

// dispatch, handled = 0 when the name is not a trigger test
task automatic trig_run(string name, output bit handled);
  handled = 1;
  // Each test runs in a process of its own. Verilator copies a called task into its caller, and
  // one process holding every test made a single C++ function too large to compile.
  case (name)
    "trig_edges":
    fork
      test_trig_edges();
    join
    "trig_ghosts":
    fork
      test_trig_ghosts();
    join
    "trig_drift0":
    fork
      test_trig_drift(0);
    join
    "trig_drift3":
    fork
      test_trig_drift(3);
    join
    "trig_drift15":
    fork
      test_trig_drift(15);
    join
    "trig_stretch1":
    fork
      test_trig_stretch(1);
    join
    "trig_stretch15":
    fork
      test_trig_stretch(15);
    join
    "trig_lockout":
    fork
      test_trig_lockout();
    join
    "trig_phase":
    fork
      test_trig_phase();
    join
    "trig_inject":
    fork
      test_trig_inject();
    join
    "trig_inject_edges":
    fork
      test_trig_inject_edges();
    join
    "trig_mask":
    fork
      test_trig_mask();
    join
    "trig_dr1":
    fork
      test_trig_dr1();
    join
    "trig_latency":
    fork
      test_trig_latency();
    join
    "trig_efficiency":
    fork
      test_trig_efficiency();
    join
    "trig_noise_rate":
    fork
      test_trig_noise_rate();
    join
    "trig_robustness":
    fork
      test_trig_robustness();
    join
    default: handled = 0;
  endcase
endtask
