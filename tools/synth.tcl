if {[llength $argv] < 4} {
  error "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR \[-define NAME\[=VALUE\]\].. \[-parameter NAME=VALUE\].. \[-keep MODULE\].. \[-reference\] \[DEFINE..\]"
}

# OPTIONS
lassign $argv top file_list sdc out_dir
set defines {}
set parameters {}
set kept {}
set reference 0
set words [lrange $argv 4 end]
while {[llength $words] > 0} {
  set words [lassign $words option]
  switch -- $option {
    -define    { set words [lassign $words value]; lappend defines $value }
    -parameter { set words [lassign $words value]; lappend parameters $value }
    -keep      { set words [lassign $words value]; lappend kept $value }
    -reference { set reference 1 }
    default {
      if {[string match -* $option]} { error "synth.tcl: unknown option $option" }
      lappend defines $option
    }
  }
}

# LIBRARIES
# The slow-corner cells come first, because the first library sets the time
# unit, and the macros, whose files say ns, come last.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend libs {*}[lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]]
}
lappend libs $lib_dir/fakeram_512x8.lib $lib_dir/fakeregfile_32x46.lib \
  $lib_dir/fakeregfile_128x64.lib
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# SOURCES
set files {}
set includes {}
set list_dir [pwd]
set handle [open $file_list]
foreach word [split [read $handle]] {
  if {$word eq ""} continue
  if {[string match {+incdir+*} $word]} {
    foreach dir [split [string range $word 8 end] +] {
      if {$dir ne ""} { lappend includes $dir }
    }
  } else {
    lappend files $word
  }
}
close $handle

set read_args [list -top $top]
foreach dir $includes { lappend read_args -include $dir }
foreach define $defines { lappend read_args -define $define }
foreach parameter $parameters { lappend read_args -parameter $parameter }
read_rtl {*}$read_args {*}$files

# Modules kept for monitors
if {[llength $kept] > 0} {
  set_keep_hierarchy -in_place {*}$kept
}

# BUILD
set_thread_count 2
# The training update queue is a register array of 5,632 bits that every lane
# reads in its own place, so it cannot be a macro.
set_memory_limit 8192
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $sdc
synthesize -stages $out_dir/stages

# RESULTS
write_verilog $out_dir/$top.v
if {$reference} {
  write_reference -findings $out_dir/reference.findings $out_dir/reference.v
}
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_cell_usage -flat >> $out_dir/cells.rpt
report_estimate -path_count 20 > $out_dir/estimate.rpt
report_checks -path_delay max -path_count 20 -group_path_count 5 > $out_dir/setup.rpt
report_checks -path_delay min -path_count 10 > $out_dir/hold.rpt
report_wns -max > $out_dir/slack.rpt
report_tns -max >> $out_dir/slack.rpt
report_worst_slack -max >> $out_dir/slack.rpt
report_worst_slack -min >> $out_dir/slack.rpt
report_results
