module lia_tmr_reg_check (
    input logic         i_clk,
    input logic         i_rst_n,
    // every harness takes only the stimulus bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] i_stim
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WIDTH = 2;
  localparam logic [WIDTH-1:0] RESET_VALUE = 2'b10;

  logic             load;
  logic [WIDTH-1:0] data;
  logic [WIDTH-1:0] voted;
  logic             mismatch;

  assign load = &i_stim[2:0];
  assign data = i_stim[4:3];

  lia_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load),
      .i_d(data),
      .o_q(voted),
      .o_mismatch(mismatch)
  );

  // copies and the value that at least two of them hold
  logic [WIDTH-1:0] copy_a;
  logic [WIDTH-1:0] copy_b;
  logic [WIDTH-1:0] copy_c;
  logic             single_upset;
  logic             all_equal;
  logic [WIDTH-1:0] majority;

  assign copy_a = u_dut.u_copy_a.copy_r;
  assign copy_b = u_dut.u_copy_b.copy_r;
  assign copy_c = u_dut.u_copy_c.copy_r;
  assign single_upset = (copy_a == copy_b) || (copy_b == copy_c) || (copy_a == copy_c);
  assign all_equal = (copy_a == copy_b) && (copy_b == copy_c);
  assign majority = (copy_b == copy_c) ? copy_b : copy_a;

`ifdef FORMAL
  // previous cycle
  logic             started_r = 1'b0;
  logic             rst_n_r;
  logic             load_r;
  logic [WIDTH-1:0] data_r;
  logic             single_upset_r;
  logic [WIDTH-1:0] majority_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r <= i_rst_n;
    load_r <= load;
    data_r <= data;
    single_upset_r <= single_upset;
    majority_r <= majority;
  end

  // The copies start from any state, so every state reached by one upset of one copy is covered.
  always_comb begin
    if (single_upset) begin
      assert (voted == majority);
    end
    assert (mismatch == !all_equal);
  end

  always_ff @(posedge i_clk) begin
    if (started_r && rst_n_r && !load_r && single_upset_r) begin
      assert (all_equal && copy_a == majority_r);
    end
    if (started_r && rst_n_r && load_r) begin
      assert (all_equal && copy_a == data_r);
    end
    if (started_r && !rst_n_r) begin
      assert (all_equal && copy_a == RESET_VALUE);
    end
  end
`else
  // one copy is upset at random between clock edges
  logic upset_r = 1'b0;

  initial begin
    forever begin
      @(negedge i_clk);
      upset_r = 1'b0;
      if (i_rst_n && i_stim[31:28] == 4'h0) begin
        upset_r = 1'b1;
        case (i_stim[27:26])
          2'd0: force u_dut.u_copy_a.copy_r = i_stim[25:24];
          2'd1: force u_dut.u_copy_b.copy_r = i_stim[25:24];
          default: force u_dut.u_copy_c.copy_r = i_stim[25:24];
        endcase
        #1;
        release u_dut.u_copy_a.copy_r;
        release u_dut.u_copy_b.copy_r;
        release u_dut.u_copy_c.copy_r;
      end
    end
  end

  a_voted_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_upset |-> voted == majority);

  a_mismatch_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mismatch == !all_equal);

  a_corrected :
  assert property (@(posedge i_clk) i_rst_n && !load && single_upset |=> upset_r || all_equal && copy_a == $past(
      majority
  ));

  a_load_all :
  assert property (@(posedge i_clk) i_rst_n && load |=> upset_r || all_equal && copy_a == $past(
      data
  ));

  a_reset_all :
  assert property (@(posedge i_clk) !i_rst_n |=> upset_r || all_equal && copy_a == RESET_VALUE);
`endif

endmodule
