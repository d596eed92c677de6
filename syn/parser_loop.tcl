# Parser loop timing at every corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0

# Report the worst path into one half of the loop
proc report_half { name endpoints suffix } {
  foreach corner $::env(CORNERS) {
    set report $::env(REPORTS_DIR)/loop_${name}_[string tolower $corner]$suffix.rpt
    report_checks -scenes $corner -path_delay max -to $endpoints -fields {fanout} -digits 1 \
      > $report
    set fh [open $report]
    set text [read $fh]
    close $fh
    if {![regexp {(-?[0-9.]+)\s+slack} $text -> slack]} {
      puts "loop: no path into $name at $corner$suffix"
      exit 1
    }
    puts "loop: $name $corner$suffix setup slack $slack"
  }
}

# Cycle one ends at the RAM side, cycle two at the loop slot register
proc report_loop { suffix } {
  set ram [get_pins -quiet {*u_action_table*/addr_in* *u_action_table*/ce_in *hit_r_q*/D}]
  set slot [get_pins -quiet {*slot_s_q*/D}]
  if {[llength $ram] == 0 || [llength $slot] == 0} {
    puts "loop: loop endpoints not found"
    exit 1
  }
  report_half cycle_one $ram $suffix
  report_half cycle_two $slot $suffix
}

report_loop ""

# Buffer high-fanout nets as the floorplan step would
source $::env(PLATFORM_DIR)/setRC.tcl
repair_design
report_loop "_buffered"
