Erythrite-ESD architecture
==========================

The block is a pipeline that runs once per safety cycle. Four receivers
write the channel frames of cycle k into one bank of their image stores
while the evaluation of cycle k-1 reads the other bank. A sequencer
starts the evaluation when every expected frame has ended or the window
closes, and drives one sweep engine through three passes over the
banks. The comparers, the cross-check and the analog selector listen to
the sweep. The health managers decide between the first and the second
pass, and the voters and the output controller work on the third. Every
unit runs on ``clk_i`` except the TAP, which runs on ``tck_i``.

.. code-block:: text

   ch_rx[0..3] --> chan_rx --> image_store (2 banks) --+
                                                       |
                        cycle_seq --> sweep <----------+
                                        |
           +-------------+--------------+--------------+
           |             |              |              |
        compare       xcheck       analog_sel       voter A/B --> out_ctrl --> om_tx
           |             |              |              ^              ^
           +------> health A/B <--------+              |              |
                         |       agreed_store <--------+        safe_state --> out_enable
                         |            |
                         +--------> chan_tx --> ch_tx[0..3]

   regfile (APB4) : configuration banks, commands, status, analog and job tables,
                    unit windows (resync, diag_sched, soe, proof_track, diag_port,
                    peer_link, pair_ctrl)
   resync         : side streams of chan_rx -> chunk buffer -> chan_tx command ports
   diag_sched     : selftest, march, cfg_crc, loopback and pulse jobs in idle time
                    -> proof_track; events of every unit -> soe
   diag_port      : TAP on tck_i, Trivium keystream, register access over the port
   peer_link      : peer_rx/peer_tx through telegram_rx, telegram_tx, link_state
   pair_ctrl      : pair_rx/pair_tx through the same three units; role, epoch,
                    takeover, handover; loads health A/B, analog_sel, vote words

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Unit
     - Count
     - Function
   * - ``ery_chan_rx``
     - 4
     - frame parse, CRC-32C, header and window checks, image writes,
       per-cycle verdict, STATE and LOOPBACK side stream
   * - ``ery_image_store``
     - 4
     - two banks of 226 words with SECDED, receiver write port, sweep
       read port, raw test port
   * - ``ery_cycle_seq``
     - 1
     - cycle timer with tick correction and cycle load, windows,
       evaluation start, pass sequence with the vote pass hold,
       configuration boundary, latency measurement, timebase
   * - ``ery_sweep``
     - 1
     - lockstep reads of the four banks, one word address per clock
   * - ``ery_compare``
     - 1
     - state hash majority, demand dissenters, majority match
   * - ``ery_xcheck``
     - 1
     - input cross-check with filter counters, agreed input image
   * - ``ery_analog_sel``
     - 1
     - analog selection, deviation filters, trip comparison, group trips,
       agreed analog values
   * - ``ery_agreed_store``
     - 1
     - agreed data of the last four evaluations, shared read port
   * - ``ery_chan_tx``
     - 4
     - SYNC frames and command frames towards the channels
   * - ``ery_health``
     - 2
     - channel states, mode, degraded timer, health trip requests
   * - ``ery_voter``
     - 2
     - 32 outputs per clock
   * - ``ery_dup_cmp``
     - 1
     - compares every output and the next-state vectors of the two
       copies of health manager and voter every clock
   * - ``ery_out_ctrl``
     - 1
     - output image, output and trip frames, ``ery_out_pulse``, which
       chooses the pulse test of each per-cycle frame and runs the pulse
       command of a diagnostics job, ``ery_out_readback``, which holds
       the last frame sent whole with the trip flag and the last one
       without it and compares each readback frame with the one that
       has its trip flag, and ``ery_out_events``, which queues the
       output-change and readback records
   * - ``ery_safe_state``
     - 1
     - trip latch, watchdog, acknowledge, maintenance, enable pair
   * - ``ery_regfile``
     - 1
     - APB4 slave, configuration banks and commits, analog and job
       tables, commands, interrupts, unit register windows
   * - ``ery_resync``
     - 1
     - resync engine: queue, donor choice, credits, chunk intake and
       forwarding through a two-chunk buffer, CRC-64 check, markers,
       counters
   * - ``ery_diag_sched``
     - 1
     - job table sweep, due marking, dispatch in idle time within the
       budget, overruns, results and plan towards the tracker
   * - ``ery_selftest``
     - 1
     - self-test patterns into the test ports of both voter and health
       manager copies
   * - ``ery_march``
     - 1
     - march slices over every RAM through the owners' test ports
   * - ``ery_cfg_crc``
     - 1
     - CRC-32C of an active configuration bank against its commit
   * - ``ery_loopback``
     - 1
     - loopback patterns and echo checks for the four links
   * - ``ery_proof_track``
     - 1
     - per job and channel results, weighted coverage, overdue set,
       proof-test record
   * - ``ery_soe``
     - 1
     - event FIFO, timestamps, 4,096-record ring, trip freeze
   * - ``ery_peer_link``
     - 1
     - safety peer link: the safety layer units below, held and applied
       words, peer trip words, telegram contents, counters, state
       change records, register window; the mirror of the primary's
       state on a paired standby
   * - ``ery_safety_rx``
     - 2
     - safety layer receiver of the peer and pair links: framing with
       the length of the telegram type, CRC-32P4 under the expected ID,
       length, CRC and type verdict
   * - ``ery_safety_tx``
     - 2
     - safety layer transmitter: type code and length per telegram,
       sequence number of started telegrams, echo, CRC-32P4 from the
       sending ID, one waiting telegram that a newer one replaces, body
       words read by slot and index from the user, mirror load of the
       next sequence number
   * - ``ery_safety_state``
     - 2
     - safety layer link state: configuration and restart events,
       sequence check with relearn, round-trip watchdog with its mark,
       link states, acting verdict, mirror load of the state, mark and
       watchdog count
   * - ``ery_pair_ctrl``
     - 1
     - hot-standby pairing: role, epoch, pair watchdog, takeover,
       handover, settling and pair trip causes (``ery_pair_role``),
       decision telegram store, match point, loads, readiness, tick
       error and correction, commit gating
       (``ery_pair_track``), register window, counters and ``EV_PAIR``
       records (``ery_pair_regs``), telegram build and body slots
   * - ``ery_diag_port``
     - 1
     - secured diagnostic port: ``ery_tap`` on TCK, ``ery_trivium``,
       the keystream FIFO and ``ery_dap_bridge`` on ``clk_i``

