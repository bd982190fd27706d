module lia_clct_input_sample
  import lia_common_pkg::*;
  import lia_clct_pkg::*;
#(
    parameter  int WIDTH  = CFEB_LINES,
    localparam int STAGES = 2 ** BX_DELAY_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [     WIDTH-1:0] i_comparator,
    input  logic [   PHASE_W-1:0] i_phase,
    input  logic [   PHASE_W-1:0] i_sample_phase,
    input  logic [BX_DELAY_W-1:0] i_bx_delay,
    output logic [     WIDTH-1:0] o_bits,
    output logic                  o_real,
    output logic                  o_phase_changed,
    output logic [    PHASES-1:0] o_transitions
);

  localparam logic [PHASE_W-1:0] LATCH_PHASE = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] SHIFT_PHASE = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] SYNC_LATENCY = PHASE_W'(2);

  logic [WIDTH-1:0] sample;
  logic [WIDTH-1:0] previous_r;
  logic [PHASE_W-1:0] sample_phase_r;
  logic phase_changed_r;
  logic phase_known_r;
  logic [WIDTH-1:0] capture_r;
  logic capture_changed_r;
  logic [STAGES-1:0][WIDTH-1:0] delay_r;
  logic [STAGES-1:0] real_r;
  logic [STAGES-1:0] changed_r;
  logic armed_r;
  logic [PHASES-1:0] transitions_r;
  logic capture;
  logic shift;
  logic changed;
  logic [PHASE_W-1:0] sample_of_cycle;

  lia_sync #(
      .WIDTH(WIDTH)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_comparator),
      .o_sync (sample)
  );

  // the synchronizer shows pin sample t in cycle t + 2
  assign sample_of_cycle = i_phase - SYNC_LATENCY;
  assign capture = (sample_of_cycle == sample_phase_r);
  assign shift = (i_phase == SHIFT_PHASE);

  // sample phase of the bx whose bit is taken, and whether it differs from that of the bx before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_phase_r  <= '0;
      phase_changed_r <= 1'b0;
      phase_known_r   <= 1'b0;
    end else if (i_phase == LATCH_PHASE) begin
      sample_phase_r  <= i_sample_phase;
      phase_changed_r <= phase_known_r && (i_sample_phase != sample_phase_r);
      phase_known_r   <= 1'b1;
    end
  end

  // capture and bx delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= '0;
      capture_changed_r <= 1'b0;
      delay_r <= '0;
      real_r <= '0;
      changed_r <= '0;
      armed_r <= 1'b0;
    end else begin
      if (capture) begin
        capture_r <= sample;
        capture_changed_r <= phase_changed_r;
      end
      if (shift) begin
        delay_r <= {delay_r[STAGES-2:0], capture_r};
        changed_r <= {changed_r[STAGES-2:0], capture_changed_r};
        real_r <= {real_r[STAGES-2:0], armed_r};
        armed_r <= 1'b1;
      end
    end
  end

  assign o_bits = delay_r[i_bx_delay];
  assign o_real = real_r[i_bx_delay];
  assign o_phase_changed = changed_r[i_bx_delay];

  // transitions by sample phase
  assign changed = |(sample ^ previous_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_r <= '0;
      transitions_r <= '0;
    end else begin
      previous_r <= sample;
      transitions_r <= changed ? (PHASES'(1) << sample_of_cycle) : '0;
    end
  end

  assign o_transitions = transitions_r;

`ifndef SYNTHESIS
  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  a_transitions_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(transitions_r));

  a_changed_is_real :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (changed_r & ~real_r) == '0);

  a_real_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (real_r & (real_r + STAGES'(1))) == '0);

  a_delay_shift_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1) (delay_r != $past(
      delay_r
  )) |-> (i_phase == PHASE_W'(3)));
`endif

endmodule
