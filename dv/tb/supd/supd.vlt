`verilator_config
// kb_wmem is built here as a partner; its own warnings belong to its unit test
lint_off -rule VARHIDDEN -file "*rtl/core/kb_wmem*"
