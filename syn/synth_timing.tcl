# setup timing of one module of the make synth netlist with everything below it, at the
# slow corner; syn/synth.sh sets the environment
set out $::env(SYN_OUT)
set platform $::env(FLOW_HOME)/platforms/asap7

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $::env(SYN_MACROS) {
  read_lef $platform/lef/$macro.lef
}

foreach file $::env(SYN_LIBS) {
  read_liberty $file
}
foreach file $::env(SYN_TIME_FILES) {
  read_verilog $file
}
link_design $::env(SYN_TIME_TOP)
read_sdc syn/constraints.sdc

# No placement yet, so nets have no wire load and the clock is ideal. abc leaves
# high-fanout nets unbuffered (one register of kb_sched drives over 3,000 pins), so
# repair_design buffers them by gain before the reports, as it would before placement.
puts "== before buffering"
report_worst_slack -max -digits 1
repair_design -pre_placement
source [file join [file dirname [info script]] report.tcl]

# Worst setup path that ends in each top-level instance, copies of one instance name taken
# together. Endpoints are the register data pins and the macro inputs, grouped by the first
# name of their hierarchy. The levels are the cell outputs after the launch, and the
# fanout is that of the widest net on the path.
set units [dict create]
set endpoints [all_registers -data_pins]
foreach macro [get_cells -quiet -filter "ref_name =~ fake*" *] {
  lappend endpoints {*}[get_pins -of_objects $macro -filter "direction == input"]
}
foreach pin $endpoints {
  set parts [split [get_full_name $pin] /]
  set unit [expr {[llength $parts] > 2 ? [group_name [lindex $parts 0]] : "(top)"}]
  dict lappend units $unit $pin
}
puts "== worst slack per unit"
puts [format "%10s %7s %7s %8s  %s" slack levels fanout endpoints "unit: start -> end"]
foreach unit [lsort [dict keys $units]] {
  set pins [dict get $units $unit]
  set path [lindex [find_timing_paths -path_delay max -to $pins -group_path_count 1] 0]
  if {$path eq ""} {
    puts [format "%10s %7s %7s %8d  %s: no constrained path" - - - [llength $pins] $unit]
    continue
  }
  set start [get_property $path startpoint]
  set levels [expr {[$start is_top_level_port] ? 0 : -1}]
  set fanout 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" || [$pin is_top_level_port]} {
      if {[$pin is_top_level_port]} {
        set net [get_nets -quiet [get_full_name $pin]]
      } else {
        set net [get_nets -quiet -of_objects $pin]
      }
      if {$net ne ""} {
        set loads [expr {[llength [get_pins -quiet -of_objects $net]] - 1}]
        set fanout [expr {max($fanout, $loads)}]
      }
    }
    if {[get_property $pin direction] eq "output" && ![$pin is_top_level_port]} {
      incr levels
    }
  }
  puts [format "%10.1f %7d %7d %8d  %s: %s -> %s" [get_property $path slack] $levels $fanout \
          [llength $pins] $unit \
          [group_name [end_name $start]] [group_name [end_name [get_property $path endpoint]]]]
}
puts "== end"
