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

The models keep their frames, histories and expectations in fixed-depth
arrays of words and packed structs, with head and tail indices where
they queue. The sizes follow the specification's limits (a 64 KiB
snapshot, 256 chunk indices), and a record kept per cycle holds the
latest 64 cycles, each slot tagged with its cycle. A queue that fills
reports an error rather than dropping an entry. Results leave through
tasks with output arguments. This subset also builds under
Icarus Verilog 13, as described under Run time.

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
   * - ``ery_tb_tests_selftest.svh``
     - tests of the health self-test access, with the run list
       ``tests_selftest.list``
   * - ``ery_tb_peer_bfm.sv``, ``ery_tb_peer_model.sv``
     - safety peer model with its transport faults, and the reference
       model of the peer link
   * - ``ery_tb_peer_pkg.sv``, ``ery_tb_tests_peer.svh``
     - CRC-32P4, peer window offsets, fault kinds, and the tests of the
       peer link with the run list ``tests_peer.list``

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

Every frame must begin with an output frame header, and a cut frame must
hold at least that header and end in an all-zero beat. The first frame
after each reset must carry sequence number 0, and the model flags an
error when it is cut although the reference model has latched no cause
since the reset.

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
* the role and side in header word 2 and the epoch in payload word 0
  of every SYNC and output frame, and the role and side of every other
  frame on a channel link;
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

The model follows the pairing of a hub that has no partner, which is
what the single-hub bench can show: side A with the pair link idle.
The commit that sets ``PAIR_CTRL`` bit 0 makes the hub STANDBY with
epoch 0 at the boundary of its cycle. A standby votes alone, so its
vote pass starts ``PAIR_DECIDE_LIMIT`` clocks after the evaluation
start, and its decision causes are latched from that clock. Its output
frame must start no earlier than that clock and no later than 16 clocks
after it, or 1,024 clocks after the evaluation start where that is
later. These cycles are left out of the latency figure. The pair
watchdog then takes over at the first tick after it has expired: the
hub becomes PRIMARY with epoch 1, the SYNC frame of that tick is marked
PRIMARY and ``TC_PAIR`` is latched from the tick, since the hub is never
ready. Its output frames are marked STANDBY until the model sees a good
readback of the frame of the claim's cycle or a later one. While
STANDBY the model swaps no committed bank and rejects it after
``PAIR_CTRL`` bits 31:24 boundaries, and it starts no resync. The first
decision after the claim isolates the channels in RESYNC. With pairing
enabled, every status check also compares ``PAIR_STATUS`` (without the
link state, the watchdog expiry and the marked bit), ``PAIR_EPOCH``,
``PAIR_TAKEOVERS`` and ``PAIR_HANDOVERS``.

Where the specification leaves a clock open, the model takes these
readings:

* the boundary of the enabling commit lies between the evaluation start
  and 1,088 clocks after it, and the pair watchdog expires between 64 x
  (``PAIR_WDOG`` - 1) clocks after the earliest entry and 64 x
  (``PAIR_WDOG`` + 1) clocks after the latest. The model reports an
  error when a tick falls inside that span, so a test must choose
  ``PAIR_WDOG`` and ``PERIOD`` to avoid it;
* a frame built inside the span of a role change may carry either role;
* the tripped bit of the SYNC frame of the claim tick is not compared,
  because ``TC_PAIR`` is latched after its cause.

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
   * - ``output_latency_peer``
     - ``peer_perf``
     - as ``output_latency``, with the peer link enabled and the peer's
       telegrams back to back
   * - ``output_latency_full_jobs``
     - ``perf_jobs``
     - as ``output_latency``, with a full 128-job table due every cycle
   * - ``output_latency_pair_primary``
     - ``pair_alone_ack``
     - as ``output_latency``, with pairing enabled, over the cycles from
       the claim of a hub without a partner
   * - ``trip_to_deenergized_pair_primary``
     - ``pair_alone_ack``
     - as ``trip_to_deenergized``, on that hub once it is PRIMARY
   * - ``sweep_clocks``
     - unit test ``diag_sched``
     - largest number of clocks from the configuration boundary to the
       answer of the last sweep read, over the sweeps in which every
       read is answered in two clocks, as by the register file. In the
       other rounds a read takes 1 to 3 clocks and sometimes 4 to 12,
       and the bench checks that the sweep reads on every clock with
       fewer than ``JobReadsInFlight`` reads outstanding
   * - 64 KiB resync time
     - unit test ``resync``, ``resync_full``
     - clocks from the start tick to the last forwarded beat with 50%
       ``tready`` on the rejoining link
   * - self-test stuck-at coverage
     - ``make stuck-at``
     - detected faults of all stuck-at faults of the synthesized copy A
       and copy B of the voter and of the health manager, clock nets
       included, by kyupy fault simulation of the pattern table as the
       hardware applies it, in a whole-table job from each start state of
       ``dv/selftest/stuck_at.py``, with the comparator as the only
       observer. A fault counts only when every start state detects it.
       The fault-free copies must not differ on any clock

The scheduler takes in the last entry of a 128-entry sweep 131 clocks
after the configuration boundary (``sweep_clocks`` 131 against 131,
``make test-one T=diag_sched``). With one read outstanding it took 1 to
3 clocks per entry, up to about 400 clocks. The sweep lies in idle time
after the output frame has started, so ``perf_jobs`` still measures
442 clocks of ``output_latency_full_jobs`` over 27 cycles (``make
test-one T=perf_jobs SEED=3``).

Every output frame is also checked against the limit of the interface
specification, 1,024 clocks from the start of evaluation, which is one
clock later than the target's reference. Cycles where that start depends
on a reading the specification leaves open (a frame with a bad CRC
ending last) are left out of the latency figure. Each run prints the
number of cycles measured and the cycle of the worst case.

The short campaign runs 60 cycles in CI. The long campaign
(``make test-long``, outside CI) runs ``campaign_long`` with the ten
seeds of ``dv/top/long_tests.list``, 250 safety cycles each at the 1 ms
cycle, 2,500 in all. A seed counts the cycles evaluated since its
campaign began, so a restart and a persistent fault count every cycle
they take. It sets ``AUTO_RESYNC`` for every channel, so an
isolated channel rejoins through a resync and 16 probation cycles, and
it injects faults only while at least three channels vote. Every ten
cycles a seed prints its running figures (cycles, faults of each kind,
isolation misses, independent and voted output mismatches, resyncs and
restarts), so a stopped run still gives them. A seed can end a few
cycles past 250, because one step of a persistent disagreement takes up
to eight cycles. Run the seeds in parallel, for example ``make -j8
test-long``, which should then take less than an hour. The target
fails when any seed of the list has not passed.
Every seed passes on this tree, with the figures given under Results.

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
   * - reset at idle, during an output frame and during a trip frame
     - ``out_reset``
   * - APB access in the first clock after reset
     - ``reset_apb``
   * - readback mismatch and pulse test result
     - ``readback``
   * - power-up from random state with ``trst_ni`` high and TCK stopped
     - ``port_power_up`` with seeds 1 to 3
   * - system reset with an enciphered session open and frames in flight
     - ``port_reset``, ``port_reset_session``
   * - APB and DIAG access in the first cycle after each reset
     - ``port_reset_session``, ``port_idcode_reset``,
       ``port_tap_reset_run``
   * - ``trst_ni`` at every clock offset around a port write
     - ``port_trst_sweep``
   * - TAP reset alone in mid-traffic
     - ``port_reset``, ``port_tap_reset_run``
   * - keystream flush while ``trst_ni`` holds the TAP in reset, with
       TCK running and ``trst_ni`` released 0 to 30 clocks before it
     - ``port_flush_tap_reset``, unit test ``diag_port``
   * - event ring wrapping during a trip burst
     - ``soe_wrap``
   * - ring wrap, overwrite, freeze, loss while frozen and intake
       overflow without output changes
     - ``soe_ring``
   * - freeze with events queued in the intake FIFO
     - ``soe_freeze_queued``
   * - Pause-DR, Pause-IR and their Exit2 states, a scan under an
       unassigned instruction
     - ``port_pause`` with seeds 1 and 2
   * - ``TC_DUP`` newly latched
     - ``trip_dup`` with seeds 0 to 3
   * - ``TC_CFG_CRC`` newly latched
     - ``trip_cfg_crc`` with seeds 0 and 1
   * - SUSPECT to RESYNC, SUSPECT to PROBATION
     - ``suspect_paths``

Coverage
--------

``make coverage`` reports line and branch coverage of ``rtl/`` and the
cover points of the test plan, taken from the runs of the last ``make
regress``, so the suite runs once for both. ``make coverage-ci`` reports
the same from the runs of the last ``make test``, the CI set, and CI
runs it. The CI set is held to the same 90% of lines and of branches,
and to every cover point of the test plan but six resync result codes
(chunk index, chunk credit, pair hash, mismatch, pair lost and
isolate). Each of these is reached by one seed of ``resync_codes`` or
``resync_cex`` that only the regression runs, because both tests take
their scenario from the seed. ``dv/coverage/regress_points.txt`` lists
them with that seed, and the CI report prints each one it misses as
left to ``make coverage``, which still fails on it. Every bench is built by
Verilator with ``--coverage-line --coverage-user``, and every run writes
its counts to ``build/sim/<bench>/verilator/<test>.<seed>.dat``.
``dv/coverage/coverage.vlt`` keeps the testbench files out of the count.
``dv/coverage/report.py`` merges the files of the passing runs and
prints the figures per file and in total. A failed run writes no
counts, so it adds nothing.

Coverage is counted per source line, over every instance and every
bench. A branch is one arm of an ``if`` or ``case``. A line counts as
hit only when every coverage point that names it was hit. The targets
are 90% of lines and 90% of branches over ``rtl/``. The SRAM simulation
models in ``rtl/lib/sram`` are left out, because the layout takes the
macros themselves. Every exclusion is a line of
``dv/coverage/exclusions.txt`` with its reason, and an exclusion that
matches nothing fails the target.

``make coverage`` fails when a test fails that is not listed in
``dv/known_issues.txt``, when a passing run left no coverage file, when
a line of a coverage file or of the exclusion list is not understood,
when either target is missed, and when a cover point of the test plan
was not hit. The reports are written to ``build/coverage/regress.txt``
and ``build/coverage/test.txt``.

The cover points of the test plan are SVA ``cover property`` statements
in ``dv/top/ery_tb_cover.sv``, instanced in ``tb_top``. The TAP states
and instructions are followed from the port pins. The follower is reset
by ``trst_ni`` alone, because a system reset leaves the TAP as it is,
and with ``trst_ni`` high from power-up it counts only after five TMS
ones. The other points are read through hierarchical references, because
the block shows them only in registers. Cover statements inside the RTL
are listed in the report but do not decide it.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Group
     - Points
     - Observed at
   * - modes
     - 2oo4, 2oo3, 1oo2, 1oo1 and none
     - ``health_a``
   * - channel state transitions
     - ACTIVE to SUSPECT, ISOLATED and PROBATION, SUSPECT to ISOLATED,
       RESYNC and PROBATION, ISOLATED to RESYNC and PROBATION, RESYNC
       to PROBATION and ISOLATED, PROBATION to ACTIVE and ISOLATED, on
       any channel
     - ``health_a``
   * - resync results
     - each of the ten result codes
     - the ``EV_RESYNC`` record
   * - trip causes
     - each cause newly latched, and ``TC_RESET`` latched by reset
     - ``u_safe_state``
   * - recorder
     - ring wrap, overwrite of an unread record, freeze, record dropped
       while frozen, intake overflow
     - ``u_soe``
   * - diagnostics jobs
     - a start of each job type, an overrun
     - ``u_diag_sched``, ``job_report``
   * - TAP
     - each of the 16 states, a data register scan under IDCODE, GETIV,
       DIAG, BYPASS and an unassigned code
     - ``tck_i``, ``tms_i``, ``tdi_i``
   * - peer link states
     - DISABLED, STARTUP, OK and FAILED held, and every change of the
       transition table: DISABLED to STARTUP, STARTUP to OK, FAILED and
       DISABLED, OK to FAILED, STARTUP and DISABLED, FAILED to STARTUP
       and DISABLED, and an entry to STARTUP from STARTUP
     - ``u_peer_link``
   * - peer link events
     - each of the five reasons of an invalid telegram, a watchdog
       expiry, a watchdog restart on an echo, a
       sequence number relearned that is not one above the latest, a
       restart command taken, an automatic restart, ``trip_o``, a
       waiting telegram replaced, a held word with a zero that its
       newest word lacks at an OK vote start, and a telegram taken on
       the clock after a vote start
     - ``u_peer_link``, ``u_peer_link.u_tx``

Run time
~~~~~~~~

The runs are split into a CI set and a regression. ``make test`` runs
the CI set: every unit bench but those listed, each with its reason, in
``dv/unit/regress_only.txt``, and each top-level test at the first seed
that its list gives, but those listed with their reason in
``dv/top/regress_only.txt``. A top-level test is listed there only when
every line, branch and cover point that its CI run hits is also hit by
another run of the CI set, so the CI coverage is the same without it.
``dv/coverage/overlap.py`` finds these runs from the coverage files of
the last ``make test``, longest first. On the tree at ``b44a947`` it
found 15 among the runs of ``make test`` that had passed when the list
was drawn up, and these take 1,173 of the 5,344 s of processor time of
the top-level runs in
``dv/top/run_times.txt``. The tests whose figures are quoted from ``make
test`` (``perf``, ``peer_perf``, ``peer_delay_queue``,
``trip_software``, ``trip_hold`` and ``resync_full``) were kept out of
the search. Over the 49 runs that had passed by then (37 top-level runs and
12 unit benches) the report of ``make coverage-ci`` gives
the same figures with and without the 15 (6,869 of 7,482 lines, 1,669
of 1,872 branches and the same cover points hit), and the rest of the CI
set can only add to both. ``make regress`` runs every
unit bench, every seed of every top-level list and the long campaign of
``dv/top/long_tests.list``, with results in
``build/results/verilator-regress``. It is run outside CI before each
landing. No test is left out of both, because the CI set is taken from
the same lists.

Both targets run the top-level tests and the unit benches in two makes
that share the job slots, so the top-level bench is built at once and
its runs start as soon as it is built, while the unit benches build and
run beside them. Each bench is built once, and every test of a bench
runs from that build. The top-level runs start longest first, in the
order of ``dv/top/run_times.txt``, which ``make run-times`` writes from
the last ``make test``. A run that the file does not list is taken as
long and starts first. Every result line records the run time in
seconds. A run times out after 30 minutes, and a run of the long list
after four hours.

Every bench compiles its generated files one by one, not in groups,
through a compiler cache (``build/ccache``). The compile takes its job
slots from the calling make, so a bench built by a make without ``-j``
compiles one file at a time. The planted-fault copies are built with
the flags of ``make test`` and share that cache, so a planted fault
compiles only the generated files it changes. Rows of top-level tests
would run first and one at a time, but no row names one. A unit bench runs for seconds but takes minutes to
compile, most of it for its test program, so its model code is
compiled at ``-O0`` (``UNIT_OPT_FAST``). The ``health`` bench then
takes 120 s of processor time to build and 2.9 s to run, against 291 s
and 0.5 s at the simulator's default ``-Os`` (the build command of
``make test`` with an empty cache, and the run of ``make test-one
T=health``). With the bench's other objects cached, the planted fault
M010 in ``ery_health.sv`` built and ran in 33 s (``dv/mutants/run.sh``
on that row alone). The three rows of ``chan_rx`` built and ran in 17 s
of processor time together, with 64 of the 69 compiles taken from the
cache (``dv/mutants/run.sh chan_rx`` after ``make run/unit/chan_rx``).

The top-level bench is compiled at ``-O1`` (``TOP_OPT_FAST``). With an
empty cache and one job, its build took 1,193 s of processor time (564 s
user and 629 s system) against 1,678 s (1,020 s user and 658 s system)
at the simulator's default ``-Os``, and ``smoke`` (seed 1) then ran in
44.8 s against 47.5 s of processor time, as the simulator reports it
(``make build/sim/top/verilator/built JOBS=1 TOP_JOBS=1`` with
``TOP_OPT_FAST`` set, then the run command of ``make test``, each pinned
to a core of its own). The largest compile of that build is one
generated file of over 100,000 lines, which holds the clock process of
the reference model with every function it calls inlined into it. The
simulator cannot keep these functions out of line (see the profile
below), so the file stays one function.

A profile of ``smoke`` (seed 1) on the top-level bench as ``make test``
builds it (89 s, sampled with perf) puts about 51% of the time in the
logic of the design and about 4% in the testbench's models,
bus-functional models and test program. A quarter (25%)
goes to the assertion control query that the simulator's runtime
library makes before each concurrent assertion and cover property,
which at ``-Os`` stays a loop behind a call. A further 12% goes to the
bit-count and wide-zero helpers, which ``-Os`` leaves out of line, 7%
to the timing coroutines and 6% to the scheduler. The runtime library
is therefore compiled at ``-O3`` for every bench, which cut the same
run to 76 s with the bench's other objects unchanged. The logic of
``ery_xcheck`` is evaluated twice each clock, in the active and in the
NBA region, about 11% of the run.

On the tree of the pairing package a flat profile of ``smoke`` (seed 1,
30 s sampled with perf) puts 14.6% of the time in the wide-zero helper,
9.8% in the assertion control query and 5.6% in the bit count. A profile
with call graphs of ``cmp_faults`` (seed 0) shows where the wide zeros
come from: the simulator clears the locals of every testbench function
that it inlines into a clock process each time that process runs, which
is every clock for the reference model (5.2% of the run) and for each of
the four channel models (about 2% each). Keeping them out of line, with the
simulator's ``-fno-inline-funcs`` for every function or its
``no_inline_task`` comment on the model's ``evaluate`` task, was tried
and refused as impure, because these functions reach state outside
their own scope, so the testbench would have to be restructured to win
this time.

A profile of ``campaign`` (seed 5) on the top-level bench of the tree
at ``b44a947``, built by ``make test`` and run by its run command under
``perf record``, took 111,086 samples over 222 s of processor time. The split is below, and
``smoke`` (seed 1, 46.4 s) gives the same within a point.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Part of the run
     - Share
   * - logic of the design, active and NBA regions
     - 54.0%
   * - assertion control query of the runtime library
     - 14.4%
   * - concurrent assertions and cover properties, with their sampling
     - 13.2%
   * - testbench processes (models, bus-functional models, test program)
     - 7.1%
   * - timing coroutines and their trigger queues
     - 5.9%
   * - rest of the scheduler
     - 5.4%

The query is one call per assertion or cover property and clock, about
750 call sites in all, and it stays out of line because the runtime
library is a separate object. Only link-time optimization of the
generated code with the runtime library would inline it. The clock
process that holds the reference model, the records model and the peer
model takes 5.9% of the run, and 30% of its samples fall on the
clearing of the wide locals of the functions inlined into it. The
largest are the four 1,024-bit demand images of ``clean_vote`` in the
reference model, the frames and images of ``offer_changes`` and
``zero_frame`` in the records model and the telegram samples of
``vote_pass`` in the peer model. Moved to module scope, they would no
longer be cleared on every clock. The bus-functional models of the
channels, the output module and the peer take 2.0%
together and random numbers 0.3%. Start-up is most of every run:
``smoke`` simulates 21 cycles of 1 ms, and the first 17 are start-up.

