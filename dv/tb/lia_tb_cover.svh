// cover points of the test plan

// Conditions are taken from the pins and the models at the falling clock edge, after every process
// of the rising edge has run, and the cover properties sample them at the next rising edge.
bit cover_l1a_consecutive;
bit cover_l1a_two_in_bx;
bit cover_resync_with_l1a;
bit cover_bc_reset_with_bx0;
bit cover_bx0_error;
bit cover_realignment;
bit cover_bxn_wrap;
bit cover_l1a_number_wrap;
bit cover_l1a_in_bx0;
bit cover_overflow_event;
bit cover_lost_l1a;
bit cover_lct_first_key;
bit cover_lct_last_key;
bit cover_drift0_lct;
bit cover_drift15_lct;
bit cover_ghost_same_bx;
bit cover_ghost_next_bx;
bit cover_tms_reset_shift_dr;
bit cover_chain_write;
bit cover_tck_first_cycle;
bit cover_upset_corrected;
bit cover_spy_done;

// values sampled by the covergroups
int cover_phase;
int cover_burst;
int cover_seam;
int cover_dump_mode;
int cover_inject_mode;
int cover_strobe;
int cover_strobe_result;
int cover_tap_state;
bit cover_tap_tms;
int cover_ir_code;
int cover_spy_trigger;

covergroup cg_l1a_phase;
  phase: coverpoint cover_phase {bins sample[] = {[0 : 7]};}
endgroup

covergroup cg_l1a_burst;
  length: coverpoint cover_burst {bins bx[] = {[2 : 5]};}
endgroup

covergroup cg_seam;
  seam: coverpoint cover_seam {bins seam[] = {[1 : NUM_SLICES - 1]};}
endgroup

covergroup cg_dump_mode;
  mode: coverpoint cover_dump_mode {bins mode[] = {[0 : 3]};}
endgroup

covergroup cg_inject_mode;
  mode: coverpoint cover_inject_mode {bins mode[] = {[1 : 3]};}
endgroup

// result 0 accepted, 1 glitch, 2 too wide
covergroup cg_strobe;
  strobe: coverpoint cover_strobe {bins strobe[] = {[0 : NUM_STROBES - 1]};}
  result: coverpoint cover_strobe_result {bins result[] = {[0 : 2]};}
  strobe_result: cross strobe, result;
endgroup

// one bin per arc of the TAP state machine
covergroup cg_tap_arc;
  state: coverpoint cover_tap_state {bins state[] = {[0 : 15]};}
  tms: coverpoint cover_tap_tms;
  arc: cross state, tms;
endgroup

covergroup cg_ir_code;
  code: coverpoint cover_ir_code {
    bins idcode = {1};
    bins address = {2};
    bins write = {3};
    bins read = {4};
    bins write_inc = {5};
    bins read_inc = {6};
    bins bypass = {15};
    bins unused = {0, [7 : 14]};
  }
endgroup

covergroup cg_spy_trigger;
  trigger: coverpoint cover_spy_trigger {bins next_lct = {1}; bins bxn_match = {2};}
endgroup

cg_l1a_phase cover_l1a_phase_group = new;
cg_l1a_burst cover_l1a_burst_group = new;
cg_seam cover_seam_group = new;
cg_dump_mode cover_dump_mode_group = new;
cg_inject_mode cover_inject_mode_group = new;
cg_strobe cover_strobe_group = new;
cg_tap_arc cover_tap_arc_group = new;
cg_ir_code cover_ir_code_group = new;
cg_spy_trigger cover_spy_trigger_group = new;

// tallies at the previous sample
int cover_events_seen = 0;
int cover_bx0_errors = 0;
int cover_realignments = 0;
int cover_upsets = 0;
int cover_accepted[NUM_STROBES];
int cover_glitches[NUM_STROBES];
int cover_too_wide[NUM_STROBES];
int cover_rising_edges = 0;
int cover_ir_commits = 0;
int cover_chain_writes = 0;
int cover_first_edges = 0;
int cover_shift_resets = 0;
int cover_reads = 0;
int cover_run = 0;

function automatic void cover_strobes();
  for (int i = 0; i < NUM_STROBES; i++) begin
    cover_strobe = i;
    if (u_sb.fast.accepted[i] != cover_accepted[i]) begin
      cover_strobe_result = 0;
      cover_strobe_group.sample();
    end
    if (u_sb.fast.glitch[i] != cover_glitches[i]) begin
      cover_strobe_result = 1;
      cover_strobe_group.sample();
    end
    if (u_sb.fast.too_wide[i] != cover_too_wide[i]) begin
      cover_strobe_result = 2;
      cover_strobe_group.sample();
    end
    cover_accepted[i] = u_sb.fast.accepted[i];
    cover_glitches[i] = u_sb.fast.glitch[i];
    cover_too_wide[i] = u_sb.fast.too_wide[i];
  end
endfunction

