class lia_ref_spy;

  localparam int SLOTS = 16;
  localparam int MAX_CHANNELS = 672;

  // An LCT word on o_lct in BX v finds every BX up to v - 2 already stored, so the edges of BX m are
  // stored in step m + 2.
  localparam int STORE_LAG = 2;

  // capture in progress, or the last one done
  bit armed;
  bit done;
  int first_bx;
  int trigger_bx;
  int last_bx;

  // BX held by each slot, -1 while unknown
  int slot_bx[SLOTS];
  bit [MAX_CHANNELS-1:0] slot_edges[SLOTS];

  // BX in which each arm takes effect, in order
  int arms[$];

  function new();
    reset();
  endfunction

  function void reset();
    armed = 0;
    done = 0;
    first_bx = -1;
    trigger_bx = -1;
    last_bx = -1;
    foreach (slot_bx[s]) begin
      slot_bx[s] = -1;
      slot_edges[s] = '0;
    end
    arms.delete();
  endfunction

  static function int slot_of(int bx);
    return ((bx % SLOTS) + SLOTS) % SLOTS;
  endfunction

  function void arm(int bx);
    arms.push_back(bx);
  endfunction

  // The old capture may or may not store the two BX before an arm that takes effect while armed, so
  // their slots become unknown.
  protected function void start(int bx, lia_pkg::cfg_t c);
    if (armed) begin
      for (int b = bx - STORE_LAG; b < bx; b++) begin
        if (b >= first_bx && (last_bx < 0 || b <= last_bx)) slot_bx[slot_of(b)] = -1;
      end
    end
    armed = 1;
    done = 0;
    first_bx = bx;
    trigger_bx = -1;
    last_bx = -1;
    if (c.spy_trigger == lia_pkg::SPY_IMMEDIATE) begin
      trigger_bx = bx;
      last_bx = bx + int'(c.spy_post);
    end
  endfunction

  // BX m with the settings in effect in it, bxn(m), the LCT word on o_lct in BX m with its
  // pre-trigger BX, and the raw edges of BX m - STORE_LAG
  function void step(int m, lia_pkg::cfg_t c, int bxn, bit [31:0] lct_word, int lct_pretrig,
                     bit [MAX_CHANNELS-1:0] edges);
    int stored = m - STORE_LAG;
    while (arms.size() > 0 && arms[0] <= m) begin
      if (arms[0] == m) start(m, c);
      void'(arms.pop_front());
    end
    if (!armed) return;

    // trigger
    if (trigger_bx < 0) begin
      case (c.spy_trigger)
        lia_pkg::SPY_NEXT_LCT:
        if (lct_word[0]) begin
          trigger_bx = lct_pretrig;
          last_bx = trigger_bx + int'(c.spy_post);
          if (last_bx < stored) last_bx = stored;
          if (last_bx < first_bx) last_bx = first_bx;
        end
        lia_pkg::SPY_BXN_MATCH:
        if (bxn == int'(c.spy_bxn)) begin
          trigger_bx = m;
          last_bx = m + int'(c.spy_post);
        end
        default: ;
      endcase
    end

    // store
    if (stored >= first_bx && (last_bx < 0 || stored <= last_bx)) begin
      slot_bx[slot_of(stored)] = stored;
      slot_edges[slot_of(stored)] = edges;
    end
    if (last_bx >= 0 && stored >= last_bx) begin
      armed = 0;
      done  = 1;
    end
  endfunction

  // SPY_STATUS and the bits of it that are defined: the slots only once done
  function void status(output bit [31:0] value, output bit [31:0] defined);
    value = '0;
    value[0] = armed;
    value[1] = done;
    defined = 32'hFFFF_F00F;
    if (!done) return;
    value[7:4] = 4'(slot_of(trigger_bx));
    value[11:8] = 4'(slot_of(last_bx + 1));
    defined = '1;
  endfunction

  // word w of a slot, when the slot holds a known BX
  function bit data(int slot, int w, output bit [31:0] value, output int bx);
    bx = slot_bx[slot];
    value = slot_edges[slot][32*w+:32];
    return bx >= 0;
  endfunction

endclass
