class lia_ref_cfg;

  localparam int MAX_CHANNELS = 672;
  localparam int MAX_GROUPS = 42;

  lia_pkg::cfg_t cfg;
  bit [MAX_CHANNELS-1:0] hot_mask;
  bit [MAX_CHANNELS-1:0] inject_pattern;
  bit [2:0] phase_delay[MAX_GROUPS];
  int num_slices;

  function new(int slices = 7);
    num_slices = slices;
    reset();
  endfunction

  // power-up values, loaded by i_rst_n
  function void reset();
    cfg = lia_pkg::CFG_DEFAULT;
    hot_mask = '0;
    inject_pattern = '0;
    foreach (phase_delay[g]) phase_delay[g] = '0;
  endfunction

  function void copy_from(lia_ref_cfg other);
    cfg = other.cfg;
    hot_mask = other.hot_mask;
    inject_pattern = other.inject_pattern;
    phase_delay = other.phase_delay;
    num_slices = other.num_slices;
  endfunction

  function int num_channels();
    return 96 * num_slices;
  endfunction

  function int num_groups();
    return 6 * num_slices;
  endfunction

endclass
