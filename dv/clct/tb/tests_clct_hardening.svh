// upsets of the fast control filters, sticky flags, TAP and automatic mask detection

// force units, above those of the upset tests
localparam int HARDEN_STROBE_STATE = 20;
localparam int HARDEN_STROBE_ACCEPT = 25;
localparam int HARDEN_SEEN = 30;
localparam int HARDEN_BX0_FLAG = 31;
localparam int HARDEN_UPSET_FLAG = 32;
localparam int HARDEN_TAP_STATE = 33;
localparam int HARDEN_TAP_IR = 34;
localparam int HARDEN_TAP_SHIFT_COUNT = 35;
localparam int HARDEN_TAP_ADDRESS = 36;
localparam int HARDEN_WINDOW = 37;
localparam int HARDEN_TAP_TCK = 38;
localparam int HARDEN_COUNT = 40;
localparam int HARDEN_SEEN_LOW = 50;
localparam int HARDEN_STROBE_EVENTS = 60;
localparam int HARDEN_AUTOMASK = 65;
localparam int HARDEN_RECORD = 66;
localparam int HARDEN_BX0_PULSE = 67;
localparam int HARDEN_BX_STROBE = 68;
localparam int TAP_SYNC_UNIT = 70;

// quiet lines of CFEB 0, one per layer: distrip 0 for the count, 1 for the low-seen bit, 2 for the
// capture timing
localparam int HARDEN_QUIET_LINES = NUM_LAYERS;
localparam int HARDEN_TIMING_LINE = 2;
localparam int HARDEN_QUIET_KEY = 16;

localparam logic [3:0] HARDEN_RUN_TEST_IDLE = 4'd1;
localparam logic [3:0] HARDEN_EXIT1_DR = 4'd5;

for (genvar s = 0; s < NUM_STROBES; s++) begin : g_harden_strobe
  `LIA_TB_FLIP_AGENT(HARDEN_STROBE_STATE + s, dut.u_fast.g_strobe[s].u_strobe.u_state)
  `LIA_TB_FLIP_AGENT(HARDEN_STROBE_ACCEPT + s, dut.u_fast.g_strobe[s].u_strobe.u_accept)
end
`LIA_TB_FLIP_AGENT(HARDEN_SEEN, dut.u_fast.u_seen)
`LIA_TB_FLIP_AGENT(HARDEN_BX0_FLAG, dut.u_fast.u_bx0_error_flag)
`LIA_TB_FLIP_AGENT(HARDEN_UPSET_FLAG, dut.u_cfg.u_regs.u_write.u_upset.u_flag)
`LIA_TB_FLIP_AGENT(HARDEN_TAP_STATE, dut.u_cfg.u_access.u_tap.u_state)
`LIA_TB_FLIP_AGENT(HARDEN_TAP_IR, dut.u_cfg.u_access.u_tap.u_ir)
`LIA_TB_FLIP_AGENT(HARDEN_TAP_SHIFT_COUNT, dut.u_cfg.u_access.u_tap.u_shift_count)
`LIA_TB_FLIP_AGENT(HARDEN_TAP_ADDRESS, dut.u_cfg.u_access.u_tap.u_address)
`LIA_TB_FLIP_AGENT(HARDEN_TAP_TCK, dut.u_cfg.u_access.u_tap.u_tck)
`LIA_TB_FLIP_AGENT(HARDEN_WINDOW, dut.u_input.u_automask.u_window)
`LIA_TB_FLIP_AGENT(HARDEN_BX0_PULSE, dut.u_fast.u_bx0_error)
`LIA_TB_FLIP_AGENT(HARDEN_BX_STROBE, dut.u_fast.u_bx_strobe)

`include "lia_tb_tap_sync.svh"

// The record is wider than a force request, so it is deposited whole from a value of its own.
typedef lia_common_pkg::bx_rec_t harden_record_t;

harden_record_t harden_record_value;
harden_record_t harden_record_deposit;

`define LIA_CLCT_TB_RECORD_DEPOSIT(path) \
    begin \
      harden_record_deposit = harden_record_value; \
      force path = harden_record_deposit; \
      release path; \
    end

always @(force_requests)
  if (force_request_unit == HARDEN_RECORD && force_request_action == FORCE_FLIP)
    case (force_request_copy)
      0: `LIA_CLCT_TB_RECORD_DEPOSIT(dut.u_fast.u_record.u_copy_a.copy_r)
      1: `LIA_CLCT_TB_RECORD_DEPOSIT(dut.u_fast.u_record.u_copy_b.copy_r)
      default: `LIA_CLCT_TB_RECORD_DEPOSIT(dut.u_fast.u_record.u_copy_c.copy_r)
    endcase

for (genvar i = 0; i < HARDEN_QUIET_LINES; i++) begin : g_harden_line
  `LIA_TB_DEPOSIT_AGENT(HARDEN_COUNT + i, dut.u_input.u_automask.count_r[CFEB_DISTRIPS * i])
  `LIA_TB_DEPOSIT_AGENT(HARDEN_SEEN_LOW + i,
                        dut.u_input.u_automask.seen_low_r[CFEB_DISTRIPS * i + 1])
end

// width, one copy and agreement of a triplicated register
`define LIA_CLCT_TB_HARDEN_PEEK(path) \
    begin \
      width = $bits(path.u_copy_a.copy_r); \
      agree = `LIA_CLCT_TB_COPIES_AGREE(path); \
      case (copy) \
        0: value = 32'(path.u_copy_a.copy_r); \
        1: value = 32'(path.u_copy_b.copy_r); \
        default: value = 32'(path.u_copy_c.copy_r); \
      endcase \
    end

