# Area and pre-placement timing of the synthesized netlist, run by run_synth.sh

foreach lib $::env(GL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GL_NETLIST)
link_design gl_lsu
read_sdc $::env(GL_SDC)

set check $::env(GL_CHECK)
set path_count $::env(GL_PATHS)
set reset_port [get_ports $::env(GL_RESET)]

proc section {name} {
  puts "\n== $name"
}

proc dict_value {table key default} {
  if {[dict exists $table $key]} {
    return [dict get $table $key]
  }
  return $default
}

# Leaf cells
set leaves {}
foreach inst [get_cells -hierarchical *] {
  if {![get_property $inst is_hierarchical]} {
    lappend leaves $inst
  }
}
set unlinked 0
foreach inst $leaves {
  if {[get_property $inst liberty_cell] eq ""} {
    incr unlinked
    puts "no liberty cell: [get_property $inst full_name] ([get_property $inst ref_name])"
  }
}
if {$unlinked > 0} {
  error "$unlinked instances have no liberty cell"
}

if {$check eq "setup"} {
  # Each top-level instance of a unit module counts towards that unit.
  # Cells placed directly in gl_lsu count as top-level glue.
  set unit_of_instance {}
  foreach inst [get_cells *] {
    if {![get_property $inst is_hierarchical]} {
      continue
    }
    set ref [get_property $inst ref_name]
    set unit $ref
    foreach name $::env(GL_UNITS) {
      if {[regexp "^\\\\?${name}(\\\$|\$)" $ref]} {
        set unit $name
      }
    }
    dict set unit_of_instance [get_property $inst name] $unit
  }

  set table {}
  set units_seen {}
  foreach inst $leaves {
    set full [get_property $inst full_name]
    set top [lindex [split $full /] 0]
    if {[dict exists $unit_of_instance $top] && $top ne $full} {
      set unit [dict get $unit_of_instance $top]
    } else {
      set unit gl_lsu_top
    }
    set cell [get_property $inst liberty_cell]
    set area [get_property $cell area]
    set kind [expr {[string match fake* [get_property $cell name]] ? "macro" : "cell"}]
    dict incr table "$unit,$kind,count"
    dict set table "$unit,$kind,area" [expr {[dict_value $table "$unit,$kind,area" 0.0] + $area}]
    dict set units_seen $unit 1
  }

  section "area per unit (um2)"
  puts [format "%-12s %10s %10s %10s %8s %6s" unit cells macros total cells macros]
  set total_cells 0.0
  set total_macros 0.0
  set count_cells 0
  set count_macros 0
  set units [lsort [dict keys $units_seen]]
  foreach unit $units {
    set cell_area [dict_value $table "$unit,cell,area" 0.0]
    set macro_area [dict_value $table "$unit,macro,area" 0.0]
    set cell_count [dict_value $table "$unit,cell,count" 0]
    set macro_count [dict_value $table "$unit,macro,count" 0]
    puts [format "%-12s %10.1f %10.1f %10.1f %8d %6d" $unit $cell_area $macro_area \
            [expr {$cell_area + $macro_area}] $cell_count $macro_count]
    set total_cells [expr {$total_cells + $cell_area}]
    set total_macros [expr {$total_macros + $macro_area}]
    incr count_cells $cell_count
    incr count_macros $macro_count
  }
  puts [format "%-12s %10.1f %10.1f %10.1f %8d %6d" total $total_cells $total_macros \
          [expr {$total_cells + $total_macros}] $count_cells $count_macros]
  foreach name $::env(GL_UNITS) {
    if {[lsearch $units $name] < 0} {
      error "unit $name has no cells in the netlist"
    }
  }

  # Predictor share of the total area, against the specification's 10%
  section "predictor area share"
  set predictor_area 0.0
  set missing {}
  foreach unit {gl_at gl_vt gl_vpf} {
    if {[lsearch $units $unit] < 0} {
      lappend missing $unit
      continue
    }
    foreach kind {cell macro} {
      set predictor_area [expr {$predictor_area + [dict_value $table "$unit,$kind,area" 0.0]}]
    }
  }
  if {[llength $missing] > 0} {
    puts "not measured: [join $missing {, }] not in this build"
  } else {
    set share [expr {100.0 * $predictor_area / ($total_cells + $total_macros)}]
    puts [format "share %.2f %% (%.1f um2)" $share $predictor_area]
  }

  # Reset fan-out
  # The reset input is not buffered before placement, so its paths are
  # listed here and left out of the slack figures that follow.
  section "reset port"
  set reset_loads 0
  foreach top_pin [get_pins -of_objects [get_nets $::env(GL_RESET)]] {
    if {![get_property $top_pin is_hierarchical]} {
      incr reset_loads
      continue
    }
    set inner_net [get_nets -quiet [get_property $top_pin full_name]]
    foreach pin [get_pins -quiet -of_objects $inner_net] {
      if {[get_property $pin direction] eq "input" && ![get_property $pin is_hierarchical]} {
        incr reset_loads
      }
    }
  }
  puts "$::env(GL_RESET) drives $reset_loads cell inputs directly"
  report_checks -path_delay max -from $reset_port -format end
}
set_false_path -from $reset_port