// fast-control record of BX m, formed at the first sample of BX m + 1 and read one BX later
function automatic void cover_record(int m);
  lia_ref_bx_t rec;
  lia_ref_bx_t previous;
  int orbit = int'(u_sb.cfg.cfg.orbit_length);
  if (u_sb.fast.l1a_phases.exists(m)) begin
    bit [7:0] phases = u_sb.fast.l1a_phases[m];
    cover_l1a_two_in_bx = $countones(phases) > 1;
    cover_l1a_in_bx0 = m == 0;
    for (int p = 0; p < 8; p++) begin
      if (!phases[p]) continue;
      cover_phase = p;
      cover_l1a_phase_group.sample();
    end
  end
  if (m < 1 || !u_sb.fast.get_bx(m, rec) || !u_sb.fast.get_bx(m - 1, previous)) return;
  cover_l1a_consecutive = rec.l1a && previous.l1a;
  cover_resync_with_l1a = rec.resync && rec.l1a;
  cover_bc_reset_with_bx0 = rec.bc_reset && rec.bx0;
  cover_bxn_wrap = rec.bxn == 0 && previous.bxn == orbit - 1 && !rec.bc_reset;
  cover_l1a_number_wrap = rec.l1a && rec.l1a_number == (1 << 24) - 1;
  if (rec.l1a) cover_run++;
  else cover_run = 0;
  if (cover_run >= 2) begin
    cover_burst = cover_run;
    cover_l1a_burst_group.sample();
  end
endfunction

