-F ../rtl/lia_alct.f
+incdir+model
+incdir+tb
common/lia_ref_fast_pkg.sv
model/lia_ref_pkg.sv
tb/lia_tb_pkg.sv
tb/lia_tb_link_sink.sv
tb/lia_tb_scoreboard.sv
tb/tb_alct.sv
../rtl/lia_ram_macro.sv
../rtl/macros/lia_fakeram_model.sv
../rtl/macros/fakeram7_2048x39.sv
../rtl/macros/fakeram7_256x256.sv
../rtl/macros/fakeram7_256x34.sv
../rtl/macros/fakeram7_256x32.sv
../rtl/macros/fakeram7_64x256.sv
