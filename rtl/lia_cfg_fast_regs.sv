module lia_cfg_fast_regs
  import lia_common_pkg::*;
  import lia_cfg_fast_pkg::*;
#(
    parameter  logic      [TAP_ADDRESS_LENGTH-1:0] FAST_CTRL_ADDR = 16'h0030,
    parameter  logic      [TAP_ADDRESS_LENGTH-1:0] ORBIT_ADDR     = 16'h0031,
    parameter  fast_cfg_t                          RESET_VALUE    = FAST_CFG_DEFAULT,
    localparam int                                 NUM_REGS       = 2
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic      [TAP_ADDRESS_LENGTH-1:0]      i_addr,
    input  logic      [          NUM_REGS-1:0][2:0] i_load,
    input  logic      [   TAP_DATA_LENGTH-1:0]      i_data,
    output fast_cfg_t                               o_fast,
    output logic      [          NUM_REGS-1:0]      o_select,
    output logic      [          NUM_REGS-1:0]      o_mismatch
);

  localparam int R_FAST_CTRL = 0;
  localparam int R_ORBIT = 1;

  localparam cfg_fast_ctrl_t FAST_CTRL_RESET = '{
      auto_resync: RESET_VALUE.auto_resync,
      max_width: RESET_VALUE.strobe_max_width,
      min_width: RESET_VALUE.strobe_min_width
  };
  localparam cfg_orbit_t ORBIT_RESET = '{
      bxn_offset: RESET_VALUE.bxn_offset,
      length: RESET_VALUE.orbit_length
  };

  logic [NUM_REGS-1:0] select;
  cfg_fast_ctrl_t fast_ctrl_d;
  cfg_fast_ctrl_t fast_ctrl_q;
  cfg_orbit_t orbit_d;
  cfg_orbit_t orbit_q;

  // write decode
  assign select[R_FAST_CTRL] = (i_addr == FAST_CTRL_ADDR);
  assign select[R_ORBIT] = (i_addr == ORBIT_ADDR);

  // register fields from the write data
  assign fast_ctrl_d = '{
          auto_resync: i_data[CFG_FAST_CTRL_AUTO_RESYNC_SHIFT],
          max_width: i_data[CFG_FAST_CTRL_MAX_WIDTH_SHIFT+:CFG_FAST_CTRL_MAX_WIDTH_BITS],
          min_width: i_data[CFG_FAST_CTRL_MIN_WIDTH_SHIFT+:CFG_FAST_CTRL_MIN_WIDTH_BITS]
      };
  assign orbit_d = '{
          bxn_offset: i_data[CFG_ORBIT_BXN_OFFSET_SHIFT+:CFG_ORBIT_BXN_OFFSET_BITS],
          length: i_data[CFG_ORBIT_LENGTH_SHIFT+:CFG_ORBIT_LENGTH_BITS]
      };

  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH($bits(cfg_fast_ctrl_t)),
      .RESET_VALUE(FAST_CTRL_RESET)
  ) u_fast_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(i_load[R_FAST_CTRL]),
      .i_d({3{fast_ctrl_d}}),
      .o_q(fast_ctrl_q),
      .o_vote(),
      .o_mismatch(o_mismatch[R_FAST_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(cfg_orbit_t)),
      .RESET_VALUE(ORBIT_RESET)
  ) u_orbit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(i_load[R_ORBIT]),
      .i_d({3{orbit_d}}),
      .o_q(orbit_q),
      .o_vote(),
      .o_mismatch(o_mismatch[R_ORBIT])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // voted settings, the l1a offset has no register here
  always_comb begin
    o_fast = RESET_VALUE;
    o_fast.strobe_min_width = fast_ctrl_q.min_width;
    o_fast.strobe_max_width = fast_ctrl_q.max_width;
    o_fast.auto_resync = fast_ctrl_q.auto_resync;
    o_fast.orbit_length = orbit_q.length;
    o_fast.bxn_offset = orbit_q.bxn_offset;
    o_fast.l1a_offset = '0;
  end

  assign o_select = select;

`ifndef SYNTHESIS
  a_distinct_addresses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(select));
`endif

endmodule
