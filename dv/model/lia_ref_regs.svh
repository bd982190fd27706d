class lia_ref_regs;

  // register addresses
  localparam int ADDR_ID = 'h0000;
  localparam int ADDR_SCRATCH = 'h0001;
  localparam int ADDR_STATUS = 'h0002;
  localparam int ADDR_COMMAND = 'h0003;
  localparam int ADDR_INPUT_CTRL = 'h0010;
  localparam int ADDR_INJECT_CTRL = 'h0011;
  localparam int ADDR_AUTOMASK_CTRL = 'h0012;
  localparam int ADDR_TRIG_CTRL = 'h0020;
  localparam int ADDR_COLLISION_ENVELOPE = 'h0021;
  localparam int ADDR_ACCEL_ENVELOPE = 'h0022;
  localparam int ADDR_FAST_CTRL = 'h0030;
  localparam int ADDR_ORBIT = 'h0031;
  localparam int ADDR_L1A_OFFSET = 'h0032;
  localparam int ADDR_READOUT_CTRL = 'h0040;
  localparam int ADDR_READOUT_ID = 'h0041;
  localparam int ADDR_SPY_CTRL = 'h0050;
  localparam int ADDR_SPY_STATUS = 'h0051;
  localparam int ADDR_PHASE_DELAY = 'h0100;
  localparam int ADDR_HOT_MASK = 'h0200;
  localparam int ADDR_INJECT_PATTERN = 'h0240;
  localparam int ADDR_AUTOMASK = 'h0280;
  localparam int ADDR_CNT_PRETRIG = 'h0300;
  localparam int ADDR_CNT_LCT = 'h0301;
  localparam int ADDR_CNT_L1A = 'h0302;
  localparam int ADDR_CNT_EVENTS_SENT = 'h0303;
  localparam int ADDR_CNT_OVERFLOW = 'h0304;
  localparam int ADDR_CNT_LOST = 'h0305;
  localparam int ADDR_CNT_BX0_ERROR = 'h0306;
  localparam int ADDR_CNT_UPSET = 'h0307;
  localparam int ADDR_CNT_AUTOMASKED = 'h0308;
  localparam int ADDR_CNT_GLITCH = 'h0310;
  localparam int ADDR_CNT_TOO_WIDE = 'h0318;
  localparam int ADDR_SPY_DATA = 'h0400;

  // command bits
  localparam int COMMAND_INJECT_FIRE = 0;
  localparam int COMMAND_SPY_ARM = 1;
  localparam int COMMAND_CLEAR_UPSET = 2;

  lia_ref_cfg cfg;
  bit [31:0] scratch;

  function new(lia_ref_cfg configuration);
    cfg = configuration;
    scratch = '0;
  endfunction

  function void reset();
    cfg.reset();
    scratch = '0;
  endfunction

  function int phase_delay_words();
    return (cfg.num_groups() + 7) / 8;
  endfunction

  function int channel_words();
    return 3 * cfg.num_slices;
  endfunction

  // ID register value
  function bit [31:0] id_value();
    return {8'h4C, 8'h41, 8'(cfg.num_slices), 8'h01};
  endfunction

  // writable bits of a configuration register, 0 for every other address
  function bit [31:0] rw_mask(int addr);
    case (addr)
      ADDR_SCRATCH: return 32'hFFFF_FFFF;
      ADDR_INPUT_CTRL: return 32'h0000_13FF;
      ADDR_INJECT_CTRL: return 32'h00FF_7FF7;
      ADDR_AUTOMASK_CTRL: return 32'h013F_FFFF;
      ADDR_TRIG_CTRL: return 32'h0003_FF77;
      ADDR_COLLISION_ENVELOPE: return 32'h3FFF_FFFF;
      ADDR_ACCEL_ENVELOPE: return 32'h3FFF_FFFF;
      ADDR_FAST_CTRL: return 32'h0000_01FF;
      ADDR_ORBIT: return 32'h0FFF_0FFF;
      ADDR_L1A_OFFSET: return 32'h00FF_FFFF;
      ADDR_READOUT_CTRL: return 32'h1F3F_01FF;
      ADDR_READOUT_ID: return 32'h0FFF_0003;
      ADDR_SPY_CTRL: return 32'h0FFF_00F3;
      default: ;
    endcase
    if (addr >= ADDR_PHASE_DELAY && addr < ADDR_PHASE_DELAY + phase_delay_words()) begin
      bit [31:0] mask = '0;
      for (int j = 0; j < 8; j++) begin
        if (8 * (addr - ADDR_PHASE_DELAY) + j < cfg.num_groups()) mask[3*j+:3] = 3'b111;
      end
      return mask;
    end
    if (addr >= ADDR_HOT_MASK && addr < ADDR_HOT_MASK + channel_words()) return 32'hFFFF_FFFF;
    if (addr >= ADDR_INJECT_PATTERN && addr < ADDR_INJECT_PATTERN + channel_words())
      return 32'hFFFF_FFFF;
    return '0;
  endfunction

  // every configuration register, in address order
  function void rw_addresses(ref int addrs[$]);
    int fixed[] = '{
        ADDR_SCRATCH,
        ADDR_INPUT_CTRL,
        ADDR_INJECT_CTRL,
        ADDR_AUTOMASK_CTRL,
        ADDR_TRIG_CTRL,
        ADDR_COLLISION_ENVELOPE,
        ADDR_ACCEL_ENVELOPE,
        ADDR_FAST_CTRL,
        ADDR_ORBIT,
        ADDR_L1A_OFFSET,
        ADDR_READOUT_CTRL,
        ADDR_READOUT_ID,
        ADDR_SPY_CTRL
    };
    addrs.delete();
    foreach (fixed[i]) addrs.push_back(fixed[i]);
    for (int w = 0; w < phase_delay_words(); w++) addrs.push_back(ADDR_PHASE_DELAY + w);
    for (int w = 0; w < channel_words(); w++) addrs.push_back(ADDR_HOT_MASK + w);
    for (int w = 0; w < channel_words(); w++) addrs.push_back(ADDR_INJECT_PATTERN + w);
  endfunction

  // every counter address
  function void counter_addresses(ref int addrs[$]);
    addrs.delete();
    for (int a = ADDR_CNT_PRETRIG; a <= ADDR_CNT_AUTOMASKED; a++) addrs.push_back(a);
    for (int i = 0; i < lia_pkg::NUM_STROBES; i++) addrs.push_back(ADDR_CNT_GLITCH + i);
    for (int i = 0; i < lia_pkg::NUM_STROBES; i++) addrs.push_back(ADDR_CNT_TOO_WIDE + i);
  endfunction

  function bit is_counter(int addr);
    if (addr >= ADDR_CNT_PRETRIG && addr <= ADDR_CNT_AUTOMASKED) return 1;
    if (addr >= ADDR_CNT_GLITCH && addr < ADDR_CNT_GLITCH + lia_pkg::NUM_STROBES) return 1;
    if (addr >= ADDR_CNT_TOO_WIDE && addr < ADDR_CNT_TOO_WIDE + lia_pkg::NUM_STROBES) return 1;
    return 0;
  endfunction

  // read value of a configuration register or of ID
  function bit known_value(int addr, output bit [31:0] value);
    lia_pkg::cfg_t c = cfg.cfg;
    value = '0;
    case (addr)
      ADDR_ID: value = id_value();
      ADDR_SCRATCH: value = scratch;
      ADDR_INPUT_CTRL: begin
        value[3:0] = c.filter_width;
        value[7:4] = c.stretch;
        value[9:8] = c.lockout;
        value[12]  = c.mask_all;
      end
      ADDR_INJECT_CTRL: begin
        value[1:0] = c.inject_mode;
        value[2] = c.inject_on_test_pulse;
        value[7:4] = c.inject_key;
        value[14:8] = c.inject_slices;
        value[23:16] = c.inject_delay;
      end
      ADDR_AUTOMASK_CTRL: begin
        value[15:0] = c.automask_window;
        value[21:16] = c.hot_threshold;
        value[24] = c.automask_enable;
      end
      ADDR_TRIG_CTRL: begin
        value[2:0]   = c.pretrig_threshold;
        value[6:4]   = c.valid_threshold;
        value[11:8]  = c.drift_delay;
        value[13:12] = c.trig_mode;
        value[15:14] = c.pref_mode;
        value[17:16] = c.ghost_distance;
      end
      ADDR_COLLISION_ENVELOPE: value[29:0] = c.collision_envelope;
      ADDR_ACCEL_ENVELOPE: value[29:0] = c.accel_envelope;
      ADDR_FAST_CTRL: begin
        value[3:0] = c.strobe_min_width;
        value[7:4] = c.strobe_max_width;
        value[8]   = c.auto_resync;
      end
      ADDR_ORBIT: begin
        value[11:0]  = c.orbit_length;
        value[27:16] = c.bxn_offset;
      end
      ADDR_L1A_OFFSET: value[23:0] = c.l1a_offset;
      ADDR_READOUT_CTRL: begin
        value[8:0]   = c.l1a_latency;
        value[21:16] = c.window;
        value[28:24] = c.pre_bins;
      end
      ADDR_READOUT_ID: begin
        value[1:0]   = c.dump_mode;
        value[27:16] = c.chamber_id;
      end
      ADDR_SPY_CTRL: begin
        value[1:0]   = c.spy_trigger;
        value[7:4]   = c.spy_post;
        value[27:16] = c.spy_bxn;
      end
      default: begin
        if (rw_mask(addr) == '0) return 0;
        if (addr >= ADDR_INJECT_PATTERN)
          value = cfg.inject_pattern[32*(addr-ADDR_INJECT_PATTERN)+:32];
        else if (addr >= ADDR_HOT_MASK) value = cfg.hot_mask[32*(addr-ADDR_HOT_MASK)+:32];
        else
          for (int j = 0; j < 8; j++) begin
            int group = 8 * (addr - ADDR_PHASE_DELAY) + j;
            if (group < cfg.num_groups()) value[3*j+:3] = cfg.phase_delay[group];
          end
      end
    endcase
    return 1;
  endfunction

  // a configuration write, applied at the BX boundary where it takes effect
  function void write(int addr, bit [31:0] data);
    lia_pkg::cfg_t c = cfg.cfg;
    if (rw_mask(addr) == '0) return;
    data &= rw_mask(addr);
    case (addr)
      ADDR_SCRATCH: scratch = data;
      ADDR_INPUT_CTRL: begin
        c.filter_width = data[3:0];
        c.stretch = data[7:4];
        c.lockout = data[9:8];
        c.mask_all = data[12];
      end
      ADDR_INJECT_CTRL: begin
        c.inject_mode = lia_pkg::inject_mode_e'(data[1:0]);
        c.inject_on_test_pulse = data[2];
        c.inject_key = data[7:4];
        c.inject_slices = data[14:8];
        c.inject_delay = data[23:16];
      end
      ADDR_AUTOMASK_CTRL: begin
        c.automask_window = data[15:0];
        c.hot_threshold   = data[21:16];
        c.automask_enable = data[24];
      end
      ADDR_TRIG_CTRL: begin
        c.pretrig_threshold = data[2:0];
        c.valid_threshold = data[6:4];
        c.drift_delay = data[11:8];
        c.trig_mode = lia_pkg::trig_mode_e'(data[13:12]);
        c.pref_mode = lia_pkg::pref_mode_e'(data[15:14]);
        c.ghost_distance = data[17:16];
      end
      ADDR_COLLISION_ENVELOPE: c.collision_envelope = data[29:0];
      ADDR_ACCEL_ENVELOPE: c.accel_envelope = data[29:0];
      ADDR_FAST_CTRL: begin
        c.strobe_min_width = data[3:0];
        c.strobe_max_width = data[7:4];
        c.auto_resync = data[8];
      end
      ADDR_ORBIT: begin
        c.orbit_length = data[11:0];
        c.bxn_offset   = data[27:16];
      end
      ADDR_L1A_OFFSET: c.l1a_offset = data[23:0];
      ADDR_READOUT_CTRL: begin
        c.l1a_latency = data[8:0];
        c.window = data[21:16];
        c.pre_bins = data[28:24];
      end
      ADDR_READOUT_ID: begin
        c.dump_mode  = lia_pkg::dump_mode_e'(data[1:0]);
        c.chamber_id = data[27:16];
      end
      ADDR_SPY_CTRL: begin
        c.spy_trigger = lia_pkg::spy_trigger_e'(data[1:0]);
        c.spy_post = data[7:4];
        c.spy_bxn = data[27:16];
      end
      default: begin
        if (addr >= ADDR_INJECT_PATTERN)
          cfg.inject_pattern[32*(addr-ADDR_INJECT_PATTERN)+:32] = data;
        else if (addr >= ADDR_HOT_MASK) cfg.hot_mask[32*(addr-ADDR_HOT_MASK)+:32] = data;
        else
          for (int j = 0; j < 8; j++) begin
            int group = 8 * (addr - ADDR_PHASE_DELAY) + j;
            if (group < cfg.num_groups()) cfg.phase_delay[group] = data[3*j+:3];
          end
      end
    endcase
    cfg.cfg = c;
  endfunction

  function string name(int addr);
    case (addr)
      ADDR_ID: return "ID";
      ADDR_SCRATCH: return "SCRATCH";
      ADDR_STATUS: return "STATUS";
      ADDR_COMMAND: return "COMMAND";
      ADDR_INPUT_CTRL: return "INPUT_CTRL";
      ADDR_INJECT_CTRL: return "INJECT_CTRL";
      ADDR_AUTOMASK_CTRL: return "AUTOMASK_CTRL";
      ADDR_TRIG_CTRL: return "TRIG_CTRL";
      ADDR_COLLISION_ENVELOPE: return "COLLISION_ENVELOPE";
      ADDR_ACCEL_ENVELOPE: return "ACCEL_ENVELOPE";
      ADDR_FAST_CTRL: return "FAST_CTRL";
      ADDR_ORBIT: return "ORBIT";
      ADDR_L1A_OFFSET: return "L1A_OFFSET";
      ADDR_READOUT_CTRL: return "READOUT_CTRL";
      ADDR_READOUT_ID: return "READOUT_ID";
      ADDR_SPY_CTRL: return "SPY_CTRL";
      ADDR_SPY_STATUS: return "SPY_STATUS";
      ADDR_CNT_PRETRIG: return "CNT_PRETRIG";
      ADDR_CNT_LCT: return "CNT_LCT";
      ADDR_CNT_L1A: return "CNT_L1A";
      ADDR_CNT_EVENTS_SENT: return "CNT_EVENTS_SENT";
      ADDR_CNT_OVERFLOW: return "CNT_OVERFLOW";
      ADDR_CNT_LOST: return "CNT_LOST";
      ADDR_CNT_BX0_ERROR: return "CNT_BX0_ERROR";
      ADDR_CNT_UPSET: return "CNT_UPSET";
      ADDR_CNT_AUTOMASKED: return "CNT_AUTOMASKED";
      default: ;
    endcase
    if (addr >= ADDR_SPY_DATA)
      return $sformatf(
          "SPY_DATA[%0d][%0d]", (addr - ADDR_SPY_DATA) / 32, (addr - ADDR_SPY_DATA) % 32
      );
    if (addr >= ADDR_CNT_TOO_WIDE && addr < ADDR_CNT_TOO_WIDE + 8)
      return $sformatf("CNT_TOO_WIDE[%0d]", addr - ADDR_CNT_TOO_WIDE);
    if (addr >= ADDR_CNT_GLITCH && addr < ADDR_CNT_GLITCH + 8)
      return $sformatf("CNT_GLITCH[%0d]", addr - ADDR_CNT_GLITCH);
    if (addr >= ADDR_AUTOMASK) return $sformatf("AUTOMASK[%0d]", addr - ADDR_AUTOMASK);
    if (addr >= ADDR_INJECT_PATTERN)
      return $sformatf("INJECT_PATTERN[%0d]", addr - ADDR_INJECT_PATTERN);
    if (addr >= ADDR_HOT_MASK) return $sformatf("HOT_MASK[%0d]", addr - ADDR_HOT_MASK);
    if (addr >= ADDR_PHASE_DELAY) return $sformatf("PHASE_DELAY[%0d]", addr - ADDR_PHASE_DELAY);
    return $sformatf("0x%04x", addr);
  endfunction

endclass
