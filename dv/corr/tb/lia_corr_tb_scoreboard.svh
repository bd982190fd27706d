class lia_corr_tb_scoreboard;

  localparam int PRINT_LIMIT = 20;
  localparam longint KEEP_BX = 256;

  lia_corr_ref_pkg::lia_corr_ref model;

  longint model_cycle = -1;
  bit [63:0] last_lct = '0;

  // o_lct words seen, by BX
  bit [63:0] seen[longint];

  // tallies
  int errors = 0;
  longint compared_bx = 0;
  longint nonzero_bx = 0;
  longint lcts_seen = 0;
  longint lcts_by_kind[3];
  longint quality_seen[16];
  longint reset_checks = 0;
  int writes = 0;
  longint last_write_t = -1;
  longint last_write_bx = -1;

  function new(int wire_groups, int half_strips);
    model = new(wire_groups, half_strips);
    foreach (lcts_by_kind[i]) lcts_by_kind[i] = 0;
    foreach (quality_seen[q]) quality_seen[q] = 0;
  endfunction

  function void error(string message);
    errors++;
    if (errors <= PRINT_LIMIT) $display("ERROR [cycle %0d] %s", model_cycle, message);
    else if (errors == PRINT_LIMIT + 1) $display("ERROR further errors not printed");
  endfunction

  function void reset();
    model.reset();
    model_cycle = -1;
    seen.delete();
    last_lct = '0;
  endfunction

  // pins of the next cycle, in order from cycle 0
  function void cycle(bit [31:0] alct, bit [39:0] clct, bit bx0, bit bc_reset, bit resync);
    model.cycle(alct, clct, bx0, bc_reset, resync);
    model_cycle++;
  endfunction

  // TCK first low at pin sample t after the edge into Update-DR of a committed write
  function void write(int addr, bit [31:0] data, longint t);
    longint bx = (t + 5 + 7) / 8;
    if (8 * bx <= model_cycle) error($sformatf("write to %04x reached the model late", addr));
    model.write(addr, data, bx);
    writes++;
    last_write_t  = t;
    last_write_bx = bx;
  endfunction

  function void upsets(int corrections);
    model.add_upsets(corrections);
  endfunction

  // corrections of cycle at, told to the model after it may have passed a clear in effect later
  function void upsets_at(int corrections, longint at);
    model.add_upsets_at(corrections, at);
  endfunction

  function bit [31:0] read(int addr);
    return model.read(addr);
  endfunction

  // BX counter of BX m as the model has it, or as it will be if nothing resets it
  function int predicted_bxn(longint m);
    longint last = model_cycle / 8 - 1;
    lia_corr_ref_pkg::lia_corr_ref_settings_t s = model.settings;
    int orbit = int'(s.cfg.fast.orbit_length);
    int bxn;
    if (m < 0) return 0;
    if (last < 0) return int'(m % longint'(orbit < 1 ? 1 : orbit));
    if (m <= last) return model.bxn_of(m);
    bxn = model.bxn_of(last);
    for (longint b = last + 1; b <= m; b++) bxn = (bxn >= orbit - 1) ? 0 : bxn + 1;
    return bxn;
  endfunction

  // the fields of a sent LCT must be consistent with its quality
  function void check_fields(lia_corr_pkg::lct_t lct, string name, longint bx);
    if (!lct.valid) begin
      if (lct != '0) error($sformatf("BX %0d %s not valid but %08x", bx, name, lct));
      return;
    end
    if (lct.zero != 0) error($sformatf("BX %0d %s bits 1:0 are %0d", bx, name, lct.zero));
    if (lct.quality == 0) error($sformatf("BX %0d %s valid with quality 0", bx, name));
    if (lct.quality == lia_corr_pkg::QUALITY_ALCT_ONLY && (lct.hs_key != 0 || lct.pattern != 0))
      error($sformatf("BX %0d %s ALCT-only with CLCT fields", bx, name));
    if (lct.quality == lia_corr_pkg::QUALITY_CLCT_ONLY && (lct.wg_key != 0 || lct.accel != 0))
      error($sformatf("BX %0d %s CLCT-only with ALCT fields", bx, name));
    if (lct.quality == lia_corr_pkg::QUALITY_ACCEL && !lct.accel)
      error($sformatf("BX %0d %s quality 3 without accel", bx, name));
    if (lct.quality >= lia_corr_pkg::QUALITY_COLLISION && lct.accel)
      error($sformatf("BX %0d %s collision quality with accel", bx, name));
    if (int'(lct.wg_key) >= model.num_wire_groups || int'(lct.hs_key) >= model.num_half_strips ||
        lct.pattern > lia_corr_pkg::MAX_CLCT_PATTERN)
      error($sformatf("BX %0d %s out of range: %s", bx, name, show(lct)));
  endfunction

  // output of cycle t
  function void check_output(longint t, bit [63:0] lct, bit bx_strobe);
    lia_corr_pkg::lct_word_t word = lct;
    longint bx = t / 8;
    bit [63:0] expected;
    if (t != model_cycle)
      error($sformatf("output of cycle %0d checked against model cycle %0d", t, model_cycle));
    if (bx_strobe !== (t % 8 == 0))
      error($sformatf("o_bx_strobe %b in phase %0d", bx_strobe, t % 8));
    if (t % 8 != 0 && lct !== last_lct)
      error($sformatf(
            "o_lct changed in phase %0d of BX %0d: %016x after %016x", t % 8, bx, lct, last_lct));
    last_lct = lct;
    if (t % 8 != 0) return;
    expected = model.expected_lct(bx);
    compared_bx++;
    if (lct !== expected)
      error($sformatf(
            "BX %0d o_lct %016x, model %016x%s", bx, lct, expected, describe(lct, expected)));
    check_fields(word.lct0, "lct0", bx);
    check_fields(word.lct1, "lct1", bx);
    if (word.lct1.valid && !word.lct0.valid) error($sformatf("BX %0d lct1 without lct0", bx));
    if (word.lct1.valid && word.lct1.quality > word.lct0.quality)
      error($sformatf(
            "BX %0d lct1 of quality %0d above lct0 of %0d", bx, word.lct1.quality, word.lct0.quality
            ));
    if (lct != '0) begin
      seen[bx] = lct;
      nonzero_bx++;
      if (word.lct0.valid) tally(word.lct0);
      if (word.lct1.valid) tally(word.lct1);
    end
    if (seen.exists(bx - KEEP_BX)) seen.delete(bx - KEEP_BX);
  endfunction

  protected function void tally(lia_corr_pkg::lct_t lct);
    lcts_seen++;
    lcts_by_kind[lia_corr_ref_pkg::lia_corr_ref::kind_of(lct)]++;
    quality_seen[lct.quality]++;
  endfunction

  // in reset and from its first edge
  function void check_reset(bit [63:0] lct, bit bx_strobe, bit tdo_en);
    reset_checks++;
    if (lct !== '0 || bx_strobe !== 1'b1 || tdo_en !== 1'b0)
      error($sformatf("in reset o_lct %016x, o_bx_strobe %b, o_tdo_en %b", lct, bx_strobe, tdo_en));
  endfunction

  static function string show(lia_corr_pkg::lct_t lct);
    if (!lct.valid) return "-";
    return $sformatf(
        "q %0d wg %0d hs %0d pattern %0d accel %0d bxn %0d sync %0d",
        lct.quality,
        lct.wg_key,
        lct.hs_key,
        lct.pattern,
        lct.accel,
        lct.bxn,
        lct.sync_error
    );
  endfunction

  static function string describe(bit [63:0] got, bit [63:0] expected);
    lia_corr_pkg::lct_word_t g = got;
    lia_corr_pkg::lct_word_t e = expected;
    return $sformatf(
        " (seen %s | %s, model %s | %s)", show(g.lct0), show(g.lct1), show(e.lct0), show(e.lct1)
    );
  endfunction

  // LCTs seen in BX bx
  function lia_corr_pkg::lct_word_t seen_at(longint bx);
    return seen.exists(bx) ? seen[bx] : '0;
  endfunction

endclass
