-F ../rtl/lia_alct.f
+incdir+model
+incdir+tb
common/lia_ref_fast_pkg.sv
model/lia_ref_pkg.sv
tb/lia_tb_pkg.sv
tb/lia_tb_link_sink.sv
tb/lia_tb_scoreboard.sv
tb/tb_alct.sv
