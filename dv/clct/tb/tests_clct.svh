// register map of the specification
localparam int ADDR_ID = 'h0000;
localparam int ADDR_SCRATCH = 'h0001;
localparam int ADDR_STATUS = 'h0002;
localparam int ADDR_COMMAND = 'h0003;
localparam int ADDR_INPUT_CTRL = 'h0010;
localparam int ADDR_AUTOMASK_CTRL = 'h0012;
localparam int ADDR_TRIG_CTRL = 'h0020;
localparam int ADDR_FAST_CTRL = 'h0030;
localparam int ADDR_ORBIT = 'h0031;
localparam int ADDR_CFEB_CTRL = 'h0040;
localparam int ADDR_PATTERN = 'h0100;
localparam int ADDR_HOT_MASK = 'h0200;
localparam int ADDR_AUTOMASK = 'h0280;
localparam int ADDR_CNT_PRETRIG = 'h0300;
localparam int ADDR_CNT_CLCT = 'h0301;
localparam int ADDR_CNT_SKIPPED = 'h0302;
localparam int ADDR_CNT_BX0_ERROR = 'h0303;
localparam int ADDR_CNT_UPSET = 'h0304;
localparam int ADDR_CNT_AUTOMASKED = 'h0305;
localparam int ADDR_CNT_GLITCH = 'h0310;
localparam int ADDR_CNT_TOO_WIDE = 'h0318;
localparam int ADDR_CNT_TRIADS = 'h0320;
localparam int ADDR_CNT_TRANSITIONS = 'h0340;
localparam int MASK_WORDS = (NUM_LINES + 31) / 32;
localparam bit [31:0] IDCODE = {4'h1, 16'hC1C7, 11'h000, 1'b1};

localparam bit [31:0] TRIG_CTRL_DEFAULT = 32'h0032_0403;
localparam bit [31:0] CFEB_CTRL_DEFAULT = 32'h0000_0100;
localparam int ORBIT_DEFAULT = 3564;

typedef enum int {
  ACCESS_NONE,
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_W1C,
  ACCESS_WC
} access_e;

typedef struct {
  string name;
  access_e access;
  bit [31:0] reset;
  bit [31:0] mask;
} reg_spec_t;

// power-up pattern of bend n on layer L, typed from the specification's table
function automatic bit [10:0] spec_pattern(int n, int layer);
  int centre = lia_clct_tb_chamber::BEND[n][layer];
  bit [10:0] mask = '0;
  if (layer == CLCT_KEY_LAYER) begin
    mask[5] = 1'b1;
    return mask;
  end
  for (int o = centre - 1; o <= centre + 1; o++) mask[o+5] = 1'b1;
  return mask;
endfunction

function automatic reg_spec_t spec_reg(int addr);
  reg_spec_t r = '{name: "", access : ACCESS_NONE, reset: '0, mask: '0};
  case (addr)
    ADDR_ID: r = '{"ID", ACCESS_RO, {8'h43, 8'h4C, 8'(NUM_CFEBS), 8'h01}, '0};
    ADDR_SCRATCH: r = '{"SCRATCH", ACCESS_RW, '0, '1};
    ADDR_STATUS: r = '{"STATUS", ACCESS_RO, '0, '0};
    ADDR_COMMAND: r = '{"COMMAND", ACCESS_WO, '0, '0};
    ADDR_INPUT_CTRL: r = '{"INPUT_CTRL", ACCESS_RW, 32'd6, 32'h0000_000F};
    ADDR_AUTOMASK_CTRL: r = '{"AUTOMASK_CTRL", ACCESS_RW, 32'h0114_0400, 32'h013F_FFFF};
    ADDR_TRIG_CTRL: r = '{"TRIG_CTRL", ACCESS_RW, TRIG_CTRL_DEFAULT, 32'h007F_7777};
    ADDR_FAST_CTRL: r = '{"FAST_CTRL", ACCESS_RW, 32'h0000_0062, 32'h0000_01FF};
    ADDR_ORBIT: r = '{"ORBIT", ACCESS_RW, 32'(ORBIT_DEFAULT), 32'h0FFF_0FFF};
    ADDR_CNT_PRETRIG: r = '{"CNT_PRETRIG", ACCESS_WC, '0, '0};
    ADDR_CNT_CLCT: r = '{"CNT_CLCT", ACCESS_WC, '0, '0};
    ADDR_CNT_SKIPPED: r = '{"CNT_SKIPPED", ACCESS_WC, '0, '0};
    ADDR_CNT_BX0_ERROR: r = '{"CNT_BX0_ERROR", ACCESS_WC, '0, '0};
    ADDR_CNT_UPSET: r = '{"CNT_UPSET", ACCESS_WC, '0, '0};
    ADDR_CNT_AUTOMASKED: r = '{"CNT_AUTOMASKED", ACCESS_WC, '0, '0};
    default: begin
      if (addr >= ADDR_CFEB_CTRL && addr < ADDR_CFEB_CTRL + NUM_CFEBS)
        r = '{
            $sformatf("CFEB_CTRL[%0d]", addr - ADDR_CFEB_CTRL),
            ACCESS_RW,
            CFEB_CTRL_DEFAULT,
            32'h0000_0177
        };
      else if (addr >= ADDR_PATTERN && addr < ADDR_PATTERN + 8 * NUM_PATTERNS &&
               (addr - ADDR_PATTERN) % 8 < NUM_LAYERS)
        r = '{
            $sformatf("PATTERN[%0d][%0d]", (addr - ADDR_PATTERN) / 8, (addr - ADDR_PATTERN) % 8),
            ACCESS_RW,
            32'(spec_pattern((addr - ADDR_PATTERN) / 8, (addr - ADDR_PATTERN) % 8)),
            32'h0000_07FF
        };
      else if (addr >= ADDR_HOT_MASK && addr < ADDR_HOT_MASK + MASK_WORDS)
        r = '{
            $sformatf("HOT_MASK[%0d]", addr - ADDR_HOT_MASK),
            ACCESS_RW,
            '0,
            line_word_mask(addr - ADDR_HOT_MASK)
        };
      else if (addr >= ADDR_AUTOMASK && addr < ADDR_AUTOMASK + MASK_WORDS)
        r = '{
            $sformatf("AUTOMASK[%0d]", addr - ADDR_AUTOMASK),
            ACCESS_W1C,
            '0,
            line_word_mask(addr - ADDR_AUTOMASK)
        };
      else if (addr >= ADDR_CNT_GLITCH && addr < ADDR_CNT_GLITCH + NUM_STROBES &&
               addr - ADDR_CNT_GLITCH != STROBE_L1A && addr - ADDR_CNT_GLITCH != STROBE_TEST_PULSE)
        r = '{$sformatf("CNT_GLITCH[%0d]", addr - ADDR_CNT_GLITCH), ACCESS_WC, '0, '0};
      else if (addr >= ADDR_CNT_TOO_WIDE && addr < ADDR_CNT_TOO_WIDE + NUM_STROBES &&
               addr - ADDR_CNT_TOO_WIDE != STROBE_L1A &&
               addr - ADDR_CNT_TOO_WIDE != STROBE_TEST_PULSE)
        r = '{$sformatf("CNT_TOO_WIDE[%0d]", addr - ADDR_CNT_TOO_WIDE), ACCESS_WC, '0, '0};
      else if (addr >= ADDR_CNT_TRIADS && addr < ADDR_CNT_TRIADS + NUM_CFEBS)
        r = '{$sformatf("CNT_TRIADS[%0d]", addr - ADDR_CNT_TRIADS), ACCESS_WC, '0, '0};
      else if (addr >= ADDR_CNT_TRANSITIONS && addr < ADDR_CNT_TRANSITIONS + 8 * NUM_CFEBS)
        r = '{
            $sformatf(
                "CNT_TRANSITIONS[%0d][%0d]",
                (
                addr - ADDR_CNT_TRANSITIONS
                ) / 8,
                (
                addr - ADDR_CNT_TRANSITIONS
                ) % 8
            ),
            ACCESS_WC,
            '0,
            '0
        };
    end
  endcase
  return r;
endfunction

function automatic bit [31:0] line_word_mask(int word);
  bit [31:0] mask = '0;
  for (int i = 0; i < 32; i++) mask[i] = (32 * word + i < NUM_LINES);
  return mask;
endfunction

function automatic string reg_name(int addr);
  reg_spec_t r = spec_reg(addr);
  return (r.access == ACCESS_NONE) ? $sformatf("0x%04x", addr) : r.name;
endfunction

// settings as written by the tests
bit [31:0] trig_ctrl = TRIG_CTRL_DEFAULT;
bit [31:0] cfeb_ctrl[MAX_CFEBS];
int write_span = -1;

function automatic void forget_settings();
  trig_ctrl = TRIG_CTRL_DEFAULT;
  foreach (cfeb_ctrl[f]) cfeb_ctrl[f] = CFEB_CTRL_DEFAULT;
  update_offsets();
endfunction

// the front end dates the start bits it sends by the settings that the tests wrote
function automatic void update_offsets();
  for (int f = 0; f < MAX_CFEBS; f++) front.aligned_offset[f] = int'(aligned_bx(0, f));
endfunction

function automatic int drift_delay();
  return int'(trig_ctrl[19:16]);
endfunction

