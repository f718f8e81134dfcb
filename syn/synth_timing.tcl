# setup timing of the netlist of make synth at the slow corner; syn/synth.sh sets the environment
set results $::env(SYN_RESULTS)

foreach file $::env(SYN_LIBS) {
  read_liberty $file
}
read_db $results/1_synth.odb
read_sdc $::env(SYN_SDC)

# no placement yet, so nets have no wire load and the clock is ideal
source [file join [file dirname [info script]] report.tcl]
