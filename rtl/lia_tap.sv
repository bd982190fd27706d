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

  // controller, per IEEE 1149.1
  function automatic tap_state_e next_state(tap_state_e current, logic tms_bit);
    case (current)
      TEST_LOGIC_RESET: return tms_bit ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return tms_bit ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   return tms_bit ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       return tms_bit ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return tms_bit ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return tms_bit ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return tms_bit ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return tms_bit ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return tms_bit ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   return tms_bit ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return tms_bit ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return tms_bit ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return tms_bit ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return tms_bit ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return tms_bit ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        return tms_bit ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      default:          return TEST_LOGIC_RESET;
    endcase
  endfunction

  // instruction decode, every unknown code is bypass
  function automatic logic is_write(logic [TAP_IR_LENGTH-1:0] code);
    return (code == TAP_IR_WRITE) || (code == TAP_IR_WRITE_INC);
  endfunction

  function automatic logic is_read(logic [TAP_IR_LENGTH-1:0] code);
    return (code == TAP_IR_READ) || (code == TAP_IR_READ_INC);
  endfunction

  function automatic logic is_increment(logic [TAP_IR_LENGTH-1:0] code);
    return (code == TAP_IR_WRITE_INC) || (code == TAP_IR_READ_INC);
  endfunction

  function automatic logic majority(logic [2:0] votes);
    return (votes[0] && votes[1]) || (votes[1] && votes[2]) || (votes[0] && votes[2]);
  endfunction

  function automatic int data_length(logic [TAP_IR_LENGTH-1:0] code);
    if (code == TAP_IR_IDCODE || is_write(code) || is_read(code)) begin
      return TAP_DATA_LENGTH;
    end else if (code == TAP_IR_ADDRESS) begin
      return TAP_ADDRESS_LENGTH;
    end else begin
      return 1;
    end
  endfunction

  typedef struct packed {
    logic trst_n;
    logic tdi;
    logic tms;
    logic tck;
  } pins_t;

  pins_t [2:0] pin_samples;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tck_r;
  logic rise;
  logic fall;

  logic [3:0] state_bits;
  tap_state_e state;
  tap_state_e state_nxt;
  logic [TAP_IR_LENGTH-1:0] ir;
  // only bit 0 of the vote is read, by tdo
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TAP_IR_LENGTH-1:0] ir_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAP_DATA_LENGTH-1:0] dr_shift_r;
  logic [TAP_DATA_LENGTH-1:0] dr_shift_nxt;
  logic [COUNT_W-1:0] shift_count;
  logic [15:0] address;
  logic [31:0] rd_data_r;
  logic rd_wait_r;
  logic tdo_r;
  logic tdo_en_r;
  logic wr_req;
  logic [2:0] wr_req_copies;
  logic [15:0] wr_addr_r;
  logic [31:0] wr_data_r;
  logic rd_req_r;

  logic sel_idcode;
  logic sel_address;
  logic sel_write;
  logic sel_read;
  logic dr_update;

  // each copy's own view, taken from its own vote
  logic [2:0] tck_copies;
  logic [2:0] tck_nxt_copies;
  logic [2:0][3:0] state_copies;
  logic [2:0] state_load;
  logic [2:0][3:0] state_nxt_copies;
  logic [2:0][TAP_IR_LENGTH-1:0] ir_copies;
  logic [2:0] ir_load;
  logic [2:0][TAP_IR_LENGTH-1:0] ir_nxt_copies;
  logic [2:0][TAP_IR_LENGTH-1:0] ir_shift_copies;
  logic [2:0] ir_shift_load;
  logic [2:0][TAP_IR_LENGTH-1:0] ir_shift_nxt_copies;
  logic [2:0][COUNT_W-1:0] count_copies;
  logic [2:0] count_load;
  logic [2:0][COUNT_W-1:0] count_nxt_copies;
  logic [2:0][15:0] address_copies;
  logic [2:0] address_load;
  logic [2:0][15:0] address_nxt_copies;
  logic [2:0] wr_req_nxt_copies;

  // One synchronizer per copy, kept as separate instances so that synthesis cannot join their
  // flops. With a single synchronizer one upset of tms or trst_n would step all three copies the
  // same wrong way.
  for (genvar k = 0; k < 3; k++) begin : g_sync_copy
    (* keep_hierarchy = "yes" *)
    lia_sync #(
        .WIDTH($bits(pins_t))
    ) u_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_async({i_trst_n, i_tdi, i_tms, i_tck}),
        .o_sync (pin_samples[k])
    );
  end

  // voted pins for the single logic
  assign tck = majority({pin_samples[2].tck, pin_samples[1].tck, pin_samples[0].tck});
  assign tms = majority({pin_samples[2].tms, pin_samples[1].tms, pin_samples[0].tms});
  assign tdi = majority({pin_samples[2].tdi, pin_samples[1].tdi, pin_samples[0].tdi});
  assign trst_n = majority({pin_samples[2].trst_n, pin_samples[1].trst_n, pin_samples[0].trst_n});

  // The state that persists between accesses and decides whether and where a write commits is
  // triplicated, with the tck edge detector and the instruction shift register. Each copy steps on
  // the pins of its own synchronizer and from its own votes, so the copies together follow the
  // majority of the three samples, and one upset or transient reaches one copy and is outvoted and
  // rewritten next cycle.
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_tck (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(tck_nxt_copies),
      .o_q(tck_r),
      .o_vote(tck_copies),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(4),
      .RESET_VALUE(TEST_LOGIC_RESET)
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(state_load),
      .i_d(state_nxt_copies),
      .o_q(state_bits),
      .o_vote(state_copies),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(TAP_IR_LENGTH),
      .RESET_VALUE(TAP_IR_IDCODE)
  ) u_ir (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(ir_load),
      .i_d(ir_nxt_copies),
      .o_q(ir),
      .o_vote(ir_copies),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(TAP_IR_LENGTH),
      .RESET_VALUE('0)
  ) u_ir_shift (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(ir_shift_load),
      .i_d(ir_shift_nxt_copies),
      .o_q(ir_shift),
      .o_vote(ir_shift_copies),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(COUNT_W),
      .RESET_VALUE('0)
  ) u_shift_count (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(count_load),
      .i_d(count_nxt_copies),
      .o_q(shift_count),
      .o_vote(count_copies),
      .o_mismatch()
  );

  lia_tmr_reg #(
      .WIDTH(16),
      .RESET_VALUE('0)
  ) u_address (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(address_load),
      .i_d(address_nxt_copies),
      .o_q(address),
      .o_vote(address_copies),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar k = 0; k < 3; k++) begin : g_copy
    pins_t own_pins;
    tap_state_e own_state;
    logic [TAP_IR_LENGTH-1:0] own_ir;
    logic [TAP_IR_LENGTH-1:0] own_ir_shift;
    logic [COUNT_W-1:0] own_count;
    logic [15:0] own_address;
    logic own_rise;
    logic own_fall;
    logic own_write;
    logic own_read;
    logic own_increment;
    logic ir_commit;
    logic dr_commit;
    logic capture;
    logic shift;
    logic ir_reset;
    logic ir_update;
    logic dr_update_own;

    assign own_pins = pin_samples[k];
    assign own_state = tap_state_e'(state_copies[k]);
    assign own_ir = ir_copies[k];
    assign own_ir_shift = ir_shift_copies[k];
    assign own_count = count_copies[k];
    assign own_address = address_copies[k];
    assign own_write = is_write(own_ir);
    assign own_read = is_read(own_ir);
    assign own_increment = is_increment(own_ir);

    // edges
    assign tck_nxt_copies[k] = own_pins.tck;
    assign own_rise = own_pins.tck && !tck_copies[k] && own_pins.trst_n;
    assign own_fall = !own_pins.tck && tck_copies[k] && own_pins.trst_n;

    // controller
    assign state_load[k] = !own_pins.trst_n || own_rise;

    always_comb begin
      if (!own_pins.trst_n) begin
        state_nxt_copies[k] = TEST_LOGIC_RESET;
      end else begin
        state_nxt_copies[k] = next_state(own_state, own_pins.tms);
      end
    end

    // count since capture
    assign capture = (own_state == CAPTURE_IR) || (own_state == CAPTURE_DR);
    assign shift = (own_state == SHIFT_IR || own_state == SHIFT_DR) && int'(own_count) < COUNT_MAX;
    assign count_load[k] = !own_pins.trst_n || (own_rise && (capture || shift));
    assign count_nxt_copies[k] = (!own_pins.trst_n || capture) ? '0 : own_count + COUNT_W'(1'b1);

    // instruction shift register, reloaded at every capture
    assign ir_shift_load[k] = !own_pins.trst_n
        || (own_rise && (own_state == CAPTURE_IR || own_state == SHIFT_IR));

    always_comb begin
      if (!own_pins.trst_n) begin
        ir_shift_nxt_copies[k] = '0;
      end else if (own_state == CAPTURE_IR) begin
        ir_shift_nxt_copies[k] = TAP_IR_CAPTURE;
      end else begin
        ir_shift_nxt_copies[k] = {own_pins.tdi, own_ir_shift[TAP_IR_LENGTH-1:1]};
      end
    end

    // instruction, updated on the falling edge in update-ir
    assign ir_commit = int'(own_count) >= TAP_IR_LENGTH;
    assign ir_update = own_fall && (own_state == UPDATE_IR) && ir_commit;
    assign ir_reset = !own_pins.trst_n || (own_state == TEST_LOGIC_RESET);
    assign ir_load[k] = ir_reset || ir_update;
    assign ir_nxt_copies[k] = ir_reset ? TAP_IR_IDCODE : own_ir_shift;

    // address, and this copy's write request
    assign dr_commit = int'(own_count) >= data_length(own_ir);
    assign dr_update_own = own_fall && (own_state == UPDATE_DR) && dr_commit;
    assign wr_req_nxt_copies[k] = dr_update_own && own_write;

    always_comb begin
      address_load[k] = 1'b0;
      address_nxt_copies[k] = own_address + 16'd1;
      if (own_rise && own_state == CAPTURE_DR && own_read && own_increment) begin
        address_load[k] = 1'b1;
      end
      if (dr_update_own && own_write && own_increment) begin
        address_load[k] = 1'b1;
      end
      if (dr_update_own && own_ir == TAP_IR_ADDRESS) begin
        address_load[k] = 1'b1;
        address_nxt_copies[k] = dr_shift_r[TAP_ADDRESS_LENGTH-1:0];
      end
    end
  end

  // voted view for the single logic
  assign state = tap_state_e'(state_bits);
  assign rise = tck && !tck_r && trst_n;
  assign fall = !tck && tck_r && trst_n;
  assign state_nxt = next_state(state, tms);

  assign sel_idcode = (ir == TAP_IR_IDCODE);
  assign sel_address = (ir == TAP_IR_ADDRESS);
  assign sel_write = is_write(ir);
  assign sel_read = is_read(ir);
  assign dr_update = fall && (state == UPDATE_DR) && (int'(shift_count) >= data_length(ir));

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

  // data shift register, reloaded at every capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !trst_n) begin
      dr_shift_r <= '0;
    end else if (rise) begin
      if (state == CAPTURE_DR) begin
        if (sel_idcode) begin
          dr_shift_r <= IDCODE;
        end else if (sel_address) begin
          dr_shift_r <= {16'h0000, address};
        end else if (sel_read) begin
          dr_shift_r <= rd_data_r;
        end else begin
          dr_shift_r <= '0;
        end
      end
      if (state == SHIFT_DR) begin
        dr_shift_r <= dr_shift_nxt;
      end
    end
  end

  // read request, write address and data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      wr_data_r <= '0;
      rd_req_r  <= 1'b0;
    end else begin
      rd_req_r <= rise && state == SELECT_DR_SCAN && state_nxt == CAPTURE_DR && sel_read;
      if (dr_update && sel_write) begin
        wr_addr_r <= address;
        wr_data_r <= dr_shift_r;
      end
    end
  end

  // write request triplicated, because one upset of it would replay the last write, and each copy
  // goes on to its own copy of the pending flag
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_wr_req (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d(wr_req_nxt_copies),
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
      tdo_en_r <= (state == SHIFT_DR) || (state == SHIFT_IR);
      if (state == SHIFT_DR) begin
        tdo_r <= dr_shift_r[0];
      end else if (state == SHIFT_IR) begin
        tdo_r <= ir_shift[0];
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
  assign o_rd_addr = address;

`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(state));

  a_edges_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rise && fall));

  a_read_before_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rise && state == CAPTURE_DR && sel_read) |-> !rd_wait_r && !rd_req_r);

  a_write_only_from_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      wr_req
  ) |-> $past(
      state == UPDATE_DR && sel_write
  ));

  a_enable_in_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tdo_en |-> (state == SHIFT_DR || state == SHIFT_IR
                    || state == EXIT1_DR || state == EXIT1_IR));
`endif

endmodule
