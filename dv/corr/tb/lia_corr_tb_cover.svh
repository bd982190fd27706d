// cover points of the correlator test plan

// The conditions are taken at the falling edge of the first cycle of each BX, when the model has
// stepped the BX, and the cover properties sample them at the next rising edge.
bit cover_edge_early;
bit cover_edge_late;
bit cover_neighbour_bx;
bit cover_two_clcts_one_alct;
bit cover_two_alcts_one_clct;
bit cover_late_alct;
bit cover_bc_reset_in_flight;
bit cover_auto_resync_in_flight;
bit cover_window_leave;
bit cover_orbit_wrap;
bit cover_xr1;
bit cover_xr2;
bit cover_xr3;
bit cover_xr4;
bit cover_xr5;
bit cover_xr6;

// values sampled by the covergroups
int cover_input;
int cover_half_width;
int cover_only_enables;
int cover_candidates;
int cover_change;

localparam int CHANGE_ALCT_PHASE = 0;
localparam int CHANGE_ALCT_DELAY = 1;
localparam int CHANGE_ALCT_ENABLE = 2;
localparam int CHANGE_CLCT_PHASE = 3;
localparam int CHANGE_CLCT_DELAY = 4;
localparam int CHANGE_CLCT_ENABLE = 5;
localparam int CHANGE_HALF_WIDTH = 6;
localparam int CHANGE_ALCT_ONLY = 7;
localparam int CHANGE_CLCT_ONLY = 8;

covergroup cg_malformed_first;
  input_kind: coverpoint cover_input {bins alct = {INPUT_ALCT}; bins clct = {INPUT_CLCT};}
endgroup

covergroup cg_capture_transition;
  input_kind: coverpoint cover_input {bins alct = {INPUT_ALCT}; bins clct = {INPUT_CLCT};}
endgroup

covergroup cg_matched_half_width;
  half_width: coverpoint cover_half_width {bins half_width[] = {[0 : MAX_HALF_WIDTH]};}
endgroup

covergroup cg_only_enables;
  only_enables: coverpoint cover_only_enables {
    bins alct_only_lct = {1}; bins clct_only_lct = {2}; bins both_enabled = {3};
  }
endgroup

covergroup cg_merge_candidates;
  candidates: coverpoint cover_candidates {bins one = {1}; bins two = {2};}
endgroup

covergroup cg_change_in_flight;
  change: coverpoint cover_change {
    bins alct_phase = {CHANGE_ALCT_PHASE};
    bins alct_delay = {CHANGE_ALCT_DELAY};
    bins alct_enable = {CHANGE_ALCT_ENABLE};
    bins clct_phase = {CHANGE_CLCT_PHASE};
    bins clct_delay = {CHANGE_CLCT_DELAY};
    bins clct_enable = {CHANGE_CLCT_ENABLE};
    bins half_width = {CHANGE_HALF_WIDTH};
    bins alct_only = {CHANGE_ALCT_ONLY};
    bins clct_only = {CHANGE_CLCT_ONLY};
  }
endgroup

cg_malformed_first cover_malformed_group = new;
cg_capture_transition cover_transition_group = new;
cg_matched_half_width cover_half_width_group = new;
cg_only_enables cover_only_group = new;
cg_merge_candidates cover_candidates_group = new;
cg_change_in_flight cover_change_group = new;

// automatic resyncs seen, and the BX whose counter each one set
int cover_realignments;
bit cover_realigned[longint];

function automatic void cover_clear();
  {cover_edge_early, cover_edge_late, cover_neighbour_bx, cover_two_clcts_one_alct} = '0;
  {cover_two_alcts_one_clct, cover_late_alct, cover_bc_reset_in_flight} = '0;
  {cover_auto_resync_in_flight, cover_window_leave, cover_orbit_wrap} = '0;
  {cover_xr1, cover_xr2, cover_xr3, cover_xr4, cover_xr5, cover_xr6} = '0;
endfunction

