Erythrite-ESD verification
==========================

The top-level testbench drives ``ery_top`` through its ports alone. Four
channel processor models, an output module model, an APB master, a
JTAG driver with a tester-side Trivium model, and models of the entropy
source and the key store
surround the block. A transaction-level reference model watches every
link and computes, for every safety cycle, what the block must do. The
model and the tests are written from the interface specification, and
where the two disagree with the RTL the specification decides.

The testbench is module-based SystemVerilog with tasks. It uses no
classes and no UVM, and draws every random choice from ``$urandom`` on
the seed given with ``+seed``. It is built with Verilator
(``--binary --assert --timing``) from ``dv/top/tb.f``, which includes the
design list ``rtl/ery_sim.f``.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``tb_top.sv``
     - clock, reset, the block, the models and the reset value checks
   * - ``ery_tb_tests.svh``
     - test tasks, register checks and the test selection
   * - ``ery_tb_pkg.sv``
     - register map, CRC-32C and CRC-64/XZ, frame building, stimulus
       controls shared by the models
   * - ``ery_tb_chan_bfm.sv``
     - channel processor model, instanced four times
   * - ``ery_tb_om_bfm.sv``
     - output module model with readback and pulse test answers
   * - ``ery_tb_apb_bfm.sv``
     - APB4 master with ``pslverr_o`` capture
   * - ``ery_tb_port_bfm.sv``
     - JTAG driver, entropy source and key store
   * - ``ery_tb_trivium.sv``
     - tester-side Trivium model with keystream position accounting
   * - ``ery_tb_model.sv``
     - reference model, link monitors and scoreboard
   * - ``ery_tb_records_model.sv``
     - expected event records and tracker state
   * - ``ery_tb_tests_channel.svh``, ``ery_tb_tests_records.svh``
     - tests of resync and diagnostics, and of the port, recorder and
       tracker, with their run lists ``tests_channel.list`` and
       ``tests_records.list``

Channel processors
~~~~~~~~~~~~~~~~~~

Each channel model runs a small replicated application. Its state is 64
words. On every good SYNC frame it checks the CRC, type, channel ID,
link sequence number and length, then steps its state from the old state,
the cycle number and the agreed data carried in the frame. The state hash
is the CRC-64/XZ of the new state. Demands are derived from the state,
inputs and analog values come from a plant model that changes every few
cycles, and a test can skew a channel's inputs by whole cycles.

The cycle frame for cycle k is sent after SYNC k has arrived, at a chosen
or random offset after the window opens, with random gaps in
``tvalid``. The SYNC link takes random backpressure, and a test can hold
it for a whole cycle so that a SYNC frame is skipped.

One fault can be injected per channel and cycle:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Frame sent
   * - ``crc``
     - CRC word inverted in one bit
   * - ``seq``
     - link sequence number 3 ahead
   * - ``cycle``
     - word 1 holds k + 1
   * - ``length``
     - length field 225
   * - ``id``
     - another channel's ID
   * - ``ftype``
     - frame type 0x05
   * - ``late``
     - starts 100 clocks before the window closes
   * - ``missing``
     - no frame
   * - ``babble``
     - a second whole frame straight after the first
   * - ``early``
     - starts and ends before the window opens
   * - ``stall``
     - a 1,000-clock pause after beat 100, still inside the window
   * - ``stall_late``
     - a 4,000-clock pause that carries the end past the window
   * - ``hash``
     - one state hash bit inverted
   * - ``close_beat``
     - last beat on the window-close clock
   * - ``after_close``
     - last beat one clock after the window-close clock

Persistent disagreements are set per channel: a demand bit, an input bit,
an analog value forced on one point, or a fixed XOR on the reported hash.

Output module
~~~~~~~~~~~~~

The output module model takes frames with random ``tready`` or holds it
low. It checks the CRC, type, length and link sequence number of every
frame, counts frames of the wrong length as cut and drops them, and
answers every whole frame with a readback frame. The measured states
equal the received image unless a test flips readback bits, and a pulse
test is answered as passed unless a fail mask is set.

Reference model
~~~~~~~~~~~~~~~

