`verilator_config

// one class per lane variant keeps the evaluation function small enough to compile
no_inline -module "kb_sched_lane*"
