# timing of a netlist written by syn/unit.sh, which sets the environment
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set place $::env(SYN_PLACE)
set platform $::env(FLOW_HOME)/platforms/asap7

if {$place} {
  set_thread_count $::env(SYN_THREADS)
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach file [glob $out/*.lib] { read_liberty $file }
read_verilog $out/$top.v
link_design $top

read_sdc syn/constraints.sdc

# abc leaves high-fanout nets unbuffered, so repair them before timing, against the
# wires of a global placement when there is one
if {$place} {
  initialize_floorplan -utilization 50 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
  source $platform/openRoad/make_tracks.tcl
  place_pins -hor_layers M4 -ver_layers M5
  global_placement -density 0.6
  source $platform/setRC.tcl
  estimate_parasitics -placement
  repair_design
  estimate_parasitics -placement
} else {
  set_max_fanout 16 [current_design]
  repair_design
}

source syn/report.tcl
write_db $out/$top.odb
