# Post-synthesis timing at every corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time data pins only, because the reset tree is not buffered before placement
set sta_recovery_removal_checks_enabled 0

proc report_corners { suffix } {
  foreach corner $::env(CORNERS) {
    set report $::env(REPORTS_DIR)/synth_timing_[string tolower $corner]$suffix.rpt
    puts "timing: corner $corner$suffix"
    report_checks -scenes $corner -path_delay max -group_path_count 20 \
      -endpoint_path_count 1 -fields {fanout} -digits 1 > $report
    report_checks -scenes $corner -path_delay min -group_path_count 3 \
      -fields {fanout} -digits 1 >> $report

    # Show register-to-register paths apart from the port budgets
    report_checks -scenes $corner -path_delay max -from [all_registers] \
      -to [all_registers] -group_path_count 5 -endpoint_path_count 1 \
      -fields {fanout} -digits 1 >> $report

    # Summarise setup and hold
    set fh [open $report a]
    foreach check {max min} {
      set worst [sta::worst_slack -$check -scene $corner]
      set total [sta::total_negative_slack -$check -scene $corner]
      set line [format "%s%s %s worst_slack %.1f total_negative_slack %.1f" $corner $suffix \
        [expr {$check eq "max" ? "setup" : "hold"}] $worst $total]
      puts "timing: $line"
      puts $fh $line
    }
    close $fh
  }
}

# Report the netlist as synthesized
report_corners ""

# Buffer high-fanout nets as the floorplan step would, then report the logic depth
# that remains, because Yosys leaves every net unbuffered
source $::env(PLATFORM_DIR)/setRC.tcl
repair_design
report_corners "_buffered"
