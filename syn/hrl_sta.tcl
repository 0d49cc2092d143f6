set build $::env(HRL_BUILD)
set out_dir $::env(HRL_OUT)

foreach lib $::env(HRL_LIBS) {
  read_liberty $lib
}
set top hrl_top
if {[info exists ::env(HRL_TOP)]} {
  set top $::env(HRL_TOP)
}
read_verilog $::env(HRL_NETLIST)
link_design $top
read_sdc $::env(HRL_SDC)

# the reset tree is one unbuffered net before placement, so only data pins are timed here
# and recovery, removal and paths from the reset synchronizer wait for the buffered tree
set sta_recovery_removal_checks_enabled 0
set reset_sync [get_cells -hierarchical *u_reset_sync.*]
set reset_data_ends 0
if {[llength $reset_sync] > 0} {
  set reset_data_ends [llength [find_timing_paths -path_delay max -from $reset_sync \
    -group_path_count 100000 -endpoint_path_count 1]]
  set_false_path -from $reset_sync
} elseif {$top in {hrl_top hrl_ctl}} {
  error "no reset synchronizer in $top"
}

# cell count and area
set cell_count 0
set macro_count 0
set stdcell_area 0.0
set macro_area 0.0
set flop_count 0
foreach inst [get_cells -hierarchical *] {
  set lib_cell [get_property $inst liberty_cell]
  set area [get_property $lib_cell area]
  if {[string match *DFF* [get_property $inst ref_name]]} {
    incr flop_count
  }
  if {[string match fakeram* [get_property $inst ref_name]]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set stdcell_area [expr {$stdcell_area + $area}]
  }
}

# logic levels between the launching and the capturing element
proc path_levels {path_end} {
  set levels 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set internal [expr {![get_property $pin is_port]}]
    if {$internal && [get_property $pin direction] eq "output"} {
      incr levels
      if {$first} {
        incr levels -1
      }
    }
    set first 0
  }
  return $levels
}

proc path_line {path_end} {
  return [format "%8.1f %6d  %s -> %s" \
    [get_property $path_end slack] \
    [path_levels $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

proc worst_slack_of {path_ends} {
  if {[llength $path_ends] == 0} {
    return "none"
  }
  return [format "%.1f ps" [get_property [lindex $path_ends 0] slack]]
}

# path ends are freed by the next search, so each list is formatted at once
proc worst_paths {args} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 30 -endpoint_path_count 1 {*}$args]
  set lines {}
  foreach path_end $path_ends {
    lappend lines [path_line $path_end]
  }
  return [list [worst_slack_of $path_ends] $lines]
}

lassign [worst_paths] worst_slack worst_lines
set registers [all_registers]
lassign [worst_paths -from $registers -to $registers] worst_r2r_slack r2r_lines
set hold_slack [worst_slack_of [find_timing_paths -path_delay min -group_path_count 1]]

# clock-gate enables, which after clock tree synthesis see the gate clock ahead of the macro clock
set gate_enables {}
foreach pin [get_pins -of_objects [get_cells -hierarchical *u_icg]] {
  if {[get_property $pin lib_pin_name] eq "ENA"} {
    lappend gate_enables $pin
  }
}
set gate_slack none
if {[llength $gate_enables] > 0} {
  set gate_slack [worst_slack_of [find_timing_paths -path_delay max -to $gate_enables \
    -group_path_count 1]]
} elseif {$top eq "hrl_top"} {
  error "no clock-gate enable pin found"
}

# a unit's ports are grouped by the row of the budget table that times them
proc port_row {port_name} {
  if {[budget_is_block_port $port_name]} {
    return {block block}
  }
  set row [budget_row $port_name]
  return [expr {$row eq "" ? {none none} : $row}]
}

set row_lines {}
set period [get_property [get_clocks clk] period]
if {$top ne "hrl_top"} {
  set rows {}
  foreach port [get_ports *] {
    set base [regsub {\[.*$} [get_full_name $port] ""]
    if {$base eq "clk"} {
      continue
    }
    set row [port_row $base]
    set direction [get_property $port direction]
    if {![dict exists $rows $row]} {
      dict set rows $row [dict create input {} output {}]
    }
    dict with rows $row {
      lappend $direction $port
    }
  }
  foreach row [dict keys $rows] {
    set inputs [dict get $rows $row input]
    set outputs [dict get $rows $row output]
    set slacks {}
    if {[llength $inputs] > 0} {
      foreach path_end [find_timing_paths -path_delay max -from $inputs -group_path_count 1] {
        lappend slacks [get_property $path_end slack]
      }
    }
    if {[llength $outputs] > 0} {
      foreach path_end [find_timing_paths -path_delay max -to $outputs -group_path_count 1] {
        lappend slacks [get_property $path_end slack]
      }
    }
    set slack none
    set margin ""
    if {[llength $slacks] > 0} {
      set slack [tcl::mathfunc::min {*}$slacks]
    }
    if {$slack ne "none"} {
      set margin [format "%.1f%%" [expr {100.0 * $slack / $period}]]
      set slack [format "%.1f" $slack]
    }
    lassign $row pattern class
    set direction [expr {[llength $inputs] > 0 ? "in" : ""}]
    if {[llength $outputs] > 0} {
      set direction [string trimleft "$direction/out" /]
    }
    lappend row_lines [format "%-30s %-8s %-6s %5d %9s %7s" $pattern $class $direction \
      [expr {[llength $inputs] + [llength $outputs]}] $slack $margin]
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary "build $build, top $top, ASAP7 slow corner (RVT SS), clock clk [format %g $period] ps, netlist after synthesis"
puts $summary [format "synthesis wall time       %s s" $::env(HRL_SECONDS)]
puts $summary [format "standard cells            %d" $cell_count]
puts $summary [format "flops                     %d" $flop_count]
puts $summary [format "macros                    %d" $macro_count]
puts $summary [format "standard cell area        %.1f um2" $stdcell_area]
puts $summary [format "macro area                %.1f um2" $macro_area]
puts $summary [format "total area                %.1f um2" [expr {$stdcell_area + $macro_area}]]
puts $summary [format "worst setup slack         %s" $worst_slack]
puts $summary [format "worst setup slack r2r     %s" $worst_r2r_slack]
puts $summary [format "total negative slack      %.1f ps" [total_negative_slack -max]]
puts $summary [format "worst gate enable slack   %s, %d enables" $gate_slack [llength $gate_enables]]
puts $summary [format "worst hold slack (ideal)  %s" $hold_slack]
puts $summary [format "reset data endpoints      %d, not timed before placement" $reset_data_ends]
if {[llength $row_lines] > 0} {
  puts $summary ""
  puts $summary "worst port paths by budget row, ideal clocks"
  puts $summary [format "%-30s %-8s %-6s %5s %9s %7s" row class dir bits slack_ps period]
  foreach line $row_lines {
    puts $summary $line
  }
}
puts $summary ""
puts $summary "worst endpoints"
puts $summary "slack_ps levels  startpoint -> endpoint"
foreach line $worst_lines {
  puts $summary $line
}
puts $summary ""
puts $summary "worst register-to-register endpoints"
puts $summary "slack_ps levels  startpoint -> endpoint"
foreach line $r2r_lines {
  puts $summary $line
}
close $summary

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 > $out_dir/worst_paths.txt
report_checks -path_delay max -from $registers -to $registers -group_path_count 5 \
  -fields {fanout cap slew} -digits 1 >> $out_dir/worst_paths.txt
check_setup -verbose -unconstrained_endpoints -no_clock -loops > $out_dir/check_setup.txt
