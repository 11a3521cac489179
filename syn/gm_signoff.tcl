# signoff figures of the routed block, one "name value" line each, read by scripts/pnr_report.py
namespace eval gm {
  variable file [open $::env(REPORTS_DIR)/gm_signoff.rpt w]
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]

  proc figure { name value } {
    variable file
    puts $file "$name $value"
    puts "signoff: $name $value"
  }

  proc captured { command } {
    sta::redirect_string_begin
    uplevel 1 $command
    return [sta::redirect_string_end]
  }

  # cells, macros and area, without fill and tap cells
  set cells 0
  set macros 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      incr macros
    } elseif { ![string match CORE* [$master getType]]
               || [$master getType] in {CORE_SPACER CORE_WELLTAP} } {
      continue
    } else {
      incr cells
    }
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  }
  set die [$block getDieArea]
  figure cells $cells
  figure macros $macros
  figure area_um2 [format %.1f $area]
  figure die_um [format "%.1fx%.1f" [expr { double([$die dx]) / $dbu }] [expr { double([$die dy]) / $dbu }]]

  # signal nets with two or more pins and no wire
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] eq "NULL" } {
      incr unrouted
      puts "unrouted net: [$net getName]"
    }
  }
  figure unrouted_nets $unrouted

  # ports without an input or output delay, and endpoints that no clock times
  set text [captured { check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints }]
  puts $text
  foreach {name pattern} {
    ports_without_delay {There (?:is|are) ([0-9]+) (?:input|output) ports? missing}
    unconstrained_endpoints {There (?:is|are) ([0-9]+) unconstrained endpoints?}
  } {
    set count 0
    foreach {-> number} [regexp -all -inline $pattern $text] {
      incr count $number
    }
    figure $name $count
  }

  # worst slack of each corner and check, in ps
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set text [captured "report_checks -path_delay $delay -scenes $corner -format end \
        -group_path_count 1 -digits 1"]
      set worst ""
      foreach {-> slack} [regexp -all -inline {(-?[0-9.]+) \((?:MET|VIOLATED)\)} $text] {
        if { $worst eq "" || $slack < $worst } {
          set worst $slack
        }
      }
      if { $worst ne "" } {
        figure ${check}_slack_$corner $worst
      } else {
        puts "signoff: no $check path at $corner"
      }
    }
  }

  # recovery and removal at the asynchronous resets, with the worst path of each corner
  set resets [get_pins -quiet -of_objects [all_registers] -filter "lib_pin_name == RESETN"]
  figure reset_pins [llength $resets]
  set reset_paths {}
  if { [llength $resets] } {
    foreach corner $::env(CORNERS) {
      foreach {check delay} {recovery max removal min} {
        set text [captured {report_checks -path_delay $delay -scenes $corner -to $resets \
          -group_path_count 1 -digits 1}]
        if { [regexp {(-?[0-9.]+)\s+slack \((?:MET|VIOLATED)\)} $text -> slack]
             && [regexp "library $check time" $text] } {
          figure ${check}_slack_$corner $slack
          lappend reset_paths "# worst $check path, corner $corner" $text
        } else {
          puts "signoff: no $check path at $corner"
        }
      }
    }
  }

  # clock arrival that the port delays count from, read off a timed input path, and the median
  # arrival at the flops; the two must agree once the clock tree is built
  foreach {corner delay} {WC max BC min} {
    foreach port [delete_from_list [all_inputs] [get_ports {clk rst_n}]] {
      set text [captured {report_checks -path_delay $delay -scenes $corner -from $port -format full_clock \
        -digits 1}]
      if { [regexp {(-?[0-9.]+)\s+(-?[0-9.]+) [v^] input external delay} $text -> external arrival] } {
        figure port_clock_$corner [format %.1f [expr { $arrival - $external }]]
        break
      }
    }
    set arrivals {}
    foreach pin [all_registers -clock_pins] {
      if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
        lappend arrivals [get_property $pin arrival_${delay}_rise]
      }
    }
    if { [llength $arrivals] } {
      set arrivals [lsort -real $arrivals]
      figure clock_insertion_$corner [format %.1f [lindex $arrivals [expr { [llength $arrivals] / 2 }]]]
    }
  }

  # failing ends, and the worst path of each kind: between registers and RAM macros (internal),
  # from an input, to an output, and from an input to an output (through)
  set macros [get_cells -quiet -filter "ref_name =~ fakeram*"]
  set macro_clocks [get_pins -quiet -of_objects $macros -filter "is_register_clock"]
  set launch [concat [all_registers -clock_pins] $macro_clocks]
  set capture [concat [all_registers -data_pins] \
    [delete_from_list [get_pins -quiet -of_objects $macros -filter "direction == input"] $macro_clocks]]
  set inputs [delete_from_list [all_inputs] [get_ports clk]]
  set outputs [all_outputs]
  set kinds {
    internal {-from $launch -to $capture}
    input {-from $inputs -to $capture}
    output {-from $launch -to $outputs}
    through {-from $inputs -to $outputs}
  }
  set ends {}
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set text [captured "report_checks -path_delay $delay -scenes $corner -format end \
        -slack_max 0 -group_path_count 100000 -endpoint_path_count 1"]
      figure ${check}_failing_ends_$corner [regexp -all {\(VIOLATED\)} $text]
      lappend ends "# failing ends, $check, corner $corner" $text
      foreach {kind range} $kinds {
        set text [captured "report_checks -path_delay $delay -scenes $corner $range -format end \
          -group_path_count 1 -digits 1"]
        set worst none
        foreach {-> slack} [regexp -all -inline {(-?[0-9.]+) \((?:MET|VIOLATED)\)} $text] {
          if { $worst eq "none" || $slack < $worst } {
            set worst $slack
          }
        }
        figure ${check}_slack_${kind}_$corner $worst
        if { $kind eq "internal" && $worst ne "none" && $worst < 0 } {
          lappend ends "# worst internal path, $check, corner $corner" \
            [captured "report_checks -path_delay $delay -scenes $corner $range -digits 1"]
        }
      }
    }
  }

  foreach line [concat $reset_paths $ends] {
    puts $gm::file $line
  }

  # failing paths with start, end and slack
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      puts $gm::file "# failing paths, $delay delay, corner $corner"
      puts $gm::file [captured "report_checks -path_delay $delay -scenes $corner -slack_max 0 \
        -group_path_count 10 -endpoint_path_count 1 -digits 1"]
    }
  }
  close $gm::file
}
