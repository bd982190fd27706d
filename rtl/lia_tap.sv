module lia_tap
  import lia_common_pkg::*;
#(
    parameter logic [31:0] IDCODE = 32'h0000_0001
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_tck,
    input  logic        i_tms,
    input  logic        i_tdi,
    input  logic        i_trst_n,
    output logic        o_tdo,
    output logic        o_tdo_en,
    // register bus
    output logic [ 2:0] o_wr_req,
    output logic [15:0] o_wr_addr,
    output logic [31:0] o_wr_data,
    output logic        o_rd_req,
    output logic [15:0] o_rd_addr,
    input  logic        i_rd_valid,
    input  logic [31:0] i_rd_data
);

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'h0,
    RUN_TEST_IDLE    = 4'h1,
    SELECT_DR_SCAN   = 4'h2,
    CAPTURE_DR       = 4'h3,
    SHIFT_DR         = 4'h4,
    EXIT1_DR         = 4'h5,
    PAUSE_DR         = 4'h6,
    EXIT2_DR         = 4'h7,
    UPDATE_DR        = 4'h8,
    SELECT_IR_SCAN   = 4'h9,
    CAPTURE_IR       = 4'hA,
    SHIFT_IR         = 4'hB,
    EXIT1_IR         = 4'hC,
    PAUSE_IR         = 4'hD,
    EXIT2_IR         = 4'hE,
    UPDATE_IR        = 4'hF
  } tap_state_e;

  // one more than the longest register, so the count saturates above every length
  localparam int COUNT_MAX = TAP_DATA_LENGTH + 1;
  localparam int COUNT_W = $clog2(COUNT_MAX + 1);

  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tck_r;
  logic rise;
  logic fall;

  tap_state_e state_r;
  tap_state_e state_nxt;
  logic [TAP_IR_LENGTH-1:0] ir_r;
  logic [TAP_IR_LENGTH-1:0] ir_shift_r;
  logic [TAP_DATA_LENGTH-1:0] dr_shift_r;
  logic [TAP_DATA_LENGTH-1:0] dr_shift_nxt;
  logic [COUNT_W-1:0] shift_count_r;
  logic [15:0] address_r;
  logic [31:0] rd_data_r;
  logic rd_wait_r;
  logic tdo_r;
  logic tdo_en_r;
  logic wr_req;
  logic [2:0] wr_req_copies;
  logic wr_req_nxt;
  logic [15:0] wr_addr_r;
  logic [31:0] wr_data_r;
  logic rd_req_r;

  logic sel_idcode;
  logic sel_address;
  logic sel_write;
  logic sel_read;
  logic sel_increment;
  int dr_length;
  logic dr_commit;
  logic dr_update;
  logic ir_commit;

  // pins
  lia_sync #(
      .WIDTH(4)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async({i_trst_n, i_tdi, i_tms, i_tck}),
      .o_sync ({trst_n, tdi, tms, tck})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tck_r <= 1'b0;
    end else begin
      tck_r <= tck;
    end
  end

  assign rise = tck && !tck_r && trst_n;
  assign fall = !tck && tck_r && trst_n;

  // controller
  always_comb begin
    case (state_r)
      TEST_LOGIC_RESET: state_nxt = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_nxt = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_nxt = tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_nxt = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_nxt = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_nxt = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_nxt = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_nxt = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_nxt = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_nxt = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_nxt = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_nxt = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_nxt = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_nxt = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_nxt = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_nxt = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      default:          state_nxt = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !trst_n) begin
      state_r <= TEST_LOGIC_RESET;
    end else if (rise) begin
      state_r <= state_nxt;
    end
  end

  // instruction decode, every unknown code is bypass
  assign sel_idcode = (ir_r == TAP_IR_IDCODE);
  assign sel_address = (ir_r == TAP_IR_ADDRESS);
  assign sel_write = (ir_r == TAP_IR_WRITE) || (ir_r == TAP_IR_WRITE_INC);
  assign sel_read = (ir_r == TAP_IR_READ) || (ir_r == TAP_IR_READ_INC);
  assign sel_increment = (ir_r == TAP_IR_WRITE_INC) || (ir_r == TAP_IR_READ_INC);

  always_comb begin
    if (sel_idcode || sel_write || sel_read) begin
      dr_length = TAP_DATA_LENGTH;
    end else if (sel_address) begin
      dr_length = TAP_ADDRESS_LENGTH;
    end else begin
      dr_length = 1;
    end
  end

  assign dr_commit = (int'(shift_count_r) >= dr_length);
  assign ir_commit = (int'(shift_count_r) >= TAP_IR_LENGTH);
  assign dr_update = fall && (state_r == UPDATE_DR) && dr_commit;

  // data register shift, new bit enters at the top of the selected length
  always_comb begin
    dr_shift_nxt = dr_shift_r >> 1;
    if (sel_idcode || sel_write || sel_read) begin
      dr_shift_nxt[TAP_DATA_LENGTH-1] = tdi;
    end else if (sel_address) begin
      dr_shift_nxt[TAP_ADDRESS_LENGTH-1] = tdi;
    end else begin
      dr_shift_nxt[0] = tdi;
    end
  end

  // shift registers and count since capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !trst_n) begin
      ir_shift_r <= '0;
      dr_shift_r <= '0;
      shift_count_r <= '0;
    end else if (rise) begin
      if (state_r == CAPTURE_IR) begin
        ir_shift_r <= TAP_IR_CAPTURE;
        shift_count_r <= '0;
      end
      if (state_r == SHIFT_IR) begin
        ir_shift_r <= {tdi, ir_shift_r[TAP_IR_LENGTH-1:1]};
      end
      if (state_r == CAPTURE_DR) begin
        shift_count_r <= '0;
        if (sel_idcode) begin
          dr_shift_r <= IDCODE;
        end else if (sel_address) begin
          dr_shift_r <= {16'h0000, address_r};
        end else if (sel_read) begin
          dr_shift_r <= rd_data_r;
        end else begin
          dr_shift_r <= '0;
        end
      end
      if (state_r == SHIFT_DR) begin
        dr_shift_r <= dr_shift_nxt;
      end
      if ((state_r == SHIFT_IR || state_r == SHIFT_DR) && int'(shift_count_r) < COUNT_MAX) begin
        shift_count_r <= shift_count_r + COUNT_W'(1'b1);
      end
    end
  end

  // instruction, updated on the falling edge in update-ir
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !trst_n) begin
      ir_r <= TAP_IR_IDCODE;
    end else if (state_r == TEST_LOGIC_RESET) begin
      ir_r <= TAP_IR_IDCODE;
    end else if (fall && state_r == UPDATE_IR && ir_commit) begin
      ir_r <= ir_shift_r;
    end
  end

  // address, write and read requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      address_r <= '0;
      wr_addr_r <= '0;
      wr_data_r <= '0;
      rd_req_r  <= 1'b0;
    end else begin
      rd_req_r <= 1'b0;
      if (rise && state_r == SELECT_DR_SCAN && state_nxt == CAPTURE_DR && sel_read) begin
        rd_req_r <= 1'b1;
      end
      if (rise && state_r == CAPTURE_DR && sel_read && sel_increment) begin
        address_r <= address_r + 16'd1;
      end
      if (dr_update) begin
        if (sel_address) begin
          address_r <= dr_shift_r[TAP_ADDRESS_LENGTH-1:0];
        end
        if (sel_write) begin
          wr_addr_r <= address_r;
          wr_data_r <= dr_shift_r;
          if (sel_increment) begin
            address_r <= address_r + 16'd1;
          end
        end
      end
    end
  end

  // write request triplicated, because one upset of it would replay the last write, and each copy
  // goes on to its own copy of the pending flag
  assign wr_req_nxt = dr_update && sel_write;

  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_wr_req (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d({3{wr_req_nxt}}),
      .o_q(wr_req),
      .o_vote(wr_req_copies),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // read data wait for capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
      rd_wait_r <= 1'b0;
    end else begin
      if (i_rd_valid) begin
        rd_data_r <= i_rd_data;
        rd_wait_r <= 1'b0;
      end else if (rd_req_r) begin
        rd_wait_r <= 1'b1;
      end
    end
  end

  // tdo on falling edges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !trst_n) begin
      tdo_r <= 1'b0;
      tdo_en_r <= 1'b0;
    end else if (fall) begin
      tdo_en_r <= (state_r == SHIFT_DR) || (state_r == SHIFT_IR);
      if (state_r == SHIFT_DR) begin
        tdo_r <= dr_shift_r[0];
      end else if (state_r == SHIFT_IR) begin
        tdo_r <= ir_shift_r[0];
      end else begin
        tdo_r <= 1'b0;
      end
    end
  end

  assign o_tdo = tdo_r;
  assign o_tdo_en = tdo_en_r;
  assign o_wr_req = wr_req_copies;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;
  assign o_rd_req = rd_req_r;
  assign o_rd_addr = address_r;

`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(state_r));

  a_edges_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rise && fall));

  a_read_before_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rise && state_r == CAPTURE_DR && sel_read) |-> !rd_wait_r && !rd_req_r);

  a_write_only_from_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      wr_req
  ) |-> $past(
      state_r == UPDATE_DR && sel_write
  ));

  a_enable_in_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tdo_en |-> (state_r == SHIFT_DR || state_r == SHIFT_IR
                    || state_r == EXIT1_DR || state_r == EXIT1_IR));
`endif

endmodule
