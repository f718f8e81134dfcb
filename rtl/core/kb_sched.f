+incdir+rtl/include
rtl/core/kb_sched_decode.v
rtl/core/kb_sched_lane.v
rtl/core/kb_sched_arb.v
rtl/core/kb_sched.v
