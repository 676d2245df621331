Design review
=============

The architecture was reviewed before design work by reviewers who had
only the requirements and the plan, and again later by a second reading
of the plan against the requirements, and the changes made after the
second landing were read once more (DR-17 to DR-22). The plan of the safety peer link
was reviewed in the same way (DR-23 to DR-27), and so were the exchange
of the health manager's bank with its live registers (DR-31) and the
hot-standby pairing (DR-28 to DR-30 and DR-32). Each
finding below is a case that failed on the plan, with its fix. The last column names the test that
shows the case now passes, or says why there is none yet. Tests are in
``dv/top/tests*.list`` unless marked as unit tests. Whether each has
passed is recorded in the known-issues list of the verification
document.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Skew between the channels' raw input sampling made healthy state
       hashes differ, and a lone hash dissenter was isolated.
     - major
     - SYNC k carries the agreed inputs and analog values of cycle k-2,
       and channels compute from that alone.
     - ``dr1_skew``
   * - DR-2
     - In 1oo2 a one-off demand difference made both channels SUSPECT,
       and resync needed two ACTIVE channels, so no channel could
       rejoin.
     - major
     - The healthy pair is any two voting channels with equal hashes.
       Nothing is attributed with two voting channels, so the difference
       raises an alarm only.
     - ``dr2_1oo2`` (no attribution in 1oo2); the rejoin half has no
       directed test yet, unit test ``resync`` takes SUSPECT donors
   * - DR-3
     - A configuration swap at the tick changed a table under a running
       configuration CRC job.
     - major
     - Commits act at the configuration boundary, before idle time, and
       timing registers act from the next tick.
     - ``commit`` (swap at the boundary), ``diag_cfg_crc`` (commit while
       a configuration CRC job is due)
   * - DR-4
     - The resync forwarding FIFO overflowed under ordinary
       backpressure on the rejoiner's link.
     - major
     - Credit-paced chunks of at most 256 words through a two-chunk
       buffer.
     - ``resync_full``, unit test ``resync`` (64 KiB with 50%
       backpressure)
   * - DR-5
     - Output pulse tests could not fit in idle time.
     - major
     - The pulse command rides in the next output frame and its result
       returns in the readback.
     - ``diag_pulse`` (a pulse job every cycle for 50 cycles), ``readback``
   * - DR-6
     - Two different wrong hashes in one cycle were never attributed.
     - critical
     - Every channel outside the majority group is attributed, and no
       majority among three or more trips.
     - ``two_faults``, ``hash_split``
   * - DR-7
     - A channel whose frame failed stayed in the compare set with a
       stale hash and hid another channel's fault.
     - critical
     - Failed channels are left out of every comparison, and their ECC
       errors do not trip.
     - ``two_faults``
   * - DR-8
     - The acknowledge could release before the trip frame was taken,
       and the module re-energized from a stale frame.
     - critical
     - Enables and a zero image within 64 clocks of the cause, and the
       release needs the trip frame accepted.
     - ``trip_hold``, ``trip_watchdog``
   * - DR-9
     - A SUSPECT channel alone could de-energize a 1oo2-trip group.
     - critical
     - The case holds, and is the configured behaviour of a 1oo2-trip
       group, which acts on one voting channel's demand in the safe
       direction. The plan's fix of leaving the dissenter out of the
       vote was withdrawn, see R-1.
     - ``group_1oo2``
   * - DR-10
     - Never-written image banks read as uncorrectable and tripped for
       ever.
     - major
     - Every RAM is cleared to valid codewords after reset, and a
       failed channel's bank is never read.
     - ``dr10_silent``
   * - DR-11
     - Probation could finish in 1oo1 and stop the degraded timer.
     - critical
     - A probation cycle counts only against two agreeing voting
       channels.
     - ``dr11_probation``
   * - DR-12
     - A march job stopped at its budget left a live word inverted.
     - critical
     - Jobs work in steps and check the budget before each.
     - ``diag_march``, unit test ``march`` (budgets ending at every
       offset inside a step)
   * - DR-13
     - The diagnostic port could supply a step of the trip acknowledge.
     - critical
     - Both steps are APB only, and port writes to them are refused.
     - ``port_safety`` (refused writes also recorded), unit tests
       ``diag_port`` and ``regfile``
   * - DR-14
     - The keystream FIFO reused keystream across IV changes and
       one-sided resets.
     - major
     - Flush by handshake, hold empty while either side is in reset,
       and mark the first word of a new IV.
     - ``port_trng``, ``port_reset``, ``port_reset_session`` (system
       reset during an encrypted shift with frames in flight),
       ``port_tap_reset_run``, ``port_flush_tap_reset``,
       ``port_power_up``, unit test ``diag_port``
   * - DR-15
     - A donor stalling mid-transfer left the rejoiner's link inside a
       frame.
     - major
     - A chunk is forwarded only once it has arrived whole with a good
       CRC.
     - ``resync_donor_fail`` (stall, CRC error and isolation of the
       donor), ``resync_cex``, unit test ``resync``
   * - DR-16
     - A reset during the frame burst isolated every channel for good.
     - major
     - Receivers discard up to the first ``tlast`` after reset, start-up
       probation restarts instead of isolating, and software can
       restart while tripped.
     - ``reset_traffic``
   * - DR-17
     - A self-test running across the tick exposed pattern states to
       the SYNC builder, the resync engine and the acknowledge.
     - major
     - While a test runs, while the copies restore their live state
       and for one clock after, the live consumers read the results
       latched at the decision, and a test result never reaches them.
     - ``dr17_selftest_tick``
   * - DR-18
     - A TAP reset in the clocks after the clk side took a write request
       could change its payload or fire a phantom access.
     - major
     - A TCK-side reset clears control flops only, the clk end sees it
       through a synchronizer, and the specification states which access
       in flight completes.
     - ``port_trst_sweep`` (TRST at each clk offset around a port
       write), unit test ``diag_port``
   * - DR-19
     - Next-state logic behind registers held during self-test was
       unobservable, so its stuck-at faults could not be detected.
     - major
     - The comparator also sees each copy's next-state vector.
     - ``make stuck-at``, unit test ``selftest``
   * - DR-20
     - A pattern loading an unused state code could make two separately
       synthesized copies differ and trip a fault-free chip.
     - major
     - One table for both copies, no don't-cares in the voter and
       health manager, patterns on defined codes only.
     - ``make stuck-at`` (fault-free simulation of both synthesized
       copies over the whole table)
   * - DR-21
     - A system reset would have reset the TAP controller, so a probe's
       TMS sequence lost its place.
     - minor
     - ``rst_ni`` resets only the TCK side of the port, and the TAP
       controller and instruction register stay on ``trst_ni`` and TMS.
     - ``port_idcode_reset``
   * - DR-22
     - A double-bit error in a buffered resync chunk only aborted the
       resync, while every uncorrectable error must de-energize.
     - minor
     - It latches ``TC_ECC``, ends the resync with code 10, and the
       forwarded frame ends with an inverted CRC.
     - ``resync_buffer_ecc``, unit test ``resync``
   * - DR-23
     - Two solvers that map groups onto each other held each other
       de-energized for good: both start tripped and send zeros, and
       after each acknowledge each side sends its group after the peer
       AND, which is still 0.
     - critical
     - The telegram carries the local groups as the local channels voted
       them, before the peer AND, and zero while tripped. Both voter
       copies present that word as a compared output.
     - ``peer_mutual``
   * - DR-24
     - A peer demand shorter than the local cycle was lost: with the
       peer at 1 ms and the block at 100 ms, only the newest telegram
       was sampled at the vote pass.
     - critical
     - Each received word is held as the AND of every valid telegram
       since the last vote pass, and the pass samples and restarts it.
     - ``peer_short_demand``
   * - DR-25
     - Link loss tripped only on the edge from OK to FAILED, so a peer
       off at power-up never tripped, and a cut link could be
       acknowledged while still FAILED.
     - critical
     - Link loss is a level trip cause, present while the link is
       enabled, set to trip and not OK, STARTUP included.
     - ``peer_silent``, ``peer_cut``
   * - DR-26
     - Delay was not detected: a queue held every telegram just under
       the gap limit, CRC and sequence stayed good, and applied words
       grew seconds old.
     - major
     - Each telegram echoes the newest sequence number received, and
       the watchdog times the round trip from a marked telegram to a
       valid echo of it.
     - ``peer_delay_queue`` (expiry, and the age bound over a random
       delay)
   * - DR-27
     - A babbling peer link flooded the event recorder: each short
       telegram moved STARTUP to FAILED with a record and restart was
       immediate, so trip and mode records were dropped.
     - major
     - A record only when the link state changes, every invalid
       telegram counted, and automatic restart at most once per local
       cycle, at the configuration boundary.
     - ``peer_babble``
   * - DR-28
     - The primary announced a handover for the next tick, then a
       software trip reached it just before the tick. The short trip
       telegram arrived after the standby's tick, the standby claimed
       PRIMARY untripped with the next epoch, and the modules followed
       it and energized again. With the announcing telegram lost, the
       primary stepped down and nobody claimed.
     - critical
     - A two-phase handover. The standby acknowledges the announced
       cycle, the primary sends a release with its tripped flag and
       repeats it until the claim appears, the standby claims only on a
       valid release and trips if the release shows a trip, and a trip
       before the release or a missing acknowledgement cancels the
       handover. A released hub claims again at its own epoch when the
       standby refuses or its watchdog expires.
     - unit tests ``handover_trip_tick``, ``release_lost``,
       ``ack_lost`` and ``standby_claim`` (``dv/unit/pair_ctrl``); in
       the paired bench ``pair_handover``, ``pair_handover_release_late``
       and ``pair_handover_lost`` seed 2 pass, while
       ``pair_handover_trip_tick``, ``pair_handover_lost`` seeds 1 and 3
       and ``pair_handover_refused_loss`` fail (known issues)
   * - DR-29
     - The standby's peer link never sent, so its round-trip watchdog
       expired and its peer loss cause tripped it. After a handover the
       new primary's peer link restarted in STARTUP, de-energized the
       groups mapped to trip while not OK, and its new sequence numbers
       failed the remote solver's check.
     - critical
     - The decision telegram carries the primary's peer link state,
       next sequence number, watchdog mark and count and held words.
       The standby mirrors them with its own loss cause masked and goes
       on from them at a takeover. Peer telegrams carry the pair epoch,
       and a receiver relearns the sequence number without leaving OK
       on a valid telegram with a higher epoch.
     - ``pair_peer_ready``, ``pair_peer_handover`` and
       ``pair_peer_primary_loss`` of the paired bench
       (``dv/pair/tests.list``)
   * - DR-30
     - The primary was lost after its decision telegram of cycle k. The
       standby's cycle k+1 voted alone and did not match, so at the
       takeover it was not ready and tripped. A cut pair cable alone
       tripped a healthy plant the same way.
     - major
     - Readiness is judged at each valid decision telegram and holds
       between them. A standby, and a new primary until its claim has
       settled, latches a pair trip when the readback shows an output
       de-energized that its own vote energizes.
     - unit tests ``takeover_readback``, ``return_of_primary``,
       ``watchdog_phase`` and ``readback_trip`` (``dv/unit/pair_ctrl``);
       ``pair_loss_ready`` (seeds 1, 3, 6 and 11 of its twelve phases and
       ways of loss), ``pair_cable_cut``, ``pair_takeover_readback``,
       ``pair_return_of_primary`` and ``pair_primary_stop`` of the paired
       bench
   * - DR-31
     - A glitch of the shared exchange control dropped the second
       exchange of a pair in both copies. The next test decision
       overwrote the saved state, the closing exchange restored a test
       state (four ACTIVE channels in 2oo4 after 1oo1), and the copies
       still agreed, so isolated channels voted again without resync.
     - critical
     - Each copy decodes the exchange and commit controls and presents
       them to the comparator (copy B complemented). On the clock after
       the closing exchange the restored channel states, mode and
       degraded timer of copy A are compared with the results held since
       the decision, and a difference trips (``TC_DUP``).
     - ``selftest_restore``, planted fault M067 (the second exchange of
       every pair dropped in both copies)
   * - DR-32
     - The primary committed at boundary 101 and announced it once. The
       standby's software asked for the same commit in cycle 102, the
       CRC was never announced again, so the standby's bank stayed
       locked and the standby never became ready.
     - critical (hang)
     - Every decision telegram carries the primary's committed CRCs.
       The standby swaps at the first boundary where the committed CRC
       equals its pending one and rejects a pending bank that finds no
       match within a register-set number of boundaries, which unlocks
       it.
     - ``dv/pair`` test ``pair_commit`` (seed 1: the standby's commit
       before, with and after the primary's, and one the primary never
       makes, passes; seed 2: the announcing telegram lost, and
       mismatched commits, not run yet); unit tests ``commit`` and
       ``commit_wait`` (``dv/unit/pair_ctrl``)
   * - R-1
     - Leaving a demand dissenter out of the vote disabled 1oo2-trip
       groups and lost a valid 2oo4 trip (A and B demand output 5, A
       alone also demands output 900).
     - critical
     - A SUSPECT dissenter stays in the vote until persistence isolates
       it. Alone it can neither make nor block a two-channel quorum.
     - ``group_1oo2``, ``cmp_faults``
   * - R-2
     - Three or four mutually different hashes caused neither isolation
       nor a trip, and the healthy channel was later isolated.
     - critical
     - Three or more voting hashes with no majority group trip.
     - ``hash_split`` (two against two, and three different hashes)
   * - R-3
     - "Nearer the trip setpoint" read as a distance missed trips with
       two outliers past the setpoint.
     - critical
     - Of two candidates the one nearer the trip is taken, the larger
       for a high trip and the smaller for a low trip.
     - ``analog_outliers``
   * - R-4
     - The agreed input image included a channel isolated in the same
       cycle.
     - major
     - The agreed data is formed in a pass after the decision, from the
       new voting set.
     - ``r4_agreed_after_decision``
   * - R-5
     - After a 1oo1 timeout the trip could not be cleared and repaired
       channels could not rejoin.
     - major
     - Restart while tripped sends every channel to start-up probation,
       voting or not, and start-up ends only when two channels have 16
       clean cycles.
     - ``restart``, ``degraded``
   * - R-6
     - A shadow bank could be changed between its CRC check and its
       swap.
     - major
     - The bank is locked from the commit request to its swap or
       rejection, and writes to it fail.
     - ``commit`` (write during the check fails)
