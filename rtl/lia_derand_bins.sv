module lia_derand_bins
  import lia_pkg::*;
#(
    parameter int NUM_SLICES = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int ROW_BITS = NUM_SLICES * ROW_SLICE_BITS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic         [     PHASE_W-1:0] i_phase,
    // copy side
    input  logic                            i_copy,
    input  logic         [  BIN_ADDR_W-1:0] i_copy_slot,
    input  logic         [    ROW_BITS-1:0] i_row,
    input  lct_word_t                       i_lct,
    output logic         [    BIN_ADDR_W:0] o_fill_ptr,
    // readout side
    input  logic         [  BIN_ADDR_W-1:0] i_sum_bin,
    output bin_summary_t                    o_sum,
    input  logic                            i_lct_rd_req,
    input  logic         [  BIN_ADDR_W-1:0] i_lct_rd_bin,
    output logic                            o_lct_rd_valid,
    output lct_word_t                       o_lct_rd_data,
    input  logic                            i_hit_rd_req,
    input  logic         [  BIN_ADDR_W-1:0] i_hit_rd_bin,
    output logic                            o_hit_rd_valid,
    output logic         [NUM_CHANNELS-1:0] o_hit_rd_data
);

  localparam int HIT_WORDS = BIN_DEPTH * ROWS_PER_BX;
  localparam int ROW_W = $clog2(ROWS_PER_BX);
  localparam int PTR_W = BIN_ADDR_W + 1;

  // phase schedule, rows in consecutive phases
  localparam logic [PHASE_W-1:0] HIT_WRITE_PHASE = 3'd7;
  localparam logic [PHASE_W-1:0] HIT_READ_PHASE = 3'd3;
  localparam logic [PHASE_W-1:0] LCT_WRITE_PHASE = 3'd7;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS_PER_BX - 1);
  localparam logic [PHASE_W-1:0] LAST_READ_PHASE = HIT_READ_PHASE + PHASE_W'(LAST_ROW);
  localparam logic [PHASE_W-1:0] FILL_PHASE = HIT_WRITE_PHASE + PHASE_W'(LAST_ROW);

  logic [PHASE_W-1:0] write_offset;
  logic [PHASE_W-1:0] read_offset;
  logic write_window;
  logic read_window;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;

  logic hit_write;
  logic hit_read;
  logic hit_en;
  logic [$clog2(HIT_WORDS)-1:0] hit_addr;
  logic [ROW_BITS-1:0] hit_rdata;
  logic hit_wait_r;
  logic hit_active_r;
  logic [BIN_ADDR_W-1:0] hit_bin_r;
  logic hit_read_r;
  logic [ROW_W-1:0] hit_row_r;

  logic lct_write;
  logic lct_read;
  logic lct_en;
  logic [BIN_ADDR_W-1:0] lct_addr;
  lct_word_t lct_rdata;
  logic lct_wait_r;
  logic [BIN_ADDR_W-1:0] lct_bin_r;
  logic lct_read_r;

  logic [MAX_SLICES-1:0] row_slices;
  logic [MAX_SLICES-1:0] slice_acc_nxt;
  logic [MAX_SLICES-1:0] slice_acc_r;
  bin_summary_t summary_r[BIN_DEPTH];

  logic fill;
  logic [PTR_W-1:0] fill_ptr_q;

  // row schedule
  assign write_offset = i_phase - HIT_WRITE_PHASE;
  assign read_offset = i_phase - HIT_READ_PHASE;
  assign write_window = !write_offset[PHASE_W-1];
  assign read_window = !read_offset[PHASE_W-1];
  assign write_row = write_offset[ROW_W-1:0];
  assign read_row = read_offset[ROW_W-1:0];

  // hit read request, served in the next read window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_wait_r   <= 1'b0;
      hit_active_r <= 1'b0;
    end else begin
      if (i_hit_rd_req) begin
        hit_wait_r <= 1'b1;
      end else if (hit_wait_r && i_phase == HIT_READ_PHASE) begin
        hit_wait_r <= 1'b0;
      end
      if (hit_wait_r && i_phase == HIT_READ_PHASE) begin
        hit_active_r <= 1'b1;
      end else if (i_phase == LAST_READ_PHASE) begin
        hit_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hit_rd_req) begin
      hit_bin_r <= i_hit_rd_bin;
    end
  end

  // hit buffer
  assign hit_write = write_window && i_copy;
  assign hit_read = read_window && (i_phase == HIT_READ_PHASE ? hit_wait_r : hit_active_r);
  assign hit_en = hit_write || hit_read;
  assign hit_addr = write_window ? {i_copy_slot, write_row} : {hit_bin_r, read_row};

  lia_ram_sp #(
      .WORDS(HIT_WORDS),
      .BITS (ROW_BITS)
  ) u_hit_ram (
      .i_clk(i_clk),
      .i_en(hit_en),
      .i_we(hit_write),
      .i_addr(hit_addr),
      .i_wdata(i_row),
      .o_rdata(hit_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_read_r <= 1'b0;
      hit_row_r <= '0;
      o_hit_rd_valid <= 1'b0;
    end else begin
      hit_read_r <= hit_read;
      hit_row_r <= read_row;
      o_hit_rd_valid <= hit_read_r && hit_row_r == LAST_ROW;
    end
  end

  // rows back into channel order
  always_ff @(posedge i_clk) begin
    if (hit_read_r) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        o_hit_rd_data[s*SLICE_CHANNELS+int'(hit_row_r)*ROW_SLICE_BITS+:ROW_SLICE_BITS] <=
            hit_rdata[s*ROW_SLICE_BITS+:ROW_SLICE_BITS];
      end
    end
  end

  // lct read request, served in the next cycle outside the write phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lct_wait_r <= 1'b0;
    end else if (i_lct_rd_req) begin
      lct_wait_r <= 1'b1;
    end else if (lct_read) begin
      lct_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lct_rd_req) begin
      lct_bin_r <= i_lct_rd_bin;
    end
  end

  // lct buffer
  assign lct_write = (i_phase == LCT_WRITE_PHASE) && i_copy;
  assign lct_read = lct_wait_r && (i_phase != LCT_WRITE_PHASE);
  assign lct_en = lct_write || lct_read;
  assign lct_addr = lct_write ? i_copy_slot : lct_bin_r;

  lia_ram_sp #(
      .WORDS(BIN_DEPTH),
      .BITS ($bits(lct_word_t))
  ) u_lct_ram (
      .i_clk(i_clk),
      .i_en(lct_en),
      .i_we(lct_write),
      .i_addr(lct_addr),
      .i_wdata(i_lct),
      .o_rdata(lct_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lct_read_r <= 1'b0;
      o_lct_rd_valid <= 1'b0;
    end else begin
      lct_read_r <= lct_read;
      o_lct_rd_valid <= lct_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lct_read_r) begin
      o_lct_rd_data <= lct_rdata;
    end
  end

  // slice summary, gathered as the rows are written
  always_comb begin
    row_slices = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      row_slices[s] = |i_row[s*ROW_SLICE_BITS+:ROW_SLICE_BITS];
    end
  end

  assign slice_acc_nxt = (write_row == '0 ? '0 : slice_acc_r) | row_slices;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_acc_r <= '0;
    end else if (hit_write) begin
      slice_acc_r <= slice_acc_nxt;
    end
  end

  // summary flops are written before the descriptor that covers them turns valid
  assign fill = (i_phase == FILL_PHASE) && i_copy;

  always_ff @(posedge i_clk) begin
    if (fill) begin
      summary_r[i_copy_slot] <= '{
          lct_present: i_lct.lct0.valid || i_lct.lct1.valid,
          slice_hits: slice_acc_nxt
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sum <= '0;
    end else begin
      o_sum <= summary_r[i_sum_bin];
    end
  end

  // corrections of readout pointers are not configuration upsets and are not counted
  /* verilator lint_off UNUSEDSIGNAL */
  logic fill_ptr_upset;
  /* verilator lint_on UNUSEDSIGNAL */

  // bins completely written
  logic [2:0][PTR_W-1:0] fill_ptr_vote;
  logic [2:0][PTR_W-1:0] fill_ptr_d;

  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign fill_ptr_d[k] = fill_ptr_vote[k] + PTR_W'(1'b1);
  end

  lia_tmr_reg #(
      .WIDTH(PTR_W),
      .RESET_VALUE('0)
  ) u_fill_ptr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load({3{fill}}),
      .i_d(fill_ptr_d),
      .o_q(fill_ptr_q),
      .o_vote(fill_ptr_vote),
      .o_mismatch(fill_ptr_upset)
  );

  assign o_fill_ptr = fill_ptr_q;