Icarus Verilog
~~~~~~~~~~~~~~

``make test-icarus`` builds every unit bench and the top-level testbench
with Icarus Verilog 13 (``iverilog -g2012``) and runs each unit bench on
seed 1 and the top-level tests ``resync_full`` and ``smoke`` (seed 1) and
``trip_software`` and ``two_faults`` (seed 0). It is not part of CI. The
top-level testbench is built with a default time unit of 1 ps, the one
Verilator uses, because its clock and TCK delays are given in ns. A
safety cycle of 64,000 clocks takes 70 to 85 s under Icarus on one core
of the shared machine, and every top-level test begins with 17 cycles of
start-up, so a whole top-level run takes from 25 minutes to about an
hour. ``make test-icarus`` therefore cuts each top-level run after five
cycles by ``+cycle_cap`` (``ICARUS_CYCLE_CAP``), and a cut run fails.
With ``ICARUS_CYCLE_CAP=0`` the top-level runs go to their end, each with
a time-out of ``ICARUS_TOP_TIMEOUT`` (four hours).
``make test-icarus-top`` runs only the four top-level tests, each to its
end, into ``build/results/icarus-top``. Run it with ``-j`` to take one
test per core.

A sampling profile of vvp over 20 s of ``smoke`` found about 40% of the
time in the simulator's own C++ type checks (``dynamic_cast`` and the
string compares behind it) and the rest spread over its vector
instructions. The testbench's per-clock processes are small beside the
design. No vvp option or ``iverilog`` flag changes this, and no cheap
speed-up was found, so the top-level tests run at their full length.

Icarus 13 cannot parse concurrent assertions or cover properties, so
``rtl/ery_assert.svh`` leaves ``ERY_ASSERT``, ``ERY_ASSERT_KNOWN``,
``ERY_COVER`` and ``ERY_ASSERT_INIT`` empty under Icarus. None of the
assertions of the RTL and the unit benches and none of the test plan's
cover points in ``dv/top/ery_tb_cover.sv`` run there. Only the
procedural checks of the benches and of the reference model do.
``trip_dup`` and ``trip_cfg_crc`` force variables that RTL ports drive,
which Icarus refuses, so under Icarus they fail with a message saying
so. Neither is in the Icarus set.

Icarus 13 takes a package name that a wildcard import makes visible for
an implicit one-bit net when the name appears in a port connection
expression. Verilator and slang find the package name. The output
control's vote start was connected as ``sweep_start && (sweep_pass ==
PASS_VOTE)``, so under Icarus ``u_out_ctrl.vote_start_i`` stayed low on
the clock that the cycle sequencer started the vote pass, while
``sweep_start`` and ``sweep_pass`` were right. That input is the first
signal of the vote-pass handshake where Icarus departs from Verilator,
under which the pass opens. The sweep and both voters then handed on all 32 words, but the
output control never opened the pass, never reported it done, and the
sequencer stayed busy from the first evaluation on. ``ery_top`` now
forms the vote start on a net of its own, and an Icarus build fails
when ``-Wimplicit`` reports an implicit net, so a recurrence stops the
build.

The same triage found that ``ery_top`` masked the valid of voter copy B
to the output control with ``!voter_busy``, as for copy A. Copy B gives
its valid complemented, so during a voter test the mask showed its
active level. The jobs run only in idle time, so no word was counted,
but the mask is now ``|| voter_busy``, and ``VoteBInPass_A`` in
``ery_out_ctrl`` requires a copy B word to fall inside the vote pass,
as ``VoteInPass_A`` does for copy A. With the assertion and the old mask,
``diag_selftest`` (seed 1) fails on it, and with the new mask it passes
(``make test-one T=diag_selftest``).

The benches are written around these limits of Icarus 13, each seen on
this tree: no unpacked structs, associative arrays, arrays of queues,
queues of structs, function outputs, subroutine ports of unpacked
arrays or named assignment patterns; no ``inside``; no ``'0`` assigned
to a packed array of enums; no variable index into a struct member or
into a packed array with a part select after it; no member read from an element of an array of packed structs, and
no enum method on an array element; no queue declared in an automatic
subroutine and a crash on a queue argument; no force of a variable that
a port drives. A part select of a struct member that is itself a struct
returns the whole member, a forked call in a loop sees the last loop
value, and ``$urandom`` writes its next state back into a seed variable
given as its argument. Every register starts unknown under Icarus, so a
bench whose RAM requests depend on registers gives reset a falling edge
before the first clock. A ``wait`` on an array word named by more than
one automatic task is described below.

The peer map fields of ``ery_pkg`` were first taken apart with a
variable index into a struct member, so after the peer link was merged
no bench built under Icarus. They are now built in plain vectors, and
every one of the 31 unit benches passed under Icarus on the tree before the pairing units were wired in
(``make run/unit/<bench> SIM=icarus``, seed 1). The four top-level tests
of ``make test-icarus-top`` last passed on the tree before the health
manager's exchange and the safety layer units and were not run again.

