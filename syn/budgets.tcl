# Port budgets of the layout units

set top $::env(SYNTH_TOP)
set netlist $::env(SYNTH_NETLIST)
set table $::env(BUDGET_TABLE)
set detail $::env(BUDGET_DETAIL)
set period $::env(CLOCK_PERIOD_NS)

proc fail {message} {
  puts "budgets FAILED: $message"
  exit 1
}

# Read and constrain the design as every timing run does
source syn/read_design.tcl

# Read the rows and run lines of the table
set header {module port direction max_delay_ns}
set rows [dict create]
set runs [dict create]
if {[file exists $table]} {
  set handle [open $table r]
  set number 0
  foreach line [split [read $handle] "\n"] {
    incr number
    if {$line eq "" || [string match "# Port budgets*" $line] || [string match "# Generated*" $line]} {
      continue
    }
    if {[regexp {^# run (\S+): } $line -> run]} {
      dict set runs $run $line
    } elseif {[split $line "\t"] eq $header} {
      continue
    } elseif {[llength [set fields [split $line "\t"]]] == 4 && [lindex $fields 2] in {input output}
      && [string is double -strict [lindex $fields 3]]} {
      dict set rows [lrange $fields 0 2] [lindex $fields 3]
    } else {
      close $handle
      fail "$table:$number: unparsed line: $line"
    }
  }
  close $handle
}

# Constrain the ports of the top with its own rows
# A top timed with the layout constraints has taken its rows from the same table already, bits
# included. Otherwise each bit of a bus takes the row of the bus, and ports without a row keep
# syn/pgh.sdc.
set constrained 0
set from_sdc [expr {[info exists budget_table] &&
  [file normalize $budget_table] eq [file normalize $table]}]
foreach port [concat [all_inputs] [all_outputs]] {
  regsub {_\d+_$} [get_full_name $port] {} bus
  set direction [get_property $port direction]
  if {![dict exists $rows [list $top $bus $direction]]} {
    continue
  }
  incr constrained
  if {$from_sdc} {
    continue
  }
  set delay [dict get $rows [list $top $bus $direction]]
  if {$direction eq "input"} {
    set_input_delay -max $delay -clock clk $port
  } else {
    set_output_delay -max $delay -clock clk $port
  }
}
puts "budgets: $constrained ports of $top constrained by their rows"

# Read the instances of the top module, the instances of the listed modules inside them,
# the port directions and the assignments of every module
set nested_modules [expr {[info exists ::env(BUDGET_MODULES)] ? $::env(BUDGET_MODULES) : ""}]
set instances {}
set nested {}
set connections [dict create]
set directions [dict create]
set assigns [dict create]
set children [dict create]
set leaf_pins [dict create]
set module ""
set key ""
set leaf ""
set handle [open $netlist r]
while {[gets $handle line] >= 0} {
  if {[regexp {^module \\?([^ (]+)} $line -> module]} {
    continue
  }
  if {[regexp {^  (input|output) (\S+);$} $line -> direction port]} {
    dict set directions $module $port $direction
  } elseif {[regexp {^  assign (.+?)\s*=\s*(.+?)\s*;$} $line -> left right]} {
    dict lappend assigns $module [string trimleft $left \\] [string trimleft $right \\]
  } elseif {[regexp {^  \\?(\S+)\s+\\?(\S+)\s+\($} $line -> cell instance]} {
    set key ""
    set leaf ""
    if {![string match pgh_* $cell]} {
      set leaf $instance
      continue
    }
    if {$module eq $top} {
      set key $instance
      lappend instances [list $instance $cell ""]
    } else {
      set key "$module $instance"
      dict lappend children $module [list $instance $cell]
      if {[lindex [split $cell {$}] 0] in $nested_modules} {
        lappend nested [list $module $instance $cell]
      }
    }
    dict set connections $key {}
  } elseif {[regexp {^    \.(\w+)\((.*?)\),?$} $line -> port net]} {
    set net [string trim [string trimleft $net \\]]
    if {$key ne ""} {
      dict lappend connections $key $port $net
    } elseif {$leaf ne "" && [dict exists $directions $module $net] && ![dict exists $leaf_pins $module $net]} {
      dict set leaf_pins $module $net "$leaf/$port"
    }
  } elseif {[string match "  );*" $line]} {
    set key ""
    set leaf ""
  }
}
close $handle
if {[llength $instances] == 0} {
  fail "no unit instance in module $top of $netlist"
}
puts "budgets: [llength $instances] instances in $netlist"

# Name a listed module's instance by its path from the top
set scope_module [dict create]
foreach entry $instances {
  dict set scope_module [lindex $entry 0] [lindex $entry 1]
}
set module_scope [dict create]
dict for {scope cell} $scope_module {
  dict set module_scope $cell $scope
}
foreach entry $nested {
  lassign $entry parent instance cell
  if {![dict exists $module_scope $parent]} {
    continue
  }
  set scope [dict get $module_scope $parent]
  dict set connections "$scope/$instance" [dict get $connections "$parent $instance"]
  lappend instances [list "$scope/$instance" $cell $scope]
}

proc find {groups name} {
  upvar $groups parents
  while {[dict exists $parents $name] && [dict get $parents $name] ne $name} {
    set name [dict get $parents $name]
  }
  return $name
}

proc join_names {groups first second} {
  upvar $groups parents
  set first [find parents $first]
  set second [find parents $second]
  dict set parents $first $first
  dict set parents $second $first
}

proc constant {net} {
  regexp {^\d+'[bh]} $net
}

# Group the nets of each scope that an assignment or an instance joins, since the flat
# netlist keeps one name of each group. A group joined to a constant is tied.
set groups [dict create]
foreach scope [concat [list ""] [dict keys $scope_module]] {
  set parent [expr {$scope eq "" ? $top : [dict get $scope_module $scope]}]
  set scope_groups [dict create]
  if {[dict exists $assigns $parent]} {
    foreach {left right} [dict get $assigns $parent] {
      join_names scope_groups $left [expr {[constant $right] ? "constant" : $right}]
    }
  }
  foreach entry $instances {
    lassign $entry instance cell owner
    if {$owner ne $scope || ![dict exists $assigns $cell]} {
      continue
    }
    set unit_groups [dict create]
    foreach {left right} [dict get $assigns $cell] {
      join_names unit_groups $left [expr {[constant $right] ? "constant" : $right}]
    }
    set first [dict create]
    foreach {port net} [dict get $connections $instance] {
      if {$net eq "" || [constant $net]} {
        continue
      }
      set group [find unit_groups $port]
      if {$group eq [find unit_groups constant]} {
        join_names scope_groups constant $net
      } elseif {[dict exists $first $group]} {
        join_names scope_groups [dict get $first $group] $net
      } else {
        dict set first $group $net
      }
    }
  }
  set members [dict create]
  foreach name [dict keys $scope_groups] {
    dict lappend members [find scope_groups $name] $name
  }
  dict set groups $scope [list $scope_groups $members]
}
puts "budgets: nets grouped in [dict size $groups] scopes"

# Split a port name into its bus and bit index, as Yosys (name_3_) or OpenROAD (name[3]) writes it
proc pin_bit {pin} {
  set index {}
  set other {}
  if {![regexp {^(.*)(?:_(\d+)_|\[(\d+)\])$} $pin -> bus index other]} {
    set bus $pin
  }
  return [list $bus $index$other]
}

proc timed {value} {
  expr {[string is double -strict $value] && abs($value) < 1e10}
}

# Look a net or port up by name, first in the database, because a search by name for an
# object that does not exist takes tens of milliseconds
proc object_by_name {command name} {
  set name [string map {[ \\[ ] \\]} [string map {\\ {}} $name]]
  set block [ord::get_db_block]
  if {$command eq "get_nets" && [$block findNet $name] eq "NULL"
      || $command eq "get_ports" && [$block findBTerm $name] eq "NULL"} {
    return {}
  }
  $command -quiet $name
}

# Find the flat net of a net of a scope, or tied, or missing
# A port of a unit's module is found on the top's net of that port.
proc resolve {scope net} {
  global groups scope_module directions connections
  if {$net eq "" || [constant $net]} {
    return tied
  }
  lassign [dict get $groups $scope] scope_groups members
  set group [find scope_groups $net]
  if {$group eq [find scope_groups constant]} {
    return tied
  }
  set names [expr {[dict exists $members $group] ? [dict get $members $group] : [list $net]}]
  foreach name $names {
    if {$scope ne "" && [dict exists $directions [dict get $scope_module $scope] $name]} {
      set outside [dict get $connections $scope]
      if {[dict exists $outside $name]} {
        return [resolve "" [dict get $outside $name]]
      }
      continue
    }
    set flat [object_by_name get_nets [expr {$scope eq "" ? $name : "$scope/$name"}]]
    if {[llength $flat]} {
      return [list net $flat]
    }
  }

  # A top port tied inside its unit leaves only the tie cell's net
  set bterm [[ord::get_db_block] findBTerm $net]
  if {$scope eq "" && $bterm ne "NULL"} {
    return [list net [object_by_name get_nets [[$bterm getNet] getName]]]
  }
  return missing
}

# Find the flat net of a port at a cell pin inside its instance, or inside a kept module
# within it, where no name of the port's net group is left in the flat netlist
proc inside_net {path cell port} {
  global leaf_pins children connections assigns
  set block [ord::get_db_block]
  set names [list $port]
  if {[dict exists $assigns $cell]} {
    set local [dict create]
    foreach {left right} [dict get $assigns $cell] {
      join_names local $left $right
    }
    set group [find local $port]
    set names [lmap name [dict keys $local] {expr {[find local $name] eq $group ? $name : [continue]}}]
    lappend names $port
  }
  foreach name [lsort -unique $names] {
    if {[dict exists $leaf_pins $cell $name]} {
      set entry [dict get $leaf_pins $cell $name]
      set slash [string last / $entry]
      set inst [$block findInst [string map {[ \\[ ] \\]} \
        [string map {\\ {}} "$path/[string range $entry 0 $slash-1]"]]]
      if {$inst ne "NULL"} {
        set iterm [$inst findITerm [string range $entry $slash+1 end]]
        if {$iterm ne "NULL" && [$iterm getNet] ne "NULL"} {
          return [object_by_name get_nets [[$iterm getNet] getName]]
        }
      }
    }
    if {![dict exists $children $cell]} {
      continue
    }
    foreach child [dict get $children $cell] {
      lassign $child instance child_cell
      foreach {child_port net} [dict get $connections "$cell $instance"] {
        if {$net eq $name} {
          set flat [inside_net "$path/$instance" $child_cell $child_port]
          if {[llength $flat]} {
            return $flat
          }
        }
      }
    }
  }
  return {}
}

# Find the driver of each unit port's net before buffering renames the nets
# The driver is a pin, an input port of the top, or none for a tied or undriven net.
set drivers [dict create]
set unplaced 0
foreach entry $instances {
  lassign $entry instance cell scope
  if {[llength [get_lib_cells -quiet */$cell]]} {
    continue
  }
  foreach {port net} [dict get $connections $instance] {
    if {$port eq "clk_i"} {
      continue
    }
    set flat [resolve $scope $net]
    if {$flat eq "tied"} {
      dict set drivers "$instance $port" {}
      continue
    }
    # A port whose net has no name left and no cell pin inside its instance is unused or tied
    if {$flat eq "missing"} {
      set flat [list net [inside_net $instance $cell $port]]
    }
    set flat [lindex $flat 1]
    if {[llength $flat] == 0} {
      dict set drivers "$instance $port" {}
      incr unplaced
      continue
    }
    set driver [get_pins -quiet -of_objects $flat -filter "direction == output"]
    if {[llength $driver] == 0} {
      set driver [get_ports -quiet -of_objects $flat -filter "direction == input"]
    }
    dict set drivers "$instance $port" [lrange $driver 0 0]
  }
}
puts "budgets: drivers of [dict size $drivers] unit port bits found, $unplaced without a net"

# Buffer as the timing run does
repair_design -pre_placement -buffer_gain 4.0
set sta_recovery_removal_checks_enabled 0

# Name the unit instance that holds a cell, the deepest one where instances nest
proc owner {cell} {
  global instances
  set best ""
  foreach entry $instances {
    set instance [lindex $entry 0]
    if {($cell eq $instance || [string first "$instance/" $cell] == 0)
        && [string length $instance] > [string length $best]} {
      set best $instance
    }
  }
  return $best
}

# List the loads of a driver outside a unit instance, each group with the pin that drives it
# A buffer of repair_design inside the instance passes its own loads on.
proc outside_loads {driver source} {
  set groups {}
  set loads {}
  foreach load [get_pins -quiet -of_objects [get_nets -of_objects $driver] -filter "direction == input"] {
    set cell [string map {\\ {}} [get_full_name [get_cells -of_objects $load]]]
    if {[owner $cell] ne $source} {
      lappend loads $load
    } elseif {[regexp {(^|/)gain\d+$} $cell]} {
      set buffered [get_pins -of_objects [get_cells -of_objects $load] -filter "direction == output"]
      lappend groups {*}[outside_loads $buffered $source]
    }
  }
  if {[llength $loads]} {
    lappend groups $driver $loads
  }
  return $groups
}

# Charge every boundary between units with the wiring of its two pins
# Each net that a unit port drives gets twice the pin reserve as wire delay to every load
# outside the driving instance. A path then pays the reserve on both sides of each boundary
# that it crosses, and a path through a unit keeps the reserve of its input and its output.
set reserve $::env(BUDGET_PIN_RESERVE_NS)
set charged_nets 0
set charged_loads 0
set charged [dict create]
foreach key [dict keys $drivers] {
  set driver [dict get $drivers $key]
  if {[llength $driver] == 0 || [string match *_p_Port $driver]} {
    continue
  }
  set name [get_full_name $driver]
  if {[dict exists $charged $name]} {
    continue
  }
  dict set charged $name 1
  set source [owner [string map {\\ {}} [get_full_name [get_cells -of_objects $driver]]]]
  set count 0
  foreach {from loads} [outside_loads $driver $source] {
    set_assigned_delay -net -max -from $from -to $loads [expr {2.0 * $reserve}]
    incr count [llength $loads]
  }
  if {$count} {
    incr charged_nets
    incr charged_loads $count
  }
}
puts "budgets: $charged_nets boundary nets charged with [format %.2f [expr {2.0 * $reserve}]] ns to $charged_loads loads"

# Collect the loads of a net beyond the buffers of repair_design, each with the instance that
# holds it, and an output port with none
proc net_loads {net} {
  set loads {}
  set port [object_by_name get_ports [get_full_name $net]]
  if {[llength $port] == 1 && [get_property $port direction] eq "output"} {
    lappend loads $port ""
  }
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set cell [string map {\\ {}} [get_full_name [get_cells -of_objects $pin]]]
    if {[regexp {(^|/)gain\d+$} $cell]} {
      set buffered [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == output"]
      lappend loads {*}[net_loads [get_nets -of_objects $buffered]]
    } else {
      lappend loads $pin $cell
    }
  }
  return $loads
}

proc port_net {port} {
  set net [[[ord::get_db_block] findBTerm [get_full_name $port]] getNet]
  object_by_name get_nets [$net getName]
}

proc arrival {pin} {
  set times [lmap edge {rise fall} {get_property $pin arrival_max_$edge}]
  set times [lmap time $times {expr {[timed $time] ? $time : [continue]}}]
  if {[llength $times] == 0} {
    return none
  }
  tcl::mathfunc::max {*}$times
}

proc slack {object} {
  set slack [get_property $object slack_max]
  expr {[timed $slack] ? $slack : "none"}
}

# Give each side of a port bit its pin reserve and half of its slack
# The boundary time b = a + r + s / 2 takes the arrival a at the driver and the slack s, with
# the pin reserve r charged above. An input is timed at the first cells inside the unit, after
# the charge and the buffers of repair_design, so it takes a - r there. The loading unit's input
# budget is b and the driving unit's output budget T - b, so the two add up to at least one
# period. Since both the arrival and the required time a + s grow by at least the delay between
# two pins, so does b, and a path from an input to an output of the same unit keeps its own
# delay and both reserves between the rows of its two bits.
set budgets [dict create]
set timed_bits [dict create]
set bit_times [dict create]
set net_loads [dict create]
set bits 0
set untimed 0
set out [open $detail w]
puts $out "instance\tmodule\tpin\tdirection\tarrival_ns\tslack_ns\tboundary_ns\tmax_delay_ns"
foreach entry $instances {
  lassign $entry instance cell
  set module [lindex [split $cell {$}] 0]
  puts "budgets: timing the ports of $instance ($module)"
  set pins {}
  if {[llength [get_lib_cells -quiet */$cell]]} {
    # A model instance is timed at its own pins
    set leaf [object_by_name get_cells $instance]
    if {[llength $leaf] != 1} {
      fail "no instance $instance of $cell in the timing netlist"
    }
    foreach pin [get_pins -of_objects $leaf] {
      set name [get_property $pin lib_pin_name]
      if {$name ne "clk_i"} {
        lappend pins $name [get_property $pin direction] [arrival $pin] [slack $pin] \
          [expr {[get_property $pin direction] eq "input" ? -$reserve : $reserve}]
      }
    }
  } else {
    foreach {port net} [dict get $connections $instance] {
      if {![dict exists $directions $cell $port]} {
        fail "$instance.$port has no direction in module $cell"
      }
      set direction [dict get $directions $cell $port]
      if {![dict exists $drivers "$instance $port"]} {
        continue
      }
      set driver [dict get $drivers "$instance $port"]
      if {[llength $driver] == 0} {
        lappend pins $port $direction none none 0.0
        continue
      }
      set from_port [string match *_p_Port $driver]
      if {$from_port} {
        set driven [port_net $driver]
      } else {
        set driven [get_nets -of_objects $driver]
      }
      set times {}
      set slacks {}
      set name [get_full_name $driven]
      if {![dict exists $net_loads $name]} {
        dict set net_loads $name [net_loads $driven]
      }
      foreach {load holder} [dict get $net_loads $name] {
        set held [expr {[string first "$instance/" $holder] == 0}]
        if {$direction eq "input" && $held} {
          lappend times [arrival $load]
          lappend slacks [slack $load]
        } elseif {$direction eq "output" && !$held} {
          lappend slacks [slack $load]
        }
      }
      if {$direction eq "output"} {
        set times [expr {$from_port ? "none" : [arrival $driver]}]
      }
      set times [lsearch -all -inline -not -exact $times none]
      set slacks [lsearch -all -inline -not -exact $slacks none]
      set arrival [expr {[llength $times] ? [tcl::mathfunc::max {*}$times] : "none"}]
      set slack [expr {[llength $slacks] ? [tcl::mathfunc::min {*}$slacks] : "none"}]
      set offset [expr {$direction eq "output" ? $reserve : ($from_port ? 0.0 : -$reserve)}]
      lappend pins $port $direction $arrival $slack $offset
    }
  }

  foreach {pin direction arrival slack offset} $pins {
    lassign [pin_bit $pin] bus index
    set key [list $module $bus $direction]
    if {$arrival eq "none" || $slack eq "none" || $slack >= $period} {
      if {$index ne "" && ![dict exists $bit_times $key $index]} {
        dict set bit_times $key $index {}
      }
      incr untimed
      continue
    }
    dict set timed_bits "$instance $pin" 1
    set boundary [expr {$arrival + $offset + $slack / 2.0}]
    set delay [expr {$direction eq "input" ? $boundary : $period - $boundary}]
    puts $out [join [list $instance $module $pin $direction [format %.3f $arrival] [format %.3f $slack] \
      [format %.3f $boundary] [format %.3f $delay]] "\t"]
    if {![dict exists $budgets $key] || [dict get $budgets $key] < $delay} {
      dict set budgets $key $delay
    }
    if {$index ne ""} {
      dict set bit_times $key $index [concat \
        [expr {[dict exists $bit_times $key $index] ? [dict get $bit_times $key $index] : {}}] $delay]
    }
    incr bits
  }
}
close $out
puts "budgets: $bits port bits of [llength $instances] instances timed, $untimed without a timed path"

# Give each bit of a bus its own row where its bits differ
# The bus row takes the largest share outside the unit of any bit, so a bit with a long path
# inside the unit, or on a path through it, may have less time inside than its own path takes.
# A build of the same width reads the row of each bit, and a build of another width the bus row.
# Each bit keeps the largest delay of its instances, and a bit without a timed path takes the
# bus row.
set bit_rows [dict create]
set split_buses 0
dict for {key indices} $bit_times {
  if {![dict exists $budgets $key]} {
    continue
  }
  lassign $key module bus direction
  set bus_delay [dict get $budgets $key]
  set delays [dict create]
  dict for {index bit_delays} $indices {
    dict set delays $index [expr {[llength $bit_delays] ? [tcl::mathfunc::max {*}$bit_delays] : $bus_delay}]
  }
  set values [dict values $delays]
  if {[tcl::mathfunc::max {*}$values] - [tcl::mathfunc::min {*}$values] < 0.0005} {
    continue
  }
  incr split_buses
  dict for {index delay} $delays {
    dict set bit_rows [list $module "$bus\[$index\]" $direction] $delay
  }
}
puts "budgets: $split_buses buses with a row per bit"

# Replace the rows of this run's modules and write the table
set modules [lsort -unique [lmap entry $instances {lindex [split [lindex $entry 1] {$}] 0}]]
dict for {key delay} $rows {
  if {[lindex $key 0] ni $modules} {
    dict set budgets $key $delay
  }
}
dict set runs $top "# run $top: [file tail $netlist] of [clock format [file mtime $netlist] -format {%Y-%m-%d %H:%M} -gmt 1]\
  UTC, ports of $top with [expr {$constrained ? {their rows} : {the delays of syn/pgh.sdc}}], modules [join $modules {, }]"
set handle [open $table w]
puts $handle "# Port budgets of the layout units, for syn/pnr/pgh.sdc"
puts $handle "# Generated by syn/budgets.tcl from the timing netlists of make synth, do not edit"
foreach run [lsort [dict keys $runs]] {
  puts $handle [dict get $runs $run]
}
puts $handle [join $header "\t"]
set budgets [dict merge $budgets $bit_rows]
foreach key [lsort -dictionary [dict keys $budgets]] {
  puts $handle [join [concat $key [format %.3f [dict get $budgets $key]]] "\t"]
}
close $handle
puts "budgets: [dict size $budgets] rows in $table"

# Check that the rows compose at every boundary between two layout units
# Each input bit of a layout unit is paired with each output bit of a layout unit that has the
# same driver, and the two rows that a full-size build reads (the bit's row where its bus has
# rows per bit, the bus row otherwise, no delay without a row) must add up to at least one
# period. An input bit without a timed path in its unit carries none across the boundary,
# and the ports of a model instance and of the top are not paired here.
proc row_of {module pin direction} {
  upvar budgets budgets
  lassign [pin_bit $pin] bus index
  foreach key [list [list $module "$bus\[$index\]" $direction] [list $module $bus $direction]] {
    if {[dict exists $budgets $key]} {
      return [dict get $budgets $key]
    }
  }
  return 0.0
}
set layout_units [expr {[info exists ::env(BUDGET_UNITS)] ? $::env(BUDGET_UNITS) : ""}]
if {[llength $layout_units] == 0} {
  fail "no layout units in BUDGET_UNITS"
}
set driven [dict create]
foreach key [dict keys $drivers] {
  lassign $key instance port
  set cell [lindex [lsearch -exact -inline -index 0 $instances $instance] 1]
  set module [lindex [split $cell {$}] 0]
  set driver [dict get $drivers $key]
  if {$module ni $layout_units || [llength $driver] == 0 || [string match *_p_Port $driver]} {
    continue
  }
  set direction [dict get $directions $cell $port]
  if {$direction eq "input" && ![dict exists $timed_bits $key]} {
    continue
  }
  dict lappend driven [get_full_name $driver] [list $module $port $direction]
}
set pairs 0
set short 0
dict for {driver ends} $driven {
  foreach end $ends {
    lassign $end in_module in_port in_direction
    if {$in_direction ne "input"} {
      continue
    }
    foreach source $ends {
      lassign $source out_module out_port out_direction
      if {$out_direction ne "output"} {
        continue
      }
      incr pairs
      set sum [expr {[row_of $in_module $in_port input] + [row_of $out_module $out_port output]}]
      if {$sum < $period - 0.0005} {
        incr short
        if {$short <= 20} {
          puts "budgets: $out_module.$out_port to $in_module.$in_port: rows add up to [format %.3f $sum] ns"
        }
      }
    }
  }
}
puts "budgets: $pairs boundaries between layout units, $short with rows that add up to less than one period"
if {$pairs == 0} {
  fail "no boundary between layout units found"
}
if {$short} {
  fail "$short boundaries with rows that add up to less than one period"
}
