# Sourced by the flow at the end of its final report, with the routed parasitics loaded.
# Writes the facts that syn/pnr/report.py judges: the corners and their libraries, the
# clocks, the worst setup and hold path of each corner, the delays on every port, the
# findings of check_setup, the parasitic annotation and the count of routed nets. Any
# command that fails stops the flow, so a missing section is never read as a pass.
set reports $::env(REPORTS_DIR)
set report [open $reports/6_corners.rpt w]

# corners and libraries
puts $report "scenes [join [sta::scenes]]"
foreach corner $::env(CORNERS) {
  foreach library $::env([string toupper $corner]_LIB_FILES) {
    puts $report "library $corner [file tail $library]"
  }
}

# clocks
set clock_sources {}
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  lappend clock_sources {*}$sources
  puts $report [format "clock %s period %.4f propagated %d sources %s" [get_name $clock] \
    [get_property $clock period] [get_property $clock is_propagated] [join $sources]]
}

# Worst paths, sorted by slack, because without it the first path is that of the first
# path group and not the worst one. Slack is written to 0.1 fs so that a small negative
# slack is never rounded to zero.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $report "corner $corner $check none"
      continue
    }
    set path [lindex $paths 0]
    puts $report [format "corner %s %s %.4f from %s to %s" $corner $check \
      [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# The port delays are read back from the constraints as the timer holds them, in a
# separate interpreter where each SDC command only records its arguments. check_setup
# flags a port with no delay at all, but not one that lacks only its min or max delay.
set sdc_path $reports/6_corners.sdc
write_sdc -no_timestamp $sdc_path
set sdc_file [open $sdc_path]
set sdc [read $sdc_file]
close $sdc_file
set parser [interp create -safe]
interp eval $parser {
  array set delays {}
  array set commands {}
  proc get_ports {args} {
    return [list ports {*}[lindex $args end]]
  }
  foreach query {get_pins get_clocks get_cells get_nets get_lib_cells} {
    proc $query {args} {
      return {}
    }
  }
  proc port_delay {direction arguments} {
    global delays
    set extremes {min max}
    set edges {rise fall}
    set shared 1
    set value {}
    set ports {}
    for {set index 0} {$index < [llength $arguments]} {incr index} {
      set word [lindex $arguments $index]
      switch -- $word {
        -min - -max {
          set extremes [list [string range $word 1 end]]
          set shared 0
        }
        -rise - -fall {
          set edges [list [string range $word 1 end]]
        }
        -clock - -reference_pin {
          incr index
        }
        -add_delay - -clock_fall - -network_latency_included - -source_latency_included {
        }
        default {
          if {[lindex $word 0] eq "ports"} {
            set ports [lrange $word 1 end]
          } elseif {$value eq {}} {
            set value $word
          } else {
            error "unparsed argument $word of set_${direction}_delay"
          }
        }
      }
    }
    if {$value eq {} || $ports eq {}} {
      error "set_${direction}_delay $arguments names no delay or no port"
    }
    foreach port $ports {
      foreach extreme $extremes {
        foreach edge $edges {
          set delays($direction,$port,$extreme,$edge) [list $value $shared]
        }
      }
    }
  }
  proc set_input_delay {args} {
    port_delay input $args
  }
  proc set_output_delay {args} {
    port_delay output $args
  }
  proc unknown {command args} {
    global commands
    incr commands($command)
  }
}
interp eval $parser $sdc
array set delays [interp eval $parser {array get delays}]
array set commands [interp eval $parser {array get commands}]
interp delete $parser
foreach command [lsort [array names commands]] {
  puts $report "sdc $command $commands($command)"
}

foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_sources} {
      continue
    }
    set line "port $direction $name"
    set shared 0
    foreach extreme {min max} {
      set values {}
      foreach edge {rise fall} {
        if {![info exists delays($direction,$name,$extreme,$edge)]} {
          set values {}
          break
        }
        lassign $delays($direction,$name,$extreme,$edge) value edge_shared
        lappend values $value
        set shared [expr {$shared || $edge_shared}]
      }
      if {$values eq {}} {
        append line " $extreme none"
      } elseif {$extreme eq "min"} {
        append line [format " min %.4f" [tcl::mathfunc::min {*}$values]]
      } else {
        append line [format " max %.4f" [tcl::mathfunc::max {*}$values]]
      }
    }
    puts $report "$line shared $shared"
  }
}

# unconstrained endpoints, ports without delays, unclocked registers, loops
set check_path $reports/6_corners_check_setup.rpt
set check_clean [check_setup -verbose > $check_path]
puts $report "check_setup clean $check_clean"
set check_file [open $check_path]
foreach line [split [read $check_file] \n] {
  if {[string trim $line] ne {}} {
    puts $report "check_setup finding [string trim $line]"
  }
}
close $check_file

# Parasitics of every driver that has a load. An unused input port and the dummy
# loads of the clock tree drive nothing, so they have no parasitics to annotate.
set annotation_path $reports/6_corners_parasitics.rpt
report_parasitic_annotation -report_unannotated > $annotation_path
set annotation_file [open $annotation_path]
set annotation [read $annotation_file]
close $annotation_file
if {![regexp {Found (\d+) unannotated drivers} $annotation]
  || ![regexp {Found (\d+) partially unannotated drivers} $annotation]} {
  error "report_parasitic_annotation wrote no driver counts: $annotation"
}
set unannotated 0
set partial 0
set counter unannotated
foreach line [split $annotation \n] {
  set line [string trim $line]
  if {[regexp {^Found \d+ partially} $line]} {
    set counter partial
    continue
  }
  if {$line eq {} || [string match "Found *" $line]} {
    continue
  }
  if {[get_ports -quiet $line] ne {}} {
    set net [get_nets -quiet $line]
  } elseif {[get_pins -quiet $line] ne {}} {
    set net [get_nets -quiet -of_objects [get_pins $line]]
  } else {
    error "report_parasitic_annotation names $line, which is no port or pin"
  }
  if {$net eq {}} {
    continue
  }
  set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
  set outputs [get_ports -quiet -of_objects $net -filter "direction == output"]
  if {[llength $loads] + [llength $outputs] > 0} {
    incr $counter
  }
}
puts $report "parasitics unannotated $unannotated partial $partial"

# A signal net with two or more pins counts here when it has a wire. Whether the wire
# reaches every pin is read from the extracted parasitics by syn/pnr/report.py.
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $report "nets $nets routed $routed"
close $report
