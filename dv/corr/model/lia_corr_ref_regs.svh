// every register value that a BX can see, kept per BX
typedef struct packed {
  corr_cfg_t cfg;
  bit [31:0] scratch;
} lia_corr_ref_settings_t;

class lia_corr_ref_regs;

  // register addresses
  localparam int ADDR_ID = 'h0000;
  localparam int ADDR_SCRATCH = 'h0001;
  localparam int ADDR_STATUS = 'h0002;
  localparam int ADDR_COMMAND = 'h0003;
  localparam int ADDR_ALCT_CTRL = 'h0010;
  localparam int ADDR_CLCT_CTRL = 'h0011;
  localparam int ADDR_MATCH_CTRL = 'h0020;
  localparam int ADDR_FAST_CTRL = 'h0030;
  localparam int ADDR_ORBIT = 'h0031;
  localparam int ADDR_CNT_ALCT_IN = 'h0300;
  localparam int ADDR_CNT_CLCT_IN = 'h0301;
  localparam int ADDR_CNT_LCT_MATCHED = 'h0302;
  localparam int ADDR_CNT_LCT_ALCT_ONLY = 'h0303;
  localparam int ADDR_CNT_LCT_CLCT_ONLY = 'h0304;
  localparam int ADDR_CNT_ALCT_UNMATCHED = 'h0305;
  localparam int ADDR_CNT_CLCT_UNMATCHED = 'h0306;
  localparam int ADDR_CNT_LCT_LOST = 'h0307;
  localparam int ADDR_CNT_FLUSHED = 'h0308;
  localparam int ADDR_CNT_BX0_ERROR = 'h0309;
  localparam int ADDR_CNT_UPSET = 'h030A;
  localparam int ADDR_CNT_GLITCH = 'h0310;
  localparam int ADDR_CNT_TOO_WIDE = 'h0318;
  localparam int ADDR_CNT_CAPTURE_ERROR = 'h0320;
  localparam int ADDR_CNT_FORMAT_ERROR = 'h0322;
  localparam int ADDR_CNT_BXN_ERROR = 'h0324;
  localparam int ADDR_CNT_TRANSITIONS = 'h0340;

  localparam bit [31:0] ID_VALUE = {8'h43, 8'h52, 8'h00, 8'h01};
  localparam bit [31:0] IDCODE = {4'h1, 16'hC022, 11'h000, 1'b1};

  // STATUS and COMMAND bits
  localparam int STATUS_BX0_ERROR = 0;
  localparam int STATUS_UPSET = 1;
  localparam int STATUS_SYNC_ERROR = 2;
  localparam int STATUS_FORMAT_ERROR = 3;
  localparam int COMMAND_CLEAR_UPSET = 0;
  localparam int COMMAND_CLEAR_SYNC_ERROR = 1;
  localparam int COMMAND_CLEAR_FORMAT_ERROR = 2;

  // register classes
  localparam int KIND_NONE = 0;
  localparam int KIND_RW = 1;
  localparam int KIND_RO = 2;
  localparam int KIND_COMMAND = 3;
  localparam int KIND_COUNTER = 4;

  function lia_corr_ref_settings_t reset_values();
    lia_corr_ref_settings_t s = '0;
    s.cfg = CORR_CFG_DEFAULT;
    s.scratch = '0;
    return s;
  endfunction

  static function int kind(int addr);
    case (addr)
      ADDR_ID, ADDR_STATUS: return KIND_RO;
      ADDR_COMMAND: return KIND_COMMAND;
      ADDR_SCRATCH, ADDR_ALCT_CTRL, ADDR_CLCT_CTRL, ADDR_MATCH_CTRL, ADDR_FAST_CTRL, ADDR_ORBIT:
      return KIND_RW;
      default: ;
    endcase
    if (is_counter(addr)) return KIND_COUNTER;
    return KIND_NONE;
  endfunction

  // strobes 2 and 4 have no counters and read as zero
  static function bit is_counter(int addr);
    if (addr >= ADDR_CNT_ALCT_IN && addr <= ADDR_CNT_UPSET) return 1;
    if (addr >= ADDR_CNT_GLITCH && addr < ADDR_CNT_GLITCH + NUM_STROBES) return 1;
    if (addr >= ADDR_CNT_TOO_WIDE && addr < ADDR_CNT_TOO_WIDE + NUM_STROBES) return 1;
    if (addr >= ADDR_CNT_CAPTURE_ERROR && addr < ADDR_CNT_BXN_ERROR + NUM_INPUTS) return 1;
    if (addr >= ADDR_CNT_TRANSITIONS && addr < ADDR_CNT_TRANSITIONS + PHASES * NUM_INPUTS) return 1;
    return 0;
  endfunction

  // every address with a register, for register walks
  static function void addresses(output int list[$]);
    list.delete();
    for (int a = 0; a < 'h400; a++) if (kind(a) != KIND_NONE) list.push_back(a);
  endfunction

  // writable bits of an RW register
  static function bit [31:0] rw_mask(int addr);
    case (addr)
      ADDR_SCRATCH: return 32'hFFFF_FFFF;
      ADDR_ALCT_CTRL, ADDR_CLCT_CTRL: return 32'h003F_03F7;
      ADDR_MATCH_CTRL: return 32'h0000_0037;
      ADDR_FAST_CTRL: return 32'h0000_01FF;
      ADDR_ORBIT: return 32'h0FFF_0FFF;
      default: return '0;
    endcase
  endfunction

  static function bit [31:0] input_value(input_cfg_t c);
    bit [31:0] value = '0;
    value[2:0] = c.sample_phase;
    value[7:4] = c.bx_delay;
    value[8] = c.enable;
    value[9] = c.bxn_check;
    value[21:16] = c.bxn_diff;
    return value;
  endfunction

  static function input_cfg_t input_cfg(bit [31:0] value);
    input_cfg_t c;
    c.sample_phase = value[2:0];
    c.bx_delay = value[7:4];
    c.enable = value[8];
    c.bxn_check = value[9];
    c.bxn_diff = value[21:16];
    return c;
  endfunction

  // value of an RW register or of ID
  static function bit [31:0] settings_value(int addr, lia_corr_ref_settings_t s);
    bit [31:0] value = '0;
    case (addr)
      ADDR_ID: value = ID_VALUE;
      ADDR_SCRATCH: value = s.scratch;
      ADDR_ALCT_CTRL: value = input_value(s.cfg.inputs[INPUT_ALCT]);
      ADDR_CLCT_CTRL: value = input_value(s.cfg.inputs[INPUT_CLCT]);
      ADDR_MATCH_CTRL: begin
        value[2:0] = s.cfg.match.half_width;
        value[4]   = s.cfg.match.alct_only;
        value[5]   = s.cfg.match.clct_only;
      end
      ADDR_FAST_CTRL: begin
        value[3:0] = s.cfg.fast.strobe_min_width;
        value[7:4] = s.cfg.fast.strobe_max_width;
        value[8]   = s.cfg.fast.auto_resync;
      end
      ADDR_ORBIT: begin
        value[11:0]  = s.cfg.fast.orbit_length;
        value[27:16] = s.cfg.fast.bxn_offset;
      end
      default: ;
    endcase
    return value;
  endfunction

  // an RW register written; other addresses leave the settings as they are
  static function void apply(int addr, bit [31:0] data, ref lia_corr_ref_settings_t s);
    if (kind(addr) != KIND_RW) return;
    data &= rw_mask(addr);
    case (addr)
      ADDR_SCRATCH: s.scratch = data;
      ADDR_ALCT_CTRL: s.cfg.inputs[INPUT_ALCT] = input_cfg(data);
      ADDR_CLCT_CTRL: s.cfg.inputs[INPUT_CLCT] = input_cfg(data);
      ADDR_MATCH_CTRL: begin
        s.cfg.match.half_width = data[2:0];
        s.cfg.match.alct_only  = data[4];
        s.cfg.match.clct_only  = data[5];
      end
      ADDR_FAST_CTRL: begin
        s.cfg.fast.strobe_min_width = data[3:0];
        s.cfg.fast.strobe_max_width = data[7:4];
        s.cfg.fast.auto_resync = data[8];
      end
      ADDR_ORBIT: begin
        s.cfg.fast.orbit_length = data[11:0];
        s.cfg.fast.bxn_offset   = data[27:16];
      end
      default: ;
    endcase
  endfunction

  static function string name(int addr);
    string inputs[2] = '{"ALCT", "CLCT"};
    case (addr)
      ADDR_ID: return "ID";
      ADDR_SCRATCH: return "SCRATCH";
      ADDR_STATUS: return "STATUS";
      ADDR_COMMAND: return "COMMAND";
      ADDR_ALCT_CTRL: return "ALCT_CTRL";
      ADDR_CLCT_CTRL: return "CLCT_CTRL";
      ADDR_MATCH_CTRL: return "MATCH_CTRL";
      ADDR_FAST_CTRL: return "FAST_CTRL";
      ADDR_ORBIT: return "ORBIT";
      ADDR_CNT_ALCT_IN: return "CNT_ALCT_IN";
      ADDR_CNT_CLCT_IN: return "CNT_CLCT_IN";
      ADDR_CNT_LCT_MATCHED: return "CNT_LCT_MATCHED";
      ADDR_CNT_LCT_ALCT_ONLY: return "CNT_LCT_ALCT_ONLY";
      ADDR_CNT_LCT_CLCT_ONLY: return "CNT_LCT_CLCT_ONLY";
      ADDR_CNT_ALCT_UNMATCHED: return "CNT_ALCT_UNMATCHED";
      ADDR_CNT_CLCT_UNMATCHED: return "CNT_CLCT_UNMATCHED";
      ADDR_CNT_LCT_LOST: return "CNT_LCT_LOST";
      ADDR_CNT_FLUSHED: return "CNT_FLUSHED";
      ADDR_CNT_BX0_ERROR: return "CNT_BX0_ERROR";
      ADDR_CNT_UPSET: return "CNT_UPSET";
      default: ;
    endcase
    if (addr >= ADDR_CNT_TRANSITIONS && addr < ADDR_CNT_TRANSITIONS + 16)
      return $sformatf(
          "CNT_TRANSITIONS[%s][%0d]",
          inputs[(addr-ADDR_CNT_TRANSITIONS)/8],
          (addr - ADDR_CNT_TRANSITIONS) % 8
      );
    if (addr >= ADDR_CNT_BXN_ERROR && addr < ADDR_CNT_BXN_ERROR + 2)
      return $sformatf("CNT_BXN_ERROR[%s]", inputs[addr-ADDR_CNT_BXN_ERROR]);
    if (addr >= ADDR_CNT_FORMAT_ERROR && addr < ADDR_CNT_FORMAT_ERROR + 2)
      return $sformatf("CNT_FORMAT_ERROR[%s]", inputs[addr-ADDR_CNT_FORMAT_ERROR]);
    if (addr >= ADDR_CNT_CAPTURE_ERROR && addr < ADDR_CNT_CAPTURE_ERROR + 2)
      return $sformatf("CNT_CAPTURE_ERROR[%s]", inputs[addr-ADDR_CNT_CAPTURE_ERROR]);
    if (addr >= ADDR_CNT_TOO_WIDE && addr < ADDR_CNT_TOO_WIDE + 8)
      return $sformatf("CNT_TOO_WIDE[%0d]", addr - ADDR_CNT_TOO_WIDE);
    if (addr >= ADDR_CNT_GLITCH && addr < ADDR_CNT_GLITCH + 8)
      return $sformatf("CNT_GLITCH[%0d]", addr - ADDR_CNT_GLITCH);
    return $sformatf("0x%04x", addr);
  endfunction

endclass
