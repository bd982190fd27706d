class lia_clct_tb_chamber;

  localparam int NUM_LAYERS = lia_common_pkg::NUM_LAYERS;
  localparam int NUM_PATTERNS = lia_clct_pkg::NUM_PATTERNS;

  // centre offsets of the five bends, layers 0 to 5, as the power-up patterns
  localparam int BEND[NUM_PATTERNS][NUM_LAYERS] = '{
      '{+3, +1, 0, -1, -3, -4},
      '{-3, -1, 0, +1, +3, +4},
      '{+1, +1, 0, -1, -1, -2},
      '{-1, -1, 0, +1, +1, +2},
      '{0, 0, 0, 0, 0, 0}
  };

  typedef struct {
    longint bx;
    int key;
    int bend;
    int layers;
    int half_strip[NUM_LAYERS];
    bit present[NUM_LAYERS];
    bit late[NUM_LAYERS];
  } track_t;

  typedef struct {
    int layer;
    int half_strip;
  } hit_t;

  lia_clct_tb_frontend front;
  int num_half_strips;

  // the law of the chamber
  int dead_layer = -1;
  int missing_permille = 0;
  int neighbour_percent = 0;
  int late_percent = 0;
  int noise_per_million = 0;
  bit noise_on = 0;

  // hot lines fire a triad whenever the line is free, with this chance per BX
  int hot_percent[int];

  protected hit_t pending[longint][$];
  protected longint noise_gap = -1;
  int noise_hits = 0;

  function new(lia_clct_tb_frontend front_end);
    front = front_end;
    num_half_strips = front_end.num_cfebs * lia_clct_pkg::CFEB_HALF_STRIPS;
  endfunction

  function void restart();
    pending.delete();
    hot_percent.delete();
    noise_gap  = -1;
    noise_hits = 0;
  endfunction

  function int num_keys();
    return num_half_strips;
  endfunction

  function void add_hit(longint bx, int layer, int half_strip);
    hit_t entry;
    if (half_strip < 0 || half_strip >= num_half_strips) return;
    entry.layer = layer;
    entry.half_strip = half_strip;
    pending[bx].push_back(entry);
  endfunction

  // track through a key, bend -1 for a random one
  function track_t add_track(longint bx, int key, int bend = -1);
    track_t track;
    track.bx = bx;
    track.key = key;
    track.bend = (bend < 0) ? $urandom_range(NUM_PATTERNS - 1, 0) : bend;
    track.layers = 0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      int position = key + BEND[track.bend][layer];
      bit missing = (layer == dead_layer) || ($urandom_range(999, 0) < missing_permille);
      if ($urandom_range(99, 0) < neighbour_percent) position += $urandom_range(1, 0) ? 1 : -1;
      track.half_strip[layer] = position;
      track.late[layer] = ($urandom_range(99, 0) < late_percent);
      track.present[layer] = !missing && position >= 0 && position < num_half_strips;
      if (!track.present[layer]) continue;
      track.layers++;
      add_hit(bx + track.late[layer], layer, position);
    end
    return track;
  endfunction

  // geometric gaps between noise triads over the lines of successive BX
  function longint draw_gap();
    real u = real'($urandom_range(32'hFFFF_FFFE, 0) + 1) / 4294967296.0;
    real p = real'(noise_per_million) / 1.0e6;
    return longint'($floor($ln(u) / $ln(1.0 - p)));
  endfunction

  function void add_noise(longint bx);
    if (!noise_on || noise_per_million <= 0) return;
    if (noise_gap < 0) noise_gap = draw_gap();
    while (noise_gap < front.num_lines) begin
      int cfeb = int'(noise_gap) / lia_clct_pkg::CFEB_LINES;
      int layer = (int'(noise_gap) / lia_clct_pkg::CFEB_DISTRIPS) % NUM_LAYERS;
      int distrip = int'(noise_gap) % lia_clct_pkg::CFEB_DISTRIPS;
      int half_strip = cfeb * lia_clct_pkg::CFEB_HALF_STRIPS +
          distrip * lia_clct_pkg::DISTRIP_HALF_STRIPS + $urandom_range(
          3, 0
      );
      add_hit(bx, layer, half_strip);
      noise_hits++;
      noise_gap += 1 + draw_gap();
    end
    noise_gap -= front.num_lines;
  endfunction

  function void add_hot(longint bx);
    foreach (hot_percent[line]) begin
      if ($urandom_range(99, 0) < hot_percent[line] && front.line_free(line, bx))
        void'(front.triad_on_line(line, bx, 1'($urandom_range(1, 0)), 1'($urandom_range(1, 0))));
    end
  endfunction

  // hits of one BX go to the front end some BX before the pins need them
  function void step_bx(longint bx);
    add_noise(bx);
    add_hot(bx);
    if (!pending.exists(bx)) return;
    pending[bx].shuffle();
    for (int i = 0; i < pending[bx].size(); i++)
    void'(front.hit(pending[bx][i].layer, pending[bx][i].half_strip, bx));
    pending.delete(bx);
  endfunction

  function bit idle_after(longint bx);
    longint key;
    if (pending.last(key) && key >= bx) return 0;
    return front.idle_after(bx);
  endfunction

endclass
