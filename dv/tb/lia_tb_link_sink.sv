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
  int errors = 0;
  int words = 0;

  // events as received, and the cycle of each last word
  bit [31:0] events[$][$];
  int done_cycles[$];
  bit [31:0] current[$];

  logic [31:0] held_data;
  logic held_last;
  logic held;

  initial o_ready = 0;

  // drop a partly received event when the block is reset
  function automatic void restart();
    current.delete();
    held = 0;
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
      if (i_valid === 1'b1 && o_ready) begin
        current.push_back(i_data);
        words++;
        if (i_last === 1'b1) begin
          events.push_back(current);
          done_cycles.push_back(i_cycle);
          current.delete();
        end
      end else if (i_valid === 1'b1) begin
        held = 1;
        held_data = i_data;
        held_last = i_last;
      end
    end
    o_ready <= ($urandom_range(99, 0) < ready_percent);
  end

endmodule