Per-cycle timeline
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Clocks
   * - tick k
     - SYNC k leaves on every link, with the agreed data of cycle k-2
   * - window k
     - frames of cycle k are written into bank k mod 2
   * - evaluation start
     - last expected frame ended, or the clock after window close
   * - compare pass
     - 226 addresses, plus pipeline depth
   * - health decision
     - at most 16 clocks
   * - agreed pass
     - 192 addresses, plus pipeline depth
   * - vote pass
     - 32 addresses; the output frame starts with it
   * - configuration boundary
     - after the last vote word
   * - job table sweep
     - 128 entries, one read per clock, the last taken in 131 clocks
       after the boundary
   * - idle time
     - from the boundary to the opening of window k+1, with jobs
       dispatched after the sweep

The three passes take about 450 address clocks plus the pipeline
depths of the consumers, against the 1,024 clocks allowed from
evaluation start to the first beat of the output frame.

Internal interfaces
-------------------

The sequencer pulses ``sweep_start`` with the pass held. The sweep
reads the banks of the read set one address per clock and hands each
address on as one ``sweep_word_t`` (pass, address, four data words,
uncorrectable flags, last). The read set is the compare set in the
compare pass and the new voting set afterwards, and channels outside
it read as zero. Each consumer pulses ``done`` once it has processed
the last word of a pass, and the sequencer waits for every consumer of
the pass before it goes on. Results hold from ``done`` until the same
pass of the next evaluation.

The health decision samples its inputs on the clock of ``decide`` and
takes the pending software commands in that same clock, so a command
written on any later clock waits for the next decision. Its outputs
change once, with ``decide_done``, within 16 clocks.

The voters take one vote word per clock and answer two clocks later.
The output controller stores the 32 image words and streams the frame
from them, so backpressure on the output link never stalls the sweep.
The next vote pass can overwrite those words while the module still
holds the end beat of a frame. The readback unit therefore copies the
image of a frame without the trip flag on the clock on which its end
beat is generated, and that copy becomes the readback basis once the
frame is sent whole.

The peer link samples its held words on ``vote_start`` and answers
each vote word combinationally with the peer trip word of its group
(``vote_peer_trip``, 1 de-energizes), which the top puts into the
voters' ``vote_in_t`` beside the analog group trip. Each voter copy
returns the group's word before and after that AND
(``vote_out_t.local_energize`` and ``energize``), and the comparator
checks both. The transmitter captures the ``local_energize`` words of
its two groups from copy A, with copy A's valid masked during a voter
test as toward the output controller, and builds the telegram on
``cfg_boundary``. Its configuration is a ``peer_cfg_t`` formed from the
active core bank, and a change in it shows on the clock after
``cfg_boundary``.

.. list-table:: ``ery_peer_link`` ports
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Function
   * - ``s_tvalid_i``, ``s_tready_o``, ``s_tdata_i``, ``s_tlast_i``
     - in
     - ``peer_rx`` stream
   * - ``m_tvalid_o``, ``m_tready_i``, ``m_tdata_o``, ``m_tlast_o``
     - out
     - ``peer_tx`` stream
   * - ``cfg_i``
     - in
     - ``peer_cfg_t`` of the active core bank
   * - ``cfg_boundary_i``, ``us_tick_i``, ``vote_start_i``
     - in
     - configuration boundary, microsecond tick, vote pass start
   * - ``vote_group_i``, ``vote_peer_trip_o``
     - in, out
     - group of the vote word on this clock, its peer trip word
   * - ``local_valid_i``, ``local_i``
     - in
     - copy A's ``vote_out_t``, valid masked during a voter test
   * - ``tripped_i``, ``mode_i``
     - in
     - system tripped, system mode
   * - ``win_req_i``, ``win_rsp_o``
     - in, out
     - peer link register window, ``PEER_CMD`` included
   * - ``trip_o``
     - out
     - ``TC_PEER`` present
   * - ``event_valid_o``, ``event_o``
     - out
     - ``EV_PEER`` offer, an ``event_req_t``
   * - ``state_change_o``
     - out
     - pulse on a link state change, ``IRQ_STATUS`` bit 14
   * - ``role_i``, ``epoch_i``
     - in
     - pairing role and epoch, the epoch's low byte into the header
   * - ``mirror_load_i``, ``mirror_i``, ``mirror_o``
     - in, in, out
     - ``peer_mirror_t`` (state, next sequence number, mark and its
       flag, watchdog count, held words) loaded on a standby and given
       for the decision telegram
   * - ``applied_override_valid_i``, ``applied_override_i``,
       ``applied_o``
     - in, in, out
     - the primary's applied words for this vote pass, the unit's own
       applied words

