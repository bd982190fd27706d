module lia_cfg_regs
  import lia_pkg::*;
  import lia_reg_pkg::*;
#(
    parameter  int NUM_SLICES   = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int NUM_GROUPS   = NUM_SLICES * NUM_LAYERS
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic      [             2:0]      i_apply,
    input  logic      [            15:0]      i_addr,
    input  logic      [            31:0]      i_data,
    input  logic                              i_clear_upset,
    output cfg_t                              o_cfg,
    output logic      [            31:0]      o_scratch,
    output logic      [NUM_CHANNELS-1:0]      o_hot_mask,
    output logic      [NUM_CHANNELS-1:0]      o_inject_pattern,
    output logic      [  NUM_GROUPS-1:0][2:0] o_phase_delay,
    output fast_cfg_t                         o_fast,
    output logic                              o_upset,
    output logic                              o_upset_flag
);

  localparam int MASK_WORDS = NUM_CHANNELS / 32;
  localparam int DELAY_BITS = NUM_GROUPS * LIA_PHASE_DELAY_BITS;
  localparam int DELAY_WORD_BITS = LIA_PHASE_DELAY_GROUPS_PER_WORD * LIA_PHASE_DELAY_BITS;
  localparam int DELAY_WORDS = (NUM_GROUPS + LIA_PHASE_DELAY_GROUPS_PER_WORD - 1) /
      LIA_PHASE_DELAY_GROUPS_PER_WORD;

  // instance index of every triplicated register
  localparam int R_SCRATCH = 0;
  localparam int R_INPUT_CTRL = 1;
  localparam int R_INJECT_CTRL = 2;
  localparam int R_AUTOMASK_CTRL = 3;
  localparam int R_TRIG_CTRL = 4;
  localparam int R_COLLISION_ENVELOPE = 5;
  localparam int R_ACCEL_ENVELOPE = 6;
  localparam int R_FAST = 7;
  localparam int NUM_FAST_REGS = 2;
  localparam int R_L1A_OFFSET = R_FAST + NUM_FAST_REGS;
  localparam int R_READOUT_CTRL = 10;
  localparam int R_READOUT_ID = 11;
  localparam int R_SPY_CTRL = 12;
  localparam int R_DELAY = 13;
  localparam int R_HOT_MASK = R_DELAY + DELAY_WORDS;
  localparam int R_INJECT_PATTERN = R_HOT_MASK + MASK_WORDS;
  localparam int NUM_REGS = R_INJECT_PATTERN + MASK_WORDS;

  typedef struct packed {
    logic       mask_all;
    logic [1:0] lockout;
    logic [3:0] stretch;
    logic [3:0] filter_width;
  } input_ctrl_t;

  typedef struct packed {
    logic [7:0]            delay;
    logic [MAX_SLICES-1:0] slices;
    logic [3:0]            key;
    logic                  on_test_pulse;
    inject_mode_e          mode;
  } inject_ctrl_t;

  typedef struct packed {
    logic        enable;
    logic [5:0]  hot_threshold;
    logic [15:0] window;
  } automask_ctrl_t;

  typedef struct packed {
    logic [1:0] ghost_distance;
    pref_mode_e pref_mode;
    trig_mode_e trig_mode;
    logic [3:0] drift_delay;
    logic [2:0] valid_threshold;
    logic [2:0] pretrig_threshold;
  } trig_ctrl_t;

  typedef struct packed {
    logic [PRE_BINS_W-1:0] pre_bins;
    logic [WINDOW_W-1:0]   window;
    logic [LATENCY_W-1:0]  l1a_latency;
  } readout_ctrl_t;

  typedef struct packed {
    logic [11:0] chamber_id;
    dump_mode_e  dump_mode;
  } readout_id_t;

  typedef struct packed {
    logic [BXN_W-1:0] bxn;
    logic [3:0]       post;
    spy_trigger_e     trigger;
  } spy_ctrl_t;

  typedef logic [NUM_LAYERS-1:0][ENV_OFFSETS-1:0] envelope_t;
  typedef logic [NUM_GROUPS-1:0][LIA_PHASE_DELAY_BITS-1:0] delay_t;

  localparam input_ctrl_t INPUT_CTRL_RESET = '{
      mask_all: CFG_DEFAULT.mask_all,
      lockout: CFG_DEFAULT.lockout,
      stretch: CFG_DEFAULT.stretch,
      filter_width: CFG_DEFAULT.filter_width
  };
  localparam inject_ctrl_t INJECT_CTRL_RESET = '{
      delay: CFG_DEFAULT.inject_delay,
      slices: CFG_DEFAULT.inject_slices,
      key: CFG_DEFAULT.inject_key,
      on_test_pulse: CFG_DEFAULT.inject_on_test_pulse,
      mode: CFG_DEFAULT.inject_mode
  };
  localparam automask_ctrl_t AUTOMASK_CTRL_RESET = '{
      enable: CFG_DEFAULT.automask_enable,
      hot_threshold: CFG_DEFAULT.hot_threshold,
      window: CFG_DEFAULT.automask_window
  };
  localparam trig_ctrl_t TRIG_CTRL_RESET = '{
      ghost_distance: CFG_DEFAULT.ghost_distance,
      pref_mode: CFG_DEFAULT.pref_mode,
      trig_mode: CFG_DEFAULT.trig_mode,
      drift_delay: CFG_DEFAULT.drift_delay,
      valid_threshold: CFG_DEFAULT.valid_threshold,
      pretrig_threshold: CFG_DEFAULT.pretrig_threshold
  };
  localparam fast_cfg_t FAST_RESET = '{
      strobe_min_width: CFG_DEFAULT.strobe_min_width,
      strobe_max_width: CFG_DEFAULT.strobe_max_width,
      auto_resync: CFG_DEFAULT.auto_resync,
      orbit_length: CFG_DEFAULT.orbit_length,
      bxn_offset: CFG_DEFAULT.bxn_offset,
      l1a_offset: CFG_DEFAULT.l1a_offset
  };
  localparam readout_ctrl_t READOUT_CTRL_RESET = '{
      pre_bins: CFG_DEFAULT.pre_bins,
      window: CFG_DEFAULT.window,
      l1a_latency: CFG_DEFAULT.l1a_latency
  };
  localparam readout_id_t READOUT_ID_RESET = '{
      chamber_id: CFG_DEFAULT.chamber_id,
      dump_mode: CFG_DEFAULT.dump_mode
  };
  localparam spy_ctrl_t SPY_CTRL_RESET = '{
      bxn: CFG_DEFAULT.spy_bxn,
      post: CFG_DEFAULT.spy_post,
      trigger: CFG_DEFAULT.spy_trigger
  };

  logic [NUM_REGS-1:0] select;
  logic [NUM_REGS-1:0][2:0] load;
  logic [NUM_REGS-1:0] mismatch;
  logic [NUM_FAST_REGS-1:0] fast_select;

  input_ctrl_t input_ctrl_d;
  input_ctrl_t input_ctrl_q;
  inject_ctrl_t inject_ctrl_d;
  inject_ctrl_t inject_ctrl_q;
  automask_ctrl_t automask_ctrl_d;
  automask_ctrl_t automask_ctrl_q;
  trig_ctrl_t trig_ctrl_d;
  trig_ctrl_t trig_ctrl_q;
  logic [LIA_ENVELOPE_BITS-1:0] collision_envelope_q;
  logic [LIA_ENVELOPE_BITS-1:0] accel_envelope_q;
  fast_cfg_t fast;
  logic [L1A_NUM_W-1:0] l1a_offset_q;
  readout_ctrl_t readout_ctrl_d;
  readout_ctrl_t readout_ctrl_q;
  readout_id_t readout_id_d;
  readout_id_t readout_id_q;
  spy_ctrl_t spy_ctrl_d;
  spy_ctrl_t spy_ctrl_q;
  logic [DELAY_BITS-1:0] delay_q;

  // write decode
  always_comb begin
    select = '0;
    select[R_SCRATCH] = (i_addr == LIA_REG_SCRATCH);
    select[R_INPUT_CTRL] = (i_addr == LIA_REG_INPUT_CTRL);
    select[R_INJECT_CTRL] = (i_addr == LIA_REG_INJECT_CTRL);
    select[R_AUTOMASK_CTRL] = (i_addr == LIA_REG_AUTOMASK_CTRL);
    select[R_TRIG_CTRL] = (i_addr == LIA_REG_TRIG_CTRL);
    select[R_COLLISION_ENVELOPE] = (i_addr == LIA_REG_COLLISION_ENVELOPE);
    select[R_ACCEL_ENVELOPE] = (i_addr == LIA_REG_ACCEL_ENVELOPE);
    select[R_FAST+:NUM_FAST_REGS] = fast_select;
    select[R_L1A_OFFSET] = (i_addr == LIA_REG_L1A_OFFSET);
    select[R_READOUT_CTRL] = (i_addr == LIA_REG_READOUT_CTRL);
    select[R_READOUT_ID] = (i_addr == LIA_REG_READOUT_ID);
    select[R_SPY_CTRL] = (i_addr == LIA_REG_SPY_CTRL);
    for (int w = 0; w < DELAY_WORDS; w++) begin
      select[R_DELAY+w] = (int'(i_addr) == int'(LIA_REG_PHASE_DELAY) + w);
    end
    for (int w = 0; w < MASK_WORDS; w++) begin
      select[R_HOT_MASK+w] = (int'(i_addr) == int'(LIA_REG_HOT_MASK) + w);
      select[R_INJECT_PATTERN+w] = (int'(i_addr) == int'(LIA_REG_INJECT_PATTERN) + w);
    end
  end

  // register fields from the write data
  always_comb begin
    input_ctrl_d = '{
        mask_all: i_data[LIA_INPUT_CTRL_MASK_ALL_SHIFT],
        lockout: i_data[LIA_INPUT_CTRL_LOCKOUT_SHIFT+:LIA_INPUT_CTRL_LOCKOUT_BITS],
        stretch: i_data[LIA_INPUT_CTRL_STRETCH_SHIFT+:LIA_INPUT_CTRL_STRETCH_BITS],
        filter_width: i_data[LIA_INPUT_CTRL_FILTER_WIDTH_SHIFT+:LIA_INPUT_CTRL_FILTER_WIDTH_BITS]
    };
    inject_ctrl_d = '{
        delay: i_data[LIA_INJECT_CTRL_DELAY_SHIFT+:LIA_INJECT_CTRL_DELAY_BITS],
        slices: i_data[LIA_INJECT_CTRL_SLICES_SHIFT+:LIA_INJECT_CTRL_SLICES_BITS],
        key: i_data[LIA_INJECT_CTRL_KEY_SHIFT+:LIA_INJECT_CTRL_KEY_BITS],
        on_test_pulse: i_data[LIA_INJECT_CTRL_ON_TEST_PULSE_SHIFT],
        mode: inject_mode_e'(i_data[LIA_INJECT_CTRL_MODE_SHIFT+:LIA_INJECT_CTRL_MODE_BITS])
    };
    automask_ctrl_d = '{
        enable: i_data[LIA_AUTOMASK_CTRL_ENABLE_SHIFT],
        hot_threshold:
        i_data[
        LIA_AUTOMASK_CTRL_HOT_THRESHOLD_SHIFT
        +:
        LIA_AUTOMASK_CTRL_HOT_THRESHOLD_BITS
        ],
        window: i_data[LIA_AUTOMASK_CTRL_WINDOW_SHIFT+:LIA_AUTOMASK_CTRL_WINDOW_BITS]
    };
    trig_ctrl_d = '{
        ghost_distance:
        i_data[
        LIA_TRIG_CTRL_GHOST_DISTANCE_SHIFT
        +:
        LIA_TRIG_CTRL_GHOST_DISTANCE_BITS
        ],
        pref_mode:
        pref_mode_e
        '(
        i_data[LIA_TRIG_CTRL_PREF_MODE_SHIFT+:LIA_TRIG_CTRL_PREF_MODE_BITS]
        ),
        trig_mode:
        trig_mode_e
        '(
        i_data[LIA_TRIG_CTRL_TRIG_MODE_SHIFT+:LIA_TRIG_CTRL_TRIG_MODE_BITS]
        ),
        drift_delay: i_data[LIA_TRIG_CTRL_DRIFT_DELAY_SHIFT+:LIA_TRIG_CTRL_DRIFT_DELAY_BITS],
        valid_threshold:
        i_data[
        LIA_TRIG_CTRL_VALID_THRESHOLD_SHIFT
        +:
        LIA_TRIG_CTRL_VALID_THRESHOLD_BITS
        ],
        pretrig_threshold:
        i_data[
        LIA_TRIG_CTRL_PRETRIG_THRESHOLD_SHIFT
        +:
        LIA_TRIG_CTRL_PRETRIG_THRESHOLD_BITS
        ]
    };
    readout_ctrl_d = '{
        pre_bins: i_data[LIA_READOUT_CTRL_PRE_BINS_SHIFT+:LIA_READOUT_CTRL_PRE_BINS_BITS],
        window: i_data[LIA_READOUT_CTRL_WINDOW_SHIFT+:LIA_READOUT_CTRL_WINDOW_BITS],
        l1a_latency: i_data[LIA_READOUT_CTRL_L1A_LATENCY_SHIFT+:LIA_READOUT_CTRL_L1A_LATENCY_BITS]
    };
    readout_id_d = '{
        chamber_id: i_data[LIA_READOUT_ID_CHAMBER_ID_SHIFT+:LIA_READOUT_ID_CHAMBER_ID_BITS],
        dump_mode:
        dump_mode_e
        '(
        i_data[LIA_READOUT_ID_DUMP_MODE_SHIFT+:LIA_READOUT_ID_DUMP_MODE_BITS]
        )
    };
    spy_ctrl_d = '{
        bxn: i_data[LIA_SPY_CTRL_BXN_SHIFT+:LIA_SPY_CTRL_BXN_BITS],
        post: i_data[LIA_SPY_CTRL_POST_SHIFT+:LIA_SPY_CTRL_POST_BITS],
        trigger: spy_trigger_e'(i_data[LIA_SPY_CTRL_TRIGGER_SHIFT+:LIA_SPY_CTRL_TRIGGER_BITS])
    };
  end

  // control registers
  /* verilator lint_off PINCONNECTEMPTY */
  lia_tmr_reg #(
      .WIDTH(32),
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
      .WIDTH($bits(input_ctrl_t)),
      .RESET_VALUE(INPUT_CTRL_RESET)
  ) u_input_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_INPUT_CTRL]),
      .i_d({3{input_ctrl_d}}),
      .o_q(input_ctrl_q),
      .o_vote(),
      .o_mismatch(mismatch[R_INPUT_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(inject_ctrl_t)),
      .RESET_VALUE(INJECT_CTRL_RESET)
  ) u_inject_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_INJECT_CTRL]),
      .i_d({3{inject_ctrl_d}}),
      .o_q(inject_ctrl_q),
      .o_vote(),
      .o_mismatch(mismatch[R_INJECT_CTRL])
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

  lia_tmr_reg #(
      .WIDTH(LIA_ENVELOPE_BITS),
      .RESET_VALUE(LIA_ENVELOPE_BITS'(CFG_DEFAULT.collision_envelope))
  ) u_collision_envelope (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_COLLISION_ENVELOPE]),
      .i_d({3{i_data[LIA_ENVELOPE_SHIFT+:LIA_ENVELOPE_BITS]}}),
      .o_q(collision_envelope_q),
      .o_vote(),
      .o_mismatch(mismatch[R_COLLISION_ENVELOPE])
  );

  lia_tmr_reg #(
      .WIDTH(LIA_ENVELOPE_BITS),
      .RESET_VALUE(LIA_ENVELOPE_BITS'(CFG_DEFAULT.accel_envelope))
  ) u_accel_envelope (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_ACCEL_ENVELOPE]),
      .i_d({3{i_data[LIA_ENVELOPE_SHIFT+:LIA_ENVELOPE_BITS]}}),
      .o_q(accel_envelope_q),
      .o_vote(),
      .o_mismatch(mismatch[R_ACCEL_ENVELOPE])
  );

  lia_tmr_reg #(
      .WIDTH(L1A_NUM_W),
      .RESET_VALUE(CFG_DEFAULT.l1a_offset)
  ) u_l1a_offset (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_L1A_OFFSET]),
      .i_d({3{i_data[LIA_L1A_OFFSET_SHIFT+:LIA_L1A_OFFSET_BITS]}}),
      .o_q(l1a_offset_q),
      .o_vote(),
      .o_mismatch(mismatch[R_L1A_OFFSET])
  );

  lia_tmr_reg #(
      .WIDTH($bits(readout_ctrl_t)),
      .RESET_VALUE(READOUT_CTRL_RESET)
  ) u_readout_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_READOUT_CTRL]),
      .i_d({3{readout_ctrl_d}}),
      .o_q(readout_ctrl_q),
      .o_vote(),
      .o_mismatch(mismatch[R_READOUT_CTRL])
  );

  lia_tmr_reg #(
      .WIDTH($bits(readout_id_t)),
      .RESET_VALUE(READOUT_ID_RESET)
  ) u_readout_id (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_READOUT_ID]),
      .i_d({3{readout_id_d}}),
      .o_q(readout_id_q),
      .o_vote(),
      .o_mismatch(mismatch[R_READOUT_ID])
  );

  lia_tmr_reg #(
      .WIDTH($bits(spy_ctrl_t)),
      .RESET_VALUE(SPY_CTRL_RESET)
  ) u_spy_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load[R_SPY_CTRL]),
      .i_d({3{spy_ctrl_d}}),
      .o_q(spy_ctrl_q),
      .o_vote(),
      .o_mismatch(mismatch[R_SPY_CTRL])
  );

  // phase delays, the last word holds only the remaining groups
  for (genvar w = 0; w < DELAY_WORDS; w++) begin : g_delay
    localparam int BITS = (DELAY_BITS - w * DELAY_WORD_BITS < DELAY_WORD_BITS) ?
        DELAY_BITS - w * DELAY_WORD_BITS : DELAY_WORD_BITS;

    lia_tmr_reg #(
        .WIDTH(BITS),
        .RESET_VALUE('0)
    ) u_word (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load(load[R_DELAY+w]),
        .i_d({3{i_data[BITS-1:0]}}),
        .o_q(delay_q[w*DELAY_WORD_BITS+:BITS]),
        .o_vote(),
        .o_mismatch(mismatch[R_DELAY+w])
    );
  end

  // hot mask and injector pattern
  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_mask
    lia_tmr_reg #(
        .WIDTH(32),
        .RESET_VALUE('0)
    ) u_hot_mask (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load(load[R_HOT_MASK+w]),
        .i_d({3{i_data}}),
        .o_q(o_hot_mask[32*w+:32]),
        .o_vote(),
        .o_mismatch(mismatch[R_HOT_MASK+w])
    );

    lia_tmr_reg #(
        .WIDTH(32),
        .RESET_VALUE('0)
    ) u_inject_pattern (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load(load[R_INJECT_PATTERN+w]),
        .i_d({3{i_data}}),
        .o_q(o_inject_pattern[32*w+:32]),
        .o_vote(),
        .o_mismatch(mismatch[R_INJECT_PATTERN+w])
    );
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // fast control registers
  lia_cfg_fast_regs #(
      .FAST_CTRL_ADDR(LIA_REG_FAST_CTRL),
      .ORBIT_ADDR(LIA_REG_ORBIT),
      .RESET_VALUE(FAST_RESET)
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
    o_cfg = CFG_DEFAULT;
    o_cfg.filter_width = input_ctrl_q.filter_width;
    o_cfg.stretch = input_ctrl_q.stretch;
    o_cfg.lockout = input_ctrl_q.lockout;
    o_cfg.mask_all = input_ctrl_q.mask_all;
    o_cfg.inject_mode = inject_ctrl_q.mode;
    o_cfg.inject_on_test_pulse = inject_ctrl_q.on_test_pulse;
    o_cfg.inject_key = inject_ctrl_q.key;
    o_cfg.inject_slices = inject_ctrl_q.slices;
    o_cfg.inject_delay = inject_ctrl_q.delay;
    o_cfg.automask_enable = automask_ctrl_q.enable;
    o_cfg.automask_window = automask_ctrl_q.window;
    o_cfg.hot_threshold = automask_ctrl_q.hot_threshold;
    o_cfg.collision_envelope = envelope_t'(collision_envelope_q);
    o_cfg.accel_envelope = envelope_t'(accel_envelope_q);
    o_cfg.pretrig_threshold = trig_ctrl_q.pretrig_threshold;
    o_cfg.valid_threshold = trig_ctrl_q.valid_threshold;
    o_cfg.drift_delay = trig_ctrl_q.drift_delay;
    o_cfg.trig_mode = trig_ctrl_q.trig_mode;
    o_cfg.pref_mode = trig_ctrl_q.pref_mode;
    o_cfg.ghost_distance = trig_ctrl_q.ghost_distance;
    o_cfg.strobe_min_width = fast.strobe_min_width;
    o_cfg.strobe_max_width = fast.strobe_max_width;
    o_cfg.auto_resync = fast.auto_resync;
    o_cfg.orbit_length = fast.orbit_length;
    o_cfg.bxn_offset = fast.bxn_offset;
    o_cfg.l1a_offset = l1a_offset_q;
    o_cfg.l1a_latency = readout_ctrl_q.l1a_latency;
    o_cfg.window = readout_ctrl_q.window;
    o_cfg.pre_bins = readout_ctrl_q.pre_bins;
    o_cfg.dump_mode = readout_id_q.dump_mode;
    o_cfg.chamber_id = readout_id_q.chamber_id;
    o_cfg.spy_trigger = spy_ctrl_q.trigger;
    o_cfg.spy_post = spy_ctrl_q.post;
    o_cfg.spy_bxn = spy_ctrl_q.bxn;
  end

  always_comb begin
    o_fast = fast;
    o_fast.l1a_offset = l1a_offset_q;
  end

  assign o_phase_delay = delay_t'(delay_q);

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
