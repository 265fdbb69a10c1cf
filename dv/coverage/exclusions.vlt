`verilator_config

// Every exclusion is a coverage_off directive with the reason above it. Only code that no
// shipped build can reach may be excluded.
