[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL lia_common_pkg.sv lia_clct_pkg.sv lia_clct_triad.sv lia_clct_triad_ref.sv lia_clct_triad_check.sv --top lia_clct_triad_check
prep -top lia_clct_triad_check

[files]
../rtl/lia_common_pkg.sv
../rtl/lia_clct_pkg.sv
../rtl/lia_clct_triad.sv
lia_clct_triad_ref.sv
lia_clct_triad_check.sv