The model monitors the four channel links and applies the receiver rules
to every frame: CRC, header checks, sequence learning, windows, late,
missing and babble frames, and the discard up to the first ``tlast`` after
reset. Two clocks after each window closes it takes the verdicts up to
the start of evaluation and computes the whole evaluation: compare set,
hash groups and majority, demand reference and dissenters, input
discrepancy filters, analog selection and deviation filters, the health
decision with start-up rules, probation and persistence counts, software
commands, the mode and the degraded timer, trip causes, the agreed data
and the voted image. Configuration commits are applied at the boundary
that follows the request.

The scoreboard checks:

* every output frame against the image and trip flag of its cycle, and
  every trip frame for a zero image;
* every SYNC frame against the mode, channel states and trip flag at its
  tick and the agreed data of cycle k-2;
* the enable pair on every clock, which must be complementary, low
  within 64 clocks of a cause and high after the first output frame
  without the trip flag that follows a release;
* after every evaluation, ``CHAN_STATE``, ``VOTING``, ``STATUS``,
  ``TRIP_CAUSE``, ``EVAL_CYCLE``, ``RX_STATUS``, ``CMP_STATUS``,
  ``PROBATION``, ``PERSIST``, ``DEGRADED``, ``CMD_STATUS`` and
  ``COMMIT_STATUS``;
* the reset value of every output while ``rst_ni`` is low.

A receiver fault bit that the specification leaves open is masked in the
``RX_STATUS`` check: ``missing`` after a frame with a bad CRC, and any
fault stamped on the clock that evaluation starts.

Targets
-------

Every measured target is printed as a line
``TARGET <name> <value> <limit> PASS|FAIL``.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Target
     - Test
     - Measurement
   * - ``output_latency``
     - ``perf``
     - largest number of clocks, over every measured cycle of the run,
       from the last beat of the last expected cycle frame (or the
       window-close clock when one is missing) to the first
       ``om_tx_tvalid_o`` of the voted output frame, at the reset
       ``PERIOD`` of 1 ms, with all four links at full rate and 50%
       ``tready`` on the SYNC links and the output link
   * - ``trip_to_deenergized``
     - ``trip_software``, ``trip_hold``
     - clocks from the ``SW_TRIP`` write to ``out_enable_o`` low
   * - ``trip_frame_offered``
     - ``trip_software``
     - clocks from the ``SW_TRIP`` write to the first beat of the trip
       frame
   * - ``fault_isolation_misses``
     - ``campaign``, ``campaign_long`` (each seed)
     - injected CRC, sequence, late and hash faults whose channel still
       votes at the decision of that cycle, and persistent demand or
       input disagreements not isolated within eight cycles
   * - ``voted_output_mismatches``
     - ``campaign``, ``campaign_long``
     - model check failures during the campaign
   * - ``independent_output_mismatches``
     - ``campaign``, ``campaign_long``
     - voted outputs of non-trip cycles that differ from the vote of the
       channels' fault-free demands, outside the single-channel cases
   * - ``output_latency_full_jobs``
     - ``perf_jobs``
     - as ``output_latency``, with a full 128-job table due every cycle
   * - 64 KiB resync time
     - unit test ``resync``, ``resync_full``
     - clocks from the start tick to the last forwarded beat with 50%
       ``tready`` on the rejoining link
   * - self-test stuck-at coverage
     - ``make stuck-at``
     - detected faults of all stuck-at faults of the synthesized copy A
       of the voter and of the health manager, by kyupy fault simulation
       of the pattern table as the hardware applies it

Every output frame is also checked against the limit of the interface
specification, 1,024 clocks from the start of evaluation, which is one
clock later than the target's reference. Cycles where that start depends
on a reading the specification leaves open (a frame with a bad CRC
ending last) are left out of the latency figure. Each run prints the
number of cycles measured and the cycle of the worst case.