The safety layer of the peer link is made of three units that any
black-channel link can instance with telegram types of its own. Each
takes the number of types, the length of the longest telegram
(``MaxWords``), and a header code and a length in words for each type
(``TypeCodes``, ``TypeWords``). The peer link has one type, code 0x31
of six words (``PeerTypeCodes``, ``PeerTypeWords``). Every telegram
opens with the header, whose bits 31:24 hold the code, the sequence
number and the echo, and closes with the CRC, so a type has at least
four words and the words between are its body.

The receiver takes the length of a telegram from the code in its
header beat. A code of no type is framed with the length of the first
type, so it is reported as a type error when it has that length and as
a length error otherwise. The link state unit adds the sequence check
to the receiver's verdict and takes a decided telegram as valid or
invalid. The peer link keeps the counters, the records and the window,
because their layout differs from link to link, and it builds the
header below the code.

.. list-table:: Safety layer signals
   :header-rows: 1
   :widths: 30 18 52

   * - Signal
     - From, to
     - Function
   * - ``done``, ``reason``, ``type``, ``words``
     - receiver, link
     - a whole telegram ended and was kept, with its length, CRC and
       type verdict, type index and words without the CRC, all read on
       the clock of ``done``
   * - ``relink``
     - link state, receiver
     - a telegram in progress is dropped without a verdict
   * - ``take_valid``, ``take_invalid``, ``reason``
     - link state, link
     - verdict of a decided telegram, with the sequence check
   * - ``state``, ``state_next``, ``expiry``
     - link state, link
     - link state, its value on the next clock, watchdog expiry
   * - ``take_acting``
     - link state, link
     - the valid telegram of ``take_valid`` acts
   * - ``build``, ``build_type``, ``header``, ``echo``
     - link, transmitter
     - a new telegram of a type and its header below the code, sent at
       once or after the one in flight
   * - ``build_slot``
     - transmitter, link
     - body slot that a build on this clock gets
   * - ``body_slot``, ``body_index``, ``body_word``
     - transmitter, link, and back
     - body word read on this clock and its value
   * - ``load``, ``load_seq``
     - transmitter, link state
     - a telegram starts with this sequence number, which the
       round-trip watchdog can take as its mark
   * - ``mirror_load``, ``mirror``
     - link, transmitter and link state
     - mirrored link state, mark, watchdog count and next sequence
       number, which replace the unit's own on this clock

The four transmitters request agreed words through a round-robin read
port of the agreed store. Each keeps a small FIFO filled ahead of its
link.

The scheduler reads the active job table through a read port of the
register file, which answers in the order of the reads, two clocks
after each read is taken. While a march step holds the table or the
RAM is cleared after reset, reads wait in a queue of
``JobReadsInFlight`` (4) entries. The scheduler never has more reads
outstanding than that, and during the sweep it issues a read on every
clock that allows one. It counts the answers to know the entry of
each. Every answer of the sweep gives one plan entry to the proof-test
tracker, whose 16-entry plan queue takes one entry per clock except
while a result is written back.

The tracker forms a sweep result in two passes over its single-port
RAM. The home pass reads the home entry of each plan entry as it
arrives and adds up the weights and the overdue set. The sum pass then
reads all 512 entries for the count sums, and the record CRC follows.
The two passes of one sweep take about 660 clocks, longer than the
shortest spacing of two configuration boundaries (one evaluation,
about 476 clocks). The home pass therefore has a register set of its
own and may run during the sum pass of the previous sweep, taking the
RAM port first. The done entry of a sweep waits at the head of the
plan queue until the previous sum pass has published, and then hands
the home pass result to the sum pass. Close boundaries come only in
pairs, because the evaluation after such a pair cannot start before
the next tick, so at most one sweep waits and the queue holds only its
done entry.

Safety layer of the pair link. ``ery_pair_ctrl`` instances its own
``ery_safety_rx``, ``ery_safety_tx`` and ``ery_safety_state`` with the
four pair telegram types (``PairTypes``, ``PairTypeCodes``,
``PairTypeWords``, ``MaxWords`` = ``PairTelegramWords`` = 34). Both
links use the same units and the same ports, and the peer link ties
the mirror load low until the pairing is integrated. Both units take
the code and the length of a type from the tables with the package
function ``safety_type_byte``.

The transmitter keeps the type, header, echo and sequence number of
the telegram being sent and of the one waiting, but no body words. The
user keeps each built body in one of two slots and writes slot s only
on a build clock with ``build_slot_o`` = s, so a body stays unchanged
from its build until it has been sent whole or replaced. A 34-word
decision telegram therefore has a single copy of its body. The
transmitter reads one body word per clock through ``body_slot_o`` and
``body_index_o`` and takes ``body_word_i`` on the same clock, so the
read must be combinational. The index is 0 for telegram word 3 and is
used only on the body beats of a telegram.

``build_slot_o`` is 0 while no telegram is being sent and the slot not
held by the telegram being sent otherwise. A telegram that waits holds
that slot too, and a build that replaces it takes the same slot. On
the clock on which the last beat of a telegram is taken while another
waits, the waiting one starts and holds the other slot, so a build on
that clock gets the slot of the telegram that ends.

.. list-table:: Ports added for the pair link
   :header-rows: 1
   :widths: 30 20 50

   * - Port
     - Unit
     - Function
   * - ``build_slot_o``
     - transmitter
     - slot that a build on this clock gets
   * - ``body_slot_o``, ``body_index_o`` [``BeatWidth``-1:0]
     - transmitter
     - slot and body word index read on this clock, ``BeatWidth`` =
       clog2(``MaxWords``), a parameter of the unit
   * - ``body_word_i`` [31:0]
     - transmitter
     - the body word at ``body_slot_o`` and ``body_index_o``, on the
       same clock
   * - ``take_acting_o``
     - link state
     - high with ``take_valid_o`` when the link state was OK before the
       verdict or is OK after it
   * - ``mirror_load_i``, ``mirror_i``
     - both
     - load strobe and ``peer_mirror_t``