``resync`` ran under Icarus until its watchdog expired, because its first
test never returned from the wait for the 64th forwarded chunk. The
rejoiner link handshake, the donor credits and the side stream
verdicts, printed with ``+trace`` under both simulators, matched clock
for clock, where the bench's clock counts differ by at most one between
the two. In both the 64th chunk reached the rejoining channel near
clock 34,958 and the commit was decided near clock 70,987. Under Icarus
``forwarded[3]`` read 64 from then on, but
``wait (forwarded[3] == int'(SnapshotMaxChunks))`` in the test task
never returned, while the
same wait in a module-level ``initial`` block returned on that clock.
The RTL and the bench were right, and the fault is in Icarus 13. It
builds the event port of an array word named in a ``wait`` inside the
first automatic task that names the word (here ``test_buffer_ecc``), and
a wait on that word in any other automatic task does not wake. On a
small model with two automatic tasks waiting on one array word, not
kept in the repository, vvp ends with a segmentation fault. The bench
now makes its waits on the forwarded chunk and snapshot request counts
in static tasks (``wait_forwarded``, ``wait_snap_requests``), whose
ports are static, and it passes under both simulators.

``diag_port`` failed its check of known control outputs after power-up
while printing every output as known. The outputs were known, and the
fault is in Icarus 13, which returns 1 from ``$isunknown`` on any
concatenation, even of known bits, and the right answer on a net that
holds the same concatenation. The check now reads such a net, so it is as
strong as before under both simulators. The run then showed one IV
and one entropy word counted differently from the bench's model,
because the bench raised ``trng_health_ok_i`` on the rising clock edge
that the port samples. It now changes it on the falling edge. The
bench passes under Verilator and Icarus (``make test-one T=diag_port``
with ``SIM=icarus``).

The results below were taken on this tree with Icarus Verilog 13, with
the targets of ``make test-icarus``. The top-level tests were run with
``make -j2 test-icarus-top`` on two cores of the shared machine, one run
per core, each to its end, and the make took 1 h 16 min. The unit
benches were run one at a time on one core once ``resync_full`` had
ended (``make SIM=icarus TEST_TIMEOUT=3600 run/unit/<bench>``), and
``chan_rx`` on the other core after ``two_faults``. Other work ran on
the rest of the machine, so the wall times vary from run to run. Each
wall time is the one that the result line records, without the build. The top-level testbench built in 1 s. The
transfer clock count of ``resync_full`` differs from the Verilator run,
because ``$urandom`` draws other values in the two simulators.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Bench or test
     - Result
     - Wall time of the run
   * - ``resync_full`` (seed 1)
     - pass, run to its end
     - 3,217 s (53 min 37 s) for 39.9 ms of simulated time, with the
       64 KiB transfer in 34,454 clocks and the channel voting 17 cycles
       after the commit
   * - ``smoke`` (seed 1)
     - pass, run to its end
     - 1,538 s (25 min 38 s) for 20.9 ms
   * - ``trip_software`` (seed 0)
     - pass, run to its end
     - 1,505 s (25 min 5 s) for 20.9 ms
   * - ``two_faults`` (seed 0)
     - pass, run to its end
     - 1,524 s (25 min 24 s) for 21.9 ms
   * - ``agreed_store``
     - pass
     - 9 s
   * - ``analog_sel``
     - pass
     - 23 s
   * - ``cfg_crc``
     - pass
     - 13 s
   * - ``chan_rx``
     - pass
     - 208 s
   * - ``chan_tx``
     - pass
     - 10 s
   * - ``compare``
     - pass
     - 172 s
   * - ``cycle_seq``
     - pass
     - 220 s
   * - ``diag_port``
     - pass
     - 42 s
   * - ``diag_sched``
     - pass
     - 58 s
   * - ``health``
     - pass
     - 17 s
   * - ``image_store``
     - pass
     - 8 s
   * - ``lib_crc``
     - pass
     - 5 s
   * - ``lib_ecc``
     - pass
     - 11 s
   * - ``lib_fifo``
     - pass
     - 1 s
   * - ``lib_ram``
     - pass
     - 40 s
   * - ``lib_sync``
     - pass
     - 0 s
   * - ``loopback``
     - pass
     - 9 s
   * - ``march``
     - pass
     - 140 s
   * - ``out_ctrl``
     - pass
     - 31 s
   * - ``peer_link``
     - pass
     - 77 s
   * - ``proof_track``
     - pass
     - 82 s
   * - ``regfile``
     - pass
     - 17 s
   * - ``resync``
     - pass
     - 232 s
   * - ``safe_state``
     - pass
     - 3 s
   * - ``selftest``
     - pass
     - 10 s
   * - ``soe``
     - pass
     - 29 s
   * - ``sweep``
     - pass
     - 46 s
   * - ``trivium``
     - pass
     - 2 s
   * - ``voter``
     - pass
     - 107 s
   * - ``xcheck``
     - pass
     - 181 s

The 483 concurrent assertions (``ERY_ASSERT``, ``ERY_ASSERT_KNOWN`` and
``ERY_ASSERT_INIT``) and the 122 cover points (``ERY_COVER``) written in
``rtl/`` and ``dv/`` were not run under Icarus, because Icarus 13 cannot
parse them and ``rtl/ery_assert.svh`` leaves them out there. Every check
above is a procedural check of a bench or of the reference model.

Second simulator
~~~~~~~~~~~~~~~~

The top-level tests also build and run in the second simulator of
``tools/README.rst``, with its ``SIM`` value from there. It runs the
concurrent assertions, and a failed assertion fails the run.

The two simulators treat the assertion attempt that starts on the clock
edge where the synchronized reset ``rst_n`` is released differently. The
disable condition of an assertion reads the current value of ``rst_n``,
not its sampled value, and the reset is already released when the
attempt starts in that time step. The language therefore runs that
attempt, and the second simulator does. Verilator 5.052 disables it.
This was seen on a small model of the synchronizer and one receiver
register, run in both simulators and not kept in the repository.
A property whose next-clock consequent may still see a reset value is
therefore written with the sampled ``rst_n`` as its antecedent, so that
both simulators start the check on the same clock.

``a_rx_ready`` in ``ery_top`` was written as ``##1 (&ch_rx_tready_o)``.
The receivers raise ``tready`` on the first clock after the domain
leaves reset, as the interface specification requires under Resets, so
the attempt on the release edge sampled ``tready`` low at the next clock,
and the assertion failed once after every reset in the second
simulator. It is now ``rst_n |=> (&ch_rx_tready_o)``, which checks
``tready`` from the first sampled clock on which the specification
requires it high, as the old form did under Verilator. The runs below
were made with ``make test-one T=<test> SEED=<seed>`` and the second
simulator's ``SIM`` value, one at a time.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Run
     - Old form
     - New form
   * - ``smoke``, seed 1
     - ``a_rx_ready`` fails on the first clock after the release, every
       other check passes
     - passes
   * - ``reset_traffic``, seed 1
     - ``a_rx_ready`` fails after each of its two resets
     - passes
   * - ``trip_software``, seed 0
     - ``a_rx_ready`` fails once
     - passes

The new form was also run on two copies of the tree with a fault planted
in ``ery_chan_rx.sv``, with ``smoke`` (seed 1) in the second simulator.
With ``tready`` raised one clock late, ``a_rx_ready`` fails on the first
clock where the specification requires ``tready`` high, and no other
check of the run fails. With ``tready`` low for one clock about 1,000
clocks after the release, it fails on that clock, together with the
receivers' own ``ReadyHeld_A``. Under Verilator the new form passes
``smoke`` (seed 1, ``make test-one T=smoke SEED=1``). The planted copies
were not run under Verilator.

The second simulator rounded the testbench's half period of 7.8125 ns to
8 ns, because the top-level testbench sets no time unit, so its runs
above clocked at 16 ns. Its build now gives the top-level testbench a
picosecond time unit, as the Icarus build does, and ``smoke`` (seed 1)
passes there with it.

Each top-level run there also warns once that no item of a ``unique
case`` matches, in ``ery_out_ctrl`` (frame generator state) and
``ery_regfile_cfg`` (table state). Both warnings come at time 0, before
the test starts and before reset, while the state registers are still
unknown, and they do not fail the run.

Results
~~~~~~~

The tree at ``7044211`` passed all six steps of ``.ci/run`` on a clean
clone with an empty home folder, pinned to two cores of an otherwise
idle machine (``taskset -c 0,1 ./.ci/run``), in 78 min 52 s with
148 min 51 s user and 8 min 22 s system processor time: 109 runs
passed and none failed, the CI set covered 7,463 of 7,552 lines
(98.8%) and 1,878 of 1,908 branches (98.4%) of ``rtl/``, the 14 proofs
and two netlist checks passed, and the planted faults gave 66 killed,
0 survived, 2 waived and 4 proved equivalent over the 72 rows.
The same command on all eight cores of the idle machine (``./.ci/run``,
same tree) passed all six steps in 21 min 2 s with 137 min 19 s user
and 8 min 54 s system processor time: test 963 s, formal 145 s,
planted faults 145 s, with the same runs, coverage and rows. The tree
at ``60b5ad8``, which differs in the build folder's clean-up, the
documents and one unit-bench task that now calls ``answer_on()``,
took 68 min 31 s with 136 min 36 s of processor time pinned to two
cores. The clean-up runs only after each build and adds no compile or
run; the ten minutes more came with 21 minutes more processor time in
the same steps, 18 of them in the test step, and were not traced
further.

Each bench drops its objects and precompiled headers once it is
linked, and each planted-fault copy keeps only its logs once its
verdict is in. The build folder held 2.2 GB at the end of both runs,
and the disk in use, sampled every 5 s during the eight-core run, rose
by at most 3.4 GiB; the tree before this clean-up left 20 GB (13 GB of
planted-fault copies, 6.3 GB of bench objects), which filled the disk
of a CI machine.

The tree of the health manager's exchange (commit ``a361c0c``) took
96 min 31 s the same way, pinned to two cores of an idle machine. The
way the steps run was then changed, with every test, seed, row, proof
and cover point of the CI set kept:

* the four planted faults whose test was a top-level test (M053, M055,
  M056 and M067) are caught by the ``health`` and ``selftest`` unit
  benches, which also kill them (see Planted faults), so no row builds
  the top-level bench any more,
* the planted faults build once per unit bench,
* the proofs run side by side, longest first, beside the simulator
  passes of their properties,
* the top-level bench is compiled at ``-O1`` in place of ``-Os`` (see
  Run time),
* ``dv/top/run_times.txt`` holds the processor time of every top-level
  run, so the longest start first, and the benches listed in
  ``dv/unit/regress_only.txt`` run in ``make regress`` only.

.. list-table:: Two-core runs on an idle machine
   :header-rows: 1
   :widths: 16 20 20 22 22

   * - Step
     - Command
     - ``a361c0c``
     - ``60b5ad8``
     - ``7044211``
   * - lint
     - ``make lint``
     - 3 s
     - 5 s
     - 5 s
   * - test
     - ``make test``
     - 4,092 s, 117 runs
     - 3,553 s, 109 runs, 6,821 s user and 282 s system
     - 4,093 s, 109 runs, 7,883 s user and 300 s system
   * - elab
     - ``make elab``
     - 1 s
     - 1 s
     - 1 s
   * - coverage
     - ``make coverage-ci``
     - 2 s
     - 1 s
     - 1 s
   * - formal
     - ``make formal``
     - 363 s
     - 148 s, 285 s user
     - 155 s, 298 s user
   * - planted faults
     - ``make mutants-ci``
     - 1,327 s; 62 killed, 2 waived, 3 proved equivalent
     - 401 s, 621 s user and 173 s system; 66 killed, 2 waived, 4
       proved equivalent over the 72 rows
     - 474 s, 741 s user and 195 s system; the same verdicts
   * - all
     - ``.ci/run``
     - 96 min 31 s
     - 68 min 31 s
     - 78 min 52 s

The 78 min 52 s are within the 80 minutes set for the CI run before
the pairing's runs join it, with little to spare. No paired run is in
the CI set yet (known issue ``pair_bench_build``).

``make regress`` without the paired runs (``PAIR_TESTS`` set empty,
since the paired bench with all its tests has not been built, known
issue ``pair_bench_build``) was run on this tree at ``f7d2f6c`` on
eight cores: 197 runs (34 unit benches and 163 top-level runs, every
seed of every list with the ten seeds of the long campaign), every one
passing, in 45 min 39 s, and again on the tree at ``7044211`` in
45 min 56 s. ``make coverage`` over either set of runs gives 7,466
of 7,552 lines (98.9%) and 1,879 of 1,908 branches (98.5%) of
``rtl/``, and every one of the 97 cover points of the test plan, the 28
of the peer link and the six of
``dv/coverage/regress_points.txt`` included. On the release 1.0 tree the
whole suite of 138 passing runs (29 unit benches and 109 top-level runs)
covered 6,004 of 6,081 lines (98.7%) and 1,433 of 1,456 branches
(98.4%), and hit every cover point but ``ResyncChunkCrc_C``, which no
test then reached. The files with the most lines missed in that run are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - File
     - Lines
     - Code missed
   * - ``ery_proof_track.sv``
     - 12
     - every arm of the summary word function (counted as never run)
   * - ``ery_diag_sched.sv``
     - 9
     - saturation of the pass, fail, overrun and not-run counters
   * - ``ery_health.sv``
     - 8
     - the reset value function, which runs only at elaboration
   * - ``ery_regfile_commit.sv``
     - 6
     - the reset CRC function, which runs only at elaboration
   * - ``ery_out_ctrl.sv``
     - 6
     - a pulse job whose vote pass starts as its frame ends, the
       ``default`` arm of its state machine, saturation of the frame
       count

The ten seeds of the long campaign passed on this tree at ``f7d2f6c``,
run as part of ``make regress`` on eight cores, and again with the same
totals on the tree at ``7044211``, where each seed took 711 to 750 s
of wall-clock time beside the other runs. Together they evaluated 2,502
safety cycles and injected 225 faults, with no isolation miss, no voted
output mismatch and no independent output mismatch in any seed, and no
restart. Every faulty channel left the vote at the decision of the cycle
of its fault, or within eight cycles for a persistent disagreement, and
every output of the non-trip cycles equalled the vote of the fault-free
demands. The campaign prints no count of aborts, so the six resyncs
started and not committed were either still running when their seed
ended or aborted, and in both cases the channel states followed the
reference model.

.. list-table:: Long campaign (``make regress``, tree at ``f7d2f6c``)
   :header-rows: 1
   :widths: 10 12 40 18 20

   * - Seed
     - Cycles
     - Faults (CRC, sequence, late, state hash, demand, input)
     - Resyncs started, committed
     - Processor time of the run
   * - 1
     - 250
     - 21 (3, 6, 0, 0, 5, 7)
     - 21, 21
     - 685 s
   * - 2
     - 250
     - 22 (2, 3, 5, 6, 2, 4)
     - 22, 22
     - 697 s
   * - 3
     - 250
     - 23 (4, 5, 4, 5, 2, 3)
     - 23, 23
     - 684 s
   * - 4
     - 250
     - 24 (8, 6, 4, 2, 3, 1)
     - 26, 23
     - 671 s
   * - 5
     - 250
     - 23 (4, 2, 0, 10, 3, 4)
     - 23, 23
     - 675 s
   * - 6
     - 250
     - 22 (3, 4, 1, 5, 5, 4)
     - 23, 22
     - 701 s
   * - 7
     - 250
     - 22 (6, 4, 4, 3, 4, 1)
     - 24, 22
     - 661 s
   * - 8
     - 250
     - 22 (5, 0, 7, 4, 3, 3)
     - 22, 22
     - 686 s
   * - 9
     - 250
     - 23 (5, 3, 4, 5, 3, 3)
     - 23, 23
     - 670 s
   * - 10
     - 252
     - 23 (3, 3, 4, 4, 3, 6)
     - 22, 22
     - 701 s
   * - all
     - 2,502
     - 225 (43, 36, 33, 44, 33, 36)
     - 229, 223
     - 661 to 701 s a seed

Five seeds at a time on a machine shared with the CI run took 33
minutes for the first five and 13 minutes for the second five.

The self-test patterns reach the stuck-at target of 90% in every copy
of both units (``make stuck-at``). Each exchange pair of a health job
holds for one clock between its two exchanges, so the bank keeps the
result of the row's decision on its hold path while the live registers
hold the saved state. The generator marks 20 of the 256 rows, chosen so
that every one of the 145 bank bits of copy A holds both values on the
held clock of some pair (``make selftest-table``, 25 s on three cores).
The table it writes is the one it wrote for pairs without the held
clock, because the bank holds the same values between the exchanges in
both. A whole-table health job takes 832 clocks, 60 more than a voter
job.

A fault counts only when both start states of
``dv/selftest/stuck_at.py`` detect it. The first is the reset state.
The health manager's second start state is reached from reset through
the live inputs and leaves channel 0 SUSPECT and voting alone in 1oo1
with the degraded timer at 996, channel 1 in RESYNC, channel 2 in
PROBATION and channel 3 ISOLATED. A one-row job before it leaves a
result with a nonzero dropped-record count in the bank, because live
decisions never drop a record. The voter's second start state follows
a live 2oo4 vote word.

.. list-table:: Self-test stuck-at coverage
   :header-rows: 1
   :widths: 24 12 22 20 22

   * - Copy
     - Faults
     - Detected from both start states
     - From the reset state
     - From the second start state
   * - health manager A (``make stuck-at-health-a``)
     - 19,596
     - 17,848 (91.08%)
     - 17,860 (91.14%)
     - 17,863 (91.16%)
   * - health manager B (``make stuck-at-health-b``)
     - 20,096
     - 18,336 (91.24%)
     - 18,345 (91.29%)
     - 18,353 (91.33%)
   * - voter A (``make stuck-at-voter-a``)
     - 4,882
     - 4,456 (91.27%)
     - 4,456 (91.27%)
     - 4,490 (91.97%)
   * - voter B (``make stuck-at-voter-b``)
     - 5,468
     - 5,040 (92.17%)
     - 5,040 (92.17%)
     - 5,074 (92.79%)

With two exchanges on consecutive clocks the health manager reached
88.96% of copy A (17,432 faults) and 89.52% of copy B (17,989), because
the bank's hold path then only carried saved states. Copy A now leaves
650 faults of logic, 593 of the reset, 306 at gates that read a live
input pin or the state port, 145 of the live input pins, 45 of a
tied-low net, 8 not compared and 1 of the test enable, and copy B 852,
593, 116, 145, 45, 8 and 1 of the same classes. No self-test can reach
the reset pins stuck at their inactive value, the test enable stuck at
1, the tied net, the lines without a path to a compared output, and the
live and configuration input pins, which are zero or static while a job
runs (a stuck live pin of one copy shows at the comparator in live
operation instead). The table detects 96.44% of the other faults of
copy A and 95.52% of those of copy B. Traced forward through logic to
the next registers and outputs from the lists that ``--undetected``
writes, no undetected logic fault of either copy reaches only bank
registers, and 227 of copy A and 373 of copy B reach only the sample
register. The voter leaves the stuck-at-0 of the 176 live input pins,
248 reset faults and 2 of the test enable, and copy B also 2 of logic.

From each start state the fault-free copies of each unit never differ
on any clock after reset (``make stuck-at-pair-voter
stuck-at-pair-health``), over 834 and 1,163 clocks for the health
manager and 774 and 775 for the voter.

The ``selftest`` and ``health`` unit benches pass at seed 1 under
Verilator (``make run/unit/selftest``, ``make run/unit/health``). The
``selftest`` bench checks the held clock of every pair on the test
port, and its whole-table health jobs take 832 clocks with 20 exchange
pairs. The ``health`` bench checks that both copies keep their live
registers and bank on the held clock and that the bank then holds the
test decision. This tree does not build under Icarus Verilog, because
the package's peer map function indexes a member of a packed struct,
which Icarus Verilog 13 refuses, and the change that builds those
fields in plain vectors is not in this tree. On a copy with that
function replaced, both benches pass at seed 1 there (``make SIM=icarus
run/unit/selftest``, ``make SIM=icarus run/unit/health``). The slower
method behind ``--settle`` of ``dv/selftest/stuck_at.py``, which
simulates one fault at a time with the rows side by side, leaves the
same 13,932 faults of copy A as the default method on a six-row job with
two exchange pairs of three clocks each from the reset state
(``--first 59 --count 6 --start reset``, 28 clocks, 321 s on three
cores).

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
   * - ``out_reset``
     - reset during a per-cycle output frame, during a trip frame and
       with the output link idle, at 50% ``tready``; after each reset
       the header is offered one clock after the ready outputs rise, and
       the first frame is the whole trip frame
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
     - the same over 250 cycles a seed, ten seeds
   * - ``readback_trip_basis``
     - the readback of a per-cycle frame released after the trip frame
       that follows it, then the trip frame's readback, and the same
       with one output of group 10 wrong: ``READBACK_ALARM`` and
       ``IRQ_STATUS`` bit 6 against the basis of each readback's trip flag
   * - ``readback_late_basis``
     - the readback of frame k, one output of group 5 wrong, begins
       64,600 clocks after frame k and ends while the module stalls frame
       k+1 for 2,500 clocks, then the readback of frame k+1 ends inside
       frame k+2 on a free link: ``READBACK_ALARM``, ``READBACK_FAULTS``,
       ``IRQ_STATUS`` bit 6 and the ``EV_READBACK`` records against the
       image of the answered frame
   * - ``readback_trip_overlap``
     - a trip by ``SW_TRIP`` 100 clocks into evaluation k, then one by
       the hash split of its decision: the tripped per-cycle frame of
       cycle k ends during the readback of the trip frame, and both
       readbacks are compared with the zero image without a fault
   * - ``ack_refuse_irq``
     - three confirms refused after reset with bit 7 of ``IRQ_STATUS``
       cleared between them, each setting it again
   * - ``diag_idle_win_open``
     - ``WIN_OPEN`` committed from 2,000 to 6,000 and back, and two
       commits that leave it alone: ``DIAG_STATUS`` idle clocks against
       the count from the boundary to the opening of the next window
   * - ``proof_sweep_pairs``
     - a full-cycle window with four pairs of configuration boundaries
       brought close by frames ending on the close clock: plan weight,
       covered weight, overdue set and proof-test record after every
       sweep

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
they arise. A finished transfer, and every other abort, is taken at the
first decision that samples the engine after it. The model cannot see
the decision clock, so it takes a result held before the compare pass
has read its 226 addresses, the earliest the decision can come, at the
decision of that evaluation and any later one at the next. The decision
that reports the pair hashes only moves a finished transfer to its
result.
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
windows and the tracker's plan and record. For ``soe_wrap`` it also keeps
every event offered to the ring since the last discard, the output
changes taken from the output frames included, and applies the freeze
rule to them: only a recorded ``EV_TRIP`` arms the freeze, and the ring
freezes after ``POSTTRIP_RECORDS`` further records. The window it
predicts, and the overwritten and lost counts, are compared with the
read-out. Output changes of one frame may be recorded in any group
order. The port model also checks that ``tdo_o`` and ``tdo_oe_o`` are
low while ``trst_ni`` is low and that ``trng_ready_o`` is low during a
system reset.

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
     - each abort reason with its code, counter and record, on the
       donor the engine picks once the rejoining channel is isolated.
       Seed 6 resets the hub in mid-transfer. The rejoining channel keeps
       its diverged state, so it waits in start-up probation while the
       others become ACTIVE, is isolated at the next decision and then
       rejoins
   * - ``resync_donor_group``
     - channel 0 finishes probation at the decision that puts channel 3
       in RESYNC, with channels 1 and 2 the majority group; the donor
       must be channel 1, and the resync commits
   * - ``resync_chunk_crc``
     - chunk 1 from the donor with a bad CRC, ending 64 clocks after the
       last cycle frame of the snapshot cycle, so after the verdicts and
       before the decision; abort with code 3 at that decision,
       ``RESYNC_STATUS``, the chunk CRC count in ``RESYNC_ABORTS0``, one
       ``EV_RESYNC`` record (rejoining channel, code 3, donor, one chunk
       forwarded, snapshot cycle), and the donor isolated at the next
       decision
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
   * - ``selftest_stop``
     - a configuration CRC job, then health self-test jobs in table
       order: three-row jobs with budgets from 1 clock to 2 above the
       smallest that runs all three, one-row jobs with budgets of 9 to 12
       and jobs over the whole table with the smallest budget that runs
       every row and one less. The budgets follow the exchange pairs of
       the rows, which the test reads from the table. They run in every cycle of start-up probation, of
       2oo3 with a SUSPECT channel whose persistence count rises and of
       1oo1 with the degraded timer counting. The status registers of the
       decision are read while the CRC job runs, one of them is read
       about 500 times while the health jobs run (a different one each
       cycle) and all are read again after them, and none may change.
       Passes, overruns, the latest overrun job and the overrun records
       follow the step rule of the specification, no job fails,
       ``IRQ_STATUS`` shows no trip, mode or channel-state change, and
       the next decision, its ``EV_CHAN_STATE``, ``EV_MODE`` and
       ``EV_CHAN_FAULT`` records and their times follow the model.
       When the table has exchange rows, a second three-row window that
       holds at least one pair row, two if the table has such a window,
       is swept the same way, and one-row jobs on a pair row take budgets
       of 9 to 12, so that jobs stop after a pair as well as after a
       plain step. With the table of 20 exchange rows and a held clock in
       every pair seeds 0 and 1 pass (``make run/top/selftest_stop:0``,
       ``make run/top/selftest_stop:1``). Before the held clock the table
       without exchange rows passed at seed 0 as well
   * - ``selftest_dr17``
     - as ``dr17_selftest_tick``, with a health job over the whole table
       and a budget of 1,541, enough for an exchange pair after every
       row. Seed 0 places the tick in the middle of the
       job and confirms the acknowledge after it, seed 1 places the tick
       on the last clocks of the job and confirms before it. The status
       registers of the decision other than the trip fields are read
       during the job and may not change. With the table of 20 exchange
       rows and a held clock in every pair the job takes 832 clocks, and
       seeds 0 and 1 pass (``make run/top/selftest_dr17:0``, ``make
       run/top/selftest_dr17:1``), as do ``dr17_selftest_tick`` (seeds 0
       and 1) and ``diag_selftest`` (seed 1)
   * - ``selftest_restore``
     - a health job over the whole table and three shorter jobs, the
       last with the voters, after every decision, with budgets that
       cover a pair after every row so that every job passes. The
       decisions run through start-up probation, 2oo4, 2oo3 with one
       channel isolated, a channel rejoining through resync and probation
       beside a SUSPECT channel, and 1oo1 with the degraded timer counting
       down to 1. Channel states and the degraded timer are read while
       the jobs run, every status register is checked against the model
       after them and at the next decision with its records, and any
       trip, overrun or failed job fails the test, which therefore catches
       a dropped second exchange of every pair (DR-31). With the table of
       20 exchange rows, of which the jobs of one boundary step through 25
       or more, seeds 0 and 1 pass (``make run/top/selftest_restore:0``,
       ``make run/top/selftest_restore:1``), also with the held clock in
       every pair. Before the held clock the table without exchange rows
       passed at both seeds as well
   * - ``perf_jobs``
     - output latency with a full 128-job table
   * - ``trip_dup``
     - one output of copy B of the health manager forced to differ for
       one clock in idle time (seed 0 the degraded timer, 1 a voting
       bit, 2 a persistence count, 3 a probation count): ``TC_DUP``
       latched and not present, enables low and a trip frame within 64
       clocks, one ``EV_TRIP`` record with that cause alone, interrupt
       bit 0, a confirm without arm refused, then the release
   * - ``trip_cfg_crc``
     - a configuration CRC job on the core bank every cycle, then one
       bit of ``DEGRADED_CYCLES`` stuck in the active bank until the
       trip: the job of the next boundary fails once, ``TC_CFG_CRC``
       latched, enables low by the end of that job's budget plus 64
       clocks, one ``EV_TRIP`` record with that cause alone, interrupt
       bits 0 and 10; with the bank whole again the jobs pass and the
       trip is released
   * - ``suspect_paths``
     - a SUSPECT channel resynced on request and back to ACTIVE, then a
       second SUSPECT channel taken to PROBATION by a restart while
       tripped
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
   * - ``port_power_up``
     - ``trst_ni`` high and TCK stopped from power-up, TCK started 3 to
       20 us after reset, IDCODE from Test-Logic-Reset, GETIV and
       enciphered accesses
   * - ``port_reset_session``
     - system reset with an enciphered write half shifted and frames in
       flight on all four links, the shift going on through the reset;
       the write is dropped, DIAG shows zeros before GETIV, then a new
       IV and enciphered accesses. An APB access and the end of the
       DIAG scan fall in the first clock and TCK cycle after the reset
   * - ``port_trst_sweep``
     - ``trst_ni`` asserted at 48 clock offsets from the last shift
       edge of an enciphered ``PULSE_MASK`` write. The register and
       ``PORT_COUNT`` must show the write whole or not at all, dropped
       when ``trst_ni`` falls before the update edge and made when it
       falls 3 or more clocks after it. The next capture must show the
       latest access made
   * - ``port_idcode_reset``
     - ten system reset pulses at points along an IR and an IDCODE scan;
       Capture-IR, IDCODE and BYPASS are intact, with an APB access in
       the first clock after each pulse (DR-21)
   * - ``port_tap_reset_run``
     - six TAP resets alone with the outputs enabled, in a DIAG scan, an
       IDCODE scan or Run-Test/Idle; the outputs stay enabled and follow
       the vote, IDCODE and an APB access in the first cycle after each
   * - ``port_flush_tap_reset``
     - the OTP key withdrawn for 8 clocks, which flushes the keystream,
       while ``trst_ni`` holds the TAP in reset and TCK runs with TMS
       high. ``trst_ni`` is released 0 to 30 clocks before the key is
       withdrawn, so the flush ends before, around and after the release
       of the TCK side. Each time DIAG shows zeros before GETIV, a new IV
       opens a session and an enciphered write lands, and the outputs
       stay enabled
   * - ``port_pause``
     - IR and DR scans through Pause-IR and Pause-DR, and BYPASS under an
       unassigned code. Enciphered writes and reads with one to three
       pauses in every DIAG scan, one of them 400 TCK cycles long, give
       the results of scans without pauses. Scans of 63 and 65 keyed
       shifts that leave a whole write in the register are dropped, and
       the next capture shows status 3
   * - ``soe_events``
     - event types, order, content and time windows; the trip latched by
       reset is not recorded
   * - ``soe_wrap``
     - the ring is neither armed nor frozen after reset, is filled to
       four records short of its end and wraps inside the burst of
       output changes of a trip from running; the frozen window, the
       overwritten and lost counts and ``SOE_STATUS`` against the
       records model
   * - ``soe_ring``
     - while tripped from reset, so that no output changes: 300 refused
       confirms during the clear of the ring after reset overflow the
       intake FIFO, and the records kept, in order, plus ``SOE_DROPPED``
       equal the events. Then 4,136 refusals overwrite the 40 oldest
       records, and a software trip arms the freeze, which the ring
       takes 64 records later, so 30 more events are lost. Each window,
       ``SOE_STATUS`` and the counts are checked against the records
       model
   * - ``soe_freeze_queued``
     - a software trip and 300 refused confirms during the clear of the
       ring after reset. The ring holds the second marker, the trip and
       the first 64 refusals in order, freezes with refusals still queued
       in the intake FIFO, and ``SOE_DROPPED`` counts the other 236
   * - ``proof_tracker``
     - tracker counts, last pass cycles, overdue flag, weighted coverage
       and the record's CRC-32C

Safety peer link
----------------

The peer model (``ery_tb_peer_bfm.sv``) stands in for the second logic
solver and the transport between the two. It sends one telegram per
peer cycle on the block's ``peer_rx`` port, built from its own sending
ID, sequence number, echo and two cross-trip words. Its cycle is set in
clocks, from a random phase, and is never a fraction of ``PERIOD``: the
seed chooses 6,421 clocks (ten times shorter than the local cycle of
64,000), 41,003 clocks or 639,963 clocks (ten times longer). The
``PEER_WDOG`` of a test is twice the local and the peer cycle together.
Each telegram passes through a transport queue that releases it at a
set or random delay, in order. The model takes the block's telegrams
at a ``tready`` rate set by the test and echoes the newest one whose
CRC holds under the ID it expects.

One fault is injected into the next telegram on request:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Fault
     - Telegram sent
   * - ``PF_CORRUPT``
     - one bit of words 0 to 4 inverted after the CRC
   * - ``PF_FOREIGN_ID``
     - CRC under the ID of another sender
   * - ``PF_REFLECT``
     - the block's own latest telegram turned back to it, ahead of the
       telegram of the cycle
   * - ``PF_REPEAT``
     - the telegram twice
   * - ``PF_DELETE``
     - no telegram, its sequence number used
   * - ``PF_INSERT``
     - six random words ahead of the telegram
   * - ``PF_REORDER``
     - the telegram held and sent after the next one
   * - ``PF_SHORT``, ``PF_LONG``
     - five beats, or seven with ``tlast`` on the seventh
   * - ``PF_TYPE``
     - a header type other than 0x31, under a good CRC

The test can also set a delay that holds every telegram just under the
watchdog limit, or a random delay up to a bound, freeze or offset the
echo, let the receiving side expect another ID (the block's telegrams
delivered to the wrong receiver), trip the peer, clear chosen bits of
one telegram only, and babble, that is send random beats with
``tlast`` on every first or second beat.

Each telegram of the block is checked for six beats, the CRC under the
block's ``PEER_TX_ID``, the type and the zero bits of the header, a
sequence number of 0 for the first telegram after an enable and one
more for each later one, and an echo equal to the reference model's
newest valid sequence number within two clocks of the boundary. The
check waits until the reference model has evaluated the telegram's
cycle, and then compares the tripped flag and the mode at the boundary,
the link state that the boundary clock leaves the link in, and
the cross-trip words with the vote of ``TX_GROUP0`` and ``TX_GROUP1``
before the peer AND, zero while tripped. A telegram built on a boundary
that changes ``TX_GROUP0`` or ``TX_GROUP1`` must carry the vote of the
old groups, those of the pass that ended there. The words
are left unchecked
when a cause latched or the trip was released within 80 clocks of the
boundary, or when the trip state changed between the evaluation start
and the boundary, since the model holds the image of the evaluation
start only.

The reference model of the link (``ery_tb_peer_model.sv``) watches both
peer ports and runs the receive checks, the watchdog, the link states,
the counters and the expected ``EV_PEER`` records clock by clock, one
clock behind the ports. The clock of a configuration boundary is the
clock before the block's telegram is first offered, and a telegram
takes its number and the mark on that offer. A boundary that offers no
telegram (the link stays disabled or is disabled there) is placed at
the evaluation start plus the offset measured at the boundary before,
and the counters are no longer compared after such a boundary disabled
a running link. A core commit takes effect at the first boundary after
its request, and the model reports an error for a request within 1,088
clocks before a boundary. It latches ``TC_PEER`` in the reference model
whenever the cause becomes present, adds it to the present causes that
refuse an acknowledge, and sets the expected interrupt.

A boundary that falls while a telegram of the block is still on the
stream offers nothing, so the model places it in the same way. The
telegram built there waits, and one built at a later such boundary
replaces it and adds one to the expected ``PEER_TX_REPLACED``. When the
telegram in flight ends, the waiting one must be offered on the next
clock, and it is checked against the clock it was built on, not the
clock before its first beat. Only the transmit side follows such a
boundary, so the model reports an error for an automatic restart due
there.

The vote pass start is not visible at the ports. The model takes it to
lie after the evaluation start and before the boundary (or within
1,024 clocks of the evaluation start where no boundary shows), and
forms the held words when the reference model evaluates the cycle.
A telegram that ends at least two clocks before the window is in the
sample and one that ends later than two clocks before its end is not.
For one that ends inside it, the model keeps both outcomes, up to four
guesses of the held words at a time, and leaves open the output bits in
which the outcomes differ. It does the same for a link state that
changes inside the window. The applied words are ANDed into the image
of the cycle in the output frame check, and the bits left open are not
compared. The fault-free vote check takes a bit de-energized by an
applied word as an exception. With more than four guesses open, or a
window not yet seen whole, the mapped groups of that pass and the next
are left open. Each pass taken with the link OK checks that the newest
sampled telegram was built less than 2 x ``PEER_WDOG`` microseconds
before the window.

The window registers are compared after a quiet spell of 400 clocks
on both ports and away from the watchdog expiry, between the reference
model's evaluation and the next tick. ``PEER_WDOG_COUNT`` is compared
within 2 microseconds, ``PEER_HELD`` only with one guess open,
``PEER_MARK`` only while a telegram is marked, and the consecutive count
of ``PEER_STATUS`` only in STARTUP and OK.

Where the specification leaves an order open, the model takes these
readings:

* on one clock it takes a restart command first, then the boundary
  (commit and automatic restart), then a watchdog expiry, then the
  outcome of a telegram, so an automatic restart is not taken on the
  boundary clock on which a telegram fails the link;
* a change of ID with the link already in STARTUP restarts STARTUP
  without a record, since the state does not change;
* an invalid telegram decided on the clock of an expiry that fails the
  link is counted after the expiry's record.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``peer_corrupt``
     - two corrupted telegrams on a link that is up, each failing the
       link for the CRC, the mapped group de-energized while FAILED,
       restart command, OK again
   * - ``peer_misroute``
     - a telegram of another sender and the block's own telegram turned
       back fail the CRC; then the peer expects another ID, finds the
       block's telegrams failing and echoes nothing new, and the
       watchdog expires
   * - ``peer_repeat``, ``peer_delete``, ``peer_reorder``
     - a repeated, a deleted and a swapped telegram fail the sequence
       check
   * - ``peer_insert``
     - an inserted random telegram fails the CRC
   * - ``peer_length``
     - a short and a long telegram, each counted once
   * - ``peer_delay_queue``
     - every telegram held just under the watchdog limit: no CRC or
       sequence failure, the watchdog expires (DR-26); then a random
       delay up to half the limit with automatic restart, while every
       sample taken OK is checked against the age bound
   * - ``peer_babble``
     - ``tlast`` every beat or two for four cycles with trip on loss and
       automatic restart, across the trip. Every ``EV_PEER`` record in
       the ring equals one state change of the model, in order and
       time, the peer cause is recorded once, and no event is lost
       (DR-27)
   * - ``peer_mutual``
     - each side maps the other's group onto its own: a block trip
       and acknowledge, then a peer trip and acknowledge, and both
       groups energize again (DR-23)
   * - ``peer_short_demand``
     - one telegram with one bit clear, at a peer cycle ten times
       shorter than the local cycle, de-energizes the output for exactly
       one vote pass, and ``PEER_APPLIED0`` shows it (DR-24)
   * - ``peer_silent``
     - the peer silent from reset with trip on loss: the acknowledge is
       refused in STARTUP and FAILED and taken once the link is OK
       (DR-25)
   * - ``peer_cut``
     - the peer stops in service with trip on loss: FAILED, trip, the
       acknowledge refused in FAILED and STARTUP, taken after recovery
       (DR-25)
   * - ``peer_seq_wrap``
     - the peer's sequence numbers cross 2^32 with the link OK; echoes
       behind the mark and 2^31 ahead of it never restart the watchdog.
       The block's own numbers cannot cross 2^32 in a test, and their
       wrap is proved instead (``peer_seq`` in Formal)
   * - ``peer_commit``
     - a remap while telegrams flow keeps the link OK and moves the
       applied word, a disable stops the telegrams, an enable starts
       the block's numbers at 0 again
   * - ``peer_reset``
     - a block reset in the middle of a peer telegram: the ports at
       their reset values, the link DISABLED and the window at 0, then
       enabled and OK again
   * - ``peer_replace``
     - the peer holds ``tready`` low from before one boundary until after
       the second one behind it, with ``PEER_WDOG`` three times the usual
       because the stalled telegram is the marked one. The telegram of
       the first boundary stalls, the second waits and the third replaces
       it: ``PEER_TX_REPLACED`` as the model expects, the telegram sent
       after the stall numbered one above the stalled one and carrying the
       echo of the replacing boundary, which differs from that of the
       replaced one. Then the changes of state no other test makes: a new
       ``PEER_TX_ID`` from OK, a wrong type, a disable from FAILED, and a
       new ID and a disable in STARTUP, held there by a count of 255
   * - ``peer_perf``
     - output latency with the channel links at full rate and the peer
       sending telegrams back to back, both map entries enabled

Two tests of ``tests_peer.list`` enable pairing on the single hub.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``pair_alone``
     - pairing enabled with no partner: STANDBY with epoch 0, outputs
       energized while the hub votes alone, takeover at the first tick
       after the pair watchdog, PRIMARY with epoch 1, one takeover while
       not ready, ``TC_PAIR`` latched and the ``EV_PAIR`` records of the
       enable, the takeover, its pair trip and the settled claim
   * - ``pair_alone_ack``
     - the same claim, then the acknowledge, outputs energized again, a
       ``PAIR_CMD`` handover refused for the missing standby
       (``PAIR_STATUS`` bit 11, ``PAIR_HANDOVERS``, ``EV_PAIR`` kind 3),
       the hub still PRIMARY. Output frame start and trip time are
       measured as PRIMARY, with the channel links at full rate and 50%
       ``tready`` on the SYNC links and the output link

Both pass at seed 1. The hub stands by from the boundary of cycle 20,
votes cycles 21 to 23 alone with their output frames 1,026 clocks after
the evaluation start (``PAIR_DECIDE_LIMIT`` at its reset value of
1,024), and claims epoch 1 at the tick of cycle 24. Its claim settles
on the readback of the frame of cycle 24. As PRIMARY the output frame
starts at most 442 clocks after the last frame over the 10 cycles from
the claim, and a software trip drops the enables one clock after the
write takes effect. A copy of the model that claims an epoch two too
high and never marks a settling claim STANDBY fails ``pair_alone_ack``
on the epoch of the SYNC frames, of the trip frame and of the per-cycle
frames, on the role of the settling frame and on ``PAIR_EPOCH``.

Results of the peer link tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every run of ``tests_peer.list`` was made on the tree that checks the
old groups on a map change and adds ``peer_replace`` and the peer link
cover points (``make run/top/<test>:<seed>``, three runs at a time on
the shared machine at a load average between 20 and 28, with the bench
built as ``make test`` builds it). All 26 runs pass, with the times
below. One cover point that no run reached was then dropped, and on
that tree all 26 runs were made again and pass, in 63 s to 366 s at a
lower load (the 18 first seeds, the CI set, in 63 s to 183 s). Seed 1
has a peer
cycle of 6,421 clocks, seed 2 of 41,003 and seed 3 of 639,963, against
the local cycle of 64,000.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Test
     - Seeds
     - Run time and figures
   * - ``peer_corrupt``
     - 1, 2, 3
     - 155 s, 176 s, 683 s
   * - ``peer_misroute``, ``peer_repeat``, ``peer_delete``,
       ``peer_insert``, ``peer_length``, ``peer_seq_wrap``
     - 1
     - 164 s, 111 s, 138 s, 147 s, 161 s, 191 s
   * - ``peer_reorder``
     - 1, 2
     - 144 s, 143 s
   * - ``peer_delay_queue``
     - 1, 2, 3
     - 153 s, 195 s, 850 s
   * - ``peer_babble``
     - 1
     - 156 s, 13 ``EV_PEER`` records for 13 state changes, 11 of them
       while babbling across the trip
   * - ``peer_mutual``
     - 1, 2
     - 152 s, 172 s
   * - ``peer_short_demand``
     - 1
     - 134 s
   * - ``peer_silent``, ``peer_cut``
     - 1
     - 139 s, 165 s
   * - ``peer_commit``
     - 1, 2
     - 202 s, 204 s
   * - ``peer_reset``
     - 1
     - 154 s
   * - ``peer_replace``
     - 1, 2
     - 221 s, 184 s, one telegram replaced in a stall of 192,816
       clocks at each seed, the telegram after the stall numbered one
       above the stalled one (3 after 2, 5 after 4) and echoing 42
       where the replaced one held 32 (seed 2: 9 and 8)
   * - ``peer_perf``
     - 1
     - 154 s, ``output_latency_peer`` 442 clocks at worst (target
       1,024)

Every run prints how many of the block's telegrams were checked and
how many cross-trip words came from a boundary that changed the map.
Over the 26 runs 58 such words were checked, each against the old
group and each on a map change that moved the group, and the block sent
the old group every time. Most tests enable the link with a change of
``TX_GROUP0`` and ``TX_GROUP1`` from the reset map, ``peer_commit``
remaps a running link and ``peer_reset`` enables it twice. In
``peer_babble``, ``peer_cut`` and ``peer_silent`` the words of the
enabling boundary are left unchecked because the trip state changed
near it. In ``peer_delay_queue`` the
oldest telegram in a sampled held word was at most 85,910, 188,656 and
1,350,481 clocks old at seeds 1, 2 and 3, against bounds of 281,600,
419,968 and 2,815,744 clocks.

The first runs of these tests, on a tree that took the transmitted
word from ``vote_out_t.energize``, found the cross-trip word sent after
the peer AND (0xBFDF_BFB5 for the vote 0xBFDF_BFBD when the peer
cleared bit 3, and 0 while the link was not OK), the fault of DR-23.
The unit now takes ``local_energize``, and ``peer_mutual`` and every
test that checks the cross-trip words pass on it.

Of the 28 peer link cover points of the test plan, every one is hit by
the 18 first-seed runs made again on the final tree, read from their
coverage files with ``dv/coverage/report.py``, the script of ``make
coverage-ci``, so none is left to the regression. ``peer_replace`` alone reaches the replaced telegram, the
wrong type, OK to STARTUP, an entry to STARTUP from STARTUP, and
STARTUP and FAILED to DISABLED. ``peer_perf`` alone reaches a telegram
taken on the clock after a vote start, and ``peer_short_demand`` and
``peer_mutual`` the zero caught in the held word. A watchdog expiry
while FAILED is not reached by any top-level test and is left to the
``peer_link`` unit test. In these runs ``ery_peer_link`` has 223 of 227 lines and 73 of 76
branches covered, and ``ery_peer_tx`` all of its 46 lines and 16
branches.

Safety peer link bench
~~~~~~~~~~~~~~~~~~~~~~

The peer link has a unit bench of its own, ``dv/unit/peer_link``, run by
``make run/unit/peer_link`` and in the unit set of ``make test``.

The bench holds a clock-by-clock reference model of the link written
from the specification, with a CRC-32P4 computed bit by bit over bytes
from the polynomial, checked first against the check values of the
specification. A local cycle of 120 clocks drives the vote pass, the
pre-peer words of every group and the configuration boundary, and a
microsecond tick comes every 16 clocks. A peer model sends telegrams on
its own period through a transport queue with an optional delay and
gaps between beats. It injects short, long, corrupted, wrong-ID,
wrong-type, repeated, skipped, reordered and inserted telegrams and a
babbling stream, and checks every telegram the unit sends (length, CRC
under ``PEER_TX_ID``, type, consecutive sequence numbers). On every
clock the bench compares with the model ``tready``, every beat offered
on ``peer_tx``, ``trip_o``, ``EV_PEER`` and its data,
``state_change_o``, the peer trip word of the vote word's group and the
answer to every window access, among them a background reader of
random registers and unmapped indices.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks beyond the model
   * - CRC
     - ``123456789`` under 0xFFFF_FFFF and the two telegram check values
   * - reset values
     - every register after reset, nothing sent while disabled
   * - valid stream
     - enable to STARTUP with ``trip_o``, OK after the valid telegrams
       and an echo, a peer sequence that wraps at 2^32
   * - invalid reasons
     - each of the nine faults from OK gives FAILED, its reason in
       ``PEER_STATUS`` and one ``EV_PEER`` with that reason
   * - restart command
     - refused in OK (bit 6), refused without the safety gate, no
       command without byte 0, taken in FAILED, window errors
   * - automatic restart
     - a babbling link for eight cycles gives at most one entry to
       STARTUP per boundary and one ``EV_PEER`` per state change
   * - watchdog
     - restarts on echoes keep the count below ``PEER_WDOG``, a delaying
       queue expires it (reason 6), expiries go on in FAILED
   * - held words
     - a peer demand in one telegram of a peer period of 9 clocks reaches
       the next vote pass and is gone in the one after
   * - vote start edge
     - a telegram whose last beat is on the vote start clock is in the
       sample of the next pass only
   * - actions
     - applied words in OK, with de-energize and ignore in FAILED, and of
       a disabled entry
   * - backpressure
     - ``tready`` low for five cycles starts one telegram, queues one and
       replaces three, then a stream ready 30% of the time
   * - tripped
     - cross-trip words equal the pre-peer words of ``TX_GROUP0`` and
       ``1``, 0 and the tripped flag while tripped
   * - configuration changes
     - an RX ID change, a disable and a TX ID change with telegrams in
       flight both ways, nothing counted while disabled, the sequence
       from 0 after the enable
   * - reset in flight
     - reset with a telegram half sent and one half received
   * - random
     - 1,500 cycles of random peer periods (12 to 1,212 clocks), faults,
       delays, gaps, backpressure, trips, map, group and ID commits,
       restart commands and resets

On the tree with ``peer_replace`` and the numbering proof, ``make
run/unit/peer_link`` passes at seed 1 with 1,181,143 checks over 197,188
clocks. It passed before at seeds 1 to 5, at seed 1 with
1,201,767 checks over 201,412 clocks in about 1 s, and under Icarus
Verilog (``SIM=icarus``, seed 1) with 1,212,864 checks in 77 s. The
unit is not yet instanced in ``ery_top``, so ``make lint`` does not
reach it. Linted on its own (``make lint TOP=ery_peer_link
TOP_FILES=rtl/lint/peer_link.f``) it is clean.

Safety layer bench
~~~~~~~~~~~~~~~~~~

The three units of the safety layer have a bench of their own,
``dv/unit/safety``, run by ``make run/unit/safety``. It instances them
with the four telegram types of the pair link (``PairTypeCodes``,
``PairTypeWords``), whose first type, the length that a code of no type
takes, is the longest and two of which share a length. The bench keeps
the transmitter's two body slots as a user does and writes random words
into every slot that no telegram holds, so that a read of a free slot
shows on the stream. The link state unit is driven by the bench. The
single type of the peer link is covered by the peer link bench.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - framing by type
     - telegrams that the bench drives with random gaps: each type whole,
       one word short, one to three words long and with one bit flipped
       outside the code, a code of no type at the length of the first
       type, longer, and at the lengths of the others, each code at the
       length of each other type (whole where the lengths are equal),
       and a single beat, each with its verdict, type and words
   * - transmitter
     - 600 builds of random types in bursts, with backpressure and
       mirror loads of the next sequence number, then for every type a
       third build at every offset from the start of a first one while
       a second waits. Every beat is compared with a model of the
       sending rule and a CRC-32P4 computed bit by bit, so each body
       sent must equal the one written at its build. On every clock the
       build slot, the next sequence number and the number of a
       starting telegram are compared with the model, and the bench
       requires builds while idle, while sending and on the last beat
       with a telegram waiting, a replacement and a load on the clock a
       telegram starts.
   * - link state
     - 200,000 clocks of a remote side that echoes the numbers sent,
       with lost, repeated and spoilt telegrams, gaps that let the
       watchdog expire, restarts, ID changes, disables, and mirror loads
       of every state, some on the clock of a verdict, a start or a
       tick. Every output of the unit, the acting flag included, is
       compared on every clock with a model of the link state rules,
       and the bench requires acting telegrams on the way to OK and in
       OK, valid telegrams that do not act, a completion of STARTUP lost
       to an expiry, a relearn in OK after a load and a dropped load.

The bench passes at seeds 1 to 5 under Verilator, with about 4.3
million checks over 215,000 clocks in 3 s each, and at seed 1 under
Icarus Verilog in 30 s. It keeps its telegrams in packed structs and its
queues as plain vectors, because Icarus 13 supports neither unpacked
structs nor queues of structs.

Pairing control bench
~~~~~~~~~~~~~~~~~~~~~

``ery_pair_ctrl`` has a bench of its own, ``dv/unit/pair_ctrl``, run by
``make run/unit/pair_ctrl``, which runs every test; ``+test=<name>``
runs one. The bench plays the other hub of the pair on the pair link,
with its own cycle, role, epoch, sequence numbers and CRC-32P4 under
its connection ID, and with transport faults (short, long, CRC, wrong
ID, type, repeated, lost, swapped and delayed telegrams). It checks
every telegram of the unit for its length, CRC, sequence number and
echo. Around the unit it models the cycle sequencer, which follows the
tick correction, its carry and the cycle load and holds the vote pass
for ``vote_go_o``, the safe state with ``TC_PAIR_PRIMARY`` and
``TC_PAIR``, the three configuration banks, the readback and the
decision, analog and peer link inputs of each cycle.

The expected values come from a model of the unit written from the
interface specification, stepped on every clock and compared at the
level of events. Each telegram of the unit is compared word by word
with the model's telegram of the same type that started within six
clocks of it, under the unit's sequence number. Pulses and values
(vote pass start, health, analog and peer link loads, the primary's
vote words, tick correction, cycle load, ``TC_PAIR``, leaving PRIMARY,
the resync isolate, swaps and rejects, ``EV_PAIR`` records) are paired
within three clocks. The role, epoch, output role, standby level,
``TC_PAIR_PRIMARY`` and ``primary_valid_o`` are compared wherever the
model holds them for three clocks before and after. The pairing window
is read and compared at the end of every test, and invariants (a valid
role, an epoch that never falls while pairing is enabled, a PRIMARY at
an epoch of its own side, no two hubs PRIMARY at one epoch) are checked
on every clock. With ``+model_only`` the model stands in for the unit,
which runs the other hub, the environment and the tests against the
model alone.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus
   * - ``pairing_off``
     - telegrams, a commit and a readback fault with pairing disabled
   * - ``cold_start_a``, ``cold_start_b``
     - both hubs enabled at epoch 0; side A claims epoch 1 and trips,
       side B waits, takes the cycle number and locks
   * - ``takeover_ready``, ``takeover_not_ready``
     - loss of the primary with the unit ready, and not ready
   * - ``handover_accepted``, ``handover_refused``
     - a handover to the other hub, and requests refused for each reason
   * - ``handover_trip_tick``
     - a trip on each clock from three before to two after tick h
   * - ``release_lost``, ``ack_lost``
     - a release that nobody takes, refused or unanswered, and a lost
       acknowledgement
   * - ``standby_claim``
     - a handover to the unit, and a release after the window
   * - ``split``
     - both hubs claim with the pair link cut, then it returns
   * - ``decision_timing``
     - a decision telegram after L, one of the next cycle before the
       vote pass, and one whose first beat falls on the unit's tick
   * - ``tick_error``
     - tick errors that wrap both ways, the slew limit, lock and unlock
   * - ``commit``
     - swaps as PRIMARY before and at the vote pass start, as STANDBY on
       the primary's CRC, a reject, and a commit after the primary's
   * - ``commit_wait``
     - ``PAIR_COMMIT`` read on the clock after each boundary while a
       STANDBY bank waits, swaps on the primary's CRC and is rejected
   * - ``readback_trip``, ``primary_trip``, ``takeover_readback``
     - the readback check, a tripped primary, and a takeover whose
       settling frame reads back de-energized
   * - ``relearn_stale``, ``watchdog_phase``, ``return_of_primary``
     - cases of the pairing model: repeated copies of a lost hub's
       telegram, a lost trip telegram with distant ticks, and a hub
       that returns beside a running primary
   * - ``random_faults``
     - 40 cycles of tracking with 8 % transport faults and stalls on
       the unit's transmit stream, seed 1

The bench's first runs under Icarus Verilog found four differences
between the unit and the specification (cases DV-1 to DV-4: no
``TG_STATUS`` on the boundary that enables pairing, ``PAIR_STATUS`` bit 5
cleared at a role change, a late release refused with reason 4 instead
of 5, and ``TG_STATUS`` built one clock before its boundary). The RTL was
fixed for all four. The test ``first_decision`` sends the first decision
telegram after reset and checks the tick error taken from it.

The Verilator front end grew past 9 GB while it unrolled the bench's
64 x 64 event-matching loops. Those loops are marked not to be unrolled,
and the bench now builds in about a minute and runs in the CI set
(``make run/unit/pair_ctrl``, 24 tests, seed 1). The 24 tests also
pass with ``+model_only``. It also passes under Icarus Verilog (``make
run/unit/pair_ctrl SIM=icarus``, seed 1), which takes no packed array
parameter, so ``CorePairReset`` is kept as a flat vector.

The seam between the unit and the cycle sequencer has a bench of its
own, ``dv/unit/pair_seq``: two hubs, each an ``ery_pair_ctrl`` with an
``ery_cycle_seq``, on clocks 100 ppm apart and joined by their pair
links. The bench works out the correction c of each of the standby's
intervals from the first beat and word 4 of the decision telegrams it
takes, and from the remainder that a late tick carries. It checks that
the pulses of every interval add up to exactly c, that each tick comes
``PERIOD`` + c clocks after the one before (or on the second clock
after a later pulse), and that the standby's ticks follow the primary's
within ``PAIR_LOCK`` once locked. Two pairs of hubs run side by side in
one simulation.

.. list-table:: Runs of the ``pair_seq`` bench
   :header-rows: 1
   :widths: 12 14 14 14 46

   * - Run
     - ``PERIOD``
     - ``WIN_CLOSE``
     - ``PAIR_SLEW``
     - Scenario
   * - drift
     - 4,000
     - 1,300
     - 256
     - 40 cycles of tracking after lock
   * - slew
     - 112,000
     - 36,000
     - 36,000
     - the link holds back two decision telegrams: the first until 40
       clocks before the standby's tick is due, so that its correction
       of -36,000 is carried into the next interval, and the second
       until its tick error exceeds the slew, so that this interval is
       corrected by +36,000 with one pulse of 71,999

The bench passes (``make test-one T=pair_seq``, 2,701 checks, 128 s of
processor time, nearly all of it in the slew run). With the
``tick_adjust`` port of 17 bits that the unit had before, the slew run
failed with that interval corrected by 29,536 against 36,000, because
the pulse was limited to 65,535. On the tree where the unit held the
correction as a level, the drift run failed with an interval corrected
by -512 against a slew of 256.

``ery_pair_ctrl`` also has a smoke bench of its designer,
``dv/unit/pair_smoke``, with cold start, lock, readiness, handover,
takeover while ready, step-down, a trip of the primary, a commit swap and
reject, and a refused release followed by the claim again. It passes
under Verilator in the CI set and under Icarus Verilog, and the pairing
role properties are bound on it in the simulator (``make formal-sim``).


Formal
------

The proofs run with SymbiYosys on Yosys, which reads the RTL through its
built-in slang front end (``make formal``). Each unit gets a property
module in ``dv/formal`` that is bound to it and watches its ports, and
in the recorder and the register file a few signals inside (listed
below). The proof reads only immediate assertions and one-expression
clocked assertions, so every property is written twice in its module:
in that form under ``FORMAL``, and as a concurrent assertion for
simulation.
``make formal`` runs the unit benches in the simulator with the
property modules bound (``make formal-sim``, one make target per bench)
and the proofs through ``dv/formal/run.sh``, one SymbiYosys file per
proof, side by side. The script starts as many proofs at once as there
are cores (``FORMAL_JOBS``), longest first in the order of
``dv/formal/proof_order.txt``, which lists them by the processor time of
one run each, and prints the verdicts in the order of the files. A
proof that fails, times out (600 s each), ends without an answer or
holds no assertion fails the target.

Two netlist checks in ``dv/formal`` run with the proofs, one Yosys
script each. The synchronizers (``ery_sync_bit``,
``ery_sync_bit_free``) and reset synchronizers are kept as cells, and
a check fails when the first stage of a synchronizer is fed by a logic
cell rather than by a flop, a reset synchronizer's output or a pin,
because a glitch of that logic could be taken as a pulse.
``sync_inputs`` reads the whole of ``ery_top`` as elaborated (15
synchronizers), and ``sync_inputs_port`` synthesizes ``ery_diag_port``
to gates (14 synchronizers). The output of a reset synchronizer is
allowed, because its gate combines the last stage with that stage's own
asynchronous clear and so shows no pulse the flop could not. The
asynchronous clears of the reset synchronizers, which combine resets
for assertion, are not checked. A check that finds no synchronizer
fails.

Each proof starts from reset and leaves every other input free, except
for the assumptions listed below. Unbounded proofs use ``abc pdr`` or
k-induction. A bounded proof checks every trace up to its depth in
clocks, and a cover run on the same model shows that the depth reaches
the behaviour the property is about.

.. list-table:: Properties
   :header-rows: 1
   :widths: 20 30 50

   * - Unit
     - Assertion
     - Property
   * - ``ery_async_fifo``
     - ``InOrderOnce``
     - the word offered to the reader is the oldest word accepted and
       not yet read, compared with a copy kept by the property module
   * -
     - ``FillBound``
     - at most ``Depth`` words are held
   * -
     - ``EmptyInReset``
     - while either reset is asserted, ``rvalid_o`` and ``wready_o``
       are low, and no word accepted before it is read after it
   * - ``ery_resync``
     - ``CreditsFitBuffer``
     - ``FT_CREDIT`` frames sent since the ``FT_SNAP_REQ``, less the
       ``FT_STATE_FWD`` frames sent, is between 0 and 2
   * -
     - ``ForwardWhole``
     - every frame on a command port, forwarded chunks included, has
       exactly as many beats as the length in its header
   * -
     - ``EndsOnce``
     - on the rejoining link ``FT_START`` opens a resync, chunks come
       only while it is open, and one ``FT_COMMIT`` or ``FT_ABORT``
       closes it, also after a role change
   * -
     - ``StopsAtLeave``
     - after ``leave_primary_i`` no chunk, credit, ``FT_START`` or
       ``FT_SNAP_REQ`` has its first beat offered for the transfer that
       the leave ended. A frame offered up to the clock of the leave may
       finish, and a new ``FT_START`` or ``FT_SNAP_REQ`` needs a decision
       after the leave
   * - ``ery_health``
     - ``RiseInOrder``
     - at every decision a channel's state rises only from ISOLATED to
       RESYNC, RESYNC to PROBATION and PROBATION to ACTIVE, enters
       SUSPECT only from ACTIVE, and enters RESYNC also from SUSPECT. A
       restart of a tripped system may set PROBATION.
   * -
     - ``TwoFailuresKeep1oo2``
     - from 2oo4, a decision in which at most two channels have a
       failed frame, an attributed fault or disagreement, or an isolate
       or resync command ends in 1oo2 or higher
   * -
     - ``NoRecordAtOpen``
     - when a self-test starts, no record of a live decision is pending
       or presented
   * -
     - ``SavedThroughPair``, ``RestoredExactly``
     - on the held clock and the second exchange of a pair, and on the
       clock after the test enable falls, the live result and record
       registers hold their values at the opening exchange, under an
       environment that follows the exchange rules of the self-test unit
   * - ``ery_safe_state``
     - ``DisableWithin64``
     - after a cause, ``out_enable_o`` is low and ``out_enable_n_o``
       high within 64 clocks
   * -
     - ``TripHeldUntilAck``
     - ``tripped_o`` falls only on the clock after an ``ACK_CONFIRM``
       step that followed an ``ACK_ARM`` step, with no cause present
       and the trip frame accepted
   * - ``ery_dup_cmp``
     - ``TripOnDifference``, ``NoTripWithoutDifference``
     - ``mismatch_o`` is high exactly on the clock after any output of
       copy A differs from the complement of copy B (the vote data while
       either copy flags it valid)
   * - ``ery_regfile_commit``
     - ``LockedShadowHeld``
     - a core shadow word, the pairing words 0x48 to 0x60 included, or an
       expected CRC word does not change across a clock in which its bank
       is locked
   * -
     - ``LockUntilSwapOrReject``
     - ``lock_o`` rises only after the bank's commit request and falls
       only with ``commit_done_o`` or ``commit_rejected_o``
   * - ``ery_regfile`` (bound in ``ery_regfile_cfg``)
     - ``LockedTableHeld``
     - from the commit request of the analog or job bank to its swap or
       rejection, no table write reaches the shadow half of that bank
   * - ``ery_soe``
     - ``WrittenOrCounted``
     - whenever the intake FIFO is empty, the events offered so far
       equal the records written to the ring (second markers aside) plus
       ``SOE_DROPPED``
   * - ``ery_peer_link``
     - ``PeerZeroReached``
     - a bit of a cross-trip word that is 0 in a valid telegram taken in
       STARTUP or OK is 1 in ``vote_peer_trip_o`` for every vote word of
       the entry's target group in the next vote pass that starts two or
       more clocks after the telegram's last beat, when the link is OK
       and the entry enabled at that start, unless the link entered
       STARTUP or was disabled in between
   * -
     - ``ActionWhileNotOk``
     - in a pass that started with the link STARTUP or FAILED, the peer
       trip word of a group is all ones when an enabled entry with the
       de-energize action targets it and 0 otherwise, and in a pass that
       started with the link DISABLED it is always 0
   * -
     - ``SequenceNumbered``
     - the sequence word of every telegram sent is the number of
       telegrams started on ``peer_tx`` (first beat offered) since the
       latest enable, modulo 2^32, as the property module counts them
   * -
     - ``SequenceWrapsToZero``
     - a telegram sent after one numbered 0xFFFF_FFFF, with no enable
       between, carries 0
   * -
     - ``MarkComparedModulo``
     - a valid telegram restarts the round-trip watchdog on its echo
       exactly when a telegram is marked and the echo minus the mark,
       modulo 2^32, is below 2^31. The property module keeps its own
       mark, the number of the first telegram that starts after a
       restart
   * - ``ery_pair_ctrl`` (bound in ``ery_pair_role``)
     - ``EpochNeverFalls``
     - while pairing stays enabled the epoch never falls, except from
       65,535 at a claim of side B
   * -
     - ``PrimaryOwnSide``, ``ReleasedOwnSide``
     - the epoch of a PRIMARY and of a released hub is not 0 and is of
       the hub's own side
   * -
     - ``RoleChangeAllowed``
     - the role changes only to ALONE with epoch 0, from ALONE to
       STANDBY with epoch 0, and between STANDBY and PRIMARY
   * -
     - ``ClaimEpoch``
     - a claim raises the epoch, except a released hub that claims again
       at its own epoch and a claim at the top of the range
   * -
     - ``FlagsConsistent``
     - released and an acknowledgement only on a STANDBY, settling and
       a running handover only on a PRIMARY, ALONE with epoch 0 while
       disabled and before the side is taken

Assumptions and cuts
~~~~~~~~~~~~~~~~~~~~

* ``ery_async_fifo`` is proved at the diagnostic port's depth of 4 with
  a data width of 2 bits, because the FIFO does not look at the data.
  Both clocks and both resets are free (``multiclock on``). The same
  proof at the port's width of 9 bits passed once in 4 min 43 s and is
  not run in CI.
* ``ery_resync`` runs with the chunk buffer RAM (``ery_ram_1r1w``)
  replaced by a model with free read data and ECC flags that is ready
  one clock after reset, and with ``ery_crc64`` replaced by a free
  value, so that both a snapshot match and a mismatch are explored. The
  health inputs behave as copy A: the result follows the sample by three
  clocks and changes only then, states are valid and ``voting`` matches
  them. A transmitter reports a frame sent only after its last beat.
  The hash words of the compare pass and the register window are idle.
  ``EndsOnce`` is a safety property. That every started resync ends is
  not proved. ``leave_primary_i`` and ``standby_i`` are free, so a role
  change can fall on any clock of a transfer.
* ``ery_health`` is proved for copy A with live decisions at least 16
  clocks apart and self-test jobs between them. A job starts at least
  16 clocks after a live decision and three clocks after the previous
  job, holds every pattern at zero while the test enable is low, and
  spaces its test decisions by three clocks as the self-test unit does.
  The saved state may stay in the live registers only for one held clock
  after an exchange, which carries no pattern and is followed by an
  exchange. The patterns are otherwise free, and the test enable may
  fall on any clock.
* ``ery_safe_state`` and ``ery_dup_cmp`` are proved whole. The timing of
  ``ACK_WINDOW`` is not part of ``TripHeldUntilAck``.
* ``ery_regfile_commit`` is proved alone. It holds the core shadow bank
  and the expected CRC words of all three banks. The table walks of the
  analog and job banks are cut at ``check_done_i``, which is assumed
  only while the bank is locked. The watched word is read through
  ``rd_addr_i``, held at one free address for the whole trace.
* The shadow tables are proved on the whole register file with APB and
  the diagnostic port free, and the table RAMs replaced as for the
  resync buffer. The property watches the RAM write enables
  (``a_we``, ``j_we``), ``commit_start`` and the active bank flags inside
  ``ery_regfile_cfg``. Writes of the march engine through the RAM test
  ports are not part of it.
* ``ery_soe`` runs with the ring RAM (``ery_ram_sp``) replaced as for
  the resync buffer, and no source offers ``EV_SECOND``. The property
  watches the ring write port and ``dropped_q`` and ``fifo_count_q``
  inside the unit. At depth 8 a full intake FIFO (128 entries, at least
  22 clocks of events) cannot be reached, so loss is proved for the
  frozen ring only, and loss by overflow is left to the ``soe`` unit
  test.
* ``ery_peer_link`` is proved whole with its configuration free on
  every clock. The property takes the cross-trip words from the beats
  on ``peer_rx`` and watches inside the unit which telegram is taken
  (``take_held``), the link state and the entries to STARTUP and
  DISABLED. Four helper assertions, proved with the rest, make the
  properties inductive (framing against the beats, the words kept, the
  zeros held, the vote start sample). Which telegrams are valid is left
  to the ``peer_link`` unit test, as is the bound on the age of the
  applied words.
* ``ery_pair_role`` is proved alone by k-induction at depth 3 with
  every input free, at the full widths of ``ery_pkg``. The properties
  are one-step relations over the state that the property module keeps
  of the clock before, so they need no helper. In simulation they are
  bound on the ``pair_smoke`` bench.
* The three numbering properties run as a proof of their own
  (``peer_seq``), built with ``PEER_SEQ_PROOF`` so that the
  properties and helpers of ``peer_link`` are left out of it, on the
  same free configuration.
  They watch the entries to STARTUP and DISABLED, the expiry, the valid
  telegram and its echo, the echo restart, the mark and ``PEER_TX_SEQ``
  inside the unit. A helper assertion (``CounterKept``) ties the unit's
  counter and mark to the module's own. No trace from reset reaches the
  counter value 0xFFFF_FFFF within a depth a proof can run, so the wrap
  is shown by the unbounded proof, whose inductive invariant holds for
  every value of the counter.

Results
~~~~~~~

The ``peer_seq`` proof was added later and run alone
(``dv/formal/run.sh peer_seq``): 186 s at a load average near 25 on the
shared machine, and 94 s on the final tree at a lower load, where
``peer_link`` and ``peer_link_reach`` were run again with it and pass
as before (4 s and 2 s). ``make formal`` was not run for it, because the whole run
takes over ten minutes there.

Against two planted faults in a copy of the unit, a counter that
saturates at 0xFFFF_FFFF and an echo restart that also needs the echo
to be numerically at or above the mark, ``peer_seq`` does not pass:
``abc pdr`` gave no answer within 300 s on either, since each fault
shows only 2^31 or more telegrams after reset. k-induction (``smtbmc``,
depth 6) fails its induction step on ``SequenceWrapsToZero`` with the
saturating counter, but it fails it on the correct unit too, so that
run decides nothing and is not part of the flow.

The ``health`` proof was run again alone after the exchange pair was
given its held clock (``dv/formal/run.sh health``, the script of ``make
formal``). It proves its five assertions in 23 s, and its properties
also pass as concurrent assertions on the ``health`` unit bench in the
simulator (``make formal-sim``, run for that bench alone at seed 1). With the records left out of
the exchange in a copy of the tree, it fails ``RestoredExactly`` at
step 18.

``make formal`` was then run whole on this tree, on six cores shared
with the planted-fault runs: every one of the 13 proofs passes and every
bench of ``make formal-sim`` passes, in 4 min 29 s. ``peer_seq`` took
105 s, ``resync`` 71 s and ``async_fifo`` 29 s, and the other proofs
22 s or less. The rows below are from the last whole run before it.

After the planted-fault rows of the pairing control unit were added,
``dv/formal/run.sh pair_ctrl`` passed again on the tree, proving its six
assertions on ``ery_pair_role`` by k-induction at depth 3 in 1 s. The
same properties pass in the simulator on the ``pair_smoke`` bench
(``make formal-sim/pair_smoke``, seed 1, 1 s) and, bound on the whole
``pair_ctrl`` bench with its 24 tests, in 13 s (``make
formal-sim/pair_ctrl FORMAL_SIM_BENCHES=pair_ctrl:ery_pair_ctrl``).
That second bench is not part of ``make formal``.

``LockedShadowHeld`` now watches every word of the core bank, the
pairing words 0x48 to 0x60 included, and ``dv/formal/run.sh
regfile_commit`` proves it with ``abc pdr`` in 24 s and 46 s in two runs
on the shared machine (17 s and 18 s of processor time, the invariant
found at frame 3). A copy of the unit whose pairing shadow words take
writes while the bank is locked fails it at step 4, and the property
limited to words 0 to 17 passed that copy in the same processor time.
The ``regfile`` unit bench writes and reads back every pairing word
while a core commit waits for its boundary, so the bound form checks
them too. The planted lock bypass does not show on that bench (``make
formal-sim/regfile`` passes on the copy), because the register port
refuses a write to a locked bank before it reaches the unit.

.. list-table:: Proof results (``make formal``, one run on the shared machine)
   :header-rows: 1
   :widths: 26 34 14 26

   * - Proof
     - Kind
     - Result
     - Run time
   * - ``async_fifo``
     - unbounded, ``abc pdr``
     - pass
     - 41 s
   * - ``dup_cmp``
     - unbounded, k-induction depth 4
     - pass
     - under 1 s
   * - ``health``
     - unbounded, ``abc pdr``
     - pass
     - 23 s
   * - ``regfile_commit``
     - unbounded, ``abc pdr``
     - pass
     - 9 s
   * - ``regfile_tables``
     - bounded, depth 20
     - pass
     - 10 s
   * - ``resync``
     - bounded, depth 24
     - pass
     - 88 s
   * - ``resync_reach``
     - cover, depth 24
     - both reached
     - 9 s
   * - ``safe_state``
     - unbounded, ``abc pdr``
     - pass
     - 1 s
   * - ``soe``
     - bounded, depth 8
     - pass
     - 8 s
   * - ``soe_reach``
     - cover, depth 8
     - reached
     - 2 s
   * - ``peer_link``
     - unbounded, ``abc pdr``
     - pass
     - 11 s
   * - ``peer_link_reach``
     - cover, depth 16
     - both reached
     - 3 s
   * - ``peer_seq``
     - unbounded, ``abc pdr``
     - pass
     - 186 s

The steps took 3 min 0 s in all, the simulator runs 6 s of it. The
whole ``make formal`` call took 10 min 52 s on the shared machine at a
load average near 50, most of it before the first step started, which
was not looked into. ``resync_reach`` forwards a first chunk at step 19
and closes a resync that forwarded one at step 22. ``soe_reach`` drains
the FIFO after both a written and a dropped event at step 5.
``peer_link_reach`` applies a zero of a telegram taken in STARTUP to a
pass that starts with the link OK at step 11, and a de-energize action
at step 3.

The ``resync`` proof failed once a role change could end a transfer
without a marker, because a chunk of the ended transfer could still be
offered after the next decision. With the engine change that
stops the transfer at the leave and closes it with ``FT_ABORT``, and
with ``EndsOnce`` back in its strict form beside ``StopsAtLeave``,
``dv/formal/run.sh resync resync_reach`` passes: ``resync`` in 215 s at
depth 24 on the shared machine, and ``resync_reach`` reaches its three
cover points, an ``FT_ABORT`` that closes a transfer after a leave among
them, in 13 s. Against planted faults in a copy of the tree the proof
fails each time. The engine before the change fails ``StopsAtLeave`` at
step 7 (its ``FT_START`` offered after the leave), a link that never
drops a chunk it has not offered fails it at step 19, and a leave that
returns to IDLE without ``FT_ABORT`` fails ``EndsOnce`` at step 13. The
properties pass as concurrent assertions on the ``resync`` unit bench
(``make formal-sim/resync``, seed 1), and on the engine before the
change that bench fails both ``StopsAtLeave_A`` and ``EndsOnce_A``.
Both planted-fault rows of the resync unit, one of them moved to its
new line, are still killed (``dv/mutants/run.sh resync``), and
``resync_full`` (seed 1), ``resync_codes`` (seeds 0 to 6) and
``resync_cex`` (seeds 0 to 7) pass on this tree.

The ``peer_link`` proof without the helper assertions ran out of its
600 s without an answer. Against planted faults in a copy of the unit
it failed each time: a FAILED link that ignores the de-energize action
fails ``ActionWhileNotOk`` at step 4, and an OK pass that applies all
ones fails ``PeerZeroReached`` at step 11 (a bounded run at depth 20).
An OK pass that applies the newest word instead of the held one fails
the helper ``SampleKept`` at step 17 in a bounded run at depth 20, and
``abc pdr`` gave no answer on that fault within 600 s.

The proofs were also run once against a planted fault in a copy of the
unit, or against a property made false on purpose, and each of these
runs failed: a read side that shows a word while empty
(``async_fifo``), a commit request that no longer waits for a table
write in flight (``regfile_tables``, at step 4), a comparator that
ignores bit 31 of the degraded timer (``dup_cmp``), a resync that
starts with three credits (``resync``, at step 17), a shadow write that
ignores the lock (``regfile_commit``), a ring loss left out of
``SOE_DROPPED`` (``soe``), a trip limit of 0 clocks (``safe_state``),
and in ``health`` a rule that forbids a fall to ISOLATED and one that
allows three failed channels. The concurrent forms in ``async_fifo``,
``resync`` and ``safe_state`` failed the same way in the simulator.

The depths are set by run time. Depth 9 of ``soe`` took 25 s more than
depth 8 and depth 10 over a minute more, and depth 28 of
``regfile_tables`` took 6 min 36 s against 13 s for depth 20.

The bound properties pass on the ``lib_fifo``, ``safe_state``,
``health``, ``regfile`` and ``resync`` unit benches (seed 1), and on
the ``soe`` bench (seeds 0 to 3), which drives a falling reset edge
before its first clock. The peer link properties, helpers included,
pass on the ``peer_link`` bench (seed 1, ``make formal-sim``), and fail
there with the all-ones OK pass planted above. The numbering properties
and ``CounterKept`` pass on the same bench (``make formal-sim
FORMAL_SIM_BENCHES=peer_link:ery_peer_link``, 2 s), whose own numbers
never come near 2^32, and ``SequenceNumbered`` fails there at once
when the number it expects is made one too high.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds the deliberate test bugs: one-line
faults drawn with ``dv/mutants/draw.sh`` from a fixed list of operators,
each with the unit test that must catch it. ``make mutants`` applies
each to a copy of the tree and runs its test, a top-level test at its
CI seed only; ``make mutants-ci`` runs the units listed in
``dv/mutants/ci_units.txt``. A survivor is either
waived with its reason in ``dv/mutants/waived.txt`` (at most two) or
proved equivalent by ``make mutants-prove``, which runs eqy on the proof
in ``dv/mutants/prove`` and is listed in ``dv/mutants/equivalent.txt``.

The table holds 72 rows. Rows M006, M020, M021, M044, M052 and M070 left
it because the lines they were drawn on are gone, and M004 was moved to the
same statement after a change of spacing. M054 plants the fault of M044
again on the line that now forms the tracker's read data, and M053
plants a stuck-at in health manager copy B again, on the start state
that only a self-test pattern selects. M017 names
``ery_out_readback.sv``, because the readback receiver it was drawn in
now lives there, on the same statement. Two rows are waived (M002 and
M039, ``dv/mutants/waived.txt``), within the two allowed, and three are
proved equivalent (M005, M043 and M068, ``dv/mutants/equivalent.txt``).
Every unit with rows is listed in
``dv/mutants/ci_units.txt``, so ``make mutants-ci`` runs the whole table.
On this tree it gives 62 killed, none survived, 2 waived, 3 proved
equivalent and none not run (``make mutants-ci``, 15 min 30 s on six
cores shared with the formal run).

The peer link rows are M059 to M061 and M068 to M073, drawn with the
peer link's files named to the script. M061 moved with the transmitter's
counter to ``ery_safety_tx.sv``. M057, M058 and M062 left the table when
the safety layer was taken out of the peer link, because their lines (the
state change test of the ``EV_PEER`` record and the drop flag of the
receiver) no longer hold the drawn text. M068 to M073 are two rows in
each safety layer unit, and M074 to M076 are rows of the safety layer
bench (unit ``safety``). M070 changed the loop over the types after the
first in the transmitter's type code function. That function became the
package function ``safety_type_byte``, which the receiver and the
transmitter share, so the drawn line is gone and M070 left the table.
Of these, M059 to M061, M069 and M071 to M076 are killed
(``dv/mutants/run.sh peer_link safety``). M068 survives and is proved
equivalent. It resets the known-type flag to 1, which the verdict reads
only once the CRC flag is set on a beat after the header, and the header
has then written the flag. The proof runs eqy on ``ery_safety_rx`` alone.
The beat count is amended into the verdict partition, where abc pdr
bounds it as in the design, and the CRC register partition is proved by
k-induction (smtbmc with Bitwuzla), on which abc pdr did not finish.
``dv/mutants/prove.sh M068`` passes in under 2 minutes on one core.

M040 is killed by the march bench check that a job takes exactly the
steps its budget covers, M054 by the tracker bench check that a write is
answered with read data 0, and M053 by the ``health`` bench, which sees
copy B's next state differ from the complement of copy A's
(``diag_selftest`` also kills it, where the two copies differ during the
job and ``TC_DUP`` trips).
M055 and M056 hold bit 0 of health manager copy B at 1, M055 in the live
result and record registers and M056 in the bank. Neither trips
the system before the first health job. The ``health`` bench kills both,
M055 when copy B's timer is not the complement of copy A's and M056 when
copy B's next state is not. ``selftest_stop`` also kills them in the
first cycle of health jobs, where ``TC_DUP`` is latched, 14 jobs fail
and an ``EV_TRIP`` record holds ``TC_DUP``. These two rows were run with ``dv/mutants/run.sh health``
on the second simulator of ``tools/README.rst``, where ``a_rx_ready``
then failed at reset in every top-level run (see Second simulator), so
the kill was read from the logs. They have not yet run under Verilator in
``make mutants-ci``.
M063 to M067 are planted by hand for the exchange of the health
manager's bank. M063 and M064 hold bank bit ``probation[0][0]`` of copy
A at 0 and at 1, and M065 and M066 hold the same stored bit of copy B at
0 and at 1, all on the line of the bank register. Their test is the
``selftest`` unit bench, which runs fault-free jobs from a live state in
which that bit is 0 and from one in which it is 1, checks that every
job restores the live result and record registers of both copies
exactly, and names the job in every message. M067 drops the second
exchange of every pair in both copies, the case of DR-31. Its test is
the ``selftest`` bench, where the assertion ``SavedStateMoves_A`` of
copy B fails on clock 815, and ``selftest_restore`` also kills it as
described below.

The four rows of top-level tests (M053, M055, M056 and M067) were the
only planted faults that built the top-level bench, one after another,
each a build of the whole bench for a fault in one file. Their tests
were changed to the unit benches above after each was run against them
with ``MUTANTS_TABLE`` naming a table of the four rows
(``dv/mutants/run.sh health selftest``): all four are killed, each by
the check named above, in 2 min 24 s of processor time together.
On the table as generated, which has no exchange pair yet,
``dv/mutants/run.sh health selftest`` kills the other twelve rows of the
two units, M063 to M066 first by the assertion ``ExchangeSaves_A`` of
the faulty copy. Run again with the simulator's error limit raised, the
bench's own checks see M064 and M065 in the jobs from both live states,
and M063 and M066 only from the live state whose bit differs from the
stuck value, because no decision result passes through the bank without
pairs. On a copy of the tree whose table asks for a pair after every
third row (86 rows), the four rows are killed again and the bench sees
each of them in the jobs from both live states. That copy also passes
the ``selftest`` bench, ``selftest_stop`` and ``selftest_dr17`` (seed 0)
fault-free. On the table of 20 exchange rows, ``dv/mutants/run.sh
selftest`` with ``MUTANTS_TABLE`` naming a table of that row alone
kills M067 with ``selftest_restore`` (seed 0), first by the assertion
``SavedStateMoves_A`` of both copies. Run again with the error limit
raised, the test's own checks fail at the first boundary with health
jobs. ``TRIP_CAUSE`` holds ``TC_DUP``, the channel states read after
the jobs are those of a test decision instead of start-up probation,
four of the five jobs fail, and records of the test decision and an
``EV_TRIP`` reach the recorder. On the copy with pairs and with
``selftest_stop`` (seed 0) as its test, M067 is killed, first by the
assertion ``SavedStateMoves_A`` of the copies. Run again with the error
limit raised, the same test sees ``TC_DUP`` latched and an ``EV_TRIP``
record with ``TC_DUP`` in the first cycle of health jobs, with four jobs
failed, while the comparator cannot see the fault, because it acts on
both copies alike. The trip therefore comes from the restore check.
With a held clock in every pair, M048, M050 and M067 stand on lines 184,
158 and 271 of ``rtl/ery_selftest.sv`` with their text unchanged, and no
row left the table. ``dv/mutants/run.sh health selftest`` kills all 13
rows of the two units. M053 and M055 are killed by their tests' own
checks (``DIAG_FAIL`` rises and ``EV_DIAG_FAIL`` records arrive), M056 by
the assertion ``ExchangeSaves_A`` of copy B in the first health job,
M067 by ``SavedStateMoves_A`` of copy B on the second clock without an
exchange, M063 and M066 by ``ExchangeSaves_A`` and M064 and M065 by
``BankOnlyOnExchange_A`` of the faulty copy, and the other rows by the
unit benches' own checks.
M043 cannot change a result: an overwrite never meets an empty
read-ahead with a fetch in flight, because a full ring with nothing read
ahead wants a fetch, which goes before the ring writer. The argument
holds for any ring of two or more records, so eqy proves it with
``SoeDepth`` reduced to 16, in 219 partitions (13 minutes on the shared
machine, ``make mutants-prove``). The proof starts the read-ahead count,
the unread count and the fetch flag from reset and proves them in one
partition. M005 is proved equivalent (48 minutes, ``make
mutants-prove``).

The pairing control unit has six rows, M077 to M082, drawn once with
seed 77 over ``ery_pair_ctrl.sv``, ``ery_pair_role.sv``,
``ery_pair_track.sv`` and ``ery_pair_regs.sv``, three in control logic
(``-k control``) and three in data (``-k data``). Their test is the
``pair_ctrl`` unit bench. ``ery_sync_bit_free.sv`` has no row, because
none of its lines holds an operator of the draw's list.

.. list-table::
   :header-rows: 1
   :widths: 10 30 10 50

   * - Row
     - Line
     - Kind
     - Verdict
   * - M077
     - ``ery_pair_role.sv`` 426
     - control
     - killed, the role differs from the bench model's
   * - M078
     - ``ery_pair_role.sv`` 596
     - control
     - killed, a takeover while not ready does not latch ``TC_PAIR``
   * - M079
     - ``ery_pair_track.sv`` 350
     - control
     - killed, window index 7 (``PAIR_TICK_CORR``) reads all ones
   * - M080
     - ``ery_pair_track.sv`` 512
     - data
     - killed, window index 0 (``PAIR_STATUS``) shows a matched count
       of 255
   * - M081
     - ``ery_pair_track.sv`` 642
     - data
     - killed by the test ``commit_wait``, where ``PAIR_COMMIT`` bits
       15:8 read 255 on the clock after the boundary that swaps the
       bank
   * - M082
     - ``ery_pair_regs.sv`` 399
     - data
     - proved equivalent, the parity that ties off the unused window
       inputs has no load

M081 survived the bench as first run. It sets the wait of a STANDBY
bank to 255 at the boundary that swaps or rejects it, where the bank no
longer waits. The bank's match falls with the swap or reject, which
clears the wait on the next clock, so the value is seen only on the
clock after the boundary. The test ``commit_wait`` therefore
reads ``PAIR_COMMIT`` on the clock after every boundary while a bank
waits for the primary's CRC and swaps, and while another waits until it
is rejected, and compares it with the bench model. M082 is proved by
eqy on ``ery_pair_regs`` alone, whose reads drop the net in both
designs (``dv/mutants/prove.sh M082``, 4 min 48 s beside other jobs).
``dv/mutants/run.sh pair_ctrl`` gives 5 killed and 1 proved equivalent,
in 122 s pinned to two cores (1 min 21 s user and 11 s system), and the
unit is listed in ``dv/mutants/ci_units.txt``. M081 and M082 take
longest, 73 s and 64 s each to build and run, because they run the
bench to its last test.
The whole table took 401 s in the two-core CI run of ``60b5ad8``
(``make mutants-ci``, see Results).

The rows M079 to M081 moved two lines up when the tick correction port
was widened. ``dv/mutants/run.sh pair_ctrl cycle_seq`` then gave 7
killed and 1 proved equivalent (M082) over the eight rows of the two
units, the cycle sequencer's M022 and M023 included.

Layout and gate level
---------------------

The block synthesizes to 286,405 cells (48,770 registers) and meets
the 64 MHz clock with 0.45 ns to spare by the estimate of synthesis
(``make synth``, on this tree at ``dce272a``), the latest path running
from the read data of the proof tracker's entry RAM (pin ``A_DOUT[12]``
of its 512x64 macro in ``u_proof_track.u_entries``) into its work
register (``u_proof_track.work_q[25]``). That is past the 40,000 cells
up to which the block may be laid out whole, so it is placed and routed
unit by unit. Every unit instantiated by ``ery_top`` is synthesized
alone and taken through the OpenROAD flow on IHP SG13G2 from one config
(``syn/config.mk``) and one SDC (``syn/ery.sdc``), which also serves
``make synth``. The tools behind each step are listed in
``tools/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Constraint
     - Value
   * - ``clk_i``
     - 15.625 ns (64 MHz), uncertainty 0.25 ns
   * - ``tck_i`` (units that have it)
     - 125 ns (8 MHz), uncertainty 1 ns, asynchronous to ``clk_i``
   * - inputs
     - 30 % of the period at most and 5 % at least, against the clock of
       their domain
   * - outputs
     - 30 % of the period at most and -5 % at least, against the clock of
       their domain, so every output holds for the 5 % of the period that
       the inputs of its reader are credited
   * - maximum delays
     - one ``clk_i`` period, without clock latency and with no hold check,
       from each Gray pointer bit of the keystream FIFO into the first
       stage of its synchronizer and from the FIFO storage to the
       ``tck_i`` flops that read it
   * - false paths
     - only from one clock into the first stage of a single-bit
       synchronizer, into the clear pins of a reset synchronizer, from
       ``trst_ni`` and from ``rst_ni`` to ``tck_i``. The last two reach
       their flops only through reset synchronizers, whose release is
       timed from their last stage
   * - corners
     - slow (1.08 V, 125 C) and fast (1.32 V, -40 C), hold repaired with
       a margin of 0.2 ns

