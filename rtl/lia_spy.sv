module lia_spy
  import lia_pkg::*;
  import lia_reg_pkg::*;
#(
    parameter int NUM_SLICES = 7,
    localparam int NUM_CHANNELS = NUM_SLICES * SLICE_CHANNELS,
    localparam int SLOT_W = $clog2(SPY_BX),
    localparam int WORD_W = 5
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic      [     PHASE_W-1:0] i_phase,
    // the shared records are read field by field
    /* verilator lint_off UNUSEDSIGNAL */
    input  bx_rec_t                      i_bx_rec,
    input  cfg_t                         i_cfg,
    input  logic                         i_arm,
    input  logic      [NUM_CHANNELS-1:0] i_raw_edges,
    input  lct_word_t                    i_lct,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [   BX_FREE_W-1:0] i_lct_bx_free,
    // status
    output logic                         o_armed,
    output logic                         o_done,
    output logic      [      SLOT_W-1:0] o_trigger_slot,
    output logic      [      SLOT_W-1:0] o_next_slot,
    // word read, answered within 10 cycles
    input  logic                         i_rd_req,
    input  logic      [      SLOT_W-1:0] i_rd_slot,
    input  logic      [      WORD_W-1:0] i_rd_word,
    output logic                         o_rd_valid,
    output logic      [            31:0] o_rd_data
);

  localparam int ROW_BITS = NUM_SLICES * ROW_SLICE_BITS;
  localparam int ROW_W = $clog2(ROWS_PER_BX);
  localparam int ADDR_W = SLOT_W + ROW_W;
  localparam int SLICE_W = $clog2(MAX_SLICES);
  localparam int NUM_WORDS = NUM_SLICES * LIA_CHANNEL_WORDS_PER_SLICE;

  // E(m) is on i_raw_edges from phase 5 of bx m+1 to phase 4 of m+2 and i_bx_rec
  // describes bx m from phase 4 to phase 3, so the decision is taken in phase 5 and
  // the four rows are loaded into the port register in phases 6, 7, 0 and 1
  localparam logic [PHASE_W-1:0] DECIDE_PHASE = PHASE_W'(5);
  localparam logic [PHASE_W-1:0] LCT_PHASE = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] WRITE_FIRST_PHASE = PHASE_W'(6);
  localparam logic [PHASE_W-1:0] WRITE_LAST_PHASE = PHASE_W'(1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS_PER_BX - 1);

  // the two reads of a word start in phase 2, 3 or 4 and never meet a write
  localparam logic [PHASE_W-1:0] READ_FIRST_PHASE = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] READ_LAST_PHASE = PHASE_W'(4);

  typedef enum logic [1:0] {
    SPY_IDLE  = 2'd0,
    SPY_ARMED = 2'd1,
    SPY_DONE  = 2'd2
  } spy_state_e;

  spy_state_e state_r;
  logic skip_r;
  logic first_r;
  logic triggered_r;
  logic [BX_FREE_W-1:0] trigger_bx_r;
  logic last_r;
  logic [SLOT_W-1:0] next_slot_r;

  logic decide;
  logic bxn_match;
  logic trigger_now;
  logic [BX_FREE_W-1:0] trigger_bx;
  logic [BX_FREE_W-1:0] distance;
  logic past_stop;
  logic last_bx;

  logic wr_active_r;
  logic [ROW_W-1:0] wr_row_r;
  logic [SLOT_W-1:0] wr_slot_r;
  logic [ROW_BITS-1:0] wr_row_data;

  logic rd_issue;
  logic rd_pending_r;
  logic rd_second_r;
  logic rd_low_r;
  logic rd_high_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic [1:0] rd_part;
  logic [SLICE_W-1:0] rd_slice;
  logic [1:0] rd_part_r;
  logic [SLICE_W-1:0] rd_slice_r;
  logic [ROW_SLICE_BITS-1:0] rd_chunk;
  logic [ROW_SLICE_BITS-1:0] rd_low_chunk_r;
  logic [31:0] rd_data_r;
  logic rd_valid_r;

  logic ram_en_r;
  logic ram_we_r;
  logic [ADDR_W-1:0] ram_addr_r;
  logic [ROW_BITS-1:0] ram_wdata_r;
  logic [ROW_BITS-1:0] ram_rdata;

  // capture control
  assign decide = (state_r == SPY_ARMED) && (i_phase == DECIDE_PHASE) && !skip_r && !i_arm;
  assign bxn_match = (i_cfg.spy_trigger == SPY_BXN_MATCH) && (i_bx_rec.bxn == i_cfg.spy_bxn);
  assign trigger_now = triggered_r || bxn_match;
  assign trigger_bx = triggered_r ? trigger_bx_r : i_bx_rec.bx_free;
  assign distance = i_bx_rec.bx_free - trigger_bx;

  // a trigger bx already past at the first decision still stores the arm bx
  assign past_stop = trigger_now && (distance > BX_FREE_W'(i_cfg.spy_post)) && !first_r;
  assign last_bx = trigger_now && (distance >= BX_FREE_W'(i_cfg.spy_post));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SPY_IDLE;
      skip_r <= 1'b0;
      first_r <= 1'b0;
      triggered_r <= 1'b0;
      trigger_bx_r <= '0;
      last_r <= 1'b0;
      next_slot_r <= '0;
    end else if (i_arm) begin
      // the arm pulse comes in phase 0 of bx k, and E(k-1) is still to be stored then
      state_r <= SPY_ARMED;
      skip_r <= 1'b1;
      first_r <= 1'b1;
      last_r <= 1'b0;
      triggered_r <= 1'b0;
      if (i_cfg.spy_trigger == SPY_IMMEDIATE) begin
        triggered_r  <= 1'b1;
        trigger_bx_r <= i_bx_rec.bx_free + BX_FREE_W'(2'd2);
      end else if (i_cfg.spy_trigger == SPY_NEXT_LCT && i_lct.lct0.valid) begin
        triggered_r  <= 1'b1;
        trigger_bx_r <= i_lct_bx_free;
      end
    end else begin
      case (state_r)
        SPY_IDLE, SPY_DONE: begin
        end
        SPY_ARMED: begin
          if (i_phase == DECIDE_PHASE) begin
            skip_r <= 1'b0;
          end
          if (!triggered_r && i_phase == LCT_PHASE && i_cfg.spy_trigger == SPY_NEXT_LCT
              && i_lct.lct0.valid) begin
            triggered_r  <= 1'b1;
            trigger_bx_r <= i_lct_bx_free;
          end
          if (decide) begin
            first_r <= 1'b0;
            if (bxn_match && !triggered_r) begin
              triggered_r  <= 1'b1;
              trigger_bx_r <= i_bx_rec.bx_free;
            end
            if (past_stop) begin
              state_r <= SPY_DONE;
            end else begin
              next_slot_r <= i_bx_rec.bx_free[SLOT_W-1:0] + SLOT_W'(1'b1);
              last_r <= last_bx;
            end
          end
          if (last_r && wr_active_r && wr_row_r == LAST_ROW) begin
            state_r <= SPY_DONE;
            last_r  <= 1'b0;
          end
        end
        default: begin
          state_r <= SPY_IDLE;
        end
      endcase
    end
  end

  // row writer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_active_r <= 1'b0;
      wr_row_r <= '0;
      wr_slot_r <= '0;
    end else if (decide && !past_stop) begin
      wr_active_r <= 1'b1;
      wr_row_r <= '0;
      wr_slot_r <= i_bx_rec.bx_free[SLOT_W-1:0];
    end else if (wr_active_r) begin
      wr_row_r <= wr_row_r + ROW_W'(1'b1);
      if (wr_row_r == LAST_ROW) begin
        wr_active_r <= 1'b0;
      end
    end
  end

  // row r holds bits [24r +: 24] of every slice, slice s at [24s +: 24]
  always_comb begin
    wr_row_data = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int r = 0; r < ROWS_PER_BX; r++) begin
        if (int'(wr_row_r) == r) begin
          wr_row_data[ROW_SLICE_BITS*s+:ROW_SLICE_BITS] =
              i_raw_edges[SLICE_CHANNELS*s+ROW_SLICE_BITS*r+:ROW_SLICE_BITS];
        end
      end
    end
  end

  // word w is part w mod 3 of slice w / 3, and spans rows part and part+1
  always_comb begin
    rd_part  = '0;
    rd_slice = '0;
    for (int w = 0; w < NUM_WORDS; w++) begin
      if (int'(i_rd_word) == w) begin
        rd_part  = 2'(unsigned'(w % LIA_CHANNEL_WORDS_PER_SLICE));
        rd_slice = SLICE_W'(unsigned'(w / LIA_CHANNEL_WORDS_PER_SLICE));
      end
    end
  end

  // word reads
  assign rd_issue = rd_pending_r && (i_phase >= READ_FIRST_PHASE) && (i_phase <= READ_LAST_PHASE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      rd_second_r <= 1'b0;
      rd_low_r <= 1'b0;
      rd_high_r <= 1'b0;
      rd_slot_r <= '0;
      rd_part_r <= '0;
      rd_slice_r <= '0;
    end else begin
      if (i_rd_req) begin
        rd_pending_r <= 1'b1;
        rd_slot_r <= i_rd_slot;
        rd_part_r <= rd_part;
        rd_slice_r <= rd_slice;
      end else if (rd_issue) begin
        rd_pending_r <= 1'b0;
      end
      rd_second_r <= rd_issue;
      rd_low_r <= rd_second_r;
      rd_high_r <= rd_low_r;
    end
  end

  always_comb begin
    rd_chunk = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (int'(rd_slice_r) == s) begin
        rd_chunk = ram_rdata[ROW_SLICE_BITS*s+:ROW_SLICE_BITS];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_low_chunk_r <= '0;
      rd_data_r <= '0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_high_r;
      if (rd_low_r) begin
        rd_low_chunk_r <= rd_chunk;
      end
      if (rd_high_r) begin
        case (rd_part_r)
          2'd0: rd_data_r <= {rd_chunk[7:0], rd_low_chunk_r};
          2'd1: rd_data_r <= {rd_chunk[15:0], rd_low_chunk_r[23:8]};
          default: rd_data_r <= {rd_chunk, rd_low_chunk_r[23:16]};
        endcase
      end
    end
  end

  // ram port, writes and reads use disjoint phases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= 1'b0;
      ram_we_r <= 1'b0;
      ram_addr_r <= '0;
      ram_wdata_r <= '0;
    end else begin
      ram_en_r <= wr_active_r || rd_issue || rd_second_r;
      ram_we_r <= wr_active_r;
      ram_wdata_r <= wr_row_data;
      if (wr_active_r) begin
        ram_addr_r <= {wr_slot_r, wr_row_r};
      end else if (rd_issue) begin
        ram_addr_r <= {rd_slot_r, rd_part_r};
      end else begin
        ram_addr_r <= {rd_slot_r, rd_part_r + 2'd1};
      end
    end
  end

  lia_ram_sp #(
      .WORDS(SPY_BX * ROWS_PER_BX),
      .BITS (ROW_BITS)
  ) u_ram (
      .i_clk(i_clk),
      .i_en(ram_en_r),
      .i_we(ram_we_r),
      .i_addr(ram_addr_r),
      .i_wdata(ram_wdata_r),
      .o_rdata(ram_rdata)
  );

  assign o_armed = (state_r == SPY_ARMED);
  assign o_done = (state_r == SPY_DONE);
  assign o_trigger_slot = trigger_bx_r[SLOT_W-1:0];
  assign o_next_slot = next_slot_r;
  assign o_rd_valid = rd_valid_r;
  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != spy_state_e'(2'd3));

  a_no_read_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr_active_r && (rd_issue || rd_second_r)));

  a_write_phases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_active_r |-> (i_phase >= WRITE_FIRST_PHASE || i_phase <= WRITE_LAST_PHASE));

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_req |-> !rd_pending_r);
`endif

endmodule
