module lia_cfg_clear #(
    parameter  int                       OFFSET_W    = 5,
    parameter  logic [             15:0] BASE        = '0,
    parameter  int                       UPSET       = 0,
    // cycles from the apply to the clears but that of CNT_UPSET, LATE_DELAY for the offsets in LATE
    parameter  int                       DELAY       = 0,
    parameter  int                       LATE_DELAY  = 0,
    parameter  logic [(1<<OFFSET_W)-1:0] LATE        = '0,
    localparam int                       NUM_OFFSETS = 1 << OFFSET_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_apply,
    input  logic [           15:0] i_addr,
    output logic [NUM_OFFSETS-1:0] o_clear
);

  // a correction reaches its counter three cycles after it happens, so the clear of CNT_UPSET is
  // delayed alike and removes the corrections up to and including the cycle of the write
  localparam int UPSET_DELAY = 3;
  localparam int MAX_DELAY = (LATE_DELAY > DELAY) ? LATE_DELAY : DELAY;

  logic [NUM_OFFSETS-1:0] clear;
  logic [MAX_DELAY:0] apply;
  logic hit;
  logic late;
  logic upset_clear;
  logic [UPSET_DELAY-1:0] upset_clear_r;

  // A late clear decodes the address in its own cycle, so the address must hold from the apply
  // until then.
  assign apply[0] = i_apply;

  if (MAX_DELAY > 0) begin : g_late
    logic [MAX_DELAY:1] apply_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        apply_r <= '0;
      end else begin
        apply_r <= apply[MAX_DELAY-1:0];
      end
    end

    assign apply[MAX_DELAY:1] = apply_r;
  end

  // clear by any write to the counter's address
  assign hit = (i_addr[15:OFFSET_W] == BASE[15:OFFSET_W]);
  assign late = LATE[i_addr[OFFSET_W-1:0]];
  assign upset_clear = i_apply && hit && (i_addr[OFFSET_W-1:0] == OFFSET_W'(UPSET));

  always_comb begin
    clear = '0;
    if (hit) begin
      clear[i_addr[OFFSET_W-1:0]] = (late && apply[LATE_DELAY]) || (!late && apply[DELAY]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upset_clear_r <= '0;
    end else begin
      upset_clear_r <= {upset_clear_r[UPSET_DELAY-2:0], upset_clear};
    end
  end

  always_comb begin
    o_clear = clear;
    o_clear[UPSET] = upset_clear_r[UPSET_DELAY-1];
  end

`ifndef SYNTHESIS
  a_clear_only_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |clear |-> |apply);
`endif

endmodule