// helpers
task automatic wait_bx(int count);
  repeat (8 * count) @(posedge clk);
endtask

function automatic longint current_bx();
  return (cycle < 0) ? 0 : cycle / 8;
endfunction

task automatic wait_until_bx(longint bx);
  while (current_bx() < bx) @(posedge clk);
endtask

function automatic void check(bit condition, string message);
  if (!condition) begin
    test_errors++;
    $display("ERROR [cycle %0d] %s", cycle, message);
  end
endfunction

function automatic int bxn_of(longint bx);
  return int'(bx % ORBIT_DEFAULT);
endfunction

// aligned BX of hits that the chamber places in BX bx on CFEB cfeb
function automatic longint aligned_bx(longint bx, int cfeb);
  int phase = int'(cfeb_ctrl[cfeb][2:0]);
  int delay = int'(cfeb_ctrl[cfeb][6:4]);
  return bx + front.cable_delay[cfeb] + (phase < front.edge_phase[cfeb]) + delay;
endfunction

function automatic void note_write(int addr, bit [31:0] data);
  if (addr == ADDR_TRIG_CTRL) trig_ctrl = data;
  if (addr >= ADDR_CFEB_CTRL && addr < ADDR_CFEB_CTRL + NUM_CFEBS) begin
    cfeb_ctrl[addr-ADDR_CFEB_CTRL] = data;
    update_offsets();
  end
endfunction

task automatic read_reg(int addr, output bit [31:0] data);
  u_jtag.reg_read(addr, data);
endtask

// register against the model, with counters still
task automatic expect_reg(int addr);
  bit [31:0] data;
  read_reg(addr, data);
  check(data === sb.read(addr), $sformatf(
        "%s read %08x, model %08x", reg_name(addr), data, sb.read(addr)));
endtask

// consecutive registers through one READ_INC scan, against the model once the scan has ended
task automatic expect_block(int addr, int count);
  bit [31:0] data[$];
  u_jtag.reg_read_block(addr, count, data);
  foreach (data[i])
    check(data[i] === sb.read(addr + i), $sformatf(
          "%s read %08x, model %08x", reg_name(addr + i), data[i], sb.read(addr + i)));
endtask

task automatic write_reg(int addr, bit [31:0] data);
  u_jtag.reg_write(addr, data);
  note_write(addr, data);
  wait_bx(2);
endtask

task automatic write_and_check(int addr, bit [31:0] data);
  write_reg(addr, data);
  expect_reg(addr);
endtask