On a clock with ``mirror_load_i`` high the link state unit takes the
state, the mark and its flag and the round-trip watchdog count of
``mirror_i``, and the transmitter takes the next sequence number. The
held words of ``peer_mirror_t`` belong to the peer link. A load meets
the other events of its clock as the peer link mirror of the
hot-standby pairing specifies.

Pairing. ``ery_pair_ctrl`` sits beside the sequencer and reaches the
units below. It takes the decision results from the registers that the
top latches at the decision, so a self-test never shows it a pattern.
Widths are given in bits or as the package type.

.. list-table:: ``ery_pair_ctrl`` ports
   :header-rows: 1
   :widths: 26 6 20 48

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, active-low asynchronous reset
   * - ``s_tvalid_i``, ``s_tready_o``, ``s_tdata_i``, ``s_tlast_i``
     - in
     - 1, 1, 32, 1
     - ``pair_rx`` stream (``s_tready_o`` is an output)
   * - ``m_tvalid_o``, ``m_tready_i``, ``m_tdata_o``, ``m_tlast_o``
     - out
     - 1, 1, 32, 1
     - ``pair_tx`` stream (``m_tready_i`` is an input)
   * - ``side_i``
     - in
     - 1
     - ``pair_side_i`` through the synchronizer
   * - ``cfg_i``
     - in
     - ``pair_cfg_t``
     - pairing fields of the active core bank
   * - ``period_i``
     - in
     - 32
     - ``PERIOD`` of the active core bank in clocks
   * - ``cfg_boundary_i``, ``us_tick_i``
     - in
     - 1, 1
     - configuration boundary, microsecond tick
   * - ``tick_i``, ``cycle_i``, ``since_tick_i``
     - in
     - 1, 32, 32
     - from the sequencer: tick, cycle number, clocks since the tick
       (0 on the tick clock)
   * - ``eval_start_i``, ``eval_cycle_i``
     - in
     - 1, 32
     - evaluation start and its cycle
   * - ``vote_ready_i``, ``vote_start_i``
     - in
     - 1, 1
     - agreed pass done with the vote pass waiting, vote pass start
   * - ``vote_wait_o``, ``vote_go_o``
     - out
     - 1, 1
     - hold the vote pass after the agreed pass, start it on the next
       clock
   * - ``tick_adjust_valid_o``, ``tick_adjust_o``
     - out
     - 1, ``PairAdjustWidth`` signed
     - correction c of the current cycle
   * - ``cycle_load_valid_o``, ``cycle_load_o``
     - out
     - 1, 32
     - cycle number that the next tick starts
   * - ``health_i``
     - in
     - ``health_result_t``
     - the hub's own latest decision, from the register the top holds
       during a self-test
   * - ``health_load_o``, ``health_load_result_o``
     - out
     - 1, ``health_result_t``
     - load strobe and state for both health copies, through
       ``health_in_t``
   * - ``analog_trip_i``, ``analog_group_trip_i``
     - in
     - ``NumAnalog``, ``NumGroups``
     - trip states after the agreed pass, group trip word of the pass
   * - ``analog_load_o``, ``analog_trip_o``
     - out
     - 1, ``NumAnalog``
     - load of the primary's trip states
   * - ``primary_valid_o``
     - out
     - 1
     - the primary's words below are in force, from the match point to
       the boundary
   * - ``primary_group_trip_o``
     - out
     - ``NumGroups``
     - the primary's analog group trip word
   * - ``primary_applied_o``
     - out
     - ``PeerCrossWords`` x 32
     - the primary's applied peer words
   * - ``primary_pulse_o``
     - out
     - ``pulse_cmd_t``
     - the primary's pulse test of this cycle's output frame
   * - ``peer_mirror_i``, ``peer_applied_i``
     - in
     - ``peer_mirror_t``, ``PeerCrossWords`` x 32
     - the peer link's mirror state and applied words for the decision
       telegram
   * - ``peer_mirror_load_o``, ``peer_mirror_o``
     - out
     - 1, ``peer_mirror_t``
     - load of the primary's peer link state at the match point
   * - ``payload_crc_i``, ``pulse_i``
     - in
     - 32, ``pulse_cmd_t``
     - payload CRC of the latest per-cycle output frame, the pulse test
       of this cycle's frame (``cycle_pulse_o`` of ``ery_out_ctrl``),
       both taken on the vote pass start
   * - ``readback_good_i``, ``readback_cycle_i``
     - in
     - 1, 32
     - a readback frame passed the checks of the output frames, and the
       cycle of the frame it answers
   * - ``readback_checked_i``, ``readback_fault_i``
     - in
     - 1, 1
     - the pair readback check was applied to a readback, and it failed
   * - ``tripped_i``, ``trip_new_i``, ``trip_latched_i``
     - in
     - 1, 1, ``NumTripCauses``
     - from the safe state unit
   * - ``crc_active_i``, ``crc_pending_i``
     - in
     - ``NumCfgBanks`` x 32
     - per bank: active CRC, CRC of the matched shadow
   * - ``matched_i``
     - in
     - ``NumCfgBanks``
     - per bank: matched and waiting for its boundary
   * - ``swap_allow_o``, ``swap_reject_o``
     - out
     - ``NumCfgBanks``
     - per bank: swap at this boundary, reject at this boundary
   * - ``skip_pulse_i``, ``skip_loopback_i``
     - in
     - 1, 1
     - pulse and loopback job reported as not run while STANDBY
   * - ``role_o``, ``epoch_o``, ``side_o``
     - out
     - ``pair_role_e``, ``PairEpochWidth``, 1
     - header fields of every frame and telegram
   * - ``out_role_o``
     - out
     - ``pair_role_e``
     - role shown in output frames, STANDBY until a claim settles
   * - ``standby_o``, ``leave_primary_o``, ``isolate_resync_o``
     - out
     - 1, 1, 1
     - STANDBY level, pulse on leaving PRIMARY, isolate the channels
       in RESYNC at the next decision
   * - ``trip_primary_o``, ``trip_pair_o``
     - out
     - 1, 1
     - ``TC_PAIR_PRIMARY`` present, ``TC_PAIR`` event
   * - ``win_req_i``, ``win_rsp_o``
     - in, out
     - ``win_req_t``, ``win_rsp_t``
     - pairing register window, ``PAIR_CMD`` included
   * - ``event_valid_o``, ``event_o``, ``irq_o``
     - out
     - 1, ``event_req_t``, 1
     - ``EV_PAIR`` offer, ``IRQ_STATUS`` bit 15