The short campaign runs 60 cycles in CI. The long campaign
(``make test-long``, outside CI) runs ``campaign_long`` with the eight
seeds of ``dv/top/long_tests.list``, 250 safety cycles each at the 1 ms
cycle, 2,000 in all. It sets ``AUTO_RESYNC`` for every channel, so an
isolated channel rejoins through a resync and 16 probation cycles, and
it injects faults only while at least three channels vote. Every ten
cycles a seed prints its running figures (cycles, faults of each kind,
isolation misses, outputs changed, resyncs), so a stopped run still
gives them. Run the seeds in parallel, for example ``make -j8
test-long``.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Test
   * - every receiver fault on every channel
     - ``rx_faults_a``, ``rx_faults_b``, ``rx_faults_c`` with seeds 0 to 3
   * - last beat on the window-close clock, a stall inside the window
     - ``window_close``
   * - babble frame
     - ``babble``
   * - hash fault and persistent demand disagreement on every channel
     - ``cmp_faults`` with seeds 0 to 3
   * - persistent input and analog disagreement on every channel
     - ``xcheck_faults`` with seeds 0 to 3
   * - two channels failing in one cycle
     - ``two_faults`` with seeds 0 to 3
   * - 2-2 hash split, three different hashes
     - ``hash_split`` with seeds 0 and 1
   * - two equal full-scale analog outliers, trip hysteresis
     - ``analog_outliers``
   * - lone dissenter in a 1oo2-trip group
     - ``group_1oo2``
   * - modes 2oo4 to 1oo1 and the degraded timer trip
     - ``degraded``
   * - restart refused while running and taken while tripped
     - ``restart``
   * - trip from software, watchdog, no voter, degraded, hash split
     - ``trip_software``, ``trip_watchdog``, ``trip_no_voter``,
       ``degraded``, ``hash_split``
   * - acknowledge refused for a present cause, an untaken trip frame, a
       missing or expired arm, a wrong key
     - ``hash_split``, ``trip_watchdog``, ``trip_software``
   * - commit with matching and wrong CRC, failed rule, during evaluation,
       shadow lock, analog bank swap
     - ``commit``
   * - protection, strobe and unmapped address errors
     - ``registers``
   * - reset in the middle of all four frames
     - ``reset_traffic``
   * - APB access in the first clock after reset
     - ``reset_apb``
   * - readback mismatch and pulse test result
     - ``readback``

Tests
-----

Each test is a task selected with ``+test=<name>``, runs from reset and
ends with ``TEST PASSED`` only when every check passed, or with
``$error`` otherwise. A cycle watchdog ends a test that runs past its
safety cycle budget. ``dv/top/tests.list`` holds one line per run, the
test name and its seed. Where a test takes a seed from 0 to 3, the seed
rotates the channel assignment so that every channel takes every fault.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``smoke``
     - reset, ID and version, four channels ACTIVE after the start-up
       probation, acknowledge, outputs follow the vote
   * - ``registers``
     - write without privilege, partial strobe on a key register,
       unmapped read, interrupt enable
   * - ``reset_apb``
     - reset, then an ID read whose setup phase is the first clock after
       reset
   * - ``reset_traffic``
     - reset while all four cycle frames are in flight, channels ACTIVE
       after 16 clean cycles (design review DR-16)
   * - ``rx_faults_a``
     - CRC, sequence, cycle and length faults, one per cycle, down to no
       voter
   * - ``rx_faults_b``
     - ID, late, missing and early frames
   * - ``rx_faults_c``
     - frame type, stall past the close, a skipped SYNC frame, a last
       beat one clock late
   * - ``window_close``
     - last beat on the close clock and a stall in the window are in
       time
   * - ``babble``
     - a second frame in the window
   * - ``cmp_faults``
     - hash fault, then a persistent demand disagreement through SUSPECT
       to ISOLATED
   * - ``xcheck_faults``
     - persistent input and analog disagreement through the filters
   * - ``two_faults``
     - hash and hash, CRC and CRC, late and late, late and hash in one
       cycle (DR-6, DR-7)
   * - ``hash_split``
     - 2-2 split and three different hashes trip, acknowledge refused
       while the cause is present
   * - ``analog_outliers``
     - 900, 990, 32,767 and 32,767 against a high trip at 1,000, then
       the hysteresis band
   * - ``group_1oo2``
     - one channel demands de-energize on outputs 165 and 198, with group
       5 in 1oo2-trip (DR-9)
   * - ``degraded``
     - ``DEGRADED_CYCLES`` of 3, modes down to 1oo1, degraded trip
   * - ``restart``
     - restart refused while running, taken while tripped, start-up
       probation again
   * - ``trip_software``
     - trip latency, confirm without arm, expired arm, wrong key, release
   * - ``trip_watchdog``
     - output module holds ``tready`` low until the watchdog trips,
       acknowledge refused until the trip frame is taken
   * - ``trip_hold``
     - trip during a held output frame, enables low within 64 clocks,
       acknowledge refused until the trip frame is taken (DR-8)
   * - ``trip_no_voter``
     - every channel isolated by command, restart
   * - ``commit``
     - core commit with matching and wrong CRC, failed rule, commit
       during evaluation, lock, analog bank swap
   * - ``dr1_skew``
     - one channel's inputs a cycle behind for six cycles (DR-1)
   * - ``dr2_1oo2``
     - a one-off demand difference in 1oo2 isolates nothing (DR-2, as
       far as built)
   * - ``dr10_silent``
     - one channel silent from power-up, acknowledge with three ACTIVE
       (DR-10)
   * - ``dr11_probation``
     - probation channel with a wrong hash in 1oo1, degraded trip (DR-11)
   * - ``r4_agreed_after_decision``
     - in 2oo3 after an isolate command, one voter sends a wrong hash and
       reads 1 on input point 7 against 1 and 0 on the others, so the
       agreed bit in the SYNC frame two ticks later must be the 0 of the
       remaining tie
   * - ``readback``
     - readback mismatch in group 9, pulse test with one failed output
   * - ``perf``
     - output latency target
   * - ``campaign``
     - 60 cycles of random CRC, sequence, late, hash and persistent
       faults
   * - ``campaign_long``
     - the same over 2,000 cycles

