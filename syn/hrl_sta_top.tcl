package require json

set build $::env(HRL_BUILD)
set corner $::env(HRL_CORNER)
set stage $::env(HRL_STAGE)
set out_dir $::env(HRL_OUT)
set nickname hrl_[string tolower $build]
set failures {}
set lines {}
cd $::env(HRL_ROOT)

proc fail {message} {
  lappend ::failures $message
}

proc out {line} {
  lappend ::lines $line
}

proc write_summary {} {
  set summary [open $::out_dir/summary_$::corner.txt w]
  foreach line $::lines {
    puts $summary $line
  }
  foreach message $::failures {
    puts $summary "FAIL $message"
  }
  close $summary
  exit [expr {[llength $::failures] != 0}]
}

proc ps {value} {
  return [format "%.1f" $value]
}

source [file join $::env(HRL_ROOT) syn hrl_budget.tcl]

# unit instances of hrl_top and the ports that connect them
set file [open $::env(HRL_TOP_JSON)]
set top_cells [dict get [json::json2dict [read $file]] modules hrl_top cells]
close $file
set units {}
dict for {inst cell} $top_cells {
  lappend units $inst [dict get $cell type]
}

# the routed netlist of each unit's layout run, or its synthesized netlist before layout
set netlists {}
set stale {}
set routed {}
set synthesized {}
foreach {inst module} $units {
  set unit [string range $module 4 end]
  set run ${build}_$unit
  set base results/asap7/${nickname}_$unit/base
  set final $::env(HRL_PNR_ROOT)/$run/$base/6_final.v
  set synth $::env(HRL_SYNTH_ROOT)/$run/$base/1_2_yosys.v
  if {$stage ne "unit_synth" && [file readable $final]} {
    set spef $::env(HRL_PNR_ROOT)/$run/$base/6_final.spef
    if {![file readable $spef]} {
      fail "unit $unit has no parasitics $spef, run make -C syn pnr-$run"
    }
    set checksums $::env(HRL_PNR_ROOT)/$run/inputs.sha256
    if {[catch {exec sha256sum --quiet -c $checksums} message]} {
      lappend stale pnr-$run "its input files differ from those of the run ([lindex [split $message \n] 0])"
    }
    set settings $::env(HRL_PNR_ROOT)/$run/settings.txt
    if {[catch {exec diff -q $settings $out_dir/settings_$unit.txt} message]} {
      lappend stale pnr-$run "its config settings differ from those of the run ([lindex [split $message \n] 0])"
    }
    lappend netlists $final
    dict set routed $inst $spef
  } elseif {$stage ne "final" && [file readable $synth]} {
    set file [open $out_dir/files_$unit.txt]
    set sources [read $file]
    close $file
    foreach source $sources {
      if {[file mtime $source] > [file mtime $synth]} {
        lappend stale pnr-synth-$run "its netlist is older than [file tail $source]"
        break
      }
    }
    lappend netlists $synth
    lappend synthesized $inst
  } elseif {$stage eq "final"} {
    fail "unit $unit has no routed netlist $final, run make -C syn pnr-$run"
  } elseif {$stage eq "unit_synth"} {
    fail "unit $unit has no synthesized netlist $synth, run make -C syn pnr-synth-$run"
  } else {
    fail "unit $unit has neither $final nor $synth, run make -C syn pnr-$run or pnr-synth-$run"
  }
}
if {[llength $failures] != 0} {
  write_summary
}

# A layout run whose inputs have changed since fails the result, but it is still timed.
foreach {target message} $stale {
  fail "unit run [regsub {^pnr-(synth-)?} $target ""]: $message, run make -C syn $target"
}

foreach lib $::env(HRL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(HRL_TOP_NETLIST)
foreach netlist $netlists {
  read_verilog $netlist
}
link_design hrl_top

# Every port that hrl_top connects must be a port of the unit netlist with the same width, and
# every port of the unit netlist must be connected.
set failure_count [llength $failures]
foreach {inst module} $units {
  set cell [get_cells $inst]
  if {![get_property $cell is_hierarchical]} {
    fail "no netlist of $module linked for $inst"
    continue
  }
  set found {}
  foreach pin [get_pins $inst/*] {
    dict incr found [regsub {\[.*$} [regsub {^.*/} [get_full_name $pin] ""] ""]
  }
  dict for {port bits} [dict get $top_cells $inst connections] {
    if {![dict exists $found $port]} {
      fail "$inst: hrl_top connects $port, which the $module netlist does not have"
    } elseif {[dict get $found $port] != [llength $bits]} {
      fail "$inst: $port has [dict get $found $port] bits in the $module netlist, [llength $bits] in hrl_top"
    }
  }
  dict for {port width} $found {
    if {![dict exists $top_cells $inst connections $port]} {
      fail "$inst: port $port of the $module netlist is not connected in hrl_top"
    }
  }
}
if {[llength $failures] != $failure_count} {
  write_summary
}

