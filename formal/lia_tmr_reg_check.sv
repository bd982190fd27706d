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

  logic                        load;
  logic [WIDTH-1:0]            data;
  logic [      2:0]            faulty;
  logic [      2:0]            copy_load;
  logic [      2:0][WIDTH-1:0] copy_data;
  logic [WIDTH-1:0]            voted;
  logic [      2:0][WIDTH-1:0] votes;
  logic                        mismatch;

  // The three copies share one load and one value, except that at most one copy may see its own
  // wrong load enable or value, as a transient on its inputs would give it.
  assign load = &i_stim[2:0];
  assign data = i_stim[4:3];

  always_comb begin
    faulty = '0;
    if (i_stim[9:7] == 3'd0 && i_stim[6:5] != 2'd3) begin
      faulty[i_stim[6:5]] = 1'b1;
    end
    for (int k = 0; k < 3; k++) begin
      copy_load[k] = load ^ (faulty[k] && i_stim[10]);
      copy_data[k] = (faulty[k] && i_stim[11]) ? i_stim[13:12] : data;
    end
  end

  lia_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(copy_load),
      .i_d(copy_data),
      .o_q(voted),
      .o_vote(votes),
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
  logic                        started_r = 1'b0;
  logic                        rst_n_r;
  logic                        load_r;
  logic [WIDTH-1:0]            data_r;
  logic [      2:0]            faulty_r;
  logic [      2:0]            copy_load_r;
  logic [      2:0][WIDTH-1:0] copy_data_r;
  logic                        single_upset_r;
  logic                        all_equal_r;
  logic [WIDTH-1:0]            majority_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r <= i_rst_n;
    load_r <= load;
    data_r <= data;
    faulty_r <= faulty;
    copy_load_r <= copy_load;
    copy_data_r <= copy_data;
    single_upset_r <= single_upset;
    all_equal_r <= all_equal;
    majority_r <= majority;
  end

  // The copies start from any state, so every state reached by one upset of one copy is covered.
  always_comb begin
    if (single_upset) begin
      assert (voted == majority);
      assert (votes[0] == majority && votes[1] == majority && votes[2] == majority);
    end
    assert (mismatch == !all_equal);
  end

  // each copy takes its own input or the majority, whatever the other copies' inputs are
  always_ff @(posedge i_clk) begin
    if (started_r && rst_n_r && single_upset_r) begin
      assert (copy_a == (copy_load_r[0] ? copy_data_r[0] : majority_r));
      assert (copy_b == (copy_load_r[1] ? copy_data_r[1] : majority_r));
      assert (copy_c == (copy_load_r[2] ? copy_data_r[2] : majority_r));
    end
    if (started_r && rst_n_r && faulty_r == '0 && !load_r && single_upset_r) begin
      assert (all_equal && copy_a == majority_r);
    end
    if (started_r && rst_n_r && faulty_r == '0 && load_r) begin
      assert (all_equal && copy_a == data_r);
    end
    if (started_r && rst_n_r && all_equal_r) begin
      assert (single_upset && voted == (load_r ? data_r : majority_r));
    end
    if (started_r && !rst_n_r) begin
      assert (all_equal && copy_a == RESET_VALUE);
    end
  end
`else
  // one copy is upset at random between clock edges, while the copies agree
  logic upset_r = 1'b0;

  initial begin
    forever begin
      @(negedge i_clk);
      upset_r = 1'b0;
      if (i_rst_n && all_equal && i_stim[31:28] == 4'h0) begin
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

  a_own_votes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      single_upset |-> votes[0] == majority && votes[1] == majority && votes[2] == majority);

  a_own_input :
  assert property (@(posedge i_clk) i_rst_n && single_upset |=> upset_r || copy_a == $past(
      copy_load[0] ? copy_data[0] : majority
  ) && copy_b == $past(
      copy_load[1] ? copy_data[1] : majority
  ) && copy_c == $past(
      copy_load[2] ? copy_data[2] : majority
  ));

  a_mismatch_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mismatch == !all_equal);

  a_corrected :
  assert property (@(posedge i_clk) i_rst_n && !load && faulty == '0 && single_upset |=> upset_r || all_equal && copy_a == $past(
      majority
  ));

  a_load_all :
  assert property (@(posedge i_clk) i_rst_n && load && faulty == '0 |=> upset_r || all_equal && copy_a == $past(
      data
  ));

  a_reset_all :
  assert property (@(posedge i_clk) !i_rst_n |=> upset_r || all_equal && copy_a == RESET_VALUE);
`endif

endmodule
