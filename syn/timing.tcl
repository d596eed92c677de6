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

# Find the first cells that are not buffers ahead of an input or behind an output.
# Inverters are passed as well, because every ASAP7 flip-flop drives an inverted output.
proc boundary_cells { port direction } {
  set found {}
  set seen [dict create]
  set frontier [list $port]
  while { [llength $frontier] > 0 } {
    set next {}
    foreach item $frontier {
      if { $item eq $port } {
        set net [get_nets -quiet [get_full_name $port]]
      } else {
        set net [get_nets -quiet -of_objects $item]
      }
      if { $net eq "" } {
        continue
      }
      foreach pin [get_pins -of_objects $net -filter "direction==$direction"] {
        set cell [get_cells -quiet -of_objects $pin]
        if { $cell eq "" } {
          continue
        }
        set name [get_full_name $cell]
        if { $name eq "" || [dict exists $seen $name] } {
          continue
        }
        dict set seen $name 1
        set library_cell [get_property $cell liberty_cell]
        if { [$library_cell is_buffer] || [$library_cell is_inverter] } {
          set far [expr { $direction eq "input" ? "output" : "input" }]
          lappend next [get_pins -of_objects $cell -filter "direction==$far"]
        } else {
          lappend found $cell
        }
      }
    }
    set frontier $next
  }
  return $found
}

# Classify every port bit as registered, logic, feedthrough, constant or unused
proc report_boundary { report } {
  set registers [dict create]
  foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] 1
  }
  set buses [dict create]
  foreach direction { input output } {
    if { $direction eq "input" } {
      set ports [all_inputs -no_clocks]
    } else {
      set ports [all_outputs]
    }
    foreach port $ports {
      set name [get_full_name $port]
      if { $name eq "rst_ni" } {
        continue
      }
      set kind registered
      set cells [boundary_cells $port $direction]
      foreach cell $cells {
        if { [dict exists $registers [get_full_name $cell]] } {
          continue
        }
        if { [string match "TIE*" [get_property $cell ref_name]] } {
          set kind constant
        } else {
          set kind logic
          break
        }
      }
      if { [llength $cells] == 0 } {
        if { $direction eq "input" } {
          set kind unused
          foreach end [get_fanout -from $port -flat -endpoints_only] {
            if { [get_property $end is_port] } {
              set kind feedthrough
            }
          }
        } else {
          foreach start [get_fanin -to $port -flat -startpoints_only] {
            if { [get_property $start is_port] } {
              set kind feedthrough
            }
          }
        }
      }
      regsub {\[[0-9]+\]$} $name "" bus
      dict incr buses "$direction $bus $kind"
    }
  }
  set fh [open $report w]
  foreach key [lsort [dict keys $buses]] {
    lassign $key direction bus kind
    puts $fh [format "boundary %-6s %-28s %-11s %d" $direction $bus $kind [dict get $buses $key]]
  }

  # Give the worst slack at the slow corner of paths that end at an output, and
  # count the outputs whose worst path starts at an input
  set corner [lindex $::env(CORNERS) 0]
  set ends [find_timing_paths -to [all_outputs] -scenes $corner -path_delay max \
    -group_path_count [llength [all_outputs]] -endpoint_path_count 1]
  set from_input 0
  set worst_input ""
  foreach end $ends {
    set start [get_property $end startpoint]
    if { [get_property $start is_port] } {
      incr from_input
      if { $worst_input eq "" } {
        set worst_input $end
      }
    }
  }
  if { [llength $ends] == 0 } {
    puts $fh "boundary $corner to_output none"
  } else {
    set worst [lindex $ends 0]
    puts $fh [format "boundary %s to_output worst_slack %.1f from %s to %s" $corner \
      [get_property $worst slack] [get_full_name [get_property $worst startpoint]] \
      [get_full_name [get_property $worst endpoint]]]
  }
  if { $worst_input eq "" } {
    puts $fh "boundary $corner input_to_output none"
  } else {
    puts $fh [format "boundary %s input_to_output outputs %d worst_slack %.1f from %s to %s" \
      $corner $from_input [get_property $worst_input slack] \
      [get_full_name [get_property $worst_input startpoint]] \
      [get_full_name [get_property $worst_input endpoint]]]
  }
  close $fh
}

# Report the netlist as synthesized
report_corners ""
puts "timing: boundary"
report_boundary $::env(REPORTS_DIR)/synth_boundary.rpt

# Buffer high-fanout nets as the floorplan step would, then report the logic depth
# that remains, because Yosys leaves every net unbuffered
source $::env(PLATFORM_DIR)/setRC.tcl
repair_design
report_corners "_buffered"
