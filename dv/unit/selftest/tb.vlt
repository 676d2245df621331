`verilator_config

// The bench forces the test enables and the exchange control, which the design drives from a
// combinational block.
lint_off -rule MULTIDRIVEN -file "*rtl/ery_selftest.sv" -match "*test_en_o*"
lint_off -rule MULTIDRIVEN -file "*rtl/ery_selftest.sv" -match "*test_xchg_o*"