// two keys within the ghost distance pre-trigger in one BX or in consecutive BX
function automatic void cover_ghosts(int n);
  bit [111:0] keys;
  bit [111:0] next_keys;
  int distance = int'(u_sb.cfg.cfg.ghost_distance);
  if (n < 0 || !u_sb.trigger.pretrig_keys.exists(n) || !u_sb.trigger.pretrig_keys.exists(n + 1))
    return;
  keys = u_sb.trigger.pretrig_keys[n];
  next_keys = u_sb.trigger.pretrig_keys[n+1];
  for (int d = 1; d <= distance; d++) begin
    if ((keys & (keys >> d)) != '0) cover_ghost_same_bx = 1;
    if ((keys & (next_keys >> d)) != '0 || (next_keys & (keys >> d)) != '0) cover_ghost_next_bx = 1;
  end
endfunction

function automatic void cover_lct();
  lia_pkg::lct_t lcts[2];
  int last_key = 16 * NUM_SLICES - 1;
  lcts[0] = lct[15:0];
  lcts[1] = lct[31:16];
  for (int i = 0; i < 2; i++) begin
    int key = int'(lcts[i].key);
    if (!lcts[i].valid) continue;
    if (key == 0) cover_lct_first_key = 1;
    if (key == last_key) cover_lct_last_key = 1;
    if (u_sb.cfg.cfg.drift_delay == 0) cover_drift0_lct = 1;
    if (u_sb.cfg.cfg.drift_delay == 15) cover_drift15_lct = 1;
    // an envelope of keys 16s-2 to 16s+1 holds wire groups of both slices
    if (key % 16 >= 14 && key / 16 + 1 < NUM_SLICES) cover_seam = key / 16 + 1;
    else if (key % 16 <= 1 && key / 16 > 0) cover_seam = key / 16;
    else continue;
    cover_seam_group.sample();
  end
endfunction

function automatic void cover_events();
  while (cover_events_seen < u_sink.events.size()) begin
    bit [31:0] words[$] = u_sink.events[cover_events_seen];
    cover_events_seen++;
    if (words.size() < 3) continue;
    if (words[2][0]) cover_overflow_event = 1;
    if (words[2][1]) cover_lost_l1a = 1;
    if (!words[2][0]) begin
      cover_dump_mode = int'(words[2][27:26]);
      cover_dump_mode_group.sample();
    end
  end
endfunction

function automatic void cover_injector(int n);
  if (n < 0 || !u_sb.trigger.injected_bx.exists(n) || !u_sb.trigger.injected_bx[n]) return;
  cover_inject_mode = int'(u_sb.cfg.cfg.inject_mode);
  cover_inject_mode_group.sample();
endfunction

function automatic void cover_tap();
  if (u_jtag.rising_edges != cover_rising_edges) begin
    cover_tap_state = int'(u_jtag.arc_state);
    cover_tap_tms   = u_jtag.arc_tms;
    cover_tap_arc_group.sample();
  end
  if (u_jtag.ir_commits != cover_ir_commits) begin
    cover_ir_code = int'(u_jtag.ir_committed);
    cover_ir_code_group.sample();
  end
  cover_chain_write = u_jtag.chain_writes != cover_chain_writes;
  cover_tck_first_cycle = u_jtag.first_cycle_edges != cover_first_edges;
  cover_tms_reset_shift_dr = u_jtag.shift_dr_resets != cover_shift_resets;
  if (u_jtag.reads != cover_reads) begin
    bit [31:0] spy_ctrl;
    bit done = 0;
    if (u_jtag.last_read_addr == u_sb.regs.ADDR_SPY_STATUS) done = u_jtag.last_read_data[1];
    if (u_jtag.last_read_addr == u_sb.regs.ADDR_STATUS) done = u_jtag.last_read_data[10];
    cover_spy_done = done;
    if (done && u_sb.regs.known_value(u_sb.regs.ADDR_SPY_CTRL, spy_ctrl)) begin
      cover_spy_trigger = int'(spy_ctrl[1:0]);
      cover_spy_trigger_group.sample();
    end
  end
  cover_rising_edges = u_jtag.rising_edges;
  cover_ir_commits = u_jtag.ir_commits;
  cover_chain_writes = u_jtag.chain_writes;
  cover_first_edges = u_jtag.first_cycle_edges;
  cover_shift_resets = u_jtag.shift_dr_resets;
  cover_reads = u_jtag.reads;
endfunction

always @(negedge clk) begin
  {cover_l1a_consecutive, cover_l1a_two_in_bx, cover_resync_with_l1a, cover_bc_reset_with_bx0} = '0;
  {cover_bx0_error, cover_realignment, cover_bxn_wrap, cover_l1a_number_wrap, cover_l1a_in_bx0} = '0;
  {cover_overflow_event, cover_lost_l1a, cover_lct_first_key, cover_lct_last_key} = '0;
  {cover_drift0_lct, cover_drift15_lct, cover_ghost_same_bx, cover_ghost_next_bx} = '0;
  {cover_upset_corrected, cover_spy_done} = '0;
  cover_tap();
  if (!rst_n || cycle < 0) begin
    cover_events_seen = u_sink.events.size();
    cover_bx0_errors = 0;
    cover_realignments = 0;
    cover_upsets = 0;
    cover_run = 0;
    foreach (cover_accepted[i]) begin
      cover_accepted[i] = 0;
      cover_glitches[i] = 0;
      cover_too_wide[i] = 0;
    end
  end else begin
    cover_strobes();
    cover_events();
    cover_bx0_error = u_sb.fast.bx0_errors != cover_bx0_errors;
    cover_realignment = u_sb.fast.realignments != cover_realignments;
    cover_upset_corrected = u_sb.upset_corrections != cover_upsets;
    cover_bx0_errors = u_sb.fast.bx0_errors;
    cover_realignments = u_sb.fast.realignments;
    cover_upsets = u_sb.upset_corrections;
    if (cycle % 8 == 0) begin
      cover_record(cycle / 8 - 2);
      cover_ghosts(cycle / 8 - 8);
      cover_injector(cycle / 8 - 3);
      cover_lct();
    end
  end
end

l1a_consecutive_bx :
cover property (@(posedge clk) cover_l1a_consecutive);
l1a_two_in_one_bx :
cover property (@(posedge clk) cover_l1a_two_in_bx);
l1a_in_bx_zero :
cover property (@(posedge clk) cover_l1a_in_bx0);
resync_and_l1a_one_bx :
cover property (@(posedge clk) cover_resync_with_l1a);
bc_reset_and_bx0_one_bx :
cover property (@(posedge clk) cover_bc_reset_with_bx0);
bx0_error :
cover property (@(posedge clk) cover_bx0_error);
auto_resync_realignment :
cover property (@(posedge clk) cover_realignment);
bxn_wrap :
cover property (@(posedge clk) cover_bxn_wrap);
l1a_number_wrap :
cover property (@(posedge clk) cover_l1a_number_wrap);
overflow_event :
cover property (@(posedge clk) cover_overflow_event);
lost_l1a :
cover property (@(posedge clk) cover_lost_l1a);
busy_high :
cover property (@(posedge clk) rst_n && busy);
link_stalled_valid :
cover property (@(posedge clk) rst_n && daq_valid && !daq_ready);
link_stalled_busy :
cover property (@(posedge clk) rst_n && daq_valid && !daq_ready && busy);
lct_first_key :
cover property (@(posedge clk) cover_lct_first_key);
lct_last_key :
cover property (@(posedge clk) cover_lct_last_key);
ghost_pair_same_bx :
cover property (@(posedge clk) cover_ghost_same_bx);
ghost_pair_next_bx :
cover property (@(posedge clk) cover_ghost_next_bx);
drift_delay0_lct :
cover property (@(posedge clk) cover_drift0_lct);
drift_delay15_lct :
cover property (@(posedge clk) cover_drift15_lct);
tms_reset_in_shift_dr :
cover property (@(posedge clk) cover_tms_reset_shift_dr);
bypass_chain_write :
cover property (@(posedge clk) cover_chain_write);
tck_edge_first_cycle :
cover property (@(posedge clk) cover_tck_first_cycle);
upset_corrected :
cover property (@(posedge clk) cover_upset_corrected);
spy_done :
cover property (@(posedge clk) cover_spy_done);
