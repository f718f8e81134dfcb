# Sourced by the flow after read_slang. With --keep-hierarchy every instance becomes a
# module of its own, so the copies are merged here before hierarchical synthesis.
set elaborated $::env(OBJECTS_DIR)/elaborated.rtlil
set merged $::env(OBJECTS_DIR)/merged.rtlil
write_rtlil $elaborated
exec $::env(PYTHON_EXE) [file join [file dirname [info script]] dedupe.py] $elaborated $merged
design -reset
read_rtlil $merged
hierarchy -check -top $::env(DESIGN_NAME)

# Map the constant tables to logic here (memory -nordff), because memory_dff would merge
# the register beside each table into it and move the table into the previous stage.
# Every other array keeps the SYNTH_MEMORY_MAX_BITS check.
memory -nordff kb_rom_*
