rtl/sched/omr_sched_tab.v
rtl/sched/omr_sched_drr.v
rtl/sched/omr_sched.v