`ifndef SYNTHESIS
  logic hit_outstanding_r;
  logic lct_outstanding_r;
  logic [1:0] live_r;

  // Checks that look back are off at a reset edge and at the edge after it. The simulator
  // evaluates the disable condition after the edge, when a reset one edge long is already over,
  // and the values sampled at the next edge still predate the reset.
  always_ff @(posedge i_clk) begin
    live_r <= {live_r[0], i_rst_n};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_outstanding_r <= 1'b0;
      lct_outstanding_r <= 1'b0;
    end else begin
      if (i_hit_rd_req) begin
        hit_outstanding_r <= 1'b1;
      end else if (hit_read_r && hit_row_r == LAST_ROW) begin
        hit_outstanding_r <= 1'b0;
      end
      if (i_lct_rd_req) begin
        lct_outstanding_r <= 1'b1;
      end else if (lct_read_r) begin
        lct_outstanding_r <= 1'b0;
      end
    end
  end

  a_hit_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hit_rd_req |-> !hit_outstanding_r);

  a_lct_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lct_rd_req |-> !lct_outstanding_r);

  a_hit_write_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_write |-> write_window);

  a_hit_read_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_read |-> read_window);

  a_hit_phases_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_window && read_window));

  a_lct_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lct_write && lct_read));

  a_lct_write_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lct_write |-> i_phase == LCT_WRITE_PHASE);

  a_hit_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_hit_rd_req |-> ##[6:13] o_hit_rd_valid);

  a_lct_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || live_r != '1)
      i_lct_rd_req |-> ##[3:4] o_lct_rd_valid);
`endif

endmodule
