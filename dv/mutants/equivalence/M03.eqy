# Every flop starts from its reset value, taken from one simulated reset cycle. The mutated flop, the
# phase and dating registers that gate its use, and the candidate's next value stay unmatched so that
# the proof follows them through time instead of cutting them.

[gold]
read_slang -D SYNTHESIS --top lia_fast rtl/lia_common_pkg.sv rtl/lia_pkg.sv rtl/lia_sync.sv rtl/lia_tmr_copy.sv rtl/lia_tmr_reg.sv rtl/lia_fast_strobe.sv rtl/lia_fast.sv

[gate]
read_slang -D SYNTHESIS --top lia_fast rtl/lia_common_pkg.sv rtl/lia_pkg.sv rtl/lia_sync.sv rtl/lia_tmr_copy.sv rtl/lia_tmr_reg.sv rtl/lia_fast_strobe.sv mutant/lia_fast.sv

[script]
hierarchy -top lia_fast
setattr -mod -unset keep_hierarchy *
proc
flatten
opt_clean
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lia_fast

[match *]
gold-nomatch cand_keep_r
gold-nomatch phase
gold-nomatch u_phase.*
gold-nomatch dating
gold-nomatch u_dating.*
gold-nomatch date_now
gold-nomatch cand_nxt
gold-nomatch u_cand.i_d

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
