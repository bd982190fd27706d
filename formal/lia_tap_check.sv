module lia_tap_check
  import lia_reg_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  // state codes of the design
  localparam logic [3:0] TEST_LOGIC_RESET = 4'h0;
  localparam logic [3:0] RUN_TEST_IDLE = 4'h1;
  localparam logic [3:0] SELECT_DR_SCAN = 4'h2;
  localparam logic [3:0] CAPTURE_DR = 4'h3;
  localparam logic [3:0] SHIFT_DR = 4'h4;
  localparam logic [3:0] EXIT1_DR = 4'h5;
  localparam logic [3:0] PAUSE_DR = 4'h6;
  localparam logic [3:0] EXIT2_DR = 4'h7;
  localparam logic [3:0] UPDATE_DR = 4'h8;
  localparam logic [3:0] SELECT_IR_SCAN = 4'h9;
  localparam logic [3:0] CAPTURE_IR = 4'hA;
  localparam logic [3:0] SHIFT_IR = 4'hB;
  localparam logic [3:0] EXIT1_IR = 4'hC;
  localparam logic [3:0] PAUSE_IR = 4'hD;
  localparam logic [3:0] EXIT2_IR = 4'hE;
  localparam logic [3:0] UPDATE_IR = 4'hF;
  localparam int COUNT_W = 6;
  localparam logic [COUNT_W-1:0] COUNT_MAX = COUNT_W'(LIA_DATA_LENGTH + 1);
  localparam logic [2:0] RESET_TCKS = 3'd5;

  logic [ 3:0] ref_state_r;
  // the tdo path is not among the proved properties
  /* verilator lint_off UNUSEDSIGNAL */
  logic        tdo;
  logic        tdo_en;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 2:0] wr_req;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic        rd_req;
  logic [15:0] rd_addr;

  // pins, tck high and low for at least the specified eight cycles in simulation
  localparam logic [3:0] TCK_HOLD = 4'd8;

  logic tck_r;
  logic tck;
  logic [3:0] tck_hold_r;
  logic trst_n;

`ifdef FORMAL
  // the proof lets tck toggle in any cycle, which covers every legal tck
  assign tck = i_stim[0] ? !tck_r : tck_r;
`else
  assign tck = (tck_hold_r >= TCK_HOLD && (i_stim[0] || i_stim[1])) ? !tck_r : tck_r;
