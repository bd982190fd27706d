// single-copy upsets of the fast control filters, sticky flags, TAP and automatic masking detection

// the configuration upset flag of the anode
`define LIA_TB_ALCT_UPSET_FLAG dut.u_cfg.u_regs.u_write.u_upset.u_flag

localparam int FORCE_STROBE_STATE = 20;
localparam int FORCE_STROBE_ACCEPT = 25;
localparam int FORCE_STROBE_EVENTS = 30;
localparam int FORCE_SEEN = 35;
localparam int FORCE_BX0_FLAG = 36;
localparam int FORCE_UPSET_FLAG = 37;
localparam int FORCE_TAP_STATE = 38;
localparam int FORCE_TAP_IR = 39;
localparam int FORCE_TAP_SHIFT_COUNT = 40;
localparam int FORCE_TAP_ADDRESS = 41;
localparam int FORCE_TAP_TCK = 42;
localparam int FORCE_WINDOW = 43;
localparam int FORCE_COUNT = 44;
localparam int FORCE_SEEN_LOW = 45;
localparam int FORCE_RECORD = 46;
localparam int FORCE_BX0_PULSE = 47;
localparam int FORCE_BX_STROBE = 48;
localparam int TAP_SYNC_UNIT = 50;

localparam int STATUS_BX0_ERROR = 7;
localparam int H2_BX0_ERROR = 2;
localparam int H2_UPSET = 3;
localparam logic [3:0] TAP_RUN_TEST_IDLE = 4'd1;
localparam logic [3:0] TAP_EXIT1_DR = 4'd5;

`LIA_TB_FLIP_AGENT(FORCE_STROBE_STATE + 0, dut.u_fast.g_strobe[0].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_STATE + 1, dut.u_fast.g_strobe[1].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_STATE + 2, dut.u_fast.g_strobe[2].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_STATE + 3, dut.u_fast.g_strobe[3].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_STATE + 4, dut.u_fast.g_strobe[4].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_ACCEPT + 0, dut.u_fast.g_strobe[0].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_ACCEPT + 1, dut.u_fast.g_strobe[1].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_ACCEPT + 2, dut.u_fast.g_strobe[2].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_ACCEPT + 3, dut.u_fast.g_strobe[3].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_ACCEPT + 4, dut.u_fast.g_strobe[4].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_EVENTS + 0, dut.u_fast.g_strobe[0].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_EVENTS + 1, dut.u_fast.g_strobe[1].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_EVENTS + 2, dut.u_fast.g_strobe[2].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_EVENTS + 3, dut.u_fast.g_strobe[3].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(FORCE_STROBE_EVENTS + 4, dut.u_fast.g_strobe[4].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(FORCE_SEEN, dut.u_fast.u_seen)
`LIA_TB_FLIP_AGENT(FORCE_BX0_FLAG, dut.u_fast.u_bx0_error_flag)
`LIA_TB_FLIP_AGENT(FORCE_UPSET_FLAG, `LIA_TB_ALCT_UPSET_FLAG)
`LIA_TB_FLIP_AGENT(FORCE_TAP_STATE, dut.u_cfg.u_access.u_tap.u_state)
`LIA_TB_FLIP_AGENT(FORCE_TAP_IR, dut.u_cfg.u_access.u_tap.u_ir)
`LIA_TB_FLIP_AGENT(FORCE_TAP_SHIFT_COUNT, dut.u_cfg.u_access.u_tap.u_shift_count)
`LIA_TB_FLIP_AGENT(FORCE_TAP_ADDRESS, dut.u_cfg.u_access.u_tap.u_address)
`LIA_TB_FLIP_AGENT(FORCE_TAP_TCK, dut.u_cfg.u_access.u_tap.u_tck)
`LIA_TB_FLIP_AGENT(FORCE_WINDOW, dut.u_input.u_automask.u_window)
`LIA_TB_DEPOSIT_AGENT(FORCE_SEEN_LOW, dut.u_input.u_automask.seen_low_r)
`LIA_TB_FLIP_AGENT(FORCE_RECORD, dut.u_fast.u_record)
`LIA_TB_FLIP_AGENT(FORCE_BX0_PULSE, dut.u_fast.u_bx0_error)
`LIA_TB_FLIP_AGENT(FORCE_BX_STROBE, dut.u_fast.u_bx_strobe)

`include "lia_tb_tap_sync.svh"

// The counts of every channel are one packed vector wider than the request value, so they are
// deposited whole from a value of their own.
logic [6*MAX_CHANNELS-1:0] count_request_value;
logic [6*MAX_CHANNELS-1:0] count_deposit_value;
always @(force_requests)
  if (force_request_unit == FORCE_COUNT && force_request_action == FORCE_DEPOSIT) begin
    count_deposit_value = count_request_value;
    force dut.u_input.u_automask.count_r =
        count_deposit_value[$bits(dut.u_input.u_automask.count_r)-1:0];
    release dut.u_input.u_automask.count_r;
  end

`define LIA_TB_HARD_COPIES(path) \
    begin \
      copies[0] = MAX_CHANNELS'(path.u_copy_a.copy_r); \
      copies[1] = MAX_CHANNELS'(path.u_copy_b.copy_r); \
      copies[2] = MAX_CHANNELS'(path.u_copy_c.copy_r); \
      width = $bits(path.u_copy_a.copy_r); \
    end

// the three copies of a forced register and its width
function automatic void hard_copies(int unit, output logic [MAX_CHANNELS-1:0] copies[3],
                                    output int width);
  copies = '{default: '0};
  width  = 0;
  case (unit)
    FORCE_STROBE_STATE + 0: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[0].u_strobe.u_state)
    FORCE_STROBE_STATE + 1: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[1].u_strobe.u_state)
    FORCE_STROBE_STATE + 2: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[2].u_strobe.u_state)
    FORCE_STROBE_STATE + 3: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[3].u_strobe.u_state)
    FORCE_STROBE_STATE + 4: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[4].u_strobe.u_state)
    FORCE_STROBE_ACCEPT + 0: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[0].u_strobe.u_accept)
    FORCE_STROBE_ACCEPT + 1: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[1].u_strobe.u_accept)
    FORCE_STROBE_ACCEPT + 2: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[2].u_strobe.u_accept)
    FORCE_STROBE_ACCEPT + 3: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[3].u_strobe.u_accept)
    FORCE_STROBE_ACCEPT + 4: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[4].u_strobe.u_accept)
    FORCE_STROBE_EVENTS + 0: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[0].u_strobe.u_events)
    FORCE_STROBE_EVENTS + 1: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[1].u_strobe.u_events)
    FORCE_STROBE_EVENTS + 2: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[2].u_strobe.u_events)
    FORCE_STROBE_EVENTS + 3: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[3].u_strobe.u_events)
    FORCE_STROBE_EVENTS + 4: `LIA_TB_HARD_COPIES(dut.u_fast.g_strobe[4].u_strobe.u_events)
    FORCE_SEEN: `LIA_TB_HARD_COPIES(dut.u_fast.u_seen)
    FORCE_BX0_FLAG: `LIA_TB_HARD_COPIES(dut.u_fast.u_bx0_error_flag)
    FORCE_UPSET_FLAG: `LIA_TB_HARD_COPIES(`LIA_TB_ALCT_UPSET_FLAG)
    FORCE_TAP_STATE: `LIA_TB_HARD_COPIES(dut.u_cfg.u_access.u_tap.u_state)
    FORCE_TAP_IR: `LIA_TB_HARD_COPIES(dut.u_cfg.u_access.u_tap.u_ir)
    FORCE_TAP_SHIFT_COUNT: `LIA_TB_HARD_COPIES(dut.u_cfg.u_access.u_tap.u_shift_count)
    FORCE_TAP_ADDRESS: `LIA_TB_HARD_COPIES(dut.u_cfg.u_access.u_tap.u_address)
    FORCE_TAP_TCK: `LIA_TB_HARD_COPIES(dut.u_cfg.u_access.u_tap.u_tck)
    FORCE_WINDOW: `LIA_TB_HARD_COPIES(dut.u_input.u_automask.u_window)
    FORCE_RECORD: `LIA_TB_HARD_COPIES(dut.u_fast.u_record)
    FORCE_BX0_PULSE: `LIA_TB_HARD_COPIES(dut.u_fast.u_bx0_error)
    FORCE_BX_STROBE: `LIA_TB_HARD_COPIES(dut.u_fast.u_bx_strobe)
    default: ;
  endcase
endfunction

function automatic bit hard_agree(int unit);
  logic [MAX_CHANNELS-1:0] copies[3];
  int width;
  hard_copies(unit, copies, width);
  return copies[0] === copies[1] && copies[1] === copies[2];
endfunction

function automatic int hard_width(int unit);
  logic [MAX_CHANNELS-1:0] copies[3];
  int width;
  hard_copies(unit, copies, width);
  return width;
endfunction

function automatic string hard_name(int unit);
  string strobe_names[NUM_STROBES] = '{"BX0", "BC reset", "L1A", "resync", "test pulse"};
  if (unit >= FORCE_STROBE_STATE && unit < FORCE_STROBE_STATE + NUM_STROBES)
    return {strobe_names[unit-FORCE_STROBE_STATE], " filter state"};
  if (unit >= FORCE_STROBE_ACCEPT && unit < FORCE_STROBE_ACCEPT + NUM_STROBES)
    return {strobe_names[unit-FORCE_STROBE_ACCEPT], " accept"};
  if (unit >= FORCE_STROBE_EVENTS && unit < FORCE_STROBE_EVENTS + NUM_STROBES)
    return {strobe_names[unit-FORCE_STROBE_EVENTS], " filter events"};
  case (unit)
    FORCE_SEEN: return "dating register";
    FORCE_BX0_FLAG: return "BX0 error flag";
    FORCE_UPSET_FLAG: return "upset flag";
    FORCE_TAP_STATE: return "TAP state";
    FORCE_TAP_IR: return "TAP instruction";
    FORCE_TAP_SHIFT_COUNT: return "TAP shift count";
    FORCE_TAP_ADDRESS: return "TAP address";
    FORCE_TAP_TCK: return "TAP TCK edge detector";
    FORCE_WINDOW: return "automatic mask half-window";
    FORCE_RECORD: return "BX record";
    FORCE_BX0_PULSE: return "BX0 error pulse";
    FORCE_BX_STROBE: return "BX strobe";
    default: return $sformatf("unit %0d", unit);
  endcase
endfunction

// one copy given a value in the current cycle, which must be after a falling clock edge
task automatic hard_deposit(int unit, int copy, logic [MAX_CHANNELS-1:0] value, output int at);
  `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_FLIP, value)
  at = cycle;
  #1;
endtask

// one bit of one copy inverted in the current cycle
task automatic hard_flip_now(int unit, int copy, int bit_index, output int at);
  logic [MAX_CHANNELS-1:0] copies[3];
  int width;
  hard_copies(unit, copies, width);
  upset_value = copies[copy];
  upset_value[bit_index%width] = !upset_value[bit_index%width];
  hard_deposit(unit, copy, upset_value, at);
endtask

// The flipped copy must agree with the others one clock edge later.
task automatic hard_expect_corrected(int unit, int copy, int at);
  @(negedge clk);
  check(hard_agree(unit), $sformatf(
        "%s copy %0d upset in cycle %0d not corrected in the next cycle", hard_name(unit), copy, at));
endtask

task automatic hard_at_cycle(int target);
  do @(negedge clk); while (cycle < target);
endtask

function automatic bit hard_fast_agree();
  bit agree = `LIA_TB_FAST_AGREE;
  for (int s = 0; s < NUM_STROBES; s++) begin
    agree &= hard_agree(FORCE_STROBE_STATE + s);
    agree &= hard_agree(FORCE_STROBE_ACCEPT + s);
    agree &= hard_agree(FORCE_STROBE_EVENTS + s);
  end
  return agree && hard_agree(FORCE_SEEN) && hard_agree(FORCE_BX0_FLAG);
endfunction

// every counter read through READ_INC blocks against the model
task automatic hard_expect_counters();
  int addrs[$];
  int firsts[$];
  int lengths[$];
  u_sb.regs.counter_addresses(addrs);
  address_runs(addrs, firsts, lengths);
  foreach (firsts[r]) begin
    bit [31:0] data[$];
    u_jtag.reg_read_block(firsts[r], lengths[r], data);
    foreach (data[w]) begin
      int addr = firsts[r] + w;
      check(data[w] === u_sb.counter_expected(addr), $sformatf(
            "%s read %0d, model %0d", u_sb.regs.name(addr), data[w], u_sb.counter_expected(addr)));
    end
  end
endtask

// received events whose H2 carries the flag bit given
function automatic int hard_events_flagged(int first, int flag_bit);
  int flagged = 0;
  for (int i = first; i < u_sb.dut_events.size(); i++)
    if (u_sb.dut_events[i].size() > 2 && u_sb.dut_events[i][2][flag_bit]) flagged++;
  return flagged;
endfunction

// a strobe pulse of the given width accepted, when wide enough, at the sample phase of BX bx
function automatic int hard_strobe(int strobe, int bx, int phase, int width);
  int start = 8 * bx + phase - (min_width() - 1);
  strobes.pulse(strobe, start, width);
  return start;
endfunction

// fast control: filter states, accepts, filter events and the dating register
int strobe_last_high[NUM_STROBES] = '{default: -1000};
always @(negedge clk) begin
  if (bx0) strobe_last_high[STROBE_BX0] = cycle;
  if (bc_reset) strobe_last_high[STROBE_BC_RESET] = cycle;
  if (l1a) strobe_last_high[STROBE_L1A] = cycle;
  if (resync) strobe_last_high[STROBE_RESYNC] = cycle;
  if (test_pulse) strobe_last_high[STROBE_TEST_PULSE] = cycle;
end

localparam int FAST_ORBIT = 64;
localparam int FAST_BXN_OFFSET = 5;

int fast_flips = 0;
int fast_flips_filtering = 0;
int fast_wrong_bx0 = 0;
int fast_bx0_rounds = 0;

// a strobe for one round, kept clear of the random L1As and BX0 at the right count unless asked
task automatic fast_round_strobe(int strobe, bit wrong_count, int width, output int start,
                                 output int bx);
  int phase = $urandom_range(7, 0);
  bx = current_bx() + 4;
  if (strobe == STROBE_BX0) begin
    bx = bx_with_bxn(FAST_BXN_OFFSET, 4);
    if (wrong_count) begin
      bx += $urandom_range(FAST_ORBIT - 2, 1);
      fast_wrong_bx0++;
    end
  end
  while (!strobes.quiet(strobe, 8 * bx - 24, 8 * bx + 32))
    bx += (strobe == STROBE_BX0 && !wrong_count) ? FAST_ORBIT : 1;
  start = hard_strobe(strobe, bx, phase, width);
endtask

// One copy of a strobe's filter state inverted in one bit, from a few samples before its pulse
// reaches the filter to after the filter has returned to idle.
task automatic fast_state_round(int strobe, int copy, bit with_strobe);
  int unit = FORCE_STROBE_STATE + strobe;
  int width = $urandom_range(9, 1);
  int start;
  int bx;
  int at;
  logic [MAX_CHANNELS-1:0] idle[3];
  logic [MAX_CHANNELS-1:0] now[3];
  int bits;
  if (strobe == STROBE_BX0 || strobe == STROBE_L1A) width = $urandom_range(9, 3);
  if (with_strobe) begin
    if (strobe == STROBE_BX0) fast_bx0_rounds++;
    fast_round_strobe(strobe, strobe == STROBE_BX0 && fast_bx0_rounds % 3 == 2, width, start, bx);
    hard_at_cycle(start - 1);
    hard_copies(unit, idle, bits);
    hard_at_cycle(start + $urandom_range(width + min_width() + 8, 0));
    hard_copies(unit, now, bits);
    if (now[(copy+1)%3] !== idle[(copy+1)%3]) fast_flips_filtering++;
  end else begin
    hard_at_cycle(cycle + $urandom_range(60, 1));
    hard_copies(unit, now, bits);
  end
  hard_flip_now(unit, copy, $urandom_range(bits - 1, 0), at);
  hard_expect_corrected(unit, copy, at);
  fast_flips++;
endtask

// One copy's accept set for one cycle with no strobe near, or cleared in the cycle of an accept.
task automatic fast_accept_round(int strobe, int copy, bit to_high);
  int unit = FORCE_STROBE_ACCEPT + strobe;
  int at = -1;
  int start;
  int bx;
  logic [MAX_CHANNELS-1:0] copies[3];
  int bits;
  if (to_high) begin
    for (int i = 0; i < 400 && at < 0; i++) begin
      @(negedge clk);
      hard_copies(unit, copies, bits);
      if (copies[0] === '0 && copies[1] === '0 && copies[2] === '0 &&
          cycle - strobe_last_high[strobe] > 24 && strobes.quiet(strobe, cycle, cycle + 24))
        hard_deposit(unit, copy, 1, at);
    end
  end else begin
    fast_round_strobe(strobe, 0, $urandom_range(6, min_width()), start, bx);
    hard_at_cycle(start);
    for (int i = 0; i < 40 && at < 0; i++) begin
      @(negedge clk);
      hard_copies(unit, copies, bits);
      if (copies[copy] === 1) hard_deposit(unit, copy, 0, at);
    end
  end
  check(at >= 0, $sformatf("%s copy %0d never %s", hard_name(unit), copy, to_high ?
                           "idle with the strobe quiet" : "high after its strobe"));
  if (at < 0) return;
  hard_expect_corrected(unit, copy, at);
  fast_flips++;
endtask

// One bit of one copy of the dating register inverted in the phase given, with or without a strobe
// of that bit accepted in the BX.
task automatic fast_seen_round(int strobe, int copy, int phase, bit with_strobe);
  int start;
  int bx;
  int at;
  if (with_strobe) begin
    fast_round_strobe(strobe, 0, 4, start, bx);
    hard_at_cycle(8 * bx + phase + 8 * $urandom_range(1, 0));
  end else begin
    hard_at_cycle(cycle + 1);
    while (cycle % 8 != phase || cycle - strobe_last_high[strobe] <= 24 ||
           !strobes.quiet(strobe, cycle, cycle + 8))
      @(negedge clk);
  end
  hard_flip_now(FORCE_SEEN, copy, strobe, at);
  hard_expect_corrected(FORCE_SEEN, copy, at);
  fast_flips++;
endtask

// one copy of a strobe's glitch and too-wide pulses inverted in one bit, at times during a glitch
task automatic fast_events_round(int strobe, int copy);
  int unit = FORCE_STROBE_EVENTS + strobe;
  int start;
  int bx;
  int at;
  if ($urandom_range(1, 0) == 1 && strobe != STROBE_BX0 && strobe != STROBE_L1A) begin
    fast_round_strobe(strobe, 0, $urandom_range(min_width() - 1, 1), start, bx);
    hard_at_cycle(start + $urandom_range(6, 0));
  end else begin
    hard_at_cycle(cycle + $urandom_range(30, 1));
  end
  hard_flip_now(unit, copy, $urandom_range(1, 0), at);
  hard_expect_corrected(unit, copy, at);
  fast_flips++;
endtask

// Every strobe under tracks and L1As, BX0 mostly at the right count after BC resets, test pulses
// firing the injector, resyncs that load a nonzero L1A offset. One copy of a filter state, an
// accept, a filter event or the dating register is upset in each round.
task automatic test_fast_strobe_upsets();
  bit [31:0] status;
  int rounds = 80;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_FAST_CTRL, 32'h0000_0073);
  write_reg(u_sb.regs.ADDR_ORBIT, {4'h0, 12'(FAST_BXN_OFFSET), 4'h0, 12'(FAST_ORBIT)});
  write_reg(u_sb.regs.ADDR_L1A_OFFSET, 32'h0000_0321);
  write_reg(u_sb.regs.ADDR_INJECT_CTRL, 32'h0000_0155);
  traffic(10, 20, 5);
  strobe_at(STROBE_BC_RESET, current_bx() + 3, 2);
  traffic(8, 20, 5);

  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      for (int round = 0; round < rounds; round++) begin
        int kind = round % 5;
        int strobe = (round / 5) % NUM_STROBES;
        int copy = $urandom_range(2, 0);
        // L1As while busy would be lost, which hides nothing but weakens the event checks
        if (strobe == STROBE_L1A && busy) strobe = STROBE_TEST_PULSE;
        case (kind)
          0, 1: fast_state_round(strobe, copy, kind == 0 || round % 10 == 6);
          2: fast_accept_round(strobe, copy, round % 10 == 2);
          3: fast_seen_round(strobe, copy, (round / 5) % 8, round % 10 == 3);
          default: fast_events_round(strobe, copy);
        endcase
        // a BC reset now and then, dated before the next BX0 is placed
        if (round % 9 == 4) strobe_at(STROBE_BC_RESET, current_bx() + 3, $urandom_range(7, 0));
        wait_bx($urandom_range(8, 6));
      end
      upsets_traffic_on = 0;
    end
  join
  drain();

  check(hard_fast_agree(), "fast control copies differ at the end");
  check(u_sb.fast.bx0_errors == fast_wrong_bx0, $sformatf(
        "model counted %0d BX0 errors for %0d BX0s sent at a wrong count",
        u_sb.fast.bx0_errors,
        fast_wrong_bx0
        ));
  check(u_sb.fast.accepted[STROBE_BX0] >= 6 && u_sb.fast.accepted[STROBE_BC_RESET] >= 6,
        $sformatf("model accepted %0d BX0s and %0d BC resets", u_sb.fast.accepted[STROBE_BX0],
                  u_sb.fast.accepted[STROBE_BC_RESET]));
  check(fast_flips_filtering >= 10, $sformatf(
        "only %0d of %0d filter state upsets while a strobe was filtered",
        fast_flips_filtering,
        fast_flips
        ));
  hard_expect_counters();
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_BX0_ERROR] === u_sb.fast.flag() && status[STATUS_UPSET] === 1'b0, $sformatf(
        "STATUS %08x, model BX0 error flag %b", status, u_sb.fast.flag()));
  $display("fast control upsets: %0d, %0d of the filter states while filtering, %0d wrong BX0s",
           fast_flips, fast_flips_filtering, fast_wrong_bx0);
  finish_test(1, 1);
endtask

// One copy of a sticky flag set for one cycle while it is clear, in rounds that alternate between a
// random cycle and a cycle within three BX of an L1A's dating.
task automatic flag_copy_rounds(int unit, int rounds);
  for (int round = 0; round < rounds; round++) begin
    int copy = round % 3;
    int at;
    logic [MAX_CHANNELS-1:0] copies[3];
    int bits;
    if (round % 2 == 0 && !busy) begin
      int bx = current_bx() + 4;
      while (!strobes.quiet(STROBE_L1A, 8 * bx - 24, 8 * bx + 32)) bx++;
      l1a_at(bx, $urandom_range(7, 0));
      hard_at_cycle(8 * bx + $urandom_range(23, 0));
    end else begin
      hard_at_cycle(cycle + $urandom_range(60, 5));
    end
    hard_copies(unit, copies, bits);
    check(copies[copy] === '0, $sformatf("%s copy %0d set before its upset", hard_name(unit), copy));
    hard_deposit(unit, copy, 1, at);
    hard_expect_corrected(unit, copy, at);
    wait_bx($urandom_range(6, 1));
  end
endtask

// the BX0 error flag set in one copy, then a real BX0 error and a resync
task automatic test_fast_bx0_flag_upset();
  bit [31:0] status;
  int before_error;
  int at;
  int bx;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_ORBIT, 32'h0000_00C8);
  traffic(20, 20, 5);
  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      flag_copy_rounds(FORCE_BX0_FLAG, 18);
      upsets_traffic_on = 0;
    end
  join
  traffic(60, 20, 0);
  check(u_sb.fast.flag() == 0, "model BX0 error flag set before the real error");
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_BX0_ERROR] === 1'b0, $sformatf(
        "STATUS %08x has the BX0 error flag after single-copy upsets", status));
  before_error = u_sb.dut_events.size();
  check(before_error >= 6, $sformatf("only %0d events before the real BX0 error", before_error));
  check(hard_events_flagged(0, H2_BX0_ERROR) == 0, $sformatf(
        "%0d of %0d events carry the BX0 error flag after single-copy upsets",
        hard_events_flagged(
            0, H2_BX0_ERROR
        ),
        before_error
        ));

  // a real BX0 at a wrong count sets the flag, and one copy cleared leaves it set
  bx = current_bx() + 3;
  if (predicted_bxn(bx) == 0) bx++;
  strobe_at(STROBE_BX0, bx, 3);
  traffic(12, 20, 10);
  check(u_sb.fast.flag() == 1 && u_sb.fast.bx0_errors == 1, $sformatf(
        "model flag %b and %0d BX0 errors after a BX0 at a wrong count",
        u_sb.fast.flag(),
        u_sb.fast.bx0_errors
        ));
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_BX0_ERROR] === 1'b1, $sformatf(
        "STATUS %08x without the BX0 error flag after a BX0 at a wrong count", status));
  @(negedge clk);
  hard_deposit(FORCE_BX0_FLAG, 1, 0, at);
  hard_expect_corrected(FORCE_BX0_FLAG, 1, at);
  for (int i = 0; i < 4; i++) l1a_at(current_bx() + 3 + 3 * i, i);
  traffic(16, 20, 0);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_BX0_ERROR] === 1'b1, $sformatf(
        "STATUS %08x lost the BX0 error flag after one copy was cleared", status));

  // a resync clears it, also for an L1A of its own BX
  bx = current_bx() + 3;
  strobe_at(STROBE_RESYNC, bx, 1);
  l1a_at(bx, 5);
  traffic(8, 20, 0);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_BX0_ERROR] === 1'b0, $sformatf(
        "STATUS %08x keeps the BX0 error flag after a resync", status));
  traffic(30, 20, 8);
  drain();
  check(hard_events_flagged(before_error, H2_BX0_ERROR) >= 4, $sformatf(
        "only %0d events carry the BX0 error flag of the real error",
        hard_events_flagged(
            before_error, H2_BX0_ERROR
        )
        ));
  check(hard_agree(FORCE_BX0_FLAG) && hard_fast_agree(), "fast control copies differ at the end");
  expect_counter(u_sb.regs.ADDR_CNT_BX0_ERROR);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  finish_test(1, 1);
endtask

// the configuration upset flag set in one copy, then a real correction and a clear
task automatic test_cfg_upset_flag_copy();
  bit [31:0] status;
  bit [31:0] count;
  int before_upset;
  int at;
  int copy;
  int bit_index;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_SCRATCH, $urandom() | 32'h1);
  traffic(20, 20, 5);
  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      flag_copy_rounds(FORCE_UPSET_FLAG, 18);
      upsets_traffic_on = 0;
    end
  join
  traffic(60, 20, 0);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_UPSET] === 1'b0, $sformatf(
        "STATUS %08x has the upset flag after single-copy upsets of the flag", status));
  read_reg(u_sb.regs.ADDR_CNT_UPSET, count);
  check(count === 32'h0, $sformatf("CNT_UPSET %0d after upsets of the flag alone", count));
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  before_upset = u_sb.dut_events.size();
  check(before_upset >= 6, $sformatf("only %0d events before the real upset", before_upset));
  check(hard_events_flagged(0, H2_UPSET) == 0, $sformatf(
        "%0d of %0d events carry the upset flag after single-copy upsets of the flag",
        hard_events_flagged(
            0, H2_UPSET
        ),
        before_upset
        ));

  // a correction of SCRATCH sets the flag and counts once; one copy of the flag cleared keeps it
  copy = $urandom_range(2, 0);
  bit_index = $urandom_range(31, 0);
  `LIA_TB_UPSET_ANY(FORCE_SCRATCH, dut.u_cfg.u_regs.u_scratch, 32, copy, bit_index, at)
  u_sb.upset_event(at, 1);
  for (int i = 0; i < 4; i++) l1a_at(current_bx() + 3 + 3 * i, i);
  traffic(16, 20, 0);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_UPSET] === 1'b1, $sformatf(
        "STATUS %08x without the upset flag after a correction", status));
  @(negedge clk);
  hard_deposit(FORCE_UPSET_FLAG, 2, 0, at);
  hard_expect_corrected(FORCE_UPSET_FLAG, 2, at);
  for (int i = 0; i < 4; i++) l1a_at(current_bx() + 3 + 3 * i, 7 - i);
  traffic(16, 20, 0);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_UPSET] === 1'b1, $sformatf(
        "STATUS %08x lost the upset flag after one copy was cleared", status));
  read_reg(u_sb.regs.ADDR_CNT_UPSET, count);
  check(count === 32'h1, $sformatf("CNT_UPSET %0d after one correction", count));
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);

  // the clear by command
  u_jtag.reg_write(u_sb.regs.ADDR_COMMAND, 32'h1 << u_sb.regs.COMMAND_CLEAR_UPSET);
  wait_bx(3);
  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_UPSET] === 1'b0, $sformatf(
        "STATUS %08x keeps the upset flag after its clear", status));
  traffic(30, 20, 8);
  drain();
  check(hard_events_flagged(before_upset, H2_UPSET) >= 6, $sformatf(
        "only %0d events carry the upset flag of the real correction",
        hard_events_flagged(
            before_upset, H2_UPSET
        )
        ));
  check(hard_agree(FORCE_UPSET_FLAG) && `LIA_TB_COPIES_AGREE(dut.u_cfg.u_regs.u_scratch),
        "upset flag or SCRATCH copies differ at the end");
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  expect_config(u_sb.regs.ADDR_SCRATCH);
  finish_test(1, 1);
endtask

// TAP: one copy of the state sent from Run-Test/Idle to Exit1-DR after a WRITE_INC, then random
// single-copy upsets of the state, instruction, shift count, address and TCK edge detector
int tap_flips = 0;
bit tap_accesses_done = 0;

task automatic tap_exit1_flip(int copy);
  logic [MAX_CHANNELS-1:0] copies[3];
  int bits;
  int at;
  @(negedge clk);
  hard_copies(FORCE_TAP_STATE, copies, bits);
  check(copies[copy] === MAX_CHANNELS'(TAP_RUN_TEST_IDLE) && u_jtag.dut_state == lia_tb_jtag::RTI,
        $sformatf(
        "TAP state copy %0d is %0d before the upset, reference in %s",
        copy,
        copies[copy],
        u_jtag.dut_state.name()
        ));
  hard_deposit(FORCE_TAP_STATE, copy, MAX_CHANNELS'(TAP_EXIT1_DR), at);
  hard_expect_corrected(FORCE_TAP_STATE, copy, at);
  hard_copies(FORCE_TAP_STATE, copies, bits);
  check(copies[copy] === MAX_CHANNELS'(TAP_RUN_TEST_IDLE), $sformatf(
        "TAP state copy %0d is %0d one edge after the upset", copy, copies[copy]));
  tap_flips++;
endtask

task automatic tap_exit1_round(int round);
  int words = 3 * NUM_SLICES;
  int length = $urandom_range(3, 1);
  int first = $urandom_range(words - length - 2, 0);
  int addr = u_sb.regs.ADDR_INJECT_PATTERN + first;
  int copy = round % 3;
  bit [31:0] data[$];
  bit [31:0] unused;
  bit [31:0] seen[$];

  // a known word after the block, then the block through WRITE_INC
  u_jtag.reg_write(addr + length, $urandom());
  for (int i = 0; i < length; i++) data.push_back($urandom());
  u_jtag.reg_write_block(addr, data);
  wait_bx(3);

  // the upset with TCK low, or with TCK high in an idle clock
  if (round % 2 == 0) begin
    repeat ($urandom_range(12, 1)) @(negedge clk);
    tap_exit1_flip(copy);
  end else begin
    bit tdo_bit;
    fork
      u_jtag.clock_bit(1'b0, 1'b1, tdo_bit);
      begin
        wait (jtag_tck === 1'b1);
        repeat ($urandom_range(6, 1)) @(negedge clk);
        tap_exit1_flip(copy);
      end
    join
  end
  repeat ($urandom_range(40, 1)) @(negedge clk);

  // the next access: a further WRITE_INC word, or a block read
  if (round % 4 < 2) begin
    int addrs[$];
    u_jtag.scan_dr(32, $urandom(), unused);
    wait_bx(3);
    for (int i = 0; i <= length + 1; i++) addrs.push_back(addr + i);
    expect_config_blocks(addrs);
  end else begin
    int addrs[$];
    for (int i = 0; i <= length; i++) addrs.push_back(addr + i);
    expect_config_blocks(addrs);
    u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, $urandom());
    wait_bx(3);
    expect_config(u_sb.regs.ADDR_SCRATCH);
  end
endtask

task automatic tap_random_accesses(int count);
  int words = 3 * NUM_SLICES;
  for (int i = 0; i < count; i++) begin
    int kind = $urandom_range(4, 0);
    int first = $urandom_range(words - 3, 0);
    int addrs[$];
    bit [31:0] data[$];
    bit [31:0] idcode;
    for (int w = 0; w < 3; w++) addrs.push_back(u_sb.regs.ADDR_INJECT_PATTERN + first + w);
    case (kind)
      0: begin
        u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, $urandom());
        wait_bx(3);
      end
      1: expect_config(u_sb.regs.ADDR_SCRATCH);
      2: begin
        for (int w = 0; w < 3; w++) data.push_back($urandom());
        u_jtag.reg_write_block(addrs[0], data);
        wait_bx(3);
      end
      3: expect_config_blocks(addrs);
      default: begin
        u_jtag.read_idcode(idcode);
        check(idcode === IDCODE_VALUE, $sformatf("IDCODE %08x under TAP upsets", idcode));
      end
    endcase
  end
  tap_accesses_done = 1;
endtask

task automatic tap_random_flips();
  int units[$] = '{
      FORCE_TAP_STATE, FORCE_TAP_IR, FORCE_TAP_SHIFT_COUNT, FORCE_TAP_ADDRESS, FORCE_TAP_TCK
  };
  while (!tap_accesses_done) begin
    int unit = units[$urandom_range(units.size() - 1, 0)];
    int copy = $urandom_range(2, 0);
    int at;
    repeat ($urandom_range(50, 3)) @(negedge clk);
    if (tap_accesses_done) break;
    hard_flip_now(unit, copy, $urandom_range(hard_width(unit) - 1, 0), at);
    hard_expect_corrected(unit, copy, at);
    tap_flips++;
  end
endtask

task automatic test_cfg_tap_state_upset();
  int addrs[$];
  chamber.noise_on = 1;
  traffic(20, 20, 5);
  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      for (int round = 0; round < 6; round++) tap_exit1_round(round);
      fork
        tap_random_accesses(8);
        tap_random_flips();
      join
      upsets_traffic_on = 0;
    end
  join
  drain(120);
  for (int w = 0; w < 3 * NUM_SLICES; w++) addrs.push_back(u_sb.regs.ADDR_INJECT_PATTERN + w);
  expect_config_blocks(addrs);
  expect_config(u_sb.regs.ADDR_SCRATCH);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  check(hard_agree(FORCE_TAP_STATE) && hard_agree(FORCE_TAP_IR) &&
        hard_agree(FORCE_TAP_SHIFT_COUNT) && hard_agree(FORCE_TAP_ADDRESS) &&
        hard_agree(FORCE_TAP_TCK) &&
        `LIA_TB_COPIES_AGREE(dut.u_cfg.u_access.u_tap.u_wr_req), "TAP copies differ at the end");
  check(tap_flips >= 30, $sformatf("only %0d TAP upsets", tap_flips));
  $display("TAP upsets: %0d", tap_flips);
  finish_test(1, 1);