``period_i`` gives the tick error its wrap, ``readback_good_i`` with
``readback_cycle_i`` settles a claim, and ``skip_pulse_i`` and
``skip_loopback_i`` feed ``PAIR_SKIPPED``. These five ports came after
the first port list of the unit.

The sequencer gives ``cycle_i`` with the new number on the tick clock
and ``since_tick_i`` as 0 on it. The unit answers on these clocks:

* ``vote_wait_o`` is high while the role is STANDBY. ``vote_go_o`` is
  high for one clock with ``vote_ready_i``, on the match point, on the
  clock before L or the first clock of ``vote_ready_i`` after it, or on
  the clock of a claim. The vote pass starts on the next clock.
* ``health_load_o``, ``analog_load_o`` and ``peer_mirror_load_o`` are
  high on the match point, with their values. ``primary_valid_o`` is
  high from the clock after the match point up to and including the
  configuration boundary.
* ``tick_adjust_valid_o`` is high for one clock, two clocks after the
  outcome of the correcting decision telegram. When the next tick comes
  later than ``PERIOD`` + c clocks after the latest one, it is high for
  one more clock on the clock after that tick, with the remainder, which
  corrects the interval that this tick started. The remainder is limited
  to -``PAIR_SLEW`` like c. The sequencer adds up the pulses of an
  interval, so ``tick_adjust_o`` gives c less what the interval has
  already received. A correction of +``PAIR_SLEW`` after a remainder of
  -``PAIR_SLEW`` gives a pulse of twice the slew, so the port has
  ``PairAdjustWidth`` = 18 bits and carries every pulse whole. The
  sequencer places the tick ``PERIOD`` + c clocks after the latest one,
  or on the second clock after the pulse if that is later.
  ``cycle_load_valid_o`` is high for one clock with ``cycle_load_o``,
  together with the first pulse, and the sequencer keeps the number for
  its next tick.
* A decision telegram is built on the vote pass start, from the inputs
  of that clock. ``peer_mirror_i`` and ``peer_applied_i`` must then
  already show the state after this vote pass has sampled and restarted
  the held words. Word 4 is formed when the first beat transfers.
* ``leave_primary_o`` pulses on the first clock of the new role, and
  ``trip_pair_o`` on the clock after its cause, which for a claim is the
  first clock of the new role. ``isolate_resync_o`` is high from the
  claim to the first vote pass start after an evaluation start.
* A claim settles on ``readback_good_i`` or ``readback_checked_i`` with
  ``readback_cycle_i`` at or after the cycle of the first vote pass that
  started after the claim.
* ``swap_allow_o`` and ``swap_reject_o`` are levels that the register
  file takes on ``cfg_boundary_i``. A status telegram is built on the
  clock after ``cfg_boundary_i``, where the committed values show.

The transmitter's two body slots are held in the unit, 30 words each.
The kept decision telegram is a register set apart from the receive
buffer of ``ery_safety_rx``, and the vote pass words are copied from it
at the match point.