A unit passes when every net is routed, the router reports no DRC
violation, the worst setup and hold slack are not negative at either
corner, and the routed netlist is proved equal to the unit's RTL after
reset. The units that own RAMs are placed with their SG13G2 SRAM macros,
whose ``VDD!``, ``VDDARRAY!`` and ``VSS!`` straps on Metal4 are joined by
Metal5 stripes to the TopMetal1 grid. ``xcheck`` and ``soe`` exceed
40,000 cells alone and are laid out with ``NumInputs`` reduced to 1,024
and ``SoeFifoDepth`` to 64 (``syn/reduced_units.txt``). Units are laid out
with their default parameters.

``make pnr`` runs every unit and ``make pnr-table`` prints the table from
the reports. It fails on a missing report, an unparsed line or a unit
that does not pass.

Every unit of ``PNR_UNITS`` was laid out from this tree at ``dce272a``
with the constraints above in one build folder, and ``make pnr-table``
prints the table below from those reports and passes. The units were run
as ``make pnr/<unit>``, two at a time with ``PNR_THREADS=2`` beside a
third with ``PNR_THREADS=1``, on a shared machine. Each took 40 s to
170 s from synthesis to the end of its proof, and all 26 took
12 minutes. All 26 pass at both corners and are proved equal to their
RTL. ``out_ctrl``, whose readback holds two more copies of the 1,024-bit
output image, keeps 2.287 ns of setup slack at the slow corner.

