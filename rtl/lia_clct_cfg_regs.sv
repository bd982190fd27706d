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
    input  logic                               i_apply,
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
  localparam int R_FAST_CTRL = 4;
  localparam int R_ORBIT = 5;
  localparam int R_CFEB_CTRL = 6;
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
  localparam fast_ctrl_t FAST_CTRL_RESET = '{
      auto_resync: CLCT_CFG_DEFAULT.fast.auto_resync,
      max_width: CLCT_CFG_DEFAULT.fast.strobe_max_width,
      min_width: CLCT_CFG_DEFAULT.fast.strobe_min_width
  };
  localparam orbit_t ORBIT_RESET = '{
      bxn_offset: CLCT_CFG_DEFAULT.fast.bxn_offset,
      length: CLCT_CFG_DEFAULT.fast.orbit_length
  };

  logic [NUM_REGS-1:0] load;
  logic [NUM_REGS-1:0] mismatch;

  logic [LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS-1:0] persistence_q;
  automask_ctrl_t automask_ctrl_d;
  automask_ctrl_t automask_ctrl_q;
  trig_ctrl_t trig_ctrl_d;
  trig_ctrl_t trig_ctrl_q;
  fast_ctrl_t fast_ctrl_d;
  fast_ctrl_t fast_ctrl_q;
  orbit_t orbit_d;
  orbit_t orbit_q;
  cfeb_cfg_t cfeb_ctrl_d;
  pattern_t [NUM_PATTERNS-1:0] patterns_q;

  // write decode
  always_comb begin
    load = '0;
    load[R_SCRATCH] = i_apply && (i_addr == LIA_CLCT_REG_SCRATCH);
    load[R_INPUT_CTRL] = i_apply && (i_addr == LIA_CLCT_REG_INPUT_CTRL);
    load[R_AUTOMASK_CTRL] = i_apply && (i_addr == LIA_CLCT_REG_AUTOMASK_CTRL);
    load[R_TRIG_CTRL] = i_apply && (i_addr == LIA_CLCT_REG_TRIG_CTRL);
    load[R_FAST_CTRL] = i_apply && (i_addr == LIA_CLCT_REG_FAST_CTRL);
    load[R_ORBIT] = i_apply && (i_addr == LIA_CLCT_REG_ORBIT);
    for (int f = 0; f < NUM_CFEBS; f++) begin
      load[R_CFEB_CTRL+f] = i_apply && (int'(i_addr) == int'(LIA_CLCT_REG_CFEB_CTRL) + f);
    end
    for (int n = 0; n < NUM_PATTERNS; n++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        load[R_PATTERN+n*NUM_LAYERS+l] = i_apply && (int'(i_addr) ==
            int'(LIA_CLCT_REG_PATTERN) + LIA_CLCT_PATTERN_STRIDE * n + l);
      end
    end
    for (int w = 0; w < MASK_WORDS; w++) begin
      load[R_HOT_MASK+w] = i_apply && (int'(i_addr) == int'(LIA_CLCT_REG_HOT_MASK) + w);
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
    fast_ctrl_d = '{
        auto_resync: i_data[LIA_CLCT_FAST_CTRL_AUTO_RESYNC_SHIFT],
        max_width:
        i_data[
        LIA_CLCT_FAST_CTRL_STROBE_MAX_WIDTH_SHIFT
        +:
        LIA_CLCT_FAST_CTRL_STROBE_MAX_WIDTH_BITS
        ],
        min_width:
        i_data[
        LIA_CLCT_FAST_CTRL_STROBE_MIN_WIDTH_SHIFT
        +:
        LIA_CLCT_FAST_CTRL_STROBE_MIN_WIDTH_BITS
        ]
    };
    orbit_d = '{
        bxn_offset: i_data[LIA_CLCT_ORBIT_BXN_OFFSET_SHIFT+:LIA_CLCT_ORBIT_BXN_OFFSET_BITS],
        length: i_data[LIA_CLCT_ORBIT_LENGTH_SHIFT+:LIA_CLCT_ORBIT_LENGTH_BITS]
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
  lia_tmr_reg #(
      .WIDTH(TAP_DATA_LENGTH),
      .RESET_VALUE('0)
  ) u_scratch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_SCRATCH]),
      .i_d(i_data),
      .o_q(o_scratch),
      .o_mismatch(mismatch[R_SCRATCH])
  );

  lia_tmr_reg #(
      .WIDTH(LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS),
      .RESET_VALUE(CLCT_CFG_DEFAULT.persistence)
  ) u_input_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_INPUT_CTRL]),
      .i_d(i_data[LIA_CLCT_INPUT_CTRL_PERSISTENCE_SHIFT+:LIA_CLCT_INPUT_CTRL_PERSISTENCE_BITS]),
      .o_q(persistence_q),
      .o_mismatch(mismatch[R_INPUT_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(automask_ctrl_t)),
      .RESET_VALUE(AUTOMASK_CTRL_RESET)
  ) u_automask_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_AUTOMASK_CTRL]),
      .i_d(automask_ctrl_d),
      .o_q(automask_ctrl_q),
      .o_mismatch(mismatch[R_AUTOMASK_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(trig_ctrl_t)),
      .RESET_VALUE(TRIG_CTRL_RESET)
  ) u_trig_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_TRIG_CTRL]),
      .i_d(trig_ctrl_d),
      .o_q(trig_ctrl_q),
      .o_mismatch(mismatch[R_TRIG_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(fast_ctrl_t)),
      .RESET_VALUE(FAST_CTRL_RESET)
  ) u_fast_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_FAST_CTRL]),
      .i_d(fast_ctrl_d),
      .o_q(fast_ctrl_q),
      .o_mismatch(mismatch[R_FAST_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(orbit_t)),
      .RESET_VALUE(ORBIT_RESET)
  ) u_orbit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_ORBIT]),
      .i_d(orbit_d),
      .o_q(orbit_q),
      .o_mismatch(mismatch[R_ORBIT])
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
        .i_d(cfeb_ctrl_d),
        .o_q(o_cfeb_cfg[f]),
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
          .i_d(i_data[LIA_CLCT_PATTERN_MASK_SHIFT+:LIA_CLCT_PATTERN_MASK_BITS]),
          .o_q(patterns_q[n][l]),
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
        .i_d(i_data[BITS-1:0]),
        .o_q(o_hot_mask[FIRST+:BITS]),
        .o_mismatch(mismatch[R_HOT_MASK+w])
    );
  end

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
    o_cfg.fast.strobe_min_width = fast_ctrl_q.min_width;
    o_cfg.fast.strobe_max_width = fast_ctrl_q.max_width;
    o_cfg.fast.auto_resync = fast_ctrl_q.auto_resync;
    o_cfg.fast.orbit_length = orbit_q.length;
    o_cfg.fast.bxn_offset = orbit_q.bxn_offset;
    o_cfg.fast.l1a_offset = '0;
  end

  lia_cfg_upset #(
      .NUM_REGS(NUM_REGS)
  ) u_upset (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load),
      .i_mismatch(mismatch),
      .i_clear(i_clear_upset),
      .o_upset(o_upset),
      .o_flag(o_upset_flag)
  );

`ifndef SYNTHESIS
  a_load_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |load |-> i_apply);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(load));

  a_copies_equal_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |load |=> ((mismatch & $past(
      load
  )) == '0));
`endif

endmodule