function automatic void harden_peek(int unit, int copy, output int width, output logic [31:0] value,
                                    output bit agree);
  width = 0;
  value = 'x;
  agree = 0;
  case (unit)
    HARDEN_STROBE_STATE + 0: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[0].u_strobe.u_state)
    HARDEN_STROBE_STATE + 1: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[1].u_strobe.u_state)
    HARDEN_STROBE_STATE + 2: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[2].u_strobe.u_state)
    HARDEN_STROBE_STATE + 3: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[3].u_strobe.u_state)
    HARDEN_STROBE_STATE + 4: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[4].u_strobe.u_state)
    HARDEN_STROBE_ACCEPT + 0: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[0].u_strobe.u_accept)
    HARDEN_STROBE_ACCEPT + 1: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[1].u_strobe.u_accept)
    HARDEN_STROBE_ACCEPT + 2: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[2].u_strobe.u_accept)
    HARDEN_STROBE_ACCEPT + 3: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[3].u_strobe.u_accept)
    HARDEN_STROBE_ACCEPT + 4: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[4].u_strobe.u_accept)
    HARDEN_STROBE_EVENTS + 0: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[0].u_strobe.u_events)
    HARDEN_STROBE_EVENTS + 1: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[1].u_strobe.u_events)
    HARDEN_STROBE_EVENTS + 2: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[2].u_strobe.u_events)
    HARDEN_STROBE_EVENTS + 3: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[3].u_strobe.u_events)
    HARDEN_STROBE_EVENTS + 4: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.g_strobe[4].u_strobe.u_events)
    HARDEN_SEEN: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.u_seen)
    HARDEN_BX0_FLAG: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.u_bx0_error_flag)
    HARDEN_UPSET_FLAG: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_cfg.u_regs.u_write.u_upset.u_flag)
    HARDEN_TAP_STATE: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_cfg.u_access.u_tap.u_state)
    HARDEN_TAP_IR: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_cfg.u_access.u_tap.u_ir)
    HARDEN_TAP_SHIFT_COUNT: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_cfg.u_access.u_tap.u_shift_count)
    HARDEN_TAP_ADDRESS: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_cfg.u_access.u_tap.u_address)
    HARDEN_TAP_TCK: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_cfg.u_access.u_tap.u_tck)
    HARDEN_WINDOW: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_input.u_automask.u_window)
    HARDEN_BX0_PULSE: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.u_bx0_error)
    HARDEN_BX_STROBE: `LIA_CLCT_TB_HARDEN_PEEK(dut.u_fast.u_bx_strobe)
    HARDEN_RECORD: begin
      width = 32;
      value = 'x;
      agree = `LIA_CLCT_TB_COPIES_AGREE(dut.u_fast.u_record);
    end
    HARDEN_AUTOMASK: begin
      width = 32;
      value = 'x;
      agree = `LIA_CLCT_TB_COPIES_AGREE(dut.u_input.u_automask.u_automask);
    end
    default: $fatal(1, "no triplicated register of unit %0d", unit);
  endcase
endfunction

function automatic string harden_name(int unit);
  string strobe_names[NUM_STROBES] = '{"BX0", "BC reset", "L1A", "resync", "test pulse"};
  if (unit >= HARDEN_STROBE_STATE && unit < HARDEN_STROBE_STATE + NUM_STROBES)
    return {strobe_names[unit-HARDEN_STROBE_STATE], " filter state"};
  if (unit >= HARDEN_STROBE_ACCEPT && unit < HARDEN_STROBE_ACCEPT + NUM_STROBES)
    return {strobe_names[unit-HARDEN_STROBE_ACCEPT], " accepted strobe"};
  if (unit >= HARDEN_STROBE_EVENTS && unit < HARDEN_STROBE_EVENTS + NUM_STROBES)
    return {strobe_names[unit-HARDEN_STROBE_EVENTS], " filter events"};
  case (unit)
    HARDEN_SEEN: return "strobes seen";
    HARDEN_BX0_FLAG: return "BX0 error flag";
    HARDEN_UPSET_FLAG: return "upset flag";
    HARDEN_TAP_STATE: return "TAP state";
    HARDEN_TAP_IR: return "TAP instruction";
    HARDEN_TAP_SHIFT_COUNT: return "TAP shift count";
    HARDEN_TAP_ADDRESS: return "TAP address";
    HARDEN_TAP_TCK: return "TAP clock level";
    HARDEN_WINDOW: return "automask half-window";
    HARDEN_AUTOMASK: return "automatic mask";
    HARDEN_RECORD: return "BX record";
    HARDEN_BX0_PULSE: return "BX0 error pulse";
    HARDEN_BX_STROBE: return "BX strobe";
    default: return $sformatf("unit %0d", unit);
  endcase
endfunction

function automatic logic [31:0] harden_copy(int unit, int copy);
  int width;
  logic [31:0] value;
  bit agree;
  harden_peek(unit, copy, width, value, agree);
  return value;
endfunction

function automatic bit harden_agree(int unit);
  int width;
  logic [31:0] value;
  bit agree;
  harden_peek(unit, 0, width, value, agree);
  return agree;
endfunction

// One copy set to a value in the cycle of the falling edge just passed, then checked to agree with
// the others one edge later.
task automatic harden_set(int unit, int copy, logic [31:0] value);
  int width;
  logic [31:0] now;
  logic [31:0] mask;
  bit agree;
  int at = cycle;
  `LIA_TB_FORCE_REQUEST(unit, copy, FORCE_FLIP, value)
  #1;
  harden_peek(unit, copy, width, now, agree);
  mask = (width >= 32) ? '1 : (32'h1 << width) - 1;
  check((now & mask) === (value & mask), $sformatf(
        "%s copy %0d reads %0h after a deposit of %0h in cycle %0d",
        harden_name(
            unit
        ),
        copy,
        now & mask,
        value & mask,
        at
        ));
  @(negedge clk);
  check(harden_agree(unit), $sformatf(
        "%s copies differ in the cycle after copy %0d was set to %0h in cycle %0d",
        harden_name(
            unit
        ),
        copy,
        value & mask,
        at
        ));
endtask

// one bit of one copy inverted
task automatic harden_flip(int unit, int copy, int bit_index);
  int width;
  logic [31:0] value;
  bit agree;
  harden_peek(unit, copy, width, value, agree);
  value[bit_index%width] = !value[bit_index%width];
  harden_set(unit, copy, value);
endtask

// a falling edge in the given cycle, or the next one when it has passed
task automatic harden_wait_cycle(longint target);
  do @(negedge clk); while (cycle < target);
endtask

function automatic void harden_expect_agree(int units[$]);
  foreach (units[i])
    check(harden_agree(units[i]), $sformatf("%s copies differ at the end", harden_name(units[i])));
endfunction