The output minimum delay asks every unit to hold its outputs for 5 %
of the period, and most units meet it with hold buffers at their
outputs. Three units need settings of their own in ``syn/config.mk``
for that. ``sweep`` and ``diag_port`` repair hold once more after the
clock tree without the flow's cap on inserted buffers, ``sweep`` with a
utilization of 30 %, ``selftest`` keeps 0.5 ns of setup slack through
its repair, and ``regfile`` is placed at a density of 0.50. The bounds
on the keystream FIFO crossings are within the worst setup slack of
``diag_port``.

The worst setup slack of the table is 0.002 ns, in ``health`` at the
slow corner, whose hold buffers fall on its longest paths. The worst
hold slack is 0.091 ns, in ``proof_track`` at the slow corner, and
0.138 ns at the fast corner, in ``pair_ctrl``.

Cells count every instance but fill cells, including taps and the
buffers added by the flow, and the area is that of these cells and the
macros. Slack is the worst of each corner in ns after routing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup slow (ns)
     - Hold slow (ns)
     - Setup fast (ns)
     - Hold fast (ns)
     - DRC
     - Unrouted
     - Equivalent
   * - ``dup_cmp``
     - 1,335
     - 0
     - 13,136
     - 0.53
     - 7.573
     - 0.818
     - 9.386
     - 0.245
     - 0
     - 0
     - yes
   * - ``sweep``
     - 2,005
     - 0
     - 31,708
     - 0.62
     - 7.343
     - 0.427
     - 9.278
     - 0.210
     - 0
     - 0
     - yes
   * - ``safe_state``
     - 1,451
     - 0
     - 20,953
     - 0.67
     - 3.726
     - 0.414
     - 5.037
     - 0.201
     - 0
     - 0
     - yes
   * - ``cfg_crc``
     - 954
     - 0
     - 13,167
     - 0.62
     - 1.616
     - 0.811
     - 4.191
     - 0.214
     - 0
     - 0
     - yes
   * - ``voter``
     - 1,773
     - 0
     - 27,615
     - 0.73
     - 7.362
     - 0.414
     - 9.290
     - 0.205
     - 0
     - 0
     - yes
   * - ``image_store``
     - 1,835
     - 2
     - 160,096
     - 0.32
     - 1.789
     - 0.216
     - 5.047
     - 0.225
     - 0
     - 0
     - yes
   * - ``chan_rx``
     - 2,213
     - 0
     - 34,446
     - 0.68
     - 3.531
     - 0.317
     - 7.683
     - 0.206
     - 0
     - 0
     - yes
   * - ``cycle_seq``
     - 4,263
     - 0
     - 63,050
     - 0.71
     - 0.528
     - 0.390
     - 7.332
     - 0.171
     - 0
     - 0
     - yes
   * - ``chan_tx``
     - 3,327
     - 0
     - 50,157
     - 0.63
     - 2.923
     - 0.365
     - 4.848
     - 0.183
     - 0
     - 0
     - yes
   * - ``selftest``
     - 15,023
     - 0
     - 132,243
     - 0.50
     - 0.376
     - 0.775
     - 4.689
     - 0.193
     - 0
     - 0
     - yes
   * - ``agreed_store``
     - 4,544
     - 2
     - 483,988
     - 0.31
     - 0.653
     - 0.331
     - 4.964
     - 0.158
     - 0
     - 0
     - yes
   * - ``health``
     - 6,380
     - 0
     - 88,675
     - 0.73
     - 0.002
     - 0.404
     - 3.517
     - 0.193
     - 0
     - 0
     - yes
   * - ``march``
     - 4,627
     - 0
     - 56,508
     - 0.66
     - 5.637
     - 0.493
     - 8.554
     - 0.201
     - 0
     - 0
     - yes
   * - ``loopback``
     - 5,399
     - 0
     - 80,202
     - 0.72
     - 4.415
     - 0.322
     - 8.041
     - 0.199
     - 0
     - 0
     - yes
   * - ``compare``
     - 4,463
     - 0
     - 56,088
     - 0.55
     - 7.318
     - 0.463
     - 9.272
     - 0.198
     - 0
     - 0
     - yes
   * - ``diag_port``
     - 7,371
     - 0
     - 121,329
     - 0.71
     - 2.467
     - 0.384
     - 4.502
     - 0.195
     - 0
     - 0
     - yes
   * - ``analog_sel``
     - 13,323
     - 2
     - 397,142
     - 0.35
     - 2.087
     - 0.262
     - 5.204
     - 0.171
     - 0
     - 0
     - yes
   * - ``resync``
     - 13,717
     - 2
     - 406,185
     - 0.34
     - 0.695
     - 0.302
     - 4.837
     - 0.146
     - 0
     - 0
     - yes
   * - ``out_ctrl``
     - 26,978
     - 0
     - 441,106
     - 0.59
     - 2.287
     - 0.296
     - 4.454
     - 0.168
     - 0
     - 0
     - yes
   * - ``proof_track``
     - 15,722
     - 2
     - 432,537
     - 0.35
     - 1.927
     - 0.091
     - 4.314
     - 0.191
     - 0
     - 0
     - yes
   * - ``diag_sched``
     - 19,089
     - 0
     - 301,599
     - 0.58
     - 1.867
     - 0.274
     - 4.262
     - 0.174
     - 0
     - 0
     - yes
   * - ``regfile``
     - 35,280
     - 12
     - 1,127,860
     - 0.25
     - 0.675
     - 0.248
     - 4.257
     - 0.153
     - 0
     - 0
     - yes
   * - ``soe``
     - 40,370
     - 3
     - 1,708,280
     - 0.33
     - 0.508
     - 0.201
     - 3.714
     - 0.200
     - 0
     - 0
     - yes
   * - ``xcheck``
     - 37,983
     - 0
     - 629,856
     - 0.56
     - 4.852
     - 0.292
     - 5.506
     - 0.186
     - 0
     - 0
     - yes
   * - ``peer_link``
     - 10,433
     - 0
     - 159,105
     - 0.64
     - 0.573
     - 0.214
     - 3.732
     - 0.185
     - 0
     - 0
     - yes
   * - ``pair_ctrl``
     - 42,932
     - 0
     - 661,908
     - 0.61
     - 0.794
     - 0.288
     - 3.883
     - 0.138
     - 0
     - 0
     - yes

