set load $::env(HRL_LOAD)
set out_dir $::env(HRL_OUT)
set saif_raw $::env(HRL_SAIF)
set saif_scope $::env(HRL_SCOPE)

foreach lib $::env(HRL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(HRL_NETLIST)
link_design hrl_top
read_sdc $::env(HRL_SDC)
set clk_period [get_property [get_clocks clk] period]

# read_saif rejects the further top instances that Verilator writes for the packages, so only the
# tree of the scope is copied for it, and the nets below the scope are keyed by their netlist name
proc read_saif_nets {file_name scope} {
  set scope_path [split $scope /]
  set depth [llength $scope_path]
  set stack {}
  set nets [dict create]
  set kept {}
  set channel [open $file_name r]
  while {[gets $channel raw_line] >= 0} {
    set line [string trim $raw_line]
    set keep [expr {[llength $stack] == 0 || [lindex $stack 0] eq [lindex $scope_path 0]}]
    if {[regexp {^\(INSTANCE (\S+)} $line -> name]} {
      lappend stack $name
      set keep [expr {[lindex $stack 0] eq [lindex $scope_path 0]}]
    } elseif {$line eq "(NET"} {
      lappend stack ""
    } elseif {$line eq ")"} {
      set stack [lrange $stack 0 end-1]
    } elseif {[regexp {^\((\S+) \(T0 [0-9]+\) \(T1 ([0-9]+)\).*\(TC ([0-9]+)\)\)$} $line -> name high toggles]} {
      set instances [lrange $stack 0 end-1]
      if {[lrange $instances 0 [expr {$depth - 1}]] eq $scope_path} {
        set path [concat [lrange $instances $depth end] [list [string map {\\ {}} $name]]]
        set key [join $path .]
        dict set nets $key [list $high $toggles]
        if {[string match *unnamedblk* $key]} {
          dict set nets [regsub -all {\.unnamedblk[0-9]+} $key .#] [list $high $toggles]
        }
      }
    }
    if {$keep} {
      lappend kept $raw_line
    }
  }
  close $channel
  return [list $nets [join $kept \n]]
}

lassign [read_saif_nets $saif_raw $saif_scope] saif_nets saif_text

# the dump opens at the first input beat and Verilator counts the time before it as low, so the
# window is taken from the high time of clk, and DURATION becomes the cycles of the window at the
# SDC period because the testbench clock is 500 MHz
lassign [dict get $saif_nets clk] clk_high clk_toggles
set window [expr {2 * $clk_high}]
set cycles [expr {$clk_toggles / 2}]
set sdc_duration [expr {wide(round($cycles * $clk_period))}]
regsub {\(DURATION [0-9]+\)} $saif_text "(DURATION $sdc_duration)" saif_text
set saif_window $out_dir/window_$load.saif
set target [open $saif_window w]
puts $target $saif_text
close $target
unset saif_text

# ports through read_saif
read_saif -scope $saif_scope $saif_window

# yosys and Verilator number unnamed blocks differently, so both sides drop the number
proc flop_key {nets name} {
  if {![regexp {^(.*)\$_[A-Z0-9]+_[A-Z0-9_]*$} $name -> key]} {
    return ""
  }
  set key [regsub -all {\.\$[0-9]+} $key .#]
  if {[dict exists $nets $key]} {
    return $key
  }
  return ""
}

# flop outputs by instance name
set flop_count 0
set flop_annotated 0
foreach flop [get_cells -quiet -filter "ref_name =~ DFF*"] {
  incr flop_count
  set key [flop_key $saif_nets [get_full_name $flop]]
  if {$key eq ""} {
    continue
  }
  lassign [dict get $saif_nets $key] high toggles
  set activity [expr {double($toggles) / $cycles}]
  set duty [expr {min(1.0, double($high) / $window)}]
  foreach pin [get_pins -quiet -of_objects $flop -filter "direction == output"] {
    set pin_duty [expr {[get_property $pin lib_pin_name] eq "QN" ? 1.0 - $duty : $duty}]
    set_power_activity -pins $pin -activity $activity -duty $pin_duty
  }
  incr flop_annotated
}

# other named nets by their driver
set net_annotated 0
foreach net [get_nets -quiet -filter "full_name !~ _*"] {
  set key [get_full_name $net]
  if {![dict exists $saif_nets $key] || [llength [get_ports -quiet $key]] > 0} {
    continue
  }
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  if {[llength $drivers] != 1 || [string match DFF* [get_property [get_cells -of_objects $drivers] ref_name]]} {
    continue
  }
  lassign [dict get $saif_nets $key] high toggles
  set_power_activity -pins $drivers -activity [expr {double($toggles) / $cycles}] \
    -duty [expr {min(1.0, double($high) / $window)}]
  incr net_annotated
}

report_power -digits 4 > $out_dir/report_$load.txt
report_activity_annotation -report_annotated > $out_dir/annotation_$load.txt

# nets annotated from the file, counted at their drivers
set port_annotated 0
foreach port [get_ports *] {
  if {[get_property $port direction] eq "input" && [dict exists $saif_nets [get_full_name $port]]} {
    incr port_annotated
  }
}
set net_count [llength [get_nets *]]
set origins [dict create]
foreach pin [get_pins -hierarchical * -filter "direction == output"] {
  dict incr origins [lindex [get_property $pin activity] 2]
}
set from_file [expr {$port_annotated + $flop_annotated + $net_annotated}]

set powers [sta::design_power [sta::cmd_scene]]
lassign $powers internal switching leakage total
set clock_total [lindex $powers 15]
lassign [lrange $powers 16 19] macro_internal macro_switching macro_leakage macro_total
set summary [open $out_dir/summary_$load.txt w]
puts $summary [format "%-6s total %7.3f mW, internal %7.3f, switching %7.3f, leakage %7.3f" \
  $load [expr {$total * 1e3}] [expr {$internal * 1e3}] [expr {$switching * 1e3}] \
  [expr {$leakage * 1e3}]]
puts $summary [format "%-6s macros %7.3f mW (%.1f%% of total, internal %.3f, leakage %.3f), clock network %.3f mW" \
  $load [expr {$macro_total * 1e3}] [expr {100.0 * $macro_total / $total}] \
  [expr {$macro_internal * 1e3}] [expr {$macro_leakage * 1e3}] [expr {$clock_total * 1e3}]]
puts $summary [format "%-6s window %d cycles, %d of %d nets from the file (%.1f%%): %d input ports, %d of %d flops, %d named nets" \
  $load $cycles $from_file $net_count [expr {100.0 * $from_file / $net_count}] \
  $port_annotated $flop_annotated $flop_count $net_annotated]
set line [format "%-6s driver pins by activity origin:" $load]
foreach origin [lsort [dict keys $origins]] {
  append line " $origin [dict get $origins $origin]"
}
puts $summary $line
close $summary