`endif
  assign trst_n = |i_stim[20:5];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tck_r <= 1'b0;
      tck_hold_r <= '0;
    end else begin
      tck_r <= tck;
      tck_hold_r <= (tck != tck_r) ? 4'd1 : (tck_hold_r == TCK_HOLD) ? TCK_HOLD : tck_hold_r + 4'd1;
    end
  end

  // shifts are mostly long, so that whole registers are shifted in simulation
  logic tms_pin;
  logic shifting;

  assign shifting = (ref_state_r == SHIFT_DR) || (ref_state_r == SHIFT_IR);
  assign tms_pin  = shifting ? &i_stim[25:21] : i_stim[2];

  // the register bus answers a read in the cycle after the request
  logic rd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_req;
    end
  end

  lia_tap u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tck(tck),
      .i_tms(tms_pin),
      .i_tdi(i_stim[4]),
      .i_trst_n(trst_n),
      .o_tdo(tdo),
      .o_tdo_en(tdo_en),
      .o_wr_req(wr_req),
      .o_wr_addr(wr_addr),
      .o_wr_data(wr_data),
      .o_rd_req(rd_req),
      .o_rd_addr(rd_addr),
      .i_rd_valid(rd_valid_r),
      .i_rd_data(i_stim[63:32])
  );

  // One copy of one register or of the pin synchronizers is forced in a cycle at most. Targets 0 to
  // 17 are register target / 3, copy target % 3, in the order tck, state, instruction, shift count,
  // address and instruction shift register. Targets 18 to 20 are synchronizer copies 0 to 2.
  localparam int UPSET_REGISTERS = 6;
  localparam int SYNC_TARGET = 3 * UPSET_REGISTERS;
  localparam int UPSET_TARGETS = SYNC_TARGET + 3;
  localparam int TCK_REGISTER = 0;
  localparam int STATE_REGISTER = 1;
  localparam int IR_REGISTER = 2;
  localparam int COUNT_REGISTER = 3;
  localparam int ADDRESS_REGISTER = 4;
  localparam int IR_SHIFT_REGISTER = 5;

  logic [4:0] upset_target;
  logic upset;
  logic upset_sync;
  logic [1:0] sync_forced_r;
  logic [15:0] upset_value;

  // A forced synchronizer feeds its copy of the registers for up to two cycles, so no other force
  // comes in the two cycles after it. Two differing copies would be a second upset.
  assign upset_target = i_stim[68:64];
  assign upset = i_rst_n && (upset_target < 5'(UPSET_TARGETS)) && (i_stim[71:69] == '0)
      && (sync_forced_r == '0);
  assign upset_sync = upset && (upset_target >= 5'(SYNC_TARGET));
  assign upset_value = i_stim[95:80];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_forced_r <= '0;
    end else begin
      sync_forced_r <= {sync_forced_r[0], upset_sync};
    end
  end

  // copies a, b, c as 0, 1, 2
  logic [2:0] tck_copy;
  logic [2:0][3:0] state_copy;
  logic [2:0][LIA_IR_LENGTH-1:0] ir_copy;
  logic [2:0][COUNT_W-1:0] count_copy;
  logic [2:0][15:0] address_copy;
  logic [2:0][LIA_IR_LENGTH-1:0] ir_shift_copy;
  logic [2:0] wr_req_copy;
  logic [2:0][3:0] pin_copy;

  assign tck_copy = {
    u_dut.u_tck.u_copy_c.copy_r, u_dut.u_tck.u_copy_b.copy_r, u_dut.u_tck.u_copy_a.copy_r
  };
  assign state_copy = {
    u_dut.u_state.u_copy_c.copy_r, u_dut.u_state.u_copy_b.copy_r, u_dut.u_state.u_copy_a.copy_r
  };
  assign ir_copy = {
    u_dut.u_ir.u_copy_c.copy_r, u_dut.u_ir.u_copy_b.copy_r, u_dut.u_ir.u_copy_a.copy_r
  };
  assign count_copy = {
    u_dut.u_shift_count.u_copy_c.copy_r,
    u_dut.u_shift_count.u_copy_b.copy_r,
    u_dut.u_shift_count.u_copy_a.copy_r
  };
  assign address_copy = {
    u_dut.u_address.u_copy_c.copy_r,
    u_dut.u_address.u_copy_b.copy_r,
    u_dut.u_address.u_copy_a.copy_r
  };
  assign ir_shift_copy = {
    u_dut.u_ir_shift.u_copy_c.copy_r,
    u_dut.u_ir_shift.u_copy_b.copy_r,
    u_dut.u_ir_shift.u_copy_a.copy_r
  };
  assign wr_req_copy = {
    u_dut.u_wr_req.u_copy_c.copy_r, u_dut.u_wr_req.u_copy_b.copy_r, u_dut.u_wr_req.u_copy_a.copy_r
  };
  assign pin_copy = {
    u_dut.g_sync_copy[2].u_sync.sync_r,
    u_dut.g_sync_copy[1].u_sync.sync_r,
    u_dut.g_sync_copy[0].u_sync.sync_r
  };

  // copies that differ from the other two, and registers of which two copies at least agree
  logic [UPSET_REGISTERS-1:0][2:0] odd;
  logic [UPSET_REGISTERS-1:0] majority;

  for (genvar k = 0; k < 3; k++) begin : g_odd
    assign odd[TCK_REGISTER][k] = (tck_copy[k] != tck_copy[(k+1)%3])
        && (tck_copy[k] != tck_copy[(k+2)%3]);
    assign odd[STATE_REGISTER][k] = (state_copy[k] != state_copy[(k+1)%3])
        && (state_copy[k] != state_copy[(k+2)%3]);
    assign odd[IR_REGISTER][k] = (ir_copy[k] != ir_copy[(k+1)%3])
        && (ir_copy[k] != ir_copy[(k+2)%3]);
    assign odd[COUNT_REGISTER][k] = (count_copy[k] != count_copy[(k+1)%3])
        && (count_copy[k] != count_copy[(k+2)%3]);
    assign odd[ADDRESS_REGISTER][k] = (address_copy[k] != address_copy[(k+1)%3])
        && (address_copy[k] != address_copy[(k+2)%3]);
    assign odd[IR_SHIFT_REGISTER][k] = (ir_shift_copy[k] != ir_shift_copy[(k+1)%3])
        && (ir_shift_copy[k] != ir_shift_copy[(k+2)%3]);
  end

  assign majority[TCK_REGISTER] = (tck_copy[0] == tck_copy[1]) || (tck_copy[1] == tck_copy[2])
      || (tck_copy[0] == tck_copy[2]);
  assign majority[STATE_REGISTER] = (state_copy[0] == state_copy[1])
      || (state_copy[1] == state_copy[2]) || (state_copy[0] == state_copy[2]);
  assign majority[IR_REGISTER] = (ir_copy[0] == ir_copy[1]) || (ir_copy[1] == ir_copy[2])
      || (ir_copy[0] == ir_copy[2]);
  assign majority[COUNT_REGISTER] = (count_copy[0] == count_copy[1])
      || (count_copy[1] == count_copy[2]) || (count_copy[0] == count_copy[2]);
  assign majority[ADDRESS_REGISTER] = (address_copy[0] == address_copy[1])
      || (address_copy[1] == address_copy[2]) || (address_copy[0] == address_copy[2]);
  assign majority[IR_SHIFT_REGISTER] = (ir_shift_copy[0] == ir_shift_copy[1])
      || (ir_shift_copy[1] == ir_shift_copy[2]) || (ir_shift_copy[0] == ir_shift_copy[2]);

  // pins as the controller sees them
  logic rise;
  logic fall;
  logic tms;
  logic tdi;
  logic tap_reset;
  logic [3:0] pins;

  assign rise = u_dut.rise;
  assign fall = u_dut.fall;
  assign tms = u_dut.tms;
  assign tdi = u_dut.tdi;
  assign tap_reset = !i_rst_n || !u_dut.trst_n;
  assign pins = {u_dut.trst_n, u_dut.tdi, u_dut.tms, u_dut.tck};

  // synchronizer copies whose sample differs from the vote, now and at the last edge
  logic [2:0] pin_odd;
  logic [2:0] pin_odd_r;

  for (genvar k = 0; k < 3; k++) begin : g_pin_odd
    assign pin_odd[k] = (pin_copy[k] != pins);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_odd_r <= '0;
    end else begin
      pin_odd_r <= pin_odd;
    end
  end

  // reference controller of IEEE 1149.1
  function automatic logic [3:0] next_state(logic [3:0] state, logic tms_bit);
    case (state)
      TEST_LOGIC_RESET: return tms_bit ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE: return tms_bit ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN: return tms_bit ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR: return tms_bit ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return tms_bit ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return tms_bit ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: return tms_bit ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return tms_bit ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: return tms_bit ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN: return tms_bit ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR: return tms_bit ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return tms_bit ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return tms_bit ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: return tms_bit ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return tms_bit ? UPDATE_IR : SHIFT_IR;
      default: return tms_bit ? SELECT_DR_SCAN : RUN_TEST_IDLE;
    endcase
  endfunction

  logic [2:0] tms_high_r;

  always_ff @(posedge i_clk) begin
    if (tap_reset) begin
      ref_state_r <= TEST_LOGIC_RESET;
      tms_high_r  <= '0;
    end else if (rise) begin
      ref_state_r <= next_state(ref_state_r, tms);
      tms_high_r  <= !tms ? '0 : (tms_high_r == RESET_TCKS) ? RESET_TCKS : tms_high_r + 3'd1;
    end
  end

  // bits shifted since capture, and the last bits shifted in
  logic [COUNT_W-1:0] ir_count_r;
  logic [COUNT_W-1:0] dr_count_r;
  logic [LIA_IR_LENGTH-1:0] ir_bits_r;
  logic [LIA_DATA_LENGTH-1:0] dr_bits_r;

  always_ff @(posedge i_clk) begin
    if (tap_reset) begin
      ir_count_r <= '0;
      dr_count_r <= '0;
      ir_bits_r  <= '0;
      dr_bits_r  <= '0;
    end else if (rise) begin
      if (ref_state_r == CAPTURE_IR) begin
        ir_count_r <= '0;
      end
      if (ref_state_r == CAPTURE_DR) begin
        dr_count_r <= '0;
      end
      if (ref_state_r == SHIFT_IR) begin
        ir_count_r <= (ir_count_r == COUNT_MAX) ? COUNT_MAX : ir_count_r + COUNT_W'(1);
        ir_bits_r  <= {tdi, ir_bits_r[LIA_IR_LENGTH-1:1]};
      end
      if (ref_state_r == SHIFT_DR) begin
        dr_count_r <= (dr_count_r == COUNT_MAX) ? COUNT_MAX : dr_count_r + COUNT_W'(1);
        dr_bits_r  <= {tdi, dr_bits_r[LIA_DATA_LENGTH-1:1]};
      end
    end
  end

  // reference instruction, address and writes
  logic [LIA_IR_LENGTH-1:0] ref_ir_r;
  logic [15:0] ref_address_r;
  logic ref_wr_req_r;
  logic [15:0] ref_wr_addr_r;
  logic [31:0] ref_wr_data_r;
  logic update_dr;
  logic ref_write;
  logic ref_read;
  logic ref_increment;

  assign update_dr = fall && ref_state_r == UPDATE_DR;
  assign ref_write = (ref_ir_r == LIA_IR_WRITE) || (ref_ir_r == LIA_IR_WRITE_INC);
  assign ref_read = (ref_ir_r == LIA_IR_READ) || (ref_ir_r == LIA_IR_READ_INC);
  assign ref_increment = (ref_ir_r == LIA_IR_WRITE_INC) || (ref_ir_r == LIA_IR_READ_INC);

  always_ff @(posedge i_clk) begin
    if (tap_reset || ref_state_r == TEST_LOGIC_RESET) begin
      ref_ir_r <= LIA_IR_IDCODE;
    end else if (fall && ref_state_r == UPDATE_IR && ir_count_r >= COUNT_W'(LIA_IR_LENGTH)) begin
      ref_ir_r <= ir_bits_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_address_r <= '0;
      ref_wr_req_r  <= 1'b0;
      ref_wr_addr_r <= '0;
      ref_wr_data_r <= '0;
    end else begin
      ref_wr_req_r <= 1'b0;
      if (rise && !tap_reset && ref_state_r == CAPTURE_DR && ref_read && ref_increment) begin
        ref_address_r <= ref_address_r + 16'd1;
      end
      if (update_dr && ref_ir_r == LIA_IR_ADDRESS && dr_count_r >= COUNT_W'(LIA_ADDRESS_LENGTH)) begin
        ref_address_r <= dr_bits_r[31:16];
      end
      if (update_dr && ref_write && dr_count_r >= COUNT_W'(LIA_DATA_LENGTH)) begin
        ref_wr_req_r  <= 1'b1;
        ref_wr_addr_r <= ref_address_r;
        ref_wr_data_r <= dr_bits_r;
        if (ref_increment) begin
          ref_address_r <= ref_address_r + 16'd1;
        end
      end
    end
  end

  // write request copies, of which a copy fed a differing sample at the last edge may differ
  logic [2:0] wr_req_expected;
  logic wr_req_voted;

  assign wr_req_expected = {3{ref_wr_req_r}};
  assign wr_req_voted = u_dut.wr_req;

  // The next values that the voted registers give, one step at a time. With at most one copy of each
  // register upset, every copy not upset at the last edge must hold them.
  logic [3:0] voted_state;
  logic [LIA_IR_LENGTH-1:0] voted_ir;
  logic [COUNT_W-1:0] voted_count;
  logic [15:0] voted_address;
  logic [LIA_IR_LENGTH-1:0] voted_ir_shift;
  logic voted_write;
  logic voted_increment;
  logic [COUNT_W-1:0] voted_length;
  logic step_tck_r;
  logic [3:0] step_state_r;
  logic [LIA_IR_LENGTH-1:0] step_ir_r;
  logic [COUNT_W-1:0] step_count_r;
  logic [15:0] step_address_r;
  logic [LIA_IR_LENGTH-1:0] step_ir_shift_r;
  logic step_wr_req_r;

  assign voted_state = u_dut.state;
  assign voted_ir = u_dut.ir;
  assign voted_count = u_dut.shift_count;
  assign voted_address = u_dut.address;
  assign voted_ir_shift = u_dut.ir_shift;
  assign voted_write = (voted_ir == LIA_IR_WRITE) || (voted_ir == LIA_IR_WRITE_INC);
  assign voted_increment = (voted_ir == LIA_IR_WRITE_INC) || (voted_ir == LIA_IR_READ_INC);

  always_comb begin
    case (voted_ir)
      LIA_IR_IDCODE, LIA_IR_WRITE, LIA_IR_WRITE_INC, LIA_IR_READ, LIA_IR_READ_INC:
      voted_length = COUNT_W'(LIA_DATA_LENGTH);
      LIA_IR_ADDRESS: voted_length = COUNT_W'(LIA_ADDRESS_LENGTH);
      default: voted_length = COUNT_W'(1);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_tck_r <= 1'b0;
      step_state_r <= TEST_LOGIC_RESET;
      step_ir_r <= LIA_IR_IDCODE;
      step_count_r <= '0;
      step_address_r <= '0;
      step_ir_shift_r <= '0;
      step_wr_req_r <= 1'b0;
    end else begin
      step_tck_r <= u_dut.tck;
      step_state_r <= voted_state;
      step_ir_r <= voted_ir;
      step_count_r <= voted_count;
      step_address_r <= voted_address;
      step_ir_shift_r <= voted_ir_shift;
      step_wr_req_r <= 1'b0;
      if (!u_dut.trst_n) begin
        step_state_r <= TEST_LOGIC_RESET;
        step_ir_r <= LIA_IR_IDCODE;
        step_count_r <= '0;
        step_ir_shift_r <= '0;
      end else begin
        if (rise) begin
          step_state_r <= next_state(voted_state, tms);
          if (voted_state == CAPTURE_IR || voted_state == CAPTURE_DR) begin
            step_count_r <= '0;
          end
          if ((voted_state == SHIFT_IR || voted_state == SHIFT_DR) && voted_count < COUNT_MAX) begin
            step_count_r <= voted_count + COUNT_W'(1);
          end
          if (voted_state == CAPTURE_DR && voted_increment && !voted_write) begin
            step_address_r <= voted_address + 16'd1;
          end
          if (voted_state == CAPTURE_IR) begin
            step_ir_shift_r <= LIA_IR_CAPTURE;
          end
          if (voted_state == SHIFT_IR) begin
            step_ir_shift_r <= {tdi, voted_ir_shift[LIA_IR_LENGTH-1:1]};
          end
        end
        if (voted_state == TEST_LOGIC_RESET) begin
          step_ir_r <= LIA_IR_IDCODE;
        end else if (fall && voted_state == UPDATE_IR && voted_count >= COUNT_W'(LIA_IR_LENGTH)) begin
          step_ir_r <= voted_ir_shift;
        end
        if (fall && voted_state == UPDATE_DR && voted_count >= voted_length) begin
          if (voted_ir == LIA_IR_ADDRESS) begin
            step_address_r <= u_dut.dr_shift_r[15:0];
          end
          if (voted_write) begin
            step_wr_req_r <= 1'b1;
            if (voted_increment) begin
              step_address_r <= voted_address + 16'd1;
            end
          end
        end
      end
    end
  end

  // copies that hold the stepped value
  logic [UPSET_REGISTERS-1:0][2:0] stepped;

  for (genvar k = 0; k < 3; k++) begin : g_stepped
    assign stepped[TCK_REGISTER][k] = (tck_copy[k] == step_tck_r);
    assign stepped[STATE_REGISTER][k] = (state_copy[k] == step_state_r);
    assign stepped[IR_REGISTER][k] = (ir_copy[k] == step_ir_r);
    assign stepped[COUNT_REGISTER][k] = (count_copy[k] == step_count_r);
    assign stepped[ADDRESS_REGISTER][k] = (address_copy[k] == step_address_r);
    assign stepped[IR_SHIFT_REGISTER][k] = (ir_shift_copy[k] == step_ir_shift_r);
  end

  // Copies that may differ: a register copy forced at the last edge, and every copy of a
  // synchronizer copy whose sample differed from the vote at the last edge.
  logic [UPSET_TARGETS-1:0] upset_seen;
  logic [2:0] sync_seen_r;
  logic [UPSET_REGISTERS-1:0][2:0] excused;

  assign excused = upset_seen[SYNC_TARGET-1:0] | {UPSET_REGISTERS{pin_odd_r}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_seen_r <= '0;
    end else begin
      sync_seen_r <= upset_seen[UPSET_TARGETS-1:SYNC_TARGET];
    end
  end

`ifdef FORMAL
  // the proof script gives the chosen copy a free value at the next edge
  (* keep *)logic upset_tck_a;
  (* keep *)logic upset_tck_b;
  (* keep *)logic upset_tck_c;
  (* keep *)logic upset_state_a;
  (* keep *)logic upset_state_b;
  (* keep *)logic upset_state_c;
  (* keep *)logic upset_ir_a;
  (* keep *)logic upset_ir_b;
  (* keep *)logic upset_ir_c;
  (* keep *)logic upset_count_a;
  (* keep *)logic upset_count_b;
  (* keep *)logic upset_count_c;
  (* keep *)logic upset_address_a;
  (* keep *)logic upset_address_b;
  (* keep *)logic upset_address_c;
  (* keep *)logic upset_ir_shift_a;
  (* keep *)logic upset_ir_shift_b;
  (* keep *)logic upset_ir_shift_c;
  (* keep *)logic upset_sync_a;
  (* keep *)logic upset_sync_b;
  (* keep *)logic upset_sync_c;

  assign upset_tck_a = upset && (upset_target == 5'd0);
  assign upset_tck_b = upset && (upset_target == 5'd1);
  assign upset_tck_c = upset && (upset_target == 5'd2);
  assign upset_state_a = upset && (upset_target == 5'd3);
  assign upset_state_b = upset && (upset_target == 5'd4);
  assign upset_state_c = upset && (upset_target == 5'd5);
  assign upset_ir_a = upset && (upset_target == 5'd6);
  assign upset_ir_b = upset && (upset_target == 5'd7);
  assign upset_ir_c = upset && (upset_target == 5'd8);
  assign upset_count_a = upset && (upset_target == 5'd9);
  assign upset_count_b = upset && (upset_target == 5'd10);
  assign upset_count_c = upset && (upset_target == 5'd11);
  assign upset_address_a = upset && (upset_target == 5'd12);
  assign upset_address_b = upset && (upset_target == 5'd13);
  assign upset_address_c = upset && (upset_target == 5'd14);
  assign upset_ir_shift_a = upset && (upset_target == 5'd15);
  assign upset_ir_shift_b = upset && (upset_target == 5'd16);
  assign upset_ir_shift_c = upset && (upset_target == 5'd17);
  assign upset_sync_a = upset && (upset_target == 5'd18);
  assign upset_sync_b = upset && (upset_target == 5'd19);
  assign upset_sync_c = upset && (upset_target == 5'd20);

  // targets forced at the last edge
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    upset_seen <= '0;
    if (upset) begin
      upset_seen[upset_target] <= 1'b1;
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
`ifndef TAP_UPSETS
      assert (u_dut.state == ref_state_r);
      if (tms_high_r == RESET_TCKS) begin
        assert (u_dut.state == TEST_LOGIC_RESET);
      end
      assert (u_dut.ir == ref_ir_r);
      assert (rd_addr == ref_address_r);
      assert (wr_req == wr_req_expected);
      if (|wr_req) begin
        assert (wr_addr == ref_wr_addr_r && wr_data == ref_wr_data_r);
      end
`endif
`ifdef TAP_UPSETS
      assert (majority == '1);
      assert ((odd & ~excused) == '0);
      assert ((pin_odd & ~(upset_seen[UPSET_TARGETS-1:SYNC_TARGET] | sync_seen_r)) == '0);
      assert ((~stepped & ~excused) == '0);
      assert (wr_req_voted == step_wr_req_r);
      assert (((wr_req_copy ^ {3{step_wr_req_r}}) & ~pin_odd_r) == '0);
`else
      assert (odd == '0 && pin_odd == '0);
      assert (wr_req_copy == wr_req_expected);
`endif
    end
  end
`else
  // the chosen copy takes a value half a cycle before the edge, as an upset would give it
  always @(negedge i_clk) begin
    upset_seen = '0;
    if (upset) begin
      upset_seen[upset_target] = 1'b1;
      case (upset_target)
        5'd0: begin
          force u_dut.u_tck.u_copy_a.copy_r = upset_value[0];
          release u_dut.u_tck.u_copy_a.copy_r;
        end
        5'd1: begin
          force u_dut.u_tck.u_copy_b.copy_r = upset_value[0];
          release u_dut.u_tck.u_copy_b.copy_r;
        end
        5'd2: begin
          force u_dut.u_tck.u_copy_c.copy_r = upset_value[0];
          release u_dut.u_tck.u_copy_c.copy_r;
        end
        5'd3: begin
          force u_dut.u_state.u_copy_a.copy_r = upset_value[3:0];
          release u_dut.u_state.u_copy_a.copy_r;
        end
        5'd4: begin
          force u_dut.u_state.u_copy_b.copy_r = upset_value[3:0];
          release u_dut.u_state.u_copy_b.copy_r;
        end
        5'd5: begin
          force u_dut.u_state.u_copy_c.copy_r = upset_value[3:0];
          release u_dut.u_state.u_copy_c.copy_r;
        end
        5'd6: begin
          force u_dut.u_ir.u_copy_a.copy_r = upset_value[3:0];
          release u_dut.u_ir.u_copy_a.copy_r;
        end
        5'd7: begin
          force u_dut.u_ir.u_copy_b.copy_r = upset_value[3:0];
          release u_dut.u_ir.u_copy_b.copy_r;
        end
        5'd8: begin
          force u_dut.u_ir.u_copy_c.copy_r = upset_value[3:0];
          release u_dut.u_ir.u_copy_c.copy_r;
        end
        5'd9: begin
          force u_dut.u_shift_count.u_copy_a.copy_r = upset_value[5:0];
          release u_dut.u_shift_count.u_copy_a.copy_r;
        end
        5'd10: begin
          force u_dut.u_shift_count.u_copy_b.copy_r = upset_value[5:0];
          release u_dut.u_shift_count.u_copy_b.copy_r;
        end
        5'd11: begin
          force u_dut.u_shift_count.u_copy_c.copy_r = upset_value[5:0];
          release u_dut.u_shift_count.u_copy_c.copy_r;
        end
        5'd12: begin
          force u_dut.u_address.u_copy_a.copy_r = upset_value;
          release u_dut.u_address.u_copy_a.copy_r;
        end
        5'd13: begin
          force u_dut.u_address.u_copy_b.copy_r = upset_value;
          release u_dut.u_address.u_copy_b.copy_r;
        end
        5'd14: begin
          force u_dut.u_address.u_copy_c.copy_r = upset_value;
          release u_dut.u_address.u_copy_c.copy_r;
        end
        5'd15: begin
          force u_dut.u_ir_shift.u_copy_a.copy_r = upset_value[3:0];
          release u_dut.u_ir_shift.u_copy_a.copy_r;
        end
        5'd16: begin
          force u_dut.u_ir_shift.u_copy_b.copy_r = upset_value[3:0];
          release u_dut.u_ir_shift.u_copy_b.copy_r;
        end
        5'd17: begin
          force u_dut.u_ir_shift.u_copy_c.copy_r = upset_value[3:0];
          release u_dut.u_ir_shift.u_copy_c.copy_r;
        end
        5'd18: begin
          force u_dut.g_sync_copy[0].u_sync.meta_r = upset_value[3:0];
          force u_dut.g_sync_copy[0].u_sync.sync_r = upset_value[7:4];
          release u_dut.g_sync_copy[0].u_sync.meta_r;
          release u_dut.g_sync_copy[0].u_sync.sync_r;
        end
        5'd19: begin
          force u_dut.g_sync_copy[1].u_sync.meta_r = upset_value[3:0];
          force u_dut.g_sync_copy[1].u_sync.sync_r = upset_value[7:4];
          release u_dut.g_sync_copy[1].u_sync.meta_r;
          release u_dut.g_sync_copy[1].u_sync.sync_r;
        end
        5'd20: begin
          force u_dut.g_sync_copy[2].u_sync.meta_r = upset_value[3:0];
          force u_dut.g_sync_copy[2].u_sync.sync_r = upset_value[7:4];
          release u_dut.g_sync_copy[2].u_sync.meta_r;
          release u_dut.g_sync_copy[2].u_sync.sync_r;
        end
        default: ;
      endcase
    end
  end

  a_state_follows_standard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.state == ref_state_r);

  a_five_tms_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tms_high_r == RESET_TCKS |-> u_dut.state == TEST_LOGIC_RESET);

  a_instruction_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.ir == ref_ir_r);

  a_address_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_addr == ref_address_r);

  a_write_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_req_voted == ref_wr_req_r && ((wr_req ^ wr_req_expected) & ~pin_odd_r) == '0);

  a_write_contents :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |wr_req |-> wr_addr == ref_wr_addr_r && wr_data == ref_wr_data_r);

  a_upset_corrected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      majority == '1 && (odd & ~excused) == '0
      && (pin_odd & ~(upset_seen[UPSET_TARGETS-1:SYNC_TARGET] | sync_seen_r)) == '0);

  a_upset_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~stepped & ~excused) == '0);

  a_upset_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_req_voted == step_wr_req_r && ((wr_req_copy ^ {3{step_wr_req_r}}) & ~pin_odd_r) == '0);
`endif

endmodule
