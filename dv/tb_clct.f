-F ../rtl/lia_clct.f
+incdir+tb
+incdir+clct/tb
+incdir+clct/model
common/lia_ref_fast_pkg.sv
clct/model/lia_clct_ref_pkg.sv
clct/tb/lia_clct_tb_pkg.sv
clct/tb/tb_clct.sv
