REBUILD_RECORDS_TOP     := rebuild_records_tb
REBUILD_RECORDS_FILES   := dv/unit/rebuild_records/waivers.vlt rtl/mft_pkg.sv rtl/mft_journal_ckpt_pkg.sv -f rtl/common.f rtl/mft_rebuild_records.sv dv/unit/rebuild_records/rebuild_records_tb.sv
REBUILD_RECORDS_ARGS    := +seed=1
REBUILD_RECORDS_MODE    := binary
REBUILD_RECORDS_TIMEOUT := 300
