REBUILD_STATES_TOP     := rebuild_states_tb
REBUILD_STATES_FILES   := dv/unit/sched/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f rtl/mft_rebuild_states.sv dv/unit/rebuild_states/rebuild_states_tb.sv
REBUILD_STATES_ARGS    := +seed=1
REBUILD_STATES_MODE    := binary
REBUILD_STATES_TIMEOUT := 120
