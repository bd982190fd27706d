// the including testbench declares IDCODE, ID_WORD, STATUS_UPSET, STATUS_RESET_MASK,
// ADDR_CNT_UPSET and COMMAND_CLEAR_UPSET ahead of this file and instantiates the
// block as dut after it

localparam int CLOCK_HALF_PS = 1563;
localparam int TCK_HALF_CYCLES = 10;
localparam int RESET_CYCLES = 40;
localparam int WATCHDOG_CYCLES = 200000;

// instructions and addresses
localparam logic [3:0] IR_IDCODE = 4'h1;
localparam logic [3:0] IR_ADDRESS = 4'h2;
localparam logic [3:0] IR_WRITE = 4'h3;
localparam logic [3:0] IR_READ = 4'h4;
localparam logic [15:0] ADDR_ID = 16'h0000;
localparam logic [15:0] ADDR_SCRATCH = 16'h0001;
localparam logic [15:0] ADDR_STATUS = 16'h0002;
localparam logic [15:0] ADDR_COMMAND = 16'h0003;

localparam logic [31:0] SCRATCH_WORD = 32'hA5A5_5A5A;

logic i_clk = 1'b0;
logic i_rst_n = 1'b0;
logic i_bx0 = 1'b0;
logic i_bc_reset = 1'b0;
logic i_resync = 1'b0;
logic i_tck = 1'b0;
logic i_tms = 1'b1;
logic i_tdi = 1'b0;
logic i_trst_n = 1'b1;
logic o_tdo;
logic o_tdo_en;
logic o_bx_strobe;

int   edge_count;
int   cycle;
int   errors = 0;
logic upset_value;

// SCRATCH bit 3 in copies a and b, by the names that synthesis gives the
// flops, so a new netlist may need new names here
wire  upset_peer_q = dut.\u_cfg.u_regs.u_scratch.u_copy_a .\copy_r[3]$_SDFF_PP0_ .QN;
wire  upset_copy_q = dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .QN;
wire  upset_copy_d = dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .D;

always #(CLOCK_HALF_PS * 1ps) i_clk = ~i_clk;

task automatic fail(input string text);
  errors++;
  $error("cycle %0d: %s", cycle, text);
endtask

// cycle t is the one ended by the rising edge that samples pin sample t
always @(posedge i_clk) edge_count <= edge_count + 1;
assign cycle = edge_count - RESET_CYCLES;

// strobe and TAP checks, taken in the middle of each cycle
always @(negedge i_clk) begin
  if (cycle >= -2) begin
    if ($isunknown({o_bx_strobe, o_tdo_en})) begin
      fail($sformatf("control output unknown: strobe %b tdo_en %b", o_bx_strobe, o_tdo_en));
    end
    if (o_bx_strobe !== (cycle < 0 || cycle % 8 == 0)) begin
      fail($sformatf("bx strobe %b", o_bx_strobe));
    end
  end
end

// returns just after the edge, once the cycle count has moved on
task automatic wait_cycles(input int count);
  repeat (count) @(posedge i_clk);
  #1ps;
endtask

// pins change just after a rising edge
task automatic tck_pulse(input logic tms, input logic tdi, output logic tdo);
  i_tms = tms;
  i_tdi = tdi;
  wait_cycles(TCK_HALF_CYCLES);
  tdo   = o_tdo;
  i_tck = 1'b1;
  wait_cycles(TCK_HALF_CYCLES);
  i_tck = 1'b0;
endtask

task automatic tap_reset();
  logic unused_tdo;
  repeat (6) tck_pulse(1'b1, 1'b0, unused_tdo);
  tck_pulse(1'b0, 1'b0, unused_tdo);
endtask

// from and back to Run-Test/Idle
task automatic shift(input logic is_ir, input int length, input logic [31:0] data_in,
                     output logic [31:0] data_out);
  logic tdo;
  data_out = '0;
  tck_pulse(1'b1, 1'b0, tdo);
  if (is_ir) tck_pulse(1'b1, 1'b0, tdo);
  tck_pulse(1'b0, 1'b0, tdo);
  tck_pulse(1'b0, 1'b0, tdo);
  for (int bit_index = 0; bit_index < length; bit_index++) begin
    tck_pulse(bit_index == length - 1, data_in[bit_index], tdo);
    data_out[bit_index] = tdo;
  end
  tck_pulse(1'b1, 1'b0, tdo);
  tck_pulse(1'b0, 1'b0, tdo);
