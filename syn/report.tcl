# timing reports of a linked, constrained design; syn/timing.tcl and syn/synth_timing.tcl source it

# Name each end of a path by the net its register drives, because the flops carry
# generated names. Generated net names are skipped.
proc end_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  set cell [$pin instance]
  foreach output [get_pins -quiet -of_objects $cell -filter "direction == output"] {
    set net [get_nets -quiet -of_objects $output]
    if {$net ne ""} {
      set name [get_full_name $net]
      if {![regexp {^(_[0-9]+_|net[0-9]+|split[0-9]+)$} $name]} {
        return $name
      }
    }
  }
  return [get_full_name $cell]
}

# a register group is one name with every index replaced by *
proc group_name {name} {
  regsub -all {\\} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# Worst path of each start and end group among the worst endpoints, in slack order.
# The detail goes to the first few groups.
proc report_groups {title paths detailed} {
  set groups [dict create]
  foreach path $paths {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    set slack [get_property $path slack]
    set key "[group_name [end_name $start]] -> [group_name [end_name $end]]"
    if {![dict exists $groups $key]} {
      dict set groups $key [dict create slack $slack start $start end $end count 0 failing 0]
    }
    dict update groups $key group {
      dict incr group count
      if {$slack < 0} {
        dict incr group failing
      }
    }
  }

  puts "== $title"
  puts [format "%10s %8s %8s  %s" slack paths failing "start -> end"]
  set shown 0
  foreach key [dict keys $groups] {
    set group [dict get $groups $key]
    puts [format "%10.1f %8d %8d  %s" [dict get $group slack] [dict get $group count] \
            [dict get $group failing] $key]
    if {[incr shown] == 25} {
      break
    }
  }
  puts "(over the [llength $paths] worst endpoints)"

  set shown 0
  foreach key [dict keys $groups] {
    set group [dict get $groups $key]
    puts "\n== $title, path [incr shown]: $key"
    report_checks -path_delay max -from [dict get $group start] -to [dict get $group end] \
      -digits 1 -fields {fanout cap slew net}
    if {$shown == $detailed} {
      break
    }
  }
  puts ""
}

set endpoints 10000
report_groups "worst register groups" [find_timing_paths -path_delay max \
  -group_path_count $endpoints -endpoint_path_count 1 -unique_paths_to_endpoint] 3
report_groups "worst register to register groups" [find_timing_paths -path_delay max \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count $endpoints -endpoint_path_count 1 -unique_paths_to_endpoint] 3

# port paths, whose budget is shared with the neighbouring unit
set inputs [delete_from_list [all_inputs] [get_ports clk]]
report_groups "worst input groups" [find_timing_paths -path_delay max -from $inputs \
  -group_path_count $endpoints -endpoint_path_count 1 -unique_paths_to_endpoint] 1
report_groups "worst output groups" [find_timing_paths -path_delay max -to [all_outputs] \
  -group_path_count $endpoints -endpoint_path_count 1 -unique_paths_to_endpoint] 1

puts "== worst endpoints"
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -format end -digits 1

puts "\n== totals"
puts "instances [llength [get_cells *]]"
report_worst_slack -max -digits 1
report_wns -digits 1
report_tns -digits 1
report_check_types -max_slew -max_capacitance -violators
report_design_area
