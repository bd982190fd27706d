// the shared fast-control model, reading the anode settings as they stand
class lia_ref_fast extends lia_ref_fast_pkg::lia_ref_fast_control;

  lia_ref_cfg cfg;

  function new(lia_ref_cfg configuration);
    super.new();
    cfg = configuration;
    reset();
  endfunction

  virtual function lia_common_pkg::fast_cfg_t current();
    lia_common_pkg::fast_cfg_t c;
    if (cfg == null) return settings;
    c.strobe_min_width = cfg.cfg.strobe_min_width;
    c.strobe_max_width = cfg.cfg.strobe_max_width;
    c.auto_resync = cfg.cfg.auto_resync;
    c.orbit_length = cfg.cfg.orbit_length;
    c.bxn_offset = cfg.cfg.bxn_offset;
    c.l1a_offset = cfg.cfg.l1a_offset;
    return c;
  endfunction

endclass
