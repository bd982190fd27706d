module lia_clct_cfg_regs
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
  import lia_clct_reg_pkg::*;
#(
    parameter  int NUM_CFEBS  = 7,
    localparam int NUM_LINES  = NUM_CFEBS * CFEB_LINES,
    localparam int MASK_WORDS = (NUM_LINES + TAP_DATA_LENGTH - 1) / TAP_DATA_LENGTH
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [                   2:0] i_apply,
    input  logic      [TAP_ADDRESS_LENGTH-1:0] i_addr,
    input  logic      [   TAP_DATA_LENGTH-1:0] i_data,
    input  logic                               i_clear_upset,
    output clct_cfg_t                          o_cfg,
    output cfeb_cfg_t [         NUM_CFEBS-1:0] o_cfeb_cfg,
    output logic      [   TAP_DATA_LENGTH-1:0] o_scratch,
    output logic      [         NUM_LINES-1:0] o_hot_mask,
    output logic                               o_upset,
    output logic                               o_upset_flag
);

  // instance index of every triplicated register
  localparam int R_SCRATCH = 0;
  localparam int R_INPUT_CTRL = 1;
  localparam int R_AUTOMASK_CTRL = 2;
  localparam int R_TRIG_CTRL = 3;
  localparam int R_FAST = 4;
  localparam int NUM_FAST_REGS = 2;
  localparam int R_CFEB_CTRL = R_FAST + NUM_FAST_REGS;
  localparam int R_PATTERN = R_CFEB_CTRL + NUM_CFEBS;
  localparam int R_HOT_MASK = R_PATTERN + NUM_PATTERNS * NUM_LAYERS;
  localparam int NUM_REGS = R_HOT_MASK + MASK_WORDS;

  localparam automask_ctrl_t AUTOMASK_CTRL_RESET = '{
      enable: CLCT_CFG_DEFAULT.automask_enable,
      hot_threshold: CLCT_CFG_DEFAULT.hot_threshold,
      window: CLCT_CFG_DEFAULT.automask_window
  };
  localparam trig_ctrl_t TRIG_CTRL_RESET = '{
      ghost_distance: CLCT_CFG_DEFAULT.ghost_distance,
      drift_delay: CLCT_CFG_DEFAULT.drift_delay,
      valid_min_pattern: CLCT_CFG_DEFAULT.valid_min_pattern,
      valid_threshold: CLCT_CFG_DEFAULT.valid_threshold,
      pretrig_min_pattern: CLCT_CFG_DEFAULT.pretrig_min_pattern,
      pretrig_threshold: CLCT_CFG_DEFAULT.pretrig_threshold
  };

  logic [NUM_REGS-1:0] select;
  logic [NUM_REGS-1:0][2:0] load;
  logic [NUM_REGS-1:0] mismatch;

  logic [LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS-1:0] persistence_q;
  automask_ctrl_t automask_ctrl_d;
  automask_ctrl_t automask_ctrl_q;
  trig_ctrl_t trig_ctrl_d;
  trig_ctrl_t trig_ctrl_q;
  logic [NUM_FAST_REGS-1:0] fast_select;
  fast_cfg_t fast;
  cfeb_cfg_t cfeb_ctrl_d;
  pattern_t [NUM_PATTERNS-1:0] patterns_q;

  // write decode
  always_comb begin
    select = '0;
    select[R_SCRATCH] = (i_addr == LIA_CLCT_REG_SCRATCH);
    select[R_INPUT_CTRL] = (i_addr == LIA_CLCT_REG_INPUT_CTRL);
    select[R_AUTOMASK_CTRL] = (i_addr == LIA_CLCT_REG_AUTOMASK_CTRL);
    select[R_TRIG_CTRL] = (i_addr == LIA_CLCT_REG_TRIG_CTRL);
    select[R_FAST+:NUM_FAST_REGS] = fast_select;
    for (int f = 0; f < NUM_CFEBS; f++) begin
      select[R_CFEB_CTRL+f] = (int'(i_addr) == int'(LIA_CLCT_REG_CFEB_CTRL) + f);
    end
    for (int n = 0; n < NUM_PATTERNS; n++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        select[R_PATTERN+n*NUM_LAYERS+l] = (int'(i_addr) ==
            int'(LIA_CLCT_REG_PATTERN) + LIA_CLCT_PATTERN_STRIDE * n + l);
      end
    end
    for (int w = 0; w < MASK_WORDS; w++) begin
      select[R_HOT_MASK+w] = (int'(i_addr) == int'(LIA_CLCT_REG_HOT_MASK) + w);
    end
  end

  // register fields from the write data
  always_comb begin
    automask_ctrl_d = '{
        enable: i_data[LIA_CLCT_AUTOMASK_CTRL_ENABLE_SHIFT],
        hot_threshold:
        i_data[
        LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT
        +:
        LIA_CLCT_AUTOMASK_CTRL_HOT_THRESHOLD_BITS
        ],
        window: i_data[LIA_CLCT_AUTOMASK_CTRL_WINDOW_SHIFT+:LIA_CLCT_AUTOMASK_CTRL_WINDOW_BITS]
    };
    trig_ctrl_d = '{
        ghost_distance:
        i_data[
        LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_SHIFT
        +:
        LIA_CLCT_TRIG_CTRL_GHOST_DISTANCE_BITS
        ],
        drift_delay:
        i_data[
        LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_SHIFT
        +:
        LIA_CLCT_TRIG_CTRL_DRIFT_DELAY_BITS
        ],
        valid_min_pattern:
        i_data[
        LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_SHIFT
        +:
        LIA_CLCT_TRIG_CTRL_VALID_MIN_PATTERN_BITS
        ],
        valid_threshold:
        i_data[
        LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_SHIFT
        +:
        LIA_CLCT_TRIG_CTRL_VALID_THRESHOLD_BITS
        ],
        pretrig_min_pattern:
        i_data[
        LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_SHIFT
        +:
        LIA_CLCT_TRIG_CTRL_PRETRIG_MIN_PATTERN_BITS
        ],
        pretrig_threshold:
        i_data[
        LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT
        +:
        LIA_CLCT_TRIG_CTRL_PRETRIG_THRESHOLD_BITS
        ]
    };
    cfeb_ctrl_d = '{
        enable: i_data[LIA_CLCT_CFEB_CTRL_ENABLE_SHIFT],
        bx_delay: i_data[LIA_CLCT_CFEB_CTRL_BX_DELAY_SHIFT+:LIA_CLCT_CFEB_CTRL_BX_DELAY_BITS],
        sample_phase:
        i_data[
        LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_SHIFT
        +:
        LIA_CLCT_CFEB_CTRL_SAMPLE_PHASE_BITS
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

  lia_tmr_reg #(
      .WIDTH(LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS),
      .RESET_VALUE(CLCT_CFG_DEFAULT.persistence)
  ) u_input_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_INPUT_CTRL]),
      .i_d({3{i_data[LIA_CLCT_INPUT_CTRL_PERSISTENCE_SHIFT+:LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS]}}),
      .o_q(persistence_q),
      .o_vote(),
      .o_mismatch(mismatch[R_INPUT_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(automask_ctrl_t)),
      .RESET_VALUE(AUTOMASK_CTRL_RESET)
  ) u_automask_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_AUTOMASK_CTRL]),
      .i_d({3{automask_ctrl_d}}),
      .o_q(automask_ctrl_q),
      .o_vote(),
      .o_mismatch(mismatch[R_AUTOMASK_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(trig_ctrl_t)),
      .RESET_VALUE(TRIG_CTRL_RESET)
  ) u_trig_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_TRIG_CTRL]),
      .i_d({3{trig_ctrl_d}}),
      .o_q(trig_ctrl_q),
      .o_vote(),
      .o_mismatch(mismatch[R_TRIG_CTRL])
  );


  // cfeb timing and enable
  for (genvar f = 0; f < NUM_CFEBS; f++) begin : g_cfeb
    lia_tmr_reg #(
        .WIDTH($bits(cfeb_cfg_t)),
        .RESET_VALUE(CFEB_CFG_DEFAULT)
    ) u_cfeb_ctrl (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load(load[R_CFEB_CTRL+f]),
        .i_d({3{cfeb_ctrl_d}}),
        .o_q(o_cfeb_cfg[f]),
        .o_vote(),
        .o_mismatch(mismatch[R_CFEB_CTRL+f])
    );
  end

  // pattern layer masks
  for (genvar n = 0; n < NUM_PATTERNS; n++) begin : g_pattern
    for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
      lia_tmr_reg #(
          .WIDTH(PATTERN_OFFSETS),
          .RESET_VALUE(CLCT_CFG_DEFAULT.patterns[n][l])
      ) u_mask (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_load(load[R_PATTERN+n*NUM_LAYERS+l]),
          .i_d({3{i_data[LIA_CLCT_PATTERN_MASK_SHIFT+:LIA_CLCT_PATTERN_MASK_BITS]}}),
          .o_q(patterns_q[n][l]),
          .o_vote(),
          .o_mismatch(mismatch[R_PATTERN+n*NUM_LAYERS+l])
      );
    end
  end

  // hot mask, the last word holds only the remaining lines
  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_hot_mask
    localparam int FIRST = TAP_DATA_LENGTH * w;
    localparam int BITS = (NUM_LINES - FIRST < TAP_DATA_LENGTH) ? NUM_LINES - FIRST : TAP_DATA_LENGTH;

    lia_tmr_reg #(
        .WIDTH(BITS),
        .RESET_VALUE('0)
    ) u_word (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load(load[R_HOT_MASK+w]),
        .i_d({3{i_data[BITS-1:0]}}),
        .o_q(o_hot_mask[FIRST+:BITS]),
        .o_vote(),
        .o_mismatch(mismatch[R_HOT_MASK+w])
    );
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // fast control registers
  lia_cfg_fast_regs #(
      .FAST_CTRL_ADDR(LIA_CLCT_REG_FAST_CTRL),
      .ORBIT_ADDR(LIA_CLCT_REG_ORBIT),
      .RESET_VALUE(CLCT_CFG_DEFAULT.fast)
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
    o_cfg = CLCT_CFG_DEFAULT;
    o_cfg.persistence = persistence_q;
    o_cfg.automask_enable = automask_ctrl_q.enable;
    o_cfg.automask_window = automask_ctrl_q.window;
    o_cfg.hot_threshold = automask_ctrl_q.hot_threshold;
    o_cfg.patterns = patterns_q;
    o_cfg.pretrig_threshold = trig_ctrl_q.pretrig_threshold;
    o_cfg.pretrig_min_pattern = trig_ctrl_q.pretrig_min_pattern;
    o_cfg.valid_threshold = trig_ctrl_q.valid_threshold;
    o_cfg.valid_min_pattern = trig_ctrl_q.valid_min_pattern;
    o_cfg.drift_delay = trig_ctrl_q.drift_delay;
    o_cfg.ghost_distance = trig_ctrl_q.ghost_distance;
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