``xcheck`` and ``soe`` are laid out at the reduced size given above.
Payload registers that cross between ``clk_i`` and ``tck_i`` under a
handshake are not false paths. They are timed at the closest edges of
the two clocks and are within the worst slack of ``diag_port``. The glue logic of ``ery_top``
and its reset synchronizer belong to no unit and are not laid out, and no
KLayout DRC, LVS or antenna sign-off beyond the router's own checks was
run.

Gate-level tests
~~~~~~~~~~~~~~~~

``make gls`` runs tests of the top-level testbench on the netlist of
``make synth`` in the simulator, with the cell models of the PDK and no
timing checks, from two start states. From the all-unknown start every
register starts unknown (runs ``gls_x_<test>``). From the random start
every flop of the netlist starts at a value drawn from the test seed, as
silicon does, while nets, inputs and the SRAM macro models start
unknown (runs ``gls_<test>``, with the ``port_`` prefix dropped). A
checker bound to ``ery_top`` (``dv/gls/ery_gls_known.sv``) fails a run
if an enable, ``tready``, ``tvalid``, ``pready``, ``tdo_oe_o``,
``trng_ready_o`` or ``irq_o`` is unknown from the fourth clock after
``rst_ni`` is released. A run listed in ``dv/known_issues.txt`` is
reported and does not fail the target.

