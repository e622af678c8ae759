# Synthesis on the ASAP7 slow corner: gatesyn synth.tcl TOP FILELIST SDC OUTDIR
lassign $argv top filelist sdc out
file mkdir $out
if {![info exists env(FLOW_HOME)]} {
  error "FLOW_HOME must name the OpenROAD flow scripts folder"
}
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

foreach kind {AO INVBUF OA SIMPLE} {
  read_liberty [lindex [glob $lib_dir/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib*] 0]
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

set files {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if {$line ne ""} { lappend files $line }
}
close $handle

# Macros named by the RAM wrappers
set macros {}
foreach file $files {
  set handle [open $file]
  set text [read $handle]
  close $handle
  foreach match [regexp -all -inline {fake(?:ram7|regfile)_[0-9]+x[0-9]+} $text] {
    if {[lsearch $macros $match] < 0} { lappend macros $match }
  }
}
foreach macro $macros { read_liberty $lib_dir/$macro.lib }

read_rtl -top $top {*}$files
# Every module keeps the ports of its text and no logic crosses them, so the
# RTL can be proved against this netlist unit by unit and the layout takes
# the very netlist whose units are proved
set_keep_hierarchy -all -in_place
set_design_rules -same_polarity
# The netlist is the same at any thread count
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 8}]
read_sdc $sdc
# The inner stages guide the equivalence check of the layout
synthesize -stages $out/stages
write_netlist $out/$top.v
report_cell_usage > $out/stat.txt
report_estimate -path_count 4 > $out/estimate.txt
report_results > $out/results.txt

# Worst path into each clock, by the timing of the netlist with ideal clocks
close [open $out/clocks.txt w]
foreach clock [get_clocks *] {
  set handle [open $out/clocks.txt a]
  puts $handle "clock [get_name $clock]"
  close $handle
  report_checks -path_delay max -format end -to $clock >> $out/clocks.txt
}

# Worst path to each group of AXI4-Stream outputs, which the MAC takes
# straight from flops
close [open $out/outputs.txt w]
foreach group {m_axis_tvalid m_axis_tdata m_axis_tkeep m_axis_tlast m_axis_tuser} {
  set ports [get_ports -quiet ${group}*]
  if {[llength $ports] == 0} { continue }
  set handle [open $out/outputs.txt a]
  puts $handle "outputs $group"
  close $handle
  report_checks -path_delay max -format full -to $ports >> $out/outputs.txt
}
