PLACE_TOP     := place_tb
PLACE_FILES   := dv/unit/place/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/place.f -f rtl/blkmgr.f -f rtl/errh.f dv/unit/place/place_tb.sv
PLACE_ARGS    := +seed=1
PLACE_MODE    := binary
PLACE_TIMEOUT := 120