// the searches of the CLCTs matched in this BX
function automatic void cover_searches();
  int h = sb.model.note.half_width;
  foreach (sb.model.searches[i]) begin
    lia_corr_ref::search_note_t search = sb.model.searches[i];
    if (search.shared) cover_two_clcts_one_alct = 1;
    if (search.passed_taker >= 0 && search.passed_taker == search.t - 1) cover_neighbour_bx = 1;
    if (!search.taken) continue;
    cover_half_width = h;
    cover_half_width_group.sample();
    if (h > 0 && search.s == search.t - h) cover_edge_early = 1;
    if (h > 0 && search.s == search.t + h) cover_edge_late = 1;
    if (search.s == search.t + 1) cover_late_alct = 1;
    if (search.s != search.t && search.alct.bxn != search.clct.bxn) cover_xr1 = 1;
    if (search.moved) cover_xr3 = 1;
    if (search.slot == 1 && search.s == search.t - 1 && search.passed_taker == search.s)
      cover_xr4 = 1;
    if (sb.model.note.clcts == 1 && sb.model.note.alcts_at_clct_bx == 2 && search.s == search.t)
      cover_two_alcts_one_clct = 1;
    if (h > 0 && sb.model.note.leaving_alcts == 2 && search.s == sb.model.note.leaving_bx)
      cover_window_leave = 1;
  end
  if (sb.model.note.candidates > 0) begin
    cover_candidates = sb.model.note.candidates;
    cover_candidates_group.sample();
  end
  if (sb.model.note.candidates == 2) cover_xr6 = 1;
endfunction

// settings that changed into BX k while segments or LCTs were waiting
function automatic void cover_changes(longint k);
  lia_corr_ref_pkg::lia_corr_ref_settings_t earlier;
  lia_corr_ref_pkg::lia_corr_ref_settings_t later;
  int changes[$];
  if (!sb.model.note.flushed || k < 1) return;
  if (sb.model.note.flushed_segments + sb.model.note.lost == 0) return;
  earlier = sb.model.settings_at(k - 1);
  later   = sb.model.settings_at(k);
  for (int n = 0; n < NUM_INPUTS; n++) begin
    if (earlier.cfg.inputs[n].sample_phase != later.cfg.inputs[n].sample_phase)
      changes.push_back(3 * n + CHANGE_ALCT_PHASE);
    if (earlier.cfg.inputs[n].bx_delay != later.cfg.inputs[n].bx_delay)
      changes.push_back(3 * n + CHANGE_ALCT_DELAY);
    if (earlier.cfg.inputs[n].enable != later.cfg.inputs[n].enable)
      changes.push_back(3 * n + CHANGE_ALCT_ENABLE);
  end
  if (earlier.cfg.match.half_width != later.cfg.match.half_width)
    changes.push_back(CHANGE_HALF_WIDTH);
  if (earlier.cfg.match.alct_only != later.cfg.match.alct_only) changes.push_back(CHANGE_ALCT_ONLY);
  if (earlier.cfg.match.clct_only != later.cfg.match.clct_only) changes.push_back(CHANGE_CLCT_ONLY);
  foreach (changes[i]) begin
    cover_change = changes[i];
    cover_change_group.sample();
    if (changes[i] == CHANGE_ALCT_PHASE && sb.model.note.flushed_clcts > 0) cover_xr2 = 1;
  end
endfunction

