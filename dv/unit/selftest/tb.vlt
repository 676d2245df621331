`verilator_config

// The bench forces the test enables, which the design drives from a combinational block.
lint_off -rule MULTIDRIVEN -file "*rtl/ery_selftest.sv" -match "*test_en_o*"
