// cover points of the cathode test plan

// Conditions are taken from the pins, the front end and the model at the falling clock edge of the
// first cycle of each BX, and the cover properties sample them at the next rising edge.
localparam int COVER_WINDOW_BX = 64;
localparam int COVER_HALF_STRIPS = CFEB_HALF_STRIPS * MAX_CFEBS;

bit cover_first_key;
bit cover_last_key;
bit cover_mask_cleared_in_triad;
bit cover_mask_set_in_triad;
bit cover_resync_reset;
bit cover_resync_delay;
bit cover_resync_phase;
bit cover_resync_enable;
bit cover_drift_raised;
bit cover_drift_lowered;
bit cover_ghost_same_bx;
bit cover_ghost_next_bx;

// values sampled by the covergroups
int cover_pattern;
int cover_phase;
int cover_delay;
int cover_seam;

covergroup cg_clct_pattern;
  pattern: coverpoint cover_pattern {bins pattern[] = {[0 : NUM_PATTERNS - 1]};}
endgroup

covergroup cg_cfeb_phase;
  phase: coverpoint cover_phase {bins phase[] = {[0 : PHASES - 1]};}
endgroup

covergroup cg_cfeb_delay;
  delay: coverpoint cover_delay {bins delay[] = {[0 : 7]};}
endgroup

covergroup cg_cfeb_seam;
  seam: coverpoint cover_seam {bins seam[] = {[1 : NUM_CFEBS - 1]};}
endgroup

cg_clct_pattern cover_pattern_group = new;
cg_cfeb_phase cover_phase_group = new;
cg_cfeb_delay cover_delay_group = new;
cg_cfeb_seam cover_seam_group = new;

// mask changes waiting until the model has the masks on both sides of them
typedef struct {
  longint bx;
  bit [MAX_LINES-1:0] lines;
} cover_mask_change_t;

cover_mask_change_t cover_mask_changes[$];
bit [MAX_LINES-1:0] cover_mask_before;
lia_clct_pkg::cfeb_cfg_t cover_cfeb_before[MAX_CFEBS];
int cover_drift_before;

// BX of the latest cause of a hold, -1 when there is none to follow
longint cover_reset_bx;
longint cover_delay_bx[MAX_CFEBS];
longint cover_phase_bx[MAX_CFEBS];
longint cover_enable_bx[MAX_CFEBS];
bit cover_started;
bit cover_in_reset;

function automatic void cover_restart();
  lia_clct_ref_pkg::lia_clct_ref_settings_t settings = sb.model.settings;
  cover_mask_changes.delete();
  cover_mask_before = cover_mask_now();
  foreach (cover_cfeb_before[f]) begin
    cover_cfeb_before[f] = settings.cfeb[f];
    cover_delay_bx[f] = -1;
    cover_phase_bx[f] = -1;
    cover_enable_bx[f] = -1;
  end
  cover_drift_before = int'(settings.cfg.drift_delay);
endfunction

// hot mask, disabled CFEBs and automatic mask as the model holds them now
function automatic bit [MAX_LINES-1:0] cover_mask_now();
  lia_clct_ref_pkg::lia_clct_ref_settings_t settings = sb.model.settings;
  bit [MAX_LINES-1:0] mask = settings.hot_mask | sb.model.automask_bits();
  for (int f = 0; f < NUM_CFEBS; f++)
  if (!settings.cfeb[f].enable) mask[CFEB_LINES*f+:CFEB_LINES] = '1;
  for (int c = NUM_LINES; c < MAX_LINES; c++) mask[c] = 1'b0;
  return mask;
endfunction

