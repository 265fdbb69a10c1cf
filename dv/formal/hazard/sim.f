rtl/mft_pkg.sv
-f rtl/common.f
-f rtl/hazard.f
dv/formal/hazard/hazard_harness.sv
dv/unit/hazard_order/hazard_order_tb.sv
