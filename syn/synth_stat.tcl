# cells and area of the whole make synth netlist, module by module
yosys -import
set out $::env(SYN_OUT)
set liberty {}
foreach lib $::env(SYN_LIBS) {
  read_liberty -lib $lib
  lappend liberty -liberty $lib
}
foreach file [lsort [glob $out/netlist/*.v]] {
  read_verilog $file
}
hierarchy -check -top $::env(DESIGN_NAME)
tee -o $out/synth_stat.txt stat {*}$liberty