function automatic void harden_fast_agree();
  int units[$];
  for (int s = 0; s < NUM_STROBES; s++) begin
    units.push_back(HARDEN_STROBE_STATE + s);
    units.push_back(HARDEN_STROBE_ACCEPT + s);
    units.push_back(HARDEN_STROBE_EVENTS + s);
  end
  units.push_back(HARDEN_SEEN);
  units.push_back(HARDEN_BX0_FLAG);
  harden_expect_agree(units);
  check(`LIA_CLCT_TB_FAST_AGREE, "fast control counter copies differ at the end");
endfunction

// STATUS against the model and one of its bits against the value expected
task automatic harden_expect_status(int status_bit, bit expected, string when);
  bit [31:0] status;
  read_reg(ADDR_STATUS, status);
  check(status[status_bit] === expected, $sformatf(
        "STATUS %08x %s, bit %0d expected %b", status, when, status_bit, expected));
  check(status === sb.read(ADDR_STATUS), $sformatf(
        "STATUS %08x %s, model %08x", status, when, sb.read(ADDR_STATUS)));
endtask

task automatic harden_expect_count(int addr, int expected, string when);
  bit [31:0] count;
  read_reg(addr, count);
  check(count === 32'(expected), $sformatf(
        "%s %0d %s, expected %0d", reg_name(addr), count, when, expected));
  check(count === sb.read(addr), $sformatf(
        "%s %0d %s, model %0d", reg_name(addr), count, when, sb.read(addr)));
endtask

// fast control

typedef struct {
  int strobe;
  int start;
} harden_pulse_t;

harden_pulse_t harden_pulses[$];

// a nominal strobe accepted in phase 0 of a BX at the default minimum width
function automatic void harden_strobe(int strobe, longint bx);
  harden_pulse_t pulse;
  strobes.nominal(strobe, int'(bx));
  pulse.strobe = strobe;
  pulse.start  = 8 * int'(bx) - 1;
  harden_pulses.push_back(pulse);
endfunction

function automatic bit harden_strobe_near(int strobe, longint at, int distance);
  foreach (harden_pulses[i])
  if (harden_pulses[i].strobe == strobe && harden_pulses[i].start > at - distance &&
      harden_pulses[i].start < at + distance)
    return 1;
  return 0;
endfunction

// A filter state of the L1A, BC reset or BX0 strobe, an accepted strobe where there is none, or the
// strobes seen, one copy upset at a random cycle away from the strobes.
task automatic harden_fast_random_round(int round);
  int fed[3] = '{STROBE_L1A, STROBE_BC_RESET, STROBE_BX0};
  int copy = $urandom_range(2, 0);
  repeat ($urandom_range(160, 24)) @(negedge clk);
  case (round % 3)
    0: harden_flip(HARDEN_STROBE_STATE + fed[(round/3)%3], copy, $urandom_range(31, 0));
    1: begin
      int strobe = $urandom_range(NUM_STROBES - 1, 0);
      if (harden_strobe_near(strobe, cycle, 40) || !strobes.quiet(strobe, cycle, cycle + 40))
        strobe = STROBE_L1A;
      check(harden_copy(HARDEN_STROBE_ACCEPT + strobe, copy) === 32'h0, $sformatf(
            "%s copy %0d high away from any strobe", harden_name(HARDEN_STROBE_ACCEPT + strobe),
            copy));
      harden_set(HARDEN_STROBE_ACCEPT + strobe, copy, 32'h1);
    end
    default: harden_flip(HARDEN_SEEN, copy, $urandom_range(NUM_STROBES - 1, 0));
  endcase
endtask

// One copy of the filter state while the strobe is filtered, of its accepted strobe in the cycle of
// acceptance, or of the strobes seen while it is dated.
task automatic harden_fast_pulse_round(harden_pulse_t pulse, int kind);
  int copy = $urandom_range(2, 0);
  case (kind)
    0: begin
      harden_wait_cycle(pulse.start + $urandom_range(10, 0));
      harden_flip(HARDEN_STROBE_STATE + pulse.strobe, copy, $urandom_range(31, 0));
    end
    1: begin
      bit accepted = 0;
      harden_wait_cycle(pulse.start);
      for (int i = 0; i < 24 && !accepted; i++) begin
        if (harden_copy(HARDEN_STROBE_ACCEPT + pulse.strobe, copy) === 32'h1) accepted = 1;
        else @(negedge clk);
      end
      check(accepted, $sformatf(
            "%s copy %0d never high for the strobe from sample %0d",
            harden_name(HARDEN_STROBE_ACCEPT + pulse.strobe),
            copy,
            pulse.start
            ));
      if (accepted) harden_set(HARDEN_STROBE_ACCEPT + pulse.strobe, copy, 32'h0);
    end
    default: begin
      harden_wait_cycle(pulse.start + $urandom_range(16, 0));
      harden_flip(HARDEN_SEEN, copy, $urandom_range(1, 0) ? pulse.strobe :
                      $urandom_range(NUM_STROBES - 1, 0));
    end
  endcase
endtask

// Filter states, accepted strobes and the strobes seen upset in one copy under traffic, with BC
// resets that move the BX counter and BX0s one and two orbits after each. Nothing may change.
task automatic test_clct_fast_strobe_upsets();
  int orbit = $urandom_range(130, 90);
  int offset = $urandom_range(orbit - 1, 0);
  int resets = 0;
  int bx0s = 0;
  int flips = 0;
  longint reset_bx;
  longint end_bx;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  harden_pulses.delete();
  write_reg(ADDR_ORBIT, {4'h0, 12'(offset), 4'h0, 12'(orbit)});

  reset_bx = current_bx() + 24;
  end_bx   = reset_bx + 900;
  while (reset_bx + 2 * orbit < end_bx) begin
    harden_strobe(STROBE_BC_RESET, reset_bx);
    harden_strobe(STROBE_BX0, reset_bx + orbit);
    harden_strobe(STROBE_BX0, reset_bx + 2 * orbit);
    resets++;
    bx0s += 2;
    reset_bx += 2 * orbit + $urandom_range(orbit - 10, 10);
  end

  traffic_running = 1;
  fork
    traffic_while_running(25);
    begin
      int round = 0;
      foreach (harden_pulses[p]) begin
        while (cycle + 8 * 24 < harden_pulses[p].start) begin
          harden_fast_random_round(round);
          round++;
          flips++;
        end
        harden_fast_pulse_round(harden_pulses[p], (p + p / 3) % 3);
        flips++;
      end
      repeat (3) begin
        harden_fast_random_round(round);
        round++;
        flips++;
      end
      traffic_running = 0;
    end
  join
  drain();

  harden_expect_status(0, 1'b0, "after BX0s at the right count");
  harden_expect_count(ADDR_CNT_BX0_ERROR, 0, "after BX0s at the right count");
  harden_expect_count(ADDR_CNT_UPSET, 0, "after upsets of fast control state");
  expect_block(ADDR_CNT_PRETRIG, 6);
  expect_block(ADDR_CNT_GLITCH, 16);
  check(sb.model.fast.accepted[STROBE_BC_RESET] == resets && sb.model.fast.accepted[STROBE_BX0] ==
            bx0s, $sformatf(
        "model accepted %0d BC resets and %0d BX0s of %0d and %0d sent",
        sb.model.fast.accepted[STROBE_BC_RESET],
        sb.model.fast.accepted[STROBE_BX0],
        resets,
        bx0s
        ));
  harden_fast_agree();
  $display("FIGURE clct_fast_strobe_upsets_flips %0d", flips);
  $display("FIGURE clct_fast_strobe_upsets_bc_resets %0d", resets);
  finish_test(1);
endtask

// One copy of the BX0 error flag set while it is clear and cleared while it is set, around a real
// BX0 error and the resync that clears it.
task automatic test_clct_fast_bx0_flag_upset();
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  traffic_running = 1;
  fork
    traffic_while_running(25);
    begin
      for (int copy = 0; copy < 3; copy++) begin
        repeat ($urandom_range(120, 8)) @(negedge clk);
        check(harden_copy(HARDEN_BX0_FLAG, copy) === 32'h0, "BX0 error flag set before any BX0");
        harden_set(HARDEN_BX0_FLAG, copy, 32'h1);
      end
      harden_expect_status(0, 1'b0, "after one copy of the clear BX0 error flag was set");
      harden_expect_count(ADDR_CNT_BX0_ERROR, 0, "before any BX0");

      // a BX0 where the counter does not expect it
      strobes.nominal(STROBE_BX0, int'(current_bx()) + 10);
      wait_bx(16);
      harden_expect_status(0, 1'b1, "after a BX0 at a wrong count");
      harden_expect_count(ADDR_CNT_BX0_ERROR, 1, "after a BX0 at a wrong count");

      for (int copy = 0; copy < 3; copy++) begin
        repeat ($urandom_range(120, 8)) @(negedge clk);
        harden_set(HARDEN_BX0_FLAG, (copy + 1) % 3, 32'h0);
      end
      harden_expect_status(0, 1'b1, "after one copy of the set BX0 error flag was cleared");

      strobes.nominal(STROBE_RESYNC, int'(current_bx()) + 10);
      wait_bx(16);
      harden_expect_status(0, 1'b0, "after resync");
      repeat ($urandom_range(120, 8)) @(negedge clk);
      harden_set(HARDEN_BX0_FLAG, $urandom_range(2, 0), 32'h1);
      harden_expect_status(0, 1'b0, "after one copy of the flag was set after resync");
      traffic_running = 0;
    end
  join
  drain();
  expect_reg(ADDR_STATUS);
  expect_block(ADDR_CNT_PRETRIG, 6);
  harden_fast_agree();
  finish_test(1);
endtask

// One copy of the configuration upset flag set while it is clear and cleared while it is set, around
// a real configuration upset and a clear through COMMAND.
task automatic test_clct_upset_flag_copy();
  int at;
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  traffic_running = 1;
  fork
    traffic_while_running(25);
    begin
      for (int copy = 0; copy < 3; copy++) begin
        repeat ($urandom_range(120, 8)) @(negedge clk);
        check(harden_copy(HARDEN_UPSET_FLAG, copy) === 32'h0, "upset flag set before any upset");
        harden_set(HARDEN_UPSET_FLAG, copy, 32'h1);
      end
      harden_expect_status(1, 1'b0, "after one copy of the clear upset flag was set");
      harden_expect_count(ADDR_CNT_UPSET, 0, "after one copy of the upset flag was set");

      // one copy of SCRATCH flipped
      upsets_flip(0, cycle + $urandom_range(40, 4), at);
      wait_bx(2);
      harden_expect_status(1, 1'b1, "after a configuration upset");
      harden_expect_count(ADDR_CNT_UPSET, 1, "after one configuration upset");

      for (int copy = 0; copy < 3; copy++) begin
        repeat ($urandom_range(120, 8)) @(negedge clk);
        harden_set(HARDEN_UPSET_FLAG, (copy + 2) % 3, 32'h0);
      end
      harden_expect_status(1, 1'b1, "after one copy of the set upset flag was cleared");
      harden_expect_count(ADDR_CNT_UPSET, 1, "after one copy of the set upset flag was cleared");

      write_reg(ADDR_COMMAND, 32'h1 << CLCT_COMMAND_CLEAR_UPSET);
      harden_expect_status(1, 1'b0, "after its clear");
      repeat ($urandom_range(120, 8)) @(negedge clk);
      harden_set(HARDEN_UPSET_FLAG, $urandom_range(2, 0), 32'h1);
      harden_expect_status(1, 1'b0, "after one copy of the cleared flag was set");
      harden_expect_count(ADDR_CNT_UPSET, 1, "after flag upsets only");
      traffic_running = 0;
    end
  join
  drain();
  expect_reg(ADDR_STATUS);
  expect_block(ADDR_CNT_PRETRIG, 6);
  harden_expect_agree('{HARDEN_UPSET_FLAG});
  check(`LIA_CLCT_TB_COPIES_AGREE(dut.u_cfg.u_regs.u_scratch), "SCRATCH copies differ at the end");
  finish_test(1);
