set netlist $::env(KHB_STA_NETLIST)
set libs $::env(KHB_STA_LIBS)
set sdc $::env(KHB_STA_SDC)
set report $::env(KHB_STA_REPORT)
set top khb_top
if {[info exists ::env(KHB_STA_TOP)]} {
  set top $::env(KHB_STA_TOP)
}

# A path end below a unit instance is named unit/cell/pin, and one in the top level cell/pin
# or port, so the first name of a three-part path is the unit.
proc unit_of {pin_name} {
  set parts [split $pin_name /]
  if {[llength $parts] > 2} {
    return [lindex $parts 0]
  }
  return $::top
}

proc summarize {delay} {
  set summary [dict create]
  set paths [find_timing_paths -path_delay $delay -group_path_count 1000000 -endpoint_path_count 1]
  foreach path $paths {
    set pin [$path pin]
    set pin_name [get_full_name $pin]
    set unit [unit_of $pin_name]
    set slack [expr {[$path slack] * 1e12}]
    if {![dict exists $summary $unit]} {
      dict set summary $unit [list 0 0 $slack $pin_name $pin]
    }
    lassign [dict get $summary $unit] endpoints failing worst worst_name worst_pin
    incr endpoints
    if {$slack < 0} {
      incr failing
    }
    if {$slack < $worst} {
      set worst $slack
      set worst_name $pin_name
      set worst_pin $pin
    }
    dict set summary $unit [list $endpoints $failing $worst $worst_name $worst_pin]
  }
  return $summary
}

proc print_table {title summary} {
  set lines [list $title [format "%-20s %9s %8s %10s  %s" unit endpoints failing "slack ps" "worst endpoint"]]
  foreach unit [lsort [dict keys $summary]] {
    lassign [dict get $summary $unit] endpoints failing worst worst_name
    lappend lines [format "%-20s %9d %8d %10.1f  %s" $unit $endpoints $failing $worst $worst_name]
  }
  return [join $lines "\n"]
}

proc run {top netlist libs sdc report} {
  foreach lib $libs {
    if {![file readable $lib]} {
      error "liberty file not found: $lib"
    }
    read_liberty $lib
  }
  read_verilog $netlist
  link_design $top
  read_sdc $sdc

  # every data pin and port must be constrained
  check_setup -verbose -unconstrained_endpoints -no_clock -no_input_delay -no_output_delay -loops \
    > $report.setup
  set setup_file [open $report.setup]
  set setup_text [string trim [read $setup_file]]
  close $setup_file
  if {$setup_text ne ""} {
    error "constraint check failed, see $report.setup"
  }

  set setup [summarize max]
  set hold [summarize min]
  if {[dict size $setup] == 0 || [dict size $hold] == 0} {
    error "no timing path found"
  }

  set worst_setup inf
  dict for {unit entry} $setup {
    set worst_setup [expr {min($worst_setup, [lindex $entry 2])}]
  }
  set worst_hold inf
  dict for {unit entry} $hold {
    set worst_hold [expr {min($worst_hold, [lindex $entry 2])}]
  }

  set handle [open $report w]
  puts $handle [print_table "setup at the slow corner, 3125 ps" $setup]
  puts $handle ""
  puts $handle [print_table "hold at the slow corner" $hold]
  puts $handle ""
  close $handle

  # worst setup and hold path of every unit
  foreach unit [lsort [dict keys $setup]] {
    set pin [lindex [dict get $setup $unit] 4]
    report_checks -path_delay max -to $pin -format full -fields {fanout slew cap} -digits 1 \
      >> $report
  }
  foreach unit [lsort [dict keys $hold]] {
    set pin [lindex [dict get $hold $unit] 4]
    report_checks -path_delay min -to $pin -format full -fields {fanout slew cap} -digits 1 \
      >> $report
  }

  puts [print_table "setup at the slow corner, 3125 ps" $setup]
  puts [format "worst setup slack %.1f ps, worst hold slack %.1f ps (ideal clock, no wires)" \
    $worst_setup $worst_hold]
  return $worst_setup
}

if {[catch {run $top $netlist $libs $sdc $report} worst_setup]} {
  puts stderr "timing: $worst_setup"
  exit 1
}
if {$worst_setup < 0} {
  puts stderr "timing: negative setup slack"
  exit 1
}
exit 0
