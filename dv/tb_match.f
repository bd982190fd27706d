-F ../rtl/lia_alct.f
-y ../rtl
+libext+.sv
+incdir+model
+incdir+unit
common/lia_ref_fast_pkg.sv
model/lia_ref_pkg.sv
unit/tb_match.sv
unit/tb_crc.sv
