REBUILD_POWER_TOP     := rebuild_power_tb
REBUILD_POWER_FILES   := dv/unit/xlate/xlate_waivers.vlt dv/unit/rebuild/waivers.vlt rtl/mft_pkg.sv rtl/mft_journal_ckpt_pkg.sv -f rtl/common.f rtl/mft_journal_anchor_crc.sv -f rtl/xlate.f -f rtl/rebuild.f dv/unit/rebuild_power/rebuild_power_tb.sv
REBUILD_POWER_ARGS    := +seed=1
REBUILD_POWER_MODE    := binary
REBUILD_POWER_TIMEOUT := 300
