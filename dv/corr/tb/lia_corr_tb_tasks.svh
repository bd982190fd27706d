// register map
localparam int ADDR_ID = lia_corr_ref_regs::ADDR_ID;
localparam int ADDR_SCRATCH = lia_corr_ref_regs::ADDR_SCRATCH;
localparam int ADDR_STATUS = lia_corr_ref_regs::ADDR_STATUS;
localparam int ADDR_COMMAND = lia_corr_ref_regs::ADDR_COMMAND;
localparam int ADDR_ALCT_CTRL = lia_corr_ref_regs::ADDR_ALCT_CTRL;
localparam int ADDR_CLCT_CTRL = lia_corr_ref_regs::ADDR_CLCT_CTRL;
localparam int ADDR_MATCH_CTRL = lia_corr_ref_regs::ADDR_MATCH_CTRL;
localparam int ADDR_FAST_CTRL = lia_corr_ref_regs::ADDR_FAST_CTRL;
localparam int ADDR_ORBIT = lia_corr_ref_regs::ADDR_ORBIT;
localparam int ADDR_CNT_FIRST = lia_corr_ref_regs::ADDR_CNT_ALCT_IN;
localparam int ADDR_CNT_GLITCH = lia_corr_ref_regs::ADDR_CNT_GLITCH;
localparam int ADDR_CNT_CAPTURE_ERROR = lia_corr_ref_regs::ADDR_CNT_CAPTURE_ERROR;
localparam int ADDR_CNT_TRANSITIONS = lia_corr_ref_regs::ADDR_CNT_TRANSITIONS;

// settings as written by the tests, to date the segments they send
bit [31:0] input_ctrl[NUM_INPUTS];
bit [31:0] match_ctrl;

function automatic void forget_settings();
  foreach (input_ctrl[n]) input_ctrl[n] = 32'h0000_0100;
  match_ctrl = 32'h0000_0001;
endfunction

function automatic void note_write(int addr, bit [31:0] data);
  if (addr == ADDR_ALCT_CTRL || addr == ADDR_CLCT_CTRL) input_ctrl[addr-ADDR_ALCT_CTRL] = data;
  if (addr == ADDR_MATCH_CTRL) match_ctrl = data;
endfunction

function automatic int sample_phase(int n);
  return int'(input_ctrl[n][2:0]);
endfunction

function automatic int bx_delay(int n);
  return int'(input_ctrl[n][7:4]);
endfunction

function automatic int bxn_diff(int n);
  return int'(input_ctrl[n][21:16]);
endfunction

function automatic int half_width();
  return int'(match_ctrl[2:0]);
endfunction

// time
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

// segments as the inputs are set now
function automatic longint aligned_bx(int n, longint sender_bx);
  longint m = source.capture_bx(n, sender_bx, sample_phase(n));
  return (m < 0) ? -1 : m + bx_delay(n);
endfunction

// sender BX of a segment that should reach aligned BX t, when its transitions are not moved
function automatic longint sender_for(int n, longint t);
  longint m = t - bx_delay(n);
  return source.sent_in(n, m, sample_phase(n));
endfunction

// BXN field that the check expects from a segment of sender BX bx
function automatic int segment_bxn(int n, longint sender_bx);
  longint m = source.capture_bx(n, sender_bx, sample_phase(n));
  if (m < 0) m = sender_bx;
  return sb.predicted_bxn(m - bxn_diff(n)) % 32;
endfunction

// register access; the model follows every committed write by itself
task automatic read_reg(int addr, output bit [31:0] data);
  u_jtag.reg_read(addr, data);
endtask

task automatic expect_reg(int addr);
  bit [31:0] data;
  read_reg(addr, data);
  check(data === sb.read(addr), $sformatf(
        "%s read %08x, model %08x", lia_corr_ref_regs::name(addr), data, sb.read(addr)));
endtask

// consecutive registers through one READ_INC scan, against the model once the scan has ended
task automatic expect_block(int addr, int count);
  bit [31:0] data[$];
  u_jtag.reg_read_block(addr, count, data);
  foreach (data[i])
    check(data[i] === sb.read(addr + i), $sformatf(
          "%s read %08x, model %08x", lia_corr_ref_regs::name(addr + i), data[i], sb.read(addr + i)
          ));
endtask

task automatic write_reg(int addr, bit [31:0] data);
  u_jtag.reg_write(addr, data);
  note_write(addr, data);
  wait_bx(2);
endtask