Resync, diagnostics and records
-------------------------------

The channel models also act as donor and rejoining channel. A donor
answers ``FT_SNAP_REQ`` with its 64-word application state padded to the
requested snapshot size and sends one ``FT_STATE`` chunk per credit. It
can stall, send a bad CRC, a wrong index, a chunk without a credit or
wrong data under a good CRC. A rejoining channel checks every marker and
forwarded chunk against the rules of the protocol models document and
loads the state only after ``FT_COMMIT``. Every channel echoes
``FT_LOOP_PAT`` as ``FT_LOOPBACK``, and a test can suppress or corrupt
the echo. The reference model follows resync results and channel
states through RESYNC and PROBATION, and the diagnostics as far as they
show in the registers.

A resync result is taken at the decision the interface specification
gives (section Resync, Decision). A donor fault, a lost pair, an isolate
and differing pair hashes end the transfer at the decision at which
they arise. A finished transfer, and every other abort, waits for the
first decision whose evaluation starts after it, and the decision that
reports the pair hashes only moves a finished transfer to its result.
The timeout is checked on the tick clock before the beats of that
clock, so a last beat on the tick is still transferring. A forwarded
chunk with an inverted CRC word is expected only after the test has
placed an uncorrectable word in the chunk buffer, and then latches
``TC_ECC`` and ends the resync with code 10. A fault of a STATE or
LOOPBACK frame, like any fault before the verdict clock, fails the
channel's next verdict. A ``CHAN_CMD`` write is taken at the first
decision whose evaluation starts after the write.

The port model drives TCK at a chosen ratio to ``clk_i`` (8 and slower)
and models the entropy source with its health flag and an option to
repeat a value, and the key store. ``ery_tb_trivium.sv`` is a Trivium
model written from "Trivium specifications" (De Canniere and Preneel,
eSTREAM). It checks itself against three published eSTREAM test vectors
kept in ``dv/tests/fixtures``, enciphers TDI and deciphers TDO, and fails
a test when a keystream position would be used twice or an IV repeats.
``ery_tb_records_model.sv`` predicts the event records with their time
windows and the tracker's plan and record.

