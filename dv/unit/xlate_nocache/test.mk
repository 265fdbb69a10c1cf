XLATE_NOCACHE_TOP    := xlate_tb
XLATE_NOCACHE_FILES  := dv/unit/xlate/xlate_waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/axi.f -f rtl/xlate.f dv/unit/xlate/xlate_tb.sv
XLATE_NOCACHE_ARGS   := +seed=2
XLATE_NOCACHE_MODE   := binary
XLATE_NOCACHE_VFLAGS := -GMAP_CACHE=0
XLATE_NOCACHE_TIMEOUT := 120
