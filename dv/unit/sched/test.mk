SCHED_TOP     := sched_tb
SCHED_FILES   := dv/unit/sched/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/sched.f dv/unit/sched/sched_tb.sv
SCHED_ARGS    := +seed=1
SCHED_MODE    := binary
SCHED_TIMEOUT := 120