.. list-table:: Changes to other units for pairing
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Change
   * - ``ery_cycle_seq``
     - takes ``tick_adjust`` for the current cycle and ``cycle_load``
       for the next tick, holds the vote pass while ``vote_wait_i`` is
       high until ``vote_go_i``, and gives ``since_tick_o`` and
       ``vote_ready_o``. Corrections in one cycle add up, and one
       before the first tick is ignored. A later load replaces a load
       that no tick has used. ``since_tick_o`` is 0 on the tick clock
       and counts from reset before the first tick. ``vote_wait_i`` is
       sampled on the clock on which the agreed pass ends, and
       ``vote_ready_o`` is high from the next clock until the clock on
       which ``vote_go_i`` is high or ``vote_wait_i`` is low. The vote
       pass starts on the clock after that, and ``vote_go_i`` at any
       other time is ignored.
   * - ``ery_health`` (both)
     - ``health_in_t`` gains ``load`` and ``load_result``; the load
       writes the live result registers (copy B complemented) on the
       clock of the strobe; the test port drives the two fields by the
       same OR as every other input, and ``next_o`` shows the load, so
       the comparator checks the load path. On its clock ``next_o``
       carries the loaded result with its commit control high. A
       decision whose decide strobe meets a load starts from the loaded
       state, a load on the clock of a commit replaces the committed
       result but not the records of that decision, and a decision
       sampled before the load commits over it. A load comes outside
       a self-test job or with a decide strobe inside one, so it never
       meets an exchange, which an assertion checks. Should the two
       meet, the exchange wins. The two fields lead
       ``health_in_t``, so the table's patterns keep their meaning with
       them zero
   * - ``ery_sweep``
     - unchanged. The read set of the vote pass is the voting set less
       the channels whose frame failed in this cycle, which the top
       already forms as ``health_a.voting & frame_ok`` and the sweep
       takes at the start of the pass. Without pairing a failed frame
       isolates a voting channel at the decision, so the read set is the
       whole voting set. On a STANDBY the vote pass starts after the
       load, so the set is the loaded voting set less the channels whose
       frame failed at the standby, and these read as zero.
   * - ``ery_analog_sel``
     - gives its trip states on ``trip_o`` and its group trip word on
       ``group_trip_o``. ``trip_o`` changes only during an agreed pass
       and on a load, and ``group_trip_o`` only at the end of an agreed
       pass, so both show the results of the latest agreed pass until
       the next one. On ``trip_load_i`` the trip states take
       ``trip_load_state_i`` on the next clock, and the next agreed pass
       starts from them. A load does not change the group trip word and
       must not fall inside an agreed pass.
   * - voter input (``ery_top``)
     - ``vote_in_t.group_trip`` takes ``primary_group_trip_o`` while
       ``primary_valid_o`` is high
   * - decision input (``ery_top``)
     - while ``isolate_resync_o`` is high, the software command of a
       decision also isolates every channel that copy A shows in
       RESYNC, and the resync engine takes the same isolate mask
   * - decision result for the live consumers (``ery_top``)
     - on a STANDBY it is loaded when the vote pass starts, from the
       load at a match point or from the hub's own result when it
       votes alone, and not at the decision. The top holds copy A's
       result in a register that follows it while ``standby_o`` is low
       and takes it only on the vote pass start while ``standby_o`` is
       high, and shows copy A directly on that clock. The live
       consumers are the voter input, the channel transmitters, the
       mode of the peer link, the three trip causes of the decision,
       the status registers and the no-voter input of the event
       recorder. The compare and agreed passes, the resync engine, the
       self-test comparison and ``health_i`` take copy A as it is
   * - ``ery_peer_link``
     - takes ``role_i``, ``epoch_i``, the mirror load and the applied
       word override, and gives ``mirror_o`` and ``applied_o``. While
       STANDBY it builds no telegram, discards a waiting one and holds
       ``trip_o`` low. A load is dropped on the clocks on which the
       link state unit drops it. A vote pass that starts with
       ``applied_override_valid_i`` high applies the override and
       neither samples nor restarts the held words. ``mirror_o`` gives
       the held words as the clock leaves them, and ``applied_o`` the
       applied words of the vote pass that starts on the clock, or else
       of the latest one. Header bits 23:16 carry ``epoch_i`` bits 7:0.
       ``ery_safety_state`` takes the received byte on ``rx_epoch_i``,
       which reads 0 where the pair link leaves it open.
       ``PEER_EPOCH`` bits 15:8 count the valid telegrams whose epoch
       is higher than that of the valid telegram before, whether or
       not the sequence was being relearned.
   * - ``ery_out_ctrl``
     - takes ``out_role_i`` (``out_role_o``), ``side_i`` and ``epoch_i``
       on the clock on which a frame's header is built and puts them into
       header word 2 and payload word 0. The pulse test of a per-cycle
       frame is chosen on the clock on which its vote pass starts and
       held until the next start, so a frame that the output link holds
       back carries it. ``cycle_pulse_o`` gives the new choice on that
       clock and the held one after it, and drives ``pulse_i`` of
       ``ery_pair_ctrl``. While ``primary_valid_i`` is high at the vote
       pass start, ``primary_pulse_i`` (``primary_pulse_o``) is the
       choice, the software command stays armed and an armed job is
       reported as not run.
       ``payload_crc_o`` is taken when the end beat of a per-cycle frame
       is generated, so a cut frame leaves it unchanged.
       ``ery_out_readback`` keeps with the last frame sent whole without
       the trip flag whether it was marked STANDBY, its unchanged group
       mask and its pulsed group. A group counts as changed when a vote
       pass stored a different word in it after the end beat of the
       per-cycle frame before was generated, and no group counts as
       unchanged after a frame with the trip flag. On the clock after
       the last beat of a good readback of a per-cycle frame,
       ``readback_good_o`` pulses and
       ``readback_cycle_o`` takes its cycle. ``readback_checked_o`` pulses
       with it when the pair check applies, and ``readback_fault_o`` when
       the check fails. The pulse results in the readback of a frame
       marked STANDBY are not taken.
   * - ``ery_chan_tx`` (4)
     - takes ``role_i``, ``side_i`` and ``epoch_i`` on the clock on
       which a frame's header is built, puts role and side into header
       word 2 of every frame, command frames included, and the epoch into
       SYNC payload word 0
   * - ``ery_resync``
     - takes ``standby_o`` on ``standby_i`` and starts nothing while it
       is high. On ``leave_primary_o``, taken on ``leave_primary_i``, a
       transfer or a result waiting for its decision ends at once as
       result code 11, and the queue is cleared. ``ery_resync_link``
       starts no frame on the clock of the leave or after it. A chunk
       that it has begun but whose first beat it has not offered is read
       out of the buffer and dropped, because the transmitter cannot
       have taken its header, while an offered frame goes out whole. The
       engine then waits in CLOSE and sends ``FT_ABORT``, or returns to
       IDLE at once when ``FT_START`` has not yet been offered. A marker
       owed for a result already taken at a decision is still sent.
       Channels still in RESYNC enter the queue again at the next
       decision, by channel number.
   * - ``ery_diag_sched``
     - takes ``standby_o`` and ``out_role_o`` on ``standby_i`` and
       ``out_role_i``. A pulse job fetched while ``standby_i`` is high
       or ``out_role_i`` is STANDBY, or a loopback job fetched while
       ``standby_i`` is high, is reported as not run whatever its fit,
       with a pulse on ``skip_pulse_o`` or
       ``skip_loopback_o`` on the clock of the report, for
       ``PAIR_SKIPPED``. Its age is not restarted, so it is due again at
       the next sweep. A job reported as not run for want of idle time is
       not fetched and gives no pulse.
   * - ``ery_safe_state``
     - two more causes on ``cause_i``, ``TC_PAIR_PRIMARY`` (a level from
       ``trip_primary_o``) and ``TC_PAIR`` (a one-clock event from
       ``trip_pair_o``), with ``NumTripCauses`` 12. The unit treats them
       as every other cause and is otherwise unchanged. As with
       ``TC_PEER``, a confirm is refused while ``TC_PAIR_PRIMARY`` is
       present, and the cause disarms only on the clock it is newly
       latched.
   * - ``ery_regfile``
     - holds core bank words 0x48 to 0x60 and covers them by the core
       bank CRC and rules, gives ``pair_cfg_o`` (``pair_cfg_t``) from
       the active bank, and ``crc_pending_o`` and ``matched_o`` per
       bank. The pairing control takes the period from ``core_cfg_o``
       and the active CRCs from ``cfg_crc_ref_o``. While the active
       ``PAIR_CTRL`` bit 0 is set, a matched bank is swapped at the
       boundary only with ``swap_allow_i`` and otherwise rejected with
       ``swap_reject_i``. While ``standby_i`` is high, writes of
       ``CHAN_CMD``, ``PULSE_CMD`` and ``PEER_CMD`` are refused and
       pending channel commands and an armed ``PULSE_CMD`` are cleared.
       ``pair_irq_i`` sets ``IRQ_STATUS`` bit 15. The pairing window is
       ``WIN_PAIR``, and ``PAIR_CMD`` counts as an S register for the
       refusal reason of the port.
   * - ``ery_soe``
     - source ``ES_PAIR`` after ``ES_PEER``, record type ``EV_PAIR``;
       the intake FIFO has 16 banks of 8 entries, so that the nine
       entries of one clock (eight sources and a marker) land in
       different banks
   * - ``ery_selftest``
     - the health rows include the load strobe and the loaded state,
       so the load path of both copies is exercised and compared. A
       row's load is driven with its decide strobe, so a row from the
       live state starts its decision from the loaded result, which
       that decision then replaces. The generator draws the loads from
       a seed of their own, so the other fields of the health rows do
       not change with them