dict for {inst spef} $routed {
  read_spef -path $inst $spef
}
report_parasitic_annotation

# the block's own constraints, those of make synth
read_sdc $::env(HRL_SDC)
set period [format %g [get_property [get_clocks clk] period]]

# A routed unit's clock is propagated through its own tree. The clock of a synthesized unit is made
# ideal at the clock pins of its registers and gates, with no latency and no transition, because
# OpenSTA adds the latency at the reference pin of an input delay only to a propagated clock.
# The reset tree of a synthesized unit is one unbuffered net, so its reset paths are not timed, as
# in make synth.
set_propagated_clock [all_clocks]
foreach inst $synthesized {
  set clock_pins [get_pins -quiet [list $inst/*/CLK $inst/*/clk]]
  set_clock_latency 0 $clock_pins
  set_assigned_transition 0 $clock_pins
  if {[dict get $units $inst] eq "hrl_ctl"} {
    set_false_path -from [get_cells $inst/u_reset_sync.*]
  } else {
    set_false_path -through [get_pins $inst/rst_n]
  }
}

# early and late clock arrival at a register clock pin, rising edge
proc clock_arrival {pin} {
  set arrivals {}
  foreach min_max {min max} {
    set path [sta::vertex_worst_arrival_path_rf [lindex [$pin vertices] 0] rise $min_max]
    if {$path eq "NULL"} {
      fail "no clock arrival at [get_full_name $pin]"
      return {0.0 0.0}
    }
    lappend arrivals [expr {[$path arrival] * 1e12}]
  }
  return $arrivals
}