Every output of every non-trip cycle is also compared with the vote of
the demands each channel model held before its own faults, independent
of the reference model. A de-energized output is excused only where one
channel may cause it (1oo2 and 1oo1 modes, 1oo2-trip groups) and counted
apart, and any other difference fails the test.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``resync_full``
     - 64 KiB snapshot with 50% random backpressure on the rejoining
       link, commit, 16 clean probation cycles, the channel votes
   * - ``resync_donor_fail``
     - donor stall, bad chunk CRC and donor isolation mid-transfer; abort
       marker, ISOLATED, a later resync commits
   * - ``resync_cex``
     - the counterexample cases of the protocol models document
   * - ``resync_codes``
     - each abort reason with its code, counter and record
   * - ``resync_buffer_ecc``
     - two bits flipped in a buffered word of chunk 1 while the chunk is
       forwarded: ``TC_ECC``, code 10, and the rejoining channel gets the
       chunk with its declared length and an inverted CRC, discards it and
       gets ``FT_ABORT``; a later resync commits (DR-22)
   * - ``diag_pulse``
     - a pulse job every cycle for 50 cycles, no overrun, no watchdog
       fault, passes counted
   * - ``diag_loopback``
     - loopback jobs pass, and fail with a missing or corrupted echo
   * - ``diag_cfg_crc``
     - configuration CRC jobs pass; a commit while a job is due causes
       no trip
   * - ``diag_march``
     - march jobs on every RAM with budgets ending at every offset
       inside a step; no trip, no ECC error, correct outputs
   * - ``diag_selftest``
     - self-test jobs on both voter and health copies, no trip
   * - ``diag_overrun``
     - a march budget too small for its slice; the counters are read
       inside two windows three cycles apart, and exactly one overrun and
       one run are counted for every boundary after the one that swapped
       the table in
   * - ``dr17_selftest_tick``
     - a self-test job placed by a late window close, late cycle frames
       and an overrunning march job so that ``DIAG_STATUS`` shows it
       running across a tick; a resync starts at that tick and an
       acknowledge is confirmed inside the job, and SYNC frames, donor,
       result and trip state follow the model (DR-17)
   * - ``perf_jobs``
     - output latency with a full 128-job table
   * - ``port_basic``
     - GETIV, enciphered reads and writes at TCK of 1/8 and 1/21 of the
       clock, the drop rule
   * - ``port_safety``
     - safety register writes refused while running, accepted while
       tripped and in maintenance mode, acknowledge steps refused and
       recorded (DR-13)
   * - ``port_trng``
     - no IV while the entropy source is unhealthy, 54 resets of three
       kinds with repeated entropy, no IV repeats (DR-14)
   * - ``port_reset``
     - system reset and TAP reset in mid-shift with frames in flight,
       an access in the first cycle after each
   * - ``soe_events``
     - event types, order, content and time windows
   * - ``soe_wrap``
     - the ring wraps during a trip burst; frozen window, overwritten and
       dropped counts
   * - ``proof_tracker``
     - tracker counts, last pass cycles, overdue flag, weighted coverage
       and the record's CRC-32C

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds the deliberate test bugs: one-line
faults drawn with ``dv/mutants/draw.sh`` from a fixed list of operators,
each with the unit test that must catch it. ``make mutants`` applies
each to a copy of the tree and runs its test; ``make mutants-ci`` runs
the units listed in ``dv/mutants/ci_units.txt``. A survivor is either
waived with its reason in ``dv/mutants/waived.txt`` (at most two) or
proved equivalent by ``make mutants-prove``, which runs eqy on the proof
in ``dv/mutants/prove`` and is listed in ``dv/mutants/equivalent.txt``.

The table holds 47 rows. Rows M006, M020 and M021 left it because the
lines they were drawn on are gone, and M004 was moved to the same
statement after a change of spacing. Of the 20 rows drawn for the new
units, 15 were killed, M039 is waived (it changes a parity that has no
load) and M040, M043, M044 and M049 survive. M005 is proved equivalent
(48 minutes, ``make mutants-prove``), and M010 is killed by a test of
the health manager's self-test port.

Known issues
------------