endtask

task automatic write_register(input logic [15:0] address, input logic [31:0] data);
  logic [31:0] unused;
  shift(1'b1, 4, 32'(IR_ADDRESS), unused);
  shift(1'b0, 16, 32'(address), unused);
  shift(1'b1, 4, 32'(IR_WRITE), unused);
  shift(1'b0, 32, data, unused);
endtask

task automatic read_register(input logic [15:0] address, output logic [31:0] data);
  logic [31:0] unused;
  shift(1'b1, 4, 32'(IR_ADDRESS), unused);
  shift(1'b0, 16, 32'(address), unused);
  shift(1'b1, 4, 32'(IR_READ), unused);
  shift(1'b0, 32, '0, data);
endtask

task automatic expect_register(input logic [15:0] address, input logic [31:0] mask,
                               input logic [31:0] expected);
  logic [31:0] data;
  read_register(address, data);
  if ((data & mask) !== (expected & mask)) begin
    fail($sformatf("register %h reads %h, expected %h under mask %h", address, data, expected, mask
         ));
  end
endtask

// reset, then the TAP and the identification registers
task automatic start_block();
  logic [31:0] data;
  wait_cycles(RESET_CYCLES);
  i_rst_n = 1'b1;
  wait_cycles(20);

  tap_reset();
  shift(1'b0, 32, '0, data);
  if (data !== IDCODE) fail($sformatf("IDCODE %h after TAP reset", data));
  shift(1'b1, 4, 32'(IR_IDCODE), data);
  shift(1'b0, 32, '0, data);
  if (data !== IDCODE) fail($sformatf("IDCODE %h", data));
  expect_register(ADDR_ID, '1, ID_WORD);
  expect_register(ADDR_STATUS, STATUS_RESET_MASK, 0);
endtask

// one copy of SCRATCH bit 3 takes a wrong value at one clock edge
task automatic check_upset();
  write_register(ADDR_SCRATCH, SCRATCH_WORD);
  expect_register(ADDR_SCRATCH, '1, SCRATCH_WORD);
  expect_register(ADDR_CNT_UPSET, '1, 0);
  expect_register(ADDR_STATUS, 32'h1 << STATUS_UPSET, 0);

  @(negedge i_clk);
  if (upset_copy_q !== upset_peer_q) begin
    fail("copies differ before the upset");
  end
  upset_value = ~upset_copy_d;
  force dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .D = upset_value;
  @(negedge i_clk);
  release dut.\u_cfg.u_regs.u_scratch.u_copy_b .\copy_r[3]$_SDFF_PP0_ .D;
  if (upset_copy_q === upset_peer_q) begin
    fail("forced copy did not take the wrong value");
  end
  @(negedge i_clk);
  if (upset_copy_q !== upset_peer_q) begin
    fail("forced copy not corrected in the next cycle");
  end

  expect_register(ADDR_SCRATCH, '1, SCRATCH_WORD);
  expect_register(ADDR_CNT_UPSET, '1, 1);
  expect_register(ADDR_STATUS, 32'h1 << STATUS_UPSET, 32'h1 << STATUS_UPSET);
  $display("upset of SCRATCH bit 3 copy b corrected and counted once");
  write_register(ADDR_COMMAND, COMMAND_CLEAR_UPSET);
  expect_register(ADDR_STATUS, 32'h1 << STATUS_UPSET, 0);
  expect_register(ADDR_CNT_UPSET, '1, 1);
endtask

task automatic finish_run(input string name);
  wait_cycles(64);
  if (errors == 0) $display("PASS %s", name);
  else $fatal(1, "FAIL %s: %0d errors", name, errors);
  $finish;
endtask

initial begin
  wait_cycles(WATCHDOG_CYCLES);
  $fatal(1, "watchdog");
end
