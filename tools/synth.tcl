# Synthesis of a block top for ASAP7 at the slow corner.
# Environment: LIA_ROOT (project folder), LIA_OUT (result folder), LIA_TOP (top
# module), LIA_FILELIST (file list below the project folder), LIA_SIZE_DEFINE and
# LIA_SIZE (the size define and its value), LIA_THREADS. The constraints are
# syn/<top>.sdc.

set root $::env(LIA_ROOT)
set out $::env(LIA_OUT)
set top $::env(LIA_TOP)
set size_define $::env(LIA_SIZE_DEFINE)
set size $::env(LIA_SIZE)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out

set_thread_count $::env(LIA_THREADS)

foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty $lib_dir/$lib
}
# macros last, the first library sets the units
foreach macro {fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 fakeram7_64x256} {
  read_liberty $lib_dir/$macro.lib
}

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# the three copies of every triplicated bit must survive as separate flops
set_keep_hierarchy lia_tmr_copy

# sources of the list, paths relative to it; defines of the list are left to LIA_SIZE
proc read_list {path} {
  set dir [file dirname $path]
  set sources {}
  set list [open $path]
  foreach line [split [read $list] "\n"] {
    set line [string trim $line]
    if {[string match "-F *" $line]} {
      lappend sources {*}[read_list [file join $dir [string trim [string range $line 2 end]]]]
    } elseif {$line ne "" && ![string match +* $line]} {
      lappend sources [file join $dir $line]
    }
  }
  close $list
  return $sources
}

set sources [read_list $root/$::env(LIA_FILELIST)]
# the RAM wrapper maps its arrays to the PDK macros
if {[lsearch -glob $sources */lia_ram_sp.sv] >= 0} {
  lappend sources $root/rtl/lia_ram_macro.sv
}

read_rtl -top $top -include $root/rtl -define LIA_ASAP7_MACROS=1 \
  -define $size_define=$size {*}$sources

set ::env(LIA_UNBUFFERED_RESET) 1
read_sdc $root/syn/$top.sdc

synthesize -stages $out/stages
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 20 -format end > $out/endpoints.txt
report_checks -path_count 5 > $out/paths.txt
report_checks -path_delay min -path_count 5 > $out/hold.txt
write_netlist $out/$top.v