// address and instruction, then the data scan parked in Pause-DR
task automatic park_write(int addr, bit [31:0] data);
  bit [3:0] captured;
  bit [31:0] unused;
  bit tdo_bit;
  u_jtag.scan_ir(TAP_IR_ADDRESS, captured);
  u_jtag.scan_dr(16, addr, unused);
  u_jtag.scan_ir(TAP_IR_WRITE, captured);
  u_jtag.tms_sequence('{1, 0, 0});
  for (int i = 0; i < 32; i++) u_jtag.clock_bit(i == 31, data[i], tdo_bit);
  u_jtag.tms_sequence('{0});
endtask

// release of a parked write
task automatic release_write(output int started);
  @(posedge clk);
  started = cycle;
  u_jtag.tms_sequence('{1, 1, 0});
endtask

// the span from the release of a parked write to TCK low in Update-DR, measured once
task automatic calibrate_writes();
  int started;
  int committed = sb.writes;
  park_write(ADDR_SCRATCH, 32'h5CA7_C4ED);
  release_write(started);
  wait_bx(1);
  check(sb.writes == committed + 1, "calibration write not committed");
  write_span = int'(sb.last_write_t) - started;
endtask

// write in effect from a chosen BX, parked for about 160 BX first
task automatic write_at(int addr, bit [31:0] data, longint bx);
  int started;
  longint release_cycle;
  if (write_span < 0) calibrate_writes();
  park_write(addr, data);
  release_cycle = 8 * bx - 5 - write_span - 4;
  check(release_cycle > cycle, $sformatf(
        "write of %s for BX %0d parked too late", reg_name(addr), bx));
  while (cycle < release_cycle - 1) @(posedge clk);
  release_write(started);
  wait_bx(1);
  check(sb.last_write_bx == bx, $sformatf(
        "write of %s took effect in BX %0d, wanted %0d", reg_name(addr), sb.last_write_bx, bx));
  note_write(addr, data);
endtask

// One key per BX, at least six half-strips from the other persisting tracks, so that no pattern
// reaches them. A key returns after 10 or 16 BX, which the persistence must not exceed.
function automatic int slot_key(longint bx);
  int slots = (NUM_HALF_STRIPS / 6 >= 16) ? 16 : NUM_HALF_STRIPS / 6;
  int spacing = NUM_HALF_STRIPS / slots;
  return int'((bx * 3) % slots) * spacing + spacing / 2;
endfunction

function automatic void track_at(longint bx, int key, int bend = -1);
  void'(chamber.add_track(bx, key, bend));
endfunction

// random tracks at the given chance per BX
task automatic traffic(int count, int track_percent);
  for (int i = 0; i < count; i++) begin
    if ($urandom_range(99, 0) < track_percent)
      track_at(current_bx() + 5, $urandom_range(NUM_HALF_STRIPS - 1, 0));
    wait_bx(1);
  end
endtask

task automatic drain(int count = 60);
  chamber.noise_on = 0;
  chamber.hot_percent.delete();
  while (!chamber.idle_after(current_bx())) wait_bx(1);
  wait_bx(count);
endtask

task automatic start_reset(int cycles = 12);
  @(negedge clk);
  reset_left = cycles;
  wait (rst_n == 1'b0);
  wait (rst_n == 1'b1);
  @(posedge clk);
  forget_settings();
endtask

task automatic finish_test(bit need_clcts = 0);
  string reason = "";
  int total = test_errors + sb.errors + u_jtag.errors;
  $display(
      "summary %s: BX compared %0d (with CLCT %0d, CLCTs %0d), masked-line checks %0d, shadow BX %0d, reset checks %0d, writes %0d, triads sent %0d, dropped %0d, noise triads %0d, tdo_en checks %0d, cycles %0d",
      test_name, sb.compared_bx, sb.nonzero_bx, sb.clcts_seen, sb.masked_checked,
      sb.shadow_compared, sb.reset_checks, sb.writes, front.triads_sent, front.triads_dropped,
      chamber.noise_hits, u_jtag.tdo_en_checks, cycles_run);
  if (total > 0) reason = $sformatf("%0d errors", total);
  else if (sb.compared_bx == 0) reason = "no BX compared";
  else if (need_clcts && sb.clcts_seen == 0) reason = "no CLCT compared";
  if (reason != "") begin
    $display("TEST %s FAILED: %s", test_name, reason);
    $fatal(1, "test failed");
  end
  $display("TEST %s PASSED", test_name);
  $finish;
endtask

// default settings, tracks of every bend and noise
task automatic test_clct_smoke();
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  traffic(400, 20);
  drain();
  finish_test(1);
endtask

// one straight six-layer track gives one CLCT on its key with pattern 4 at d + 6
function automatic void expect_single(longint bx, int key, string what);
  longint out = bx + drift_delay() + CLCT_OUTPUT_DELAY;
  clct_word_t word = sb.seen.exists(out) ? clct_word_t'(sb.seen[out]) : '0;
  check(
      word.clct0.valid && word.clct0.key == key && word.clct0.pattern == 4 &&
            word.clct0.layers == 6 && word.clct0.bxn == 5'(bxn_of(
      bx)) && !word.clct1.valid, $sformatf(
      "%s: straight track on key %0d in BX %0d gave %s | %s in BX %0d",
      what,
      key,
      bx,
      lia_clct_tb_scoreboard::show(
          word.clct0
      ),
      lia_clct_tb_scoreboard::show(
          word.clct1
      ),
      out
      ));
endfunction

// chamber ends and every CFEB seam, straight tracks checked directly, then every bend
task automatic test_clct_seams();
  int keys[$];
  longint at[$];
  keys.push_back(0);
  keys.push_back(NUM_HALF_STRIPS - 1);
  for (int f = 1; f < NUM_CFEBS; f++) begin
    keys.push_back(CFEB_HALF_STRIPS * f - 1);
    keys.push_back(CFEB_HALF_STRIPS * f);
  end
  foreach (keys[i]) begin
    longint bx = current_bx() + 5;
    track_at(bx, keys[i], 4);
    at.push_back(bx);
    wait_bx(10);
  end
  foreach (keys[i])
    for (int bend = 0; bend < NUM_PATTERNS; bend++) begin
      track_at(current_bx() + 5, keys[i], bend);
      wait_bx(10);
    end
  drain();
  foreach (keys[i]) expect_single(at[i], keys[i], "seam");
  finish_test(1);
endtask

// pairs of tracks within and beyond the ghost distance, in one BX and in successive BX
task automatic test_clct_ghosts();
  int ghost = int'(trig_ctrl[22:20]);
  for (int round = 0; round < 2; round++) begin
    for (int gap = 0; gap <= ghost + 2; gap++)
    for (int later = 0; later <= 1; later++)
    for (int bends = 0; bends < 3; bends++) begin
      int key = $urandom_range(NUM_HALF_STRIPS - 12, 6);
      longint bx = current_bx() + 5;
      track_at(bx, key, bends == 0 ? 4 : -1);
      track_at(bx + later, key + gap, bends == 1 ? 4 : -1);
      wait_bx(12);
    end
    write_reg(ADDR_TRIG_CTRL, {trig_ctrl[31:23], 3'(ghost + 2), trig_ctrl[19:0]});
    ghost = ghost + 2;
  end
  drain();
  finish_test(1);
endtask

// back-to-back triads on lines of a track, lines that are busy when a hit comes, a stuck-high line
task automatic test_clct_triads();
  int key = $urandom_range(NUM_HALF_STRIPS - 8, 8);
  int stuck_line;
  longint bx = current_bx() + 5;
  // back to back on the key's lines, as three tracks three BX apart
  for (int i = 0; i < 4; i++) track_at(bx + 3 * i, key, 4);
  wait_bx(40);
  // a second hit while the line is still busy is dropped by the front end
  bx = current_bx() + 5;
  track_at(bx, key, 4);
  track_at(bx + 1, key + 1, 4);
  track_at(bx + 2, key - 1, 4);
  wait_bx(40);
  // every line of a CFEB busy for a while
  for (int c = 0; c < CFEB_LINES; c++) chamber.hot_percent[CFEB_LINES*(NUM_CFEBS-1)+c] = 100;
  wait_bx(30);
  chamber.hot_percent.delete();
  wait_bx(20);
  // a stuck-high line next to tracks, first unmasked, then caught by the automatic mask
  write_reg(ADDR_AUTOMASK_CTRL, 32'h0114_0040);
  stuck_line = lia_clct_tb_frontend::line_of(3, key);
  front.stuck_high[stuck_line] = 1'b1;
  for (int i = 0; i < 30; i++) begin
    track_at(current_bx() + 5, key + $urandom_range(2, 0) - 1, -1);
    wait_bx(7);
  end
  front.stuck_high[stuck_line] = 1'b0;
  drain();
  expect_reg(ADDR_AUTOMASK + stuck_line / 32);
  expect_reg(ADDR_CNT_AUTOMASKED);
  for (int f = 0; f < NUM_CFEBS; f++) expect_reg(ADDR_CNT_TRIADS + f);
  finish_test(1);
endtask

// board timing per CFEB against sample phase and BX delay, sample phases next to the transition
task automatic test_clct_phase();
  int longest = 0;
  for (int f = 0; f < NUM_CFEBS; f++) begin
    front.cable_delay[f] = $urandom_range(4, 0);
    front.edge_phase[f]  = $urandom_range(7, 0);
    if (front.cable_delay[f] > longest) longest = front.cable_delay[f];
  end
  for (int round = 0; round < 3; round++) begin
    // round 0 samples on the transition, round 1 one sample before it, round 2 anywhere
    for (int f = 0; f < NUM_CFEBS; f++) begin
      int phase = (round == 0) ? front.edge_phase[f] :
          (round == 1) ? (front.edge_phase[f] + 7) % 8 : $urandom_range(
          7, 0
      );
      int late = (phase < front.edge_phase[f]);
      int delay = longest + 1 - front.cable_delay[f] - late;
      write_reg(ADDR_CFEB_CTRL + f, {23'h0, 1'b1, 1'b0, 3'(delay), 1'b0, 3'(phase)});
    end
    drain(10);
    for (int i = 0; i < 40; i++) begin
      int key = $urandom_range(NUM_HALF_STRIPS - 1, 0);
      longint bx = current_bx() + 5;
      track_at(bx, key, 4);
      wait_bx(3);
    end
    drain(30);
  end
  expect_block(ADDR_CNT_TRANSITIONS, 8 * NUM_CFEBS);
  finish_test(1);
endtask

// CR-1: BX delay and sample phase changed while every line of the CFEB carries back-to-back triads
task automatic test_clct_cr1_delay();
  int cfeb = $urandom_range(NUM_CFEBS - 1, 0);
  calibrate_writes();
  for (int step = 0; step < 6; step++) begin
    longint at = current_bx() + 220;
    bit [31:0] value = {
      23'h0, 1'b1, 1'b0, 3'($urandom_range(7, 0)), 1'b0, 3'($urandom_range(7, 0))
    };
    for (int c = 0; c < CFEB_LINES; c++) chamber.hot_percent[CFEB_LINES*cfeb+c] = 100;
    fork
      write_at(ADDR_CFEB_CTRL + cfeb, value, at);
      for (int i = 0; i < 230; i++) begin
        track_at(current_bx() + 5, CFEB_HALF_STRIPS * cfeb + $urandom_range(31, 0), -1);
        wait_bx(1);
      end
    join
    chamber.hot_percent.delete();
    wait_bx(10);
  end
  drain();
  expect_reg(ADDR_CNT_TRIADS + cfeb);
  finish_test(1);
endtask

// CR-1: reset released with triads in flight
task automatic test_clct_cr1_reset();
  for (int round = 0; round < 4; round++) begin
    traffic(60, 30);
    @(negedge clk);
    reset_left = $urandom_range(20, 3);
    wait (rst_n == 1'b0);
    @(posedge clk);
    // triads that began before cycle 0, so that only their strip and half-strip bits are seen
    for (int c = 0; c < NUM_LINES; c++) begin
      longint start = -longint'($urandom_range(2, 1));
      void'(front.triad_on_line(c, start, 1'b1, 1'b1));
      if ($urandom_range(3, 0) == 0) void'(front.triad_on_line(c, start + 3, 1'b1, 1'b0));
    end
    wait (rst_n == 1'b1);
    @(posedge clk);
    forget_settings();
    traffic(40, 30);
  end
  drain();
  finish_test(1);
endtask

// CR-2: hot mask cleared or CFEB enabled in mid-triad beside a three-layer track
task automatic test_clct_cr2_enable();
  int cfeb = $urandom_range(NUM_CFEBS - 1, 0);
  calibrate_writes();
  for (int round = 0; round < 4; round++) begin
    int key = CFEB_HALF_STRIPS * cfeb + $urandom_range(CFEB_HALF_STRIPS - 1, 0);
    int line = lia_clct_tb_frontend::line_of(4, key);
    longint at;
    longint track_bx;
    bit use_enable = round[0];
    if (use_enable) write_reg(ADDR_CFEB_CTRL + cfeb, 32'h0);
    else write_reg(ADDR_HOT_MASK + line / 32, 32'(1) << (line % 32));
    at = current_bx() + 220;
    // layer 4 starts a triad while masked and ends it after the mask is gone
    if (use_enable) begin
      void'(front.hit(4, key & ~3, at - 2));
      track_bx = at + 1;
    end else begin
      void'(front.hit(4, key, at - 1));
      track_bx = at;
    end
    fork
      if (use_enable) write_at(ADDR_CFEB_CTRL + cfeb, CFEB_CTRL_DEFAULT, at);
      else write_at(ADDR_HOT_MASK + line / 32, 32'h0, at);
      begin
        wait_until_bx(track_bx - 5);
        for (int layer = 0; layer < NUM_LAYERS; layer++)
        if (layer == 0 || layer == 2 || layer == 3) chamber.add_hit(track_bx, layer, key);
      end
    join
    wait_bx(30);
    check(sb.count(track_bx + 1, track_bx + drift_delay() + CLCT_OUTPUT_DELAY + 3) == 0, $sformatf(
          "a CLCT from a triad whose start bit was masked (%s, key %0d, BX %0d)",
          use_enable ? "enable" : "hot mask",
          key,
          track_bx
          ));
    // the same line unmasked counts again
    track_at(current_bx() + 5, key, 4);
    wait_bx(20);
  end
  drain();
  finish_test(1);
endtask

// CR-3: drift delay raised and lowered with a pre-trigger in every BX
task automatic test_clct_cr3_drift();
  int changes[2][2] = '{'{2, 7}, '{7, 1}};
  longint first_bx[$];
  int keys[$];
  longint start;
  longint at;
  bit [31:0] skipped;
  // every key comes back within 16 BX, which hot detection would mask
  write_reg(ADDR_AUTOMASK_CTRL, 32'h0100_0400);
  write_reg(ADDR_INPUT_CTRL, 32'd9);
  write_reg(ADDR_TRIG_CTRL, {trig_ctrl[31:20], 4'd2, trig_ctrl[15:0]});
  write_reg(ADDR_CNT_SKIPPED, 32'h0);
  calibrate_writes();
  foreach (changes[i]) begin
    int d1 = changes[i][0];
    int d2 = changes[i][1];
    longint v0;
    longint tracks_from;
    at = current_bx() + 220;
    v0 = at - 4;
    tracks_from = current_bx() + 6;
    fork
      write_at(ADDR_TRIG_CTRL, {trig_ctrl[31:20], 4'(d2), trig_ctrl[15:0]}, at);
      for (longint bx = tracks_from; bx < at + 20; bx++) begin
        int key = slot_key(bx);
        wait_until_bx(bx - 5);
        track_at(bx, key, 4);
        first_bx.push_back(bx);
        keys.push_back(key);
      end
    join
    wait_bx(40);
    // lowering loses the pre-triggers of BX v0 - d1 to v0 - d2 - 1, raising loses none
    foreach (first_bx[k]) begin
      longint n = first_bx[k];
      int found = 0;
      bit lost = (d2 < d1) && n >= v0 - d1 && n <= v0 - d2 - 1;
      for (longint out = n + CLCT_OUTPUT_DELAY; out <= n + 15 + CLCT_OUTPUT_DELAY; out++)
      if (sb.seen.exists(out)) begin
        clct_word_t word = sb.seen[out];
        found += (word.clct0.valid && word.clct0.key == keys[k] && word.clct0.bxn == 5'(bxn_of(n)));
        found += (word.clct1.valid && word.clct1.key == keys[k] && word.clct1.bxn == 5'(bxn_of(n)));
      end
      check(found == (lost ? 0 : 1), $sformatf(
            "drift %0d to %0d at validation BX %0d: pre-trigger of BX %0d key %0d gave %0d CLCTs",
            d1,
            d2,
            v0,
            n,
            keys[k],
            found
            ));
    end
    first_bx.delete();
    keys.delete();
  end
  drain();
  read_reg(ADDR_CNT_SKIPPED, skipped);
  check(skipped == 32'(changes[1][0] - changes[1][1]), $sformatf(
        "CNT_SKIPPED %0d after one lowering by %0d", skipped, changes[1][0] - changes[1][1]));
  expect_reg(ADDR_CNT_SKIPPED);
  finish_test(1);
endtask

// i_rst_n alone in mid-traffic, then a TAP access from the first cycle after it
task automatic test_clct_reset_mid();
  bit [31:0] idcode;
  bit tdo_bit;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  write_reg(ADDR_SCRATCH, 32'h0000_BEEF);
  write_reg(ADDR_TRIG_CTRL, 32'h0013_0303);
  traffic(150, 25);
  u_jtag.set_pins(1'b0, 1'b0);
  @(negedge clk);
  reset_left = $urandom_range(30, 5);
  repeat (reset_left) @(posedge clk);
  u_jtag.release_edge = 1;
  strobes.pulse(STROBE_BX0, 0, 4);
  u_jtag.clock_bit(1'b0, 1'b0, tdo_bit, 0);
  u_jtag.release_edge = 0;
  forget_settings();
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === IDCODE, $sformatf("IDCODE from the first cycle after reset %08x", idcode));
  expect_reg(ADDR_SCRATCH);
  expect_reg(ADDR_TRIG_CTRL);
  check(sb.read(ADDR_SCRATCH) == 0, "model keeps SCRATCH through reset");
  traffic(200, 25);
  drain();
  finish_test(1);
endtask

// TAP reset by i_trst_n and by five TMS high in mid-traffic, each followed by an access at once
task automatic test_clct_trst_mid();
  bit [ 3:0] captured;
  bit [31:0] out;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  write_reg(ADDR_SCRATCH, 32'h1234_5678);
  fork
    traffic(700, 20);
    for (int i = 0; i < 4; i++) begin
      u_jtag.scan_ir(TAP_IR_ADDRESS, captured);
      u_jtag.scan_dr(16, ADDR_SCRATCH, out);
      u_jtag.scan_ir(TAP_IR_WRITE, captured);
      u_jtag.tms_sequence('{1, 0, 0});
      for (int b = 0; b < 20; b++) begin
        bit tdo_bit;
        u_jtag.clock_bit(1'b0, 1'($urandom()), tdo_bit);
      end
      if (i % 2 == 0) begin
        u_jtag.trst_then_edge($urandom_range(40, 3));
      end else begin
        u_jtag.tms_sequence('{1, 1, 1, 1, 1, 0});
      end
      u_jtag.scan_dr(32, '0, out);
      check(out === IDCODE, $sformatf("IDCODE after the TAP reset %08x", out));
      expect_reg(ADDR_SCRATCH);
      write_and_check(ADDR_SCRATCH, 32'(i + 1) * 32'h0101_0101);
    end
  join
  drain();
  finish_test(1);
endtask

// consecutive addresses in runs, each read or written through one instruction scan
function automatic void address_runs(int addrs[$], output int first[$], output int length[$]);
  first.delete();
  length.delete();
  foreach (addrs[i]) begin
    if (i > 0 && addrs[i] == addrs[i-1] + 1) length[length.size()-1]++;
    else begin
      first.push_back(addrs[i]);
      length.push_back(1);
    end
  end
endfunction

task automatic read_runs(int first[$], int length[$], output bit [31:0] values[int]);
  bit [31:0] data[$];
  values.delete();
  foreach (first[r]) begin
    u_jtag.reg_read_block(first[r], length[r], data);
    foreach (data[i]) values[first[r]+i] = data[i];
  end
endtask

// every register: reset value, writes of every bit, read-only, write-1-to-clear and write-to-clear
task automatic test_clct_registers();
  int addrs[$];
  int first[$];
  int length[$];
  bit [31:0] values[int];
  bit [31:0] written[int];
  bit [31:0] data[$];
  bit [31:0] value;
  int candidates[$];
  int part = 0;
  int parts = 1;
  // defined registers and the addresses next to them
  for (int addr = 0; addr < 'h0400; addr++) begin
    if (spec_reg(
            addr
        ).access != ACCESS_NONE || spec_reg(
            addr - 1
        ).access != ACCESS_NONE || spec_reg(
            addr + 1
        ).access != ACCESS_NONE)
      candidates.push_back(addr);
  end
  candidates.push_back(16'hFFFF);

  // the list is split into PARTS slices of consecutive addresses run as separate tests, because at
  // seven CFEBs the whole list takes about 17 minutes in the coverage build
  void'($value$plusargs("PART=%d", part));
  void'($value$plusargs("PARTS=%d", parts));
  if (parts < 1 || part < 0 || part >= parts) $fatal(1, "PART=%0d of PARTS=%0d", part, parts);
  foreach (candidates[i]) if (i * parts / candidates.size() == part) addrs.push_back(candidates[i]);
  address_runs(addrs, first, length);
  read_runs(first, length, values);
  foreach (values[addr]) begin
    reg_spec_t r = spec_reg(addr);
    check(values[addr] === r.reset, $sformatf(
          "%s reset value %08x, specified %08x", reg_name(addr), values[addr], r.reset));
    check(values[addr] === sb.read(addr), $sformatf(
          "%s reset value %08x, model %08x", reg_name(addr), values[addr], sb.read(addr)));
  end
  // ones, then random values, through every address
  for (int pass = 0; pass < 2; pass++) begin
    foreach (first[r]) begin
      data.delete();
      for (int i = 0; i < length[r]; i++) begin
        written[first[r]+i] = (pass == 0) ? '1 : $urandom();
        data.push_back(written[first[r]+i]);
        note_write(first[r] + i, written[first[r]+i]);
      end
      u_jtag.reg_write_block(first[r], data);
    end
    wait_bx(2);
    read_runs(first, length, values);
    foreach (values[addr]) begin
      reg_spec_t r = spec_reg(addr);
      bit [31:0] expected = (r.access == ACCESS_RW) ? (written[addr] & r.mask) : r.reset;
      if (addr != ADDR_STATUS)
        check(values[addr] === expected, $sformatf(
              "%s read %08x after writing %08x, expected %08x",
              reg_name(
                  addr
              ),
              values[addr],
              written[addr],
              expected
              ));
      check(values[addr] === sb.read(addr), $sformatf(
            "%s read %08x, model %08x", reg_name(addr), values[addr], sb.read(addr)));
    end
  end
  if (part != parts - 1) begin
    finish_test();
    return;
  end

  // back to the defaults, then counters and automatic masks with something in them
  start_reset();
  write_reg(ADDR_AUTOMASK_CTRL, 32'h0102_0020);
  for (int c = 0; c < NUM_LINES; c += 29) front.stuck_high[c] = 1'b1;
  chamber.noise_per_million = 3000;
  chamber.noise_on = 1;
  traffic(200, 30);
  front.stuck_high = '0;
  drain();
  for (int w = 0; w < MASK_WORDS; w++) begin
    expect_reg(ADDR_AUTOMASK + w);
    read_reg(ADDR_AUTOMASK + w, value);
    u_jtag.reg_write(ADDR_AUTOMASK + w, value & 32'h5555_5555);
    wait_bx(2);
    expect_reg(ADDR_AUTOMASK + w);
  end
  // counter clears
  begin
    int counter_first[4] = '{
        ADDR_CNT_PRETRIG,
        ADDR_CNT_GLITCH,
        ADDR_CNT_TRIADS,
        ADDR_CNT_TRANSITIONS
    };
    int counter_count[4] = '{6, 16, NUM_CFEBS, 8 * NUM_CFEBS};
    foreach (counter_first[r]) begin
      expect_block(counter_first[r], counter_count[r]);
      data.delete();
      for (int i = 0; i < counter_count[r]; i++) data.push_back($urandom());
      u_jtag.reg_write_block(counter_first[r], data);
      wait_bx(2);
      u_jtag.reg_read_block(counter_first[r], counter_count[r], data);
      foreach (data[i]) begin
        check(data[i] === 32'h0, $sformatf(
              "%s read %08x after its clear", reg_name(counter_first[r] + i), data[i]));
        check(data[i] === sb.read(counter_first[r] + i), $sformatf(
              "%s read %08x, model %08x",
              reg_name(
                  counter_first[r] + i
              ),
              data[i],
              sb.read(
                  counter_first[r] + i
              )
              ));
      end
    end
  end
  finish_test();
endtask

`define LIA_CLCT_TB_FIELD(reg_name, field, shift, width) \
    fields.push_back('{`"reg_name`", `"field`", shift, width})

typedef struct {
  string register;
  string field;
  int shift;
  int width;
} header_field_t;

// the software header against the register map typed from the specification
task automatic test_clct_header();
  header_field_t fields[$];
  longint header_value[string];
  string path = "sw/lia_clct_regs.h";
  string line;
  int file;
  int named = 0;
  int registers[string];

  registers["ID"] = ADDR_ID;
  registers["SCRATCH"] = ADDR_SCRATCH;
  registers["STATUS"] = ADDR_STATUS;
  registers["COMMAND"] = ADDR_COMMAND;
  registers["INPUT_CTRL"] = ADDR_INPUT_CTRL;
  registers["AUTOMASK_CTRL"] = ADDR_AUTOMASK_CTRL;
  registers["TRIG_CTRL"] = ADDR_TRIG_CTRL;
  registers["FAST_CTRL"] = ADDR_FAST_CTRL;
  registers["ORBIT"] = ADDR_ORBIT;
  registers["CFEB_CTRL"] = ADDR_CFEB_CTRL;
  registers["PATTERN"] = ADDR_PATTERN;
  registers["HOT_MASK"] = ADDR_HOT_MASK;
  registers["AUTOMASK"] = ADDR_AUTOMASK;
  registers["CNT_PRETRIG"] = ADDR_CNT_PRETRIG;
  registers["CNT_CLCT"] = ADDR_CNT_CLCT;
  registers["CNT_SKIPPED"] = ADDR_CNT_SKIPPED;
  registers["CNT_BX0_ERROR"] = ADDR_CNT_BX0_ERROR;
  registers["CNT_UPSET"] = ADDR_CNT_UPSET;
  registers["CNT_AUTOMASKED"] = ADDR_CNT_AUTOMASKED;
  registers["CNT_GLITCH"] = ADDR_CNT_GLITCH;
  registers["CNT_TOO_WIDE"] = ADDR_CNT_TOO_WIDE;
  registers["CNT_TRIADS"] = ADDR_CNT_TRIADS;
  registers["CNT_TRANSITIONS"] = ADDR_CNT_TRANSITIONS;

  `LIA_CLCT_TB_FIELD(ID, REVISION, 0, 8);
  `LIA_CLCT_TB_FIELD(ID, NUM_CFEBS, 8, 8);
  `LIA_CLCT_TB_FIELD(ID, SIGNATURE, 16, 16);
  `LIA_CLCT_TB_FIELD(STATUS, BX0_ERROR, 0, 1);
  `LIA_CLCT_TB_FIELD(STATUS, UPSET, 1, 1);
  `LIA_CLCT_TB_FIELD(COMMAND, CLEAR_UPSET, 0, 1);
  `LIA_CLCT_TB_FIELD(INPUT_CTRL, PERSISTENCE, 0, 4);
  `LIA_CLCT_TB_FIELD(AUTOMASK_CTRL, WINDOW, 0, 16);
  `LIA_CLCT_TB_FIELD(AUTOMASK_CTRL, HOT_THRESHOLD, 16, 6);
  `LIA_CLCT_TB_FIELD(AUTOMASK_CTRL, ENABLE, 24, 1);
  `LIA_CLCT_TB_FIELD(TRIG_CTRL, PRETRIG_THRESHOLD, 0, 3);
  `LIA_CLCT_TB_FIELD(TRIG_CTRL, PRETRIG_MIN_PATTERN, 4, 3);
  `LIA_CLCT_TB_FIELD(TRIG_CTRL, VALID_THRESHOLD, 8, 3);
  `LIA_CLCT_TB_FIELD(TRIG_CTRL, VALID_MIN_PATTERN, 12, 3);
  `LIA_CLCT_TB_FIELD(TRIG_CTRL, DRIFT_DELAY, 16, 4);
  `LIA_CLCT_TB_FIELD(TRIG_CTRL, GHOST_DISTANCE, 20, 3);
  `LIA_CLCT_TB_FIELD(FAST_CTRL, STROBE_MIN_WIDTH, 0, 4);
  `LIA_CLCT_TB_FIELD(FAST_CTRL, STROBE_MAX_WIDTH, 4, 4);
  `LIA_CLCT_TB_FIELD(FAST_CTRL, AUTO_RESYNC, 8, 1);
  `LIA_CLCT_TB_FIELD(ORBIT, LENGTH, 0, 12);
  `LIA_CLCT_TB_FIELD(ORBIT, BXN_OFFSET, 16, 12);
  `LIA_CLCT_TB_FIELD(CFEB_CTRL, SAMPLE_PHASE, 0, 3);
  `LIA_CLCT_TB_FIELD(CFEB_CTRL, BX_DELAY, 4, 3);
  `LIA_CLCT_TB_FIELD(CFEB_CTRL, ENABLE, 8, 1);
  `LIA_CLCT_TB_FIELD(PATTERN, MASK, 0, 11);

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
    if ($sscanf(line, "#define %s %s", name, value) < 2) continue;
    if (value.len() > 1 && (value[value.len()-1] == "u" || value[value.len()-1] == "U"))
      value = value.substr(0, value.len() - 2);
    if (value.len() > 2 && (value.substr(0, 1) == "0x" || value.substr(0, 1) == "0X")) begin
      bit [31:0] hex = value.substr(2, value.len() - 1).atohex();
      header_value[name] = {32'h0, hex};
    end else if (value.len() > 0 && value[0] >= "0" && value[0] <= "9")
      header_value[name] = longint'(value.atoi());
  end
  $fclose(file);
  check(header_value.size() > 40, $sformatf(
        "only %0d numeric defines in %s", header_value.size(), path));

  // every register address under a name that ends in REG_<register>
  foreach (registers[register]) begin
    bit found = 0;
    string suffix = {"REG_", register};
    foreach (header_value[name])
    if (name.len() >= suffix.len() && name.substr(
            name.len() - suffix.len(), name.len() - 1
        ) == suffix) begin
      found = 1;
      check(header_value[name] == longint'(registers[register]), $sformatf(
            "%s is %0h in the header, %0h in the specification",
            name,
            header_value[name],
            registers[register]
            ));
    end
    check(found, $sformatf("no address of %s in the header", register));
  end

  // the IDCODE and the ID register's fixed fields
  begin
    bit have_idcode = 0;
    foreach (header_value[name])
    if (name.len() >= 6 && name.substr(
            name.len() - 6, name.len() - 1
        ) == "IDCODE" && !(name.len() >= 9 && name.substr(
            name.len() - 9, name.len() - 1
        ) == "IR_IDCODE")) begin
      have_idcode = 1;
      check(header_value[name] == longint'(IDCODE), $sformatf(
            "%s is %0h, the specification has %0h", name, header_value[name], IDCODE));
    end
    check(have_idcode, "no IDCODE in the header");
  end

  // field shifts, masks and widths
  foreach (fields[i]) begin
    string stem = {fields[i].register, "_", fields[i].field, "_"};
    bit [31:0] mask = ((33'h1 << fields[i].width) - 1) << fields[i].shift;
    bit have_shift = 0;
    bit have_mask = 0;
    foreach (header_value[name]) begin
      int at = name.len() - stem.len();
      bit shift_name = name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_SHIFT";
      bit mask_name = name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_MASK";
      bit bits_name = name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_BITS";
      int tail = shift_name ? 5 : (mask_name || bits_name) ? 4 : 0;
      if (tail == 0) continue;
      at = name.len() - tail - stem.len();
      if (at < 0 || name.substr(at, at + stem.len() - 1) != stem) continue;
      if (at > 0 && name[at-1] != "_") continue;
      named++;
      if (shift_name) begin
        have_shift = 1;
        check(header_value[name] == longint'(fields[i].shift), $sformatf(
              "%s is %0d, the specification has %0d", name, header_value[name], fields[i].shift));
      end
      if (mask_name) begin
        have_mask = 1;
        check(header_value[name] == longint'(mask), $sformatf(
              "%s is %0h, the specification has %0h", name, header_value[name], mask));
      end
      if (bits_name)
        check(header_value[name] == longint'(fields[i].width), $sformatf(
              "%s is %0d, the specification has %0d", name, header_value[name], fields[i].width));
    end
    check(have_shift && have_mask, $sformatf(
          "field %s.%s has no shift or mask in the header", fields[i].register, fields[i].field));
  end
  $display("FIGURE clct_header_fields %0d", named);
  finish_test();
endtask

// every counter of the register map with its events, against the model and in part directly
task automatic test_clct_counters();
  bit [31:0] value;
  write_reg(ADDR_AUTOMASK_CTRL, 32'h0104_0040);
  // glitches and too-wide pulses of each strobe
  for (int i = 0; i < 3; i++) begin
    int strobe = (i == 0) ? STROBE_BX0 : (i == 1) ? STROBE_BC_RESET : STROBE_RESYNC;
    strobes.pulse(strobe, 8 * int'(current_bx() + 4) + 2, 1);
    strobes.pulse(strobe, 8 * int'(current_bx() + 8) + 3, 9);
    wait_bx(12);
  end
  // a BX0 in a BX where the counter does not expect it
  strobes.nominal(STROBE_BX0, int'(current_bx()) + 5, 0, 2, 4);
  wait_bx(10);
  chamber.noise_per_million = 2000;
  chamber.noise_on = 1;
  front.stuck_high[5] = 1'b1;
  chamber.hot_percent[NUM_LINES-3] = 60;
  traffic(300, 30);
  front.stuck_high = '0;
  // hot detection off and the automatic masks cleared, so that the slot tracks below all count
  write_reg(ADDR_AUTOMASK_CTRL, 32'h0100_0400);
  for (int w = 0; w < MASK_WORDS; w++) u_jtag.reg_write(ADDR_AUTOMASK + w, '1);
  // a lowered drift delay loses pre-triggers into CNT_SKIPPED
  write_reg(ADDR_INPUT_CTRL, 32'd9);
  for (int i = 0; i < 40; i++) begin
    track_at(current_bx() + 5, slot_key(current_bx() + 5), 4);
    wait_bx(1);
  end
  fork
    write_reg(ADDR_TRIG_CTRL, {trig_ctrl[31:20], 4'd0, trig_ctrl[15:0]});
    for (int i = 0; i < 260; i++) begin
      track_at(current_bx() + 5, slot_key(current_bx() + 5), 4);
      wait_bx(1);
    end
  join
  drain();
  expect_block(ADDR_CNT_PRETRIG, 6);
  expect_block(ADDR_CNT_GLITCH, 16);
  expect_block(ADDR_CNT_TRIADS, NUM_CFEBS);
  expect_block(ADDR_CNT_TRANSITIONS, 8 * NUM_CFEBS);
  read_reg(ADDR_CNT_CLCT, value);
  check(value == 32'(sb.clcts_since_reset), $sformatf(
        "CNT_CLCT %0d, %0d CLCTs seen on o_clct", value, sb.clcts_since_reset));
  read_reg(ADDR_CNT_SKIPPED, value);
  check(value > 0, "CNT_SKIPPED still zero after lowering the drift delay under traffic");
  read_reg(ADDR_CNT_BX0_ERROR, value);
  check(value > 0, "CNT_BX0_ERROR still zero after a misplaced BX0");
  read_reg(ADDR_CNT_AUTOMASKED, value);
  check(value > 0, "CNT_AUTOMASKED still zero after a stuck and a hot line");
  read_reg(ADDR_CNT_GLITCH + STROBE_BX0, value);
  check(value > 0, "CNT_GLITCH of BX0 still zero");
  read_reg(ADDR_CNT_TOO_WIDE + STROBE_RESYNC, value);
  check(value > 0, "CNT_TOO_WIDE of resync still zero");
  finish_test(1);
endtask

// fast control under traffic
task automatic test_clct_fast();
  bit [31:0] status;
  // the new length must lie above the BX counter when it takes effect
  write_reg(ADDR_ORBIT, {4'h0, 12'd7, 4'h0, 12'd400});
  fork
    traffic(1300, 30);
    begin
      strobes.nominal(STROBE_BC_RESET, int'(current_bx()) + 20);
      wait_bx(60);
      // BX0 where the counter does not expect it, then resync
      strobes.nominal(STROBE_BX0, int'(current_bx()) + 10);
      wait_bx(200);
      // of two BX0 in successive BX at least one is out of place
      strobes.nominal(STROBE_BX0, int'(current_bx()) + 10);
      strobes.nominal(STROBE_BX0, int'(current_bx()) + 11);
      wait_bx(40);
      read_reg(ADDR_STATUS, status);
      check(status === sb.read(ADDR_STATUS), $sformatf(
            "STATUS %08x, model %08x", status, sb.read(ADDR_STATUS)));
      check(status[0] === 1'b1, $sformatf("STATUS %08x without the BX0 error flag", status));
      strobes.nominal(STROBE_RESYNC, int'(current_bx()) + 10);
      wait_bx(40);
      read_reg(ADDR_STATUS, status);
      check(status[0] === 1'b0, $sformatf(
            "STATUS %08x keeps the BX0 error flag after resync", status));
      // automatic resync after two BX0 one orbit apart
      write_reg(ADDR_FAST_CTRL, 32'h0000_0162);
      strobes.nominal(STROBE_BX0, int'(current_bx()) + 13);
      strobes.nominal(STROBE_BX0, int'(current_bx()) + 13 + 400);
      wait_bx(450);
      strobes.nominal(STROBE_BC_RESET, int'(current_bx()) + 10);
      strobes.nominal(STROBE_BX0, int'(current_bx()) + 10);
    end
  join
  drain();
  expect_reg(ADDR_STATUS);
  expect_reg(ADDR_CNT_BX0_ERROR);
  for (int i = 0; i < NUM_STROBES; i++) expect_reg(ADDR_CNT_GLITCH + i);
  finish_test(1);
endtask

// One round on an orbit of 27 with offset 1, as fast_candidate_round of the anode testbench, with a
// track in every BX. The CLCTs carry the BXN of their pre-trigger BX, output BX less d + 6.
task automatic clct_candidate_round(int lead, int bx0_phase, int resync_phase);
  localparam int ORBIT = 27;
  localparam int OFFSET = 1;
  longint reset_bx = current_bx() + 8;
  longint first = reset_bx + 32;
  int count = (lead == ORBIT) ? 3 : 2;
  longint realign = first + (count - 1) * ORBIT;
  longint last = realign + 30;
  longint errors = longint'(sb.model.fast.bx0_errors);
  int realignments = sb.model.fast.realignments;
  int unaligned = (OFFSET + 32) % ORBIT;
  int checked = 0;
  int after = 0;

  // strobes and tracks
  strobes.nominal(STROBE_BC_RESET, int'(reset_bx), $urandom_range(7, 0));
  for (int i = 0; i < count; i++) strobes.nominal(STROBE_BX0, int'(first + i * ORBIT), bx0_phase);
  strobes.nominal(STROBE_RESYNC, int'(first + lead), resync_phase);
  while (current_bx() < last) begin
    track_at(current_bx() + 5, slot_key(current_bx() + 5));
    wait_bx(1);
  end
  wait_bx(drift_delay() + 20);

  // counter by the specification
  for (int i = 0; i < count; i++) begin
    lia_ref_fast_pkg::lia_ref_bx_t rec;
    int bxn = (i == count - 1) ? OFFSET : unaligned;
    check(sb.model.fast.get_bx(int'(first + i * ORBIT), rec) && rec.bxn == bxn, $sformatf(
          "resync lead %0d: model BXN %0d in the BX of BX0 %0d, specification %0d",
          lead,
          rec.bxn,
          i,
          bxn
          ));
  end
  check(
      sb.model.fast.realignments == realignments + 1, $sformatf(
      "resync lead %0d: model realigned %0d times", lead, sb.model.fast.realignments - realignments
      ));
  check(longint'(sb.model.fast.bx0_errors) == errors + count, $sformatf(
        "resync lead %0d: model counted %0d BX0 errors", lead, sb.model.fast.bx0_errors - errors));

  // bxn field of every CLCT pre-triggered since the BC reset
  foreach (sb.seen[bx]) begin
    clct_word_t word = sb.seen[bx];
    longint pretrig = bx - drift_delay() - CLCT_OUTPUT_DELAY;
    longint anchor = (pretrig >= realign) ? realign : reset_bx;
    int due = int'((OFFSET + pretrig - anchor) % ORBIT);
    if (pretrig < reset_bx || pretrig > last) continue;
    for (int i = 0; i < 2; i++) begin
      clct_t clct = (i == 0) ? word.clct0 : word.clct1;
      if (!clct.valid) continue;
      checked++;
      if (pretrig >= realign) after++;
      check(int'(clct.bxn) == due, $sformatf(
            "resync lead %0d: CLCT of BX %0d with bxn %0d, specification %0d",
            lead,
            pretrig,
            clct.bxn,
            due
            ));
    end
  end
  check(after > 0 && checked > after, $sformatf(
        "resync lead %0d: %0d CLCTs checked, %0d after the realignment", lead, checked, after));
endtask

// auto resync with a resync in the BX of a mismatching BX0, before it, and in the BX of the next
task automatic test_clct_fast_resync_bx0_candidate();
  write_reg(ADDR_ORBIT, {4'h0, 12'd1, 4'h0, 12'd27});
  write_reg(ADDR_FAST_CTRL, 32'h0000_0162);
  clct_candidate_round(0, 1, 6);
  clct_candidate_round(0, 6, 1);
  clct_candidate_round(-1, $urandom_range(7, 0), $urandom_range(7, 0));
  clct_candidate_round(-2, $urandom_range(7, 0), $urandom_range(7, 0));
  clct_candidate_round(27, $urandom_range(7, 0), $urandom_range(7, 0));
  drain();
  expect_reg(ADDR_STATUS);
  expect_reg(ADDR_CNT_BX0_ERROR);
  finish_test(1);
endtask

// upset targets
localparam int UPSET_SCRATCH = 0;
localparam int UPSET_INPUT_CTRL = 1;
localparam int UPSET_AUTOMASK_CTRL = 2;
localparam int UPSET_TRIG_CTRL = 3;
localparam int UPSET_FAST_CTRL = 4;
localparam int UPSET_ORBIT = 5;
localparam int UPSET_CFEB_CTRL = 8;
localparam int UPSET_PATTERN = 16;
localparam int UPSET_HOT_MASK = 48;
localparam int UPSET_PHASE = 64;
localparam int UPSET_BXN = 65;
localparam int UPSET_BX_FREE = 66;
localparam int UPSET_DATING = 67;
localparam int UPSET_CANDIDATE = 68;
localparam int UPSET_AUTOMASK = 69;

int upset_target = -1;
int upset_copy = 0;
int upset_bit = 0;
int upset_width = 0;
int upset_cycle = -1;
bit upset_taken = 0;
bit upset_repaired = 0;
logic [MAX_LINES-1:0] upset_value;

function automatic int control_width(int target);
  case (target)
    UPSET_PHASE: return $bits(dut.u_fast.u_phase.u_copy_a.copy_r);
    UPSET_BXN: return $bits(dut.u_fast.u_bxn.u_copy_a.copy_r);
    UPSET_BX_FREE: return $bits(dut.u_fast.u_bx_free.u_copy_a.copy_r);
    UPSET_DATING: return $bits(dut.u_fast.u_dating.u_copy_a.copy_r);
    UPSET_CANDIDATE: return $bits(dut.u_fast.u_cand.u_copy_a.copy_r);
    default: return $bits(dut.u_input.u_automask.u_automask.u_copy_a.copy_r);
  endcase
endfunction

function automatic string control_name(int target);
  case (target)
    UPSET_PHASE: return "phase counter";
    UPSET_BXN: return "BX counter";
    UPSET_BX_FREE: return "fast control u_bx_free";
    UPSET_DATING: return "fast control u_dating";
    UPSET_CANDIDATE: return "resync candidate";
    default: return "automatic mask";
  endcase
endfunction

// register address of a configuration target
function automatic int target_addr(int target);
  if (target >= UPSET_HOT_MASK) return ADDR_HOT_MASK + target - UPSET_HOT_MASK;
  if (target >= UPSET_PATTERN)
    return ADDR_PATTERN + 8 * ((target - UPSET_PATTERN) / NUM_LAYERS) +
        (target - UPSET_PATTERN) % NUM_LAYERS;
  if (target >= UPSET_CFEB_CTRL) return ADDR_CFEB_CTRL + target - UPSET_CFEB_CTRL;
  case (target)
    UPSET_SCRATCH: return ADDR_SCRATCH;
    UPSET_INPUT_CTRL: return ADDR_INPUT_CTRL;
    UPSET_AUTOMASK_CTRL: return ADDR_AUTOMASK_CTRL;
    UPSET_TRIG_CTRL: return ADDR_TRIG_CTRL;
    UPSET_FAST_CTRL: return ADDR_FAST_CTRL;
    default: return ADDR_ORBIT;
  endcase
endfunction

function automatic void config_targets(output int targets[$]);
  targets.delete();
  for (int t = UPSET_SCRATCH; t <= UPSET_ORBIT; t++) targets.push_back(t);
  for (int f = 0; f < NUM_CFEBS; f++) targets.push_back(UPSET_CFEB_CTRL + f);
  for (int p = 0; p < NUM_PATTERNS * NUM_LAYERS; p++) targets.push_back(UPSET_PATTERN + p);
  for (int w = 0; w < MASK_WORDS; w++) targets.push_back(UPSET_HOT_MASK + w);
endfunction

// one copy flipped in one bit, checked one cycle later
task automatic upset_one(int target, int copy, int bit_index, string name);
  @(posedge clk);
  upset_copy = copy;
  upset_bit = bit_index;
  upset_taken = 0;
  upset_repaired = 0;
  upset_target = target;
  while (upset_target != -1) @(posedge clk);
  check(upset_taken, $sformatf("%s copy %0d not flipped by the force", name, copy));
  check(upset_repaired, $sformatf(
        "%s copy %s bit %0d upset in cycle %0d, copies differ in the next cycle",
        name,
        (copy == 0) ? "a" : (copy == 1) ? "b" : "c",
        bit_index % upset_width,
        upset_cycle
        ));
endtask

// tracks at the given chance per BX until traffic_running drops
bit traffic_running = 0;

task automatic traffic_while_running(int track_percent);
  while (traffic_running) begin
    if ($urandom_range(99, 0) < track_percent)
      track_at(current_bx() + 5, $urandom_range(NUM_HALF_STRIPS - 1, 0));
    wait_bx(1);
  end
endtask

// a value other than the reset value for every configuration register
function automatic bit [31:0] config_value(int addr);
  bit [31:0] sparse = $urandom() & $urandom() & $urandom() & $urandom();
  bit [10:0] flip;
  if (addr == ADDR_SCRATCH) return $urandom();
  if (addr == ADDR_INPUT_CTRL) return 32'($urandom_range(15, 7));
  if (addr == ADDR_AUTOMASK_CTRL)
    return {7'h0, 1'b1, 2'b0, 6'($urandom_range(40, 21)), 16'($urandom_range(2048, 1100))};
  if (addr == ADDR_TRIG_CTRL)
    return {
      9'h0,
      3'($urandom_range(7, 1)),
      4'($urandom_range(5, 3)),
      1'b0,
      3'($urandom_range(2, 0)),
      1'b0,
      3'($urandom_range(6, 4)),
      1'b0,
      3'($urandom_range(2, 1)),
      1'b0,
      3'($urandom_range(4, 2))
    };
  if (addr == ADDR_FAST_CTRL)
    return {23'h0, 1'($urandom_range(1, 0)), 4'($urandom_range(8, 7)), 4'($urandom_range(3, 1))};
  // the new orbit length lies above the BX counter when it takes effect
  if (addr == ADDR_ORBIT) return {4'h0, 12'($urandom()), 4'h0, 12'($urandom_range(3563, 3000))};
  if (addr >= ADDR_CFEB_CTRL && addr < ADDR_CFEB_CTRL + NUM_CFEBS)
    return {23'h0, 1'b1, 1'b0, 3'($urandom_range(3, 1)), 1'b0, 3'($urandom_range(7, 0))};
  if (addr >= ADDR_HOT_MASK && addr < ADDR_HOT_MASK + MASK_WORDS)
    return (sparse & line_word_mask(addr - ADDR_HOT_MASK)) | 32'h1;
  flip = 11'h1 << $urandom_range(10, 0);
  return 32'(spec_pattern((addr - ADDR_PATTERN) / 8, (addr - ADDR_PATTERN) % 8) ^ flip);
endfunction

// every register read against what was written and against the model
task automatic expect_written(bit [31:0] written[int]);
  int addrs[$];
  int first[$];
  int length[$];
  bit [31:0] values[int];
  foreach (written[addr]) addrs.push_back(addr);
  addrs.sort();
  address_runs(addrs, first, length);
  read_runs(first, length, values);
  foreach (written[addr]) begin
    bit [31:0] expected = written[addr] & spec_reg(addr).mask;
    check(values[addr] === expected, $sformatf(
          "%s read %08x after writing %08x, expected %08x",
          reg_name(
              addr
          ),
          values[addr],
          written[addr],
          expected
          ));
    check(values[addr] === sb.read(addr), $sformatf(
          "%s read %08x, model %08x", reg_name(addr), values[addr], sb.read(addr)));
  end
endtask

// one copy of every configuration register upset under traffic, each corrected and counted
task automatic test_clct_tmr_force();
  int targets[$];
  int addrs[$];
  int first[$];
  int length[$];
  bit [31:0] written[int];
  bit [31:0] data[$];
  bit [31:0] status;
  int copy = $urandom_range(2, 0);
  int upsets = 0;

  config_targets(targets);
  foreach (targets[i]) addrs.push_back(target_addr(targets[i]));
  addrs.sort();
  address_runs(addrs, first, length);
  foreach (first[r]) begin
    data.delete();
    for (int i = 0; i < length[r]; i++) begin
      written[first[r]+i] = config_value(first[r] + i);
      data.push_back(written[first[r]+i]);
      note_write(first[r] + i, written[first[r]+i]);
    end
    u_jtag.reg_write_block(first[r], data);
  end
  wait_bx(2);
  expect_written(written);

  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  traffic(60, 25);
  targets.shuffle();
  traffic_running = 1;
  fork
    traffic_while_running(25);
    begin
      foreach (targets[i]) begin
        int addr = target_addr(targets[i]);
        repeat ($urandom_range(60, 5)) @(posedge clk);
        upset_one(targets[i], copy, $urandom_range(31, 0), reg_name(addr));
        sb.upsets(1);
        upsets++;
        copy = (copy + 1) % 3;
        if (upsets % 9 == 0) begin
          read_reg(ADDR_CNT_UPSET, status);
          check(status === 32'(upsets), $sformatf("CNT_UPSET %0d after %0d upsets", status, upsets
                ));
        end
      end
      traffic_running = 0;
    end
  join
  drain();
  expect_written(written);
  expect_reg(ADDR_CNT_UPSET);
  read_reg(ADDR_CNT_UPSET, status);
  check(status === 32'(upsets), $sformatf(
        "CNT_UPSET %0d after %0d single-cycle upsets", status, upsets));
  expect_reg(ADDR_STATUS);
  read_reg(ADDR_STATUS, status);
  check(status[1] === 1'b1, $sformatf("STATUS %08x without the upset flag", status));
  u_jtag.reg_write(ADDR_COMMAND, 32'h1);
  wait_bx(3);
  read_reg(ADDR_STATUS, status);
  check(status[1] === 1'b0, $sformatf("STATUS %08x keeps the upset flag after its clear", status));
  expect_reg(ADDR_STATUS);
  traffic(40, 25);
  drain();
  $display("FIGURE clct_tmr_force_upsets %0d", upsets);
  finish_test(1);
endtask

// one copy of the phase and BX counters, the other fast-control state and the automatic mask bits
// upset under traffic, each repaired in a cycle and not counted, with no change at the outputs
task automatic test_clct_tmr_control();
  int targets[6] = '{
      UPSET_PHASE,
      UPSET_BXN,
      UPSET_BX_FREE,
      UPSET_DATING,
      UPSET_CANDIDATE,
      UPSET_AUTOMASK
  };
  int masked_lines[$];
  bit [31:0] status;
  int upsets = 0;

  // stuck lines masked by the hot detection, so that mask upsets meet set and clear bits
  write_reg(ADDR_AUTOMASK_CTRL, 32'h0104_0400);
  write_reg(ADDR_FAST_CTRL, 32'h0000_0162);
  for (int c = $urandom_range(40, 0); c < NUM_LINES; c += 41) front.stuck_high[c] = 1'b1;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  traffic(200, 25);
  front.stuck_high = '0;
  for (int c = 0; c < NUM_LINES; c++)
    if (((sb.read(ADDR_AUTOMASK + c / 32) >> (c % 32)) & 32'h1) != 0) masked_lines.push_back(c);
  check(masked_lines.size() > 0, "no line masked by the hot detection");

  // a stray BX0 leaves an automatic resync candidate behind
  strobes.nominal(STROBE_BX0, int'(current_bx()) + 10);
  traffic(30, 25);

  traffic_running = 1;
  fork
    traffic_while_running(25);
    begin
      foreach (targets[u]) begin
        int width = control_width(targets[u]);
        int flips = (targets[u] == UPSET_AUTOMASK) ? 16 : width;
        for (int i = 0; i < flips; i++) begin
          int bit_index = i;
          if (targets[u] == UPSET_AUTOMASK && i % 2 == 0 && masked_lines.size() > 0) begin
            masked_lines.shuffle();
            bit_index = masked_lines[0];
          end else if (targets[u] == UPSET_AUTOMASK) begin
            bit_index = $urandom_range(width - 1, 0);
          end
          repeat ($urandom_range(90, 5)) @(posedge clk);
          upset_one(targets[u], $urandom_range(2, 0), bit_index, control_name(targets[u]));
          upsets++;
        end
      end
      traffic_running = 0;
    end
  join
  drain();
  expect_reg(ADDR_CNT_UPSET);
  read_reg(ADDR_CNT_UPSET, status);
  check(status === 32'h0, $sformatf("CNT_UPSET %0d after upsets of control state only", status));
  read_reg(ADDR_STATUS, status);
  check(status[1] === 1'b0, $sformatf("STATUS %08x has the upset flag after control upsets", status
        ));
  expect_reg(ADDR_STATUS);
  expect_block(ADDR_AUTOMASK, MASK_WORDS);
  expect_block(ADDR_CNT_PRETRIG, 6);
  $display("FIGURE clct_tmr_control_upsets %0d", upsets);
  finish_test(1);
endtask

// random settings, static masks and the shadow model
task automatic test_clct_random();
  int off = $urandom_range(NUM_CFEBS - 1, 0);
  bit [MAX_LINES-1:0] masked = '0;
  bit [31:0] words[MASK_WORDS];
  foreach (words[w]) words[w] = '0;
  for (int i = 0; i < 12; i++) begin
    int c = $urandom_range(NUM_LINES - 1, 0);
    words[c/32][c%32] = 1'b1;
  end
  for (int c = 0; c < NUM_LINES; c++)
    masked[c] = words[c/32][c%32] || (NUM_CFEBS > 1 && c / CFEB_LINES == off);
  // the shadow model must be on before the reset ends, so that it takes cycle 0 too
  sb.shadow_on   = 1;
  sb.shadow_zero = masked;
  start_reset();
  write_reg(ADDR_INPUT_CTRL, 32'($urandom_range(15, 3)));
  if (NUM_CFEBS > 1) write_reg(ADDR_CFEB_CTRL + off, 32'h0);
  foreach (words[w]) if (words[w] != 0) write_reg(ADDR_HOT_MASK + w, words[w]);
  wait_bx(4);
  chamber.noise_per_million = 5000;
  chamber.noise_on = 1;
  for (int i = 0; i < 6; i++) begin
    int cfeb = $urandom_range(NUM_CFEBS - 1, 0);
    traffic(150, 40);
    // a pattern layer, the persistence and the timing of an enabled CFEB change under traffic too
    write_reg(ADDR_PATTERN + 8 * $urandom_range(NUM_PATTERNS - 1, 0) + $urandom_range(5, 0),
              32'($urandom_range(11'h7FF, 1)));
    write_reg(ADDR_INPUT_CTRL, 32'($urandom_range(15, 3)));
    if (NUM_CFEBS == 1 || cfeb != off)
      write_reg(ADDR_CFEB_CTRL + cfeb, {
                23'h0, 1'b1, 1'b0, 3'($urandom_range(3, 0)), 1'b0, 3'($urandom_range(7, 0))});
    write_reg(ADDR_TRIG_CTRL, {
              9'h0,
              3'($urandom_range(7, 0)),
              4'($urandom_range(5, 0)),
              1'b0,
              3'($urandom_range(2, 0)),
              1'b0,
              3'($urandom_range(6, 3)),
              1'b0,
              3'($urandom_range(2, 0)),
              1'b0,
              3'($urandom_range(4, 2))
              });
  end

  // The ghost distance is raised to 7 for validation BX v, with a straight track validated in
  // v - 1 and another 7 half-strips away validated in v, so that the look-back reaches across the
  // change. Seven half-strips keep each track out of the other key's patterns.
  calibrate_writes();
  for (int i = 0; i < 4; i++) begin
    longint at;
    longint pair[2];
    int key;
    int cfebs[2];
    write_reg(ADDR_TRIG_CTRL, {trig_ctrl[31:23], 3'($urandom_range(6, 0)), trig_ctrl[19:0]});
    do begin
      key = $urandom_range(NUM_HALF_STRIPS - 8, 0);
      cfebs[0] = key / CFEB_HALF_STRIPS;
      cfebs[1] = (key + 7) / CFEB_HALF_STRIPS;
    end while (NUM_CFEBS > 1 && (cfebs[0] == off || cfebs[1] == off));
    at = current_bx() + 220;
    for (int t = 0; t < 2; t++) pair[t] = at - 5 + t - drift_delay() - aligned_bx(0, cfebs[t]);
    fork
      write_at(ADDR_TRIG_CTRL, {trig_ctrl[31:23], 3'd7, trig_ctrl[19:0]}, at);
      for (int t = 0; t < 2; t++) begin
        wait_until_bx(pair[t] - 5);
        track_at(pair[t], key + 7 * t, 4);
      end
    join
    wait_bx(20);
  end
  drain();
  $display("FIGURE clct_random_look_back_after_change %0d", sb.model.look_back_after_change);
  finish_test(1);
endtask

`include "tests_clct_targets.svh"

task automatic run_test(string name);
  forget_settings();
  start_reset(12);
  // each test in a process of its own, as in the anode testbench
  case (name)
    "clct_smoke":
    fork
      test_clct_smoke();
    join
    "clct_seams":
    fork
      test_clct_seams();
    join
    "clct_ghosts":
    fork
      test_clct_ghosts();
    join
    "clct_triads":
    fork
      test_clct_triads();
    join
    "clct_phase":
    fork
      test_clct_phase();
    join
    "clct_cr1_delay":
    fork
      test_clct_cr1_delay();
    join
    "clct_cr1_reset":
    fork
      test_clct_cr1_reset();
    join
    "clct_cr2_enable":
    fork
      test_clct_cr2_enable();
    join
    "clct_cr3_drift":
    fork
      test_clct_cr3_drift();
    join
    "clct_reset_mid":
    fork
      test_clct_reset_mid();
    join
    "clct_trst_mid":
    fork
      test_clct_trst_mid();
    join
    "clct_tmr_force":
    fork
      test_clct_tmr_force();
    join
    "clct_tmr_control":
    fork
      test_clct_tmr_control();
    join
    "clct_registers":
    fork
      test_clct_registers();
    join
    "clct_header":
    fork
      test_clct_header();
    join
    "clct_counters":
    fork
      test_clct_counters();
    join
    "clct_fast":
    fork
      test_clct_fast();
    join
    "clct_fast_resync_bx0_candidate":
    fork
      test_clct_fast_resync_bx0_candidate();
    join
    "clct_random":
    fork
      test_clct_random();
    join
    "clct_latency":
    fork
      test_clct_latency();
    join
    "clct_efficiency":
    fork
      test_clct_efficiency();
    join
    "clct_noise_rate":
    fork
      test_clct_noise_rate();
    join
    "clct_robustness":
    fork
      test_clct_robustness();
    join
    default: begin
      bit handled;
      clct_upsets_test(name, handled);
      if (handled) return;
      clct_counter_boundary_test(name, handled);
      if (handled) return;
      clct_hardening_test(name, handled);
      if (handled) return;
      $display("TEST %s FAILED: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
