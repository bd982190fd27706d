module lia_corr_cfg
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
  import lia_corr_reg_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // jtag
    input  logic                                       i_tck,
    input  logic                                       i_tms,
    input  logic                                       i_tdi,
    input  logic                                       i_trst_n,
    output logic                                       o_tdo,
    output logic                                       o_tdo_en,
    // timing
    input  logic          [   PHASE_W-1:0]             i_phase,
    // only the resync and the bx0 error flag of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bx_rec_t                                    i_bx_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    // configuration
    output corr_cfg_t                                  o_cfg,
    output logic                                       o_flush,
    output logic                                       o_sync_error,
    // monitoring
    input  fast_events_t                               i_fast_events,
    input  input_events_t [NUM_INPUTS-1:0]             i_input_events,
    input  logic          [NUM_INPUTS-1:0][PHASES-1:0] i_transitions,
    input  match_events_t                              i_match_events,
    input  merge_events_t                              i_merge_events
);

  localparam int COUNT_SHIFT = 7;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] FLUSH_PHASE = PHASE_W'(1);

  // settings whose change flushes the trigger path
  typedef struct packed {
    logic [PHASE_W-1:0]    sample_phase;
    logic [BX_DELAY_W-1:0] bx_delay;
    logic                  enable;
  } flush_input_t;

  typedef struct packed {
    flush_input_t [NUM_INPUTS-1:0] inputs;
    match_cfg_t                    match;
  } flush_settings_t;

  // the unused settings are those of the bxn check and the fast control
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic flush_settings_t flush_settings(corr_cfg_t cfg);
    flush_settings_t selected;
    for (int n = 0; n < NUM_INPUTS; n++) begin
      selected.inputs[n] = '{
          sample_phase: cfg.inputs[n].sample_phase,
          bx_delay: cfg.inputs[n].bx_delay,
          enable: cfg.inputs[n].enable
      };
    end
    selected.match = cfg.match;
    return selected;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam flush_settings_t SETTINGS_RESET = flush_settings(CORR_CFG_DEFAULT);

  logic rd_req;
  logic [TAP_ADDRESS_LENGTH-1:0] rd_addr;
  logic rd_valid;
  logic [TAP_DATA_LENGTH-1:0] rd_data;

  logic apply;
  logic [2:0] apply_copies;
  logic [TAP_ADDRESS_LENGTH-1:0] apply_addr;
  logic [TAP_DATA_LENGTH-1:0] apply_data;

  logic [TAP_DATA_LENGTH-1:0] scratch;
  logic upset;
  logic upset_flag;
  logic clear_upset_r;
  logic clear_sync_error_r;
  logic clear_format_error_r;
  logic [(1<<COUNT_SHIFT)-1:0][TAP_DATA_LENGTH-1:0] counts;
  logic [TAP_DATA_LENGTH-1:0] status;

  logic sync_set;
  logic sync_clear;
  logic sync_error;
  logic format_set;
  logic format_error;

  flush_settings_t settings;
  flush_settings_t settings_last;
  logic settings_changed;
  logic flush_r;

  lia_cfg_access #(
      .IDCODE(LIA_CORR_IDCODE)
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

  lia_corr_cfg_regs u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(apply_copies),
      .i_addr(apply_addr),
      .i_data(apply_data),
      .i_clear_upset(clear_upset_r),
      .o_cfg(o_cfg),
      .o_scratch(scratch),
      .o_upset(upset),
      .o_upset_flag(upset_flag)
  );

  lia_corr_cfg_counters u_counters (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(apply),
      .i_addr(apply_addr),
      .i_fast_events(i_fast_events),
      .i_input_events(i_input_events),
      .i_transitions(i_transitions),
      .i_match_events(i_match_events),
      .i_merge_events(i_merge_events),
      .i_upset(upset),
      .o_counts(counts)
  );

  // commands, one-cycle pulses in phase 0 of the bx in which the write takes effect
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_upset_r <= 1'b0;
      clear_sync_error_r <= 1'b0;
      clear_format_error_r <= 1'b0;
    end else begin
      clear_upset_r <= 1'b0;
      clear_sync_error_r <= 1'b0;
      clear_format_error_r <= 1'b0;
      if (apply && apply_addr == LIA_CORR_REG_COMMAND) begin
        clear_upset_r <= apply_data[LIA_CORR_COMMAND_CLEAR_UPSET_SHIFT];
        clear_sync_error_r <= apply_data[LIA_CORR_COMMAND_CLEAR_SYNC_ERROR_SHIFT];
        clear_format_error_r <= apply_data[LIA_CORR_COMMAND_CLEAR_FORMAT_ERROR_SHIFT];
      end
    end
  end

  // sync error flag
  // The input errors of capture bx m arrive in phase 7 of bx m + 1 and the bx0 error of bx m in
  // phase 4 of bx m + 1. The record seen in phase 7 of bx m + 1 is that of bx m, so its resync
  // is taken there and nowhere else.
  always_comb begin
    sync_set   = i_fast_events.bx0_error;
    format_set = 1'b0;
    for (int n = 0; n < NUM_INPUTS; n++) begin
      sync_set = sync_set || i_input_events[n].capture_error || (i_input_events[n].bxn_errors != '0);
      format_set = format_set || (i_input_events[n].format_errors != '0);
    end
  end

  assign sync_clear = clear_sync_error_r || (i_bx_rec.resync && i_phase == LAST_PHASE);

  lia_corr_cfg_flag u_sync_error (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_set  (sync_set),
      .i_clear(sync_clear),
      .o_flag (sync_error)
  );

  // format error flag
  lia_corr_cfg_flag u_format_error (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_set  (format_set),
      .i_clear(clear_format_error_r),
      .o_flag (format_error)
  );

  // flush detection
  assign settings = flush_settings(o_cfg);

  // The copy of the last cycle is triplicated and rewritten every cycle, so a single upset of it
  // cannot fake a change. Its corrections are not configuration corrections and are not counted.
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH($bits(flush_settings_t)),
      .RESET_VALUE(SETTINGS_RESET)
  ) u_settings_last (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load('1),
      .i_d({3{settings}}),
      .o_q(settings_last),
      .o_vote(),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign settings_changed = (settings != settings_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= settings_changed && (i_phase == '0);
    end
  end

  // status
  always_comb begin
    status = '0;
    status[LIA_CORR_STATUS_BX0_ERROR_SHIFT] = i_bx_rec.bx0_error_flag;
    status[LIA_CORR_STATUS_UPSET_SHIFT] = upset_flag;
    status[LIA_CORR_STATUS_SYNC_ERROR_SHIFT] = sync_error;
    status[LIA_CORR_STATUS_FORMAT_ERROR_SHIFT] = format_error;
  end

  lia_corr_cfg_read u_read (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_req(rd_req),
      .i_rd_addr(rd_addr),
      .o_rd_valid(rd_valid),
      .o_rd_data(rd_data),
      .i_cfg(o_cfg),
      .i_scratch(scratch),
      .i_status(status),
      .i_counts(counts)
  );

  assign o_flush = flush_r;
  assign o_sync_error = sync_error;

`ifndef SYNTHESIS
  a_commands_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (clear_upset_r || clear_sync_error_r || clear_format_error_r) |-> (i_phase == '0));

  a_settings_change_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settings_changed |-> (i_phase == '0));

  a_flush_in_phase1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> (i_phase == FLUSH_PHASE));
`endif

endmodule