# worst path of a search, as slack, startpoint and endpoint, with its report in the paths file
proc worst_path {args} {
  report_checks {*}$args -format full_clock_expanded -fields {cap slew fanout} -digits 1 \
    >> $::out_dir/paths_$::corner.txt
  set path_ends [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1 \
    -sort_by_slack]
  if {[llength $path_ends] == 0} {
    return {}
  }
  set path_end [lindex $path_ends 0]
  return [list [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

find_timing_paths -group_path_count 1

# Insertion delay of each unit's reference flop and of its clock tree. An ideal clock reaches
# every register at 0 ps, although OpenSTA still computes arrivals through its gates.
set register_clock_pins [all_registers -clock_pins]
set reference {}
set tree {}
foreach {inst module} $units {
  set pins [get_pins $inst/$budget_unit_reference($module)]
  if {[llength $pins] != 1} {
    fail "no single reference flop $budget_unit_reference($module) in $inst"
  }
  if {$inst in $synthesized} {
    dict set reference $inst {0.0 0.0}
    dict set tree $inst {ideal ideal -}
    continue
  }
  dict set reference $inst [clock_arrival [lindex $pins 0]]
  set early {}
  set late {}
  foreach pin $register_clock_pins {
    if {[string first $inst/ [get_full_name $pin]] == 0} {
      lassign [clock_arrival $pin] pin_early pin_late
      lappend early $pin_early
      lappend late $pin_late
    }
  }
  if {[llength $early] == 0} {
    fail "no register clock pin in $inst"
    set early 0.0
    set late 0.0
  }
  dict set tree $inst [list [ps [tcl::mathfunc::min {*}$early]] [ps [tcl::mathfunc::max {*}$late]] \
    [llength $early]]
}
set io_inst [regsub {/.*$} [get_full_name $io_reference] ""]
set io_arrival {0.0 0.0}
if {$io_inst ni $synthesized} {
  set io_arrival [clock_arrival $io_reference]
}

# a unit input that nothing reads inside the unit, such as the payload ports of build S
proc unread {pin} {
  foreach load [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $pin]]] {
    if {[get_property $load direction] eq "input"} {
      return 0
    }
  }
  return 1
}

# connections between units by budget row, from the nets of hrl_top
set crossings {}
set rows_seen {}
foreach net [get_nets *] {
  set driver ""
  set loads {}
  foreach pin [get_pins -of_objects $net] {
    set inst [regsub {/[^/]*$} [get_full_name $pin] ""]
    if {[get_property $pin direction] eq "output"} {
      set driver $inst
    } else {
      lappend loads $inst $pin
    }
  }
  if {$driver eq "" || [llength $loads] == 0} {
    continue
  }
  set name [regsub {\[.*$} [get_full_name $net] ""]
  set row [budget_row $name]
  if {$row eq ""} {
    fail "net $name of hrl_top matches no row of the budget table"
    continue
  }
  foreach {inst pin} $loads {
    set key [list {*}$row $driver $inst]
    dict set rows_seen $key 1
    if {![unread $pin]} {
      dict lappend crossings $key $pin
    }
  }
}

# worst setup and hold slack of every class of path
set class_format "%-5s %-38s %-18s %-18s %9s %9s  %s"
set class_lines {}
proc class_line {class name driver receiver setup hold} {
  set setup_text none
  set path ""
  if {[llength $setup] > 0} {
    lassign $setup slack start end
    set setup_text [ps $slack]
    set path "$start -> $end"
  }
  set hold_text [expr {[llength $hold] > 0 ? [ps [lindex $hold 0]] : "none"}]
  lappend ::class_lines [format $::class_format $class $name $driver $receiver $setup_text \
    $hold_text $path]
  foreach {check result} [list setup $setup hold $hold] {
    if {[llength $result] > 0 && [lindex $result 0] < 0.0} {
      fail "$class $name $driver $receiver: $check slack [ps [lindex $result 0]] ps"
    }
  }
}

foreach key [lsort [dict keys $rows_seen]] {
  lassign $key pattern class driver receiver
  if {![dict exists $crossings $key]} {
    lappend class_lines [format $class_format row "$pattern ($class)" $driver $receiver - - \
      "not read by $receiver"]
    continue
  }
  set pins [dict get $crossings $key]
  set setup [worst_path -path_delay max -through $pins]
  set hold [worst_path -path_delay min -through $pins]
  if {[llength $setup] == 0 || [llength $hold] == 0} {
    if {!($pattern in {rst_n rst_sync_n} && $receiver in $synthesized)} {
      fail "row $pattern from $driver to $receiver has no timed path"
    }
  }
  class_line row "$pattern ($class)" $driver $receiver $setup $hold
}

# block ports, each interface with the unit that holds it
set interfaces {s_axis u_ingest m_axis u_emit apb u_ctl}
foreach {interface inst} $interfaces {
  set inputs {}
  set outputs {}
  foreach port [get_ports *] {
    set name [get_full_name $port]
    if {![budget_is_block_port [regsub {\[.*$} $name ""]]} {
      continue
    }
    set ours [expr {$interface eq "apb" ? ![string match *_axis_* $name] \
      : [string match ${interface}_* $name]}]
    if {!$ours} {
      continue
    }
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  set results {}
  foreach delay {max min} {
    set worst {}
    foreach {option ports} [list -from $inputs -to $outputs] {
      if {[llength $ports] > 0} {
        set path [worst_path -path_delay $delay $option $ports]
        if {[llength $path] > 0 && ([llength $worst] == 0 || [lindex $path 0] < [lindex $worst 0])} {
          set worst $path
        }
      }
    }
    if {[llength $worst] == 0} {
      fail "block ports $interface have no timed $delay path"
    }
    lappend results $worst
  }
  class_line port $interface "" $inst {*}$results
}

# Paths inside a unit are found with every unit port cut, so the false paths come last.
set ports {}
foreach {inst module} $units {
  foreach pin [get_pins $inst/*] {
    if {[regsub {^.*/} [get_full_name $pin] ""] ne "clk"} {
      lappend ports $pin
    }
  }
}
set_false_path -through $ports
foreach {inst module} $units {
  set cells [get_cells $inst/*]
  set setup [worst_path -path_delay max -to $cells]
  set hold [worst_path -path_delay min -to $cells]
  if {[llength $setup] == 0 || [llength $hold] == 0} {
    fail "unit $inst has no timed path inside it"
  }
  class_line unit $module "" $inst $setup $hold
}

# summary
set corner_name [dict get {WC {slow corner (RVT SS)} BC {fast corner (RVT FF)}} $corner]
set routed_names [lmap inst [dict keys $routed] {dict get $units $inst}]
set synthesized_names [lmap inst $synthesized {dict get $units $inst}]
out "build $build, hrl_top over its unit netlists, $corner, ASAP7 $corner_name, clock clk $period ps"
if {[llength $synthesized] == 0} {
  out "every unit routed, with its own clock tree and parasitics"
} else {
  out "NOT A SIGN-OFF RESULT: routed [expr {[llength $routed_names] ? [join $routed_names {, }] : {none}}],\
synthesized with ideal clocks [join $synthesized_names {, }]"
  foreach name $synthesized_names {
    fail "not a sign-off result, $name is not routed (make -C syn pnr-${build}_[string range $name 4 end])"
  }
}
out "The nets of hrl_top have no layout. Each net that leaves a unit is ideal in this run, with no\
resistance or capacitance, from its driver to every load, also inside the routed units, because\
OpenSTA takes no parasitics from a unit's SPEF for a net that continues outside it. The clock reaches\
the root buffer of every unit at 0 ps with no transition."
out ""
out "clock insertion delay (ps)"
out [format "%-18s %-11s %-11s %9s %9s %9s %9s %6s" instance netlist clock reference_min \
  reference_max tree_min tree_max sinks]
foreach {inst module} $units {
  set kind [expr {[dict exists $routed $inst] ? {routed propagated} : {synthesized ideal}}]
  lassign [dict get $reference $inst] early late
  lassign [dict get $tree $inst] low high count
  out [format "%-18s %-11s %-11s %9s %9s %9s %9s %6s" $inst {*}$kind [ps $early] [ps $late] \
    $low $high $count]
}

out ""
out "skew between the reference clocks of two units joined by a row (ps). For hold, the late\
receiver clock less the early driver clock, at most $budget_skew_ps. For setup, the late driver\
clock less the early receiver clock, at most $budget_wire_ps with the wire ideal. A pair with a\
synthesized unit has no skew to compare."
set pair_format "%-18s %-18s %8s %8s  %s"
out [format $pair_format driver receiver hold setup rows]
set pairs {}
foreach key [dict keys $crossings] {
  lassign $key pattern class driver receiver
  dict lappend pairs [list $driver $receiver] $pattern
}
foreach pair [lsort [dict keys $pairs]] {
  lassign $pair driver receiver
  set rows [join [lsort -unique [dict get $pairs $pair]] " "]
  if {$driver in $synthesized || $receiver in $synthesized} {
    out [format $pair_format $driver $receiver - - $rows]
    continue
  }
  lassign [dict get $reference $driver] driver_early driver_late
  lassign [dict get $reference $receiver] receiver_early receiver_late
  set hold_skew [expr {$receiver_late - $driver_early}]
  set setup_skew [expr {$driver_late - $receiver_early}]
  out [format $pair_format $driver $receiver [ps $hold_skew] [ps $setup_skew] $rows]
  if {$hold_skew > $budget_skew_ps} {
    fail "the reference clock of $receiver is up to [ps $hold_skew] ps after that of $driver, more\
than the $budget_skew_ps ps of hold skew that the budget allows"
  }
  if {$setup_skew > $budget_wire_ps} {
    fail "the reference clock of $driver is up to [ps $setup_skew] ps after that of $receiver, more\
than the $budget_wire_ps ps of wire and skew that the budget allows"
  }
}

out ""
lassign $io_arrival io_early io_late
out "block ports, timed against [get_full_name $io_reference] at [ps $io_early] to [ps $io_late] ps.\
The offset is the late clock of the unit's reference less that of the block's reference."
out [format "%-9s %-18s %9s %9s %8s" interface instance reference_min reference_max offset]
foreach {interface inst} $interfaces {
  lassign [dict get $reference $inst] early late
  set offset [expr {$inst in $synthesized || $io_inst in $synthesized ? "-" \
    : [ps [expr {$late - $io_late}]]}]
  out [format "%-9s %-18s %9s %9s %8s" $interface $inst [ps $early] [ps $late] $offset]
}

out ""
out "worst slack by class of path (ps)"
out [format $class_format class name driver receiver setup hold "worst setup path"]
lappend lines {*}$class_lines
write_summary
