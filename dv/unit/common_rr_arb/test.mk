COMMON_RR_ARB_TOP   := common_rr_arb_tb
COMMON_RR_ARB_FILES := -f rtl/common.f dv/unit/common_rr_arb/common_rr_arb_check.sv dv/unit/common_rr_arb/common_rr_arb_tb.sv
COMMON_RR_ARB_ARGS  := +seed=1
COMMON_RR_ARB_MODE  := binary
