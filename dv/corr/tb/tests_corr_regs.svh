// register map of the specification
localparam int REG_ID = 'h0000;
localparam int REG_SCRATCH = 'h0001;
localparam int REG_STATUS = 'h0002;
localparam int REG_COMMAND = 'h0003;
localparam int REG_ALCT_CTRL = 'h0010;
localparam int REG_CLCT_CTRL = 'h0011;
localparam int REG_MATCH_CTRL = 'h0020;
localparam int REG_FAST_CTRL = 'h0030;
localparam int REG_ORBIT = 'h0031;
localparam int REG_CNT_ALCT_IN = 'h0300;
localparam int REG_CNT_CLCT_IN = 'h0301;
localparam int REG_CNT_LCT_MATCHED = 'h0302;
localparam int REG_CNT_LCT_ALCT_ONLY = 'h0303;
localparam int REG_CNT_LCT_CLCT_ONLY = 'h0304;
localparam int REG_CNT_ALCT_UNMATCHED = 'h0305;
localparam int REG_CNT_CLCT_UNMATCHED = 'h0306;
localparam int REG_CNT_LCT_LOST = 'h0307;
localparam int REG_CNT_FLUSHED = 'h0308;
localparam int REG_CNT_BX0_ERROR = 'h0309;
localparam int REG_CNT_UPSET = 'h030A;
localparam int REG_CNT_GLITCH = 'h0310;
localparam int REG_CNT_TOO_WIDE = 'h0318;
localparam int REG_CNT_CAPTURE_ERROR = 'h0320;
localparam int REG_CNT_FORMAT_ERROR = 'h0322;
localparam int REG_CNT_BXN_ERROR = 'h0324;
localparam int REG_CNT_TRANSITIONS = 'h0340;

localparam bit [31:0] SPEC_ID = {8'h43, 8'h52, 8'h00, 8'h01};
localparam bit [31:0] SPEC_IDCODE = {4'h1, 16'hC022, 11'h000, 1'b1};
localparam bit [31:0] SPEC_INPUT_CTRL_RESET = 32'h0000_0100;
localparam bit [31:0] SPEC_MATCH_CTRL_RESET = 32'h0000_0001;

localparam int STATUS_BIT_BX0_ERROR = 0;
localparam int STATUS_BIT_UPSET = 1;
localparam int STATUS_BIT_SYNC_ERROR = 2;
localparam int STATUS_BIT_FORMAT_ERROR = 3;
localparam int COMMAND_BIT_CLEAR_UPSET = 0;
localparam int COMMAND_BIT_CLEAR_SYNC_ERROR = 1;
localparam int COMMAND_BIT_CLEAR_FORMAT_ERROR = 2;

typedef enum int {
  MAP_NONE,
  MAP_RO,
  MAP_RW,
  MAP_WO,
  MAP_COUNTER
} map_access_e;

typedef struct {
  string name;
  map_access_e access;
  bit [31:0] reset;
  bit [31:0] mask;
} map_entry_t;

