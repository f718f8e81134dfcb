# one kept module of make synth, mapped alone, or the top glue with every kept module
# as a black box
yosys -import
set out $::env(SYN_OUT)
set module $::env(SYN_MODULE)
set libs $::env(SYN_LIBS)
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set liberty {}
foreach lib $libs {
  lappend liberty -liberty $lib
}

foreach lib $libs {
  read_liberty -lib $lib
}
read_rtlil $out/canonical.rtlil
hierarchy -check -top $module
foreach kept [regexp -all -inline {\S+} $::env(SYN_BLACKBOXES)] {
  blackbox $kept
}

# Resource sharing is skipped (-noshare), because its SAT queries stalled the full design.
synth -top $module -flatten -noshare -noabc
opt -purge
dfflibmap -liberty $::env(SYN_DFF_LIB) {*}$dont_use
opt
setundef -zero
abc -D $::env(SYN_PERIOD) {*}$liberty {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
check -assert -mapped
write_verilog -noattr -nohex -nodec $out/netlist/[string map {$ _ . _ [ _ ] _ \\ {}} $module].v
