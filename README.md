# Erythrite-ESD

Erythrite-ESD is the quad-channel voting and diagnostics subsystem of an
emergency shutdown logic solver, written in SystemVerilog for IHP SG13G2
at 64 MHz. It takes one frame per safety cycle from each of four
redundant channel processors, checks and compares them, decides which
channels may vote, votes 1,024 de-energize-to-trip outputs 2oo4 (down
through 2oo3 and 1oo2 to a timed 1oo1) and sends a CRC-protected output
frame to the output modules. Isolated channels rejoin through a state
resync, online diagnostics run in each cycle's idle time, and events
and proof-test results are recorded for software and for an encrypted
JTAG diagnostic port.

This tree is release 1.0 with the safety peer link, the first item of
the later work, added. Every feature below is built, wired into
`ery_top` and tested at the top level. The targets still missed are marked in the
results table below, and `doc/verification.rst` lists them with every
known weakness. Hot-standby pairing of two hubs, the next item, is
specified in `doc/interface.rst`, and its role and handover rules are
model-checked (`make model`). Its control unit `ery_pair_ctrl` is wired
into `ery_top` with the pair link ports, and the units it drives (cycle
sequencer, both health copies, analog selection, peer link, output and
channel frame headers, resync engine, scheduler, safe state, register
file and event recorder) carry their pairing changes, each tested in its
unit bench. `ery_pair_ctrl` passes its own bench under Verilator (and
passed it under Icarus Verilog on an earlier tree), a formal proof of its role rules and a bench of its seam
with the cycle sequencer, and it is laid out with the other units.
Pairing is off after reset (`PAIR_CTRL` bit 0 clear), and every frame
and register read is then as before. With pairing on, a hub runs alone
at the top level (`pair_alone`, `pair_alone_ack`), and two hubs on
clocks 100 ppm apart run in the paired top-level bench (`dv/pair`): 45
listed runs of handover, loss of the primary, link faults, resets,
starts, commits, acknowledges and the peer link of a pair, in `make
regress` only. Known failures remain there, among them a tripped
claimant that skips its settling cycle, and the runs that failed on a
single lost or corrupted pair telegram, which the pair link now rides
through, have not been run again (`dv/known_issues.txt`), so pairing is
not yet for use.

```
 ch_rx[0..3] -> chan_rx x4 -> image_store x4 -> sweep -+-> compare ---+
        |                             ^                +-> xcheck ----+-> health A/B
        +-> resync (chunk buffer)     cycle_seq         +-> analog_sel +        |
        |       |                                      +-> voter A/B -> out_ctrl -> om_tx
 ch_tx[0..3] <- chan_tx x4 <- agreed_store, resync, loopback        ^
 APB4 <-> regfile (banks, commands, status, unit windows)   safe_state -> out_enable
 diag_sched -> selftest, march, cfg_crc, loopback, pulse -> proof_track
 events of every unit -> soe (4,096-record ring)
 peer_rx -> peer_link -> peer trip words -> voter A/B; voter A local words -> peer_link -> peer_tx
 JTAG -> diag_port (TAP, Trivium keystream, TRNG IV, OTP key) -> regfile
```

## Features

- Four channel receivers on 32-bit AXI4-Stream at line rate, with CRC-32C,
  channel ID, type, sequence, cycle, length and arrival-window checks,
  babble detection and a double-buffered SECDED image store.
- A cycle sequencer (1 ms to 100 ms) that starts evaluation when every
  expected frame has ended or the window closes, and runs a compare pass,
  the health decision, an agreed-data pass and a vote pass.
- State-hash majority with attribution and a trip on no majority, demand
  lone-dissenter detection, a 2,048-point input cross-check with filters,
  and a 256-point analog mid-value selector with deviation filters and trip
  hysteresis.
- Health managers and voters in two copies, the second with complemented
  state, compared on every clock, including both next-state vectors.
  Between cycles, stored self-test patterns are injected into both copies
  from the whole decision state, and a pattern seen outside a test trips.
  Each health copy exchanges its live registers with a saved bank around
  a self-test job and around chosen test decisions, and the state restored
  at the end of a job is checked against the state held from before it.
- A resync engine: a donor's snapshot of up to 64 KiB streamed in
  credit-paced chunks through a two-chunk SECDED buffer, checked by
  CRC-64 against the healthy pair, committed or aborted with ten counted
  reasons, then 16 clean probation cycles.