endtask

// automatic masking detection: counts and low-seen bits deposited, the half-window upset
localparam int AUTOMASK_THRESHOLD = 5;
localparam int AUTOMASK_WINDOW = 32;
localparam int AUTOMASK_HALF = AUTOMASK_WINDOW / 2;
localparam int AUTOMASK_FIRST_BOUNDARY = 512;

bit automask_monitor_on = 0;
int automask_monitor_checks = 0;

// The mask of the block may follow the model's by up to four BX, and may never hold a bit that the
// model has not set by the BX before.
always @(negedge clk) begin
  if (automask_monitor_on && cycle % 8 == 4 && cycle >= 64) begin
    automatic int bx = cycle / 8;
    automatic bit [MAX_CHANNELS-1:0] mask = '0;
    automatic bit [MAX_CHANNELS-1:0] upper = u_sb.trigger.automask_state();
    automatic bit [MAX_CHANNELS-1:0] lower = '0;
    mask[NUM_CHANNELS-1:0] = dut.u_input.u_automask.u_automask.o_q;
    if (u_sb.trigger.automask_for_bx.exists(bx - 4)) lower = u_sb.trigger.automask_for_bx[bx-4];
    automask_monitor_checks++;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (mask[c] && !upper[c]) check(0, $sformatf("channel %0d masked, model has no mask", c));
      if (!mask[c] && lower[c])
        check(0, $sformatf("channel %0d not masked four BX after the model masked it", c));
    end
  end
