// every sample phase and BX delay on one CFEB, each followed by straight tracks in its middle
task automatic test_clct_cover_timing();
  int cfeb = $urandom_range(NUM_CFEBS - 1, 0);
  for (int step = 0; step < 8; step++) begin
    int phase = (3 * step) % 8;
    write_reg(ADDR_CFEB_CTRL + cfeb, {23'h0, 1'b1, 1'b0, 3'(step), 1'b0, 3'(phase)});
    for (int i = 0; i < 3; i++) begin
      track_at(current_bx() + 5, CFEB_HALF_STRIPS * cfeb + 8 + 8 * i, 4);
      wait_bx(12);
    end
  end
  drain();
  finish_test(1);
endtask

// Hot mask set after a triad's start bit, beside a three-layer track in the BX of the start bit.
// The mask clears the one-shot from the next BX, so the drift delay is 0 to validate that BX.
task automatic test_clct_cover_mask_set();
  int cfeb = $urandom_range(NUM_CFEBS - 1, 0);
  write_reg(ADDR_TRIG_CTRL, {trig_ctrl[31:20], 4'd0, trig_ctrl[15:0]});
  calibrate_writes();
  for (int round = 0; round < 2; round++) begin
    int key = CFEB_HALF_STRIPS * cfeb + $urandom_range(CFEB_HALF_STRIPS - 1, 0);
    int line = lia_clct_tb_frontend::line_of(4, key);
    longint at = current_bx() + 220;
    void'(front.hit(4, key, at - 1));
    fork
      write_at(ADDR_HOT_MASK + line / 32, 32'(1) << (line % 32), at);
      begin
        wait_until_bx(at - 6);
        for (int layer = 0; layer < NUM_LAYERS; layer++)
        if (layer == 0 || layer == 2 || layer == 3) chamber.add_hit(at - 1, layer, key);
      end
    join
    wait_bx(30);
    check(sb.count(at, at + longint'(CLCT_OUTPUT_DELAY) + 3) > 0, $sformatf(
          "no CLCT from a triad whose start bit was open when the mask was set (key %0d, BX %0d)",
          key,
          at
          ));
    write_reg(ADDR_HOT_MASK + line / 32, 32'h0);
    track_at(current_bx() + 5, key, 4);
    wait_bx(20);
  end
  drain();
  finish_test(1);
endtask

task automatic run_cover_test(string name);
  forget_settings();
  start_reset(12);
  case (name)
    "clct_cover_timing":
    fork
      test_clct_cover_timing();
    join
    "clct_cover_mask_set":
    fork
      test_clct_cover_mask_set();
    join
    default: begin
      $display("TEST %s FAILED: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
