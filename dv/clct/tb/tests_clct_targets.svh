// targets of the cathode pattern finder, short forms in the test list and long runs in the target list
localparam real CLCT_EFFICIENCY_TARGET = 0.99;
localparam real CLCT_EFFICIENCY_EXPECTED = 0.9967;
localparam real CLCT_NOISE_TARGET = 1.0e-4;

// 95% Wilson score interval of a binomial fraction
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

// 95% upper limit of a Poisson mean after observing count events
function automatic real poisson_upper(int count);
  real mean = 0.0;
  forever begin
    real term = $exp(-mean);
    real sum = term;
    for (int k = 1; k <= count; k++) begin
      term = term * mean / k;
      sum += term;
    end
    if (sum <= 0.05) return mean;
    mean += 0.01;
  end
endfunction

// every CLCT at d + 6 after its pre-trigger BX, with occupancy rising to two tracks per BX
task automatic test_clct_latency();
  int count = 2000;
  int measured = 0;
  int wrong = 0;
  int low = 1000;
  int high = -1000;
  void'($value$plusargs("TRACKS=%d", count));
  // hot detection off, so that the full occupancy reaches the pattern finder
  write_reg(ADDR_AUTOMASK_CTRL, 32'h0100_0400);
  for (int i = 0; i < count; i++) begin
    int per_mille = 100 + (1900 * i) / count;
    int tracks = per_mille / 1000 + ($urandom_range(999, 0) < per_mille % 1000);
    for (int n = 0; n < tracks; n++)
    track_at(current_bx() + 5, $urandom_range(NUM_HALF_STRIPS - 1, 0));
    wait_bx(1);
  end
  drain();
  // no BC reset runs here, so bxn(m) is m modulo the orbit
  foreach (sb.seen[out]) begin
    clct_word_t word = sb.seen[out];
    clct_t clcts[2] = '{word.clct0, word.clct1};
    foreach (clcts[i]) begin
      int latency;
      if (!clcts[i].valid) continue;
      measured++;
      latency = -1;
      for (int back = 0; back < 32 && latency < 0; back++)
      if (5'(bxn_of(out - back)) == clcts[i].bxn) latency = back;
      if (latency < low) low = latency;
      if (latency > high) high = latency;
      if (clcts[i].bxn != 5'(bxn_of(out - drift_delay() - CLCT_OUTPUT_DELAY))) wrong++;
    end
  end
  $display("FIGURE clct_latency_clcts %0d", measured);
  $display("FIGURE clct_latency_min_bx %0d", low);
  $display("FIGURE clct_latency_max_bx %0d", high);
  $display("FIGURE clct_latency_expected_bx %0d", drift_delay() + CLCT_OUTPUT_DELAY);
  check(measured > 0 && wrong == 0, $sformatf(
        "%0d of %0d CLCTs off the fixed latency", wrong, measured));
  finish_test(1);
endtask

// efficiency at the defaults with the chamber law of the target
task automatic test_clct_efficiency();
  int count = 1000;
  longint crossing[$];
  int key[$];
  int layers[$];
  int tally[7];
  int found_by_layers[7];
  int counted = 0;
  int found = 0;
  longint bx;
  real efficiency;
  real error;
  real low;
  real high;
  void'($value$plusargs("TRACKS=%d", count));
  foreach (tally[n]) begin
    tally[n] = 0;
    found_by_layers[n] = 0;
  end
  chamber.noise_per_million = 1000;
  chamber.missing_permille = 20;
  chamber.neighbour_percent = 10;
  chamber.late_percent = 5;
  chamber.noise_on = 1;
  bx = current_bx() + 20;
  for (int i = 0; i < count; i++) begin
    lia_clct_tb_chamber::track_t track;
    chamber.dead_layer = i % NUM_LAYERS;
    wait_until_bx(bx - 6);
    track = chamber.add_track(bx, $urandom_range(NUM_HALF_STRIPS - 1, 0));
    crossing.push_back(bx);
    key.push_back(track.key);
    layers.push_back(track.layers);
    bx += 10;
  end
  wait_until_bx(bx + 30);
  chamber.noise_on = 0;
  foreach (crossing[i]) begin
    bit hit = sb.near(crossing[i] + drift_delay() + CLCT_OUTPUT_DELAY, key[i], 1);
    tally[layers[i]]++;
    found_by_layers[layers[i]] += hit;
    if (layers[i] < 4) continue;
    counted++;
    found += hit;
  end
  efficiency = (counted > 0) ? real'(found) / counted : 0.0;
  error = (counted > 0) ? $sqrt(efficiency * (1.0 - efficiency) / counted) : 1.0;
  wilson(found, counted, low, high);
  for (int n = 4; n <= 6; n++)
    if (tally[n] > 0)
      $display(
          "FIGURE clct_efficiency_layers%0d %0.4f of %0d",
          n,
          real'(found_by_layers[n]) / tally[n],
          tally[n]
      );
  $display("FIGURE clct_efficiency_tracks %0d", counted);
  $display("FIGURE clct_efficiency %0.4f", efficiency);
  $display(
      "FIGURE clct_efficiency_interval %0.2f%% of %0d tracks, 95%% Wilson interval %0.2f%% to %0.2f%%",
      100.0 * efficiency, counted, 100.0 * low, 100.0 * high);
  $display("FIGURE clct_efficiency_expected %0.4f", CLCT_EFFICIENCY_EXPECTED);
  $display("FIGURE clct_efficiency_target %0.2f", CLCT_EFFICIENCY_TARGET);
  // the short run checks agreement with the expectation, the long run the target itself
  if ($test$plusargs("TARGET"))
    check(counted > 0 && efficiency >= CLCT_EFFICIENCY_TARGET, $sformatf(
          "efficiency %0d of %0d tracks below the target", found, counted));
  else
    check(counted > 0 && efficiency >= CLCT_EFFICIENCY_EXPECTED - 3.0 * error, $sformatf(
          "efficiency %0d of %0d tracks, more than three deviations below the expectation",
          found,
          counted
          ));
  drain();
  finish_test(1);
endtask

// noise alone at validation threshold 4
task automatic test_clct_noise_rate();
  int bx_count = 20_000;
  longint start;
  int clcts;
  real upper;
  void'($value$plusargs("BX=%d", bx_count));
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  start = current_bx() + 20;
  wait_until_bx(start + bx_count + drift_delay() + CLCT_OUTPUT_DELAY);
  chamber.noise_on = 0;
  clcts = sb.count(
      start + drift_delay() + CLCT_OUTPUT_DELAY,
      start + bx_count - 1 + drift_delay() + CLCT_OUTPUT_DELAY
  );
  upper = poisson_upper(clcts) / bx_count;
  $display("FIGURE clct_noise_bx %0d", bx_count);
  $display("FIGURE clct_noise_triads %0d", chamber.noise_hits);
  $display("FIGURE clct_noise_clcts %0d", clcts);
  $display("FIGURE clct_noise_clct_per_bx %0.3e", real'(clcts) / bx_count);
  $display("FIGURE clct_noise_clct_per_bx_upper95 %0.3e", upper);
  $display("FIGURE clct_noise_target %0.1e", CLCT_NOISE_TARGET);
  check(real'(clcts) / bx_count <= CLCT_NOISE_TARGET, $sformatf(
        "%0d CLCTs in %0d BX", clcts, bx_count));
  if ($test$plusargs("CONFIDENT"))
    check(upper <= CLCT_NOISE_TARGET, $sformatf("95%% upper limit %0.3e above the target", upper));
  drain();
  finish_test();
endtask

// tracks away from the first CFEB's faulty lines
task automatic far_traffic(int count, int track_percent);
  for (int i = 0; i < count; i++) begin
    if ($urandom_range(99, 0) < track_percent)
      track_at(current_bx() + 5, $urandom_range(NUM_HALF_STRIPS - 1, 40));
    wait_bx(1);
  end
endtask

// stuck and chattering lines masked within the window of their onset, and no CLCT from them after
task automatic test_clct_robustness();
  int lines = 12;
  int window = 256;
  int faulty[$];
  int worst = -1;
  int late = 0;
  int after = 0;
  int early = 0;
  longint onset;
  longint masked_by;
  bit [31:0] automask;
  bit [3:0] captured;
  bit [31:0] unused;
  void'($value$plusargs("LINES=%d", lines));
  void'($value$plusargs("WINDOW=%d", window));
  write_reg(ADDR_AUTOMASK_CTRL, {7'h0, 1'b1, 2'h0, 6'd20, 16'(window)});
  // stuck lines on layers 0 to 3 of one distrip make CLCTs until they are masked
  for (int layer = 0; layer < 4; layer++) faulty.push_back(layer * CFEB_DISTRIPS + 2);
  while (faulty.size() < lines) begin
    int c = $urandom_range(31, 0);
    if (!(c inside {faulty})) faulty.push_back(c);
  end
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  far_traffic(50, 20);
  @(posedge clk);
  onset = current_bx();
  foreach (faulty[i]) begin
    if (i < 4 || i % 2 == 0) front.stuck_high[faulty[i]] = 1'b1;
    else begin
      int periods[8] = '{5, 6, 7, 9, 10, 11, 12, 13};
      front.chatter_period[faulty[i]] = periods[$urandom_range(7, 0)];
      front.chattering[faulty[i]] = 1'b1;
    end
  end
  // the automatic mask word read with its capture at the end of the window
  u_jtag.scan_ir(TAP_IR_ADDRESS, captured);
  u_jtag.scan_dr(16, ADDR_AUTOMASK, unused);
  u_jtag.scan_ir(TAP_IR_READ, captured);
  fork
    far_traffic(window + 400, 20);
    begin
      wait_until_bx(onset + window - 4);
      u_jtag.scan_dr(32, '0, automask);
      masked_by = current_bx();
    end
  join
  foreach (faulty[i]) begin
    int layer = (faulty[i] / CFEB_DISTRIPS) % NUM_LAYERS;
    int half_strip = (faulty[i] % CFEB_DISTRIPS) * DISTRIP_HALF_STRIPS;
    int delay = -1;
    for (longint j = onset; j < onset + window + 40; j++)
    if (sb.model.hit_masked(layer, half_strip, j)) begin
      delay = int'(j - onset);
      break;
    end
    if (delay < 0) delay = window + 40;
    if (delay > worst) worst = delay;
    if (delay > window) late++;
    check(automask[faulty[i]] === 1'b1, $sformatf(
          "line %0d not in the automatic mask read by BX %0d, %0d BX after its onset",
          faulty[i],
          masked_by,
          masked_by - onset
          ));
  end
  // keys near the stuck distrip, in the window and after it
  foreach (sb.seen[out]) begin
    clct_word_t word = sb.seen[out];
    clct_t clcts[2] = '{word.clct0, word.clct1};
    foreach (clcts[i]) begin
      if (!clcts[i].valid || clcts[i].key > 3 * DISTRIP_HALF_STRIPS + 6) continue;
      if (out >= onset && out < onset + window) early++;
      if (out >= onset + window + drift_delay() + CLCT_OUTPUT_DELAY + 8) after++;
    end
  end
  chamber.noise_on = 0;
  front.stuck_high = '0;
  front.chattering = '0;
  drain();
  expect_reg(ADDR_AUTOMASK);
  expect_reg(ADDR_CNT_AUTOMASKED);
  $display("FIGURE clct_robustness_lines %0d", faulty.size());
  $display("FIGURE clct_robustness_window_bx %0d", window);
  $display("FIGURE clct_robustness_worst_mask_delay_bx %0d", worst);
  $display("FIGURE clct_robustness_late %0d", late);
  $display("FIGURE clct_robustness_clcts_before_mask %0d", early);
  $display("FIGURE clct_robustness_clcts_after_mask %0d", after);
  check(late == 0, $sformatf("%0d lines masked later than the window", late));
  check(after == 0, $sformatf("%0d CLCTs near the faulty lines after their masking", after));
  finish_test();
endtask
