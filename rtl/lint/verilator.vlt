`verilator_config

// The write port of a two-port macro never reads, so its data output stays open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/lib/ery_sram_2p_tile.sv"

// A synchronized reset also disables the concurrent assertions of its domain, and the
// linter counts that as a synchronous use of a reset net.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/ery_rst_sync.sv"

// The macro models are simulation code and are read only to declare the macros.
lint_off -file "*rtl/lib/sram/*"

// Tile bits past the word width hold no data.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ery_sram_*_block.sv" -match "*read_word*"

// Package constants serve units that are not built yet and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/ery_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lib/ery_crc_pkg.sv"

// Outputs with no consumer at the top: copy B records, ECC counts, spare timing pulses and
// the pairing outputs that no unit takes yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_top.sv" -match "*unused_outputs*"

// The health manager reads its record only in the stored form, on the output.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_health.sv" -match "*'events'*"

// The output controller stores the words after the peer AND, and the comparator alone
// checks the local words before it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_out_ctrl.sv" -match "*'vote_?_i'*"

// The peer link configuration takes only the peer words of the core bank.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_pkg.sv" -match "*'core'*"

// Linted on its own, before the top instantiates it, the unit sees the reset of its
// assertions as a synchronous use of its asynchronous reset, as any unit does without the
// reset synchronizer in front.
lint_off -rule SYNCASYNCNET -file "*rtl/ery_peer_link.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/ery_safety_*.sv" -match "*rst_ni*"
