`verilator_config

// count the design alone; cover properties stay counted
coverage_off -file "*dv/*"

// With coverage counters Verilator no longer splits the loopback's report block, so the
// ready it takes back from the scheduler looks like a loop through loop_report. The path
// is false and the model settles it by iteration.
lint_off -rule UNOPTFLAT -file "*rtl/ery_diag_sched.sv" -match "*loop_report*"
