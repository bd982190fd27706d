bit plan_known;
bit l1a_at[int];
bit l1a_after_reset[int];
cfg_t cfg_at[int];
bit bx0_toggle_at[int];
bit resync_at[int];
int drift_change_bx[$];
int drift_change_value[$];
int run_after_reset;
int hit_percent;
int lct_percent;
int upset_permille;
int hold_from_bx;
int hold_to_bx;
int done_delay_max;
int min_l1a;
bit must_overflow;
bit must_lose;
int forced_release[$];

function automatic int drift_at(int v);
  int d = 3;
  foreach (drift_change_bx[i]) if (v >= drift_change_bx[i]) d = drift_change_value[i];
  return d;
endfunction

function automatic void add_l1as(int from_bx, int to_bx, int min_gap, int max_gap);
  int m = from_bx;
  while (m < to_bx) begin
    l1a_at[m] = 1'b1;
    m += $urandom_range(min_gap, max_gap);
  end
endfunction

// exponential spacing with the given mean in BX, at least one BX
function automatic void add_random_l1as(int from_bx, int to_bx, int mean);
  for (int m = from_bx; m < to_bx; m++) if ($urandom_range(mean - 1) == 0) l1a_at[m] = 1'b1;
endfunction

function automatic cfg_t readout_cfg(logic [LATENCY_W-1:0] latency, logic [WINDOW_W-1:0] window,
                                     logic [PRE_BINS_W-1:0] pre_bins, logic [1:0] dump_mode);
  cfg_t c = CFG_DEFAULT;
  c.l1a_latency = LATENCY_W'(latency);
  c.window = WINDOW_W'(window);
  c.pre_bins = PRE_BINS_W'(pre_bins);
  c.dump_mode = dump_mode_e'(dump_mode);
  return c;
endfunction

