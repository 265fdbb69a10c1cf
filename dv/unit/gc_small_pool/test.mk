GC_SMALL_POOL_REUSE   := gc
GC_SMALL_POOL_TOP     := gc_tb
GC_SMALL_POOL_FILES   := dv/unit/gc/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f rtl/mft_place_pkg.sv -f rtl/gc.f dv/unit/gc/gc_tb.sv
GC_SMALL_POOL_ARGS    := +seed=1 +pool=3
GC_SMALL_POOL_MODE    := binary
GC_SMALL_POOL_TIMEOUT := 600
