class lia_clct_tb_scoreboard;

  localparam int MAX_LINES = lia_clct_pkg::MAX_CFEBS * lia_clct_pkg::CFEB_LINES;
  localparam int PRINT_LIMIT = 20;

  lia_clct_ref_pkg::lia_clct_ref model;
  lia_clct_ref_pkg::lia_clct_ref shadow;
  lia_clct_tb_frontend front;

  int num_cfebs;
  int num_half_strips;

  // lines held low in the shadow model
  bit shadow_on = 0;
  bit [MAX_LINES-1:0] shadow_zero = '0;

  longint model_cycle = -1;
  longint shadow_cycle = -1;
  bit [39:0] last_clct = '0;

  // CLCT words seen, by output BX
  bit [39:0] seen[longint];

  // tallies
  int errors = 0;
  longint compared_bx = 0;
  longint nonzero_bx = 0;
  longint clcts_seen = 0;
  longint shadow_compared = 0;
  longint masked_checked = 0;
  longint reset_checks = 0;
  longint clcts_since_reset = 0;
  int writes = 0;
  longint last_write_t = -1;
  longint last_write_bx = -1;

  function new(int cfebs, lia_clct_tb_frontend front_end);
    front = front_end;
    num_cfebs = cfebs;
    num_half_strips = cfebs * lia_clct_pkg::CFEB_HALF_STRIPS;
    model = new(cfebs);
    shadow = new(cfebs);
  endfunction

  function void error(string message);
    errors++;
    if (errors <= PRINT_LIMIT) $display("ERROR [cycle %0d] %s", model_cycle, message);
    else if (errors == PRINT_LIMIT + 1) $display("ERROR further errors not printed");
  endfunction

  function void reset();
    model.reset();
    shadow.reset();
    model_cycle  = -1;
    shadow_cycle = -1;
    seen.delete();
    last_clct = '0;
    clcts_since_reset = 0;
  endfunction

  // pins of the next cycle, in order from cycle 0
  function void cycle(bit [MAX_LINES-1:0] comparator, bit bx0, bit bc_reset, bit resync);
    bit [335:0] pins = '0;
    pins[MAX_LINES-1:0] = comparator;
    model.cycle(pins, bx0, bc_reset, resync);
    if (shadow_on) begin
      shadow.cycle(pins & ~336'(shadow_zero), bx0, bc_reset, resync);
      shadow_cycle++;
    end
    model_cycle++;
  endfunction

  // TCK first low at pin sample t after the edge into Update-DR of a committed write
  function void write(int addr, bit [31:0] data, longint t);
    longint bx = (t + 5 + 7) / 8;
    if (8 * bx <= model_cycle) error($sformatf("write to %04x reached the model late", addr));
    model.write(addr, data, bx);
    shadow.write(addr, data, bx);
    writes++;
    last_write_t  = t;
    last_write_bx = bx;
  endfunction

  function void upsets(int corrections);
    model.add_upsets(corrections);
    shadow.add_upsets(corrections);
  endfunction

  function bit [31:0] read(int addr);
    return model.read(addr);
  endfunction

  static function bit [19:0] rank(lia_clct_pkg::clct_t clct);
    return {clct.layers, clct.pattern, clct.key};
  endfunction

  function void check_fields(lia_clct_pkg::clct_t clct, string name, longint bx);
    if (!clct.valid) begin
      if (clct != '0) error($sformatf("BX %0d %s not valid but %05x", bx, name, clct));
      return;
    end
    if (clct.layers < 1 || clct.layers > 6 || clct.pattern > 4 || clct.key >= num_half_strips)
      error($sformatf(
            "BX %0d %s out of range: key %0d pattern %0d layers %0d",
            bx,
            name,
            clct.key,
            clct.pattern,
            clct.layers
            ));
  endfunction

  // output of cycle t
  function void check_output(longint t, bit [39:0] clct, bit bx_strobe);
    lia_clct_pkg::clct_word_t word = clct;
    longint bx = t / 8;
    bit [39:0] expected;
    if (t != model_cycle)
      error($sformatf("output of cycle %0d checked against model cycle %0d", t, model_cycle));
    if (bx_strobe !== (t % 8 == 0))
      error($sformatf("o_bx_strobe %b in phase %0d", bx_strobe, t % 8));
    if (t % 8 != 0 && clct !== last_clct)
      error($sformatf(
            "o_clct changed in phase %0d of BX %0d: %010x after %010x", t % 8, bx, clct, last_clct
            ));
    last_clct = clct;
    if (t % 8 != 0) return;
    expected = model.expected_clct(bx);
    compared_bx++;
    if (clct !== expected)
      error($sformatf(
            "BX %0d o_clct %010x, model %010x%s", bx, clct, expected, describe(clct, expected)));
    check_fields(word.clct0, "clct0", bx);
    check_fields(word.clct1, "clct1", bx);
    if (word.clct1.valid && !word.clct0.valid) error($sformatf("BX %0d clct1 without clct0", bx));
    if (word.clct1.valid && rank(word.clct1) >= rank(word.clct0))
      error($sformatf(
            "BX %0d clct1 ranks %05x, not below clct0 %05x", bx, rank(word.clct1), rank(word.clct0)
            ));
    if (word.clct0.valid) check_unmasked(word.clct0, bx);
    if (word.clct1.valid) check_unmasked(word.clct1, bx);
    if (clct != '0) begin
      seen[bx] = clct;
      nonzero_bx++;
      clcts_seen += word.clct0.valid + word.clct1.valid;
      clcts_since_reset += word.clct0.valid + word.clct1.valid;
    end
    if (shadow_on && shadow_cycle != model_cycle)
      error($sformatf("shadow model at cycle %0d, model at %0d", shadow_cycle, model_cycle));
    else if (shadow_on) begin
      bit [39:0] masked = shadow.expected_clct(bx);
      shadow_compared++;
      if (masked !== expected)
        error($sformatf(
              "BX %0d model %010x, but %010x with the masked lines held low", bx, expected, masked
              ));
    end
  endfunction

  // A CLCT may count a layer only if a start bit in reach of its key was left open by the model's
  // mask. The aligned BX of a sent start bit is known only to within a BX delay change, so the
  // window and the mask are taken with slack, which makes this an upper bound.
  function void check_unmasked(lia_clct_pkg::clct_t clct, longint bx);
    localparam int SLACK = 8;
    longint validation = bx - lia_clct_pkg::CLCT_OUTPUT_DELAY;
    int open_layers = 0;
    masked_checked++;
    for (int layer = 0; layer < lia_common_pkg::NUM_LAYERS; layer++) begin
      bit open = 0;
      for (
          int h = int'(clct.key) - lia_clct_pkg::PATTERN_REACH;
          h <= int'(clct.key) + lia_clct_pkg::PATTERN_REACH && !open;
          h++
      ) begin
        int key = lia_clct_tb_frontend::start_key(layer, h);
        if (h < 0 || h >= num_half_strips) continue;
        if (front.wild[lia_clct_tb_frontend::line_of(layer, h)]) open = 1;
        if (!front.starts.exists(key)) continue;
        foreach (front.starts[key][i]) begin
          longint start = front.starts[key][i];
          if (open || start < validation - 15 - SLACK || start > validation + SLACK) continue;
          for (longint j = start - SLACK; j <= start + SLACK && !open; j++)
          if (j >= 0 && j > model_cycle / 8 - 4000 && j <= validation && !model.hit_masked(
                  layer, h, j
              ))
            open = 1;
        end
      end
      open_layers += open;
    end
    if (clct.layers > open_layers)
      error($sformatf(
            "BX %0d CLCT on key %0d counts %0d layers, but only %0d layers had unmasked start bits in reach",
            bx,
            clct.key,
            clct.layers,
            open_layers
            ));
  endfunction

  // in reset and from its first edge
  function void check_reset(bit [39:0] clct, bit bx_strobe, bit tdo_en);
    reset_checks++;
    if (clct !== '0 || bx_strobe !== 1'b1 || tdo_en !== 1'b0)
      error($sformatf("in reset o_clct %010x, o_bx_strobe %b, o_tdo_en %b", clct, bx_strobe, tdo_en
            ));
  endfunction

  static function string show(lia_clct_pkg::clct_t clct);
    if (!clct.valid) return "-";
    return $sformatf(
        "key %0d pattern %0d layers %0d bxn %0d", clct.key, clct.pattern, clct.layers, clct.bxn
    );
  endfunction

  static function string describe(bit [39:0] got, bit [39:0] expected);
    lia_clct_pkg::clct_word_t g = got;
    lia_clct_pkg::clct_word_t e = expected;
    return $sformatf(
        " (seen %s | %s, model %s | %s)", show(g.clct0), show(g.clct1), show(e.clct0), show(e.clct1)
    );
  endfunction

  // CLCTs seen in output BX first .. last
  function int count(longint first, longint last);
    int total = 0;
    foreach (seen[bx]) begin
      lia_clct_pkg::clct_word_t word = seen[bx];
      if (bx < first || bx > last) continue;
      total += word.clct0.valid + word.clct1.valid;
    end
    return total;
  endfunction

  // a CLCT in output BX bx with its key within reach of key
  function bit near(longint bx, int key, int reach = 1);
    lia_clct_pkg::clct_word_t word;
    if (!seen.exists(bx)) return 0;
    word = seen[bx];
    if (word.clct0.valid && (int'(word.clct0.key) - key) <= reach &&
        (key - int'(word.clct0.key)) <= reach)
      return 1;
    if (word.clct1.valid && (int'(word.clct1.key) - key) <= reach &&
        (key - int'(word.clct1.key)) <= reach)
      return 1;
    return 0;
  endfunction

endclass
