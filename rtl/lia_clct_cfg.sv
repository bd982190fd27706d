`include "lia_defines.svh"

module lia_clct_cfg
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
  import lia_clct_reg_pkg::*;
#(
    parameter  int NUM_CFEBS = `LIA_NUM_CFEBS,
    localparam int NUM_LINES = NUM_CFEBS * CFEB_LINES
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // jtag
    input  logic                                          i_tck,
    input  logic                                          i_tms,
    input  logic                                          i_tdi,
    input  logic                                          i_trst_n,
    output logic                                          o_tdo,
    output logic                                          o_tdo_en,
    // timing
    input  logic              [  PHASE_W-1:0]             i_phase,
    input  bx_rec_t                                       i_bx_rec,
    // configuration
    output clct_cfg_t                                     o_cfg,
    output cfeb_cfg_t         [NUM_CFEBS-1:0]             o_cfeb_cfg,
    output logic              [NUM_LINES-1:0]             o_hot_mask,
    output logic              [NUM_LINES-1:0]             o_automask_clear,
    // monitoring
    input  logic              [NUM_LINES-1:0]             i_automask,
    input  fast_events_t                                  i_fast_events,
    input  logic              [NUM_CFEBS-1:0][       5:0] i_triads,
    input  logic              [NUM_CFEBS-1:0][PHASES-1:0] i_transitions,
    input  logic              [          9:0]             i_newly_masked,
    input  clct_trig_events_t                             i_trig_events
);

  localparam int MASK_WORDS = (NUM_LINES + 31) / 32;
  localparam int COUNT_SHIFT = 7;

  logic rd_req;
  logic [15:0] rd_addr;
  logic rd_valid;
  logic [31:0] rd_data;

  logic apply;
  logic [2:0] apply_copies;
  logic [15:0] apply_addr;
  logic [31:0] apply_data;

  logic [31:0] scratch;
  logic upset;
  logic upset_flag;
  logic clear_upset_r;
  logic [NUM_LINES-1:0] automask_clear_r;
  logic [(1<<COUNT_SHIFT)-1:0][31:0] counts;
  logic [31:0] status;

  lia_cfg_access #(
      .IDCODE(LIA_CLCT_IDCODE)
  ) u_access (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_tck(i_tck),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .i_trst_n(i_trst_n),
      .o_tdo(o_tdo),
      .o_tdo_en(o_tdo_en),
      .o_apply(apply),
      .o_apply_copies(apply_copies),
      .o_apply_addr(apply_addr),
      .o_apply_data(apply_data),
      .o_rd_req(rd_req),
      .o_rd_addr(rd_addr),
      .i_rd_valid(rd_valid),
      .i_rd_data(rd_data)
  );

  lia_clct_cfg_regs #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(apply_copies),
      .i_addr(apply_addr),
      .i_data(apply_data),
      .i_clear_upset(clear_upset_r),
      .o_cfg(o_cfg),
      .o_cfeb_cfg(o_cfeb_cfg),
      .o_scratch(scratch),
      .o_hot_mask(o_hot_mask),
      .o_upset(upset),
      .o_upset_flag(upset_flag)
  );

  lia_clct_cfg_counters #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_counters (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(apply),
      .i_addr(apply_addr),
      .i_fast_events(i_fast_events),
      .i_trig_events(i_trig_events),
      .i_newly_masked(i_newly_masked),
      .i_triads(i_triads),
      .i_transitions(i_transitions),
      .i_upset(upset),
      .o_counts(counts)
  );

  // upset flag clear and automask clears, one-cycle pulses in phase 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_upset_r <= 1'b0;
      automask_clear_r <= '0;
    end else begin
      clear_upset_r <= 1'b0;
      automask_clear_r <= '0;
      if (apply && apply_addr == LIA_CLCT_REG_COMMAND) begin
        clear_upset_r <= apply_data[LIA_CLCT_COMMAND_CLEAR_UPSET_SHIFT];
      end
      for (int w = 0; w < MASK_WORDS; w++) begin
        if (apply && int'(apply_addr) == int'(LIA_CLCT_REG_AUTOMASK) + w) begin
          for (int b = 0; b < 32; b++) begin
            if (32 * w + b < NUM_LINES) begin
              automask_clear_r[32*w+b] <= apply_data[b];
            end
          end
        end
      end
    end
  end

  // the bx0 error flag is the only field of the record read here
  /* verilator lint_off UNUSEDSIGNAL */
  bx_rec_t bx_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bx_rec = i_bx_rec;

  always_comb begin
    status = '0;
    status[LIA_CLCT_STATUS_BX0_ERROR_SHIFT] = bx_rec.bx0_error_flag;
    status[LIA_CLCT_STATUS_UPSET_SHIFT] = upset_flag;
  end

  lia_clct_cfg_read #(
      .NUM_CFEBS(NUM_CFEBS)
  ) u_read (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_req(rd_req),
      .i_rd_addr(rd_addr),
      .o_rd_valid(rd_valid),
      .o_rd_data(rd_data),
      .i_cfg(o_cfg),
      .i_cfeb_cfg(o_cfeb_cfg),
      .i_scratch(scratch),
      .i_status(status),
      .i_hot_mask(o_hot_mask),
      .i_automask(i_automask),
      .i_counts(counts)
  );

  assign o_automask_clear = automask_clear_r;

`ifndef SYNTHESIS
  a_clears_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (clear_upset_r || |o_automask_clear) |-> (i_phase == '0));
`endif

endmodule
