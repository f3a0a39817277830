# Measure each unit's port budgets on the full-size netlist for unit_budgets.txt

set corners {WC BC}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(GL_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(GL_NETLIST)
link_design gl_lsu
read_sdc $::env(GL_SDC)

# The reset tree is built in placement, so the netlist's reset timing means
# nothing yet. The units get the LSU's own reset budget instead.
set reset_port $::env(GL_RESET)
set_false_path -from [get_ports $reset_port]

# Pin properties read stale data until the timing has been updated once
report_worst_slack -max
report_worst_slack -min

set period [get_property [get_clocks core_clock] period]
set step 10
set infinity 1e29

proc round_up {value} {
  global step
  return [expr {int(ceil($value / $step)) * $step}]
}

proc round_down {value} {
  global step
  return [expr {int(floor($value / $step)) * $step}]
}

# Arrival and required time at one load or driver, for setup (max) or hold (min)
proc pin_times {object delay} {
  set times {}
  foreach edge {rise fall} {
    set arrival [get_property $object arrival_${delay}_$edge]
    set slack [get_property $object slack_${delay}_$edge]
    if {$arrival eq "" || $slack eq ""} {
      continue
    }
    if {abs($arrival) >= $::infinity || abs($slack) >= $::infinity} {
      continue
    }
    # Setup slack is required minus arrival, hold slack the other way round
    if {$delay eq "max"} {
      lappend times [list $arrival [expr {$arrival + $slack}]]
    } else {
      lappend times [list $arrival [expr {$arrival - $slack}]]
    }
  }
  return $times
}

# The drivers (for an input) or loads (for an output) of a unit port that
# lie outside the unit, top ports included
proc outside_objects {hier_pin instance_name direction} {
  set objects {}
  set net [get_nets -quiet -of_objects $hier_pin]
  if {$net eq ""} {
    return {}
  }
  set pins [$net connected_pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {[get_property $pin is_hierarchical]} {
      continue
    }
    if {[string first "$instance_name/" [get_full_name $pin]] == 0} {
      continue
    }
    set pin_direction [get_property $pin direction]
    if {[get_property $pin is_port]} {
      set far_side [expr {$pin_direction eq $direction}]
    } else {
      set far_side [expr {$pin_direction eq ($direction eq "input" ? "output" : "input")}]
    }
    if {$far_side} {
      lappend objects $pin
    }
  }
  return $objects
}

# Unit instances of the top
set instances {}
foreach inst [get_cells *] {
  if {![get_property $inst is_hierarchical]} {
    continue
  }
  set ref [get_property $inst ref_name]
  foreach unit $::env(GL_UNITS) {
    if {[regexp "^\\\\?${unit}(\\\$|\$)" $ref]} {
      dict set instances $unit [get_property $inst full_name]
    }
  }
}

# Budgets per port group, each the worst over the group's bits. A top-level
# port on the far side brings the arrival or required time of its own budget.
set rows {}
set direct_ports {}
foreach unit $::env(GL_UNITS) {
  if {![dict exists $instances $unit]} {
    error "no instance of $unit in the netlist"
  }
  set instance_name [dict get $instances $unit]
  set directions {}
  set max_delays {}
  set min_delays {}
  foreach hier_pin [get_pins -of_objects [get_cells $instance_name]] {
    set name [string range [get_property $hier_pin full_name] \
                [string length "$instance_name/"] end]
    regsub {\[[0-9]+\]$} $name {} group
    if {$group eq "i_clk"} {
      continue
    }
    set direction [get_property $hier_pin direction]
    dict set directions $group $direction
    foreach object [outside_objects $hier_pin $instance_name $direction] {
      if {[get_property $object is_port] && [llength [pin_times $object max]] > 0} {
        dict lappend direct_ports "$unit $group" [get_full_name $object]
      }
      set setup [pin_times $object max]
      set hold [pin_times $object min]
      foreach time $setup {
        lassign $time arrival required
        if {$direction eq "input"} {
          dict lappend max_delays $group $arrival
        } else {
          dict lappend max_delays $group [expr {$period - $required}]
        }
      }
      foreach time $hold {
        lassign $time arrival required
        if {$direction eq "input"} {
          dict lappend min_delays $group $arrival
        } else {
          dict lappend min_delays $group [expr {-$required}]
        }
      }
    }
  }

  # A port with no timed path keeps the LSU's budgets from the SDC
  foreach group [lsort [dict keys $directions]] {
    set short [expr {[dict get $directions $group] eq "input" ? "in" : "out"}]
    if {$group eq $reset_port || ![dict exists $max_delays $group] ||
        ![dict exists $min_delays $group]} {
      lappend rows [list $unit $group $short]
      continue
    }
    set max_delay [tcl::mathfunc::max {*}[dict get $max_delays $group]]
    set min_delay [tcl::mathfunc::min {*}[dict get $min_delays $group]]
    lappend rows [list $unit $group $short [round_up $max_delay] [round_down $min_delay]]
  }
}

if {$::env(GL_OUTPUT) ne ""} {
  set out [open $::env(GL_OUTPUT) w]
  puts $out "# Generated by make budgets (syn/unit_budgets.tcl) from the netlist of make synth, do not edit"
  puts $out "# unit port direction max_ps min_ps"
  set fallback 0
  foreach row $rows {
    if {[llength $row] == 3} {
      puts $out [format "# %-8s %-28s %-3s keeps the LSU's budgets" {*}$row]
      incr fallback
    } else {
      puts $out [format "%-8s %-28s %-3s %6d %6d" {*}$row]
    }
  }
  close $out
  puts "unit budgets written to $::env(GL_OUTPUT), $fallback port groups on the LSU's budgets"
}

# Top-level budgets as the flow's canonical SDC states them. A safe
# interpreter reads the file and records only the port delays.
set reader [interp create -safe]
$reader eval {
  set budgets {}
  proc unknown {args} {}
  proc get_ports {names} {
    return $names
  }
  proc port_delay {args} {
    set kinds [expr {"-max" in $args ? "max" : ("-min" in $args ? "min" : "max min")}]
    foreach port [lindex $args end] {
      foreach kind $kinds {
        dict set ::budgets "$port $kind" [lindex $args 0]
      }
    }
  }
  interp alias {} set_input_delay {} port_delay
  interp alias {} set_output_delay {} port_delay
}
set sdc [open $::env(GL_SDC)]
$reader eval [read $sdc]
close $sdc
set sdc_budgets [$reader eval {set budgets}]
interp delete $reader

# Check of the table
# A unit port that a top-level port reaches without a cell must not get a
# looser budget than that port: a smaller max delay or a larger min delay.
set table {}
set budget_file [open $::env(GL_TABLE)]
while {[gets $budget_file line] >= 0} {
  if {[regexp {^\s*(#|$)} $line]} {
    continue
  }
  if {[llength $line] != 5 || ![string is double [lindex $line 3]] ||
      ![string is double [lindex $line 4]]} {
    error "cannot parse this line of $::env(GL_TABLE): $line"
  }
  dict set table [lrange $line 0 1] [lrange $line 3 4]
}
close $budget_file

set flagged 0
foreach key [lsort [dict keys $direct_ports]] {
  set ports [lsort -unique [dict get $direct_ports $key]]
  if {![dict exists $table $key]} {
    puts "flagged: $key has no row, and top-level [lindex $ports 0] reaches it without a cell"
    incr flagged
    continue
  }
  lassign [dict get $table $key] unit_max unit_min
  set worst_max -$infinity
  set worst_min $infinity
  foreach port $ports {
    foreach kind {max min} {
      if {![dict exists $sdc_budgets "$port $kind"]} {
        error "the SDC sets no $kind delay on $port"
      }
    }
    if {[dict get $sdc_budgets "$port max"] > $worst_max} {
      set worst_max [dict get $sdc_budgets "$port max"]
      set max_port $port
    }
    if {[dict get $sdc_budgets "$port min"] < $worst_min} {
      set worst_min [dict get $sdc_budgets "$port min"]
      set min_port $port
    }
  }
  if {$unit_max < $worst_max || $unit_min > $worst_min} {
    puts [format "flagged: %s %s has max %s min %s, but %s has max %.1f and %s min %.1f" {*}$key \
            $unit_max $unit_min $max_port $worst_max $min_port $worst_min]
    incr flagged
  }
}
puts "budget check of $::env(GL_TABLE): [dict size $direct_ports] port groups reached\
  without a cell from a top-level port, $flagged flagged"
if {$flagged > 0} {
  error "unit budgets looser than the top-level budgets"
}
