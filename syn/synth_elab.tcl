# elaboration of make synth: read_slang, then the copies of each module merged
yosys -import
set out $::env(SYN_OUT)

foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty -lib $lib
}
set args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top $::env(DESIGN_NAME) -I rtl/include {*}$::env(SYN_FILES)]
foreach macro $::env(SYN_MACROS) {
  lappend args --blackboxed-module $macro
}
foreach {name value} $::env(SYN_PARAMS) {
  lappend args -G $name=$value
}
read_slang {*}$args
setattr -unset init
hierarchy -check -top $::env(DESIGN_NAME)

write_rtlil $out/elaborated.rtlil
exec python3 syn/dedupe.py $out/elaborated.rtlil $out/merged.rtlil
design -reset
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty -lib $lib
}
read_rtlil $out/merged.rtlil
hierarchy -check -top $::env(DESIGN_NAME)

# Map the constant tables to logic here (memory -nordff), because memory_dff would merge
# the register beside each table into it and move the table into the previous stage.
memory -nordff kb_rom_*
write_rtlil $out/canonical.rtlil