end

// first BX of the next half-window boundary at or after bx, once the programmed window is in use
function automatic int automask_boundary(int bx);
  int boundary = AUTOMASK_FIRST_BOUNDARY;
  while (boundary < bx) boundary += AUTOMASK_HALF;
  return boundary;
endfunction

// quiet channels whose count is zero now, none of them among the channels given
function automatic void automask_quiet(int count, int avoid[$], ref int chosen[$]);
  bit [MAX_CHANNELS-1:0] masked = u_sb.trigger.automask_state();
  int candidates[$];
  chosen.delete();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    bit skip = masked[c] || dut.u_input.u_automask.count_r[c] != 0;
    foreach (avoid[i]) skip |= avoid[i] == c;
    if (!skip) candidates.push_back(c);
  end
  candidates.shuffle();
  for (int i = 0; i < count && i < candidates.size(); i++) chosen.push_back(candidates[i]);
endfunction

// One edge on each channel in BX bx, and the count of channel k set to the threshold less one in
// cycle 8 bx - 4 + k while it is still zero, so that one deposit falls just before the capture that
// counts the edge. The threshold less one has one bit set, so each deposit upsets one bit.
task automatic automask_count_round(int bx, int avoid[$], ref int used[$]);
  int channels[$];
  int made = 0;
  automask_quiet(32, avoid, channels);
  foreach (channels[k]) discriminator.add_pulse(channels[k], 8 * bx + 2, 8);
  hard_at_cycle(8 * bx - 5);
  foreach (channels[k]) begin
    logic [6*MAX_CHANNELS-1:0] counts = '0;
    int c = channels[k];
    @(negedge clk);
    if (dut.u_input.u_automask.count_r[c] != 0) continue;
    counts[$bits(dut.u_input.u_automask.count_r)-1:0] = dut.u_input.u_automask.count_r;
    counts[6*c+:6] = 6'(AUTOMASK_THRESHOLD - 1);
    count_request_value = counts;
    `LIA_TB_FORCE_REQUEST(FORCE_COUNT, 0, FORCE_DEPOSIT, '0)
    #1;
    check(dut.u_input.u_automask.count_r[c] == 6'(AUTOMASK_THRESHOLD - 1), $sformatf(
          "count of channel %0d reads %0d after its deposit", c, dut.u_input.u_automask.count_r[c]));
    used.push_back(c);
    made++;
  end
  check(made >= 10, $sformatf("only %0d counts deposited while zero", made));
  $display("counts of %0d channels deposited around the capture of BX %0d", made, bx);
endtask

// The low-seen bit of quiet channel k cleared in cycle 8 (boundary - 1) + k while it is set, over
// the last BX of a half-window and the two after it.
task automatic automask_seen_low_round(int boundary, int avoid[$], ref int used[$]);
  int channels[$];
  int made = 0;
  hard_at_cycle(8 * (boundary - 1) - 1);
  automask_quiet(24, avoid, channels);
  foreach (channels[k]) begin
    logic [MAX_CHANNELS-1:0] seen = '0;
    int c = channels[k];
    @(negedge clk);
    if (dut.u_input.u_automask.seen_low_r[c] !== 1'b1) continue;
    seen[NUM_CHANNELS-1:0] = dut.u_input.u_automask.seen_low_r;
    seen[c] = 1'b0;
    `LIA_TB_FORCE_REQUEST(FORCE_SEEN_LOW, 0, FORCE_DEPOSIT, seen)
    #1;
    check(dut.u_input.u_automask.seen_low_r[c] === 1'b0, $sformatf(
          "low-seen bit of channel %0d still set after its deposit", c));
    used.push_back(c);
    made++;
  end
  check(made >= 12, $sformatf("only %0d low-seen bits deposited while set", made));
  $display("low-seen bits of %0d channels cleared around the boundary at BX %0d", made, boundary);