- A diagnostics scheduler for 128 jobs in idle time within their budgets:
  output pulse tests, voter and health self-test, march slices over every
  RAM, configuration CRC checks and link loopback, with overruns reported.
- A proof-test tracker per job and channel with weighted coverage, overdue
  flags and a CRC-protected record, and a sequence-of-events recorder with
  a 4,096 x 64-bit SECDED ring, 1 us timestamps and a post-trip freeze.
- An IEEE 1149.1 diagnostic port whose register accesses are enciphered
  with Trivium (IV from the TRNG at every reset, key from the OTP), with
  safety writes refused unless tripped or in maintenance mode.
- A safety peer link to a second logic solver on two more AXI4-Stream
  ports: six-word telegrams under CRC-32P4 seeded with a connection ID,
  sequence, length and type checks, a round-trip watchdog that bounds
  the age of applied words, link states with an optional level trip
  cause, peer words held as the AND of every telegram between vote
  passes and ANDed into mapped output groups by both voter copies, and
  the local pre-peer words of two groups sent back each cycle.
- A safe-state enforcer with a window watchdog, latched trip causes and a
  two-step APB acknowledge, and an APB4 register file with shadow
  configuration banks committed at the cycle boundary on a CRC match.

## Use

| command | what it does |
|---|---|
| `make test` | the CI set under Verilator: every unit bench but those listed in `dv/unit/regress_only.txt`, and each top-level test but those listed in `dv/top/regress_only.txt` at the first seed of its list |
| `make regress` | every unit bench, every seed of every top-level list and the long campaign (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points, from the runs of the last `make regress` |
| `make coverage-ci` | the same from the runs of the last `make test`, against the CI set's thresholds in `doc/verification.rst` |
| `make formal` | SymbiYosys proofs of the properties in `dv/formal` and Yosys netlist checks of the synchronizer inputs, after a simulator run of the properties on the unit benches |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets, and reads that can pass the end of an array |
| `make mutants-ci` | planted-fault runs of the units listed in `dv/mutants/ci_units.txt` |
| `make mutants-prove` | equivalence proofs of surviving planted faults (outside CI) |
| `make test-long` | the long fault campaign, ten seeds of 250 cycles (outside CI) |
| `make test-icarus` | every unit bench and `resync_full`, `smoke`, `trip_software` and `two_faults` (seed 0) under Icarus Verilog, without the concurrent assertions and with each top-level run cut after five cycles, or run to its end with `ICARUS_CYCLE_CAP=0` (outside CI), see the Icarus Verilog results in `doc/verification.rst` |
| `make test-icarus-top` | the four top-level tests of `make test-icarus`, each run to its end under Icarus Verilog (outside CI) |
| `make run-times` | records the run times of the last `make test` in `dv/top/run_times.txt`, which orders the top-level runs |
| `make synth` | synthesis and timing estimate of the whole block (outside CI) |
| `make pnr` | layout, report table and equivalence proof of every unit (outside CI) |
| `make gls` | `smoke` and `trip_software` from an all-unknown start, and `smoke` and `port_power_up` on seeds 1 to 3 from a random start of every flop, on the netlist of `make synth` (outside CI) |
| `make stuck-at` | stuck-at coverage of the self-test patterns on both copies (outside CI) |
| `make selftest-table` | fault-directed choice of the self-test pattern table (outside CI) |
| `make model` | protocol models (outside CI) |

`.ci/run` installs what the checks need and runs lint, the CI set
(`make test`), elab, its coverage (`make coverage-ci`), the formal proofs
and the mutants. Every other run is in `make regress`, which is run
outside CI before each landing. The tools behind each step and their versions are listed in
`tools/README.rst`. kyupy 0.0.6 is not served by the package index here,
so `make stuck-at` installs 0.0.5.

The block is laid out unit by unit, each unit from `syn/config.mk` and
`syn/ery.sdc`. Two units pass 40,000 cells alone and are laid out at a
reduced size: `ery_xcheck` with `NumInputs` = 1,024 (of 2,048) and
`ery_soe` with `SoeFifoDepth` = 64 (of 128), as `syn/reduced_units.txt`
lists. `ery_pair_ctrl` synthesizes alone to 28,563 cells, and the
hold and port buffers of the flow take its layout to 42,932
(`make pnr/pair_ctrl`). It is laid out at its full size.

## Measured results

| figure | target | measured | by |
|---|---|---|---|
| output frame start after the last frame or window close | 1,024 clocks | 442 clocks, worst over the run (seed 3) | `make test`, test `perf` |
| the same with a full 128-job table | 1,024 clocks | 442 clocks, worst over the run (seed 3), with the job table swept at one entry per clock | `make test-one T=perf_jobs SEED=3` |
| the same with the peer link at full rate | 1,024 clocks | 442 clocks, worst over 27 cycles, with the peer sending telegrams back to back | `make test`, test `peer_perf` |
| the same with pairing on, a hub without a partner once PRIMARY | 1,024 clocks | 442 clocks, worst over the 10 cycles from the claim; the 3 cycles voted alone before it start their frames from `PAIR_DECIDE_LIMIT` on, as specified | `make test`, test `pair_alone_ack` |
| takeover time of a paired hub, as the output-module model sees it | at most 446,054 clocks (the bound of the specification with the reset values) | 320,032 to 320,033 clocks after the loss of a ready primary (stopped clock, reset held), 128,002 to 128,014 clocks for a handover, 271,843 clocks for a takeover tripped by the readback | `make regress`, paired tests `pair_primary_stop`, `pair_loss_ready`, `pair_handover`, `pair_takeover_readback` |
| tick error of the standby with clocks 100 ppm apart | within `PAIR_LOCK` (256 clocks) | -7 to -6 clocks over 48 cycles, the mean correction -6.40 clocks a cycle | `make regress`, paired test `pair_tick_error` seed 1 |
| cause to both enables inactive | 64 clocks | 1 clock after the write takes effect, also with the output link held, and on a hub without a partner once PRIMARY | `make test`, tests `trip_software`, `trip_hold`, `pair_alone_ack` |
| faulty channel out of the vote in its cycle | every fault, 2,000 cycles | 0 misses over 2,502 cycles of ten seeds, all passed, with 225 faults (43 CRC, 36 sequence, 33 late, 44 state hash, 33 persistent demand, 36 persistent input disagreements), 229 resyncs started and 223 committed, no restart; 661 to 701 s of processor time a seed | `make test-long`, run within `make regress` on the tree at `f7d2f6c` |
| voted outputs against the fault-free vote | none changed | none changed in the same runs (0 voted and 0 independent output mismatches) | `make test-long` |
| 64 KiB resync, rejoining link ready half the time | within a cycle of 64,000 clocks | 34,821 clocks, votes 17 cycles later | `make test`, test `resync_full` |
| safety peer link faults at the top level | each transport fault detected, DR-23 to DR-27 shown | all 26 runs of the 18 peer tests pass on this tree within `make regress` (corruption, misrouting both ways, repetition, deletion, insertion, reordering, a delaying queue, short and long telegrams, babbling across a trip, mutual mapping with trip and acknowledge on each side, a one-peer-cycle demand, a silent peer, a cut, sequence wrap, commits, reset, a waiting telegram replaced); under the delaying queue the oldest applied telegram was at most 85,910, 188,656 and 1,350,481 clocks old (seeds 1, 2, 3) against bounds of 281,600, 419,968 and 2,815,744 | `make test`, `make run/top/<test>:<seed>` for the list `dv/top/tests_peer.list` |
| self-test stuck-at coverage | 90% of each unit | voter 91.27% (copy A, 4,456 of 4,882), 92.17% (copy B, 5,040 of 5,468); health manager 90.77% (copy A, 20,989 of 23,124), 90.48% (copy B, 20,489 of 22,644) with an exchange pair of exchange, held clock and exchange and with the load of the primary's state in 87 of the 256 health rows, a fault counted only when it is detected from both start states | `make stuck-at-voter-a stuck-at-voter-b stuck-at-health-a stuck-at-health-b` |
| line and branch coverage of `rtl/` | 90% each | 98.9% of lines (7,466 of 7,552) and 98.5% of branches (1,879 of 1,908) over the 197 passing runs of `make regress` on the trees at `f7d2f6c` and `7044211` alike, the paired runs left out | `make regress`, `make coverage` |
| test-plan cover points | every point hit | 97 of 97 over the same runs, the 28 peer link points included | `make coverage` |
| synthesis estimate | 15.625 ns | 286,405 cells (48,770 registers), 0.45 ns slack, on this tree at `dce272a`, the latest path running from the read data of the proof tracker's entry RAM into its work register | `make synth` |
| layout, unit by unit, slow and fast corners | no DRC, no unrouted net, no negative slack | all 26 units pass, laid out from this tree at `dce272a` in one build folder with outputs held for 5% of the period and the keystream FIFO crossings bounded to one clock period, each with no router DRC violation and no unrouted net, and each proved equal to its RTL; worst setup slack 0.002 ns (`ery_health`, slow corner), worst hold slack 0.091 ns (`ery_proof_track`, slow corner) and 0.138 ns at the fast corner (`ery_pair_ctrl`); `ery_xcheck` and `ery_soe` at the reduced sizes above (`doc/verification.rst`) | `make pnr/<unit>`, `make pnr-table` |
| gate level from a random start | every control output known after reset | `smoke` and `port_power_up` pass on seeds 1 to 3, every control output known, on the netlist of this tree at `dce272a` (pairing off, as after reset) | `make gls` |
| gate level from X | every control output known after reset | `smoke` and `trip_software` pass on the netlist of this tree at `dce272a`; `trng_ready_o` stays unknown from the undefined previous-IV compare, **missed**, a documented exception (known issue) | `make gls` |
| formal proofs | every proof passes | all 14 proofs and the two netlist checks of the synchronizer inputs pass in the CI runs of the tree at `7044211` (three of the proofs are cover runs); the eight unit benches with the properties bound pass in the simulator | `make formal` |
| planted faults | every row killed, at most two waived | 66 killed, 0 survived, 2 waived, 4 proved equivalent, 0 not run over the 72 rows, in the CI runs of the tree at `7044211`; `ery_sync_bit_free` has no row, since none of its lines holds an operator of the draw | `make mutants-ci` |
| Icarus Verilog | every bench and four top tests | `out_ctrl` passes on this tree (seed 1), `pair_ctrl` and `pair_smoke` on the tree before the mends of this tree (seed 1), and `safety`, `peer_link` and `cycle_seq` passed on their changed RTL (`make run/unit/<bench> SIM=icarus`); the other unit benches passed on the tree before the pairing units (seed 1); `resync_full`, `smoke`, `trip_software` and `two_faults` last passed to their end on the tree before the health manager's exchange and the safety layer units, in 25 to 54 minutes each, and the top-level bench does not build under Icarus on this tree (known issue `icarus_top_build`); the concurrent assertions and cover points do not run there | `make test-icarus`, `make -j2 test-icarus-top` |
| CI time | under 100 minutes pinned to two cores, under 30 minutes on eight as the aim, 80 minutes on two before the pairing runs join | 78 min 52 s pinned to two cores of an idle machine for the tree at `7044211`, with 157 minutes of processor time; 21 min 2 s on the eight cores of the idle machine for the same tree, with 146 minutes; the build folder held 2.2 GB at the end of each; no paired run is in the CI set yet (known issue `pair_bench_build`) | `taskset -c 0,1 ./.ci/run` and `./.ci/run` on a clean clone with an empty home folder |
| tests | all pass | the CI set passes on the tree at `7044211`: 109 runs passed, 0 failed (`make test`), with 98.8% of lines (7,463 of 7,552) and 98.4% of branches (1,878 of 1,908) of `rtl/` (`make coverage-ci`); top-level tests whose CI runs hit no line, branch or cover point of their own run in `make regress` only (`dv/top/regress_only.txt`); `make regress` on the tree at `7044211` passed all 197 runs (34 unit benches, 163 top-level runs) in 45 min 56 s on eight cores, with the paired runs left out; the paired bench runs are given above and in `doc/verification.rst`, each on the tree of its own tests, and the paired bench with all of them merged has not been built (known issue) | `make test`, `make coverage-ci`, `make regress` |

The known issues, with the targets missed and the checks not yet run,
are listed in `doc/verification.rst`.

## Documents

- `doc/interface.rst`: ports, frames, registers and behaviour
- `doc/architecture.rst`: units, passes, RAMs and timeline
- `doc/design_review.rst`: review findings and the tests that cover them
- `doc/verification.rst`: test plan, targets and known issues
- `doc/protocol_models.rst`: protocol models and what they found
- `sw/include/ery_regs.h`: register header
