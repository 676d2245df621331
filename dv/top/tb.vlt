`verilator_config

// The testbench mixes 32-bit configuration values into 64-bit clock counts on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/top/*"
lint_off -rule WIDTHTRUNC -file "*dv/top/*"
