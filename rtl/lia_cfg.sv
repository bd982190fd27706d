`include "lia_defines.svh"

module lia_cfg
  import lia_pkg::*;
  import lia_reg_pkg::*;
#(
    parameter  int NUM_SLICES   = `LIA_NUM_SLICES,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_GROUPS   = NUM_SLICES * NUM_LAYERS
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // jtag
    input  logic                                  i_tck,
    input  logic                                  i_tms,
    input  logic                                  i_tdi,
    input  logic                                  i_trst_n,
    output logic                                  o_tdo,
    output logic                                  o_tdo_en,
    // timing
    input  logic          [     PHASE_W-1:0]      i_phase,
    input  bx_rec_t                               i_bx_rec,
    // configuration
    output cfg_t                                  o_cfg,
    output cmd_t                                  o_cmd,
    output logic          [NUM_CHANNELS-1:0]      o_hot_mask,
    output logic          [NUM_CHANNELS-1:0]      o_inject_pattern,
    output logic          [  NUM_GROUPS-1:0][2:0] o_phase_delay,
    output logic          [NUM_CHANNELS-1:0]      o_automask_clear,
    output logic                                  o_upset_flag,
    // monitoring
    input  logic          [NUM_CHANNELS-1:0]      i_automask,
    input  logic          [NUM_CHANNELS-1:0]      i_raw_edges,
    input  lct_word_t                             i_lct,
    input  logic          [   BX_FREE_W-1:0]      i_lct_bx_free,
    input  logic          [   PENDING_W-1:0]      i_pending,
    input  logic                                  i_busy,
    input  fast_events_t                          i_fast_events,
    input  input_events_t                         i_input_events,
    input  trig_events_t                          i_trig_events,
    input  match_events_t                         i_match_events,
    input  logic                                  i_event_sent
);

  localparam int MASK_WORDS = NUM_CHANNELS / 32;
  localparam int ARRAY_SHIFT = 6;
  localparam int SLOT_W = $clog2(SPY_BX);
  localparam int WORD_W = 5;

  logic rd_req;
  logic [15:0] rd_addr;
  logic rd_valid;
  logic [31:0] rd_data;

  logic apply;
  logic [2:0] apply_copies;
  logic [15:0] apply_addr;
  logic [31:0] apply_data;

  cfg_t cfg;
  fast_cfg_t fast;
  logic [31:0] scratch;
  logic upset;
  logic upset_flag;
  cmd_t cmd_r;
  logic clear_upset_r;
  logic [NUM_CHANNELS-1:0] automask_clear_r;
  logic [31:0][31:0] counts;
  logic [31:0] status;
  logic [31:0] spy_status;

  logic spy_armed;
  logic spy_done;
  logic [SLOT_W-1:0] spy_trigger_slot;
  logic [SLOT_W-1:0] spy_next_slot;
  logic spy_rd_req;
  logic [SLOT_W-1:0] spy_rd_slot;
  logic [WORD_W-1:0] spy_rd_word;
  logic spy_rd_valid;
  logic [31:0] spy_rd_data;

  lia_cfg_access #(
      .IDCODE(LIA_IDCODE)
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

  lia_cfg_regs #(
      .NUM_SLICES(NUM_SLICES)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(apply_copies),
      .i_addr(apply_addr),
      .i_data(apply_data),
      .i_clear_upset(clear_upset_r),
      .o_cfg(cfg),
      .o_scratch(scratch),
      .o_hot_mask(o_hot_mask),
      .o_inject_pattern(o_inject_pattern),
      .o_phase_delay(o_phase_delay),
      .o_fast(fast),
      .o_upset(upset),
      .o_upset_flag(upset_flag)
  );

  lia_cfg_counters u_counters (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(apply),
      .i_addr(apply_addr),
      .i_fast_events(i_fast_events),
      .i_input_events(i_input_events),
      .i_trig_events(i_trig_events),
      .i_match_events(i_match_events),
      .i_event_sent(i_event_sent),
      .i_upset(upset),
      .o_counts(counts)
  );

  // commands and automask clears, one-cycle pulses in phase 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= '0;
      clear_upset_r <= 1'b0;
      automask_clear_r <= '0;
    end else begin
      cmd_r <= '0;
      clear_upset_r <= 1'b0;
      automask_clear_r <= '0;
      if (apply && apply_addr == LIA_REG_COMMAND) begin
        cmd_r.inject_fire <= apply_data[LIA_COMMAND_INJECT_FIRE_SHIFT];
        cmd_r.spy_arm <= apply_data[LIA_COMMAND_SPY_ARM_SHIFT];
        clear_upset_r <= apply_data[LIA_COMMAND_CLEAR_UPSET_SHIFT];
      end
      for (int w = 0; w < MASK_WORDS; w++) begin
        if (apply && apply_addr[15:ARRAY_SHIFT] == LIA_REG_AUTOMASK[15:ARRAY_SHIFT]
            && int'(apply_addr[ARRAY_SHIFT-1:0]) == w) begin
          automask_clear_r[32*w+:32] <= apply_data;
        end
      end
    end
  end

  lia_spy #(
      .NUM_SLICES(NUM_SLICES)
  ) u_spy (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_bx_rec(i_bx_rec),
      .i_cfg(cfg),
      .i_arm(cmd_r.spy_arm),
      .i_raw_edges(i_raw_edges),
      .i_lct(i_lct),
      .i_lct_bx_free(i_lct_bx_free),
      .o_armed(spy_armed),
      .o_done(spy_done),
      .o_trigger_slot(spy_trigger_slot),
      .o_next_slot(spy_next_slot),
      .i_rd_req(spy_rd_req),
      .i_rd_slot(spy_rd_slot),
      .i_rd_word(spy_rd_word),
      .o_rd_valid(spy_rd_valid),
      .o_rd_data(spy_rd_data)
  );

  // status words
  always_comb begin
    status = '0;
    status[LIA_STATUS_PENDING_SHIFT+:LIA_STATUS_PENDING_BITS] = i_pending;
    status[LIA_STATUS_BUSY_SHIFT] = i_busy;
    status[LIA_STATUS_BX0_ERROR_SHIFT] = i_bx_rec.bx0_error_flag;
    status[LIA_STATUS_UPSET_SHIFT] = upset_flag;
    status[LIA_STATUS_SPY_ARMED_SHIFT] = spy_armed;
    status[LIA_STATUS_SPY_DONE_SHIFT] = spy_done;

    spy_status = '0;
    spy_status[LIA_SPY_STATUS_ARMED_SHIFT] = spy_armed;
    spy_status[LIA_SPY_STATUS_DONE_SHIFT] = spy_done;
    spy_status[LIA_SPY_STATUS_TRIGGER_SLOT_SHIFT+:LIA_SPY_STATUS_TRIGGER_SLOT_BITS] =
        spy_trigger_slot;
    spy_status[LIA_SPY_STATUS_NEXT_SLOT_SHIFT+:LIA_SPY_STATUS_NEXT_SLOT_BITS] = spy_next_slot;
  end

  lia_cfg_read #(
      .NUM_SLICES(NUM_SLICES)
  ) u_read (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_req(rd_req),
      .i_rd_addr(rd_addr),
      .o_rd_valid(rd_valid),
      .o_rd_data(rd_data),
      .i_cfg(cfg),
      .i_fast(fast),
      .i_scratch(scratch),
      .i_status(status),
      .i_spy_status(spy_status),
      .i_hot_mask(o_hot_mask),
      .i_inject_pattern(o_inject_pattern),
      .i_phase_delay(o_phase_delay),
      .i_automask(i_automask),
      .i_counts(counts),
      .o_spy_rd_req(spy_rd_req),
      .o_spy_rd_slot(spy_rd_slot),
      .o_spy_rd_word(spy_rd_word),
      .i_spy_rd_valid(spy_rd_valid),
      .i_spy_rd_data(spy_rd_data)
  );

  assign o_cfg = cfg;
  assign o_cmd = cmd_r;
  assign o_automask_clear = automask_clear_r;
  assign o_upset_flag = upset_flag;

`ifndef SYNTHESIS
  a_commands_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|o_cmd || clear_upset_r || |o_automask_clear) |-> (i_phase == '0));
`endif

endmodule
