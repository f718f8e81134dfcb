# setup timing of the make synth netlist at the slow corner; syn/synth.sh sets the environment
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
foreach file [lsort [glob $out/netlist/*.v]] {
  read_verilog $file
}
link_design $::env(DESIGN_NAME)
read_sdc syn/constraints.sdc

# no placement yet, so nets have no wire load and the clock is ideal
source [file join [file dirname [info script]] report.tcl]
