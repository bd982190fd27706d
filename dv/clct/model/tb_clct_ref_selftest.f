+incdir+.
../../../rtl/lia_common_pkg.sv
../../../rtl/lia_clct_pkg.sv
../../common/lia_ref_fast_pkg.sv
lia_clct_ref_pkg.sv
tb_clct_ref_selftest.sv
