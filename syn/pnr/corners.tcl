# Sourced by the flow at the end of its final report, with the routed parasitics loaded.
# Writes the worst setup and hold path of each corner and the count of routed nets. The
# paths are sorted by slack, because without it the first path is that of the first path
# group and not the worst one.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $report "corner $corner $check none"
      continue
    }
    set path [lindex $paths 0]
    puts $report [format "corner %s %s %.1f from %s to %s" $corner $check \
      [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# a signal net with two or more pins is routed when it has a wire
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
