# Every connection between two units of hrl_top takes its split of the period from one row below,
# read by the constraints of both units. The driving unit has the launch share of the period from
# the clock at its reference pin to its port, and its output delay is the rest of the period. The
# receiving unit sees the launch share plus the wire allowance as its input delay. The two halves
# of a path therefore add up to the period with the wire allowance between them. A change to a row
# voids the layouts of both units that the connection joins.

set budget_wire_ps 50

# launch shares by the logic that the driver has between its flops or macros and the port
#   flop     a flop of the driver, with at most a buffer tree to the port
#   ram      a macro read and the read multiplexer of the RAM wrapper
#   relay    a neighbor's flop passed on through one gate of the driver
#   decode   requests and gate enables decoded from the driver's flops in the cycle they are used
#   request  a RAM request that the loop decodes from a cell bank read in the same cycle
array set budget_launch_pct {
  flop 0.15
  relay 0.35
  ram 0.40
  decode 0.55
  request 0.75
}

# One row per connection: net pattern, class. A unit port carries the name of its net.
# ctl_ingest_enable is store_ctl_init_busy gated by a flop of ctl, and ingest passes it on to
# s_axis_tready in the same cycle, so it is a relay. Every ingest_ctl_ port is a flop of ingest.
set budget_connections {
  {rst_n flop}
  {rst_sync_n flop}

  {ctl_ingest_enable relay}
  {ctl_ingest_cfg flop}
  {ctl_ingest_payload_free decode}
  {ctl_ingest_payload_segments decode}
  {ctl_ingest_fill_grant flop}
  {ingest_ctl_* flop}

  {ingest_store_* decode}
  {ingest_pend_set_* decode}
  {store_cell_rdata* ram}

  {ingest_hitbuf_* decode}
  {walk_store_row_* request}
  {hitbuf_walk_ptr_rdata* ram}
  {emit_hitbuf_word_* decode}
  {hitbuf_emit_word_rdata* ram}

  {ctl_pend_gate_en* decode}
  {ctl_pend_clear_all* flop}
  {ctl_store_scrub_* flop}
  {store_ctl_* flop}
  {ctl_walk_frame* flop}
  {walk_ctl_* flop}

  {walk_emit_* flop}
  {emit_ctl_* flop}
}

# the block's own ports keep their share outside the block
set budget_block_pct 0.3
set budget_block_ports {s_axis_* m_axis_* psel penable pwrite paddr* pwdata* pstrb* pprot* prdata*
  pready pslverr}

proc budget_class {port_name} {
  foreach row $::budget_connections {
    lassign $row pattern class
    if {[string match $pattern $port_name]} {
      return $class
    }
  }
  return ""
}

proc budget_is_block_port {port_name} {
  foreach pattern $::budget_block_ports {
    if {[string match $pattern $port_name]} {
      return 1
    }
  }
  return 0
}

# Sets the delays of every data port of the current unit against the clock at reference_pin. A
# port that matches no row is an error, so no port is left untimed.
proc budget_apply {clock_name period reference_pin skip_ports} {
  set wire $::budget_wire_ps
  foreach port [get_ports *] {
    set name [get_full_name $port]
    set base [regsub {\[.*$} $name ""]
    if {[lsearch -exact $skip_ports $base] >= 0} {
      continue
    }
    set direction [get_property $port direction]
    if {[budget_is_block_port $base]} {
      set launch [expr {$period * (1.0 - $::budget_block_pct)}]
      set arrival [expr {$period * $::budget_block_pct}]
    } else {
      set class [budget_class $base]
      if {$class eq ""} {
        error "port $name matches no connection of the budget table"
      }
      set launch [expr {$period * $::budget_launch_pct($class)}]
      set arrival [expr {$launch + $wire}]
    }
    if {$direction eq "input"} {
      set_input_delay -max $arrival -clock $clock_name -reference_pin $reference_pin $port
      set_input_delay -min 0 -clock $clock_name -reference_pin $reference_pin $port
    } else {
      set_output_delay -max [expr {$period - $launch}] -clock $clock_name \
        -reference_pin $reference_pin $port
      set_output_delay -min 0 -clock $clock_name -reference_pin $reference_pin $port
    }
  }
}
