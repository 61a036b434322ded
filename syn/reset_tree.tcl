# Before placement the synchronized reset is one unbuffered net on each level of the hierarchy,
# so it gets a buffer tree here before it is timed. A net inside a child instance is buffered
# down to one root, which makes the child's port one load of its parent's tree.

set reset_tree_cell sg13g2_buf_4
set reset_tree_fanout 8
set reset_tree_serial 0
set reset_tree_buffers 0
set reset_tree_leaves {}

# loads of one net at its own level: leaf inputs and the input pins of child instances
proc reset_tree_loads {net} {
  set loads {}
  set pins [$net pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {[get_property $pin direction] eq "input"} {
      lappend loads $pin
    }
  }
  $pins finish
  return $loads
}

# output net of a buffer or inverter that the reset passes through, NULL for another cell
proc reset_tree_pass_net {pin} {
  set cell [[$pin instance] liberty_cell]
  if {$cell eq "NULL" || !([$cell is_buffer] || [$cell is_inverter])} {
    return NULL
  }
  set pins [[$pin instance] pin_iterator]
  set net NULL
  while {[$pins has_next]} {
    set other [$pins next]
    if {[get_property $other direction] eq "output"} {
      set net [$other net]
    }
  }
  $pins finish
  return $net
}

# Buffers the loads of net in levels of at most reset_tree_fanout until root_count roots are
# left on it.
proc reset_tree_level {net loads root_count} {
  global reset_tree_cell reset_tree_fanout reset_tree_serial reset_tree_buffers
  set parent [$net instance]
  set lib_cell [lindex [get_lib_cells */$reset_tree_cell] 0]
  while {[llength $loads] > $root_count} {
    set count [llength $loads]
    set groups [expr {($count + $reset_tree_fanout - 1) / $reset_tree_fanout}]
    set next {}
    for {set group 0} {$group < $groups} {incr group} {
      set name "reset_tree_[incr reset_tree_serial]"
      set buffer [sta::make_instance_cmd $name $lib_cell $parent]
      set output [sta::make_net_cmd "${name}_x" $parent]
      set cell [$buffer cell]
      sta::connect_pin_cmd $buffer [$cell find_port X] $output
      set first [expr {$group * $count / $groups}]
      set last [expr {($group + 1) * $count / $groups - 1}]
      foreach pin [lrange $loads $first $last] {
        set instance [$pin instance]
        set port [$pin port]
        sta::disconnect_pin_cmd $pin
        sta::connect_pin_cmd $instance $port $output
      }
      sta::connect_pin_cmd $buffer [$cell find_port A] $net
      lappend next [$buffer find_pin A]
      incr reset_tree_buffers
    }
    set loads $next
  }
}

# Buffers net and every net below it. The root keeps up to reset_tree_fanout loads. The leaf
# loads reached are collected in reset_tree_leaves.
proc buffer_reset_tree {net {root_count 0}} {
  global reset_tree_fanout reset_tree_leaves
  if {$root_count == 0} {
    set root_count $reset_tree_fanout
  }
  set loads [reset_tree_loads $net]
  foreach pin $loads {
    if {[$pin is_hierarchical]} {
      set term [$pin term]
      if {$term ne "NULL" && [$term net] ne "NULL"} {
        buffer_reset_tree [$term net] 1
      }
    } else {
      lappend reset_tree_leaves $pin
      set pass [reset_tree_pass_net $pin]
      if {$pass ne "NULL"} {
        buffer_reset_tree $pass
      }
    }
  }
  reset_tree_level $net $loads $root_count
}

# the asynchronous pins of registers among the leaves of the tree
proc reset_tree_reset_pins {} {
  global reset_tree_leaves
  set async [dict create]
  foreach pin [all_registers -async_pins] {
    dict set async $pin 1
  }
  set pins {}
  foreach pin $reset_tree_leaves {
    if {[dict exists $async $pin]} {
      lappend pins $pin
    }
  }
  return $pins
}

proc reset_path_line {channel key path} {
  if {$path eq ""} {
    puts $channel "$key none"
    return
  }
  set levels 0
  foreach point [get_property $path points] {
    if {[regexp {(^|/)reset_tree_\d+/X$} [get_full_name [get_property $point pin]]]} {
      incr levels
    }
  }
  puts $channel [format "%s %.3f %s %s %d" $key [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] $levels]
}

# Figures of the reset release in file, and the worst paths in full in paths_file. from_args
# selects the paths that start at the reset (-from or -through).
proc report_reset {file paths_file from_args} {
  global reset_tree_buffers reset_tree_fanout reset_tree_cell
  set channel [open $file w]
  set reset_pins [reset_tree_reset_pins]
  set recovery 0
  set removal 0
  foreach pin $reset_pins {
    if {[get_property $pin slack_max] < 1e10} {
      incr recovery
    }
    if {[get_property $pin slack_min] < 1e10} {
      incr removal
    }
  }
  puts $channel "reset_pins [llength $reset_pins] recovery $recovery removal $removal"
  puts $channel "tree buffers $reset_tree_buffers fanout $reset_tree_fanout cell $reset_tree_cell"
  set full [open $paths_file w]
  close $full
  foreach scene {slow fast} {
    foreach {key delay group} {recovery max asynchronous removal min asynchronous} {
      set path [lindex [find_timing_paths {*}$from_args -path_delay $delay -scenes $scene \
        -path_group $group -sort_by_slack] 0]
      reset_path_line $channel "$key $scene" $path
      if {$path ne ""} {
        report_checks {*}$from_args -path_delay $delay -scenes $scene -path_group $group \
          -fields {fanout} -digits 3 >> $paths_file
      }
    }
    foreach delay {max min} {
      set path [lindex [find_timing_paths {*}$from_args -to [all_outputs] -path_delay $delay \
        -scenes $scene -sort_by_slack] 0]
      reset_path_line $channel "output $delay $scene" $path
      if {$path ne ""} {
        report_checks {*}$from_args -to [all_outputs] -path_delay $delay -scenes $scene \
          -fields {fanout} -digits 3 >> $paths_file
      }
    }
  }
  close $channel
}
