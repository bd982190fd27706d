class lia_corr_tb_source;

  localparam int NUM_INPUTS = lia_corr_pkg::NUM_INPUTS;
  localparam int INPUT_ALCT = lia_corr_pkg::INPUT_ALCT;
  localparam int INPUT_CLCT = lia_corr_pkg::INPUT_CLCT;
  localparam int PIN_W = lia_corr_pkg::CLCT_WORD_W;
  localparam longint KEEP_BX = 64;

  int num_wire_groups;
  int num_half_strips;

  // the word of sender BX n is on the pins from sample 8 n + sender_phase, unless moved
  int sender_phase[NUM_INPUTS];
  protected bit [PIN_W-1:0] words[NUM_INPUTS][longint];
  protected longint start_of[NUM_INPUTS][longint];

  // tallies
  int segments_sent[NUM_INPUTS];
  int segments_dropped[NUM_INPUTS];
  int malformed_sent[NUM_INPUTS];
  int bxn_errors_sent[NUM_INPUTS];
  int moved_transitions[NUM_INPUTS];

  function new(int wire_groups = lia_corr_pkg::DEFAULT_WIRE_GROUPS,
               int half_strips = lia_corr_pkg::DEFAULT_HALF_STRIPS);
    num_wire_groups = wire_groups;
    num_half_strips = half_strips;
    foreach (sender_phase[n]) sender_phase[n] = 0;
    restart();
  endfunction

  // a reset of the block starts a new time frame
  function void restart();
    for (int n = 0; n < NUM_INPUTS; n++) begin
      words[n].delete();
      start_of[n].delete();
      segments_sent[n] = 0;
      segments_dropped[n] = 0;
      malformed_sent[n] = 0;
      bxn_errors_sent[n] = 0;
      moved_transitions[n] = 0;
    end
  endfunction

  function longint start_sample(int n, longint bx);
    if (start_of[n].exists(bx)) return start_of[n][bx];
    return 8 * bx + longint'(sender_phase[n]);
  endfunction

  // sender BX whose word is on the pins in sample t
  function longint sender_bx(int n, longint t);
    longint bx = (t - longint'(sender_phase[n]) + 8000) / 8 - 1000;
    if (start_sample(n, bx + 1) <= t) return bx + 1;
    if (start_sample(n, bx) > t) return bx - 1;
    return bx;
  endfunction

  function bit [PIN_W-1:0] level_at(int n, longint t);
    longint bx = sender_bx(n, t);
    return words[n].exists(bx) ? words[n][bx] : '0;
  endfunction

  function bit [PIN_W-1:0] word_of(int n, longint bx);
    return words[n].exists(bx) ? words[n][bx] : '0;
  endfunction

  // whole word of sender BX bx, replacing what was there
  function void put_word(int n, longint bx, bit [PIN_W-1:0] word);
    words[n][bx] = word;
  endfunction

  // the word of sender BX bx changes on the pins at sample t instead of its own phase; the
  // neighbouring words must still change after and before it
  function void move_transition(int n, longint bx, longint t);
    if (t <= start_sample(n, bx - 1) || t >= start_sample(n, bx + 1))
      $fatal(1, "transition of sender BX %0d moved to sample %0d, outside its neighbours", bx, t);
    start_of[n][bx] = t;
    moved_transitions[n]++;
  endfunction

  // capture BX in which the word of sender BX bx is taken stable at sample phase p, -1 if never
  function longint capture_bx(int n, longint bx, int p);
    longint first = start_sample(n, bx) + 1;
    longint last = start_sample(n, bx + 1) - 1;
    longint m = (first - longint'(p) + 8007) / 8 - 1000;
    if (8 * m + longint'(p) <= last) return m;
    return -1;
  endfunction

  // sender BX whose word is taken at capture BX m, when not caught in transition
  function longint sent_in(int n, longint m, int p);
    return sender_bx(n, 8 * m + longint'(p));
  endfunction

  function int free_slot(int n, longint bx);
    bit [PIN_W-1:0] word = word_of(n, bx);
    int width = (n == INPUT_ALCT) ? 16 : 20;
    if (!word[0]) return 0;
    if (!word[width]) return 1;
    return -1;
  endfunction

  // segment in the first free slot of sender BX bx; 0 when the word is full
  function bit add_alct(longint bx, lia_corr_pkg::alct_t alct);
    bit [PIN_W-1:0] word = word_of(INPUT_ALCT, bx);
    int slot = free_slot(INPUT_ALCT, bx);
    if (slot < 0) begin
      segments_dropped[INPUT_ALCT]++;
      return 0;
    end
    word[16*slot+:16] = alct;
    words[INPUT_ALCT][bx] = word;
    segments_sent[INPUT_ALCT]++;
    return 1;
  endfunction

  function bit add_clct(longint bx, lia_corr_pkg::clct_t clct);
    bit [PIN_W-1:0] word = word_of(INPUT_CLCT, bx);
    int slot = free_slot(INPUT_CLCT, bx);
    if (slot < 0) begin
      segments_dropped[INPUT_CLCT]++;
      return 0;
    end
    word[20*slot+:20] = clct;
    words[INPUT_CLCT][bx] = word;
    segments_sent[INPUT_CLCT]++;
    return 1;
  endfunction

  // segment in a chosen slot, valid or not, replacing what was there
  function void set_alct(longint bx, int slot, lia_corr_pkg::alct_t alct);
    bit [PIN_W-1:0] word = word_of(INPUT_ALCT, bx);
    word[16*slot+:16] = alct;
    words[INPUT_ALCT][bx] = word;
  endfunction

  function void set_clct(longint bx, int slot, lia_corr_pkg::clct_t clct);
    bit [PIN_W-1:0] word = word_of(INPUT_CLCT, bx);
    word[20*slot+:20] = clct;
    words[INPUT_CLCT][bx] = word;
  endfunction

  // well-formed segments with random fields
  function lia_corr_pkg::alct_t random_alct(int bxn, int key = -1);
    lia_corr_pkg::alct_t alct;
    alct.bxn = 5'(bxn);
    alct.key = 7'((key < 0) ? $urandom_range(num_wire_groups - 1, 0) : key);
    alct.accel = ($urandom_range(3, 0) == 0);
    alct.quality = 2'($urandom_range(3, 0));
    alct.valid = 1'b1;
    return alct;
  endfunction

  function lia_corr_pkg::clct_t random_clct(int bxn, int key = -1);
    lia_corr_pkg::clct_t clct;
    clct.bxn = 5'(bxn);
    clct.key = 8'((key < 0) ? $urandom_range(num_half_strips - 1, 0) : key);
    clct.pattern = 3'($urandom_range(lia_corr_pkg::MAX_CLCT_PATTERN, 0));
    clct.layers = 3'($urandom_range(lia_corr_pkg::MAX_CLCT_LAYERS, 1));
    clct.valid = 1'b1;
    return clct;
  endfunction

  // malformed segments, each field out of range in turn
  function lia_corr_pkg::alct_t malformed_alct(int bxn);
    lia_corr_pkg::alct_t alct = random_alct(bxn);
    alct.key = 7'($urandom_range(127, num_wire_groups));
    malformed_sent[INPUT_ALCT]++;
    return alct;
  endfunction

  function lia_corr_pkg::clct_t malformed_clct(int bxn);
    lia_corr_pkg::clct_t clct = random_clct(bxn);
    case ($urandom_range(
        3, 0
    ))
      0: clct.key = 8'($urandom_range(255, num_half_strips));
      1: clct.pattern = 3'($urandom_range(7, lia_corr_pkg::MAX_CLCT_PATTERN + 1));
      2: clct.layers = 3'd0;
      default: clct.layers = 3'($urandom_range(7, lia_corr_pkg::MAX_CLCT_LAYERS + 1));
    endcase
    malformed_sent[INPUT_CLCT]++;
    return clct;
  endfunction

  // an absent segment with random other bits
  static function lia_corr_pkg::alct_t absent_alct();
    lia_corr_pkg::alct_t alct = 16'($urandom());
    alct.valid = 1'b0;
    return alct;
  endfunction

  static function lia_corr_pkg::clct_t absent_clct();
    lia_corr_pkg::clct_t clct = 20'($urandom());
    clct.valid = 1'b0;
    return clct;
  endfunction

  // old words are no longer needed once the pins have passed them
  function void forget(longint bx);
    for (int n = 0; n < NUM_INPUTS; n++) begin
      if (words[n].exists(bx - KEEP_BX)) words[n].delete(bx - KEEP_BX);
      if (start_of[n].exists(bx - KEEP_BX)) start_of[n].delete(bx - KEEP_BX);
    end
  endfunction

endclass
