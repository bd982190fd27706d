  // aligned bits of BX j, decoders, automatic mask and masks, once BX j + 1 has ended
  protected function void align_bx(longint j);
    lia_clct_ref_settings_t next = settings_at(j + 1);
    lia_clct_ref_settings_t current = settings_at(j);
    bit [MAX_LINES-1:0] bits = '0;
    bit [MAX_LINES-1:0] reset_bits = '0;
    bit [MAX_LINES-1:0] starts = '0;
    bit [MAX_LINES-1:0] disabled = '0;
    bit [MAX_LINES-1:0] clear = '0;
    bit [MAX_LINES-1:0] mask;
    bit [MAX_CFEBS-1:0] hold = '0;
    plane_t hits = '0;

    // bit taken D BX earlier, with the delay of BX j + 1
    for (int f = 0; f < cfeb_count; f++) begin
      longint source = j - longint'(next.cfeb[f].bx_delay);
      longint source_before = j - 1 - longint'(current.cfeb[f].bx_delay);
      if (source < 0) reset_bits[CFEB_LINES*f+:CFEB_LINES] = '1;
      else bits[CFEB_LINES*f+:CFEB_LINES] = taken_of[source][CFEB_LINES*f+:CFEB_LINES];
      if (!current.cfeb[f].enable) disabled[CFEB_LINES*f+:CFEB_LINES] = '1;

      // hold from every bit that does not continue the stream of bit j - 1
      hold[f] = (j == 0) || next.cfeb[f].bx_delay != current.cfeb[f].bx_delay ||
          next.cfeb[f].enable != current.cfeb[f].enable;
      if (source >= 0 && source_before >= 0 && settings_at(source).cfeb[f].sample_phase !=
          settings_at(source_before).cfeb[f].sample_phase)
        hold[f] = 1'b1;
    end

    // automatic mask as it stands for j, then the mask
    if (automask_clear_of.exists(j + 1)) clear = automask_clear_of[j+1];
    automask = (automask | automask_next) & ~clear;
    automask_next = '0;
    mask = (current.hot_mask | disabled | automask) & line_bits();
    mask_of[j] = mask;

    // decoders; a triad completes two bits after its start
    for (int c = 0; c < num_lines(); c++) begin
      int cfeb = c / CFEB_LINES;

      // every hold restarts the run of zeros, also on a decoder that is already held
      if (hold[cfeb]) begin
        decoder_state[c] = DECODER_HELD;
        held_zeros[c] = 0;
      end
      case (decoder_state[c])
        DECODER_IDLE:
        if (bits[c]) begin
          starts[c] = 1'b1;
          decoder_state[c] = DECODER_SECOND;
        end
        DECODER_SECOND: begin
          triad_strip[c] = bits[c];
          decoder_state[c] = DECODER_THIRD;
        end
        DECODER_THIRD: begin
          int layer = (c / CFEB_DISTRIPS) % NUM_LAYERS;
          int half_strip = DISTRIP_HALF_STRIPS * (CFEB_DISTRIPS * cfeb + c % CFEB_DISTRIPS) +
              2 * int'(triad_strip[c]) + int'(bits[c]);
          count_triads[cfeb]++;
          if (j >= 2 && !mask_of[j-2][c]) hits[layer][half_strip] = 1'b1;
          decoder_state[c] = DECODER_IDLE;
        end
        default: begin
          if (reset_bits[c]) ;
          else if (bits[c]) held_zeros[c] = 0;
          else begin
            held_zeros[c]++;
            if (held_zeros[c] >= 2) decoder_state[c] = DECODER_IDLE;
          end
        end
      endcase
    end
    if (j >= 2) hits_of[j-2] = hits;

    // automatic detection on the bits of j, with the settings of BX j + 1
    seen_zero |= ~bits;
    for (int c = 0; c < num_lines(); c++) begin
      if (starts[c] && start_count[c] < 63) begin
        start_count[c]++;
        if (next.cfg.automask_enable && start_count[c] == int'(next.cfg.hot_threshold))
          automask_next[c] = 1'b1;
      end
    end
    if (j == half_window_end - 1) begin
      if (next.cfg.automask_enable) automask_next |= ~seen_zero & line_bits();
      seen_zero = '0;
      foreach (start_count[c]) start_count[c] = 0;
      half_window_end = j + 1 + longint'(half_window(next));
    end
    for (int c = 0; c < num_lines(); c++)
    if (automask_next[c] && !automask[c]) count_automasked++;
  endfunction

  // one-shots of aligned BX j, with the persistence in effect during BX j + 3
  protected function plane_t persist_bx(longint j, lia_clct_ref_settings_t s);
    int length = clamp(int'(s.cfg.persistence), 1, 15);
    bit [MAX_LINES-1:0] mask = mask_of[j];
    plane_t hits = hits_of[j];
    plane_t persisted = '0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int h = 0; h < num_half_strips(); h++) begin
        if (mask[line_of(layer, h)]) remaining[layer][h] = 0;
        else if (hits[layer][h]) remaining[layer][h] = length;
        else if (remaining[layer][h] > 0) remaining[layer][h]--;
        persisted[layer][h] = remaining[layer][h] > 0;
      end
    end
    persisted_of[j] = persisted;
    return persisted;
  endfunction

  // M of a half-strip's line for aligned BX j
  function bit hit_masked(int layer, int half_strip, longint aligned_bx);
    if (layer < 0 || layer >= NUM_LAYERS || half_strip < 0 || half_strip >= num_half_strips()) begin
      $error("hit_masked asked for layer %0d half-strip %0d", layer, half_strip);
      return 1'b1;
    end
    if (!mask_of.exists(aligned_bx)) begin
      $error("cathode model holds no mask of aligned BX %0d", aligned_bx);
      return 1'b1;
    end
    return mask_of[aligned_bx][line_of(layer, half_strip)];
  endfunction

  // persisted hit P of aligned BX j
  function bit persisted(int layer, int half_strip, longint aligned_bx);
    if (!persisted_of.exists(aligned_bx)) begin
      $error("cathode model holds no persisted hits of aligned BX %0d", aligned_bx);
      return 1'b0;
    end
    return persisted_of[aligned_bx][layer][half_strip];
  endfunction

  // automatic mask bits as they stand, with the bits set by detection on the last aligned BX
  function bit [MAX_LINES-1:0] automask_bits();
    return automask | automask_next;
  endfunction

  // first aligned BX of the next half-window of automatic detection
  function longint next_half_window();
    return half_window_end;
  endfunction