# Worst paths, one per endpoint
proc unit_of_pin {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set instance [get_property [get_cells -of_objects $pin] full_name]
  if {[string first / $instance] < 0} {
    return gl_lsu_top
  }
  return [lindex [split $instance /] 0]
}

# Logic depth, the instances crossed and the unit ports the path leaves by
proc trace_path {path_end} {
  set depth 0
  set units {}
  set ports {}
  set points [get_property $path_end points]
  set previous ""
  set previous_net ""
  foreach point $points {
    set pin [get_property $point pin]
    set unit [unit_of_pin $pin]
    if {$unit ne $previous} {
      if {$previous ne "" && $previous ne "port"} {
        lappend ports $previous_net
      }
      lappend units $unit
      set previous $unit
    }
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr depth
      set previous_net [get_property [get_nets -of_objects $pin] full_name]
    }
  }
  # The launching register's own clock-to-output arc is not a logic level
  if {![get_property [get_property [lindex $points 0] pin] is_port]} {
    incr depth -1
  }
  return [list $depth [join $units " > "] $ports]
}

set delay_type [expr {$check eq "setup" ? "max" : "min"}]
set path_ends [find_timing_paths -path_delay $delay_type -group_path_count $path_count \
                 -endpoint_path_count 1 -sort_by_slack]
if {[llength $path_ends] == 0} {
  error "no constrained $check paths found"
}

section "worst $check paths"
puts [format "%-3s %9s %5s  %s" "#" slack depth "startpoint -> endpoint"]
set rank 0
foreach path_end $path_ends {
  incr rank
  set start [get_property [get_property $path_end startpoint] full_name]
  set end [get_property [get_property $path_end endpoint] full_name]
  lassign [trace_path $path_end] depth route ports
  puts [format "%-3d %9.1f %5d  %s -> %s" $rank [get_property $path_end slack] $depth $start $end]
  puts "                 units: $route"
  if {[llength $ports] > 0} {
    puts "                 leaves by: [join $ports {, }]"
  }
}

section "$check summary"
set worst [get_property [lindex $path_ends 0] slack]
set failing [find_timing_paths -path_delay $delay_type -group_path_count 1000000 \
               -endpoint_path_count 1 -slack_max 0]
set total_negative 0.0
foreach path_end $failing {
  set total_negative [expr {$total_negative + [get_property $path_end slack]}]
}
puts [format "worst slack %.1f ps" $worst]
puts [format "total negative slack %.1f ps" $total_negative]
puts "failing endpoints [llength $failing]"

# Failing endpoints grouped by the units their worst path crosses
section "failing $check routes"
set routes {}
foreach path_end $failing {
  lassign [trace_path $path_end] depth route ports
  set slack [get_property $path_end slack]
  set count 1
  if {[dict exists $routes $route]} {
    lassign [dict get $routes $route] count worst_slack
    incr count
    if {$worst_slack <= $slack} {
      dict set routes $route [lreplace [dict get $routes $route] 0 0 $count]
      continue
    }
  }
  set start [get_property [get_property $path_end startpoint] full_name]
  set end [get_property [get_property $path_end endpoint] full_name]
  dict set routes $route [list $count $slack $depth "$start -> $end"]
}
puts [format "%9s %9s %5s  %s" endpoints worst depth "units, worst path"]
foreach {route data} [lsort -real -index {1 1} -stride 2 $routes] {
  lassign $data count slack depth example
  puts [format "%9d %9.1f %5d  %s" $count $slack $depth $route]
  puts "                               $example"
}

# The predicted value leaves the value table's data macro late in the cycle,
# against its own output budget
if {$check eq "setup"} {
  section "o_pred_value margin"
  set pred_end [lindex [find_timing_paths -path_delay max -to [get_ports o_pred_value*]] 0]
  if {$pred_end eq ""} {
    error "no timed path to o_pred_value"
  }
  set pred_slack [get_property $pred_end slack]
  set pred_arrival [get_property [lindex [get_property $pred_end points] end] arrival]
  puts [format "o_pred_value slack %.1f ps, arrives %.1f ps after the edge, required by %.1f ps" \
          $pred_slack $pred_arrival [expr {$pred_arrival + $pred_slack}]]
  report_checks -path_delay max -to [get_ports o_pred_value*] -format full -fields {fanout cap} \
    -digits 1
}

section "worst $check path detail"
report_checks -path_delay $delay_type -format full -fields {fanout slew cap net} -digits 1
section "end"