endtask

// TAP

bit harden_flipper_on = 0;
bit harden_flipper_hold = 0;
bit harden_flipper_busy = 0;
int harden_flipper_flips = 0;

// one copy of the TAP state, instruction, shift count, address or clock level upset at random cycles
task automatic harden_tap_flipper();
  int units[5] = '{
      HARDEN_TAP_STATE,
      HARDEN_TAP_IR,
      HARDEN_TAP_SHIFT_COUNT,
      HARDEN_TAP_ADDRESS,
      HARDEN_TAP_TCK
  };
  while (harden_flipper_on) begin
    repeat ($urandom_range(120, 6)) @(negedge clk);
    if (!harden_flipper_on || harden_flipper_hold) continue;
    harden_flipper_busy = 1;
    harden_flip(units[$urandom_range(4, 0)], $urandom_range(2, 0), $urandom_range(31, 0));
    harden_flipper_flips++;
    harden_flipper_busy = 0;
  end
endtask

function automatic bit [31:0] harden_tap_value(int addr);
  if (addr >= ADDR_HOT_MASK && addr < ADDR_HOT_MASK + MASK_WORDS)
    return $urandom() & $urandom() & $urandom() & line_word_mask(addr - ADDR_HOT_MASK);
  return 32'($urandom_range(11'h7FF, 1));
