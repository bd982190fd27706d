class lia_tb_fast_driver;

  localparam int NUM_STROBES = lia_common_pkg::NUM_STROBES;

  protected bit [NUM_STROBES-1:0] schedule[int];

  function void clear();
    schedule.delete();
  endfunction

  // raw pin high for samples start .. start+width-1
  function void pulse(int strobe, int start, int width);
    for (int t = start; t < start + width; t++) begin
      bit [NUM_STROBES-1:0] value = schedule.exists(t) ? schedule[t] : '0;
      value[strobe] = 1'b1;
      schedule[t]   = value;
    end
  endfunction

  // nominal strobe accepted at sample phase of BX bx with minimum width min_width
  function void nominal(int strobe, int bx, int phase = 0, int min_width = 2, int width = 4);
    pulse(strobe, 8 * bx + phase - (min_width - 1), width);
  endfunction

  // high, a short low bounce, high again
  function void bounced(int strobe, int start, int first, int gap, int second);
    pulse(strobe, start, first);
    pulse(strobe, start + first + gap, second);
  endfunction

  function bit [NUM_STROBES-1:0] level_at(int t);
    bit [NUM_STROBES-1:0] value = '0;
    if (schedule.exists(t)) begin
      value = schedule[t];
      schedule.delete(t);
    end
    return value;
  endfunction

  // no sample of one strobe scheduled high in first .. last
  function bit quiet(int strobe, int first, int last);
    for (int t = first; t <= last; t++) if (schedule.exists(t) && schedule[t][strobe]) return 0;
    return 1;
  endfunction

  function bit idle_after(int t);
    foreach (schedule[k]) if (k >= t) return 0;
    return 1;
  endfunction

endclass
