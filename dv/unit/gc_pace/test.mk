GC_PACE_TOP     := gc_pace_tb
GC_PACE_FILES   := dv/unit/gc_pace/waivers.vlt rtl/mft_pkg.sv rtl/mft_gc_pace.sv dv/unit/gc_pace/gc_pace_tb.sv
GC_PACE_ARGS    := +seed=1
GC_PACE_MODE    := binary
GC_PACE_TIMEOUT := 120
