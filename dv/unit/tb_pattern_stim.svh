class tb_pattern_stim;

  int num_slices;
  int num_bx;
  bit [671:0] stretched[];
  int bxn[];

  function new(int slices, int bx_count);
    int value = $urandom_range(0, 3563);
    num_slices = slices;
    num_bx = bx_count;
    stretched = new[bx_count];
    bxn = new[bx_count];
    foreach (stretched[m]) stretched[m] = '0;

    // counter runs over an orbit wrap, with one jump like a BC reset
    for (int m = 0; m < bx_count; m++) begin
      bxn[m] = value;
      value  = (value >= 3563) ? 0 : value + 1;
      if (m == bx_count / 2) value = $urandom_range(0, 3563);
    end
  endfunction

  function int num_keys();
    return 16 * num_slices;
  endfunction

  // one stretched hit of the given length
  function void hit(int wire_group, int layer, int bx, int length);
    if (wire_group < 0 || wire_group >= num_keys()) return;
    for (int m = bx; m < bx + length && m < num_bx; m++)
    if (m >= 0) stretched[m][((wire_group/16)*6+layer)*16+(wire_group%16)] = 1'b1;
  endfunction

  // track with a wire-group offset and an arrival delay per layer
  function void track(int key, int bx, int length, int offset[6], int delay[6], bit [5:0] layers);
    for (int layer = 0; layer < 6; layer++)
    if (layers[layer]) hit(key + offset[layer], layer, bx + delay[layer], length);
  endfunction

  function void straight_track(int key, int bx, int length);
    int offset[6] = '{0, 0, 0, 0, 0, 0};
    int delay [6] = '{0, 0, 0, 0, 0, 0};
    track(key, bx, length, offset, delay, 6'b111111);
  endfunction

  function void collision_track(int key, int bx, int length);
    int offset[6] = '{-2, -1, 0, 0, 1, 2};
    int delay [6] = '{0, 0, 0, 0, 0, 0};
    track(key, bx, length, offset, delay, 6'b111111);
  endfunction

  // sloped track with jittered arrival and missing layers
  function void random_track(int key, int bx, int length, int missing_percent);
    int offset[6];
    int delay[6];
    bit [5:0] layers;
    int slope = $urandom_range(0, 4);
    for (int layer = 0; layer < 6; layer++) begin
      case (slope)
        0: offset[layer] = 0;
        1: offset[layer] = (layer - 2) / 2;
        2: offset[layer] = -((layer - 2) / 2);
        3: offset[layer] = layer - 2;
        default: offset[layer] = $urandom_range(0, 4) - 2;
      endcase
      if (offset[layer] > 2) offset[layer] = 2;
      if (offset[layer] < -2) offset[layer] = -2;
      delay[layer]  = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 2) : 0;
      layers[layer] = $urandom_range(0, 99) >= missing_percent;
    end
    track(key, bx, length, offset, delay, layers);
  endfunction

  // random hits with the given probability per channel and BX, in parts per million
  function void noise(int probability_ppm, int length);
    if (probability_ppm <= 0) return;
    for (int m = 0; m < num_bx; m++)
    for (int c = 0; c < 96 * num_slices; c++)
    if ($urandom_range(0, 999_999) < probability_ppm)
      hit(16 * (c / 96) + (c % 16), (c / 16) % 6, m, length);
  endfunction

  // quiet tail so every LCT leaves before the run ends
  function void quiet_tail(int bx_count);
    for (int m = num_bx - bx_count; m < num_bx; m++) if (m >= 0) stretched[m] = '0;
  endfunction

endclass
