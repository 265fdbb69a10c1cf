`verilator_config

// an output left open on purpose is written as an empty named connection, which shows the intent
lint_off -rule PINCONNECTEMPTY

// The package holds the shared geometry, widths and encodings of the whole block, including
// those of units that are not built yet, so not every constant has a user in every build.
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"

// The journal packages serve the journal core, its checkpoint and anchor sub-modules and the
// rebuild steps, and a build whose top does not connect all of them uses only part.
lint_off -rule UNUSEDPARAM -file "*rtl/mft_journal_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mft_journal_ckpt_pkg.sv"