endfunction

// After a WRITE_INC the TAP rests in Run-Test/Idle, where one copy of its state is moved to Exit1-DR.
// The registers written read back, and the register at the next address, which a second Update-DR
// would write, is unchanged. The other TAP registers are upset at random cycles throughout.
task automatic test_clct_tap_state_upset();
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  harden_flipper_on = 1;
  traffic_running = 1;
  fork
    traffic_while_running(25);
    harden_tap_flipper();
    begin
      for (int round = 0; round < 3; round++) begin
        int first;
        int length;
        int copy = (round + $urandom_range(2, 0)) % 3;
        bit [31:0] data[$];
        bit [31:0] values[$];
        bit [31:0] next_value;
        if (round % 2 == 0) begin
          int pattern = $urandom_range(NUM_PATTERNS - 1, 0);
          length = $urandom_range(2, 1);
          first  = ADDR_PATTERN + 8 * pattern + $urandom_range(NUM_LAYERS - 1 - length, 0);
        end else begin
          length = $urandom_range(2, 1);
          first  = ADDR_HOT_MASK + $urandom_range(MASK_WORDS - 1 - length, 0);
        end
        next_value = sb.read(first + length);
        for (int i = 0; i < length; i++) begin
          data.push_back(harden_tap_value(first + i));
          note_write(first + i, data[i]);
        end
        u_jtag.reg_write_block(first, data);

        harden_flipper_hold = 1;
        wait (!harden_flipper_busy);
        repeat ($urandom_range(30, 2)) @(negedge clk);
        check(harden_copy(HARDEN_TAP_STATE, copy) === 32'(HARDEN_RUN_TEST_IDLE), $sformatf(
              "TAP state copy %0d reads %0d after the write, not Run-Test/Idle",
              copy,
              harden_copy(
                  HARDEN_TAP_STATE, copy
              )
              ));
        harden_set(HARDEN_TAP_STATE, copy, 32'(HARDEN_EXIT1_DR));
        harden_flipper_hold = 0;
        wait_bx(2);

        u_jtag.reg_read_block(first, length + 1, values);
        foreach (values[i]) begin
          bit [31:0] expected = (i < length) ? data[i] & spec_reg(first + i).mask : next_value;
          check(values[i] === expected, $sformatf(
                "%s read %08x after the TAP state upset, expected %08x",
                reg_name(
                    first + i
                ),
                values[i],
                expected
                ));
          check(values[i] === sb.read(first + i), $sformatf(
                "%s read %08x, model %08x", reg_name(first + i), values[i], sb.read(first + i)));
        end
      end
      write_and_check(ADDR_SCRATCH, $urandom());
      harden_flipper_on = 0;
      traffic_running = 0;
    end
  join
  drain();
  expect_reg(ADDR_CNT_UPSET);
  harden_expect_agree('{
                      HARDEN_TAP_STATE,
                      HARDEN_TAP_IR,
                      HARDEN_TAP_SHIFT_COUNT,
                      HARDEN_TAP_ADDRESS,
                      HARDEN_TAP_TCK
                      });
  check(harden_flipper_flips > 0, "no TAP register upset at random");
  $display("FIGURE clct_tap_state_upset_random_flips %0d", harden_flipper_flips);
  finish_test(1);
endtask

// automatic masking

int harden_capture = -1;

// tracks on keys clear of the quiet lines
task automatic harden_far_traffic(int track_percent);
  while (traffic_running) begin
    if ($urandom_range(99, 0) < track_percent)
      track_at(current_bx() + 5, $urandom_range(NUM_HALF_STRIPS - 1, HARDEN_QUIET_KEY));
    wait_bx(1);
  end
endtask

// The cycle of the edge that counts a start bit of aligned BX j is 8 j + harden_capture - 1,
// measured once on a quiet line.
task automatic harden_calibrate_capture();
  longint start = current_bx() + 6;
  longint aligned = aligned_bx(start, 0);
  logic [5:0] previous;
  void'(front.triad_on_line(HARDEN_TIMING_LINE, start, 1'b0, 1'b0));
  harden_wait_cycle(8 * start - 8);
  previous = dut.u_input.u_automask.count_r[HARDEN_TIMING_LINE];
  while (cycle < 8 * aligned + 160 && dut.u_input.u_automask.count_r[HARDEN_TIMING_LINE] === previous)
    @(negedge clk);
  check(dut.u_input.u_automask.count_r[HARDEN_TIMING_LINE] === previous + 6'd1, $sformatf(
        "start count of line %0d went from %0d to %0d after one triad",
        HARDEN_TIMING_LINE,
        previous,
        dut.u_input.u_automask.count_r[HARDEN_TIMING_LINE]
        ));
  harden_capture = cycle - 8 * int'(aligned);
endtask