With ``PAIR_CTRL`` bit 0 clear, ``ery_pair_ctrl`` drives
``vote_wait_o``, ``tick_adjust_valid_o``, ``cycle_load_valid_o``,
``health_load_o``, ``analog_load_o``, ``primary_valid_o``,
``standby_o``, ``leave_primary_o``, ``isolate_resync_o`` and both trip
outputs low, all header fields 0 (``out_role_o`` included) and
``swap_allow_o`` equal to ``matched_i``. Every other unit therefore
works as without pairing, and the live consumers see copy A on every
clock.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 30 24 16 30

   * - RAM
     - Words x data bits
     - Ports
     - Owner
   * - image banks (8)
     - 226 x 32
     - single
     - ``ery_image_store``
   * - agreed data
     - 768 x 32
     - 1R1W
     - ``ery_agreed_store``
   * - input filter counters
     - 2,048 x 4 bits, packed
     - 1R1W
     - ``ery_xcheck``
   * - analog deviation counters
     - 128 x 32
     - 1R1W
     - ``ery_analog_sel``
   * - analog point table (4)
     - 128 x 64
     - single
     - ``ery_regfile``
   * - job table (2)
     - 128 x 64
     - single
     - ``ery_regfile``
   * - resync chunk buffer
     - 512 x 32
     - 1R1W
     - ``ery_resync``
   * - proof-test tracker
     - 512 x 64
     - single
     - ``ery_proof_track``
   * - event ring
     - 4,096 x 64
     - single
     - ``ery_soe``

Every RAM carries SECDED through the wrapper, which clears it to valid
codewords after reset. Arrays above 4,096 bits map to the IHP SG13G2
SRAM macros, smaller ones stay in flops.

The event ring, the tracker entries, the register file tables and the
resync chunk buffer sit behind ``ery_ram_yield``, which holds the march
grant for a whole step and gives it only when its owner signals that no
access of its own is in flight. The wrapper takes a single-port or a
two-port RAM and can serve several RAMs of one owner under one grant,
the upper march address bits picking the RAM.
Duplicated voter and health manager
-----------------------------------

Each copy of ``ery_voter`` and ``ery_health`` has a test port, and
``ery_selftest`` drives the same pattern into both copies. In
self-test mode a copy takes every input from the test port: the voter
its whole input word, the health manager its decision inputs, its static
inputs (persistence limit, degraded-timer setting, automatic resync)
and its whole decision state (channel states, probation and persistence
counts, degraded timer, pending records and the dropped-record count).
The start mode of a decision is derived from the start channel states
and is not stored, so no pattern can load an undefined mode.

A pattern is ORed into the live inputs of a copy instead of being
selected by the test enable, because a stuck test enable must never
mask a live input. ``ery_top`` holds the voter input word at zero
between vote words and the decision inputs at zero between decisions,
and ``ery_selftest`` holds every pattern at zero outside a test of its
unit. Assertions in both copies check the two conditions. A stuck-at-0
of a live input pin is then the only fault of the input path that no
pattern can reach. The health manager picks its start state and static
inputs from the pattern whenever the pattern's channel state codes are
not all 0, and from the live registers otherwise. A row with all codes
0 therefore runs a decision from the live state, which exercises the
live side of that multiplexer, and the test enable only holds the
record registers.

