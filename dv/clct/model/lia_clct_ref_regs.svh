// every register value that a BX can see, kept per BX
typedef struct packed {
  clct_cfg_t                      cfg;
  cfeb_cfg_t [MAX_CFEBS-1:0]      cfeb;
  bit [MAX_CFEBS*CFEB_LINES-1:0]  hot_mask;
  bit [31:0]                      scratch;
} lia_clct_ref_settings_t;

class lia_clct_ref_regs;

  // register addresses
  localparam int ADDR_ID = 'h0000;
  localparam int ADDR_SCRATCH = 'h0001;
  localparam int ADDR_STATUS = 'h0002;
  localparam int ADDR_COMMAND = 'h0003;
  localparam int ADDR_INPUT_CTRL = 'h0010;
  localparam int ADDR_AUTOMASK_CTRL = 'h0012;
  localparam int ADDR_TRIG_CTRL = 'h0020;
  localparam int ADDR_FAST_CTRL = 'h0030;
  localparam int ADDR_ORBIT = 'h0031;
  localparam int ADDR_CFEB_CTRL = 'h0040;
  localparam int ADDR_PATTERN = 'h0100;
  localparam int ADDR_HOT_MASK = 'h0200;
  localparam int ADDR_AUTOMASK = 'h0280;
  localparam int ADDR_CNT_PRETRIG = 'h0300;
  localparam int ADDR_CNT_CLCT = 'h0301;
  localparam int ADDR_CNT_SKIPPED = 'h0302;
  localparam int ADDR_CNT_BX0_ERROR = 'h0303;
  localparam int ADDR_CNT_UPSET = 'h0304;
  localparam int ADDR_CNT_AUTOMASKED = 'h0305;
  localparam int ADDR_CNT_GLITCH = 'h0310;
  localparam int ADDR_CNT_TOO_WIDE = 'h0318;
  localparam int ADDR_CNT_TRIADS = 'h0320;
  localparam int ADDR_CNT_TRANSITIONS = 'h0340;

  // command bits
  localparam int COMMAND_CLEAR_UPSET = 0;

  // register classes
  localparam int KIND_NONE = 0;
  localparam int KIND_RW = 1;
  localparam int KIND_RO = 2;
  localparam int KIND_COMMAND = 3;
  localparam int KIND_AUTOMASK = 4;
  localparam int KIND_COUNTER = 5;

  int num_cfebs;

  function new(int cfebs = MAX_CFEBS);
    num_cfebs = cfebs;
  endfunction

  function int num_lines();
    return CFEB_LINES * num_cfebs;
  endfunction

  function int line_words();
    return (num_lines() + 31) / 32;
  endfunction

  // power-up patterns, from the centre of each layer
  static function pattern_t power_up_pattern(int number);
    int centres[NUM_PATTERNS][NUM_LAYERS] = '{
        '{3, 1, 0, -1, -3, -4},
        '{-3, -1, 0, 1, 3, 4},
        '{1, 1, 0, -1, -1, -2},
        '{-1, -1, 0, 1, 1, 2},
        '{0, 0, 0, 0, 0, 0}
    };
    pattern_t result = '0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      int bit_index = centres[number][layer] + PATTERN_REACH;
      result[layer][bit_index] = 1'b1;
      if (layer != CLCT_KEY_LAYER) begin
        result[layer][bit_index-1] = 1'b1;
        result[layer][bit_index+1] = 1'b1;
      end
    end
    return result;
  endfunction

  // reset values of the register map
  function lia_clct_ref_settings_t reset_values();
    lia_clct_ref_settings_t s = '0;
    s.cfg.persistence = 4'd6;
    s.cfg.automask_window = 16'd1024;
    s.cfg.hot_threshold = 6'd20;
    s.cfg.automask_enable = 1'b1;
    for (int n = 0; n < NUM_PATTERNS; n++) s.cfg.patterns[n] = power_up_pattern(n);
    s.cfg.pretrig_threshold = 3'd3;
    s.cfg.pretrig_min_pattern = 3'd0;
    s.cfg.valid_threshold = 3'd4;
    s.cfg.valid_min_pattern = 3'd0;
    s.cfg.drift_delay = 4'd2;
    s.cfg.ghost_distance = 3'd3;
    s.cfg.fast.strobe_min_width = 4'd2;
    s.cfg.fast.strobe_max_width = 4'd6;
    s.cfg.fast.auto_resync = 1'b0;
    s.cfg.fast.orbit_length = 12'd3564;
    s.cfg.fast.bxn_offset = '0;
    s.cfg.fast.l1a_offset = '0;
    for (int f = 0; f < MAX_CFEBS; f++) begin
      s.cfeb[f].sample_phase = '0;
      s.cfeb[f].bx_delay = '0;
      s.cfeb[f].enable = 1'b1;
    end
    return s;
  endfunction

  function int kind(int addr);
    case (addr)
      ADDR_ID, ADDR_STATUS: return KIND_RO;
      ADDR_COMMAND: return KIND_COMMAND;
      ADDR_SCRATCH, ADDR_INPUT_CTRL, ADDR_AUTOMASK_CTRL, ADDR_TRIG_CTRL, ADDR_FAST_CTRL, ADDR_ORBIT:
      return KIND_RW;
      default: ;
    endcase
    if (addr >= ADDR_CFEB_CTRL && addr < ADDR_CFEB_CTRL + num_cfebs) return KIND_RW;
    if (addr >= ADDR_PATTERN && addr < ADDR_PATTERN + 8 * NUM_PATTERNS && (addr - ADDR_PATTERN) % 8 <
        NUM_LAYERS)
      return KIND_RW;
    if (addr >= ADDR_HOT_MASK && addr < ADDR_HOT_MASK + line_words()) return KIND_RW;
    if (addr >= ADDR_AUTOMASK && addr < ADDR_AUTOMASK + line_words()) return KIND_AUTOMASK;
    if (is_counter(addr)) return KIND_COUNTER;
    return KIND_NONE;
  endfunction

  function bit is_counter(int addr);
    if (addr >= ADDR_CNT_PRETRIG && addr <= ADDR_CNT_AUTOMASKED) return 1;
    if (addr >= ADDR_CNT_GLITCH && addr < ADDR_CNT_GLITCH + NUM_STROBES) return 1;
    if (addr >= ADDR_CNT_TOO_WIDE && addr < ADDR_CNT_TOO_WIDE + NUM_STROBES) return 1;
    if (addr >= ADDR_CNT_TRIADS && addr < ADDR_CNT_TRIADS + num_cfebs) return 1;
    if (addr >= ADDR_CNT_TRANSITIONS && addr < ADDR_CNT_TRANSITIONS + PHASES * num_cfebs) return 1;
    return 0;
  endfunction

  // bits of the lines that exist, for HOT_MASK and AUTOMASK word w
  function bit [31:0] line_word_mask(int w);
    bit [31:0] mask = '0;
    for (int i = 0; i < 32; i++) if (32 * w + i < num_lines()) mask[i] = 1'b1;
    return mask;
  endfunction

  // writable bits of an RW register
  function bit [31:0] rw_mask(int addr);
    if (kind(addr) != KIND_RW) return '0;
    case (addr)
      ADDR_SCRATCH: return 32'hFFFF_FFFF;
      ADDR_INPUT_CTRL: return 32'h0000_000F;
      ADDR_AUTOMASK_CTRL: return 32'h013F_FFFF;
      ADDR_TRIG_CTRL: return 32'h007F_7777;
      ADDR_FAST_CTRL: return 32'h0000_01FF;
      ADDR_ORBIT: return 32'h0FFF_0FFF;
      default: ;
    endcase
    if (addr >= ADDR_HOT_MASK) return line_word_mask(addr - ADDR_HOT_MASK);
    if (addr >= ADDR_PATTERN) return 32'h0000_07FF;
    return 32'h0000_0177;
  endfunction

  // value of an RW register or of ID
  function bit [31:0] settings_value(int addr, lia_clct_ref_settings_t s);
    bit [31:0] value = '0;
    case (addr)
      ADDR_ID: value = {8'h43, 8'h4C, 8'(num_cfebs), 8'h01};
      ADDR_SCRATCH: value = s.scratch;
      ADDR_INPUT_CTRL: value[3:0] = s.cfg.persistence;
      ADDR_AUTOMASK_CTRL: begin
        value[15:0] = s.cfg.automask_window;
        value[21:16] = s.cfg.hot_threshold;
        value[24] = s.cfg.automask_enable;
      end
      ADDR_TRIG_CTRL: begin
        value[2:0] = s.cfg.pretrig_threshold;
        value[6:4] = s.cfg.pretrig_min_pattern;
        value[10:8] = s.cfg.valid_threshold;
        value[14:12] = s.cfg.valid_min_pattern;
        value[19:16] = s.cfg.drift_delay;
        value[22:20] = s.cfg.ghost_distance;
      end
      ADDR_FAST_CTRL: begin
        value[3:0] = s.cfg.fast.strobe_min_width;
        value[7:4] = s.cfg.fast.strobe_max_width;
        value[8] = s.cfg.fast.auto_resync;
      end
      ADDR_ORBIT: begin
        value[11:0] = s.cfg.fast.orbit_length;
        value[27:16] = s.cfg.fast.bxn_offset;
      end
      default: begin
        if (kind(addr) != KIND_RW) return '0;
        if (addr >= ADDR_HOT_MASK) begin
          for (int i = 0; i < 32; i++)
          if (32 * (addr - ADDR_HOT_MASK) + i < num_lines())
            value[i] = s.hot_mask[32*(addr-ADDR_HOT_MASK)+i];
        end else if (addr >= ADDR_PATTERN) begin
          value[10:0] = s.cfg.patterns[(addr-ADDR_PATTERN)/8][(addr-ADDR_PATTERN)%8];
        end else begin
          value[2:0] = s.cfeb[addr-ADDR_CFEB_CTRL].sample_phase;
          value[6:4] = s.cfeb[addr-ADDR_CFEB_CTRL].bx_delay;
          value[8] = s.cfeb[addr-ADDR_CFEB_CTRL].enable;
        end
      end
    endcase
    return value;
  endfunction

  // an RW register written; other addresses leave the settings as they are
  function void apply(int addr, bit [31:0] data, ref lia_clct_ref_settings_t s);
    if (kind(addr) != KIND_RW) return;
    data &= rw_mask(addr);
    case (addr)
      ADDR_SCRATCH: s.scratch = data;
      ADDR_INPUT_CTRL: s.cfg.persistence = data[3:0];
      ADDR_AUTOMASK_CTRL: begin
        s.cfg.automask_window = data[15:0];
        s.cfg.hot_threshold = data[21:16];
        s.cfg.automask_enable = data[24];
      end
      ADDR_TRIG_CTRL: begin
        s.cfg.pretrig_threshold = data[2:0];
        s.cfg.pretrig_min_pattern = data[6:4];
        s.cfg.valid_threshold = data[10:8];
        s.cfg.valid_min_pattern = data[14:12];
        s.cfg.drift_delay = data[19:16];
        s.cfg.ghost_distance = data[22:20];
      end
      ADDR_FAST_CTRL: begin
        s.cfg.fast.strobe_min_width = data[3:0];
        s.cfg.fast.strobe_max_width = data[7:4];
        s.cfg.fast.auto_resync = data[8];
      end
      ADDR_ORBIT: begin
        s.cfg.fast.orbit_length = data[11:0];
        s.cfg.fast.bxn_offset = data[27:16];
      end
      default: begin
        if (addr >= ADDR_HOT_MASK) begin
          for (int i = 0; i < 32; i++)
          if (32 * (addr - ADDR_HOT_MASK) + i < num_lines())
            s.hot_mask[32*(addr-ADDR_HOT_MASK)+i] = data[i];
        end else if (addr >= ADDR_PATTERN) begin
          s.cfg.patterns[(addr-ADDR_PATTERN)/8][(addr-ADDR_PATTERN)%8] = data[10:0];
        end else begin
          s.cfeb[addr-ADDR_CFEB_CTRL].sample_phase = data[2:0];
          s.cfeb[addr-ADDR_CFEB_CTRL].bx_delay = data[6:4];
          s.cfeb[addr-ADDR_CFEB_CTRL].enable = data[8];
        end
      end
    endcase
  endfunction

  function string name(int addr);
    case (addr)
      ADDR_ID: return "ID";
      ADDR_SCRATCH: return "SCRATCH";
      ADDR_STATUS: return "STATUS";
      ADDR_COMMAND: return "COMMAND";
      ADDR_INPUT_CTRL: return "INPUT_CTRL";
      ADDR_AUTOMASK_CTRL: return "AUTOMASK_CTRL";
      ADDR_TRIG_CTRL: return "TRIG_CTRL";
      ADDR_FAST_CTRL: return "FAST_CTRL";
      ADDR_ORBIT: return "ORBIT";
      ADDR_CNT_PRETRIG: return "CNT_PRETRIG";
      ADDR_CNT_CLCT: return "CNT_CLCT";
      ADDR_CNT_SKIPPED: return "CNT_SKIPPED";
      ADDR_CNT_BX0_ERROR: return "CNT_BX0_ERROR";
      ADDR_CNT_UPSET: return "CNT_UPSET";
      ADDR_CNT_AUTOMASKED: return "CNT_AUTOMASKED";
      default: ;
    endcase
    if (addr >= ADDR_CNT_TRANSITIONS && addr < ADDR_CNT_TRANSITIONS + 8 * MAX_CFEBS)
      return $sformatf(
          "CNT_TRANSITIONS[%0d][%0d]",
          (addr - ADDR_CNT_TRANSITIONS) / 8,
          (addr - ADDR_CNT_TRANSITIONS) % 8
      );
    if (addr >= ADDR_CNT_TRIADS && addr < ADDR_CNT_TRIADS + MAX_CFEBS)
      return $sformatf("CNT_TRIADS[%0d]", addr - ADDR_CNT_TRIADS);
    if (addr >= ADDR_CNT_TOO_WIDE && addr < ADDR_CNT_TOO_WIDE + 8)
      return $sformatf("CNT_TOO_WIDE[%0d]", addr - ADDR_CNT_TOO_WIDE);
    if (addr >= ADDR_CNT_GLITCH && addr < ADDR_CNT_GLITCH + 8)
      return $sformatf("CNT_GLITCH[%0d]", addr - ADDR_CNT_GLITCH);
    if (addr >= ADDR_AUTOMASK && addr < ADDR_AUTOMASK + 16)
      return $sformatf("AUTOMASK[%0d]", addr - ADDR_AUTOMASK);
    if (addr >= ADDR_HOT_MASK && addr < ADDR_HOT_MASK + 16)
      return $sformatf("HOT_MASK[%0d]", addr - ADDR_HOT_MASK);
    if (addr >= ADDR_PATTERN && addr < ADDR_PATTERN + 8 * NUM_PATTERNS)
      return $sformatf(
          "PATTERN[%0d][%0d]", (addr - ADDR_PATTERN) / 8, (addr - ADDR_PATTERN) % 8
      );
    if (addr >= ADDR_CFEB_CTRL && addr < ADDR_CFEB_CTRL + MAX_CFEBS)
      return $sformatf("CFEB_CTRL[%0d]", addr - ADDR_CFEB_CTRL);
    return $sformatf("0x%04x", addr);
  endfunction

endclass
