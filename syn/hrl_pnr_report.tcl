package require json

set row_format "%-6s %-6s %9s %-6s %5s %9s %9s %9s %9s %7s %7s %10s %6s %7s"
set cell_limit 40000

if {[info exists ::env(HRL_HEADER)]} {
  puts [format $row_format build corner period_ps routed drc setup_ps hold_ps recov_ps remov_ps \
    synth cells area_um2 macros flow_s]
  exit 0
}

set pnr_root $::env(HRL_PNR_ROOT)
set corners {WC BC}
set failures {}

proc fail {message} {
  lappend ::failures $message
  puts "FAIL $message"
}

proc read_text {path} {
  if {![file readable $path]} {
    fail "missing $path"
    return ""
  }
  set file [open $path r]
  set text [read $file]
  close $file
  return $text
}

proc metric {metrics key} {
  if {![dict exists $metrics $key]} {
    fail "no $key in the flow metrics"
    return "-"
  }
  return [dict get $metrics $key]
}

# router violations, from the last iteration of the detailed route log
proc route_violations {log_dir} {
  set text [read_text $log_dir/5_2_route.log]
  set counts [regexp -all -inline -line {Number of violations = (\d+)} $text]
  if {[llength $counts] == 0} {
    fail "no violation count in $log_dir/5_2_route.log"
    return "-"
  }
  return [lindex $counts end]
}

# worst slack of every path group at one corner, split into data and asynchronous pin checks
proc worst_slacks {corner delay} {
  set data "-"
  set async "-"
  set path_ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    set pin [get_property $path_end endpoint]
    set async_check [expr {![get_property $pin is_port]
      && [get_property $pin lib_pin_name] in {RESETN SETN}}]
    if {$async_check} {
      if {$async eq "-" || $slack < $async} {
        set async $slack
      }
    } elseif {$data eq "-" || $slack < $data} {
      set data $slack
    }
  }
  return [list $data $async]
}

proc slack_text {slack} {
  if {$slack eq "-"} {
    return "-"
  }
  return [format "%.1f" $slack]
}

proc negative {slack} {
  return [expr {$slack ne "-" && $slack < 0.0}]
}

proc write_summary {work_dir rows} {
  set summary [open $work_dir/pnr_summary.txt w]
  foreach line $rows {
    puts $line
    puts $summary $line
  }
  foreach message $::failures {
    puts $summary "FAIL $message"
  }
  close $summary
  exit [expr {[llength $::failures] != 0}]
}

# one library set per corner
define_corners {*}$corners
foreach corner $corners {
  foreach lib_file $::env(HRL_LIBS_$corner) {
    read_liberty -corner $corner $lib_file
  }
}

set build $::env(HRL_BUILD)
set nickname hrl_[string tolower $build]
set work_dir $pnr_root/$build
set log_dir $work_dir/logs/asap7/$nickname/base
set results_dir $work_dir/results/asap7/$nickname/base

set seconds [string trim [read_text $work_dir/pnr_seconds.txt]]
set violations [route_violations $log_dir]
set metrics_text [read_text $log_dir/6_report.json]
set metrics [expr {$metrics_text eq "" ? {} : [json::json2dict $metrics_text]}]
set area [metric $metrics finish__design__instance__area]
set macros [metric $metrics finish__design__instance__count__macros]

# standard cells of the synthesized netlist, without its macros
proc synth_cells {stat_path} {
  set text [read_text $stat_path]
  set cells [regexp -all -inline -line {^\s*(\d+)\s+\S+\s+cells$} $text]
  if {[llength $cells] == 0} {
    fail "no cell count in $stat_path"
    return "-"
  }
  set count [lindex $cells end]
  foreach {line macros} [regexp -all -inline -line {^\s*(\d+)\s+\S+\s+fakeram\S*$} $text] {
    set count [expr {$count - $macros}]
  }
  return $count
}

# The flow counts tap and end cap cells as standard cells, so they are taken out. Fill cells are
# not in the count. The buffers, inverters, tie cells and clock tree added by the flow stay in.
set synth_cells [synth_cells $work_dir/reports/asap7/$nickname/base/synth_stat.txt]
set stdcells [metric $metrics finish__design__instance__count__stdcell]
set tap_cells [metric $metrics finish__design__instance__count__class:tap_cell]
set cells [expr {$stdcells eq "-" || $tap_cells eq "-" ? "-" : $stdcells - $tap_cells}]
foreach count [list $synth_cells $cells] {
  if {$count ne "-" && $count >= $cell_limit} {
    fail "build $build has $count standard cells, the limit is $cell_limit"
  }
}

foreach name {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file readable $results_dir/$name]} {
    fail "missing $results_dir/$name"
  }
}
if {[llength $failures] != 0} {
  write_summary $work_dir {}
}

# The port delays of the run must be those that the budget table gives today, because a change to
# a row voids the runs of both units that it joins.
proc check_port_delays {build sdc_path} {
  set text [read_text $sdc_path]
  if {![regexp -line {^create_clock .*-period (\S+)} $text -> period]} {
    fail "no clock period in $sdc_path"
    return
  }
  set pattern {^set_(input|output)_delay (\S+) .*-(max|min) .*\[get_ports \{(\S+)\}\]$}
  set changed 0
  foreach {line direction value limit port} [regexp -all -inline -line $pattern $text] {
    if {[catch {budget_port_delays $port $direction $period} expected]} {
      fail "build $build: $expected"
      return
    }
    set index [expr {$limit eq "max" ? 0 : 1}]
    if {abs([lindex $expected $index] - $value) > 0.01} {
      incr changed
      if {$changed == 1} {
        fail "build $build port $port has $limit $direction delay $value, the budget table now gives [lindex $expected $index]"
      }
    }
  }
  if {$changed > 1} {
    fail "build $build has [expr {$changed - 1}] more port delays that the budget table has changed"
  }
}

source [file join $::env(HRL_ROOT) syn hrl_budget.tcl]
check_port_delays $build $results_dir/6_final.sdc

# final design with its extracted parasitics
read_db $results_dir/6_final.odb
read_sdc $results_dir/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results_dir/6_final.spef
set period [format %g [get_property [get_clocks clk] period]]
set routed [expr {[design_is_routed] ? "yes" : "no"}]

if {$routed ne "yes"} {
  fail "build $build has unrouted nets"
}
if {$violations ne "-" && $violations != 0} {
  fail "build $build has $violations router violations"
}

# recovery and removal come from the reset synchronizer output, or from rst_n of the loop partition
set rows {}
foreach corner $corners {
  lassign [worst_slacks $corner max] setup recovery
  lassign [worst_slacks $corner min] hold removal
  foreach {check slack} [list setup $setup hold $hold recovery $recovery removal $removal] {
    if {$slack eq "-"} {
      fail "build $build has no $check check at $corner"
    } elseif {[negative $slack]} {
      fail "build $build $check slack [slack_text $slack] ps at $corner, period $period ps"
    }
  }
  lappend rows [format $row_format $build $corner $period $routed $violations \
    [slack_text $setup] [slack_text $hold] [slack_text $recovery] [slack_text $removal] \
    $synth_cells $cells [format "%.1f" $area] $macros $seconds]
}

write_summary $work_dir $rows