The runs are from one ``make synth`` and one whole ``make gls`` on this
tree at ``dce272a`` (286,405 cells, 0.45 ns slack), one run at a time on
a shared machine, 4 minutes in all. The first run of each start includes
the build of its image. ``pair_alone`` waits on the role output of ``ery_pair_ctrl``
through the RTL hierarchy and fails at once at gate level, as the
configuration force of ``trip_cfg_crc`` does, so ``make gls`` does not
run either. Pairing stays off in the four tests, as it
is after reset, so no run covers a paired hub at gate level.

.. list-table::
   :header-rows: 1
   :widths: 26 18 8 14 14 20

   * - Run
     - Test
     - Seed
     - Start
     - Result
     - Control outputs
   * - ``gls_smoke``
     - ``smoke``
     - 1, 2, 3
     - random
     - pass (47, 39, 32 s)
     - known
   * - ``gls_power_up``
     - ``port_power_up``
     - 1, 2, 3
     - random
     - pass (16, 16, 15 s)
     - known
   * - ``gls_x_smoke``
     - ``smoke``
     - 1
     - all unknown
     - test passed (40 s)
     - ``trng_ready_o`` unknown
   * - ``gls_x_trip_software``
     - ``trip_software``
     - 0
     - all unknown
     - test passed (36 s)
     - ``trng_ready_o`` unknown

From the random start every control output is known in every run,
``trng_ready_o`` included, and ``gls_smoke`` and ``gls_power_up`` pass.
From the all-unknown start ``ery_dap_bridge`` decides the state after
``IV_CHECK`` from ``draw_q == iv_q``, and ``iv_q`` is not reset (the
interface specification, section "Diagnostic access port", keeps the
last IV through a reset). The compare is unknown in the netlist, so the
IV state and ``trng_ready_o`` are too, while RTL simulation takes the
unknown compare as no repeat. This is the one exception of the
all-unknown start, listed as ``gls_x_smoke`` and ``gls_x_trip_software``
in ``dv/known_issues.txt``. Every other control output is known at that
clock. The checker reports only the first clock with an unknown output,
so the clocks after it are not checked in these two runs. In silicon
the previous-IV register holds some value, so the compare is decided,
as in the runs from a random start.