function automatic map_entry_t map_entry(int addr);
  map_entry_t r = '{name: "", access : MAP_NONE, reset: '0, mask: '0};
  string counters[11] = '{
      "CNT_ALCT_IN",
      "CNT_CLCT_IN",
      "CNT_LCT_MATCHED",
      "CNT_LCT_ALCT_ONLY",
      "CNT_LCT_CLCT_ONLY",
      "CNT_ALCT_UNMATCHED",
      "CNT_CLCT_UNMATCHED",
      "CNT_LCT_LOST",
      "CNT_FLUSHED",
      "CNT_BX0_ERROR",
      "CNT_UPSET"
  };
  case (addr)
    REG_ID: return '{"ID", MAP_RO, SPEC_ID, '0};
    REG_SCRATCH: return '{"SCRATCH", MAP_RW, '0, '1};
    REG_STATUS: return '{"STATUS", MAP_RO, '0, '0};
    REG_COMMAND: return '{"COMMAND", MAP_WO, '0, '0};
    REG_ALCT_CTRL: return '{"ALCT_CTRL", MAP_RW, SPEC_INPUT_CTRL_RESET, 32'h003F_03F7};
    REG_CLCT_CTRL: return '{"CLCT_CTRL", MAP_RW, SPEC_INPUT_CTRL_RESET, 32'h003F_03F7};
    REG_MATCH_CTRL: return '{"MATCH_CTRL", MAP_RW, SPEC_MATCH_CTRL_RESET, 32'h0000_0037};
    REG_FAST_CTRL: return '{"FAST_CTRL", MAP_RW, 32'h0000_0062, 32'h0000_01FF};
    REG_ORBIT: return '{"ORBIT", MAP_RW, 32'd3564, 32'h0FFF_0FFF};
    default: ;
  endcase
  if (addr >= REG_CNT_ALCT_IN && addr <= REG_CNT_UPSET)
    return '{counters[addr-REG_CNT_ALCT_IN], MAP_COUNTER, '0, '0};
  // strobe 0 is BX0, 1 BC reset, 3 resync
  if (addr >= REG_CNT_GLITCH && addr < REG_CNT_GLITCH + 8 &&
      (addr - REG_CNT_GLITCH == 0 || addr - REG_CNT_GLITCH == 1 || addr - REG_CNT_GLITCH == 3))
    return '{$sformatf("CNT_GLITCH[%0d]", addr - REG_CNT_GLITCH), MAP_COUNTER, '0, '0};
  if (addr >= REG_CNT_TOO_WIDE && addr < REG_CNT_TOO_WIDE + 8 &&
      (addr - REG_CNT_TOO_WIDE == 0 || addr - REG_CNT_TOO_WIDE == 1 ||
       addr - REG_CNT_TOO_WIDE == 3))
    return '{$sformatf("CNT_TOO_WIDE[%0d]", addr - REG_CNT_TOO_WIDE), MAP_COUNTER, '0, '0};
  if (addr >= REG_CNT_CAPTURE_ERROR && addr < REG_CNT_CAPTURE_ERROR + 2)
    return
    '{$sformatf("CNT_CAPTURE_ERROR[%0d]", addr - REG_CNT_CAPTURE_ERROR), MAP_COUNTER, '0, '0};
  if (addr >= REG_CNT_FORMAT_ERROR && addr < REG_CNT_FORMAT_ERROR + 2)
    return '{$sformatf("CNT_FORMAT_ERROR[%0d]", addr - REG_CNT_FORMAT_ERROR), MAP_COUNTER, '0, '0};
  if (addr >= REG_CNT_BXN_ERROR && addr < REG_CNT_BXN_ERROR + 2)
    return '{$sformatf("CNT_BXN_ERROR[%0d]", addr - REG_CNT_BXN_ERROR), MAP_COUNTER, '0, '0};
  if (addr >= REG_CNT_TRANSITIONS && addr < REG_CNT_TRANSITIONS + 16)
    return
    '{
        $sformatf(
            "CNT_TRANSITIONS[%0d][%0d]",
            (
            addr - REG_CNT_TRANSITIONS
            ) / 8,
            (
            addr - REG_CNT_TRANSITIONS
            ) % 8
        ),
        MAP_COUNTER,
        '0,
        '0
    };
  return r;
endfunction

function automatic string map_name(int addr);
  map_entry_t r = map_entry(addr);
  return (r.access == MAP_NONE) ? $sformatf("0x%04x", addr) : r.name;
endfunction