// A triad takes its mask from the BX of its start bit. The start bits sent on a changed line near
// the change are compared with the model's mask two BX later, once the model holds both masks.
function automatic void cover_masks(longint m);
  bit [MAX_LINES-1:0] mask = cover_mask_now();
  if (mask != cover_mask_before) cover_mask_changes.push_back('{m, mask ^ cover_mask_before});
  cover_mask_before = mask;
  while (cover_mask_changes.size() > 0 && cover_mask_changes[0].bx <= m - 20) begin
    cover_mask_change_t change = cover_mask_changes.pop_front();
    for (int c = 0; c < NUM_LINES; c++) begin
      int cfeb = c / CFEB_LINES;
      int layer = (c / CFEB_DISTRIPS) % NUM_LAYERS;
      int first = CFEB_HALF_STRIPS * cfeb + DISTRIP_HALF_STRIPS * (c % CFEB_DISTRIPS);
      if (!change.lines[c]) continue;
      for (int h = first; h < first + DISTRIP_HALF_STRIPS; h++) begin
        int key = lia_clct_tb_frontend::start_key(layer, h);
        longint starts[$];
        if (!front.starts.exists(key)) continue;
        starts = front.starts[key];
        foreach (starts[i]) begin
          longint start = starts[i];
          bit at_start;
          bit at_end;
          if (start < 0 || start < change.bx - 10 || start > change.bx + 4) continue;
          at_start = sb.model.hit_masked(layer, h, start);
          at_end = sb.model.hit_masked(layer, h, start + 2);
          if (at_start && !at_end) cover_mask_cleared_in_triad = 1;
          if (!at_start && at_end) cover_mask_set_in_triad = 1;
        end
      end
    end
  end
endfunction

// changes of the CFEB timing and the drift delay that the model applies from BX m
function automatic void cover_settings(longint m);
  lia_clct_ref_pkg::lia_clct_ref_settings_t settings = sb.model.settings;
  int drift = int'(settings.cfg.drift_delay);
  for (int f = 0; f < NUM_CFEBS; f++) begin
    if (settings.cfeb[f].bx_delay != cover_cfeb_before[f].bx_delay) cover_delay_bx[f] = m;
    if (settings.cfeb[f].sample_phase != cover_cfeb_before[f].sample_phase) cover_phase_bx[f] = m;
    if (settings.cfeb[f].enable != cover_cfeb_before[f].enable) cover_enable_bx[f] = m;
    cover_cfeb_before[f] = settings.cfeb[f];
  end

  // a pre-trigger that the model has found and not yet validated under the old delay
  if (drift != cover_drift_before) begin
    bit in_flight = 0;
    for (longint j = m - 4 - longint'(cover_drift_before); j <= m - 4; j++)
    if (j >= 0 && sb.model.pretriggers(j) != '0) in_flight = 1;
    cover_drift_raised  = in_flight && drift > cover_drift_before;
    cover_drift_lowered = in_flight && drift < cover_drift_before;
  end
  cover_drift_before = drift;
endfunction

// two keys within the ghost distance pre-trigger in aligned BX n, or in n and n + 1
function automatic void cover_ghosts(longint n);
  bit [COVER_HALF_STRIPS-1:0] keys;
  bit [COVER_HALF_STRIPS-1:0] next_keys;
  int distance = int'(sb.model.settings.cfg.ghost_distance);
  if (n < 0) return;
  keys = sb.model.pretriggers(n);
  next_keys = sb.model.pretriggers(n + 1);
  for (int d = 0; d <= distance; d++) begin
    if (d > 0 && (keys & (keys >> d)) != '0) cover_ghost_same_bx = 1;
    if ((keys & (next_keys >> d)) != '0 || (next_keys & (keys >> d)) != '0)
      cover_ghost_next_bx = 1;
  end
endfunction

function automatic bit cover_recent(longint cause, longint m);
  return cause >= 0 && m > cause && m - cause <= longint'(COVER_WINDOW_BX);
endfunction

// CLCTs on o_clct during BX m
function automatic void cover_clcts(longint m);
  lia_clct_pkg::clct_word_t word = clct;
  lia_clct_pkg::clct_t found[2];
  found[0] = word.clct0;
  found[1] = word.clct1;
  foreach (found[i]) begin
    int key = int'(found[i].key);
    int cfeb = key / CFEB_HALF_STRIPS;
    int offset = key % CFEB_HALF_STRIPS;
    lia_clct_pkg::cfeb_cfg_t timing;
    if (found[i].valid !== 1'b1 || cfeb >= NUM_CFEBS) continue;
    timing = sb.model.settings.cfeb[cfeb];
    if (key == 0) cover_first_key = 1;
    if (key == NUM_HALF_STRIPS - 1) cover_last_key = 1;
    cover_pattern = int'(found[i].pattern);
    cover_pattern_group.sample();
    cover_phase = int'(timing.sample_phase);
    cover_phase_group.sample();
    cover_delay = int'(timing.bx_delay);
    cover_delay_group.sample();

    // the pattern envelope of the key reaches over a seam
    if (offset < PATTERN_REACH && cfeb > 0) begin
      cover_seam = cfeb;
      cover_seam_group.sample();
    end
    if (offset >= CFEB_HALF_STRIPS - PATTERN_REACH && cfeb < NUM_CFEBS - 1) begin
      cover_seam = cfeb + 1;
      cover_seam_group.sample();
    end

    if (cover_recent(cover_reset_bx, m)) cover_resync_reset = 1;
    if (cover_recent(cover_delay_bx[cfeb], m)) cover_resync_delay = 1;
    if (cover_recent(cover_phase_bx[cfeb], m)) cover_resync_phase = 1;
    if (cover_recent(cover_enable_bx[cfeb], m)) cover_resync_enable = 1;
  end
endfunction

initial begin
  cover_reset_bx = -1;
  cover_started = 0;
  cover_in_reset = 0;
end

always @(negedge clk) begin
  {cover_first_key, cover_last_key, cover_mask_cleared_in_triad, cover_mask_set_in_triad} = '0;
  {cover_resync_reset, cover_resync_delay, cover_resync_phase, cover_resync_enable} = '0;
  {cover_drift_raised, cover_drift_lowered, cover_ghost_same_bx, cover_ghost_next_bx} = '0;
  if (!rst_n || cycle < 0) begin
    // a reset after the first one of the run is a cause of a hold
    if (cover_started && !cover_in_reset) cover_reset_bx = 0;
    cover_in_reset = 1;
  end else begin
    automatic longint m = longint'(cycle) / 8;
    if (cover_in_reset) cover_restart();
    cover_in_reset = 0;
    cover_started  = 1;
    if (cycle % 8 == 0) begin
      cover_settings(m);
      cover_masks(m);
      cover_ghosts(m - 6);
      cover_clcts(m);
    end
  end
end

clct_first_key :
cover property (@(posedge clk) cover_first_key);
clct_last_key :
cover property (@(posedge clk) cover_last_key);
mask_cleared_in_triad :
cover property (@(posedge clk) cover_mask_cleared_in_triad);
mask_set_in_triad :
cover property (@(posedge clk) cover_mask_set_in_triad);
resync_after_reset :
cover property (@(posedge clk) cover_resync_reset);
resync_after_delay_change :
cover property (@(posedge clk) cover_resync_delay);
resync_after_phase_change :
cover property (@(posedge clk) cover_resync_phase);
resync_after_enable_change :
cover property (@(posedge clk) cover_resync_enable);
drift_raised_in_flight :
cover property (@(posedge clk) cover_drift_raised);
drift_lowered_in_flight :
cover property (@(posedge clk) cover_drift_lowered);
ghost_pair_same_bx :
cover property (@(posedge clk) cover_ghost_same_bx);
ghost_pair_next_bx :
cover property (@(posedge clk) cover_ghost_next_bx);

`include "tests_clct_cover.svh"