The assertions do not protect the silicon, and the pattern source is
shared. A stuck pattern bit or test enable ahead of the fan-out forces
the same input in both copies, which the comparator cannot see, and on
a demand bit it could hold an output energized. ``ery_selftest``
therefore checks its own test port outputs, which are the nets that fan
out to the copies, on every clock. Every pattern must be zero while the
test enable of its unit is low, and a test enable may be high only
during a self-test job that the scheduler started for that unit and
that has budget left. The job window is kept in a register of its own,
set by the start pulse and cleared by done. A violation is registered
and drives ``TC_DUP`` on the next clock. The test port outputs carry
the ``keep`` attribute. Without it, synthesis proves that a pattern
gated by its enable is zero while the enable is low, and removes the
pattern half of the check.

A test decision of the health manager commits into the live result and
record registers of its copy, so that every live register and its commit
and hold paths take both values during a job. Each copy keeps a bank of
its own, and an exchange control swaps the bank with the live registers
on one clock, each in the copy's stored form, so the bank of copy B stays
complemented and nothing is inverted on the way. A health job opens with
an exchange, which parks the live state in the bank, and closes with
one, which brings it back. A row of the pattern table can ask for an
exchange pair after its step: an exchange, a held clock and a second
exchange. The pair carries the decision's result through the bank and
back into the live registers, where the comparator sees it, while the
saved state passes through the live registers for two clocks and back.
On the held clock the bank keeps the result through its hold path, which
would otherwise only ever carry saved states. Pairs let every bank bit
carry both values, so a stuck bank bit or a fault on its load or hold
path can show whatever the live state of the job. A job stops at its budget only between steps, so the
saved state is always in the bank when the closing exchange runs. Each copy decodes the exchange from the shared
control and the test enable, and presents its decoded exchange and
commit controls in its stored form to the comparator as part of its
next-state vector.

The exchange control is shared, like the patterns. ``ery_selftest``
checks it with the pattern nets, so it may be high only while the health
test enable is high. A fault that drops or adds an exchange in both
copies during a job leaves them equal but restores a test state, for
instance with every channel ACTIVE in 2oo4 after a 1oo1 state. On the
clock after the closing exchange ``ery_top`` therefore compares the
channel states, mode and degraded timer of copy A with the registers
that have held them since the clock before the job, and a difference is
a ``TC_DUP`` trip cause and fails the job. Assertions in each copy track
where the saved state is and check that no commit ever overwrites it.

Records of test decisions reach the copy's record outputs, and the top
drops them while ``health_busy`` is high. A record takes its fields from
the decision's sample registers, which a test decision reloads, so a
test must not start while live records are pending. The schedule ensures
this, because idle time begins hundreds of clocks after the records of a
decision have left, and an assertion in ``ery_health`` checks it. The
top holds the last live result of copy A for the SYNC builder, the
resync engine, the safe-state cause check and the output controller
while ``health_busy`` is high, which covers the test and one clock
after it. The voters hold no state, and their results for a pattern
leave two clocks after the test port is released.

``ery_dup_cmp`` compares every output of both copies on every clock, in
service and in self-test, including the command acknowledge, the
records and the next-state vectors. Copy B is compared in complement.
It is the only point of observation of the patterns.

Each copy is instantiated with the ``keep_hierarchy`` attribute. Flat
synthesis found copy B of the voter to hold the complement of copy A and
merged the two, so none of the 183 registers of copy B was left for the
comparator (``make synth``). With the attribute, both copies of each
unit keep all their registers.

While a health test runs and for one clock after it, the SYNC builder,
the resync engine, the safe-state cause check and the output controller
read the health result from
registers in ``ery_top`` that follow copy A outside tests and hold
during them, so they keep the result of the last live decision. The
output controller ignores the voter results until two clocks after a
voter test, with the valid of copy A held low and the complemented valid
of copy B held high, so neither copy offers a word to the pass. The recorder reads the record registers of copy A, which
test decisions also load, and takes no health record for the same time
as the held result.

The two copies are synthesized as separate hierarchy. The voter and the
health manager contain no ``unique case`` without a full default and
no X assignment, so two separately synthesized copies resolve every
input code the same way. The pattern table ``ery_selftest_table`` is
generated by ``rtl/gen/selftest_table.py``, which draws candidate rows
after directed rows for the counters, the degraded timer, the dropped
count, the quorum edges, the peer trip word over groups that the local
vote energizes, partly energizes and trips, the persistence and
probation compares and decisions from committed live states. The peer
trip words are drawn from a seed of their own, so the health rows do
not change with them. It fault-simulates all candidates
as one job on the synthesized copy A of each unit with the comparator
as observer (``make selftest-table``), keeps rows until each fault seen
is seen by three kept rows, and fills the table to 256 rows in
candidate order.

Clocks and resets
-----------------

``rst_ni`` is synchronized by ``ery_rst_sync`` and resets every unit of
the ``clk_i`` domain. ``trst_ni`` resets the TCK domain alone through
its own synchronizer in ``ery_tap``. Access requests and results cross
by a four-phase handshake of held fields, the IV and status bits through
bit synchronizers, and the keystream through the asynchronous FIFO
wrapper, whose TCK side is held in reset while the clk side flushes it.
``pair_side_i`` passes through a two-flop synchronizer without reset,
which has settled by the clock on which the domain leaves reset, and the
side is held from that clock.

``ery_clk_gate`` is a latch-based clock gate (the enable or test enable
is latched while ``clk_i`` is low, and ``clk_o`` is the AND of ``clk_i``
and the latch), mapped to the PDK's gate cell in synthesis and used by
no unit.
