GC_TOP     := gc_tb
GC_FILES   := dv/unit/gc/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f rtl/mft_place_pkg.sv -f rtl/gc.f dv/unit/gc/gc_tb.sv
GC_ARGS    := +seed=1
GC_MODE    := binary
GC_TIMEOUT := 600
