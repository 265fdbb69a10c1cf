PLACE_ANCHOR_TOP     := place_anchor_tb
PLACE_ANCHOR_FILES   := dv/unit/place_anchor/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/place.f dv/unit/place_anchor/place_anchor_tb.sv
PLACE_ANCHOR_ARGS    := +seed=1
PLACE_ANCHOR_MODE    := binary
PLACE_ANCHOR_TIMEOUT := 120
