`verilator_config

// Every exclusion is a coverage_off directive with the reason above it. Only code that no
// shipped build can reach may be excluded.

// constant functions of the CRC row tables
// They run only during elaboration, to build the ROWS and CRC_ZERO parameters, so no simulated
// cycle can reach them.
coverage_off -file "rtl/common/mft_crc32c.sv" -lines 15-37
coverage_off -file "rtl/mft_journal_anchor_crc.sv" -lines 15-36