endtask

task automatic automask_window_flips(int flips);
  for (int i = 0; i < flips; i++) begin
    int boundary = automask_boundary(current_bx() + 2);
    int copy = $urandom_range(2, 0);
    int at;
    if (i % 2 == 0) hard_at_cycle(8 * (boundary - 1) + $urandom_range(15, 0));
    else hard_at_cycle(cycle + $urandom_range(100, 1));
    hard_flip_now(FORCE_WINDOW, copy, $urandom_range(hard_width(FORCE_WINDOW) - 1, 0), at);
    hard_expect_corrected(FORCE_WINDOW, copy, at);
  end
endtask

function automatic int automask_first_masked(int channel, int from_bx);
  for (int bx = from_bx; bx < current_bx(); bx++)
    if (u_sb.trigger.automask_for_bx.exists(bx) && u_sb.trigger.automask_for_bx[bx][channel])
      return bx;
  return -1;
endfunction

task automatic test_input_automask_upset();
  int deposited[$];
  int bad[$];
  int hot;
  int stuck;
  int onset;
  bit [MAX_CHANNELS-1:0] masked;
  bit [31:0] words[$];
  chamber.noise_on = 1;
  // Bits are set only from the first boundary on, because the reset half-window of 512 BX is long
  // enough for tracks and noise to reach the low threshold.
  write_reg(u_sb.regs.ADDR_AUTOMASK_CTRL, {7'h0, 1'b0, 2'h0, 6'(AUTOMASK_THRESHOLD),
                                           16'(AUTOMASK_WINDOW)});
  hot = $urandom_range(NUM_CHANNELS - 1, 0);
  do stuck = $urandom_range(NUM_CHANNELS - 1, 0); while (stuck == hot);
  bad = '{hot, stuck};
  automask_monitor_on = 1;

  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      // the programmed half-window is in use from the first boundary of the reset value
      while (current_bx() < AUTOMASK_FIRST_BOUNDARY + 2) wait_bx(1);
      write_reg(u_sb.regs.ADDR_AUTOMASK_CTRL, {7'h0, 1'b1, 2'h0, 6'(AUTOMASK_THRESHOLD),
                                               16'(AUTOMASK_WINDOW)});
      for (int round = 0; round < 2; round++) begin
        int boundary = automask_boundary(current_bx() + 2);
        automask_count_round(boundary + 3 + 4 * round, bad, deposited);
        automask_seen_low_round(automask_boundary(current_bx() + 2), bad, deposited);
      end
      automask_window_flips(12);

      // a real hot and a real stuck channel
      onset = current_bx() + 5;
      chamber.add_bad(hot, lia_tb_chamber::BAD_HOT, onset);
      chamber.add_bad(stuck, lia_tb_chamber::BAD_STUCK, onset);
      wait_bx(AUTOMASK_WINDOW + 12);
      upsets_traffic_on = 0;
    end
  join
  chamber.bad.delete();
  discriminator.restart();
  drain(120);
  automask_monitor_on = 0;

  masked = u_sb.trigger.automask_state();
  check(masked[hot] && masked[stuck], $sformatf(
        "model masks hot channel %0d: %b, stuck channel %0d: %b", hot, masked[hot], stuck,
        masked[stuck]));
  check(u_sb.trigger.automasked_count == 2, $sformatf(
        "model masked %0d channels", u_sb.trigger.automasked_count));
  foreach (bad[i]) begin
    int first = automask_first_masked(bad[i], onset);
    check(first > onset && first <= onset + AUTOMASK_WINDOW, $sformatf(
          "model masks channel %0d from BX %0d, onset in BX %0d", bad[i], first, onset));
  end
  u_jtag.reg_read_block(u_sb.regs.ADDR_AUTOMASK, 3 * NUM_SLICES, words);
  foreach (words[w])
    check(words[w] === masked[32*w+:32], $sformatf(
          "AUTOMASK[%0d] read %08x, model %08x", w, words[w], masked[32*w+:32]));
  hard_expect_counters();
  check(hard_agree(FORCE_WINDOW) && `LIA_TB_COPIES_AGREE(dut.u_input.u_automask.u_automask),
        "automatic masking copies differ at the end");
  check(automask_monitor_checks > 500, $sformatf(
        "mask compared in %0d BX only", automask_monitor_checks));
  $display("automatic masking: %0d channels deposited, mask compared in %0d BX", deposited.size(),
           automask_monitor_checks);
  finish_test(1, 1);
endtask

// TAP synchronizers and instruction shift register

// A WRITE_INC burst, one more word through the same instruction, the address it leaves, and the
// words read back with the one after them, which no write reached.
task automatic sync_round(int round);
  int words = 3 * NUM_SLICES;
  int length = $urandom_range(4, 2);
  int first = $urandom_range(words - length - 2, 0);
  int addr = u_sb.regs.ADDR_INJECT_PATTERN + first;
  int addrs[$];
  bit [31:0] data[$];
  bit [31:0] unused;
  for (int i = 0; i < length; i++) data.push_back($urandom());
  sync_write_inc(addr, data);
  u_jtag.scan_dr(32, $urandom(), unused);
  sync_expect_address($sformatf("after %0d words through WRITE_INC", length + 1));
  sync_stopped_upsets(4);
  wait_bx(3);
  for (int i = 0; i <= length + 1; i++) addrs.push_back(addr + i);
  expect_config_blocks(addrs);
  if (round % 2 == 1) begin
    bit [31:0] idcode;
    u_jtag.read_idcode(idcode);
    check(idcode === IDCODE_VALUE, $sformatf("IDCODE %08x under synchronizer upsets", idcode));
  end
endtask

task automatic test_cfg_tap_sync_upset();
  int addrs[$];
  chamber.noise_on = 1;
  traffic(10, 20, 5);
  upsets_traffic_on = 1;
  sync_upsets_on = 1;
  fork
    upsets_traffic();
    sync_upsets();
    begin
      for (int round = 0; round < 4; round++) begin
        sync_round(round);
        case (round)
          0: sync_idle_edges(0, 12);
          1: sync_idle_edges(1, 12);
          2: begin
            sync_trst_pulse(0);
            sync_expect_address("after i_trst_n");
            sync_trst_pulse(1);
          end
          default: ;
        endcase
      end
      u_jtag.reg_write(u_sb.regs.ADDR_SCRATCH, $urandom());
      wait_bx(3);
      sync_upsets_on = 0;
      upsets_traffic_on = 0;
    end
  join
  drain(120);
  expect_config(u_sb.regs.ADDR_SCRATCH);
  expect_counter(u_sb.regs.ADDR_CNT_UPSET);
  expect_counter(u_sb.regs.ADDR_CNT_L1A);
  check(hard_agree(FORCE_TAP_STATE) && hard_agree(FORCE_TAP_IR) &&
        hard_agree(FORCE_TAP_SHIFT_COUNT) && hard_agree(FORCE_TAP_ADDRESS) &&
        hard_agree(FORCE_TAP_TCK) &&
        `LIA_TB_COPIES_AGREE(dut.u_cfg.u_access.u_tap.u_wr_req), "TAP copies differ at the end");
  sync_expect_done(100);
  finish_test(1, 1);
endtask

// BX record, BX0 error pulse and BX strobe
localparam int RECORD_L1A = 0;
localparam int RECORD_FLAG = 1;
localparam int RECORD_RESYNC = 2;
localparam int RECORD_BXN = 3;
localparam int RECORD_L1A_NUMBER = 4;
localparam int RECORD_BX_FREE = 5;
localparam int RECORD_BX0 = 6;
localparam int RECORD_BC_RESET = 7;
localparam int RECORD_TEST_PULSE = 8;
localparam int RECORD_FIELDS = 9;

typedef lia_common_pkg::bx_rec_t record_t;

int record_flips[RECORD_FIELDS][2];
int record_missed = 0;

function automatic record_t record_copy(int copy);
  logic [MAX_CHANNELS-1:0] copies[3];
  int width;
  hard_copies(FORCE_RECORD, copies, width);
  return record_t'(copies[copy][$bits(record_t)-1:0]);
endfunction

function automatic bit record_bit(record_t rec, int field);
  case (field)
    RECORD_L1A: return rec.l1a;
    RECORD_FLAG: return rec.bx0_error_flag;
    RECORD_RESYNC: return rec.resync;
    RECORD_BX0: return rec.bx0;
    RECORD_BC_RESET: return rec.bc_reset;
    RECORD_TEST_PULSE: return rec.test_pulse;
    default: return 1'b0;
  endcase
endfunction

// one bit of the field inverted
function automatic record_t record_flipped(record_t rec, int field);
  case (field)
    RECORD_L1A: rec.l1a = !rec.l1a;
    RECORD_FLAG: rec.bx0_error_flag = !rec.bx0_error_flag;
    RECORD_RESYNC: rec.resync = !rec.resync;
    RECORD_BXN: rec.bxn[$urandom_range($bits(rec.bxn) - 1, 0)] ^= 1'b1;
    RECORD_L1A_NUMBER: rec.l1a_number[$urandom_range($bits(rec.l1a_number) - 1, 0)] ^= 1'b1;
    RECORD_BX_FREE: rec.bx_free[$urandom_range($bits(rec.bx_free) - 1, 0)] ^= 1'b1;
    RECORD_BX0: rec.bx0 = !rec.bx0;
    RECORD_BC_RESET: rec.bc_reset = !rec.bc_reset;
    default: rec.test_pulse = !rec.test_pulse;
  endcase
  return rec;
endfunction

function automatic bit record_single_bit(int field);
  return field != RECORD_BXN && field != RECORD_L1A_NUMBER && field != RECORD_BX_FREE;
endfunction

// A strobe (or none, for a record without an L1A) placed a few BX ahead, then one copy of the
// record changed in the given phase of a BX whose record holds the strobe. A single-bit field is
// taken from the value opposite to the one given in all three copies.
task automatic record_round(int field, bit to_value, int phase, int strobe = -1);
  int bx = current_bx() + 4;
  int at = -1;
  int limit;
  if (strobe >= 0) begin
    if (strobe == STROBE_L1A) wait (!busy);
    bx = current_bx() + 4;
    while (!strobes.quiet(strobe, 8 * bx - 24, 8 * bx + 32) ||
           !strobes.quiet(STROBE_L1A, 8 * bx - 24, 8 * bx + 32))
      bx++;
    strobe_at(strobe, bx, $urandom_range(7, 0));
  end
  limit = 8 * (bx + 4) - cycle;
  for (int i = 0; i < limit && at < 0; i++) begin
    bit ready = 1;
    @(negedge clk);
    if (cycle % 8 != phase) continue;
    for (int copy = 0; copy < 3; copy++) begin
      record_t rec = record_copy(copy);
      if (strobe < 0) ready &= !rec.l1a;
      else if (strobe == STROBE_L1A) ready &= rec.l1a;
      else if (strobe == STROBE_RESYNC) ready &= rec.resync;
      else if (strobe == STROBE_BX0) ready &= rec.bx0;
      if (record_single_bit(field)) ready &= record_bit(rec, field) == !to_value;
    end
    if (ready) begin
      int copy = $urandom_range(2, 0);
      hard_deposit(FORCE_RECORD, copy, MAX_CHANNELS'(record_flipped(record_copy(copy), field)),
                   at);
      hard_expect_corrected(FORCE_RECORD, copy, at);
      record_flips[field][strobe >= 0]++;
    end
  end
  if (at < 0) begin
    record_missed++;
    $display("record field %0d never %0d in phase %0d with strobe %0d, up to cycle %0d", field,
             !to_value, phase, strobe, cycle);
  end
endtask

// one copy of a one-bit register set to the value given while all three hold the other one
task automatic pulse_round(int unit, bit to_value, int limit);
  int at = -1;
  for (int i = 0; i < limit && at < 0; i++) begin
    logic [MAX_CHANNELS-1:0] copies[3];
    int width;
    @(negedge clk);
    hard_copies(unit, copies, width);
    if (copies[0][0] === !to_value && copies[1][0] === !to_value && copies[2][0] === !to_value)
    begin
      int copy = $urandom_range(2, 0);
      hard_deposit(unit, copy, MAX_CHANNELS'(to_value), at);
      hard_expect_corrected(unit, copy, at);
    end
  end
  check(at >= 0, $sformatf("%s never %0d in all copies", hard_name(unit), !to_value));
endtask

// a BX0 at a wrong count, its error pulse cleared in one copy when asked
task automatic record_bx0_error(bit drop_pulse);
  int bx = current_bx() + 3;
  if (predicted_bxn(bx) == 0) bx++;
  strobe_at(STROBE_BX0, bx, 3);
  if (drop_pulse) pulse_round(FORCE_BX0_PULSE, 0, 8 * (bx + 4 - current_bx()));
  traffic(6, 20, 0);
endtask

task automatic strobe_flip(int phase);
  int copy = $urandom_range(2, 0);
  int at;
  do @(negedge clk); while (cycle % 8 != phase);
  hard_flip_now(FORCE_BX_STROBE, copy, 0, at);
  hard_expect_corrected(FORCE_BX_STROBE, copy, at);
endtask

task automatic test_fast_record_upset();
  bit [31:0] status;
  int fields[] = '{RECORD_BXN, RECORD_L1A_NUMBER, RECORD_BX_FREE, RECORD_BX0, RECORD_BC_RESET,
                   RECORD_TEST_PULSE};
  int flagged_before;
  chamber.noise_on = 1;
  write_reg(u_sb.regs.ADDR_ORBIT, 32'h0000_00C8);
  write_reg(u_sb.regs.ADDR_L1A_OFFSET, 32'h0000_0123);
  traffic(10, 20, 5);
  strobe_at(STROBE_BC_RESET, current_bx() + 3, 2);
  traffic(8, 20, 5);
  upsets_traffic_on = 1;
  fork
    upsets_traffic();
    begin
      // flag clear: extra L1A, flag and resync bits, lost L1A, other fields, pulses, strobe
      for (int phase = 0; phase < 8; phase++) begin
        record_round(RECORD_L1A, 1, phase);
        record_round(RECORD_L1A, 0, phase, STROBE_L1A);
        record_round(RECORD_FLAG, 1, phase, STROBE_L1A);
        record_round(RECORD_FLAG, 1, phase);
        record_round(RECORD_RESYNC, 1, phase, STROBE_L1A);
        record_round(RECORD_RESYNC, 1, phase);
        record_round(fields[phase%fields.size()], 1, phase, STROBE_L1A);
        record_round(fields[(phase+3)%fields.size()], 1, phase);
        pulse_round(FORCE_BX0_PULSE, 1, 40);
        strobe_flip(phase);
      end
      check(u_sb.fast.flag() == 0 && hard_events_flagged(0, H2_BX0_ERROR) == 0, $sformatf(
            "model flag %b and %0d events flagged before the real BX0 error", u_sb.fast.flag(),
            hard_events_flagged(0, H2_BX0_ERROR)));
      read_reg(u_sb.regs.ADDR_STATUS, status);
      check(status[STATUS_BX0_ERROR] === 1'b0, $sformatf(
            "STATUS %08x has the BX0 error flag after record upsets", status));

      // flag set: flag bit cleared, resync bit set, error pulses cleared
      record_bx0_error(0);
      flagged_before = u_sb.dut_events.size();
      for (int phase = 0; phase < 8; phase++) begin
        record_round(RECORD_FLAG, 0, phase, STROBE_L1A);
        record_round(RECORD_RESYNC, 1, phase, STROBE_L1A);
        record_round(RECORD_RESYNC, 1, phase);
        if (phase % 2 == 0) record_round(RECORD_FLAG, 0, phase);
        if (phase % 4 == 1) record_bx0_error(1);
      end
      read_reg(u_sb.regs.ADDR_STATUS, status);
      check(status[STATUS_BX0_ERROR] === 1'b1 && u_sb.fast.flag() == 1, $sformatf(
            "STATUS %08x, model flag %b after record upsets with the flag set", status,
            u_sb.fast.flag()));

      // real resyncs with their bit cleared in one copy
      for (int phase = 0; phase < 8; phase += 2) begin
        record_round(RECORD_RESYNC, 0, phase + $urandom_range(1, 0), STROBE_RESYNC);
        record_round(RECORD_FLAG, 1, phase, STROBE_L1A);
      end
      upsets_traffic_on = 0;
    end
  join
  drain();

  read_reg(u_sb.regs.ADDR_STATUS, status);
  check(status[STATUS_BX0_ERROR] === u_sb.fast.flag() && u_sb.fast.flag() == 0, $sformatf(
        "STATUS %08x, model BX0 error flag %b at the end", status, u_sb.fast.flag()));
  hard_expect_counters();
  check(u_sb.fast.bx0_errors == 3, $sformatf("model counted %0d BX0 errors, 3 were sent",
                                             u_sb.fast.bx0_errors));
  check(hard_events_flagged(flagged_before, H2_BX0_ERROR) >= 12, $sformatf(
        "only %0d events carry the BX0 error flag",
        hard_events_flagged(flagged_before, H2_BX0_ERROR)));
  check(record_missed == 0, $sformatf("%0d record upsets found no record to change",
                                      record_missed));
  check(record_flips[RECORD_L1A][0] == 8 && record_flips[RECORD_L1A][1] == 8 &&
        record_flips[RECORD_FLAG][1] == 20 && record_flips[RECORD_RESYNC][1] == 20 &&
        record_flips[RECORD_RESYNC][0] == 16, $sformatf(
        "record upsets: L1A %0d/%0d, flag %0d/%0d, resync %0d/%0d", record_flips[RECORD_L1A][0],
        record_flips[RECORD_L1A][1], record_flips[RECORD_FLAG][0], record_flips[RECORD_FLAG][1],
        record_flips[RECORD_RESYNC][0], record_flips[RECORD_RESYNC][1]));
  check(hard_fast_agree() && hard_agree(FORCE_RECORD) && hard_agree(FORCE_BX0_PULSE) &&
        hard_agree(FORCE_BX_STROBE), "fast control copies differ at the end");
  finish_test(1, 1);
endtask

task automatic hardening_test(string name, output bit handled);
  handled = 1;
  case (name)
    "fast_strobe_upsets":
    fork
      test_fast_strobe_upsets();
    join
    "fast_bx0_flag_upset":
    fork
      test_fast_bx0_flag_upset();
    join
    "cfg_upset_flag_copy":
    fork
      test_cfg_upset_flag_copy();
    join
    "cfg_tap_state_upset":
    fork
      test_cfg_tap_state_upset();
    join
    "input_automask_upset":
    fork
      test_input_automask_upset();
    join
    "cfg_tap_sync_upset":
    fork
      test_cfg_tap_sync_upset();
    join
    "fast_record_upset":
    fork
      test_fast_record_upset();
    join
    default: handled = 0;
  endcase
endtask
