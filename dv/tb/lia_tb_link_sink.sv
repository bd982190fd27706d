module lia_tb_link_sink (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  int          i_cycle,
    input  logic [31:0] i_data,
    input  logic        i_valid,
    input  logic        i_last,
    output logic        o_ready
);

  int ready_percent = 50;
  bit hold_after_head = 0;
  bit stop_before_head = 0;
  int head_cycle = -1;
  bit stop_before_last = 0;
  int last_cycle = -1;
  bit stop_before_trailer = 0;
  int trailer_cycle = -1;
  int errors = 0;
  int words = 0;

  // events as received, the cycle of each last word and the cycles in which H0, H1 and T1 first showed
  bit [31:0] events[$][$];
  int done_cycles[$];
  int h0_cycles[$];
  int h1_cycles[$];
  int t1_cycles[$];
  bit [31:0] current[$];
  int h0_cycle;
  int h1_cycle;
  int t1_cycle;

  logic [31:0] held_data;
  logic held_last;
  logic held;

  initial begin
    o_ready  = 0;
    h0_cycle = -1;
    h1_cycle = -1;
    t1_cycle = -1;
  end

  // ready for the next cycle of a link stopped before the trailer
  function automatic bit trailer_ready();
    if (o_ready || i_valid !== 1'b1) return 0;
    if (i_last === 1'b1) return last_cycle >= 0 && i_cycle + 1 >= last_cycle;
    if (i_data[31:16] == 16'hE000 && i_data[15:0] == 16'(current.size() + 2))
      return trailer_cycle >= 0 && i_cycle + 1 >= trailer_cycle;
    return 1;
  endfunction

  // drop a partly received event when the block is reset
  function automatic void restart();
    current.delete();
    held = 0;
    h0_cycle = -1;
    h1_cycle = -1;
    t1_cycle = -1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (i_valid === 1'b1) begin
        errors++;
        $display("ERROR link: o_daq_valid high in reset at cycle %0d", i_cycle);
      end
      restart();
    end else begin
      if (i_valid !== 1'b0 && i_valid !== 1'b1) begin
        errors++;
        $display("ERROR link: o_daq_valid unknown at cycle %0d", i_cycle);
      end
      if (held && (i_valid !== 1'b1 || i_data !== held_data || i_last !== held_last)) begin
        errors++;
        $display("ERROR link: word changed or withdrawn while stalled at cycle %0d", i_cycle);
      end
      held = 0;
      if (i_valid === 1'b1 && current.size() == 0 && h0_cycle < 0) h0_cycle = i_cycle;
      if (i_valid === 1'b1 && current.size() == 1 && h1_cycle < 0) h1_cycle = i_cycle;
      if (i_valid === 1'b1 && i_last === 1'b1 && t1_cycle < 0) t1_cycle = i_cycle;
      if (i_valid === 1'b1 && o_ready) begin
        current.push_back(i_data);
        words++;
        if (i_last === 1'b1) begin
          events.push_back(current);
          done_cycles.push_back(i_cycle);
          h0_cycles.push_back(h0_cycle);
          h1_cycles.push_back(h1_cycle);
          t1_cycles.push_back(t1_cycle);
          current.delete();
          h0_cycle = -1;
          h1_cycle = -1;
          t1_cycle = -1;
          stop_before_trailer = 0;
        end
      end else if (i_valid === 1'b1) begin
        held = 1;
        held_data = i_data;
        held_last = i_last;
      end
    end
    // A held link accepts H0 and then stalls on H1. A link stopped before the head takes H0 only in
    // head_cycle, and one stopped before the last word keeps a T1 that it did not take at once until
    // last_cycle. A link stopped before the trailer takes a word only after it has shown for a cycle,
    // so it never misses T0 (known by its word count), keeps T0 until trailer_cycle and T1 until
    // last_cycle, and stops once T1 is taken.
    if (stop_before_trailer) o_ready <= trailer_ready();
    else if (hold_after_head && current.size() == 1) o_ready <= 1'b0;
    else if (stop_before_head && current.size() == 0) o_ready <= (i_cycle + 1 == head_cycle);
    else if (stop_before_last && i_valid === 1'b1 && i_last === 1'b1 && !o_ready)
      o_ready <= (i_cycle + 1 == last_cycle);
    else o_ready <= ($urandom_range(99, 0) < ready_percent);
  end

endmodule
