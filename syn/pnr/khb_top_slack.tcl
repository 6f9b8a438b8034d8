# The flow sources this after global routing, with its parasitics already estimated. Run on its
# own, it loads the result of KHB_TOP_STAGE and estimates the parasitics of the placement.
if {[ord::get_db_block] eq "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  set stage_files [dict create place 3_place cts 4_cts]
  if {![dict exists $stage_files $::env(KHB_TOP_STAGE)]} {
    error "no layout result for stage $::env(KHB_TOP_STAGE)"
  }
  set stage [dict get $stage_files $::env(KHB_TOP_STAGE)]
  load_design $stage.odb $stage.sdc
  if {$::env(KHB_TOP_STAGE) eq "cts"} {
    set_propagated_clock [all_clocks]
  }
  estimate_parasitics -placement
  set parasitics "placement after $::env(KHB_TOP_STAGE)"
} else {
  set parasitics "global routing"
}

# unit of a path end
# Flat synthesis keeps the hierarchy only in the names of registers and macros, so a path is
# named by the units of its two ends, as laid out by make pnr. A port of the block counts as the
# unit "port", and a register that the flow named itself as "unnamed".
proc khb_unit {pin} {
  set name [get_full_name [$pin instance]]
  if {$name eq ""} {
    return port
  }
  set parts [split $name .]
  if {[regexp {^g_bank\[(\d+)\]$} [lindex $parts 0] -> bank]} {
    return bank$bank
  }
  set units [lsearch -all -inline -glob $parts u_*]
  if {$units eq ""} {
    return unnamed
  }
  return [string range [lindex $units 0] 2 end]
}

set report_dir $::env(REPORTS_DIR)
set slack_file [open $report_dir/khb_top_slack.rpt w]
set paths_name $report_dir/khb_top_paths.rpt
close [open $paths_name w]

puts $slack_file "time unit [sta::unit_scale_suffix time]"
puts $slack_file "parasitics $parasitics"
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $slack_file [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# worst path of every endpoint, grouped by the units of its ends
# The worst path of the five worst groups across units of each corner and check is reported in
# full. A path from port to port crosses the block, so it counts as across units.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set groups [dict create]
    set path_ends [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1000000 \
      -endpoint_path_count 1 -sort_by_slack]
    foreach path_end $path_ends {
      set start [get_property $path_end startpoint]
      set end [get_property $path_end endpoint]
      set key [list [khb_unit $start] [khb_unit $end]]
      if {[dict exists $groups $key]} {
        dict with groups $key {
          incr count
        }
      } else {
        dict set groups $key [dict create count 1 slack [get_property $path_end slack] \
          start [get_full_name $start] end [get_full_name $end] path $path_end]
      }
    }

    set reported 0
    foreach key [dict keys $groups] {
      set group [dict get $groups $key]
      puts $slack_file [format "group %s %s %s %s %d %.1f %s %s" $corner $check {*}$key \
        [dict get $group count] [dict get $group slack] [dict get $group start] [dict get $group end]]
      set across [expr {[lindex $key 0] ne [lindex $key 1] || [lindex $key 0] eq "port"}]
      if {$across && $reported < 5} {
        sta::redirect_file_append_begin $paths_name
        puts "$corner $check, [lindex $key 0] to [lindex $key 1]"
        sta::report_path_ends [list [dict get $group path]]
        sta::redirect_file_end
        incr reported
      }
    }
  }
}
close $slack_file
