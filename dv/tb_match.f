-F ../rtl/lia_alct.f
-y ../rtl
+libext+.sv
+incdir+model
+incdir+unit
model/lia_ref_pkg.sv
unit/tb_match.sv
unit/tb_crc.sv
