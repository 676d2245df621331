# Erythrite-ESD

Erythrite-ESD is the quad-channel voting and diagnostics subsystem of an
emergency shutdown logic solver, written in SystemVerilog for IHP SG13G2
at 64 MHz. It takes one frame per safety cycle from each of four
redundant channel processors, checks and compares them, decides which
channels may vote, votes 1,024 de-energize-to-trip outputs 2oo4 (down
through 2oo3 and 1oo2 to a timed 1oo1) and sends a CRC-protected output
frame to the output modules.

```
 ch_rx[0..3] -> chan_rx x4 -> image_store x4 -> sweep -+-> compare ---+
                                      ^                +-> xcheck ----+-> health A/B
                              cycle_seq                +-> analog_sel +        |
                                                       +-> voter A/B -> out_ctrl -> om_tx
 ch_tx[0..3] <- chan_tx x4 <- agreed_store <- (xcheck, analog_sel)            ^
 APB4 <-> regfile (configuration banks, commands, status)      safe_state -> out_enable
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
  state, compared on every clock: five channel states, modes from 2oo4 to
  1oo1, a degraded timer, start-up probation and software restart.
- SYNC frames to the channels with the agreed data of cycle k-2, and the
  output frame with a trip frame, readback compare and pulse-test path.
- A safe-state enforcer with a window watchdog, latched trip causes and a
  two-step APB acknowledge, and an APB4 register file with shadow
  configuration banks committed at the cycle boundary on a CRC match.

## Not built yet

The resync engine, the diagnostics scheduler with its self-test, march,
configuration CRC and loopback jobs, the proof-test tracker, the
sequence-of-events recorder and the Trivium-encrypted JTAG port. Until
they exist no channel leaves RESYNC, `tdo_oe_o` and `trng_ready_o` stay
low, and the diagnostic port of the register file is idle.

## Use

| command | what it does |
|---|---|
| `make test` | unit and top-level tests under Verilator |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants-ci` | planted-fault runs of the units listed in `dv/mutants/ci_units.txt` |
| `make test-long` | the 2,000-cycle fault campaign (outside CI) |
| `make model` | protocol models (outside CI) |

`.ci/run` installs what the checks need and runs lint, test, elab and
the mutants. The tools behind each step and their versions are listed in
`tools/README.rst`.

## Measured results

| figure | target | measured | by |
|---|---|---|---|
| output frame start after the last frame or window close | 1,024 clocks | 441 clocks (diagnostics table not built) | `make test`, test `perf` |
| cause to both enables inactive | 64 clocks | 2 clocks, also with the output link held | `make test`, tests `trip_software`, `trip_hold` |
| cause to trip frame offered | 64 clocks | 3 clocks | `make test`, test `trip_software` |
| faulty channel out of the vote in its cycle | every fault | 0 misses in 79 cycles with 5 faults (2,000-cycle run not done) | `make test`, test `campaign` |
| voted outputs differing from the model | none | 0 | `make test`, test `campaign` |
| tests | all pass | 19 unit benches and 49 top-level runs pass | `make test` |
| planted faults (30 drawn) | all killed or proved equivalent | 26 killed, 2 waived as unobservable, 2 open (M005, M010) | `make mutants` |

The known issues, with the features not built and the targets not yet
measured, are listed in `doc/verification.rst`.

## Documents

- `doc/interface.rst`: ports, frames, registers and behaviour
- `doc/architecture.rst`: units, passes, RAMs and timeline
- `doc/design_review.rst`: review findings and the tests that cover them
- `doc/verification.rst`: test plan, targets and known issues
- `doc/protocol_models.rst`: protocol models and what they found
- `sw/include/ery_regs.h`: register header
