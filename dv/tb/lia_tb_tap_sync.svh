`ifndef LIA_TB_TAP_SYNC_SVH
`define LIA_TB_TAP_SYNC_SVH

// Single upsets of the TAP pin synchronizers and of the instruction shift register. The including
// testbench declares TAP_SYNC_UNIT, the first of seven free force units, after the force state.

// pin bits at the synchronizer input
localparam int SYNC_TCK = 0;
localparam int SYNC_TMS = 1;
localparam int SYNC_TDI = 2;
localparam int SYNC_TRST_N = 3;
localparam int SYNC_PINS = 4;

localparam int SYNC_META_UNIT = TAP_SYNC_UNIT;
localparam int SYNC_FLOP_UNIT = TAP_SYNC_UNIT + 3;
localparam int SYNC_IR_SHIFT_UNIT = TAP_SYNC_UNIT + 6;

`LIA_TB_DEPOSIT_AGENT(SYNC_META_UNIT + 0, dut.u_cfg.u_access.u_tap.g_sync_copy[0].u_sync.meta_r)
`LIA_TB_DEPOSIT_AGENT(SYNC_META_UNIT + 1, dut.u_cfg.u_access.u_tap.g_sync_copy[1].u_sync.meta_r)
`LIA_TB_DEPOSIT_AGENT(SYNC_META_UNIT + 2, dut.u_cfg.u_access.u_tap.g_sync_copy[2].u_sync.meta_r)
`LIA_TB_DEPOSIT_AGENT(SYNC_FLOP_UNIT + 0, dut.u_cfg.u_access.u_tap.g_sync_copy[0].u_sync.sync_r)
`LIA_TB_DEPOSIT_AGENT(SYNC_FLOP_UNIT + 1, dut.u_cfg.u_access.u_tap.g_sync_copy[1].u_sync.sync_r)
`LIA_TB_DEPOSIT_AGENT(SYNC_FLOP_UNIT + 2, dut.u_cfg.u_access.u_tap.g_sync_copy[2].u_sync.sync_r)
`LIA_TB_FLIP_AGENT(SYNC_IR_SHIFT_UNIT, dut.u_cfg.u_access.u_tap.u_ir_shift)

// first or second flop of one synchronizer
function automatic logic [SYNC_PINS-1:0] sync_flop(bit meta, int copy);
  case ({meta, 2'(copy)})
    3'b100: return dut.u_cfg.u_access.u_tap.g_sync_copy[0].u_sync.meta_r;
    3'b101: return dut.u_cfg.u_access.u_tap.g_sync_copy[1].u_sync.meta_r;
    3'b110: return dut.u_cfg.u_access.u_tap.g_sync_copy[2].u_sync.meta_r;
    3'b000: return dut.u_cfg.u_access.u_tap.g_sync_copy[0].u_sync.sync_r;
    3'b001: return dut.u_cfg.u_access.u_tap.g_sync_copy[1].u_sync.sync_r;
    default: return dut.u_cfg.u_access.u_tap.g_sync_copy[2].u_sync.sync_r;
  endcase
endfunction

function automatic logic [SYNC_PINS-1:0] sync_vote(bit meta);
  logic [SYNC_PINS-1:0] a = sync_flop(meta, 0);
  logic [SYNC_PINS-1:0] b = sync_flop(meta, 1);
  logic [SYNC_PINS-1:0] c = sync_flop(meta, 2);
  return (a & b) | (b & c) | (a & c);
endfunction

function automatic logic [3:0] sync_ir_copy(int copy);
  case (copy)
    0: return dut.u_cfg.u_access.u_tap.u_ir_shift.u_copy_a.copy_r;
    1: return dut.u_cfg.u_access.u_tap.u_ir_shift.u_copy_b.copy_r;
    default: return dut.u_cfg.u_access.u_tap.u_ir_shift.u_copy_c.copy_r;
  endcase
endfunction

function automatic logic [3:0] sync_state_copy(int copy);
  case (copy)
    0: return dut.u_cfg.u_access.u_tap.u_state.u_copy_a.copy_r;
    1: return dut.u_cfg.u_access.u_tap.u_state.u_copy_b.copy_r;
    default: return dut.u_cfg.u_access.u_tap.u_state.u_copy_c.copy_r;
  endcase
endfunction

function automatic bit sync_state_agree();
  return sync_state_copy(0) === sync_state_copy(1) && sync_state_copy(1) === sync_state_copy(2);
endfunction

// both flops of the three synchronizers and the instruction shift register copies
function automatic bit sync_agree();
  bit agree = sync_ir_copy(0) === sync_ir_copy(1) && sync_ir_copy(1) === sync_ir_copy(2);
  for (int meta = 0; meta < 2; meta++)
    agree &= sync_flop(meta, 0) === sync_flop(meta, 1) && sync_flop(meta, 1) === sync_flop(meta, 2);
  return agree;
endfunction

function automatic string sync_pin_name(int pin);
  case (pin)
    SYNC_TCK: return "TCK";
    SYNC_TMS: return "TMS";
    SYNC_TDI: return "TDI";
    default: return "TRST_N";
  endcase
endfunction

// requests and tallies
bit sync_upsets_on = 0;
bit sync_random_on = 1;
bit sync_ir_wanted = 0;
bit sync_idle_wanted = 0;
bit sync_trst_wanted = 0;
int sync_stopped_wanted = 0;
int sync_edge_percent = 30;
int sync_deposits[2][SYNC_PINS][2];
int sync_rise_deposits[2];
int sync_rise_tms_deposits[2];
int sync_fall_deposits = 0;
int sync_stopped_deposits = 0;
int sync_total = 0;
int sync_ir_flips = 0;
int sync_ir_shift_flips = 0;
int sync_idle_done = 0;
int sync_trst_done = 0;
int sync_last = -100;

// one bit of one synchronizer flop inverted for the current cycle
task automatic sync_deposit(bit meta, int copy, int pin, bit at_rise);
  logic [SYNC_PINS-1:0] value = sync_flop(meta, copy);
  logic [SYNC_PINS-1:0] now = sync_vote(0);
  value[pin] = !value[pin];
  `LIA_TB_FORCE_REQUEST((meta ? SYNC_META_UNIT : SYNC_FLOP_UNIT) + copy, copy, FORCE_DEPOSIT,
                        value)
  #1;
  check(sync_flop(meta, copy) === value, $sformatf(
        "synchronizer %0d %s reads %b after a deposit of %b", copy, meta ? "meta_r" : "sync_r",
        sync_flop(meta, copy), value));
  sync_deposits[meta][pin][value[pin]]++;
  if (at_rise) begin
    sync_rise_deposits[pin == SYNC_TMS]++;
    sync_rise_tms_deposits[now[SYNC_TMS]]++;
  end
  sync_total++;
  sync_last = cycle;
