class lia_tb_chamber;

  localparam real SAMPLE_NS = 3.125;
  localparam real DRIFT_NS = 60.0;
  localparam real CLUSTER_MEAN = 3.0;

  typedef enum int {
    BAD_HOT,
    BAD_STUCK,
    BAD_CHATTER
  } bad_kind_e;

  typedef struct {
    int channel;
    bad_kind_e kind;
    int onset_bx;
  } bad_channel_t;

  typedef struct {
    int bx;
    int key;
    bit accel;
    int layers;
    int wire_group[6];
    int sample[6];
  } track_t;

  lia_tb_discriminator discriminator;
  int num_slices;

  // chamber conditions
  int noise_per_million = 1000;
  int missing_per_mille = 20;
  int dead_layer = -1;
  bit noise_on = 0;
  bad_channel_t bad[$];
  track_t tracks[$];

  // acceptance parameters used to place the crossing
  int filter_width = 2;
  int phase_delay[42];

  function new(lia_tb_discriminator disc, int slices);
    discriminator = disc;
    num_slices = slices;
    foreach (phase_delay[g]) phase_delay[g] = 0;
  endfunction

  function int num_keys();
    return 16 * num_slices;
  endfunction

  static function int channel_of(int wire_group, int layer);
    return ((wire_group / 16) * 6 + layer) * 16 + wire_group % 16;
  endfunction

  static function int poisson(real mean);
    real limit = $exp(-mean);
    real product = 1.0;
    int  count = -1;
    do begin
      product = product * ($urandom_range(1_000_000, 1) / 1_000_000.0);
      count++;
    end while (product > limit);
    return count;
  endfunction

  // earliest cluster of 1+Poisson(3), each uniform over the drift range, plus one sample of jitter
  static function int arrival_samples();
    int  clusters = 1 + poisson(CLUSTER_MEAN);
    real earliest = DRIFT_NS;
    for (int i = 0; i < clusters; i++) begin
      real drift = DRIFT_NS * ($urandom_range(1_000_000, 0) / 1_000_000.0);
      if (drift < earliest) earliest = drift;
    end
    return $rtoi(earliest / SAMPLE_NS) + $urandom_range(1, 0);
  endfunction

  // pin sample at which a zero-drift hit starts so that it is accepted in the first sample of bx
  function int crossing_sample(int bx, int channel);
    int width = (filter_width < 1) ? 1 : ((filter_width > 8) ? 8 : filter_width);
    return 8 * bx - phase_delay[channel/16] - width + 1;
  endfunction

  // sloped track inside the collision envelope, or a straight accelerator track
  function track_t add_track(int bx, int key, bit accel = 0, bit force_all_layers = 0);
    track_t track;
    real slope = accel ? 0.0 : ($urandom_range(660, 0) / 1000.0);
    if ($urandom_range(1, 0) == 1 && !accel) slope = slope * 0.5;
    track.bx = bx;
    track.key = key;
    track.accel = accel;
    track.layers = 0;
    for (int layer = 0; layer < 6; layer++) begin
      int wire_group = key + $rtoi((slope * (layer - 2)) + ((layer >= 2) ? 0.5 : -0.5));
      track.wire_group[layer] = wire_group;
      track.sample[layer] = -1;
      if (wire_group < 0 || wire_group >= num_keys()) continue;
      if (!force_all_layers) begin
        if (layer == dead_layer) continue;
        if ($urandom_range(999, 0) < missing_per_mille) continue;
      end
      begin
        int channel = channel_of(wire_group, layer);
        track.sample[layer] = crossing_sample(bx, channel) + arrival_samples();
        discriminator.add_hit(channel, track.sample[layer]);
        track.layers++;
      end
    end
    tracks.push_back(track);
    return track;
  endfunction

  function void add_bad(int channel, bad_kind_e kind, int onset_bx);
    bad_channel_t entry;
    entry.channel = channel;
    entry.kind = kind;
    entry.onset_bx = onset_bx;
    bad.push_back(entry);
    if (kind == BAD_STUCK)
      discriminator.add_pulse(channel, 8 * onset_bx + $urandom_range(7, 0), 1 << 30);
  endfunction

  // noise and misbehaving channels of BX bx, scheduled a few BX ahead of the pins
  function void step_bx(int bx);
    if (noise_on) begin
      int channels = 96 * num_slices;
      int c = skip();
      while (c < channels) begin
        discriminator.add_hit(c, 8 * bx + $urandom_range(7, 0));
        c += 1 + skip();
      end
    end
    foreach (bad[i]) begin
      if (bx < bad[i].onset_bx) continue;
      case (bad[i].kind)
        BAD_HOT: if (bx % 2 == 0) discriminator.add_pulse(bad[i].channel, 8 * bx + 1, 4);
        BAD_CHATTER:
        if ($urandom_range(2, 0) == 0)
          discriminator.add_pulse(bad[i].channel, 8 * bx + $urandom_range(4, 0), $urandom_range(3, 2
                                  ));
        default: ;
      endcase
    end
  endfunction

  // channels to the next noise hit, geometric with the noise probability
  protected function int skip();
    real u = $urandom_range(1_000_000, 1) / 1_000_001.0;
    real p = noise_per_million / 1_000_000.0;
    if (p <= 0.0) return 1 << 30;
    return $rtoi($ln(u) / $ln(1.0 - p));
  endfunction

endclass