task automatic set_input(int n, int phase, int delay, bit enable = 1, bit bxn_check = 0,
                         int diff = 0);
  bit [31:0] value = '0;
  value[2:0] = 3'(phase);
  value[7:4] = 4'(delay);
  value[8] = enable;
  value[9] = bxn_check;
  value[21:16] = 6'(diff);
  write_reg(ADDR_ALCT_CTRL + n, value);
endtask

task automatic set_match(int h, bit alct_only = 0, bit clct_only = 0);
  bit [31:0] value = '0;
  value[2:0] = 3'(h);
  value[4]   = alct_only;
  value[5]   = clct_only;
  write_reg(ADDR_MATCH_CTRL, value);
endtask

// every counter and STATUS, when nothing is in flight
task automatic expect_counters();
  expect_reg(ADDR_STATUS);
  expect_block(ADDR_CNT_FIRST, 11);
  expect_block(ADDR_CNT_GLITCH, 13);
  expect_block(ADDR_CNT_CAPTURE_ERROR, 6);
  expect_block(ADDR_CNT_TRANSITIONS, 16);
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

task automatic release_write(output int started);
  @(posedge clk);
  started = cycle;
  u_jtag.tms_sequence('{1, 1, 0});
endtask

// the span from the release of a parked write to TCK low in Update-DR, measured once
int write_span = -1;

task automatic calibrate_writes();
  int started;
  int committed = sb.writes;
  park_write(ADDR_SCRATCH, 32'h5CA7_C4ED);
  release_write(started);
  wait_bx(1);
  check(sb.writes == committed + 1, "calibration write not committed");
  write_span = int'(sb.last_write_t) - started;
endtask

// write in effect from a chosen BX, which must be far enough ahead for the scans (about 170 BX)
task automatic write_at(int addr, bit [31:0] data, longint bx);
  int started;
  longint release_cycle;
  if (write_span < 0) calibrate_writes();
  park_write(addr, data);
  release_cycle = 8 * bx - 5 - write_span - 4;
  check(release_cycle > cycle, $sformatf(
        "write of %s for BX %0d parked too late", lia_corr_ref_regs::name(addr), bx));
  while (cycle < release_cycle - 1) @(posedge clk);
  release_write(started);
  wait_bx(1);
  check(sb.last_write_bx == bx, $sformatf(
        "write of %s took effect in BX %0d, wanted %0d",
        lia_corr_ref_regs::name(
            addr
        ),
        sb.last_write_bx,
        bx
        ));
  note_write(addr, data);
endtask

task automatic start_reset(int cycles = 12);
  @(negedge clk);
  reset_left = cycles;
  wait (rst_n == 1'b0);
  wait (rst_n == 1'b1);
  @(posedge clk);
  forget_settings();
endtask

// no word sent after the current BX; waits until every LCT of the words sent is out
task automatic drain(int count = 40);
  wait_bx(count);
endtask

task automatic finish_test(bit need_lcts = 0);
  string reason = "";
  int total = test_errors + sb.errors + u_jtag.errors;
  $display(
      "summary %s: BX compared %0d (with LCT %0d), LCTs %0d (matched %0d, ALCT-only %0d, CLCT-only %0d), model formed %0d matched (%0d shared), %0d ALCT-only, %0d CLCT-only, merge losses %0d, flushes %0d, segments sent %0d/%0d, dropped %0d/%0d, malformed %0d/%0d, moved transitions %0d/%0d, writes %0d, reset checks %0d, tdo_en checks %0d, cycles %0d",
      test_name, sb.compared_bx, sb.nonzero_bx, sb.lcts_seen, sb.lcts_by_kind[0],
      sb.lcts_by_kind[1], sb.lcts_by_kind[2], sb.model.formed_matched, sb.model.formed_shared,
      sb.model.formed_alct_only, sb.model.formed_clct_only, sb.model.merge_losses,
      sb.model.flushes, source.segments_sent[0], source.segments_sent[1],
      source.segments_dropped[0], source.segments_dropped[1], source.malformed_sent[0],
      source.malformed_sent[1], source.moved_transitions[0], source.moved_transitions[1],
      sb.writes, sb.reset_checks, u_jtag.tdo_en_checks, cycles_run);
  if (total > 0) reason = $sformatf("%0d errors", total);
  else if (sb.compared_bx == 0) reason = "no BX compared";
  else if (need_lcts && sb.lcts_seen == 0) reason = "no LCT compared";
  if (reason != "") begin
    $display("TEST %s FAILED: %s", test_name, reason);
    $fatal(1, "test failed");
  end
  $display("TEST %s PASSED", test_name);
  $finish;
endtask
