XLATE_NOCACHE_MIX_REUSE   := xlate_nocache
XLATE_NOCACHE_MIX_TOP     := xlate_tb
XLATE_NOCACHE_MIX_FILES   := dv/unit/xlate/xlate_waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/axi.f -f rtl/xlate.f dv/unit/xlate/xlate_tb.sv
XLATE_NOCACHE_MIX_MODE    := binary
XLATE_NOCACHE_MIX_ARGS    := +seed=2 +rebuild_lookups=40
XLATE_NOCACHE_MIX_TIMEOUT := 120
