module lia_corr_cfg_read
  import lia_common_pkg::*;
  import lia_cfg_fast_pkg::*;
  import lia_corr_pkg::*;
  import lia_corr_reg_pkg::*;
#(
    localparam int COUNT_SHIFT = 7
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_rd_req,
    input  logic      [TAP_ADDRESS_LENGTH-1:0]                      i_rd_addr,
    output logic                                                    o_rd_valid,
    output logic      [   TAP_DATA_LENGTH-1:0]                      o_rd_data,
    // sources
    input  corr_cfg_t                                               i_cfg,
    input  logic      [   TAP_DATA_LENGTH-1:0]                      i_scratch,
    input  logic      [   TAP_DATA_LENGTH-1:0]                      i_status,
    input  logic      [  (1<<COUNT_SHIFT)-1:0][TAP_DATA_LENGTH-1:0] i_counts
);

  localparam int CONTROL_SHIFT = 8;
  localparam int WORD_CONTROL = 0;
  localparam int WORD_COUNTER = 1;
  localparam int NUM_WORDS = 2;

  logic control_area;
  logic counter_area;
  logic [TAP_DATA_LENGTH-1:0] control_word;
  logic [NUM_WORDS-1:0][TAP_DATA_LENGTH-1:0] words;

  // address decode
  assign control_area = (i_rd_addr[15:CONTROL_SHIFT] == LIA_CORR_REG_ID[15:CONTROL_SHIFT]);
  assign counter_area = (i_rd_addr[15:COUNT_SHIFT] == LIA_CORR_REG_CNT_ALCT_IN[15:COUNT_SHIFT]);

  // control registers from the voted configuration
  always_comb begin
    control_word = '0;
    case (i_rd_addr)
      LIA_CORR_REG_ID: control_word = LIA_CORR_ID_VALUE;
      LIA_CORR_REG_SCRATCH: control_word = i_scratch;
      LIA_CORR_REG_STATUS: control_word = i_status;
      LIA_CORR_REG_MATCH_CTRL: begin
        control_word[LIA_CORR_MATCH_CTRL_HALF_WIDTH_SHIFT+:LIA_CORR_MATCH_CTRL_HALF_WIDTH_BITS] =
            i_cfg.match.half_width;
        control_word[LIA_CORR_MATCH_CTRL_ALCT_ONLY_SHIFT] = i_cfg.match.alct_only;
        control_word[LIA_CORR_MATCH_CTRL_CLCT_ONLY_SHIFT] = i_cfg.match.clct_only;
      end
      LIA_CORR_REG_FAST_CTRL: control_word = cfg_fast_ctrl_word(i_cfg.fast);
      LIA_CORR_REG_ORBIT: control_word = cfg_orbit_word(i_cfg.fast);
      default: control_word = '0;
    endcase
    for (int n = 0; n < NUM_INPUTS; n++) begin
      if (i_rd_addr == LIA_CORR_REG_INPUT_CTRL[n]) begin
        control_word[
            LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_SHIFT
            +:
            LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_BITS
        ] = i_cfg.inputs[n].sample_phase;
        control_word[LIA_CORR_ALCT_CTRL_BX_DELAY_SHIFT+:LIA_CORR_ALCT_CTRL_BX_DELAY_BITS] =
            i_cfg.inputs[n].bx_delay;
        control_word[LIA_CORR_ALCT_CTRL_ENABLE_SHIFT] = i_cfg.inputs[n].enable;
        control_word[LIA_CORR_ALCT_CTRL_BXN_CHECK_SHIFT] = i_cfg.inputs[n].bxn_check;
        control_word[LIA_CORR_ALCT_CTRL_BXN_DIFF_SHIFT+:LIA_CORR_ALCT_CTRL_BXN_DIFF_BITS] =
            i_cfg.inputs[n].bxn_diff;
      end
    end
  end

  always_comb begin
    words = '0;
    words[WORD_CONTROL] = control_word;
    words[WORD_COUNTER] = i_counts[i_rd_addr[COUNT_SHIFT-1:0]];
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lia_cfg_read_stages #(
      .NUM_WORDS(NUM_WORDS)
  ) u_stages (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_req(i_rd_req),
      .i_hit(control_area || counter_area),
      .i_index(counter_area ? 1'(WORD_COUNTER) : 1'(WORD_CONTROL)),
      .i_words(words),
      .i_late(1'b0),
      .i_late_valid(1'b0),
      .i_late_data('0),
      .o_late_req(),
      .o_rd_valid(o_rd_valid),
      .o_rd_data(o_rd_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
