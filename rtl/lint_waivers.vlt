`verilator_config

// an output left open on purpose is written as an empty named connection, which shows the intent
lint_off -rule PINCONNECTEMPTY
