HAZARD_ORDER_TOP     := hazard_order_tb
HAZARD_ORDER_FILES   := rtl/mft_pkg.sv -f rtl/common.f -f rtl/hazard.f dv/formal/hazard/hazard_harness.sv dv/unit/hazard_order/hazard_order_tb.sv
HAZARD_ORDER_ARGS    := +seed=1
HAZARD_ORDER_MODE    := binary
HAZARD_ORDER_TIMEOUT := 120
