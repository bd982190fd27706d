+incdir+../rtl
+incdir+model
+incdir+unit
../rtl/lia_common_pkg.sv
../rtl/lia_pkg.sv
-y ../rtl
+libext+.sv
common/lia_ref_fast_pkg.sv
model/lia_ref_pkg.sv
unit/tb_pattern.sv
