`verilator_config

// The testbench mixes 32-bit configuration values into 64-bit clock counts on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/pair/*"
lint_off -rule WIDTHTRUNC -file "*dv/pair/*"
lint_off -rule WIDTHEXPAND -file "*dv/top/*"
lint_off -rule WIDTHTRUNC -file "*dv/top/*"

// Each hub's monitor writes its own element of the arrays that the reference clock reads.
lint_off -rule MULTIDRIVEN -file "*dv/pair/*"

// The clock of side B is scheduled at run time, and only the testbench gives a time unit.
lint_off -rule ZERODLY -file "*dv/pair/tb_pair.sv"
lint_off -rule TIMESCALEMOD