function automatic void plan_test(string name);
  plan_known = 1'b1;
  run_bx = 3000;
  reset_at_bx = -1;
  run_after_reset = 0;
  hit_percent = 40;
  lct_percent = 20;
  upset_permille = 2;
  hold_from_bx = 0;
  hold_to_bx = 0;
  done_delay_max = 20;
  min_l1a = 1;
  must_overflow = 1'b0;
  must_lose = 1'b0;
  forced_release.delete();
  drift_change_bx.delete();
  drift_change_value.delete();
  case (name)
    "single": begin
      run_bx = 1000;
      hit_percent = 80;
      lct_percent = 80;
      l1a_at[700] = 1'b1;
    end

    "consecutive": begin
      for (int burst = 0; burst < 12; burst++) begin
        int start = 400 + 200 * burst;
        for (int i = 0; i < 1 + burst % 6; i++) l1a_at[start+i] = 1'b1;
      end
      min_l1a = 40;
    end

    "overlap": begin
      cfg_at[0] = readout_cfg(100, 16, 5, 1);
      add_l1as(300, 1500, 1, 20);
      cfg_at[1600] = readout_cfg(200, 32, 10, 1);
      add_l1as(1700, 2900, 1, 45);
      done_delay_max = 4;
      min_l1a = 80;
    end

    // latency, window and pre-bin limits, one setting per segment with quiet BX between
    "limits": begin
      cfg_t settings[$];
      settings.push_back(readout_cfg(480, 32, 31, 1));
      settings.push_back(readout_cfg(6, 1, 0, 1));
      settings.push_back(readout_cfg(3, 8, 3, 0));
      settings.push_back(readout_cfg(0, 32, 6, 2));
      settings.push_back(readout_cfg(120, 0, 0, 3));
      settings.push_back(readout_cfg(100, 40, 31, 1));
      settings.push_back(readout_cfg(50, 4, 31, 1));
      settings.push_back(readout_cfg(480, 1, 0, 1));
      settings.push_back(readout_cfg(200, 63, 20, 1));
      cfg_at[0] = settings[0];
      foreach (settings[i]) begin
        int start = 1200 * i;
        if (i > 0) cfg_at[start] = settings[i];
        add_l1as(start + 20, start + 600, 1, 40);
      end
      run_bx  = 1200 * settings.size();
      min_l1a = 150;
    end

    // eight events of 32 bins fill the bin buffer while the link is stalled
    "derand_full": begin
      cfg_at[0] = readout_cfg(120, 32, 4, 1);
      for (int i = 0; i < 14; i++) l1a_at[200+32*i] = 1'b1;
      hold_from_bx = 0;
      hold_to_bx = 1400;
      run_bx = 2000;
      add_l1as(1500, 1900, 30, 40);
      min_l1a = 20;
      must_overflow = 1'b1;
    end

    "queue_full": begin
      cfg_at[0] = readout_cfg(120, 4, 1, 1);
      add_l1as(200, 1300, 20, 20);
      hold_from_bx = 0;
      hold_to_bx = 3000;
      run_bx = 4000;
      add_l1as(3100, 3900, 40, 60);
      min_l1a = 60;
      must_overflow = 1'b1;
      must_lose = 1'b1;
    end

    "bx0_error": begin
      add_random_l1as(200, 2800, 20);
      bx0_toggle_at[900] = 1'b1;
      resync_at[1700] = 1'b1;
      bx0_toggle_at[1700] = 1'b0;
      bx0_toggle_at[2200] = 1'b1;
      min_l1a = 80;
    end

    // window, pre-bins, latency and dump mode change with events in copy and queued
    "mode_change": begin
      run_bx = 6000;
      add_l1as(200, 5800, 1, 30);
      for (int k = 1; k < 20; k++) begin
        logic [WINDOW_W-1:0] window = WINDOW_W'($urandom_range(0, 40));
        logic [LATENCY_W-1:0] latency = LATENCY_W'($urandom_range(6, 480));
        logic [PRE_BINS_W-1:0] pre_bins = PRE_BINS_W'($urandom_range(0, 31));
        logic [1:0] dump_mode = 2'($urandom_range(0, 3));
        if (int'(latency) + int'(pre_bins) > 511) pre_bins = PRE_BINS_W'(511 - int'(latency));
        cfg_at[300*k+$urandom_range(0, 50)] = readout_cfg(latency, window, pre_bins, dump_mode);
      end
      done_delay_max = 60;
      min_l1a = 300;
    end

    // drift delay lowered with L1As whose windows span the change and the same slots a lap later
    "drift_lower": begin
      cfg_t c = readout_cfg(120, 32, 0, 1);
      run_bx = 2400;
      lct_percent = 70;
      cfg_at[0] = c;
      drift_change_bx.push_back(1000);
      drift_change_value.push_back(0);
      c.drift_delay = 4'd0;
      cfg_at[1000]  = c;
      for (int m = 1050; m < 1200; m += 8) l1a_at[m] = 1'b1;
      for (int m = 1562; m < 1712; m += 8) l1a_at[m] = 1'b1;
      drift_change_bx.push_back(1900);
      drift_change_value.push_back(5);
      c.drift_delay = 4'd5;
      cfg_at[1900]  = c;
      for (int m = 1950; m < 2100; m += 8) l1a_at[m] = 1'b1;
      done_delay_max = 4;
      min_l1a = 50;
    end

    // the same slots skipped by a lower drift delay twice, 512 BX apart, and read in the second lap
    "drift_twice": begin
      cfg_t c = readout_cfg(20, 16, 0, 1);
      run_bx = 2200;
      lct_percent = 90;
      drift_change_bx.push_back(0);
      drift_change_value.push_back(14);
      for (int lap = 0; lap < 2; lap++) begin
        int lowered = 1000 + 512 * lap;
        drift_change_bx.push_back(lowered);
        drift_change_value.push_back(0);
        drift_change_bx.push_back(lowered + 30);
        drift_change_value.push_back(14);
        for (int m = lowered + 2; m < lowered + 40; m += 8) l1a_at[m] = 1'b1;
      end
      for (int i = 0; i < drift_change_bx.size(); i++) begin
        c.drift_delay = 4'(drift_change_value[i]);
        cfg_at[drift_change_bx[i]] = c;
      end
      done_delay_max = 4;
      min_l1a = 10;
    end

    // L + P of 0, served from the hit vector from reset on, then L + P changing between windows
    "latency_zero": begin
      run_bx = 4200;
      hit_percent = 80;
      lct_percent = 70;
      cfg_at[0] = readout_cfg(0, 4, 0, 1);
      l1a_at[0] = 1'b1;
      add_l1as(1, 1300, 4, 20);
      cfg_at[1350] = readout_cfg(0, 32, 0, 1);
      add_l1as(1400, 1900, 60, 120);
      cfg_at[1950] = readout_cfg(0, 1, 0, 1);
      add_l1as(2000, 2300, 2, 5);
      cfg_at[2350] = readout_cfg(4, 8, 2, 1);
      add_l1as(2400, 2700, 1, 12);
      for (int k = 0; k < 60; k++) begin
        logic [LATENCY_W-1:0] latency = LATENCY_W'($urandom_range(0, 6));
        logic [PRE_BINS_W-1:0] pre_bins = PRE_BINS_W'($urandom_range(0, 2));
        if ($urandom_range(1) == 0) begin
          latency  = '0;
          pre_bins = '0;
        end
        cfg_at[2750+20*k+$urandom_range(0, 10)] =
            readout_cfg(latency, WINDOW_W'($urandom_range(1, 6)), pre_bins, 1);
      end
      add_l1as(2750, 3950, 3, 12);
      done_delay_max = 8;
      min_l1a = 300;
    end

    "dump_modes": begin
      for (int mode = 0; mode < 4; mode++) begin
        if (mode == 0) cfg_at[0] = readout_cfg(120, 8, 2, 0);
        else cfg_at[700*mode] = readout_cfg(120, 8, 2, 2'(mode));
        add_l1as(700 * mode + 150, 700 * mode + 500, 5, 30);
      end
      min_l1a = 40;
    end

    // reset while an event is read out, then an L1A dated to the first BX after it
    "reset": begin
      cfg_at[0] = readout_cfg(120, 16, 4, 1);
      add_l1as(200, 1500, 2, 20);
      done_delay_max = 200;
      reset_at_bx = 1400;
      run_after_reset = 1500;
      l1a_after_reset[0] = 1'b1;
      for (int m = 1; m < 1500; m += $urandom_range(3, 40)) l1a_after_reset[m] = 1'b1;
      run_bx  = 1000000;
      min_l1a = 20;
    end

    "random": begin
      run_bx = 20000;
      add_random_l1as(150, 19800, 20);
      for (int m = 2000; m < 19000; m += $urandom_range(500, 3000)) resync_at[m] = 1'b1;
      done_delay_max = 250;
      min_l1a = 500;
    end

    // the head leaves in the notice cycle of an L1A (still pending), then one cycle before one
    "release_at_notice": begin
      run_bx = 1200;
      for (int i = 0; i < 8; i++) l1a_at[200+10*i] = 1'b1;
      l1a_at[300] = 1'b1;
      l1a_at[320] = 1'b1;
      l1a_at[340] = 1'b1;
      forced_release.push_back(8 * 300 + 12);
      forced_release.push_back(8 * 320 + 11);
      forced_release.push_back(8 * 340 + 12);
      done_delay_max = 0;
      min_l1a = 11;
      must_overflow = 1'b1;
    end

    default: plan_known = 1'b0;
  endcase
endfunction
