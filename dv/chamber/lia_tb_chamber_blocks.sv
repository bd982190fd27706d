// the three blocks as they sit on one chip; a module of its own so that all three start from a
// random state
module lia_tb_chamber_blocks #(
    parameter  int NUM_SLICES   = 7,
    parameter  int NUM_CFEBS    = 7,
    localparam int NUM_CHANNELS = 96 * NUM_SLICES,
    localparam int NUM_LINES    = 48 * NUM_CFEBS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [NUM_CHANNELS-1:0] i_wire,
    input  logic [   NUM_LINES-1:0] i_comparator,
    input  logic                    i_bx0,
    input  logic                    i_bc_reset,
    input  logic                    i_l1a,
    input  logic                    i_resync,
    input  logic                    i_test_pulse,
    input  logic [             2:0] i_tck,
    input  logic [             2:0] i_tms,
    input  logic [             2:0] i_tdi,
    input  logic [             2:0] i_trst_n,
    output logic [             2:0] o_tdo,
    output logic [             2:0] o_tdo_en,
    output logic [            31:0] o_alct,
    output logic [            39:0] o_clct,
    output logic [            63:0] o_lct,
    output logic [             2:0] o_bx_strobe,
    output logic [            31:0] o_daq_data,
    output logic                    o_daq_valid,
    output logic                    o_daq_last,
    input  logic                    i_daq_ready,
    output logic                    o_busy
);

  localparam int ANODE = 0;
  localparam int CATHODE = 1;
  localparam int CORRELATOR = 2;

  lia_alct #(
      .NUM_SLICES(NUM_SLICES)
  ) u_alct (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wire(i_wire),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_l1a(i_l1a),
      .i_resync(i_resync),
      .i_test_pulse(i_test_pulse),
      .i_tck(i_tck[ANODE]),
      .i_tms(i_tms[ANODE]),
      .i_tdi(i_tdi[ANODE]),
      .i_trst_n(i_trst_n[ANODE]),
      .o_tdo(o_tdo[ANODE]),
      .o_tdo_en(o_tdo_en[ANODE]),
      .o_lct(o_alct),
      .o_bx_strobe(o_bx_strobe[ANODE]),
      .o_daq_data(o_daq_data),
      .o_daq_valid(o_daq_valid),
      .o_daq_last(o_daq_last),
      .i_daq_ready(i_daq_ready),
      .o_busy(o_busy)
  );

  lia_clct #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_clct (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_comparator(i_comparator),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_resync(i_resync),
      .i_tck(i_tck[CATHODE]),
      .i_tms(i_tms[CATHODE]),
      .i_tdi(i_tdi[CATHODE]),
      .i_trst_n(i_trst_n[CATHODE]),
      .o_tdo(o_tdo[CATHODE]),
      .o_tdo_en(o_tdo_en[CATHODE]),
      .o_clct(o_clct),
      .o_bx_strobe(o_bx_strobe[CATHODE])
  );

  lia_corr #(
      .NUM_WIRE_GROUPS(16 * NUM_SLICES),
      .NUM_HALF_STRIPS(32 * NUM_CFEBS)
  ) u_corr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alct(o_alct),
      .i_clct(o_clct),
      .i_bx0(i_bx0),
      .i_bc_reset(i_bc_reset),
      .i_resync(i_resync),
      .i_tck(i_tck[CORRELATOR]),
      .i_tms(i_tms[CORRELATOR]),
      .i_tdi(i_tdi[CORRELATOR]),
      .i_trst_n(i_trst_n[CORRELATOR]),
      .o_tdo(o_tdo[CORRELATOR]),
      .o_tdo_en(o_tdo_en[CORRELATOR]),
      .o_lct(o_lct),
      .o_bx_strobe(o_bx_strobe[CORRELATOR])
  );

endmodule
