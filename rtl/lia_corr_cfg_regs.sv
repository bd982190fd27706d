module lia_corr_cfg_regs
  import lia_common_pkg::*;
  import lia_corr_pkg::*;
  import lia_corr_reg_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [                   2:0] i_apply,
    input  logic      [TAP_ADDRESS_LENGTH-1:0] i_addr,
    input  logic      [   TAP_DATA_LENGTH-1:0] i_data,
    input  logic                               i_clear_upset,
    output corr_cfg_t                          o_cfg,
    output logic      [   TAP_DATA_LENGTH-1:0] o_scratch,
    output logic                               o_upset,
    output logic                               o_upset_flag
);

  // instance index of every triplicated register
  localparam int R_SCRATCH = 0;
  localparam int R_INPUT_CTRL = 1;
  localparam int R_MATCH_CTRL = R_INPUT_CTRL + NUM_INPUTS;
  localparam int R_FAST = R_MATCH_CTRL + 1;
  localparam int NUM_FAST_REGS = 2;
  localparam int NUM_REGS = R_FAST + NUM_FAST_REGS;

  logic [NUM_REGS-1:0] select;
  logic [NUM_REGS-1:0][2:0] load;
  logic [NUM_REGS-1:0] mismatch;
  logic [NUM_FAST_REGS-1:0] fast_select;

  input_ctrl_t input_ctrl_d;
  input_ctrl_t [NUM_INPUTS-1:0] input_ctrl_q;
  match_ctrl_t match_ctrl_d;
  match_ctrl_t match_ctrl_q;
  fast_cfg_t fast;

  // write decode
  always_comb begin
    select = '0;
    select[R_SCRATCH] = (i_addr == LIA_CORR_REG_SCRATCH);
    for (int n = 0; n < NUM_INPUTS; n++) begin
      select[R_INPUT_CTRL+n] = (i_addr == LIA_CORR_REG_INPUT_CTRL[n]);
    end
    select[R_MATCH_CTRL] = (i_addr == LIA_CORR_REG_MATCH_CTRL);
    select[R_FAST+:NUM_FAST_REGS] = fast_select;
  end

  // register fields from the write data
  always_comb begin
    input_ctrl_d = '{
        bxn_diff: i_data[LIA_CORR_ALCT_CTRL_BXN_DIFF_SHIFT+:LIA_CORR_ALCT_CTRL_BXN_DIFF_BITS],
        bxn_check: i_data[LIA_CORR_ALCT_CTRL_BXN_CHECK_SHIFT],
        enable: i_data[LIA_CORR_ALCT_CTRL_ENABLE_SHIFT],
        bx_delay: i_data[LIA_CORR_ALCT_CTRL_BX_DELAY_SHIFT+:LIA_CORR_ALCT_CTRL_BX_DELAY_BITS],
        sample_phase:
        i_data[
        LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_SHIFT
        +:
        LIA_CORR_ALCT_CTRL_SAMPLE_PHASE_BITS
        ]
    };
    match_ctrl_d = '{
        clct_only: i_data[LIA_CORR_MATCH_CTRL_CLCT_ONLY_SHIFT],
        alct_only: i_data[LIA_CORR_MATCH_CTRL_ALCT_ONLY_SHIFT],
        half_width:
        i_data[
        LIA_CORR_MATCH_CTRL_HALF_WIDTH_SHIFT
        +:
        LIA_CORR_MATCH_CTRL_HALF_WIDTH_BITS
        ]
    };
  end

  // control registers
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(TAP_DATA_LENGTH),
      .RESET_VALUE('0)
  ) u_scratch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_SCRATCH]),
      .i_d({3{i_data}}),
      .o_q(o_scratch),
      .o_vote(),
      .o_mismatch(mismatch[R_SCRATCH])
  );

  for (genvar n = 0; n < NUM_INPUTS; n++) begin : g_input
    lia_tmr_reg #(
        .WIDTH($bits(input_ctrl_t)),
        .RESET_VALUE(CORR_CFG_DEFAULT.inputs[n])
    ) u_input_ctrl (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load(load[R_INPUT_CTRL+n]),
        .i_d({3{input_ctrl_d}}),
        .o_q(input_ctrl_q[n]),
        .o_vote(),
        .o_mismatch(mismatch[R_INPUT_CTRL+n])
    );
  end

  lia_tmr_reg #(
      .WIDTH($bits(match_ctrl_t)),
      .RESET_VALUE(CORR_CFG_DEFAULT.match)
  ) u_match_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_MATCH_CTRL]),
      .i_d({3{match_ctrl_d}}),
      .o_q(match_ctrl_q),
      .o_vote(),
      .o_mismatch(mismatch[R_MATCH_CTRL])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // fast control registers
  lia_cfg_fast_regs #(
      .FAST_CTRL_ADDR(LIA_CORR_REG_FAST_CTRL),
      .ORBIT_ADDR(LIA_CORR_REG_ORBIT),
      .RESET_VALUE(CORR_CFG_DEFAULT.fast)
  ) u_fast (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_addr(i_addr),
      .i_load(load[R_FAST+:NUM_FAST_REGS]),
      .i_data(i_data),
      .o_fast(fast),
      .o_select(fast_select),
      .o_mismatch(mismatch[R_FAST+:NUM_FAST_REGS])
  );

  // voted configuration
  always_comb begin
    for (int n = 0; n < NUM_INPUTS; n++) begin
      o_cfg.inputs[n] = '{
          bxn_diff: input_ctrl_q[n].bxn_diff,
          bxn_check: input_ctrl_q[n].bxn_check,
          enable: input_ctrl_q[n].enable,
          bx_delay: input_ctrl_q[n].bx_delay,
          sample_phase: input_ctrl_q[n].sample_phase
      };
    end
    o_cfg.match = '{
        clct_only: match_ctrl_q.clct_only,
        alct_only: match_ctrl_q.alct_only,
        half_width: match_ctrl_q.half_width
    };
    o_cfg.fast = fast;
  end

  lia_cfg_write #(
      .NUM_REGS(NUM_REGS)
  ) u_write (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apply(i_apply),
      .i_select(select),
      .i_mismatch(mismatch),
      .i_clear_upset(i_clear_upset),
      .o_load(load),
      .o_upset(o_upset),
      .o_upset_flag(o_upset_flag)
  );

endmodule