endtask

task automatic sync_ir_flip();
  logic [3:0] value;
  int copy = $urandom_range(2, 0);
  value = sync_ir_copy(copy);
  value[$urandom_range(3, 0)] ^= 1'b1;
  `LIA_TB_FORCE_REQUEST(SYNC_IR_SHIFT_UNIT, copy, FORCE_FLIP, value)
  #1;
  sync_ir_flips++;
  sync_last = cycle;
endtask

// The only process that forces while it runs. The synchronizer outputs are voted here as the block
// votes them, so that the cycles in which a TCK edge reaches the flops can be aimed at.
task automatic sync_upsets();
  logic [SYNC_PINS-1:0] previous = sync_vote(0);
  int tck_changed = cycle;
  int ir_target = -1;
  while (sync_upsets_on) begin
    logic [SYNC_PINS-1:0] meta;
    logic [SYNC_PINS-1:0] now;
    bit rise_now;
    bit rise_next;
    bit fall_now;
    bit fall_next;
    int copy = $urandom_range(2, 0);
    int pick = $urandom_range(99, 0);
    @(negedge clk);
    meta = sync_vote(1);
    now = sync_vote(0);
    rise_now = now[SYNC_TCK] && !previous[SYNC_TCK];
    fall_now = !now[SYNC_TCK] && previous[SYNC_TCK];
    rise_next = meta[SYNC_TCK] && !now[SYNC_TCK];
    fall_next = !meta[SYNC_TCK] && now[SYNC_TCK];
    if (now[SYNC_TCK] !== previous[SYNC_TCK]) tck_changed = cycle;
    previous = now;

    // Shift-IR is seen three cycles after the reference enters it and lasts 64 cycles; half the
    // flips fall in a cycle in which the block shifts
    if (sync_ir_wanted && ir_target < 0 && u_jtag.dut_state == lia_tb_jtag::SH_IR)
      ir_target = $urandom_range(1, 0) ? cycle + 2 + 16 * $urandom_range(4, 1) :
          cycle + $urandom_range(62, 3);
    if (ir_target >= 0 && cycle >= ir_target && cycle >= sync_last + 5) begin
      sync_ir_flip();
      sync_ir_shift_flips++;
      sync_ir_wanted = 0;
      ir_target = -1;
      continue;
    end
    if (ir_target >= 0 && cycle >= ir_target - 5) continue;
    if (cycle < sync_last + 5) continue;

    // one TMS upset at a rising edge while the TAP idles with TCK running
    if (sync_idle_wanted) begin
      if (rise_now) begin
        sync_deposit(0, copy, SYNC_TMS, 1);
        sync_idle_wanted = 0;
        sync_idle_done++;
      end
      continue;
    end

    // TRST_N released in one copy while the pin holds the TAP in reset
    if (sync_trst_wanted) begin
      if (now[SYNC_TRST_N] === 1'b0 && meta[SYNC_TRST_N] === 1'b0) begin
        sync_deposit(sync_trst_meta, copy, SYNC_TRST_N, 0);
        sync_trst_wanted = 0;
        sync_trst_done++;
      end
      continue;
    end
    if (sync_stopped_wanted > 0 && cycle - tck_changed > 16) begin
      sync_deposit($urandom_range(1, 0), copy, $urandom_range(SYNC_PINS - 1, 0), 0);
      sync_stopped_deposits++;
      sync_stopped_wanted--;
      continue;
    end
    if (!sync_random_on) continue;

    if (rise_now && pick < sync_edge_percent)
      sync_deposit(0, copy, $urandom_range(SYNC_PINS - 1, 0), 1);
    else if (rise_next && pick < sync_edge_percent)
      sync_deposit(1, copy, $urandom_range(SYNC_TDI, SYNC_TCK), 0);
    else if ((fall_now || fall_next) && pick < sync_edge_percent / 2) begin
      sync_deposit(fall_next, copy, SYNC_TCK, 0);
      sync_fall_deposits++;
    end else if (pick == 0) begin
      if ($urandom_range(9, 0) == 0) sync_ir_flip();
      else sync_deposit($urandom_range(1, 0), copy, $urandom_range(SYNC_PINS - 1, 0), 0);
    end
  end
endtask

// ADDRESS and WRITE_INC, with one flip of the instruction shift register while WRITE_INC is shifted
task automatic sync_write_inc(int addr, bit [31:0] data[$]);
  bit [3:0] captured;
  bit [31:0] unused;
  int flips = sync_ir_shift_flips;
  u_jtag.scan_ir(lia_tb_jtag::IR_ADDRESS, captured);
  u_jtag.scan_dr(16, addr, unused);
  sync_ir_wanted = 1;
  u_jtag.scan_ir(lia_tb_jtag::IR_WRITE_INC, captured);
  check(captured === 4'b0101, $sformatf("Capture-IR gave %b under synchronizer upsets", captured));
  foreach (data[i]) u_jtag.scan_dr(32, data[i], unused);
  check(sync_ir_shift_flips == flips + 1, "instruction shift register not flipped in Shift-IR");
  sync_ir_wanted = 0;
endtask

// Capture-DR of ADDRESS gives the current address, which the reference holds; the same value is
// shifted back in
task automatic sync_expect_address(string when);
  bit [3:0] captured;
  bit [31:0] seen;
  bit [15:0] expected;
  u_jtag.scan_ir(lia_tb_jtag::IR_ADDRESS, captured);
  expected = u_jtag.dut_addr;
  u_jtag.scan_dr(16, expected, seen);
  check(seen[15:0] === expected, $sformatf(
        "address %04x %s, reference %04x", seen[15:0], when, expected));
endtask

// TCK running with TMS held, in Run-Test/Idle or Test-Logic-Reset, and one TMS upset at an edge
task automatic sync_idle_edges(bit tms_level, int edges);
  bit tdo_bit;
  logic [3:0] held;
  lia_tb_jtag::tap_state_e reference;
  if (tms_level) u_jtag.tms_sequence('{1, 1, 1, 1, 1});
  else u_jtag.goto_idle();
  reference = u_jtag.dut_state;
  u_jtag.wait_cycles(4);
  held = sync_state_copy(0);
  check(sync_state_agree(), $sformatf("TAP state copies differ in %s", reference.name()));
  sync_random_on = 0;
  for (int i = 0; i < edges; i++) begin
    if (i == edges / 2) sync_idle_wanted = 1;
    u_jtag.clock_bit(tms_level, 1'($urandom_range(1, 0)), tdo_bit);
  end
  u_jtag.wait_cycles(4);
  sync_random_on = 1;
  check(!sync_idle_wanted, $sformatf("no TMS upset made in %s", reference.name()));
  check(u_jtag.dut_state == reference, $sformatf(
        "reference left %s with TMS held", reference.name()));
  check(sync_state_agree() && sync_state_copy(0) === held, $sformatf(
        "TAP state copies %0d %0d %0d after a TMS upset in %s, %0d before", sync_state_copy(0),
        sync_state_copy(1), sync_state_copy(2), reference.name(), held));
endtask

// upsets while TCK is stopped
task automatic sync_stopped_upsets(int count);
  sync_stopped_wanted = count;
  wait (sync_stopped_wanted == 0);
  u_jtag.wait_cycles(4);
endtask

// i_trst_n low, released in one synchronizer flop for a cycle
bit sync_trst_meta = 0;

task automatic sync_trst_pulse(bit meta);
  sync_trst_meta = meta;
  sync_trst_wanted = 1;
  u_jtag.reset_trst(24);
  check(!sync_trst_wanted, "no TRST_N upset made while the pin was low");
  sync_trst_wanted = 0;
endtask

// every kind of upset made at least once, and the copies back in agreement
function automatic void sync_expect_done(int min_total);
  check(sync_agree(), "synchronizer or instruction shift register copies differ at the end");
  check(sync_total >= min_total, $sformatf("only %0d synchronizer upsets", sync_total));
  for (int meta = 0; meta < 2; meta++)
    for (int pin = 0; pin < SYNC_PINS; pin++)
      for (int value = 0; value < 2; value++)
        if (meta == 0 || pin != SYNC_TRST_N)
          check(sync_deposits[meta][pin][value] > 0, $sformatf(
                "no %s deposit of %0d in %s", sync_pin_name(pin), value, meta ? "meta_r" : "sync_r"));
  check(sync_rise_tms_deposits[0] >= 10 && sync_rise_tms_deposits[1] >= 10, $sformatf(
        "upsets at rising TCK edges with TMS low %0d, high %0d", sync_rise_tms_deposits[0],
        sync_rise_tms_deposits[1]));
  check(sync_rise_deposits[1] >= 4, $sformatf(
        "only %0d TMS upsets at rising TCK edges", sync_rise_deposits[1]));
  check(sync_fall_deposits > 0 && sync_stopped_deposits >= 12, $sformatf(
        "%0d upsets at falling TCK edges, %0d with TCK stopped", sync_fall_deposits,
        sync_stopped_deposits));
  check(sync_idle_done == 2 && sync_trst_done == 2, $sformatf(
        "%0d idle TMS upsets and %0d TRST_N upsets", sync_idle_done, sync_trst_done));
  $display("synchronizer upsets %0d (%0d at rising edges, TMS low %0d, high %0d), instruction shift flips %0d (%0d in Shift-IR)",
           sync_total, sync_rise_deposits[0] + sync_rise_deposits[1], sync_rise_tms_deposits[0],
           sync_rise_tms_deposits[1], sync_ir_flips, sync_ir_shift_flips);
endfunction

`endif