// Segments of capture BX m = k - 1 checked against the BX counter of m - diff, with an orbit wrap,
// a BC reset or an automatic resync of the counter in between.
function automatic void cover_bxn(longint k);
  longint m = k - 1;
  for (int n = 0; n < NUM_INPUTS; n++) begin
    int diff = sb.model.note.bxn_diff[n];
    if (sb.model.note.bxn_checked[n] == 0) continue;
    for (longint j = m - diff + 1; j <= m; j++) begin
      lia_ref_fast_pkg::lia_ref_bx_t rec;
      int orbit;
      if (j < 1 || !sb.model.fast.get_bx(int'(j), rec)) continue;
      orbit = int'(sb.model.settings_at(j + 1).cfg.fast.orbit_length);
      if (rec.bc_reset || cover_realigned.exists(j)) cover_xr5 = 1;
      else if (rec.bxn == 0 && sb.model.bxn_of(j - 1) == orbit - 1) cover_orbit_wrap = 1;
    end
  end
endfunction

// the strobes of BX k - 1, whose counter the model has just formed
function automatic void cover_fast(longint k);
  lia_ref_fast_pkg::lia_ref_bx_t rec;
  bit in_flight = sb.model.waiting() > 0;
  if (sb.model.fast.realignments != cover_realignments) begin
    cover_realigned[k-1] = 1;
    if (in_flight) cover_auto_resync_in_flight = 1;
  end
  cover_realignments = sb.model.fast.realignments;
  if (cover_realigned.exists(k - 200)) cover_realigned.delete(k - 200);
  if (k >= 1 && sb.model.fast.get_bx(int'(k - 1), rec) && rec.bc_reset && in_flight)
    cover_bc_reset_in_flight = 1;
endfunction

// the LCTs on o_lct in BX k by kind, with the only-enables in effect
function automatic void cover_lcts(longint k);
  lia_corr_pkg::lct_word_t word = lct;
  lia_corr_pkg::lct_t sent[2] = '{word.lct0, word.lct1};
  lia_corr_pkg::match_cfg_t match = sb.model.settings.cfg.match;
  foreach (sent[i]) begin
    if (sent[i].valid !== 1'b1) continue;
    cover_only_enables = 0;
    if (sent[i].quality == QUALITY_ALCT_ONLY) cover_only_enables = 1;
    if (sent[i].quality == QUALITY_CLCT_ONLY) cover_only_enables = 2;
    if (cover_only_enables > 0 && match.alct_only && match.clct_only) cover_only_enables = 3;
    if (cover_only_enables > 0) cover_only_group.sample();
  end
endfunction

initial cover_realignments = 0;

always @(negedge clk) begin
  cover_clear();
  if (!rst_n || cycle < 0) begin
    cover_realignments = 0;
    cover_realigned.delete();
  end else if (cycle % 8 == 0) begin
    automatic longint k = longint'(cycle) / 8;
    cover_fast(k);
    cover_searches();
    cover_changes(k);
    cover_bxn(k);
    cover_lcts(k);
    for (int n = 0; n < NUM_INPUTS; n++) begin
      cover_input = n;
      if (sb.model.note.compacted[n]) cover_malformed_group.sample();
      if (sb.model.note.capture_errors[n] > 0) cover_transition_group.sample();
    end
  end
end

window_edge_early :
cover property (@(posedge clk) cover_edge_early);
window_edge_late :
cover property (@(posedge clk) cover_edge_late);
alct_wanted_by_neighbours :
cover property (@(posedge clk) cover_neighbour_bx);
two_clcts_one_alct :
cover property (@(posedge clk) cover_two_clcts_one_alct);
two_alcts_one_clct :
cover property (@(posedge clk) cover_two_alcts_one_clct);
late_alct_next_bx :
cover property (@(posedge clk) cover_late_alct);
bc_reset_in_flight :
cover property (@(posedge clk) cover_bc_reset_in_flight);
auto_resync_in_flight :
cover property (@(posedge clk) cover_auto_resync_in_flight);
pair_leaves_when_matched :
cover property (@(posedge clk) cover_window_leave);
orbit_wrap_before_capture :
cover property (@(posedge clk) cover_orbit_wrap);
xr1_neighbour_alct_bxn :
cover property (@(posedge clk) cover_xr1);
xr2_alct_phase_change_clcts_waiting :
cover property (@(posedge clk) cover_xr2);
xr3_moved_alct_matched :
cover property (@(posedge clk) cover_xr3);
xr4_p_and_q :
cover property (@(posedge clk) cover_xr4);
xr5_bxn_check_across_reset :
cover property (@(posedge clk) cover_xr5);
xr6_two_candidates :
cover property (@(posedge clk) cover_xr6);

`include "tests_corr_cover.svh"
