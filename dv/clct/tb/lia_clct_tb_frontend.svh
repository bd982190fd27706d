class lia_clct_tb_frontend;

  localparam int MAX_LINES = lia_clct_pkg::MAX_CFEBS * lia_clct_pkg::CFEB_LINES;
  localparam int KEEP_BX = 64;

  int num_cfebs;
  int num_lines;

  // bits of chamber BX b leave CFEB f from sample 8 (b + cable_delay) + edge_phase
  int cable_delay[lia_clct_pkg::MAX_CFEBS];
  int edge_phase[lia_clct_pkg::MAX_CFEBS];

  // triad bits by chamber BX, and the first BX in which each line is free again
  protected bit [MAX_LINES-1:0] bits[longint];
  protected longint free_bx[MAX_LINES];

  // faulty lines
  bit [MAX_LINES-1:0] stuck_high;
  bit [MAX_LINES-1:0] chattering;
  int chatter_period[MAX_LINES];

  // aligned BX of the start bits sent, by layer and half-strip, for the masked-line check
  int aligned_offset[lia_clct_pkg::MAX_CFEBS];
  longint starts[int][$];
  bit [MAX_LINES-1:0] wild;

  // tallies
  int triads_sent;
  int triads_dropped;
  int sent_by_cfeb[lia_clct_pkg::MAX_CFEBS];

  function new(int cfebs);
    num_cfebs = cfebs;
    num_lines = cfebs * lia_clct_pkg::CFEB_LINES;
    foreach (cable_delay[f]) begin
      cable_delay[f] = 0;
      edge_phase[f] = 0;
      aligned_offset[f] = 0;
    end
    restart();
  endfunction

  // a reset of the block starts a new time frame
  function void restart();
    bits.delete();
    foreach (free_bx[c]) free_bx[c] = -1000;
    stuck_high = '0;
    chattering = '0;
    wild = '0;
    starts.delete();
    triads_sent = 0;
    triads_dropped = 0;
    foreach (sent_by_cfeb[f]) sent_by_cfeb[f] = 0;
  endfunction

  static function int line_of(int layer, int half_strip);
    int cfeb = half_strip / lia_clct_pkg::CFEB_HALF_STRIPS;
    int distrip = (half_strip % lia_clct_pkg::CFEB_HALF_STRIPS) / lia_clct_pkg::DISTRIP_HALF_STRIPS;
    return (lia_common_pkg::NUM_LAYERS * cfeb + layer) * lia_clct_pkg::CFEB_DISTRIPS + distrip;
  endfunction

  static function int start_key(int layer, int half_strip);
    return layer * 1024 + half_strip;
  endfunction

  function void record(int line, longint bx, bit strip, bit half);
    int cfeb = line / lia_clct_pkg::CFEB_LINES;
    int layer = (line / lia_clct_pkg::CFEB_DISTRIPS) % lia_common_pkg::NUM_LAYERS;
    int distrip = line % lia_clct_pkg::CFEB_DISTRIPS;
    int half_strip = cfeb * lia_clct_pkg::CFEB_HALF_STRIPS +
        distrip * lia_clct_pkg::DISTRIP_HALF_STRIPS + 2 * strip + half;
    int key = start_key(layer, half_strip);
    starts[key].push_back(bx + aligned_offset[cfeb]);
    while (starts[key][0] < bx - 5000) void'(starts[key].pop_front());
  endfunction

  function bit line_free(int line, longint bx);
    return bx >= free_bx[line];
  endfunction

  function void set_bit(int line, longint bx, bit value);
    bit [MAX_LINES-1:0] word = bits.exists(bx) ? bits[bx] : '0;
    word[line] = value;
    bits[bx]   = word;
  endfunction

  // a line busy with a triad drops a new hit, as the front end does
  function bit hit(int layer, int half_strip, longint bx);
    int line = line_of(layer, half_strip);
    if (!line_free(line, bx)) begin
      triads_dropped++;
      return 0;
    end
    set_bit(line, bx, 1'b1);
    set_bit(line, bx + 1, half_strip[1]);
    set_bit(line, bx + 2, half_strip[0]);
    free_bx[line] = bx + 3;
    record(line, bx, half_strip[1], half_strip[0]);
    triads_sent++;
    sent_by_cfeb[line/lia_clct_pkg::CFEB_LINES]++;
    return 1;
  endfunction

  // a raw start bit with chosen strip and half-strip bits
  function bit triad_on_line(int line, longint bx, bit strip, bit half);
    if (!line_free(line, bx)) begin
      triads_dropped++;
      return 0;
    end
    set_bit(line, bx, 1'b1);
    set_bit(line, bx + 1, strip);
    set_bit(line, bx + 2, half);
    free_bx[line] = bx + 3;
    record(line, bx, strip, half);
    triads_sent++;
    sent_by_cfeb[line/lia_clct_pkg::CFEB_LINES]++;
    return 1;
  endfunction

  function longint chamber_bx(int cfeb, longint t);
    longint shifted = t - edge_phase[cfeb];
    longint board_bx = (shifted >= 0) ? shifted / 8 : -((7 - shifted) / 8);
    return board_bx - cable_delay[cfeb];
  endfunction

  function bit [MAX_LINES-1:0] level_at(longint t);
    bit [MAX_LINES-1:0] levels = '0;
    for (int f = 0; f < num_cfebs; f++) begin
      longint bx = chamber_bx(f, t);
      if (bits.exists(bx))
        levels[f*lia_clct_pkg::CFEB_LINES+:lia_clct_pkg::CFEB_LINES] =
            bits[bx][f*lia_clct_pkg::CFEB_LINES+:lia_clct_pkg::CFEB_LINES];
    end
    wild |= stuck_high | chattering;
    for (int c = 0; c < num_lines; c++) begin
      if (stuck_high[c]) levels[c] = 1'b1;
      else if (chattering[c]) levels[c] = ((t / chatter_period[c]) % 2 == 1);
    end
    if (t % 8 == 0) prune(t / 8 - KEEP_BX);
    return levels;
  endfunction

  function void prune(longint oldest);
    longint key;
    if (!bits.first(key)) return;
    while (key < oldest) begin
      bits.delete(key);
      if (!bits.first(key)) return;
    end
  endfunction

  function bit idle_after(longint bx);
    longint key;
    if (!bits.last(key)) return 1;
    return key < bx;
  endfunction

endclass
