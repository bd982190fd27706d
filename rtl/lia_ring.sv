module lia_ring
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int ROW_BITS = NUM_SLICES * ROW_SLICE_BITS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic      [     PHASE_W-1:0] i_phase,
    input  logic      [   BX_FREE_W-1:0] i_bx_free,
    input  logic      [NUM_CHANNELS-1:0] i_hits,
    input  lct_word_t                    i_lct,
    input  logic      [   BX_FREE_W-1:0] i_lct_bx_free,
    input  logic                         i_copy,
    input  logic                         i_bin_valid,
    input  logic                         i_bin_bypass,
    input  logic      [   BX_FREE_W-1:0] i_bin,
    output logic      [    ROW_BITS-1:0] o_row,
    output lct_word_t                    o_lct
);

  localparam int HIT_WORDS = RING_DEPTH * ROWS_PER_BX;
  localparam int ROW_W = $clog2(ROWS_PER_BX);

  // phase schedule, rows in consecutive phases
  localparam logic [PHASE_W-1:0] HIT_WRITE_PHASE = 3'd1;
  localparam logic [PHASE_W-1:0] HIT_READ_PHASE = 3'd5;
  localparam logic [PHASE_W-1:0] HIT_CAPTURE_PHASE = HIT_READ_PHASE + 3'd1;
  localparam logic [PHASE_W-1:0] LCT_WRITE_PHASE = 3'd1;
  localparam logic [PHASE_W-1:0] LCT_CLEAR_PHASE = 3'd3;
  localparam logic [PHASE_W-1:0] LCT_READ_PHASE = 3'd5;
  localparam logic [PHASE_W-1:0] LCT_CAPTURE_PHASE = LCT_READ_PHASE + 3'd1;
  localparam logic [BX_FREE_W-1:0] HIT_WRITE_AGE = 10'd2;

  typedef struct packed {
    logic      lap;
    lct_word_t word;
  } history_t;

  logic [PHASE_W-1:0] write_offset;
  logic [PHASE_W-1:0] read_offset;
  logic write_window;
  logic read_window;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] capture_row;
  logic [BX_FREE_W-1:0] write_bx;

  logic hit_en;
  logic hit_we;
  logic [$clog2(HIT_WORDS)-1:0] hit_addr;
  logic [ROW_BITS-1:0] hit_wdata;
  logic [ROW_BITS-1:0] hit_rdata;
  logic hit_pick;
  logic hit_read;
  logic hit_read_r;
  logic hit_bypass;
  logic hit_bypass_r;
  logic [ROW_BITS-1:0] bypass_row;
  logic capture_window_r;

  logic lct_write;
  logic lct_clear;
  logic lct_read;
  logic lct_read_r;
  logic lct_en;
  logic lct_we;
  logic [RING_ADDR_W-1:0] lct_addr;
  history_t lct_wdata;
  history_t lct_rdata;

  // row schedule
  assign write_offset = i_phase - HIT_WRITE_PHASE;
  assign read_offset = i_phase - HIT_READ_PHASE;
  assign write_window = !write_offset[PHASE_W-1];
  assign read_window = !read_offset[PHASE_W-1];
  assign write_row = write_offset[ROW_W-1:0];
  assign read_row = read_offset[ROW_W-1:0];
  assign capture_row = ROW_W'(i_phase - HIT_CAPTURE_PHASE);

  // hits of BX b are on i_hits from phase 5 of BX b+1 to phase 4 of BX b+2
  assign write_bx = i_bx_free - HIT_WRITE_AGE;

  // row of the hit vector, 24 bits of every slice
  function automatic logic [ROW_BITS-1:0] hit_row(input logic [NUM_CHANNELS-1:0] hits,
                                                  input logic [ROW_W-1:0] row);
    logic [ROW_BITS-1:0] picked;
    for (int s = 0; s < NUM_SLICES; s++) begin
      picked[s*ROW_SLICE_BITS+:ROW_SLICE_BITS] =
          hits[s*SLICE_CHANNELS+int'(row)*ROW_SLICE_BITS+:ROW_SLICE_BITS];
    end
    return picked;
  endfunction

  assign hit_wdata = hit_row(i_hits, write_row);

  // A bin read one BX after its own is taken from the hit vector, because its hits reach the ring only
  // in the next BX. The vector holds them until phase 4 of that BX, after the last capture.
  assign bypass_row = hit_row(i_hits, capture_row);

  // hit ring
  assign hit_pick = read_window && i_copy && i_bin_valid;
  assign hit_read = hit_pick && !i_bin_bypass;
  assign hit_bypass = hit_pick && i_bin_bypass;
  assign hit_we = write_window;
  assign hit_en = write_window || hit_read;
  assign hit_addr = write_window ? {write_bx[RING_ADDR_W-1:0], write_row} :
                                   {i_bin[RING_ADDR_W-1:0], read_row};

  lia_ram_sp #(
      .WORDS(HIT_WORDS),
      .BITS (ROW_BITS)
  ) u_hit_ram (
      .i_clk(i_clk),
      .i_en(hit_en),
      .i_we(hit_we),
      .i_addr(hit_addr),
      .i_wdata(hit_wdata),
      .o_rdata(hit_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_read_r <= 1'b0;
      hit_bypass_r <= 1'b0;
      capture_window_r <= 1'b0;
    end else begin
      hit_read_r <= hit_read;
      hit_bypass_r <= hit_bypass;
      capture_window_r <= read_window;
    end
  end

  // a bin from before reset was never written and reads as zero
  always_ff @(posedge i_clk) begin
    if (capture_window_r) begin
      if (hit_bypass_r) begin
        o_row <= bypass_row;
      end else begin
        o_row <= hit_read_r ? hit_rdata : '0;
      end
    end
  end

  // lct history
  // Every entry is cleared two BX after its own BX, before its word can be stored, so an entry skipped
  // by a drift delay change reads as zero in every lap. A bin taken from the hit vector precedes its
  // word and is not read.
  assign lct_write = (i_phase == LCT_WRITE_PHASE);
  assign lct_clear = (i_phase == LCT_CLEAR_PHASE);
  assign lct_read = (i_phase == LCT_READ_PHASE) && i_copy && i_bin_valid && !i_bin_bypass;
  assign lct_en = lct_write || lct_clear || lct_read;
  assign lct_we = lct_write || lct_clear;

  always_comb begin
    lct_addr  = i_bin[RING_ADDR_W-1:0];
    lct_wdata = '0;
    if (lct_write) begin
      lct_addr = i_lct_bx_free[RING_ADDR_W-1:0];
      lct_wdata.lap = i_lct_bx_free[BX_FREE_W-1];
      lct_wdata.word = i_lct;
    end else if (lct_clear) begin
      lct_addr = write_bx[RING_ADDR_W-1:0];
      lct_wdata.lap = write_bx[BX_FREE_W-1];
    end
  end

  lia_ram_sp #(
      .WORDS(RING_DEPTH),
      .BITS ($bits(history_t))
  ) u_lct_ram (
      .i_clk(i_clk),
      .i_en(lct_en),
      .i_we(lct_we),
      .i_addr(lct_addr),
      .i_wdata(lct_wdata),
      .o_rdata(lct_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lct_read_r <= 1'b0;
    end else begin
      lct_read_r <= lct_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lct <= '0;
    end else if (i_phase == LCT_CAPTURE_PHASE) begin
      o_lct <= (lct_read_r && lct_rdata.lap == i_bin[BX_FREE_W-1]) ? lct_rdata.word : '0;
    end
  end

`ifndef SYNTHESIS
  a_hit_write_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_en && hit_we |-> write_window);

  a_hit_read_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_en && !hit_we |-> read_window);

  a_hit_phases_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_window && read_window));

  a_lct_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {lct_write, lct_clear, lct_read}
  ));

  a_lct_read_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lct_en && !lct_we |-> i_phase == LCT_READ_PHASE);

  a_bin_stable_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_phase
  ) != 3'd4 |-> $stable(
      i_bin
  ));

  a_hit_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_read |-> (i_bx_free - i_bin) >= HIT_WRITE_AGE);

  a_bypass_bin_on_hit_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_bypass |-> i_bin == write_bx + BX_FREE_W'(i_phase != '0));

  a_bypass_without_ram_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_bypass |-> !(hit_en && !hit_we));

  a_bypass_row_captured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_bypass_r && capture_window_r |=> o_row == $past(
      bypass_row
  ));

  a_bypass_no_lct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase == LCT_CAPTURE_PHASE && i_copy && i_bin_bypass |=> o_lct == '0);

  a_lct_read_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lct_read |-> (i_bx_free - i_bin) >= HIT_WRITE_AGE);

  a_lct_word_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lct_write && i_lct != '0 |-> (i_bx_free - i_lct_bx_free) > HIT_WRITE_AGE);
`endif

endmodule