``port_power_up`` from the all-unknown start, with ``trst_ni`` tied high
and TCK stopped, was run once by a probe and is not part of ``make gls``.
It keeps the TAP state and ``tdo_oe_o`` unknown after five TMS ones
(see Known issues, TAP start state at gate level).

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
   * - waiting tracker sweeps
     - ``ery_proof_track`` holds at most one table sweep waiting behind
       the sum pass of the one before, which holds because configuration
       boundaries come close only in pairs; no assertion or proof checks
       that bound
   * - close sweeps at the top level
     - the channel model begins a cycle frame only after its SYNC frame,
       about 200 clocks after the tick, so ``proof_sweep_pairs`` cannot
       start the frames 60 clocks after it; the unit bench brings two
       sweeps exactly 476 clocks apart
   * - scope of the synchronizer input checks
     - the checks accept a reset synchronizer's output and do not look at
       the asynchronous clears of the reset synchronizers, and only
       ``ery_diag_port`` is checked at gate level
   * - top-level bench under Icarus Verilog
     - the top-level testbench does not build under Icarus 13 on this
       tree. ``iverilog`` aborts on an internal assertion at line 104 of
       ``ery_regfile_commit.sv``, after it warns of an implicit net
       ``RS_ROLE`` at line 611 of ``ery_resync.sv``, where a package name
       stands in an expression, so ``make test-icarus`` runs no top-level
       test. The cause in the commit unit is not yet found
   * - peer tests under Icarus Verilog
     - the peer tests were not run under Icarus Verilog, where the peer
       files build
   * - peer ports in reset
     - that no beat is taken or offered on the peer ports during reset is
       checked on every clock by the unit test and the top-level peer
       model, not by an assertion in the RTL, because the assertion
       macros are disabled while ``rst_ni`` is low
   * - peer counter saturation
     - the ``peer_link`` unit bench drives no window counter to
       saturation, and the bound on the age of the applied words is
       checked only at the top level (``peer_delay_queue``)
   * - model, CRC-bad frame in a window
     - the reference model takes a frame with a bad CRC that ends in a
       window before the channel's cycle frame as that cycle frame,
       whatever its first beat holds, and then expects babble for the
       real cycle frame. The specification decides by the frame type in
       the first beat, and the block reports only the CRC fault. The
       first run of ``resync_chunk_crc``, whose bad ``FT_STATE`` chunk
       then ended before the cycle frames, showed it. No test of the
       suite sends such a frame now, and the model is not yet corrected
   * - previous IV at gate level
     - documented exception of the all-unknown start. The register that
       keeps the previous IV across a reset has no reset, so that an IV
       repeated across resets is found. From an all-unknown start, the
       netlist of ``make synth`` turns ``trng_ready_o`` unknown at the
       first compare with the previous IV, ten clocks after ``rst_ni`` is
       released, while every other control output is known. A reset of
       that register, or of a flag marking it valid, would act at every
       later reset too and lose the check. ``smoke`` and ``trip_software``
       pass at gate level from that start, and the known-output check
       fails on this one output (``gls_x_smoke``,
       ``gls_x_trip_software``). From a random start of every flop, as in
       silicon, the compare is decided and every output is known
       (``gls_smoke``, ``make gls``)
   * - TAP start state at gate level
     - with TRST tied high, TCK stopped and every register unknown,
       ``port_power_up`` on the netlist keeps the TAP state and
       ``tdo_oe_o`` unknown after five TMS ones, because the netlist's
       next-state logic cannot resolve an unknown state the way the
       RTL's case default does (one probe run, not part of ``make
       gls``). From a random start, as in silicon, the five TMS ones
       clear the TAP state and the test passes (``gls_power_up``, ``make
       gls``)
   * - Icarus Verilog
     - every unit bench passed there (seed 1) on the tree before the
       pairing units, ``safety``, ``peer_link`` and ``cycle_seq``
       passed on their changed RTL, and ``pair_ctrl`` and
       ``pair_smoke`` pass on this tree (seed 1). The four
       top-level tests of ``make test-icarus`` last ran to their end and
       passed on the tree before the health manager's exchange and the
       safety layer units (``make test-icarus-top``) and were not run
       again. The 483 concurrent
       assertions and 122 cover points are not run there, because Icarus
       13 cannot parse them, so only the procedural checks of the benches
       and of the reference model run. ``trip_dup`` and ``trip_cfg_crc``
       force variables that RTL ports drive, which Icarus refuses, and
       fail there. The other top-level tests were not run under Icarus
   * - layout checks
     - every unit is routed without router DRC violations and proved
       equal to its RTL, but no DRC, LVS or antenna check beyond the
       router's own was run, and the glue logic of ``ery_top`` is not
       laid out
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
     - a flush that starts while the TAP is in reset and ends after the
       TCK side has left reset can leave the first stage of the
       keystream side's reset synchronizer metastable. Only its second
       stage reads it (interface specification, section "Diagnostic
       access port", flush crossing). Simulation does not model
       metastability, so ``port_flush_tap_reset`` and the unit test
       ``diag_port`` check the outcome of each order of the flush end and
       the release, not the metastable state. A flush outside a TAP
       reset clears the keystream side asynchronously while the TAP
       runs, so a flush on a Capture-DR edge of GETIV or on an update
       edge of DIAG changes inputs of the GETIV register, the access
       request and the access fields as they load. Such a flush comes
       from a system reset or from ``otp_key_valid_i`` falling. This case
       was not analysed further or tested. Keystream underrun is
       reachable only with a stalled ``clk_i``
   * - trip frame under a stalled output link
     - a beat already offered must be held until it transfers, so the
       trip frame cannot be offered while the module holds ``tready``
       low on it; the enable pair de-energizes the outputs regardless
   * - software pulse command in a cut frame
     - a ``PULSE_CMD`` command taken into a frame that is then cut is
       lost; a scheduled pulse job is reported as not run
   * - later work
     - hot-standby pairing is specified in the interface specification
       (section Hot-standby pairing) and its control unit is wired into
       ``ery_top``, but it is not yet for use; IEEE 1588 timestamps,
       partial-stroke valve tests and voted analog outputs are not built
   * - pairing in the top-level model
     - the reference model follows a hub without a partner only. It does
       not check the telegrams on ``pair_tx``, the pair link state or its
       counters, the standby's readback check or the decision telegram's
       load, so ``TC_PAIR`` from a readback and ``TC_PAIR_PRIMARY`` are
       not predicted. The two hubs of a pair are checked by the paired
       bench in ``dv/pair``
   * - peer link unit test
     - the model of the ``peer_link`` unit test and the RTL were written
       by the same engineer; the top-level peer model and reference
       model were written from the specification alone
   * - health unit test
     - its reference model and the RTL were written by the same
       engineer; the top-level model is independent
   * - input filter ECC test
     - the ``xcheck`` unit test injects errors through the flop array of
       the RAM wrapper and will need another route if that array moves
       to a macro

Paired top-level bench
----------------------

The bench in ``dv/pair`` runs two instances of ``ery_top`` as side A
and side B of a hot-standby pair. Side A runs at 64 MHz and side B 100
ppm slower. Each hub clock can be stopped, which holds its level and
freezes the hub and every port it drives. The edges of side B are kept
on an exact schedule and rounded to the picosecond, so its mean period
is right at the default time unit of the simulator. A free-running
reference clock at the period of side A counts the clocks that the
bench reports.

.. list-table:: Models
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behaviour
   * - pair link
     - one model per direction, from ``pair_tx`` of one hub to
       ``pair_rx`` of the other, with a fixed latency and per-direction
       knobs for jitter, loss, corruption of one bit, repetition of a
       whole telegram and a cut that drops every telegram that starts
       while it is set. The next telegrams of one type can be dropped or
       held back by a given number of clocks, and the telegrams behind a
       held one wait for it
   * - channel processors
     - four, each sending every cycle frame to both hubs with the same
       payload and a sequence number per link. A channel takes the SYNC
       frames of a new cycle that arrive within 1,600 clocks of the
       first one and follows the PRIMARY claim with the highest epoch.
       A frame of a STANDBY, or a PRIMARY claim below the followed
       epoch, is followed only when no other claim has come 1,600
       clocks after the followed hub's next SYNC frame was due. The
       cycle frame is sent 3,000 clocks plus 250 clocks per channel
       after the SYNC frame it follows. Frames of chosen cycles can be
       withheld from one hub alone or sent to it with a payload bit
       flipped
   * - output module
     - takes the output frames and the enable pair of both hubs, acts on
       the frames of the hub whose latest frame claims PRIMARY with the
       highest epoch, holds its outputs after the loss of that hub and
       de-energizes when no PRIMARY frame follows within the hold time.
       It answers every frame it accepts whole, from either hub, with
       the outputs as it drives them 16 clocks after the frame
   * - reference model
     - carries the role and epoch of each hub, as the tests expect them
       to change, and checks the followed outputs. It takes the side of
       each hub from its ``pair_side_i`` strap, which a test can set to
       the same side on both

Every channel demands the same image, which depends on the cycle, so a
hub that votes correctly sends that image, and a few outputs of every
group change from cycle to cycle. Before a takeover the tests hold the
demand at the image of a chosen cycle. Outputs that the module holds
after the loss of the primary would otherwise read back de-energized
where the demand has since risen, and the readback check of the
standby would trip it. With the demand held, every change of a followed
output across a takeover is an error. The hold time is the takeover time of the
interface specification (section Channel processors and output
modules) for the configuration in force, plus 64 clocks. The tests
commit ``PAIR_CTRL`` 0x1004_0301 (readiness after 4 matched cycles) and
``PAIR_LATENCY`` equal to the link latency of 64 clocks on both hubs and
leave every other field at its reset value, which gives a takeover time
of 446,054 clocks.

The reference model reads the role, side and epoch of every SYNC frame
on channel link 0 of each hub and compares them with the sequence the
test expects. It checks on every SYNC frame that an ALONE hub shows
epoch 0 and side 0, that a PRIMARY holds a nonzero epoch of its own
side, that the epoch of a hub never falls, that two hubs never claim
PRIMARY at one epoch and that both claim PRIMARY only while the test
allows a split. An output frame may claim PRIMARY only at the role and
epoch of the SYNC frames of its hub. Every pair telegram must carry the
side of its sender, decision and trip telegrams the PRIMARY role and
status telegrams the STANDBY role.

On every reference clock the model checks the outputs that the module
drives. The image of every frame the module acts on must equal the
demand of its cycle, cycles must rise, and a trip frame, a falling
enable pair or an expired hold fails the test unless the test expects
it. Once a trip has de-energized the plant, outputs energized before
the test has acknowledged the trip fail it as a lost trip. The module
measures the takeover time from the end of the last frame it acted on
to the end of the first frame of the hub it follows next, and every
test prints the longest one and fails when it exceeds the bound.

.. list-table:: Tests (``dv/pair/tests.list``)
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``pair_cold_start``
     - both hubs leave reset together and commit pairing; A claims
       epoch 1 and latches ``TC_PAIR``, B follows at epoch 1, locks and
       becomes ready after both are acknowledged, A sends decision
       telegrams and B status telegrams only
   * - ``pair_handover``
     - a handover from A to B, then back from B to A; epochs 2 and 3,
       no trip on either hub, the release and claim counters
   * - ``pair_primary_stop``
     - the clock of A stops at a random point of a cycle; B takes over
       ready at epoch 2 without a trip, then the clock of A runs again
       and A steps down to STANDBY at epoch 2
   * - ``pair_trip_primary``
     - a software trip of A reaches B as ``TC_PAIR_PRIMARY``; the clock
       of A stops and B takes over tripped, the plant stays
       de-energized until B is acknowledged
   * - ``pair_trip_standby``
     - a software trip of B leaves the plant energized, A sees the other
       hub tripped and refuses a handover; after the acknowledge of B
       the handover goes ahead
   * - ``pair_link_split``
     - the pair link is cut both ways; B claims epoch 2 beside A at
       epoch 1 and the module follows B; when the link returns A steps
       down and becomes ready
   * - ``pair_unready_takeover``
     - the frames of one channel (seed modulo 4) are withheld from B for
       two cycles, so B is not ready; the clock of A stops, B takes over
       at epoch 2 and latches ``TC_PAIR``, and the plant de-energizes
   * - ``pair_loss_ready``
     - A is lost with B ready, at the phase of its cycle given by
       (seed - 1) mod 4 (before its decision, between the decision and
       its telegram, in its vote pass, in its output frame) and in the
       way given by (seed - 1) / 4 (clock stopped, reset held, pair link
       cut both ways); B takes over at epoch 2 without a trip and without
       an output change, except after a reset, where the enable pair of A
       de-energizes the plant and B latches ``TC_PAIR``; after a cut A
       steps down when the link returns
   * - ``pair_cable_cut``
     - the pair link alone is cut, both ways, from A to B or from B to
       A (seed 1 to 3); B claims epoch 2 ready, neither hub trips, the
       module follows B, and A steps down and becomes ready once the
       link returns
   * - ``pair_takeover_readback``
     - the link from A is cut, A is tripped by software and its clock
       stops, so its trip telegram never arrives; B latches ``TC_PAIR``
       from the readback, not ``TC_PAIR_PRIMARY``, and the plant stays
       de-energized until B is acknowledged
   * - ``pair_return_of_primary``
     - the clock of A stops and A is reset after the module follows B
       (odd seeds) or between the claim of B and its first PRIMARY
       frame (even seeds); A returns ALONE, is paired again, never
       claims and follows B at epoch 2; the early reset de-energizes
       the plant and B latches ``TC_PAIR``
   * - ``pair_handover_trip_tick``
     - A announces a handover and is tripped by software between 48
       clocks before and 80 clocks after its SYNC frame of tick h (offset
       by the seed); the handover is released or cancelled, the plant
       de-energizes within three cycles and stays so, and the PRIMARY at
       the end is tripped
   * - ``pair_handover_lost``
     - the announcing decision, the acknowledging status or the first
       release telegram (seed 1 to 3) is dropped; the first two cancel
       the handover, and in every case a PRIMARY is followed within the
       takeover time and neither hub trips
   * - ``pair_handover_release_late``
     - the release is held in the link for 1.25 cycles; B refuses it as
       late, A claims again at epoch 1, and a later software trip of A
       holds the plant de-energized while B stays STANDBY
   * - ``pair_handover_refused_loss``
     - B is tripped by software after acknowledging, refuses the
       release and A claims again; with the link from A cut, B takes over
       not ready, then is acknowledged, tripped with the link to A cut
       and stopped, and A takes over at epoch 3 tripped by ``TC_PAIR``
   * - ``pair_standby_chan_fault``
     - the frames of one channel ((seed - 1) mod 4) reach B with a
       corrupted payload for three cycles; B is not ready meanwhile,
       neither hub trips, the plant follows A, and B is ready again
       after the matched cycles
   * - ``pair_link_noise``
     - the pair link delay varies by up to 96 clocks (odd seeds) or 192
       clocks (even seeds) each way; B stays locked and ready and a
       handover moves the plant to B; then one status telegram to B is
       lost, one corrupted and one repeated, in an order the seed picks,
       and B counts each once, refuses a handover while its link is not
       OK and returns to OK; then the same three faults hit the decision
       telegrams to A, which counts each once, drops its readiness and
       regains it with no role change and no trip
   * - ``pair_reset_primary``
     - A is reset at a random point of a cycle, for up to 4,064 clocks
       (odd seeds) or for the takeover time and a cycle more (even
       seeds), with a register read in the first clock out of reset; B
       takes over at epoch 2 and latches ``TC_PAIR``, both hubs end
       tripped and the plant stays de-energized; A, enabled again,
       follows at epoch 2, and the plant is energized from B after its
       acknowledge
   * - ``pair_reset_standby``
     - B is reset at a random point of a cycle, with a register read in
       the first clock out of reset; A keeps the plant untripped, its
       pair link leaves OK and it refuses a handover; B, enabled again,
       follows at epoch 1 and becomes ready
   * - ``pair_start_together``
     - both hubs leave reset together and commit pairing up to half a
       cycle apart, A first (odd seeds) or B first (even seeds); A claims
       epoch 1 with ``TC_RESET`` and ``TC_PAIR`` latched, B follows
   * - ``pair_start_alone_a``, ``pair_start_alone_b``
     - B (or A) runs alone, claims epoch 2 (or 1) with ``TC_PAIR`` and
       drives the plant after its acknowledge; the other hub leaves reset
       8 to 12 cycles later, follows that epoch, becomes ready and takes
       the plant over by a handover
   * - ``pair_sides_misset``
     - both hubs strapped to side A (odd seeds) or side B (even seeds);
       every telegram fails its CRC, the pair link never reaches OK, both
       hubs claim the same epoch while not ready and latch ``TC_PAIR``,
       and the plant is never energized
   * - ``pair_ack_both``
     - after a software trip of A, B's acknowledge is refused for the
       present ``TC_PAIR_PRIMARY``, before A's (odd seeds) or in the same
       clocks (even seeds); only A's acknowledge energizes the plant, B
       stays tripped and not ready until its own acknowledge
   * - ``pair_commit``
     - a core bank commit (``POSTTRIP_RECORDS``) on both hubs; odd seeds:
       B before A, both together and B after A swap at the boundary of
       one cycle, B not ready while its bank differs, and a commit that A
       never makes rejected on B after 16 boundaries while B stays ready;
       even seeds: the decision telegram that announces A's swap is
       dropped and B still swaps later, then different commits leave B
       not ready until its bank is rejected and it commits A's
   * - ``pair_tick_error``
     - B's ``PAIR_TICK_ERROR`` and ``PAIR_TICK_CORR`` are read once a
       cycle for 48 cycles, without (odd seeds) or with 128 clocks of
       link jitter (even seeds); B stays locked, every error is within
       ``PAIR_LOCK``, and without jitter the mean correction takes out
       the 6.4 clocks of drift a cycle within 1.5 clocks

The tests run only in ``make regress`` (``run/pair/<test>:<seed>``),
and ``make test-one T=<test>`` runs one of them. No paired run is in the
CI set yet, because the simulator's front end took over 40 minutes of
processor time on the paired bench with the tests of link faults,
resets, starts and the peer link merged (known issue
``pair_bench_build``). A run takes about 5 s of
processor time per safety cycle and 170 s to 210 s in all.

.. list-table:: Takeover times measured by the output module
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Clocks
     - Tests
   * - handover
     - 128,002 to 128,014
     - ``pair_handover``, ``pair_trip_standby``
   * - stopped clock of the primary
     - 320,031 to 320,033
     - ``pair_primary_stop``, ``pair_trip_primary``,
       ``pair_unready_takeover``
   * - split, the old primary still sending
     - 0
     - ``pair_link_split``, ``pair_cable_cut``, ``pair_loss_ready``
       (link cut)
   * - loss of the primary with a ready standby, by a stopped clock or
       a held reset
     - 320,032 to 320,033
     - ``pair_loss_ready``, ``pair_return_of_primary``
   * - loss of the primary after its trip frame
     - 260,237 to 271,843
     - ``pair_takeover_readback``, ``pair_handover_refused_loss``
   * - release refused or held, the released hub claims again
     - 192,000 to 320,000
     - ``pair_handover_refused_loss``, ``pair_handover_release_late``

A handover leaves the module without a PRIMARY frame for two cycles,
the cycle of the release and the settling cycle of the claimant. After
a stopped clock the standby claims at its first tick after the pair
watchdog expires and settles one cycle later. Every measured time stays
below the bound of 446,054 clocks. In a split the module changes to the
higher epoch on the first frame of the claimant, while the old primary
still sends, so no gap is measured.

On the tree that first carried the pairing units, ``pair_primary_stop``
failed at seed 2. The returning side A, whose ticks were not yet
corrected, sent its SYNC frames more than 1,600 clocks ahead of those of
side B, and the channel model followed them and sent its cycle frames
before the window of side B opened, so side B isolated every channel
and tripped. The channel model now waits for a PRIMARY claim and times
its frames from the SYNC frame it follows, as the rules for channel
processors require, and the test passes. ``pair_handover_trip_tick``,
``pair_handover_lost`` at seeds 1 and 3 and
``pair_handover_refused_loss`` fail and are listed in the known issues
with their cases. The loss, corruption,
repetition and jitter knobs of the pair link model are used by no
listed test yet.

Safety peer link of a pair
~~~~~~~~~~~~~~~~~~~~~~~~~~

The peer ports of both hubs are wired to one remote solver model
(``dv/pair/ery_pb_peer.sv``), which stands for the solver at the far
end of the safety peer link. A switch in the model takes the
``peer_tx`` telegrams of both hubs whole, one port per hub, and
delivers them in order of arrival to the remote after 640 clocks. A
telegram cut by a reset never leaves its port. The remote sends one
telegram every 41,003 reference clocks, and the switch gives a copy to
the ``peer_rx`` port of each hub after 640 clocks. The copies for a hub
in reset are dropped.

The remote keeps the link state that its own receiver would have, with
the rules of the interface specification (section Safety peer link):
STARTUP to OK after three consecutive valid telegrams and a restart of
its round-trip watchdog on an echo, FAILED on an invalid telegram or an
expiry. It checks every telegram it takes, in this order: the length,
the CRC-32P4 under the hubs' sending ID, the type and the epoch, where
a higher epoch relearns the sequence and is counted and a lower epoch
is dropped and counted, then the sequence number. It also checks that
the header carries an epoch of the sender's own side and its
reserved bits as 0, that a sender that has shown OK keeps showing it,
that the echo is a number the remote sent, never falls and covers
every telegram the sending hub took more than 16 clocks before it
started, that the cross-trip words are 0 from a tripped sender and
equal the held demand of ``TX_GROUP0`` and ``TX_GROUP1`` otherwise,
and that telegrams arrive at least 32,000 clocks apart, so that two
hubs never send together. Any invalid telegram, expiry or change of
the remote's link away from OK fails the test.

The tests commit the peer link while the pair runs, first enabled with
the loss ignored and then, once the link is OK at both ends, with
``PEER_CTRL`` 0x0000_0303 (trip on loss) and a map whose entry 0
de-energizes group 5 while the link is not OK. Entry 1 is disabled and
its word carries 0x5A5A_F00F, so it shows only in ``PEER_HELD1``. The
remote energizes every output of word 0. ``PEER_WDOG`` is 20,000 us on
both hubs and in the remote, more than the takeover time, because a
standby sends nothing and its round-trip watchdog is not restarted
between its last mirror load and the first telegram it sends as the
new primary. From the held demand on, a monitor of the test fails on
any change of the followed outputs unless a trip is expected.

.. list-table:: Peer link tests (``dv/pair/tests.list``)
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``pair_peer_ready``
     - for 24 cycles with the link up, B stays ready and untripped
       without ``TC_PEER``, mirrors the state OK and the primary's next
       sequence number within one, counts the remote's telegrams and
       sends none; both hubs show the applied and held words and no
       receive fault
   * - ``pair_peer_handover``
     - a handover from A to B and back; the remote relearns once at
       each new epoch (2, then 3) without leaving OK, the released hub
       sends no further telegram, and both hubs keep the link OK,
       ``TC_PEER`` absent and the applied and held words
   * - ``pair_peer_primary_loss``
     - seed 1 stops the clock of A, seed 2 holds its reset. B takes
       over at epoch 2 and continues the link from the mirrored state,
       so the remote relearns once and stays OK. After the stopped
       clock no output changes and B stays untripped with one ready
       takeover. After the reset the plant de-energizes, B latches
       ``TC_PAIR`` from the readback of its next frame while still
       STANDBY, so its takeover counts as one while not ready, and the
       outputs return only after its acknowledge

Every run of these tests passes on this tree, and none of the four
runs found a fault of the RTL.

The tests of link noise, resets, starts, mis-set sides, acknowledges,
commits and the tick error were run at seed 1 on the tree of their
commit, with the results below. The other listed seeds, and
``pair_start_alone_b``, have not been run to their end yet.

.. list-table:: Results of the added tests (seed 1)
   :header-rows: 1
   :widths: 24 12 64

   * - Test
     - Result
     - Figures and findings
   * - ``pair_commit``
     - pass
     - B swaps 3 clocks after A in the same cycle, the commit that A
       never makes is rejected 16.01 cycles (1,024,696 clocks) after the
       request with 15 boundaries shown waited, and B stays ready
   * - ``pair_ack_both``
     - pass
     - B's confirm refused with ``STATUS`` 0x291, A's taken with 0x90
   * - ``pair_link_noise``
     - fail
     - the three faults on the status telegrams pass; one corrupted
       decision telegram to the ready standby A makes A take over 2.9
       cycles later while not ready, beside B, and trip the plant
       (known issue)
   * - ``pair_reset_primary``
     - fail
     - B takes over 320,032 clocks after the last frame of A and both
       hubs end tripped, as specified; the returning A does not lock
       within 30 cycles at a ``PAIR_SLEW`` of 64 (known issue, a test
       weakness)
   * - ``pair_reset_standby``
     - fail
     - A's link leaves OK and A refuses a handover, but A trips one
       cycle after the returning B takes its cycle number, probably
       through the channel models' choice of B's SYNC frames (known
       issue)
   * - ``pair_sides_misset``
     - pass
     - both hubs strapped to side A claim PRIMARY/1 in cycle 5, 26
       clocks apart, both show the link FAILED (``PAIR_STATUS`` 0xC1),
       count CRC failures and no valid telegram, latch ``TC_PAIR``, and
       the plant is never energized
   * - ``pair_start_alone_a``
     - fail
     - B joins 8 cycles after A's claim and follows at epoch 1 without
       a trip of A, but is not ready within 30 cycles, so the handover
       is refused (known issue)
   * - ``pair_start_together``
     - pass
     - B commits pairing 23,889 clocks after A, and A claims epoch 1
   * - ``pair_tick_error``
     - pass
     - over 48 cycles without jitter the tick error is -7 to -6 clocks
       (mean -6.40, standard deviation 0.49) against a lock range of
       256, and the mean correction is -6.40 clocks, the drift of 100
       ppm over a cycle of 64,000 clocks
