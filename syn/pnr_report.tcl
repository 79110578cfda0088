# Elwha-DBA layout figures per clock and corner

# Load the routed design as the flow's final report does. A run that stopped
# after global routing can be read at that step instead, with the parasitics
# estimated from the global routes.
source $::env(SCRIPTS_DIR)/load.tcl
set stage 6_final
if {[info exists ::env(ELW_PNR_STAGE)] && $::env(ELW_PNR_STAGE) ne ""} {
  set stage $::env(ELW_PNR_STAGE)
}
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]
if {$stage eq "6_final"} {
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    error "pnr report: missing $spef"
  }
  read_spef $spef
} elseif {$stage eq "5_1_grt"} {
  estimate_parasitics -global_routing
} else {
  error "pnr report: no parasitics for stage $stage"
}

set out [open $::env(ELW_PNR_FIGURES) w]
set block [ord::get_db_block]

# Count the logic cells and macros and their area, without the fill, tap and
# decap cells that only the layout adds
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}
      || [regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $out [format "instances cells %d macros %d area_um2 %.1f" $cells $macros $area]

# Count signal nets with two or more pins, with and without a routed wire
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
if {$stage eq "6_final"} {
  puts $out "nets routed $routed unrouted $unrouted"
} else {
  puts $out "nets [expr {$routed + $unrouted}], not detail routed at this step"
}

# List the clocks of the constraints, then give the worst slack of each check
# at each corner. A path to an asynchronous reset or set pin counts as
# recovery or removal, every other path as setup or hold.
set clock_names {}
foreach clock_object [all_clocks] {
  lappend clock_names [get_name $clock_object]
}
puts $out "clocks [join $clock_names]"
foreach clock_object [all_clocks] {
  set clock [get_name $clock_object]
  foreach corner {WC BC} {
    foreach {delay data_check reset_check} {max setup recovery min hold removal} {
      set worst [dict create]
      foreach path [find_timing_paths -path_delay $delay -scenes $corner -to $clock_object \
          -sort_by_slack -group_path_count 100 -endpoint_path_count 1] {
        set check $data_check
        if {[$path check_role] eq $reset_check} {
          set check $reset_check
        }
        set slack [get_property $path slack]
        if {![dict exists $worst $check] || $slack < [dict get $worst $check]} {
          dict set worst $check $slack
        }
      }
      foreach check [list $data_check $reset_check] {
        if {[dict exists $worst $check]} {
          puts $out [format "clock %s check %s corner %s worst_slack %.1f" $clock $check \
            $corner [dict get $worst $check]]
        } else {
          puts $out "clock $clock check $check corner $corner no_paths"
        }
      }
    }
  }
}
close $out
puts "pnr report: figures written to $::env(ELW_PNR_FIGURES)"
