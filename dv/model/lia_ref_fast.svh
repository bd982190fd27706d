class lia_ref_fast;

  localparam int NUM_STROBES = lia_pkg::NUM_STROBES;
  localparam int L1A_MODULUS = 1 << lia_pkg::L1A_NUM_W;

  lia_ref_cfg cfg;

  // filter state per strobe
  protected bit high_state[NUM_STROBES];
  protected int high_run[NUM_STROBES];
  protected int low_run[NUM_STROBES];
  protected bit wide_flagged[NUM_STROBES];
  protected int accepted_in_bx[NUM_STROBES];

  // timing state
  protected int last_cycle;
  protected int bxn_previous;
  protected int l1a_counter;
  protected bit error_flag;
  protected bit candidate_valid;
  protected int candidate_bx;

  // finished records and the BX of every L1A notice in order; two L1As accepted in one BX act once,
  // as one notice and one count of the L1A counter, but both count as accepted
  lia_ref_bx_t records[int];
  int l1a_bx[$];

  // samples of the BX at which L1As were accepted, by BX
  bit [7:0] l1a_phases[int];

  // counts for counter checks
  int accepted[NUM_STROBES];
  int glitch[NUM_STROBES];
  int too_wide[NUM_STROBES];
  int bx0_errors;
  int realignments;

  function new(lia_ref_cfg configuration);
    cfg = configuration;
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < NUM_STROBES; i++) begin
      high_state[i] = 0;
      high_run[i] = 0;
      low_run[i] = 0;
      wide_flagged[i] = 0;
      accepted_in_bx[i] = 0;
      accepted[i] = 0;
      glitch[i] = 0;
      too_wide[i] = 0;
    end
    last_cycle = -1;
    bxn_previous = 0;
    l1a_counter = int'(cfg.cfg.l1a_offset);
    error_flag = 0;
    candidate_valid = 0;
    candidate_bx = 0;
    records.delete();
    l1a_bx.delete();
    l1a_phases.delete();
    bx0_errors   = 0;
    realignments = 0;
  endfunction

  static function int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function int min_width();
    return clamp(int'(cfg.cfg.strobe_min_width), 1, 8);
  endfunction

  function int max_width();
    return clamp(int'(cfg.cfg.strobe_max_width), min_width(), 15);
  endfunction

  function bit flag();
    return error_flag;
  endfunction

  function int l1a_count();
    return accepted[lia_pkg::STROBE_L1A];
  endfunction

  // one pin sample of every strobe, cycles in order from 0
  function void step(int t, bit bx0, bit bc_reset, bit l1a, bit resync, bit test_pulse);
    bit pins[NUM_STROBES];
    if (t != last_cycle + 1) $fatal(1, "fast model stepped out of order at cycle %0d", t);
    last_cycle = t;
    pins[lia_pkg::STROBE_BX0] = bx0;
    pins[lia_pkg::STROBE_BC_RESET] = bc_reset;
    pins[lia_pkg::STROBE_L1A] = l1a;
    pins[lia_pkg::STROBE_RESYNC] = resync;
    pins[lia_pkg::STROBE_TEST_PULSE] = test_pulse;
    for (int i = 0; i < NUM_STROBES; i++) filter(i, pins[i]);
    if (t % 8 == 7) finish_bx(t / 8);
  endfunction

  protected function void filter(int i, bit sample);
    int wmin = min_width();
    int wmax = max_width();
    if (!high_state[i]) begin
      if (sample) begin
        high_run[i]++;
        if (high_run[i] >= wmin) begin
          high_state[i] = 1;
          low_run[i] = 0;
          wide_flagged[i] = 0;
          accepted[i]++;
          accepted_in_bx[i]++;
          if (i == lia_pkg::STROBE_L1A) note_l1a_phase();
        end
      end else begin
        if (high_run[i] > 0) glitch[i]++;
        high_run[i] = 0;
      end
    end else begin
      if (sample) begin
        high_run[i]++;
        low_run[i] = 0;
        if (high_run[i] > wmax && !wide_flagged[i]) begin
          too_wide[i]++;
          wide_flagged[i] = 1;
        end
      end else begin
        high_run[i] = 0;
        low_run[i]++;
        if (low_run[i] >= wmin) begin
          high_state[i] = 0;
          low_run[i] = 0;
        end
      end
    end
  endfunction

  protected function void note_l1a_phase();
    int m = last_cycle / 8;
    bit [7:0] phases = l1a_phases.exists(m) ? l1a_phases[m] : '0;
    phases[last_cycle%8] = 1'b1;
    l1a_phases[m] = phases;
  endfunction

  // resync first, then BC reset, then the BX0 check, then the L1A number
  protected function void finish_bx(int m);
    lia_ref_bx_t rec;
    int orbit = int'(cfg.cfg.orbit_length);
    int offset = int'(cfg.cfg.bxn_offset);
    int bxn;

    if (m == 0) bxn = 0;
    else if (bxn_previous >= orbit - 1) bxn = 0;
    else bxn = bxn_previous + 1;

    rec.l1a = accepted_in_bx[lia_pkg::STROBE_L1A] > 0;
    rec.bx0 = accepted_in_bx[lia_pkg::STROBE_BX0] > 0;
    rec.bc_reset = accepted_in_bx[lia_pkg::STROBE_BC_RESET] > 0;
    rec.resync = accepted_in_bx[lia_pkg::STROBE_RESYNC] > 0;
    rec.test_pulse = accepted_in_bx[lia_pkg::STROBE_TEST_PULSE] > 0;

    if (rec.resync) begin
      l1a_counter = int'(cfg.cfg.l1a_offset);
      error_flag = 0;
      candidate_valid = 0;
    end
    if (rec.bc_reset) begin
      bxn = offset;
      candidate_valid = 0;
    end
    if (rec.bx0) begin
      if (bxn == offset) candidate_valid = 0;
      else begin
        bx0_errors++;
        error_flag = 1;
        if (cfg.cfg.auto_resync && candidate_valid && candidate_bx == m - orbit) begin
          bxn = offset;
          candidate_valid = 0;
          realignments++;
        end else begin
          candidate_valid = 1;
          candidate_bx = m;
        end
      end
    end

    if (!cfg.cfg.auto_resync) candidate_valid = 0;

    rec.l1a_number = 0;
    if (rec.l1a) begin
      rec.l1a_number = l1a_counter;
      l1a_counter = (l1a_counter + 1) % L1A_MODULUS;
      l1a_bx.push_back(m);
    end

    rec.bxn = bxn;
    rec.bx0_error_flag = error_flag;
    bxn_previous = bxn;
    records[m] = rec;
    for (int i = 0; i < NUM_STROBES; i++) accepted_in_bx[i] = 0;
  endfunction

  // finished record of BX m, known once cycle 8m+7 has been stepped
  function bit get_bx(int m, output lia_ref_bx_t rec);
    rec = '{default: 0};
    if (!records.exists(m)) return 0;
    rec = records[m];
    return 1;
  endfunction

endclass
