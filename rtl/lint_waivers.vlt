`verilator_config

// an output left open on purpose is written as an empty named connection, which shows the intent
lint_off -rule PINCONNECTEMPTY

// The package holds the shared geometry, widths and encodings of the whole block, including
// those of units that are not built yet, so not every constant has a user in every build.
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"