Failing tests are listed in ``dv/known_issues.txt``, one line each with
its reason. They still run, and ``make test`` prints their results
without failing. The list below holds the targets missed or not yet
measured, the checks not yet run and the weaknesses found so far.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - start-up with seed 3
     - every top-level run with seed 3 (``rx_faults_a`` to ``c``,
       ``cmp_faults``, ``xcheck_faults``, ``two_faults``, ``perf``,
       ``perf_jobs``, ``resync_donor_fail``, ``resync_cex``,
       ``resync_codes``) stops on ``ReadFill_A`` of the keystream FIFO at
       the first TCK edge: with that random start state the TCK side's
       reset synchronizer reads out of reset before any reset has
       reached it. These runs passed before the port was wired, so this
       is a regression of this landing. ``campaign_long`` with seed 6
       stops at the same clock on ``ReqOnlyWhenIdle_A`` of the TAP, so the
       long campaign uses seeds 1, 2, 4, 5, 7, 8, 9 and 10
   * - output latency
     - measured with seed 1 until the seed-3 runs start: ``perf`` 442
       clocks over 26 cycles and ``perf_jobs`` 442 clocks over 27 cycles,
       both against 1,024 (``make test-one T=perf SEED=1``, ``T=perf_jobs
       SEED=1``). The ``LATENCY`` register reads one clock less than the
       model's count from evaluation start, a difference of counting
       convention that the check does not use
   * - resync results
     - the block takes a commit at the decision of the snapshot cycle
       when the transfer ended before that evaluation, one decision early,
       and it forwards a buffer word that reads uncorrectable under a good
       CRC without tripping. ``resync_donor_fail``, ``resync_cex``,
       ``resync_codes``, ``resync_buffer_ecc`` and ``dr17_selftest_tick``
       fail until the resync engine follows the interface specification
   * - job dispatch after a commit
     - in ``diag_overrun`` the block did not run a march job with
       interval 1 at the first boundary after the one that swapped the
       job table in, and ran it at the two boundaries after that
   * - new top-level tests
     - the tests of resync, diagnostics, the diagnostic port, the
       recorder and the tracker ran at the top level for the first time
       in this landing; those not yet seen passing are listed in
       ``dv/known_issues.txt`` with their first failure
   * - self-test stuck-at coverage
     - target 90%, measured 78.33% of the voter and 45.04% of the health
       manager (copy A, all faults, ``make stuck-at``). The faults on
       the live leg of each copy's test multiplexer, its live inputs and
       its reset cannot be reached through the test port. The
       comparator does not compare the health managers' event outputs,
       the health manager's configuration inputs are not on its test
       port, and the patterns are seeded random rather than generated by
       ATPG on the netlist. Two attempts at the patterns were made.
   * - 2,000-cycle fault campaign
     - ``campaign_long`` (``make test-long``) ran as eight parallel seeds
       on the shared machine under heavy load and was stopped after about
       30 minutes at 570 campaign cycles in all, about 71 per seed, far
       short of 2,000. It injected 28 faults (6 CRC, 4 sequence, 6 late,
       4 hash, 4 persistent demand and 4 persistent input
       disagreements), with no isolation miss and no voted output that
       differed from the fault-free vote. Of 29 resyncs, 16 committed.
       The block's early resync commit puts the model one decision
       behind at every rejoin, and in five seeds the block started the
       next resync while the model still held the last result, so the
       3,372 model errors of the run measure that fault and not the vote
   * - planted faults of the new units
     - M040 (march budget boundary), M043 (recorder read-ahead), M044
       (tracker read data on a write) and M049 (port write data reset
       value) survive their unit tests, so ``march``, ``soe``,
       ``proof_track`` and ``diag_port`` stay out of ``make mutants-ci``
       until each gets a test or a proof
   * - coverage, formal, layout
     - closure work not started
   * - Icarus Verilog
     - Icarus Verilog 13 runs 17 of the unit benches (``make test-one
       T=<bench> SIM=icarus``); the others, and the top-level
       testbench, keep data in associative arrays, queues of queues or
       queues of structs and return results through function output
       arguments, which it does not support. ``ery_top`` elaborates
       under it only with three rewrites of loop-indexed selections in
       ``ery_top``, ``ery_soe`` and ``ery_proof_track`` that are not
       yet applied. It also simulates the block at about 800 clocks per
       second, so ``smoke`` would take about 30 minutes and
       ``campaign`` about 1.7 hours. The top-level tests run under
       Verilator only
   * - dispatch timing
     - the job table sweep reads one entry at a time with one read
       outstanding, 1 to 3 clocks each, so a sweep of 128 entries takes
       up to about 400 clocks of idle time
   * - resync limits
     - a new resync cannot start while a frame to an earlier donor is
       still held on the hub-to-donor link, and march steps on the chunk
       buffer wait for room in its write queue, so a march job on it can
       overrun during a transfer
   * - recorder and tracker read-out
     - more than four ``SOE_DATA_LO`` reads inside one march step on the
       ring, or a ``PROOF_SEL`` write during a march step on the tracker,
       can take more than eight wait states
   * - diagnostic port crossings
     - a flush while the TAP is in reset can leave one TCK flop
       metastable; keystream underrun is reachable only with a stalled
       ``clk_i``
   * - trip frame under a stalled output link
     - a beat already offered must be held until it transfers, so the
       trip frame cannot be offered while the module holds ``tready``
       low on it; the enable pair de-energizes the outputs regardless
   * - software pulse command in a cut frame
     - a ``PULSE_CMD`` command taken into a frame that is then cut is
       lost; a scheduled pulse job is reported as not run
   * - health unit test
     - its reference model and the RTL were written by the same
       engineer; the top-level model is independent
   * - input filter ECC test
     - the ``xcheck`` unit test injects errors through the flop array of
       the RAM wrapper and will need another route if that array moves
       to a macro
