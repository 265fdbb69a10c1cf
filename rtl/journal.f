rtl/mft_journal_pkg.sv
rtl/mft_journal_page.sv
rtl/mft_journal_stage.sv
rtl/mft_journal_meta.sv
rtl/mft_journal_name.sv
rtl/mft_journal_core.sv
rtl/mft_journal.sv