// Single upsets of a quiet line's count and low-seen bit set no mask bit, nor does one copy of the
// half-window register. A real hot line and a real stuck line are still masked within the window.
task automatic test_clct_automask_upset();
  localparam int WINDOW = 64;
  localparam int HALF = WINDOW / 2;
  localparam int ROUNDS = HARDEN_QUIET_LINES;
  int threshold = $urandom_range(1, 0) ? 9 : 5;
  int hot_line = NUM_LINES - 3;
  int stuck_line = NUM_LINES - 12;
  int word = (NUM_LINES - 1) / 32;
  longint firsts[ROUNDS];
  longint lasts[ROUNDS];
  longint starts[ROUNDS];
  longint onset;
  longint deadline;
  bit [31:0] automask;
  bit [3:0] captured;
  bit [31:0] unused;

  write_reg(ADDR_AUTOMASK_CTRL, {7'h0, 1'b1, 2'h0, 6'(threshold), 16'(WINDOW)});
  traffic_running = 1;
  fork
    harden_far_traffic(25);
    begin
      harden_calibrate_capture();
      $display("FIGURE clct_automask_capture_cycle %0d", harden_capture);

      // round 0 in the first half-window of the reset length, the others in the new length
      firsts[0] = current_bx() + 8;
      lasts[0]  = sb.model.next_half_window() - 1;
      check(lasts[0] > firsts[0] + 16, $sformatf(
            "first half-window ends in aligned BX %0d, too soon", lasts[0]));
      for (int r = 1; r < ROUNDS; r++) begin
        firsts[r] = lasts[r-1] + 1;
        lasts[r]  = firsts[r] + HALF - 1;
      end
      for (int r = 0; r < ROUNDS; r++) begin
        int lead = $urandom_range(2, 0);
        longint shift = front.aligned_offset[0];
        starts[r] = firsts[r] + $urandom_range(int'(lasts[r] - firsts[r]) - 8, 1);
        void'(front.triad_on_line(CFEB_DISTRIPS * r, starts[r] - shift, 1'($urandom()),
                                  1'($urandom())));
        void'(front.triad_on_line(CFEB_DISTRIPS * r + 1, lasts[r] - lead - shift, lead == 1 ?
                                      1'b1 : 1'($urandom()), lead == 2 ? 1'b1 : 1'($urandom())));
      end

      for (int r = 0; r < ROUNDS; r++) begin
        int count_line = CFEB_DISTRIPS * r;
        int low_line = count_line + 1;
        int sooner = (r % 3 == 2) ? $urandom_range(6, 1) : 0;
        longint at;
        longint window_at;

        // count at the threshold less one, a single bit away from zero, in the capture of the start
        at = 8 * starts[r] + harden_capture - 1 - sooner;
        harden_wait_cycle(at);
        check(cycle == at, $sformatf("count deposit in cycle %0d, aimed at %0d", cycle, at));
        check(dut.u_input.u_automask.count_r[count_line] === 6'd0, $sformatf(
              "count of quiet line %0d is %0d before its start bit",
              count_line,
              dut.u_input.u_automask.count_r[count_line]
              ));
        `LIA_TB_FORCE_REQUEST(HARDEN_COUNT + r, 0, FORCE_DEPOSIT, 32'(threshold - 1))
        #1;
        check(dut.u_input.u_automask.count_r[count_line] === 6'(threshold - 1), $sformatf(
              "count of line %0d reads %0d after a deposit of %0d",
              count_line,
              dut.u_input.u_automask.count_r[count_line],
              threshold - 1
              ));

        // one copy of the half-window register, in the capture before the last or at random
        window_at = (r % 2 == 0) ? 8 * (lasts[r] - 1) + harden_capture - 1 :
            8 * starts[r] + harden_capture + 8 + $urandom_range(8 * int'(lasts[r] - starts[r]) - 24, 0);
        harden_wait_cycle(window_at);
        harden_flip(HARDEN_WINDOW, $urandom_range(2, 0), $urandom_range(31, 0));

        // low-seen bit cleared in the capture of the last BX, in which the line is high
        at = 8 * lasts[r] + harden_capture - 1 - sooner;
        harden_wait_cycle(at);
        check(cycle == at, $sformatf("low-seen deposit in cycle %0d, aimed at %0d", cycle, at));
        check(dut.u_input.u_automask.seen_low_r[low_line] === 1'b1, $sformatf(
              "quiet line %0d not seen low before the last BX of its half-window", low_line));
        `LIA_TB_FORCE_REQUEST(HARDEN_SEEN_LOW + r, 0, FORCE_DEPOSIT, 32'h0)
        #1;
        check(dut.u_input.u_automask.seen_low_r[low_line] === 1'b0, $sformatf(
              "low-seen bit of line %0d not cleared by the deposit", low_line));
        if (r == 1)
          check(sb.model.next_half_window() == lasts[r] + 1, $sformatf(
                "model half-window ends at %0d, the test placed it at %0d",
                sb.model.next_half_window(),
                lasts[r] + 1
                ));
      end
      wait_bx(8);
      for (int layer = 0; layer < HARDEN_QUIET_LINES; layer++)
        for (int c = CFEB_DISTRIPS * layer; c <= CFEB_DISTRIPS * layer + HARDEN_TIMING_LINE; c++)
          check(!sb.model.automask_bits()[c], $sformatf("model masks quiet line %0d", c));

      // a hot and a stuck line, with the mask word read once the window has passed
      u_jtag.scan_ir(TAP_IR_ADDRESS, captured);
      u_jtag.scan_dr(16, ADDR_AUTOMASK + word, unused);
      u_jtag.scan_ir(TAP_IR_READ, captured);
      // the stuck line is high from the next BX on, the hot line from three BX later
      @(posedge clk);
      onset = current_bx() + 1;
      chamber.hot_percent[hot_line] = 100;
      front.stuck_high[stuck_line] = 1'b1;
      fork
        begin
          repeat (2) begin
            repeat ($urandom_range(8 * WINDOW, 8)) @(negedge clk);
            harden_flip(HARDEN_WINDOW, $urandom_range(2, 0), $urandom_range(31, 0));
          end
        end
        begin
          deadline = 8 * (aligned_bx(onset, NUM_CFEBS - 1) + WINDOW - 1) + harden_capture;
          harden_wait_cycle(deadline);
          u_jtag.scan_dr(32, '0, automask);
        end
      join
      check(automask[hot_line%32] === 1'b1 && automask[stuck_line%32] === 1'b1, $sformatf(
            "AUTOMASK[%0d] %08x read from cycle %0d lacks the hot line %0d or the stuck line %0d, onset in BX %0d",
            word,
            automask,
            deadline,
            hot_line,
            stuck_line,
            onset
            ));
      traffic_running = 0;
    end
  join
  front.stuck_high = '0;
  drain();
  begin
    int lines[2] = '{hot_line, stuck_line};
    foreach (lines[i]) begin
      int layer = (lines[i] / CFEB_DISTRIPS) % NUM_LAYERS;
      int half_strip = ((lines[i] / CFEB_LINES) * CFEB_DISTRIPS + lines[i] % CFEB_DISTRIPS) *
          DISTRIP_HALF_STRIPS;
      check(sb.model.hit_masked(layer, half_strip, aligned_bx(onset, NUM_CFEBS - 1) + WINDOW),
            $sformatf("model has line %0d unmasked %0d BX after its onset", lines[i], WINDOW));
    end
  end
  expect_block(ADDR_AUTOMASK, MASK_WORDS);
  expect_reg(ADDR_CNT_AUTOMASKED);
  harden_expect_agree('{HARDEN_WINDOW, HARDEN_AUTOMASK});
  finish_test(1);
endtask

// TAP synchronizers and instruction shift register

// A WRITE_INC burst into the hot mask, one more word through the same instruction, the address it
// leaves, and the words read back with the one after them.
task automatic harden_sync_round(int round);
  int length = $urandom_range(3, 2);
  int first = ADDR_HOT_MASK + $urandom_range(MASK_WORDS - length - 1, 0);
  bit [31:0] data[$];
  bit [31:0] unused;
  for (int i = 0; i < length; i++) data.push_back(harden_tap_value(first + i));
  sync_write_inc(first, data);
  u_jtag.scan_dr(32, harden_tap_value(first + length), unused);
  sync_expect_address($sformatf("after %0d words through WRITE_INC", length + 1));
  sync_stopped_upsets(4);
  wait_bx(3);
  expect_block(first, length + 2);
  if (round % 2 == 1) begin
    bit [31:0] idcode;
    u_jtag.read_idcode(idcode);
    check(idcode === IDCODE, $sformatf("IDCODE %08x under synchronizer upsets", idcode));
  end
endtask

task automatic test_clct_tap_sync_upset();
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  traffic_running = 1;
  sync_upsets_on = 1;
  fork
    traffic_while_running(25);
    sync_upsets();
    begin
      for (int round = 0; round < 4; round++) begin
        harden_sync_round(round);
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
      write_and_check(ADDR_SCRATCH, $urandom());
      sync_upsets_on = 0;
      traffic_running = 0;
    end
  join
  drain();
  expect_reg(ADDR_CNT_UPSET);
  expect_reg(ADDR_STATUS);
  harden_expect_agree('{
                      HARDEN_TAP_STATE,
                      HARDEN_TAP_IR,
                      HARDEN_TAP_SHIFT_COUNT,
                      HARDEN_TAP_ADDRESS,
                      HARDEN_TAP_TCK
                      });
  check(`LIA_CLCT_TB_COPIES_AGREE(dut.u_cfg.u_access.u_tap.u_wr_req),
        "TAP write request copies differ at the end");
  sync_expect_done(100);
  finish_test(1);
endtask

// BX record, BX0 error pulse and BX strobe

localparam int HARDEN_FIELD_FLAG = 0;
localparam int HARDEN_FIELD_RESYNC = 1;
localparam int HARDEN_FIELD_BX0 = 2;
localparam int HARDEN_FIELD_BC_RESET = 3;
localparam int HARDEN_FIELD_L1A = 4;
localparam int HARDEN_FIELD_TEST_PULSE = 5;
localparam int HARDEN_FIELD_BXN = 6;
localparam int HARDEN_FIELD_BX_FREE = 7;
localparam int HARDEN_FIELD_L1A_NUMBER = 8;
localparam int HARDEN_FIELDS = 9;

int harden_record_flips[HARDEN_FIELDS];
int harden_record_missed = 0;

function automatic harden_record_t harden_record_copy(int copy);
  case (copy)
    0: return dut.u_fast.u_record.u_copy_a.copy_r;
    1: return dut.u_fast.u_record.u_copy_b.copy_r;
    default: return dut.u_fast.u_record.u_copy_c.copy_r;
  endcase
endfunction

function automatic bit harden_record_bit(harden_record_t record, int field);
  case (field)
    HARDEN_FIELD_FLAG: return record.bx0_error_flag;
    HARDEN_FIELD_RESYNC: return record.resync;
    HARDEN_FIELD_BX0: return record.bx0;
    HARDEN_FIELD_BC_RESET: return record.bc_reset;
    HARDEN_FIELD_L1A: return record.l1a;
    HARDEN_FIELD_TEST_PULSE: return record.test_pulse;
    default: return 1'b0;
  endcase
endfunction

// one bit of the field inverted; the BXN bits that the CLCTs carry are taken more often
function automatic harden_record_t harden_record_flipped(harden_record_t record, int field);
  case (field)
    HARDEN_FIELD_FLAG: record.bx0_error_flag ^= 1'b1;
    HARDEN_FIELD_RESYNC: record.resync ^= 1'b1;
    HARDEN_FIELD_BX0: record.bx0 ^= 1'b1;
    HARDEN_FIELD_BC_RESET: record.bc_reset ^= 1'b1;
    HARDEN_FIELD_L1A: record.l1a ^= 1'b1;
    HARDEN_FIELD_TEST_PULSE: record.test_pulse ^= 1'b1;
    HARDEN_FIELD_BXN:
    record.bxn[$urandom_range(1, 0) ? $urandom_range(4, 0) :
                   $urandom_range($bits(record.bxn) - 1, 0)] ^= 1'b1;
    HARDEN_FIELD_BX_FREE: record.bx_free[$urandom_range($bits(record.bx_free) - 1, 0)] ^= 1'b1;
    default: record.l1a_number[$urandom_range($bits(record.l1a_number) - 1, 0)] ^= 1'b1;
  endcase
  return record;
endfunction

// One copy of the record changed in the given phase. A one-bit field is taken from the value
// opposite to the one given in all three copies, and a strobe placed when asked must be in the
// record.
task automatic harden_record_round(int field, bit to_value, int phase, int strobe = -1);
  longint bx = current_bx() + 4;
  longint limit;
  bit done = 0;
  if (strobe >= 0) begin
    while (harden_strobe_near(strobe, 8 * bx, 40) || !strobes.quiet(strobe, 8 * bx - 24, 8 * bx + 32))
      bx++;
    strobes.nominal(strobe, int'(bx), $urandom_range(7, 0));
  end
  limit = 8 * (bx + 4);
  while (cycle < limit && !done) begin
    bit ready = 1;
    @(negedge clk);
    if (cycle % 8 != phase) continue;
    for (int copy = 0; copy < 3; copy++) begin
      harden_record_t record = harden_record_copy(copy);
      if (strobe == STROBE_RESYNC) ready &= record.resync;
      if (strobe == STROBE_BX0) ready &= record.bx0;
      if (field < HARDEN_FIELD_BXN) ready &= harden_record_bit(record, field) == !to_value;
    end
    if (ready) begin
      int copy = $urandom_range(2, 0);
      int at = cycle;
      harden_record_value = harden_record_flipped(harden_record_copy(copy), field);
      `LIA_TB_FORCE_REQUEST(HARDEN_RECORD, copy, FORCE_FLIP, '0)
      #1;
      check(harden_record_copy(copy) === harden_record_value, $sformatf(
            "BX record copy %0d reads %0h after a deposit of %0h", copy, harden_record_copy(copy),
            harden_record_value));
      @(negedge clk);
      check(harden_agree(HARDEN_RECORD), $sformatf(
            "BX record copies differ in the cycle after copy %0d was changed in cycle %0d", copy,
            at));
      harden_record_flips[field]++;
      done = 1;
    end
  end
  if (!done) begin
    harden_record_missed++;
    $display("record field %0d never %0d in phase %0d with strobe %0d", field, !to_value, phase,
             strobe);
  end
endtask

// one copy of a one-bit register set to the value given while all three hold the other one
task automatic harden_pulse_round(int unit, bit to_value, int limit);
  bit done = 0;
  for (int i = 0; i < limit && !done; i++) begin
    @(negedge clk);
    if (harden_copy(unit, 0) === 32'(!to_value) && harden_copy(unit, 1) === 32'(!to_value) &&
        harden_copy(unit, 2) === 32'(!to_value)) begin
      harden_set(unit, $urandom_range(2, 0), 32'(to_value));
      done = 1;
    end
  end
  check(done, $sformatf("%s never %0d in all copies", harden_name(unit), !to_value));
endtask

// a BX0 where the counter does not expect it, its error pulse cleared in one copy
task automatic harden_bx0_error();
  longint bx = current_bx() + 6;
  strobes.nominal(STROBE_BX0, int'(bx));
  harden_pulse_round(HARDEN_BX0_PULSE, 0, int'(8 * (bx + 4) - cycle));
  wait_bx(4);
endtask

task automatic harden_strobe_flip(int phase);
  do @(negedge clk); while (cycle % 8 != phase);
  harden_flip(HARDEN_BX_STROBE, $urandom_range(2, 0), 0);
endtask

task automatic test_clct_fast_record_upset();
  int fields[] = '{HARDEN_FIELD_BX0, HARDEN_FIELD_BC_RESET, HARDEN_FIELD_L1A, HARDEN_FIELD_TEST_PULSE,
                   HARDEN_FIELD_BX_FREE, HARDEN_FIELD_L1A_NUMBER};
  chamber.noise_per_million = 1000;
  chamber.noise_on = 1;
  harden_pulses.delete();
  traffic_running = 1;
  fork
    traffic_while_running(40);
    begin
      // flag clear
      for (int phase = 0; phase < 8; phase++) begin
        harden_record_round(HARDEN_FIELD_FLAG, 1, phase);
        harden_record_round(HARDEN_FIELD_RESYNC, 1, phase);
        harden_record_round(HARDEN_FIELD_BXN, 1, phase);
        harden_record_round(HARDEN_FIELD_BXN, 1, 7 - phase);
        harden_record_round(fields[phase%fields.size()], 1, phase);
        harden_pulse_round(HARDEN_BX0_PULSE, 1, 40);
        harden_strobe_flip(phase);
      end
      harden_expect_status(0, 1'b0, "after record upsets with the BX0 error flag clear");
      harden_expect_count(ADDR_CNT_BX0_ERROR, 0, "after error pulses raised in one copy");

      // flag set
      harden_bx0_error();
      harden_expect_status(0, 1'b1, "after a BX0 at a wrong count");
      for (int phase = 0; phase < 8; phase++) begin
        harden_record_round(HARDEN_FIELD_FLAG, 0, phase);
        harden_record_round(HARDEN_FIELD_RESYNC, 1, phase);
        harden_record_round(HARDEN_FIELD_BXN, 1, phase);
        if (phase == 3) harden_bx0_error();
      end
      harden_expect_status(0, 1'b1, "after record upsets with the BX0 error flag set");
      harden_expect_count(ADDR_CNT_BX0_ERROR, 2, "after two BX0 errors");

      // a resync with its bit cleared in one copy
      harden_record_round(HARDEN_FIELD_RESYNC, 0, $urandom_range(7, 0), STROBE_RESYNC);
      wait_bx(4);
      harden_expect_status(0, 1'b0, "after a resync whose record bit was cleared in one copy");
      traffic_running = 0;
    end
  join
  drain();
  expect_reg(ADDR_STATUS);
  expect_block(ADDR_CNT_PRETRIG, 6);
  check(sb.model.fast.bx0_errors == 2, $sformatf("model counted %0d BX0 errors, 2 were sent",
                                                 sb.model.fast.bx0_errors));
  check(harden_record_missed == 0, $sformatf("%0d record upsets found no record to change",
                                             harden_record_missed));
  check(harden_record_flips[HARDEN_FIELD_FLAG] == 16 && harden_record_flips[HARDEN_FIELD_RESYNC] ==
        17 && harden_record_flips[HARDEN_FIELD_BXN] == 24, $sformatf(
        "record upsets: flag %0d, resync %0d, BXN %0d", harden_record_flips[HARDEN_FIELD_FLAG],
        harden_record_flips[HARDEN_FIELD_RESYNC], harden_record_flips[HARDEN_FIELD_BXN]));
  harden_fast_agree();
  harden_expect_agree('{HARDEN_RECORD, HARDEN_BX0_PULSE, HARDEN_BX_STROBE});
  finish_test(1);
endtask

task automatic clct_hardening_test(string name, output bit handled);
  handled = 1;
  case (name)
    "clct_fast_strobe_upsets":
    fork
      test_clct_fast_strobe_upsets();
    join
    "clct_fast_bx0_flag_upset":
    fork
      test_clct_fast_bx0_flag_upset();
    join
    "clct_upset_flag_copy":
    fork
      test_clct_upset_flag_copy();
    join
    "clct_tap_state_upset":
    fork
      test_clct_tap_state_upset();
    join
    "clct_automask_upset":
    fork
      test_clct_automask_upset();
    join
    "clct_tap_sync_upset":
    fork
      test_clct_tap_sync_upset();
    join
    "clct_fast_record_upset":
    fork
      test_clct_fast_record_upset();
    join
    default: handled = 0;
  endcase
endtask