// every defined address, the addresses next to them and the top of the map
function automatic void map_addresses(output int addrs[$]);
  addrs.delete();
  for (int addr = 0; addr < 'h0400; addr++)
  if (map_entry(
          addr
      ).access != MAP_NONE || map_entry(
          addr - 1
      ).access != MAP_NONE || map_entry(
          addr + 1
      ).access != MAP_NONE)
    addrs.push_back(addr);
  addrs.push_back('h7FFF);
  addrs.push_back('hFFFF);
endfunction

typedef struct {
  string register;
  string field;
  int shift;
  int width;
} header_field_t;

// the names a header may give one field: the register's own prefix, the shared one of both inputs,
// and for orbit_length the field without the register's name in front of it
function automatic void header_stems(header_field_t f, output string stems[$]);
  stems.delete();
  stems.push_back({f.register, "_", f.field, "_"});
  if (f.register == "ALCT_CTRL" || f.register == "CLCT_CTRL") begin
    stems.push_back({"INPUT_CTRL_", f.field, "_"});
    stems.push_back({"CTRL_", f.field, "_"});
  end
  if (f.field.len() > f.register.len() + 1 && f.field.substr(
          0, f.register.len()
      ) == {f.register, "_"})
    stems.push_back({f.field, "_"});
endfunction

function automatic bit name_ends_with(string name, string tail);
  return name.len() >= tail.len() && name.substr(name.len() - tail.len(), name.len() - 1) == tail;
endfunction

// the software header against the register map typed from the specification
task automatic test_corr_header();
  header_field_t fields[$];
  longint header_value[string];
  bit used[string];
  string path = "sw/lia_corr_regs.h";
  string line;
  int file;
  int registers[string];
  int checked = 0;

  registers["ID"] = REG_ID;
  registers["SCRATCH"] = REG_SCRATCH;
  registers["STATUS"] = REG_STATUS;
  registers["COMMAND"] = REG_COMMAND;
  registers["ALCT_CTRL"] = REG_ALCT_CTRL;
  registers["CLCT_CTRL"] = REG_CLCT_CTRL;
  registers["MATCH_CTRL"] = REG_MATCH_CTRL;
  registers["FAST_CTRL"] = REG_FAST_CTRL;
  registers["ORBIT"] = REG_ORBIT;
  registers["CNT_ALCT_IN"] = REG_CNT_ALCT_IN;
  registers["CNT_CLCT_IN"] = REG_CNT_CLCT_IN;
  registers["CNT_LCT_MATCHED"] = REG_CNT_LCT_MATCHED;
  registers["CNT_LCT_ALCT_ONLY"] = REG_CNT_LCT_ALCT_ONLY;
  registers["CNT_LCT_CLCT_ONLY"] = REG_CNT_LCT_CLCT_ONLY;
  registers["CNT_ALCT_UNMATCHED"] = REG_CNT_ALCT_UNMATCHED;
  registers["CNT_CLCT_UNMATCHED"] = REG_CNT_CLCT_UNMATCHED;
  registers["CNT_LCT_LOST"] = REG_CNT_LCT_LOST;
  registers["CNT_FLUSHED"] = REG_CNT_FLUSHED;
  registers["CNT_BX0_ERROR"] = REG_CNT_BX0_ERROR;
  registers["CNT_UPSET"] = REG_CNT_UPSET;
  registers["CNT_GLITCH"] = REG_CNT_GLITCH;
  registers["CNT_TOO_WIDE"] = REG_CNT_TOO_WIDE;
  registers["CNT_CAPTURE_ERROR"] = REG_CNT_CAPTURE_ERROR;
  registers["CNT_FORMAT_ERROR"] = REG_CNT_FORMAT_ERROR;
  registers["CNT_BXN_ERROR"] = REG_CNT_BXN_ERROR;
  registers["CNT_TRANSITIONS"] = REG_CNT_TRANSITIONS;

  fields.push_back('{"STATUS", "BX0_ERROR", 0, 1});
  fields.push_back('{"STATUS", "UPSET", 1, 1});
  fields.push_back('{"STATUS", "SYNC_ERROR", 2, 1});
  fields.push_back('{"STATUS", "FORMAT_ERROR", 3, 1});
  fields.push_back('{"COMMAND", "CLEAR_UPSET", 0, 1});
  fields.push_back('{"COMMAND", "CLEAR_SYNC_ERROR", 1, 1});
  fields.push_back('{"COMMAND", "CLEAR_FORMAT_ERROR", 2, 1});
  foreach (registers[register])
    if (register == "ALCT_CTRL" || register == "CLCT_CTRL") begin
      fields.push_back('{register, "SAMPLE_PHASE", 0, 3});
      fields.push_back('{register, "BX_DELAY", 4, 4});
      fields.push_back('{register, "ENABLE", 8, 1});
      fields.push_back('{register, "BXN_CHECK", 9, 1});
      fields.push_back('{register, "BXN_DIFF", 16, 6});
    end
  fields.push_back('{"MATCH_CTRL", "HALF_WIDTH", 0, 3});
  fields.push_back('{"MATCH_CTRL", "ALCT_ONLY", 4, 1});
  fields.push_back('{"MATCH_CTRL", "CLCT_ONLY", 5, 1});
  fields.push_back('{"FAST_CTRL", "STROBE_MIN_WIDTH", 0, 4});
  fields.push_back('{"FAST_CTRL", "STROBE_MAX_WIDTH", 4, 4});
  fields.push_back('{"FAST_CTRL", "AUTO_RESYNC", 8, 1});
  fields.push_back('{"ORBIT", "ORBIT_LENGTH", 0, 12});
  fields.push_back('{"ORBIT", "BXN_OFFSET", 16, 12});

  void'($value$plusargs("REGS_H=%s", path));
  file = $fopen(path, "r");
  if (file == 0) begin
    check(0, $sformatf("cannot open %s", path));
    finish_test();
    return;
  end
  while ($fgets(
      line, file
  ) > 0) begin
    string name;
    string value;
    if ($sscanf(line, "#define %s %s", name, value) < 2) continue;
    if (value.len() > 1 && (value[value.len()-1] == "u" || value[value.len()-1] == "U"))
      value = value.substr(0, value.len() - 2);
    if (value.len() > 2 && (value.substr(0, 1) == "0x" || value.substr(0, 1) == "0X")) begin
      bit [31:0] hex = value.substr(2, value.len() - 1).atohex();
      header_value[name] = {32'h0, hex};
    end else if (value.len() > 0 && value[0] >= "0" && value[0] <= "9")
      header_value[name] = longint'(value.atoi());
  end
  $fclose(file);
  check(header_value.size() > 40, $sformatf(
        "only %0d numeric defines in %s", header_value.size(), path));

  // register addresses under names ending in REG_<register>
  foreach (registers[register]) begin
    bit found = 0;
    foreach (header_value[name])
    if (name_ends_with(name, {"REG_", register})) begin
      found = 1;
      used[name] = 1;
      checked++;
      check(header_value[name] == longint'(registers[register]), $sformatf(
            "%s is %0h in the header, %0h in the specification",
            name,
            header_value[name],
            registers[register]
            ));
    end
    check(found, $sformatf("no address of %s in the header", register));
  end

  // IDCODE, not the instruction code of that name
  begin
    bit found = 0;
    foreach (header_value[name])
    if (name_ends_with(name, "IDCODE") && !name_ends_with(name, "IR_IDCODE")) begin
      found = 1;
      used[name] = 1;
      checked++;
      check(header_value[name] == longint'(SPEC_IDCODE), $sformatf(
            "%s is %0h, the specification has %0h", name, header_value[name], SPEC_IDCODE));
    end
    check(found, "no IDCODE in the header");
  end

  // indices of the arrays, where the header names them
  begin
    string index_names[6] = '{
        "STROBE_BX0",
        "STROBE_BC_RESET",
        "STROBE_RESYNC",
        "INPUT_ALCT",
        "INPUT_CLCT",
        "TRANSITIONS_STRIDE"
    };
    int index_values[6] = '{0, 1, 3, 0, 1, 8};
    foreach (index_names[i])
    foreach (header_value[name])
    if (name_ends_with(name, {"_", index_names[i]})) begin
      used[name] = 1;
      checked++;
      check(header_value[name] == longint'(index_values[i]), $sformatf(
            "%s is %0d, the specification has %0d", name, header_value[name], index_values[i]));
    end
  end

  // field shifts, masks and widths
  foreach (fields[i]) begin
    string stems[$];
    bit [31:0] mask = 32'(((33'h1 << fields[i].width) - 1) << fields[i].shift);
    bit have_shift = 0;
    bit have_mask = 0;
    header_stems(fields[i], stems);
    foreach (header_value[name]) begin
      string kind = "";
      if (name_ends_with(name, "_SHIFT")) kind = "SHIFT";
      else if (name_ends_with(name, "_MASK")) kind = "MASK";
      else if (name_ends_with(name, "_BITS")) kind = "BITS";
      else if (name_ends_with(
              name, "_WIDTH"
          ) && !name_ends_with(
              name, "MIN_WIDTH"
          ) && !name_ends_with(
              name, "MAX_WIDTH"
          ) && !name_ends_with(
              name, "HALF_WIDTH"
          ))
        kind = "WIDTH";
      if (kind == "") continue;
      foreach (stems[s]) begin
        string full = {stems[s], kind};
        if (!name_ends_with(name, full)) continue;
        if (name.len() > full.len() && name[name.len()-full.len()-1] != "_") continue;
        used[name] = 1;
        checked++;
        case (kind)
          "SHIFT": begin
            have_shift = 1;
            check(header_value[name] == longint'(fields[i].shift), $sformatf(
                  "%s is %0d, the specification has %0d", name, header_value[name], fields[i].shift
                  ));
          end
          "MASK": begin
            have_mask = 1;
            check(header_value[name] == longint'(mask), $sformatf(
                  "%s is %0h, the specification has %0h", name, header_value[name], mask));
          end
          default:
          check(header_value[name] == longint'(fields[i].width), $sformatf(
                "%s is %0d, the specification has %0d", name, header_value[name], fields[i].width));
        endcase
      end
    end
    check(have_shift && have_mask, $sformatf(
          "field %s.%s has no shift or mask in the header", fields[i].register, fields[i].field));
  end

  // every shift or mask of a register with fields names a field of the map
  foreach (header_value[name]) begin
    bit field_register = 0;
    foreach (fields[i])
    for (int at = 0; at + fields[i].register.len() + 2 <= name.len(); at++)
    if (name.substr(at, at + fields[i].register.len() + 1) == {"_", fields[i].register, "_"})
      field_register = 1;
    if (field_register && !used.exists(
            name
        ) && (name_ends_with(
            name, "_SHIFT"
        ) || name_ends_with(
            name, "_MASK"
        )))
      check(0, $sformatf("%s names no field of the register map", name));
  end
  $display("FIGURE corr_header_defines %0d", checked);
  finish_test();
endtask

// a flop of the design loaded with a value between two edges
localparam int PRESET_TRANSITIONS = 0;

`LIA_TB_DEPOSIT_AGENT(PRESET_TRANSITIONS,
                      dut.u_cfg.u_counters.g_input[0].g_phase[4].u_transitions.count_r)

`define LIA_CORR_TB_PRESET(target, value) \
    begin \
      @(negedge clk); \
      `LIA_TB_FORCE_REQUEST(target, 0, FORCE_DEPOSIT, value) \
      #1; \
    end

// IDCODE after a TAP reset, BYPASS under unused instructions, ID
task automatic test_corr_idcode_bypass();
  bit [31:0] idcode;
  bit [31:0] out;
  bit [3:0] captured;
  bit [3:0] codes[5] = '{4'hF, 4'h0, 4'h7, 4'hA, 4'hE};
  u_jtag.read_idcode(idcode);
  check(idcode === SPEC_IDCODE, $sformatf("IDCODE %08x, specified %08x", idcode, SPEC_IDCODE));
  u_jtag.reset_trst();
  u_jtag.tms_sequence('{0});
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === SPEC_IDCODE, $sformatf("IDCODE after i_trst_n %08x", idcode));
  foreach (codes[i]) begin
    bit [31:0] pattern = $urandom();
    u_jtag.scan_ir(codes[i], captured);
    check(captured === 4'b0101, $sformatf("Capture-IR gave %b", captured));
    u_jtag.scan_dr(17, pattern, out);
    check(out[16:0] === {pattern[15:0], 1'b0}, $sformatf(
          "BYPASS under %h: shifted %05x, out %05x", codes[i], pattern[16:0], out[16:0]));
  end
  u_jtag.scan_ir(TAP_IR_IDCODE, captured);
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === SPEC_IDCODE, $sformatf("IDCODE instruction %08x", idcode));
  read_reg(REG_ID, out);
  check(out === SPEC_ID, $sformatf("ID %08x, specified %08x", out, SPEC_ID));
  u_jtag.walk_all_arcs();
  u_jtag.tms_sequence('{0});
  u_jtag.scan_dr(32, '0, idcode);
  check(idcode === SPEC_IDCODE, $sformatf("IDCODE after the arc walk %08x", idcode));
  finish_test();
endtask

function automatic void map_runs(int addrs[$], output int firsts[$], output int lengths[$]);
  firsts.delete();
  lengths.delete();
  foreach (addrs[i]) begin
    if (i > 0 && addrs[i] == addrs[i-1] + 1) lengths[lengths.size()-1]++;
    else begin
      firsts.push_back(addrs[i]);
      lengths.push_back(1);
    end
  end
endfunction

task automatic map_read(int firsts[$], int lengths[$], output bit [31:0] values[int]);
  bit [31:0] data[$];
  values.delete();
  foreach (firsts[r]) begin
    u_jtag.reg_read_block(firsts[r], lengths[r], data);
    foreach (data[i]) values[firsts[r]+i] = data[i];
  end
endtask

// reset values, all ones and random values through every address, single accesses, unused
// addresses and read-only registers, against the specification and the model
task automatic test_corr_registers();
  int addrs[$];
  int firsts[$];
  int lengths[$];
  bit [31:0] values[int];
  bit [31:0] written[int];
  bit [31:0] data[$];
  map_addresses(addrs);
  map_runs(addrs, firsts, lengths);
  map_read(firsts, lengths, values);
  foreach (values[addr]) begin
    check(values[addr] === map_entry(addr).reset, $sformatf(
          "%s reset value %08x, specified %08x", map_name(addr), values[addr], map_entry(addr).reset
          ));
    check(values[addr] === sb.read(addr), $sformatf(
          "%s reset value %08x, model %08x", map_name(addr), values[addr], sb.read(addr)));
  end

  for (int pass = 0; pass < 2; pass++) begin
    foreach (firsts[r]) begin
      data.delete();
      for (int i = 0; i < lengths[r]; i++) begin
        written[firsts[r]+i] = (pass == 0) ? '1 : $urandom();
        data.push_back(written[firsts[r]+i]);
      end
      u_jtag.reg_write_block(firsts[r], data);
    end
    wait_bx(2);
    map_read(firsts, lengths, values);
    foreach (values[addr]) begin
      map_entry_t e = map_entry(addr);
      bit [31:0] expected = (e.access == MAP_RW) ? (written[addr] & e.mask) : e.reset;
      check(values[addr] === expected, $sformatf(
            "%s read %08x after writing %08x, expected %08x",
            map_name(
                addr
            ),
            values[addr],
            written[addr],
            expected
            ));
      check(values[addr] === sb.read(addr), $sformatf(
            "%s read %08x, model %08x", map_name(addr), values[addr], sb.read(addr)));
    end
  end

  // single WRITE and READ of every RW register
  foreach (addrs[i])
    if (map_entry(addrs[i]).access == MAP_RW) begin
      bit [31:0] value = $urandom();
      bit [31:0] seen;
      u_jtag.reg_write(addrs[i], value);
      wait_bx(2);
      read_reg(addrs[i], seen);
      check(seen === (value & map_entry(addrs[i]).mask), $sformatf(
            "%s read %08x after a single write of %08x", map_name(addrs[i]), seen, value));
      check(seen === sb.read(addrs[i]), $sformatf(
            "%s read %08x, model %08x", map_name(addrs[i]), seen, sb.read(addrs[i])));
    end
  finish_test();
endtask

// counters with events, a clear of each by a write of any value, and saturation
task automatic test_corr_counters();
  bit [31:0] data[$];
  bit [31:0] value;
  longint b;
  source.sender_phase[INPUT_ALCT] = 4;
  source.sender_phase[INPUT_CLCT] = 4;

  // events for most counters: tracks, lone segments, malformed ones, strobes of every kind
  b = current_bx() + 6;
  for (int i = 0; i < 40; i++) begin
    source.set_alct(b + 3 * i, 0, source.random_alct(0));
    if (i % 3 != 0) source.set_clct(b + 3 * i, 0, source.random_clct(0));
    if (i % 7 == 0) source.set_clct(b + 3 * i, 1, source.malformed_clct(0));
  end
  source.set_alct(b + 130, 0, source.malformed_alct(0));
  source.set_clct(b + 125, 0, source.random_clct(0));
  for (int i = 0; i < 3; i++) begin
    int strobe = (i == 0) ? STROBE_BX0 : (i == 1) ? STROBE_BC_RESET : STROBE_RESYNC;
    strobes.pulse(strobe, 8 * int'(b + 10 + 20 * i) + 2, 1);
    strobes.pulse(strobe, 8 * int'(b + 20 + 20 * i) + 3, 9);
  end
  wait_until_bx(b + 150);
  expect_counters();
  u_jtag.reg_read_block(REG_CNT_ALCT_IN, 11, data);
  foreach (data[i])
    if (REG_CNT_ALCT_IN + i != REG_CNT_LCT_LOST && REG_CNT_ALCT_IN + i != REG_CNT_FLUSHED &&
        REG_CNT_ALCT_IN + i != REG_CNT_UPSET && REG_CNT_ALCT_IN + i != REG_CNT_LCT_ALCT_ONLY &&
        REG_CNT_ALCT_IN + i != REG_CNT_LCT_CLCT_ONLY)
      check(data[i] != 0, $sformatf("%s still zero", map_name(REG_CNT_ALCT_IN + i)));

  // a write of any value clears, counter by counter and in blocks
  begin
    int addrs[$];
    map_addresses(addrs);
    foreach (addrs[i])
    if (map_entry(addrs[i]).access == MAP_COUNTER && i % 2 == 0)
      u_jtag.reg_write(addrs[i], $urandom());
    wait_bx(2);
    foreach (addrs[i])
    if (map_entry(addrs[i]).access == MAP_COUNTER && i % 2 == 0) begin
      read_reg(addrs[i], value);
      check(value === 32'h0, $sformatf("%s %0d after its clear", map_name(addrs[i]), value));
    end
    data = '{32'hFFFF_FFFF, 32'h1234_5678, 32'h0, 32'h8000_0000, 32'h1, 32'h5555_AAAA};
    u_jtag.reg_write_block(REG_CNT_CAPTURE_ERROR, data);
    wait_bx(2);
    u_jtag.reg_read_block(REG_CNT_CAPTURE_ERROR, 6, data);
    foreach (data[i])
    check(data[i] === 32'h0, $sformatf(
          "%s %0d after its clear", map_name(REG_CNT_CAPTURE_ERROR + i), data[i]));
  end
  expect_counters();

  // a transition counter held at the top by saturation, then cleared
  `LIA_CORR_TB_PRESET(PRESET_TRANSITIONS, 32'hFFFF_FFFD)
  b = current_bx() + 4;
  for (int i = 0; i < 6; i++) source.set_alct(b + 2 * i, 0, source.random_alct(0));
  wait_until_bx(b + 20);
  read_reg(REG_CNT_TRANSITIONS + 4, value);
  check(value === 32'hFFFF_FFFF, $sformatf(
        "CNT_TRANSITIONS[0][4] %08x after 12 transitions from FFFFFFFD", value));
  u_jtag.reg_write(REG_CNT_TRANSITIONS + 4, '0);
  wait_bx(2);
  read_reg(REG_CNT_TRANSITIONS + 4, value);
  check(value === 32'h0, $sformatf("CNT_TRANSITIONS[0][4] %08x after its clear", value));
  expect_counters();
  finish_test();
endtask

// counter writes in effect from BX c keep what is dated to BX c and later: LCTs sent in BX c - 1,
// c and c + 1, transitions at pin samples on either side of 8 c, corrections in cycles 8 c - 1 and 8 c
task automatic test_corr_counter_clear();
  bit [31:0] value;
  longint c;
  int at;
  source.sender_phase[INPUT_ALCT] = 4;
  source.sender_phase[INPUT_CLCT] = 4;
  calibrate_writes();

  // LCTs
  c = current_bx() + 220;
  for (longint t = c - 6; t <= c - 4; t++) begin
    source.set_alct(t - 1, 0, source.random_alct(0));
    source.set_clct(t - 1, 0, source.random_clct(0));
  end
  write_at(REG_CNT_LCT_MATCHED, 32'hFFFF_FFFF, c);
  wait_bx(4);
  check(sb.seen_at(c - 1) != '0 && sb.seen_at(c) != '0 && sb.seen_at(c + 1) != '0,
        "the three LCTs around the clear were not sent in BX c - 1, c and c + 1");
  read_reg(REG_CNT_LCT_MATCHED, value);
  check(value === 32'd2, $sformatf(
        "CNT_LCT_MATCHED %0d after its clear in BX c with LCTs sent in BX c - 1, c and c + 1", value
        ));

  // ALCT words changing at phase 7, in samples 8 c - 9, 8 c - 1, 8 c + 7 and 8 c + 15
  source.sender_phase[INPUT_ALCT] = 7;
  c = current_bx() + 220;
  for (longint b = c - 2; b <= c; b++)
    source.set_alct(b, 0, source.random_alct(int'(b), int'(b % 100)));
  write_at(REG_CNT_TRANSITIONS + 7, 32'h1, c);
  wait_bx(4);
  read_reg(REG_CNT_TRANSITIONS + 7, value);
  check(value === 32'd2, $sformatf(
        "CNT_TRANSITIONS[0][7] %0d after its clear in BX c, transitions at 8c - 9, 8c - 1, 8c + 7, 8c + 15",
        value
        ));

  // CLCT words changing at phase 0, in samples 8 c - 8, 8 c, 8 c + 8 and 8 c + 16
  source.sender_phase[INPUT_CLCT] = 0;
  c = current_bx() + 220;
  for (longint b = c - 1; b <= c + 1; b++)
    source.set_clct(b, 0, source.random_clct(int'(b), int'(b % 200)));
  write_at(REG_CNT_TRANSITIONS + 8, 32'h1, c);
  wait_bx(4);
  read_reg(REG_CNT_TRANSITIONS + 8, value);
  check(value === 32'd3, $sformatf(
        "CNT_TRANSITIONS[1][0] %0d after its clear in BX c, transitions at 8c - 8, 8c, 8c + 8, 8c + 16",
        value
        ));

  // corrections in cycle 8 c - 1, then in cycle 8 c
  for (int round = 0; round < 2; round++) begin
    c = current_bx() + 220;
    fork
      write_at(REG_CNT_UPSET, 32'h1, c);
      begin
        while (cycle < 8 * c - 2 + round) @(negedge clk);
        upsets_flip(UPSET_SCRATCH, round, 3 + round, at);
        sb.upsets(1);
      end
    join
    check(at == 8 * c - 1 + round, $sformatf(
          "upset in cycle %0d, aimed at %0d", at, 8 * c - 1 + round));
    wait_bx(2);
    read_reg(REG_CNT_UPSET, value);
    check(value === 32'(round), $sformatf(
          "CNT_UPSET %0d after a correction in cycle %0d and a clear in effect from cycle %0d",
          value,
          at,
          8 * c
          ));
  end
  expect_counters();
  finish_test(1);
endtask

task automatic corr_regs_test(string name, output bit handled);
  handled = 1;
  case (name)
    "corr_idcode_bypass":
    fork
      test_corr_idcode_bypass();
    join
    "corr_registers":
    fork
      test_corr_registers();
    join
    "corr_header":
    fork
      test_corr_header();
    join
    "corr_counters":
    fork
      test_corr_counters();
    join
    "corr_counter_clear":
    fork
      test_corr_counter_clear();
    join
    default: handled = 0;
  endcase
endtask
