module lia_cfg_strobe_counters
  import lia_common_pkg::*;
#(
    // strobes with glitch and too-wide counters, the others read zero
    parameter logic [NUM_STROBES-1:0] COUNTED = NUM_STROBES'(
        (1 << STROBE_BX0) | (1 << STROBE_BC_RESET) | (1 << STROBE_RESYNC))
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // the pulses and clears of strobes without counters are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_STROBES-1:0]                      i_glitch_clear,
    input  logic [NUM_STROBES-1:0]                      i_too_wide_clear,
    input  logic [NUM_STROBES-1:0]                      i_glitch,
    input  logic [NUM_STROBES-1:0]                      i_too_wide,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NUM_STROBES-1:0][TAP_DATA_LENGTH-1:0] o_glitch_counts,
    output logic [NUM_STROBES-1:0][TAP_DATA_LENGTH-1:0] o_too_wide_counts
);

  for (genvar i = 0; i < NUM_STROBES; i++) begin : g_strobe
    if (COUNTED[i]) begin : g_counted
      lia_cfg_counter #(
          .INC_W(1)
      ) u_glitch (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(i_glitch_clear[i]),
          .i_inc  (i_glitch[i]),
          .o_count(o_glitch_counts[i])
      );

      lia_cfg_counter #(
          .INC_W(1)
      ) u_too_wide (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(i_too_wide_clear[i]),
          .i_inc  (i_too_wide[i]),
          .o_count(o_too_wide_counts[i])
      );
    end else begin : g_unused
      assign o_glitch_counts[i]   = '0;
      assign o_too_wide_counts[i] = '0;
    end
  end

endmodule
