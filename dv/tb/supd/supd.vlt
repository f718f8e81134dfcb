`verilator_config
// kb_wmem is built here as a partner; its own warnings belong to its unit test
lint_off -rule VARHIDDEN -file "*rtl/core/kb_wmem*"

// one class per carrier unit, so the four-carrier models compile in a fraction of the time
no_inline -module "kb_wmem"
no_inline -module "kb_supd_carrier"

// the announcement of a leave is for kb_sched, which this bench leaves out
lint_off -rule PINCONNECTEMPTY -file "*dv/tb/supd/tb_supd_top.v" -match "*'win_leave_next'*"

// so is the judging backlog, which kb_supd_backlog_chk checks inside the unit
lint_off -rule PINCONNECTEMPTY -file "*dv/tb/supd/tb_supd_top.v" -match "*'result_backlog'*"
