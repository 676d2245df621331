Erythrite-ESD interface specification
=====================================

Erythrite-ESD receives one frame per safety cycle from each of four
redundant channel processors, checks and compares the frames, decides
which channels may vote, votes 1,024 de-energize-to-trip outputs and
sends the voted output frame to the output modules. Two hubs can run
as a hot-standby pair, in which one drives the plant and the other
takes over without a change in any output. This document
specifies everything that can be seen at the ports and registers of
``ery_top``. Sizes and encodings are named constants in ``ery_pkg``,
and the names below are those constants.

A bit value of 1 in an output image or demand word means *energize*. An
output is de-energized, which is the safe state, by a 0.

Clocks and resets
-----------------

``clk_i`` is the 64 MHz system clock. Every port except the JTAG port
belongs to it. ``tck_i`` is the JTAG clock, up to 8 MHz and asynchronous
to ``clk_i``.

``rst_ni`` resets the ``clk_i`` domain. It is asserted asynchronously
and released through a two-flop synchronizer, so the logic leaves reset
on the second rising edge of ``clk_i`` after ``rst_ni`` rises.
``trst_ni`` resets the TCK domain in the same way. The behaviour of
each port during and after a reset is given in `Resets`_.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 10 12 44

   * - Port
     - Dir
     - Width
     - Reset
     - Function
   * - ``clk_i``
     - in
     - 1
     -
     - system clock
   * - ``rst_ni``
     - in
     - 1
     -
     - system reset, active low
   * - ``ch_rx_tvalid_i[c]``
     - in
     - 4
     -
     - channel c to hub, AXI4-Stream ``tvalid``
   * - ``ch_rx_tready_o[c]``
     - out
     - 4
     - 0
     - high whenever the domain is out of reset
   * - ``ch_rx_tdata_i[c]``
     - in
     - 4 x 32
     -
     - frame word
   * - ``ch_rx_tlast_i[c]``
     - in
     - 4
     -
     - last word of a frame
   * - ``ch_tx_tvalid_o[c]``
     - out
     - 4
     - 0
     - hub to channel c, AXI4-Stream
   * - ``ch_tx_tready_i[c]``
     - in
     - 4
     -
     - channel backpressure
   * - ``ch_tx_tdata_o[c]``
     - out
     - 4 x 32
     - 0
     -
   * - ``ch_tx_tlast_o[c]``
     - out
     - 4
     - 0
     -
   * - ``om_tx_tvalid_o``, ``om_tx_tdata_o[31:0]``, ``om_tx_tlast_o``
     - out
     - 34
     - 0
     - output frames to the output modules
   * - ``om_tx_tready_i``
     - in
     - 1
     -
     - output module backpressure
   * - ``om_rx_tvalid_i``, ``om_rx_tdata_i[31:0]``, ``om_rx_tlast_i``
     - in
     - 34
     -
     - readback frames from the output modules
   * - ``om_rx_tready_o``
     - out
     - 1
     - 0
     - high whenever the domain is out of reset
   * - ``peer_rx_tvalid_i``, ``peer_rx_tdata_i[31:0]``, ``peer_rx_tlast_i``
     - in
     - 34
     -
     - telegrams from the safety peer
   * - ``peer_rx_tready_o``
     - out
     - 1
     - 0
     - high whenever the domain is out of reset
   * - ``peer_tx_tvalid_o``, ``peer_tx_tdata_o[31:0]``, ``peer_tx_tlast_o``
     - out
     - 34
     - 0
     - telegrams to the safety peer
   * - ``peer_tx_tready_i``
     - in
     - 1
     -
     - peer link backpressure
   * - ``pair_side_i``
     - in
     - 1
     -
     - side of the hub in a pair, 0 side A, 1 side B, static
   * - ``pair_rx_tvalid_i``, ``pair_rx_tdata_i[31:0]``, ``pair_rx_tlast_i``
     - in
     - 34
     -
     - telegrams from the other hub of the pair
   * - ``pair_rx_tready_o``
     - out
     - 1
     - 0
     - high whenever the domain is out of reset
   * - ``pair_tx_tvalid_o``, ``pair_tx_tdata_o[31:0]``, ``pair_tx_tlast_o``
     - out
     - 34
     - 0
     - telegrams to the other hub of the pair
   * - ``pair_tx_tready_i``
     - in
     - 1
     -
     - pair link backpressure
   * - ``out_enable_o``
     - out
     - 1
     - 0
     - output enable, high only while not tripped
   * - ``out_enable_n_o``
     - out
     - 1
     - 1
     - complement of ``out_enable_o``
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 3
     -
     - APB4 control
   * - ``paddr_i[15:0]``, ``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``
     - in
     - 55
     -
     - APB4 request
   * - ``prdata_o[31:0]``, ``pready_o``, ``pslverr_o``
     - out
     - 34
     - 0
     - APB4 response; ``pready_o`` is low during reset
   * - ``irq_o``
     - out
     - 1
     - 0
     - level interrupt
   * - ``tck_i``, ``tms_i``, ``tdi_i``, ``trst_ni``
     - in
     - 4
     -
     - IEEE 1149.1 test access port
   * - ``tdo_o``, ``tdo_oe_o``
     - out
     - 2
     - 0
     - TDO and its enable
   * - ``trng_data_i[31:0]``, ``trng_valid_i``, ``trng_health_ok_i``
     - in
     - 34
     -
     - entropy source
   * - ``trng_ready_o``
     - out
     - 1
     - 0
     - entropy word taken
   * - ``otp_key_i[79:0]``, ``otp_key_valid_i``
     - in
     - 81
     -
     - key store, static once valid

Every AXI4-Stream port follows the usual rules. A beat transfers on a
rising edge of ``clk_i`` where ``tvalid`` and ``tready`` are both high.
A source holds ``tvalid``, ``tdata`` and ``tlast`` until the transfer.
No side band signals are used.

Frames
------

Every frame on a channel link or an output module link is a sequence of
32-bit words. The first three words form the header, and the last word
is the CRC-32C of every word before it.

.. list-table:: Header
   :header-rows: 1
   :widths: 12 16 72

   * - Word
     - Bits
     - Field
   * - 0
     - 31:24
     - frame type (``frame_type_e``)
   * - 0
     - 23:16
     - channel ID (0 to 3) on channel links, 0 on output module links
   * - 0
     - 15:0
     - link sequence number
   * - 1
     - 31:0
     - safety cycle number
   * - 2
     - 15:0
     - payload length L in words; the frame is L + 4 words long
   * - 2
     - 23:16
     - chunk index (STATE and forwarded STATE frames, else 0)
   * - 2
     - 25:24
     - role of the sending hub (``pair_role_e``) in a frame the hub
       sends, else 0
   * - 2
     - 26
     - side of the sending hub in a frame the hub sends while paired,
       else 0
   * - 2
     - 31
     - last chunk flag (STATE and forwarded STATE frames, else 0)

Header word 2 bits 30:27 are 0. A channel sends bits 30:24 as 0, and the
receivers do not check them.

.. list-table:: Frame types
   :header-rows: 1
   :widths: 18 10 16 56

   * - Type
     - Code
     - Direction
     - Payload
   * - ``FT_CYCLE``
     - 0x01
     - channel to hub
     - 226 words, layout below
   * - ``FT_STATE``
     - 0x02
     - channel to hub
     - one snapshot chunk, up to 256 words
   * - ``FT_LOOPBACK``
     - 0x03
     - channel to hub
     - echo of a loopback pattern, up to 64 words
   * - ``FT_SYNC``
     - 0x11
     - hub to channel
     - 194 words, layout below
   * - ``FT_SNAP_REQ``
     - 0x12
     - hub to donor
     - word 0: snapshot cycle
   * - ``FT_CREDIT``
     - 0x13
     - hub to donor
     - word 0: index of the chunk that may be sent
   * - ``FT_START``
     - 0x14
     - hub to rejoiner
     - word 0: snapshot cycle, word 1: donor channel ID
   * - ``FT_STATE_FWD``
     - 0x15
     - hub to rejoiner
     - the payload of one STATE chunk, index and last flag copied
   * - ``FT_COMMIT``
     - 0x16
     - hub to rejoiner
     - word 0: snapshot cycle
   * - ``FT_ABORT``
     - 0x17
     - hub to rejoiner
     - word 0: snapshot cycle
   * - ``FT_LOOP_PAT``
     - 0x18
     - hub to channel
     - loopback pattern, 1 to 64 words
   * - ``FT_OUTPUT``
     - 0x21
     - hub to output modules
     - 34 words, layout below
   * - ``FT_READBACK``
     - 0x22
     - output modules to hub
     - 34 words, layout below

The link sequence number of a link counts every frame sent on that link,
whatever its type, and wraps from 65,535 to 0. The hub starts each of
its links at 0 after reset. A cut frame (see `Output frames`_) also
counts.

Cycle frame
~~~~~~~~~~~

A channel sends exactly one ``FT_CYCLE`` frame for each safety cycle k.
Word 1 holds k, word 2 holds 226. The frame is 230 words long. Payload
word p is stored in the image bank at address p.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Payload words
     - Content
   * - 0 to 31
     - output demand; bit b of word w is output 32w + b
   * - 32 to 95
     - input image; bit b of word 32 + w is input point 32w + b
   * - 96 to 223
     - analog values; word 96 + w holds point 2w in bits 15:0 and point
       2w + 1 in bits 31:16, both signed two's complement
   * - 224, 225
     - state hash, bits 31:0 in word 224 and bits 63:32 in word 225

The state hash is the CRC-64 of the channel's application state at the
start of cycle k.

SYNC frame
~~~~~~~~~~

At every tick k the hub sends one ``FT_SYNC`` frame on each channel
link. Word 1 holds k and word 2 holds 194.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Payload words
     - Content
   * - 0
     - bits 2:0 system mode (``sys_mode_e``), bit 3 tripped, bit 4 no
       voting channel, bit 8 agreed data valid, bits 31:16 pair epoch
       (0 while pairing is disabled)
   * - 1
     - channel states, bits 4c+2:4c for channel c (``chan_state_e``)
   * - 2 to 65
     - agreed input image of cycle k-2, same bit order as the cycle frame
   * - 66 to 193
     - agreed analog values of cycle k-2, same layout as the cycle frame

Mode and channel states are those decided by the newest health decision
before the tick. The agreed data is that of the evaluation of cycle k-2.
Where cycle k-2 was never evaluated (the first two ticks after reset)
or had no voting channel, the agreed words are zero and bit 8 of word 0
is 0.

A channel computes its cycle k from its own state and the agreed data
in SYNC k alone, so that replicated channels stay in step whatever the
skew between their raw inputs.

The four transmitters share one read port of the agreed data store, so
with every link ready the four SYNC frames of a tick end within about
800 clocks of the tick. ``WIN_OPEN`` should leave the channels that
time and their own computation. Each link sends its
frames in order and waits on backpressure. A SYNC frame is never cut.
If a SYNC frame is still waiting to start at the next tick, it is
replaced by the newer one and the ``SYNC_SKIPPED`` count of that link
rises. The agreed data of cycle k-2 stays in the store until the
evaluation of cycle k+2 writes its slot (four slots, cycle mod 4), so a
SYNC frame held by backpressure longer than that can carry mixed data.
Its channel has then missed at least two cycle frames and is isolated.

Output frame
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Payload words
     - Content
   * - 0
     - bit 0 trip flag, bit 1 pulse test valid, bits 12:8 pulse test
       group, bits 31:16 pair epoch (0 while pairing is disabled)
   * - 1
     - pulse test mask, 1 marks an output of the group to be pulsed
   * - 2 to 33
     - output image, output 32w + b in bit b of word 2 + w

Word 1 of the header holds the evaluated cycle. A trip frame holds the
cycle of the latest evaluation begun, 0 before the first, and has the
trip flag set, no pulse test and an all-zero image.

Readback frame
~~~~~~~~~~~~~~

The output modules answer every output frame they accept whole with one
``FT_READBACK`` frame. Modules answer frames in the order they accepted
them. Word 1 holds the cycle number of the frame it answers.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Payload words
     - Content
   * - 0
     - bit 0 trip flag of the answered frame, bit 1 pulse result valid,
       bit 2 pulse test passed
   * - 1
     - pulse fail mask, 1 marks an output of the pulsed group that failed
   * - 2 to 33
     - measured output states, same layout as the output image

Check codes
-----------

CRC-32C is the Castagnoli CRC (polynomial 0x1EDC6F41, reflected input
and output, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF). Each 32-bit
word enters as four bytes, bits 7:0 first. The CRC word of a frame
covers every word before it, header included, and a frame is good when
its last word equals that CRC. The check value of the ASCII string
``123456789`` is 0xE3069283.

CRC-64 is CRC-64/XZ (ECMA-182 polynomial 0x42F0E1EBA9EA3693, reflected,
initial value and final XOR all ones, check value 0x995DC9BBDF1939FA),
over words in the same byte order. It forms the state hash and checks a
resync snapshot.

The configuration banks are checked with CRC-32C over their words in
address order, in the same byte order.

Every RAM holds its words with a single-error-correcting,
double-error-detecting Hsiao code, (39,32) for 32-bit words and (72,64)
for 64-bit words, with the check masks of ``ery_ecc_pkg``. A corrected
error is counted. An uncorrectable error in data that is in use trips
the system (cause ``TC_ECC``). After reset every RAM is written with
the codeword of zero before it is used, which takes at most 4,096
clocks.

.. list-table:: Uncorrectable errors
   :header-rows: 1
   :widths: 28 72

   * - RAM
     - Read that latches ``TC_ECC``
   * - image banks
     - a sweep read of a channel in the compare set of that cycle; the
       bank of a channel whose frame failed is not in use
   * - agreed data store
     - a read for a SYNC frame
   * - input filter counters, analog deviation counters
     - every read of the compare pass
   * - analog point table, job table
     - every read of the active bank, by its unit or a configuration
       CRC job
   * - resync chunk buffer
     - every read of a chunk being forwarded (also ends the resync with
       code 10)
   * - proof-test tracker
     - every read of an entry by the tracker
   * - event ring
     - every read of a record by ``SOE_DATA_LO``
   * - every RAM
     - a march slice that finds a word it cannot restore

Safety cycle
------------

The cycle timer counts ``PERIOD`` clocks (64,000 to 6,400,000, that is
1 ms to 100 ms). A clock here is a rising edge of ``clk_i``, and a
signal or beat is on clock c when the logic samples it on that edge.
The first tick is on the 8,192nd clock (``FirstTickDelay``) after the
clock on which the domain leaves reset, and starts cycle 1. Every later
tick comes ``PERIOD`` clocks after the previous one and increments the
cycle number. A paired STANDBY corrects the interval and may take the
primary's cycle number as given in `Ticks`_. Cycle numbers are 32 bits
wide and wrap.

Window k opens ``WIN_OPEN`` clocks after tick k and closes ``WIN_CLOSE``
clocks after it. A beat belongs to window k when it transfers on a clock
c with ``tick + WIN_OPEN <= c <= tick + WIN_CLOSE``, where the tick is
clock 0. The close clock belongs to the window, so a last beat landing
on that clock is in time.

Evaluation of cycle k starts on the first of these clocks:

* the second clock after the clock on which the last expected
  channel's cycle-k frame has ended with its last beat inside the
  window,
* the clock after the window-close clock.

An evaluation never starts before the previous one has reached its
configuration boundary; a start that falls earlier waits for it. A
channel is expected when it is ACTIVE, SUSPECT or PROBATION. A frame
has ended when its last beat has transferred, whatever its verdict. If
no channel is expected, evaluation starts after the window-close clock.

Evaluation
~~~~~~~~~~

Evaluation runs in four steps.

1. Compare pass. The image banks of cycle k are read for every channel
   of the compare set (expected channels whose frame passed). State
   hashes and demands are compared, the input cross-check filters and
   the analog deviation filters are updated.
2. Health decision. Channel states, the voting set and the system mode
   are decided for cycle k in one step, from the receiver verdicts,
   the comparison results, the resync result and the software commands.
3. Agreed pass. The input image and the analog values are read again
   for the new voting set, the agreed input image and the agreed analog
   values are formed and stored, and the analog trip comparison is made.
4. Vote pass. The 32 demand words are read again and voted, and the
   output frame is sent.

Because the agreed data is formed after the decision, a channel
isolated at a decision never contributes to the agreed data, the trip
comparison or the vote of that cycle.

The output frame of cycle k starts (first ``om_tx_tvalid_o``) no later
than 1,024 clocks after evaluation starts. A paired STANDBY holds its
vote pass for the primary's decision telegram (see `Tracking`_), so
this bound applies to a PRIMARY and to a hub with pairing disabled.

The configuration boundary of cycle k is the clock after the last vote
word of the cycle has been formed. Idle time runs from the configuration
boundary to the opening of window k+1, and there is none when that
window opened before the boundary.

Changes to ``PERIOD``, ``WIN_OPEN`` and ``WIN_CLOSE`` take effect from
the first tick after the configuration boundary at which they are
committed. Every other configuration field takes effect at the boundary.

Receivers
---------

Every receiver keeps ``tready`` high outside reset and takes every beat,
so a link never holds up another unit.

A receiver checks each frame as follows. The CRC is checked over every
word before the last beat against the last beat. When the CRC fails,
only the CRC fault is recorded, because no header field can be trusted.
When the CRC is good, these header checks are made:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Fault
     - Condition
   * - ``id``
     - word 0 bits 23:16 differ from the receiver's channel number
   * - ``ftype``
     - the frame type is not ``FT_CYCLE``, ``FT_STATE`` or ``FT_LOOPBACK``
   * - ``seq``
     - the sequence number is not the last accepted one plus 1
   * - ``cycle``
     - a cycle frame whose word 1 differs from the window's cycle
   * - ``length``
     - the frame length is not L + 4, or a cycle frame with L not 226,
       a STATE frame with L above 256 or a LOOPBACK frame with L above 64

The sequence number is learned, without a fault, from the first
good-CRC frame after reset, after a CRC fault and after a rejoin; later
frames must follow it. A frame with any fault still updates the
expected sequence number when its CRC is good.

For cycle frames these arrival rules apply in addition:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Fault
     - Condition
   * - ``window``
     - the first beat of a cycle frame is outside every window
   * - ``late``
     - a cycle frame begun in window k whose last beat comes after the
       close clock
   * - ``missing``
     - no cycle frame has ended in window k by the start of evaluation
   * - ``babble``
     - a second cycle frame begins in window k after one has ended

Payload words of a cycle frame begun in window k are written into bank
k mod 2 as they arrive, at their payload address. Beats outside the
window are never written, and neither is a babble frame. A frame that
fails leaves its bank content unused.

After reset a receiver discards beats up to and including the first
``tlast`` without recording any fault, so a link cut in mid-frame finds
the next frame boundary. When the link was idle at reset, the first
whole frame is discarded, so start-up probation after a reset ends one
cycle later than after a restart.

``RX_STATUS`` shows the verdict of every channel, expected or not, so
an ISOLATED channel that sends nothing reads as ``missing``.

The verdict of cycle k is taken when evaluation of cycle k starts. It
holds every fault seen since the previous verdict and the ``frame_ok``
bit, which is set only when a cycle-k frame begun in the window ended
in it and the verdict holds no fault at all. Faults found on the clock
of the verdict or after it (a babble frame after an early start, the
end of a late frame, a faulty STATE or LOOPBACK frame) go into the
verdict of cycle k+1 and fail it. A late frame therefore fails cycle k,
and its end fails cycle k+1 as well.

The frame type in the first beat decides whether a frame is a cycle
frame, even when its CRC later fails, so a CRC-bad cycle frame that ends
in the window counts as ended, and a second one after it is babble. A
frame of fewer than four words whose CRC is good records only a
``length`` fault. The cycle number is compared with the cycle of the
window open at the frame's second beat, or with the current cycle when
no window is open then.

STATE and LOOPBACK frames are passed on to the resync engine and the
diagnostics with their verdict. They are never written into an image
bank and are no babble.

Comparison and attribution
--------------------------

The compare set is the set of expected channels whose frame passed. The
reference set R is the set of voting channels (ACTIVE or SUSPECT) in
the compare set. When R is empty, the start-up rules below apply and R
is the compare set.

State hash. The hashes of R fall into groups of equal value. If one
group is larger than every other group and has at least two members, it
is the majority group. Every channel of R outside it is attributed a
hash fault. When R holds voting channels, R has at least three members
and there is no majority group, the system trips (``TC_HASH_SPLIT``),
which covers a two-against-two split and three or four different
hashes. With two voting channels that differ, nothing is attributed and
the 1oo2 vote goes on.

Demand. For every demand bit, the reference value is the value held by
at least two channels of R and by more channels of R than the other
value. A channel of R is a demand dissenter when, on some bit, it alone
differs from all the other channels of R and they number at least two.
A dissenter stays in the vote. It is attributed a disagreement, which
makes an ACTIVE channel SUSPECT.

A compared channel matches the majority when its hash equals the hash of
the majority group and its demand equals the reference value on every
bit that has one.

Input cross-check. For every input point, the voting channels of the
compare set are compared. Where they do not all agree, the point's
discrepancy counter rises by one (saturating at 15), and otherwise it
returns to 0. A point is in alarm while its counter is at least
``XCHECK_FILTER`` (1 to 15). A channel is attributed an input
disagreement when a point is in alarm and the channel alone differs from
at least two agreeing channels on it in this cycle.

Analog deviation. For every analog point and every voting channel of
the compare set, the channel is out of band when its value differs from
the point's selected value (see `Analog selection`_, made from the same
channels) by more than the point's band. The channel's deviation
counter for that point rises by one when it is out of band (saturating
at 15) and returns to 0 otherwise. The pair is in alarm while the
counter is at least the point's filter count (a filter count of 0 acts
as 1). The channel is attributed an analog disagreement when it is in
alarm on a point and every other voting channel of the compare set, at
least two, is within band on that point in this cycle. Disabled points
are not checked.

Attribution needs three voting channels. At a start-up decision the
compare set only finds the majority that the start-up rules use, and no
channel is attributed a fault or named a dissenter. With two voting
channels, a difference raises an alarm and is never attributed.

Channel health
--------------

Each channel is in one of five states.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - State
     - Votes
     - Meaning
   * - ``CH_ACTIVE``
     - yes
     - healthy
   * - ``CH_SUSPECT``
     - yes
     - an attributed disagreement has been seen
   * - ``CH_ISOLATED``
     - no
     - failed, frames ignored
   * - ``CH_RESYNC``
     - no
     - receiving a state snapshot
   * - ``CH_PROBATION``
     - no
     - compared, must show 16 clean cycles

After reset every channel is in PROBATION with a count of 0.

The decision takes, for each channel, the rules below in order. A hard
fault is a failed frame (``frame_ok`` is 0) or an attributed hash fault.
A disagreement is an attributed demand, input or analog disagreement.

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - From
     - Condition
     - Outcome
   * - any but ISOLATED
     - software isolate
     - ISOLATED
   * - ACTIVE
     - hard fault
     - ISOLATED
   * - ACTIVE
     - disagreement
     - SUSPECT with a persistence count of 1, or ISOLATED when
       ``PERSIST_LIMIT`` is 1
   * - SUSPECT
     - hard fault
     - ISOLATED
   * - SUSPECT
     - software resync request
     - RESYNC
   * - SUSPECT
     - disagreement
     - count plus 1; ISOLATED when it reaches ``PERSIST_LIMIT``
   * - SUSPECT
     - no disagreement
     - stays, count back to 0
   * - ISOLATED
     - software resync request, or ``AUTO_RESYNC`` set for the channel
     - RESYNC
   * - RESYNC
     - resync committed
     - PROBATION with a count of 0
   * - RESYNC
     - resync aborted
     - ISOLATED
   * - PROBATION
     - failed frame
     - ISOLATED
   * - PROBATION
     - R holds at least two voting channels with a majority group, and
       the channel matches the majority
     - count plus 1; ACTIVE when it reaches 16
   * - PROBATION
     - R holds at least two voting channels with a majority group, and
       the channel does not match it
     - ISOLATED
   * - PROBATION
     - otherwise
     - count holds

A channel's state therefore never rises except along ISOLATED, RESYNC,
PROBATION and ACTIVE, and a channel re-enters the vote only after a
resync and 16 clean probation cycles. SUSPECT is left only by isolation
or by a software-requested resync.

Start-up rules apply at every decision that begins with no voting
channel. For every PROBATION channel, the count rises by one (holding
at 16) when its frame passed and it matches the majority of the compare
set, and otherwise returns to 0. No channel is isolated by these rules.
When at least two channels have a count of 16, all channels with a
count of 16 become ACTIVE together. A channel that reaches 16 alone
waits at 16 for a second one.

The system mode follows from the number of voting channels after the
decision.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Voting channels
     - Mode
     - Trip quorum
   * - 4
     - ``MODE_2OO4``
     - two demands
   * - 3
     - ``MODE_2OO3``
     - two demands
   * - 2
     - ``MODE_1OO2``
     - one demand
   * - 1
     - ``MODE_1OO1``
     - one demand
   * - 0
     - ``MODE_NONE``
     - every output de-energized

Two failures in one cycle from 2oo4 therefore land in 1oo2 at once.

Degraded timer. At the decision that enters 1oo1, the remaining count is
loaded from ``DEGRADED_CYCLES``. At every later decision in 1oo1 it
falls by one, stopping at 0. The cause ``TC_DEGRADED`` is present while
the mode is 1oo1 and the count is 0, so a value of 0 trips at once.
Leaving 1oo1 clears the timer.

The cause ``TC_NO_VOTER`` is present while the mode is ``MODE_NONE``.
The cause ``TC_HASH_SPLIT`` is present from the decision that found the
split to the next decision.

Software commands
~~~~~~~~~~~~~~~~~

``CHAN_CMD`` writes a command into a pending set, and the next decision
takes every pending command at once and clears the set. A command
written while a decision is being made waits for the next one.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Command
     - Effect at the decision
   * - isolate
     - the named channels go to ISOLATED
   * - resync
     - the named channels go from ISOLATED or SUSPECT to RESYNC; other
       states ignore it
   * - restart
     - taken only while the system is tripped: every channel goes to
       PROBATION with a count of 0, leaving the vote, so that start-up
       probation runs again; refused otherwise, and the refusal is shown
       in ``CMD_STATUS``

Isolate wins over resync for the same channel at the same decision, and
restart wins over both. Isolate and restart also win over a resync
result taken at the same decision, which is then an abort. A command
written on the clock on which the decision samples its inputs waits for
the next decision.

Voting
------

For every output, the voters count the voting channels that demand it
de-energized (demand bit 0). An output is de-energized when the count
reaches the trip quorum of the mode. A group of 32 outputs with its bit
set in ``GROUP_1OO2`` is de-energized when any voting channel demands
it. An analog point in trip state de-energizes every output of its
group when its group is enabled. With no voting channel every output is
de-energized. The applied words of the safety peer link are ANDed into
the voted outputs of their target groups (see `Safety peer link`_). A
paired STANDBY that has the primary's decision telegram votes with the
primary's analog group trip word and applied peer words (see
`Tracking`_). While the system is tripped the output image is all zero.

The agreed input bit is the value held by most channels of the voting
set, with a tie giving 0.

Voter and health manager run twice, the second copy with every state
register complemented. The copies are compared on every clock, and any
difference trips the system (``TC_DUP``). An output is energized only
when both voters say so.

Analog selection
----------------

Each of the 256 analog points has an entry in the analog point table
(see `Analog point table`_). The values of the selecting channels are
sorted, v1 <= v2 <= ... <= vN.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - N
     - Selected value
   * - 4
     - v3 for a high trip, v2 for a low trip
   * - 3
     - v2
   * - 2
     - v2 for a high trip, v1 for a low trip
   * - 1
     - v1
   * - 0
     - 0

Of two candidate values, the one nearer the trip is taken whatever its
distance from the setpoint. With readings of 900, 990, 32,767 and 32,767
against a high trip at 1,000, the selected value is 32,767 and the point
trips, as two of four channels are past the setpoint.

The trip comparison uses the selected value of the agreed pass. For a
high trip the point enters trip state when the value is at least the
setpoint, and leaves it when the value is below the setpoint minus the
hysteresis. For a low trip the point enters trip state when the value is
at most the setpoint, and leaves it when the value is above the setpoint
plus the hysteresis. The arithmetic is exact (no wrap). Trip states are
0 after reset, held while no channel votes, and 0 for a disabled point.

Safe state
----------

The system trips when any cause is latched.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Cause
     - Source
   * - 0
     - ``TC_NO_VOTER``
     - mode is ``MODE_NONE`` (present while so)
   * - 1
     - ``TC_DEGRADED``
     - 1oo1 timer expired (present while so)
   * - 2
     - ``TC_HASH_SPLIT``
     - no majority among three or more voting hashes
   * - 3
     - ``TC_WATCHDOG``
     - window watchdog
   * - 4
     - ``TC_DUP``
     - voter or health copies differ, or the self-test port is active
       outside a test (present while so)
   * - 5
     - ``TC_ECC``
     - uncorrectable error in data in use
   * - 6
     - ``TC_CFG_CRC``
     - the scheduled configuration CRC job found an active bank that
       differs from its committed CRC; a commit mismatch never trips
   * - 7
     - ``TC_SOFTWARE``
     - write to ``SW_TRIP``
   * - 8
     - ``TC_RESET``
     - set by reset
   * - 9
     - ``TC_PEER``
     - safety peer link enabled, set to trip on loss and not OK
       (present while so), never on a paired STANDBY
   * - 10
     - ``TC_PAIR_PRIMARY``
     - the primary shows a trip to a paired STANDBY (present while so,
       see `Pair trips`_)
   * - 11
     - ``TC_PAIR``
     - takeover or claim while not ready, a release that shows a trip,
       or the standby's readback check (see `Pair trips`_)

A trip drives ``out_enable_o`` low and ``out_enable_n_o`` high, and
forces the output image to zero, within 64 clocks of the cause whatever
the output link does. The trip
latches until it is acknowledged. The system is tripped after reset
with ``TC_RESET`` latched.

Watchdog. The window watchdog measures the clocks between the ends of
consecutive per-cycle output frames (the last beat of the frame
transferred). An interval shorter than ``WDOG_MIN`` or longer than
``WDOG_MAX`` latches ``TC_WATCHDOG``. An interval longer than
``WDOG_MAX`` latches ``TC_WATCHDOG`` on the clock after it passes
``WDOG_MAX`` clocks, without waiting for the frame. The watchdog starts
at the end of the first per-cycle output frame after reset and runs
whether or not the system is tripped.

Acknowledge. The trip is released by two APB writes: the key 0xA5A5_5A5A
to ``ACK_ARM``, then the key 0x5A5A_A5A5 to ``ACK_CONFIRM`` within
``ACK_WINDOW`` clocks. The confirm is accepted only when the arm is
still valid, no cause is present in the clock of the confirm, and the
trip frame (the frame offered after the newest cause, not a per-cycle
frame) has been accepted by the output module. A cause that is newly
latched while armed disarms, and a level cause that is already present
does not. An event cause that recurs while it is latched does not
disarm. A refused confirm leaves the trip latched and is shown in the
acknowledge status, ``STATUS`` bits 11:8: bit 8 armed (an arm not yet
used by a confirm and not expired), bit 9 last confirm refused for a
present cause, bit 10 refused because the trip frame was not accepted,
bit 11 refused because the arm was missing or had expired. A refused
confirm sets the bit of every reason that holds at its clock. Bits 11:9
clear at the next arm. Every refused confirm sets ``IRQ_STATUS`` bit 7, also when its
reasons were already shown. Both writes are accepted from APB alone; the
diagnostic port is refused on both. On release the latched causes are
cleared, and the outputs are enabled at the end of the first per-cycle
output frame without the trip flag that the output module accepts after
the release.

Maintenance mode is entered and left by the same kind of two-step
write: the key 0x4D41_494E to ``MAINT_ARM``, then 0x434F_4E46 to
``MAINT_CONFIRM`` within ``ACK_WINDOW`` clocks, each from APB alone.
Each accepted pair toggles the mode. Maintenance mode only widens what
the diagnostic port may write.

Output frames
-------------

One per-cycle output frame is sent for every evaluation, starting at the
vote pass, with the trip flag set and an all-zero image while tripped. A
pending pulse test command rides in it. The command is taken on the
clock on which the vote pass starts, unless the system is tripped then.
A ``PULSE_CMD`` write that completes on that clock is taken. A frame
that starts later, because the output link is still busy with the frame
before, carries the command taken at its pass start and not one armed in
the meantime.

When a cause is newly latched, any output frame in flight is cut: its
next beat carries zero data with ``tlast`` high, so that the module
sees a frame of the wrong length and discards it. A beat already
offered is held until it transfers, as the stream rules require, and
the cut beat follows it. Within 64 clocks of the cause a trip frame is
offered, unless the module holds ``tready`` low on a beat already
offered, in which case the trip frame follows the cut beat at once. The
enable pair de-energizes the outputs whatever the link does.

After reset a trip frame is offered as for any other cause. The causes
present at reset (``TC_RESET`` and ``TC_NO_VOTER``) are latched by the
first clock after the domain leaves reset, and ``om_tx_tvalid_o`` rises
with the header of the trip frame on the second clock, one clock after
the ready outputs, so these causes do not cut it. The header is the
first beat on the link after reset, and the frame is sent whole unless
a cause is newly latched while it is in flight.
``STATUS.TRIP_FRAME`` is set once its last beat has transferred. A
later cause cuts and restarts it, clearing the flag.

A readback is compared with the last frame sent whole that has the
readback's trip flag, a trip frame with its zero image, and its cycle
number must be that frame's. A mismatch of any bit of a group sets the
group's bit in ``READBACK_ALARM``, which holds the result of the latest
compare. A readback frame with a bad CRC, a wrong type or length, or a
cycle number other than that frame's is counted in ``READBACK_FAULTS``
and not compared. The pulse result of the answered frame goes into
``PULSE_RESULT`` when that frame carried a pulse test. The readback of a
per-cycle frame sent whole before a trip is compared with the image of
that frame, although the trip has already zeroed the outputs.

Resync
------

A channel in RESYNC rejoins through a state snapshot streamed from a
donor. The transfer protocol, its frame order on each link and its
races are specified in the protocol models document (section Resync
model), and the rules there bind the hub and the channels. This
section adds what that model leaves out.

Requests. A channel enters RESYNC at a decision (software resync
command, or ``AUTO_RESYNC`` for an ISOLATED channel). The engine keeps
the channels in RESYNC in a queue in the order in which they entered
it, lower channel numbers first at one decision, and serves one at a
time.

Start. At a tick k at which the engine is idle, the head of the queue
is still in RESYNC, at least two channels vote and the hub is not a
paired STANDBY, the resync of cycle k starts. The donor is the
lowest-numbered voting channel that belonged to the majority hash
group at the latest decision, or the
lowest-numbered voting channel when that decision found no majority
group or no member of the group votes after it. The group is formed over
the reference set R of that decision (see `Comparison and
attribution`_). A PROBATION channel that matched the group and became
ACTIVE at that decision was not in R, so it was not a member and is
not chosen as donor, even when it is the lowest-numbered voting channel.
At a start-up decision R is the compare set. ``FT_SNAP_REQ``
goes to the donor and ``FT_START`` to the rejoining channel, each with
the snapshot cycle k in payload word 0 and in header word 1.

Chunks. The donor sends its state at tick k as ``FT_STATE`` frames of 1
to 256 payload words, with word 1 holding k, chunk indexes 0, 1, 2 and
so on, and the last chunk flagged. A snapshot holds at most 16,384
words (64 chunks), and a chunk index of 64 or more is a wrong index. A
chunk is forwarded on the rejoining link as ``FT_STATE_FWD`` with the
same payload, index and last flag, word 1 holding k. The engine holds
at most two chunks in its buffer and has at most two credits
outstanding, counted together. ``FT_CREDIT`` carries the index of the
chunk it allows in payload word 0.

Check. The CRC-64 of the snapshot runs over the payload words of the
chunks in index order. The pair hashes of cycle k agree when the donor
belongs to the majority hash group of the evaluation of cycle k and
that group holds at least two voting channels, and the snapshot must
then equal the donor's cycle-k hash.

Result. The engine aborts for the reasons below, and each reason is
counted and recorded (``EV_RESYNC``). A commit moves the channel to
PROBATION with a count of 0 and its receiver relearns the link
sequence from the next good frame once ``FT_COMMIT`` has left. An abort returns it to ISOLATED,
from where ``AUTO_RESYNC`` or a new command queues it again.

.. list-table:: Result codes
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Result
     - Condition
   * - 0
     - committed
     - snapshot whole, pair hashes agree and equal its CRC-64
   * - 1
     - donor fault
     - the donor leaves the voting set at a decision
   * - 2
     - timeout
     - still transferring at tick k + ``RESYNC_TIMEOUT``
   * - 3
     - chunk CRC
     - a donor ``FT_STATE`` frame with a bad CRC, or with a length, ID
       or sequence fault, or with no payload
   * - 4
     - chunk index
     - a chunk of cycle k with an index other than the next, or after
       the last chunk
   * - 5
     - chunk credit
     - a chunk of cycle k with no credit outstanding at its first beat
   * - 6
     - pair hashes differ
     - the pair hashes of cycle k do not agree
   * - 7
     - snapshot mismatch
     - the CRC-64 differs from the pair hash
   * - 8
     - pair lost
     - fewer than two voting channels after a decision
   * - 9
     - isolate
     - software isolate of the rejoining channel
   * - 10
     - buffer ECC
     - an uncorrectable word in the chunk buffer
   * - 11
     - role change
     - the hub stops being PRIMARY while the transfer runs or its result
       waits for a decision (see Role change below)

Where several reasons meet at one decision, the lowest code other
than 0 is counted, so a software isolate of the donor counts as a donor
fault. A buffered word that reads uncorrectable while its chunk is
forwarded latches ``TC_ECC`` and ends the resync with code 10. The
forwarded frame still carries its declared length, and its CRC word is
inverted, so the rejoining channel discards it and never loads a
corrupt word. A reset in mid-transfer abandons the frames on every
link (see `Resets`_) and every channel restarts in PROBATION.

Role change. When the hub stops being PRIMARY (to STANDBY or ALONE)
while a transfer runs or its result waits for a decision, the resync
ends at once with code 11 and the queue is cleared. Channels still in
RESYNC enter the queue again at the next decision. From the clock of
the role change no further ``FT_START``, chunk, ``FT_SNAP_REQ`` or
``FT_CREDIT`` of the transfer is offered. A frame whose first beat was
already offered goes out whole, because an offered beat must stay on
the stream until it is taken. ``FT_ABORT`` then closes the transfer on
the rejoining link, unless ``FT_START`` had not yet been offered, in
which case the rejoining channel receives nothing of it. The hub sends
the abort itself, rather than leaving the channel to notice the role
change, because a released hub that claims again at its own epoch may
send no frame marked STANDBY in between, and a channel that kept
following it would still hold the transfer open at the next
``FT_START``. When a decision had already taken the result, its marker
is sent as usual, and a chunk not yet offered is dropped here too.

Rate. The rejoining link carries the forwarded chunks and its own SYNC
frames. With a 1 ms cycle, a donor answering at once and the rejoining
link taking a beat on half of the clocks, a 64 KiB snapshot (16,640
beats with headers) leaves within about 34,000 clocks of tick k, before
tick k+1.

Decision. The decision that reports the pair hashes of cycle k (the
decision of cycle k) only moves a finished transfer to a known result,
and the rejoining channel leaves RESYNC at the first decision after
that, as in the protocol models document (section Resync model). A
commit is therefore taken at the decision of cycle k+1 at the earliest,
even when the last chunk left before the evaluation of cycle k, and the
channel votes from the decision of cycle k+17 at the earliest. An abort
for differing pair hashes, a donor fault, a lost pair or an isolate is
taken at the decision at which it arises. Any other abort is taken at
the first decision after it arises.

A faulty donor ``FT_STATE`` frame also fails the donor's next verdict
(see `Receivers`_). When the frame ends after the verdict of cycle j
and before the decision of cycle j, that decision still sees the donor
voting and takes the chunk CRC abort (code 3), and the donor is
isolated at the decision of cycle j+1. When it ends before the verdict
of cycle j, the donor is isolated at the decision of cycle j and the
resync ends there as a donor fault (code 1).

Safety peer link
----------------

The safety peer link connects the block to a second logic solver, so
that a trip on one side can de-energize chosen output groups on the
other. The transport between the two (SerDes, fibre, a switch) is not
trusted. The link layer alone detects corruption, repetition, deletion,
insertion, wrong order, delay and masquerade. Each side sends one
telegram per safety cycle on ``peer_tx`` and receives the peer's
telegrams on ``peer_rx``. The unit ``ery_peer_link`` owns both ports.
Its telegram layer (CRC, sequence, echo, round-trip watchdog and link
states) is shared with the pair link of `Hot-standby pairing`_.

Telegram
~~~~~~~~

A telegram is six 32-bit words, with ``tlast`` on the sixth.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Word
     - Name
     - Content
   * - 0
     - header
     - [31:24] telegram type 0x31, [23:16] sender's pair epoch bits
       7:0, [15] sender tripped, [14:12] sender mode (``sys_mode_e``),
       [9:8] state of the link the sender receives (``peer_state_e``);
       every other bit is sent as 0 and not checked
   * - 1
     - sequence
     - number of this telegram, counting every telegram the sender
       started since its link was enabled, from 0, wrapping at 2^32
   * - 2
     - echo
     - sequence number of the newest valid telegram the sender has
       received since its link was enabled, 0 before the first
   * - 3
     - cross-trip 0
     - 32 outputs of the sender's local group ``TX_GROUP0``, 1 energize
   * - 4
     - cross-trip 1
     - 32 outputs of the sender's local group ``TX_GROUP1``, 1 energize
   * - 5
     - CRC
     - CRC-32P4 of words 0 to 4

The CRC is CRC-32P4: polynomial 0xF4ACFB13, reflected input and output,
final XOR 0xFFFF_FFFF, as in the AUTOSAR E2E profile 4. Its register
starts from a 32-bit connection ID instead of 0xFFFF_FFFF. The ID is
never sent. A sender starts from its ``PEER_TX_ID`` and a receiver from
its ``PEER_RX_ID``, so a telegram from the wrong sender, or delivered
to the wrong receiver, fails the CRC. Words 0 to 4 are taken in the
order sent, each as four bytes with bits 7:0 first, that is bit 0 of
the word first. The CRC word holds the CRC value with its bit 0 in
``tdata`` bit 0. With an ID of 0xFFFF_FFFF the CRC of the bytes
"123456789" is 0x1697_D06A. The telegram 0x3100_4200, 0x0000_0010,
0x0000_000F, 0xFFFF_FFFF, 0xFFFF_0000 carries the CRC 0xC673_4910 under
the ID 0x0000_CAFE and 0xB2F8_2424 under 0x0000_BEEF.

Receive
~~~~~~~

``peer_rx_tready_o`` is high outside reset, and every beat is taken on
the clock it is offered, so a stalled or babbling link never delays
anything else. The receiver frames beats at ``tlast`` at all times,
also while the link is disabled. After reset it drops beats up to and
including the first ``tlast``. A telegram is the run of beats up to a
``tlast``. Its checks are made in this order, and the first that fails
gives the reason:

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Code
     - Reason
     - Failing telegram
   * - 1
     - short
     - ``tlast`` on one of the first five beats
   * - 2
     - long
     - no ``tlast`` on the sixth beat; the beats up to the next
       ``tlast`` are dropped and the telegram counts once, at its
       ``tlast``
   * - 3
     - CRC
     - word 5 differs from the CRC of words 0 to 4 under ``PEER_RX_ID``
   * - 4
     - type
     - header bits 31:24 are not 0x31
   * - 5
     - sequence
     - the sequence number is not one above that of the latest valid
       telegram, while the sequence is not being relearned
   * - 6
     - watchdog
     - (no telegram) the round-trip watchdog expired

A telegram that passes all five checks is valid. The sequence is
relearned, so any number is taken, from the clock the link enters
STARTUP or FAILED up to the first valid telegram in STARTUP. The
outcome of a telegram is decided on the clock after its last beat. A
telegram whose first beat came before the clock on which the link was
enabled, disabled or entered STARTUP is dropped without a count, and so
is every telegram while the link is disabled.

Epoch. A pair of hubs sends its peer telegrams from whichever hub is
PRIMARY, under one sending ID, and header bits 23:16 carry the low byte
of that hub's pair epoch (0 from a hub with pairing disabled). After
the type check, the receiver takes d, the epoch of the telegram minus
that of the latest valid telegram, modulo 256. With d from 1 to 127
the telegram's epoch is higher, the sequence is relearned from it
without a sequence fault, and the link stays in its state. With d from
128 to 255 the telegram is from an earlier primary. It is dropped
without any effect, counted in ``PEER_EPOCH`` and is neither valid nor
invalid. While the sequence is relearned any epoch is taken. A remote
solver therefore sees one sender across a takeover or handover of the
pair, whether or not the old primary sent its last telegram, and a
telegram of the old primary that a switch delivers late does not fail
the link. With epochs that never change, as from an unpaired hub, the
receiver behaves as before.

Round-trip watchdog
~~~~~~~~~~~~~~~~~~~

Arrival gaps alone do not bound the age of the data, because a queue
in the transport can hold every telegram just under any gap limit. The
watchdog therefore times the round trip. It counts microseconds (64
clocks) since its latest restart while the link is enabled, and it is
held at 0 while the link is DISABLED. It restarts on these events:

* the configuration boundary that enables the link,
* each entry to STARTUP,
* a valid telegram whose echo is the marked sequence number or later,
  that is, whose echo minus the marked number, modulo 2^32, is below
  2^31,
* its own expiry.

The first telegram that starts on ``peer_tx`` after a restart is
marked, and its sequence number is kept. Until then no echo restarts
the watchdog. A valid telegram restarts it on its echo in any enabled
state, FAILED included. The watchdog expires when its count reaches
``PEER_WDOG``. An expiry is counted, is reason 6, and sends STARTUP or
OK to FAILED. Expiries in FAILED are counted too and leave the state
as it is. On a clock where the link enters STARTUP the watchdog
restarts for that entry, and an expiry due on that clock is not
counted.

A valid telegram that echoes the marked number was built by the peer
after the marked telegram was sent, which was after the restart. Each
later valid telegram was built later still, because sequence numbers
only grow. While the link is OK, the newest valid telegram received
was therefore built by the peer less than 2 x ``PEER_WDOG``
microseconds before the current clock. This is the bound on the age of
applied words: at the start of a vote pass with the link OK, the
newest telegram in the held words was built less than
2 x ``PEER_WDOG`` microseconds earlier. Older telegrams in the same
held word can only de-energize outputs. ``PEER_WDOG`` must exceed the
local ``PERIOD``, the peer's cycle and twice the transport delay
together. In a pair, no peer telegram is sent between the last one of a
lost primary and the first one of the new primary, and a standby marks
no telegram of its own, so ``PEER_WDOG`` of both hubs and the remote
solver's watchdog must also cover the takeover time of `Channel
processors and output modules`_ (6.97 ms with the reset values), or the
link fails at every takeover after a loss.

Link states
~~~~~~~~~~~

.. list-table:: ``peer_state_e``
   :header-rows: 1
   :widths: 10 16 74

   * - Code
     - State
     - Meaning
   * - 0
     - DISABLED
     - ``PEER_CTRL`` bit 0 is clear; nothing is sent, nothing applied
   * - 1
     - STARTUP
     - counting consecutive valid telegrams
   * - 2
     - OK
     - the peer's words are applied
   * - 3
     - FAILED
     - a telegram failed or the watchdog expired

.. list-table:: Transitions
   :header-rows: 1
   :widths: 22 18 60

   * - From
     - To
     - When
   * - any
     - DISABLED
     - at the configuration boundary that commits ``PEER_CTRL`` bit 0
       clear
   * - DISABLED
     - STARTUP
     - at the configuration boundary that commits bit 0 set
   * - STARTUP, OK, FAILED
     - STARTUP
     - at a configuration boundary that commits a new ``PEER_TX_ID``
       or ``PEER_RX_ID`` with the link enabled
   * - STARTUP
     - OK
     - a valid telegram brings the count of consecutive valid telegrams
       since the entry to STARTUP to ``PEER_CTRL`` bits 15:8 or more,
       and the watchdog has restarted on an echo since that entry, the
       echo of that telegram included
   * - STARTUP, OK
     - FAILED
     - an invalid telegram, or a watchdog expiry
   * - FAILED
     - STARTUP
     - a restart command (``PEER_CMD`` bit 0), or, with
       ``PEER_CTRL`` bit 2 set, the next configuration boundary

The unit takes each configuration boundary on the clock after
``cfg_boundary``, where the committed values show. The transitions at a
boundary, the automatic restart and the build of the telegram therefore
fall on that clock.

A restart command is a write of ``PEER_CMD`` through the safety gate
with bit 0 set in a written byte 0. It is taken only on a clock where
the link is FAILED, and then clears ``PEER_STATUS`` bit 6. Otherwise it
has no effect and sets that bit. Automatic restart happens at most once
per local cycle. Entering STARTUP sets the held and newest words to all
ones and restarts the watchdog and the count of consecutive valid
telegrams. That count grows with each valid telegram in STARTUP and OK,
holds in FAILED and is cleared when the link is disabled. Telegrams
that are valid in FAILED update the echo and the latest sequence
number, but neither the held words nor the state.

Held and applied words
~~~~~~~~~~~~~~~~~~~~~~

A peer demand shorter than the local cycle must still reach a vote
pass. For each received word k (cross-trip 0 and 1) the unit keeps a
held word, the AND of the word k of every valid telegram taken in
STARTUP or OK since the latest vote pass start, and the newest word,
that of the newest such telegram. The clock on which a vote pass starts
samples the held words and then sets each held word to its newest word.
A telegram taken on that clock is ANDed in after this restart. One pass
therefore never mixes two samples. A telegram whose last beat
transfers on clock c is in the sample of a vote pass that starts on
clock c + 2 or later, and never in one that starts earlier.

Each received word has a map entry in ``PEER_MAP``: an enable, a
target output group and an action while the link is not OK. At the
start of each vote pass the applied word of entry k is formed from the
map and the link state of that clock, before any transition on it:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Condition
     - Applied word k
   * - link DISABLED, or entry k disabled
     - none, the entry has no effect
   * - link OK
     - the sampled held word k
   * - link not OK, action de-energize (bit set)
     - 0
   * - link not OK, action ignore (bit clear)
     - all ones

The voters AND the applied word of each enabled entry into the voted
outputs of its target group, in both copies, like an analog group trip.
Two entries with one target group both apply. The applied words stay
in force for the whole pass. With the link disabled the vote is that
of the local channels alone. The applied words of the latest pass are
readable in ``PEER_APPLIED0`` and ``1``.

Link loss as a trip cause
~~~~~~~~~~~~~~~~~~~~~~~~~

With ``PEER_CTRL`` bits 0 and 1 set, ``TC_PEER`` is a level trip cause,
present while the link is not OK, STARTUP included. The trip cannot be
acknowledged until the link is OK, and a link that has not reached OK
after it was enabled also holds the trip. ``trip_o`` follows the link state
register and ``PEER_CTRL`` bit 1, so it is high exactly while the state
is STARTUP or FAILED and that bit is set.

Transmit
~~~~~~~~

On the configuration boundary of each cycle, with the link enabled in
any state, the unit builds the telegram of the cycle. Its cross-trip
words are the voted words of the local groups ``TX_GROUP0`` and
``TX_GROUP1`` as voter copy A formed them before the applied peer words
were ANDed in, and 0 while the system is tripped on that clock. A word
sent after the peer AND would let two solvers that map groups onto each
other hold each other de-energized for good after any trip. The unit
keeps the latest word of each group from the vote words, 0 until the
first after reset. The words are taken during the vote pass with the
``TX_GROUP0`` and ``TX_GROUP1`` in force then, so the telegram built on
a boundary that changes them still carries the groups of the pass that
ended there. The header carries the tripped flag, the mode and the link
state that the clock leaves the link in (STARTUP on the boundary that
enables it), and the echo is the sequence number of the newest valid
telegram received. A trip that the boundary's own transition causes is
not in that telegram. On a paired hub the header also carries the pair
epoch, and a STANDBY builds no telegram (see `Duties of a standby`_).

A telegram starts on the clock its first beat is first offered, because
an offered beat must stay on the stream until it is taken. A telegram
built while the stream is free starts on the clock after it is built.
One built while another is being sent waits behind it and starts on
the clock after that one's last beat. A waiting telegram is replaced
by the next one built and counted in ``PEER_TX_REPLACED``. The sequence
number counts only telegrams that start, so a replacing telegram takes
the number of the one it replaced. The CRC starts from the
``PEER_TX_ID`` of the clock before the telegram starts and is computed
a word per clock as it is sent. A telegram started before a boundary
that disables the link is sent whole, and a waiting one is discarded
there.

Records and counters
~~~~~~~~~~~~~~~~~~~~

Every invalid telegram and every watchdog expiry is counted by reason.
An ``EV_PEER`` record is written only when the link state changes, so
a babbling transport cannot flood the event ring or its FIFO. Its data
gives the reason of the change (0 for a change not caused by a fault),
the previous and the new state, and the number of invalid telegrams
since the previous ``EV_PEER`` record, the one that caused the change
included and expiries left out. An invalid telegram and an expiry on
one clock are both counted, and the expiry gives the reason. The record
is offered, and ``state_change_o`` pulses for ``IRQ_STATUS`` bit 14, on
the clock after every change of the link state. Every counter of the
window saturates at all ones and returns to 0 only at reset.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - last beat of a telegram on the clock a vote pass starts
     - the telegram is in the sample of the next pass
   * - commit that enables, disables or changes an ID while a
       telegram arrives
     - the telegram is dropped without a count
   * - commit that changes only ``PEER_MAP`` while telegrams flow
     - the new map applies from the first vote pass after the boundary,
       the held words and the state carry on
   * - restart command on the clock the link fails
     - refused, ``PEER_STATUS`` bit 6 set, the link stays FAILED
   * - watchdog expiry and a valid echo on one clock
     - the expiry wins
   * - watchdog expiry and an invalid telegram on one clock
     - both counted, the expiry gives the reason
   * - watchdog expiry and an entry to STARTUP on one clock
     - the watchdog restarts for the entry, the expiry is not counted
   * - valid telegram completing STARTUP and an expiry on one clock
     - the expiry wins, the link goes to FAILED
   * - transmit trigger while the previous telegram waits
     - a started telegram is sent whole, one waiting behind it is
       replaced and counted
   * - valid CRC and type, higher epoch and a sequence number that
       does not follow
     - valid, the sequence is relearned, the state stays
   * - valid CRC and type, lower epoch
     - dropped and counted in ``PEER_EPOCH``, nothing else changes

Reset
~~~~~

During reset ``peer_rx_tready_o`` and ``peer_tx_tvalid_o`` are low. A
telegram in flight in either direction is abandoned without its tail,
so the peer sees a short telegram or a silence and its link fails. The
configuration returns to its reset values, so the link is DISABLED and
nothing is sent until a commit enables it. The receiver drops beats up
to the first ``tlast``. The sequence of sent telegrams starts again at
0 at each enable, and the counters return to 0.

Hot-standby pairing
-------------------

Two hubs, side A and side B, on separate chips with separate clocks of
the same nominal frequency, can run as a pair. One is PRIMARY. Its SYNC
frames pace the channels and its output frames drive the plant. The
other is STANDBY. It receives the same channel frames and readback
frames over its own links, evaluates every cycle itself, takes the
primary's decision over the pair link and sends its own frames, marked
as the standby's, so that it can take over without a change in any
output. The unit ``ery_pair_ctrl`` owns the role, the epoch, readiness,
takeover and handover.

Pairing is enabled by ``PAIR_CTRL`` bit 0 in the core bank, which is
clear after reset. With it clear, the role is ALONE, the pair link is
DISABLED, ``pair_tx_tvalid_o`` stays low, every field that this section
adds to a frame or telegram is sent as 0, the trip causes
``TC_PAIR_PRIMARY`` and ``TC_PAIR`` are never present, and the hub
behaves exactly as it does without pairing.

Roles and epoch
~~~~~~~~~~~~~~~

.. list-table:: ``pair_role_e``
   :header-rows: 1
   :widths: 10 16 74

   * - Code
     - Role
     - Meaning
   * - 0
     - ALONE
     - pairing disabled
   * - 1
     - PRIMARY
     - claims the plant, its frames are followed
   * - 2
     - STANDBY
     - tracks the primary, its frames are not followed

The side is ``pair_side_i`` (0 for side A, 1 for side B), taken on the
clock on which the domain leaves reset and held until the next reset.

The epoch is a 16-bit number that orders the claims. Side A claims only
odd epochs and side B only even ones, so two hubs never claim one epoch,
and a claim outranks another when its epoch is higher. A hub that claims
takes the lowest epoch of its own side above its current epoch, except
that a released hub claiming again keeps its epoch. A PRIMARY keeps the
epoch it claimed. A STANDBY that takes an acting telegram (see
`Telegrams`_) with a higher epoch than its own takes that epoch, so the
epoch of a running hub never falls. Epoch 0 means that none is known,
and counts as an epoch of side B. The epoch is not expected to reach
65,535 in service, and a claim there keeps the highest epoch of the
hub's side. With pairing disabled it is 0.

Every frame the hub sends on a channel link or the output module link
carries the role in header word 2 bits 25:24 and the side in bit 26,
which is 0 while pairing is disabled (see `Frames`_). SYNC and output
frames also carry the epoch in payload word 0 bits 31:16. The role and
epoch in a frame are those of the clock on which its header is built,
except that the output frames of a hub that has just claimed show
STANDBY until its claim has settled (see `Takeover`_).

.. list-table:: Role changes
   :header-rows: 1
   :widths: 18 18 64

   * - From
     - To
     - When
   * - any
     - ALONE
     - the configuration boundary that commits ``PAIR_CTRL`` bit 0
       clear; the epoch becomes 0
   * - ALONE
     - STANDBY
     - the boundary that commits bit 0 set, on either side; the epoch
       becomes 0
   * - STANDBY
     - PRIMARY
     - a takeover when the pair watchdog has expired (see
       `Takeover`_)
   * - STANDBY
     - PRIMARY
     - a valid release for the acknowledged handover, taken while ready
       (see `Handover`_)
   * - STANDBY
     - PRIMARY
     - a released hub claims again at its own epoch, on a refusal or
       when its pair watchdog expires
   * - PRIMARY
     - STANDBY
     - the release at a handover tick; the epoch is kept
   * - PRIMARY
     - STANDBY
     - an acting decision telegram with a higher epoch; it takes that
       epoch

A role taken at a boundary or a tick shows on the clock after it. A
role taken on a telegram shows on the clock after the telegram's
outcome is decided. Every role change clears readiness and the matched
count. A STANDBY claims PRIMARY only in the three ways above, and a
PRIMARY ignores a decision telegram with a lower epoch.

After reset or the enabling boundary a hub is therefore STANDBY with
epoch 0, and it claims PRIMARY only when its pair watchdog expires. At
a cold start of both hubs side B waits for side A (see `Pair
watchdog`_), so side A claims epoch 1 and side B follows it. A hub that
returns while the other runs as PRIMARY learns the other's epoch from
its decision telegrams and follows it.

Telegrams
~~~~~~~~~

The pair link is a black channel with the telegram layer of the safety
peer link: CRC-32P4 started from a connection ID, a sequence number
that counts every telegram the sender starts since its link was
enabled, the echo of the newest valid telegram received, the round-trip
watchdog and the link states. `Safety peer link`_ defines these, and
this section gives only what differs. Every telegram type has a length
of its own, and all types share one sequence of numbers in each
direction.

.. list-table:: Telegram types of the pair link
   :header-rows: 1
   :widths: 18 8 10 20 44

   * - Type
     - Code
     - Words
     - Sender
     - Sent
   * - ``TG_DECISION``
     - 0x41
     - 34
     - PRIMARY
     - at every vote pass start
   * - ``TG_TRIP``
     - 0x42
     - 6
     - PRIMARY
     - on the clock after the system becomes tripped
   * - ``TG_STATUS``
     - 0x43
     - 11
     - STANDBY
     - at every configuration boundary, except while released
   * - ``TG_RELEASE``
     - 0x44
     - 6
     - the released hub
     - at the handover tick and at each later tick until the release
       ends

Words 0 to 2 of every pair telegram are the header, the sequence number
and the echo, and the last word is the CRC-32P4 of every word before it.

.. list-table:: Header word of a pair telegram
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - 31:24
     - telegram type
   * - 23:8
     - sender's epoch
   * - 7:6
     - sender's role (``pair_role_e``)
   * - 5
     - sender's side
   * - 4
     - sender tripped on the clock the telegram is built
   * - 3:2
     - state of the pair link the sender receives (``peer_state_e``)
   * - 1:0
     - sent as 0, not checked

.. list-table:: ``TG_DECISION`` payload
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Content
   * - 3
     - cycle k of the evaluation
   * - 4
     - clocks from the primary's tick k to the clock on which the first
       beat of this telegram transfers, the tick clock being 0
   * - 5
     - [0] handover announced, other bits 0
   * - 6
     - announced handover cycle h, 0 when none
   * - 7, 8, 9
     - CRC of the core bank, the analog point table and the job table
       in force after the configuration boundary of cycle k
   * - 10
     - [15:0] channel states, channel c in bits 4c+2:4c as in
       ``CHAN_STATE``; [19:16] voting channels; [22:20] mode; [24]
       start-up decision; [25] ``TC_NO_VOTER`` present; [26]
       ``TC_DEGRADED`` present; [27] hash split
   * - 11
     - probation counts, channel c in bits 5c+4:5c
   * - 12
     - persistence counts, channel c in bits 8c+7:8c
   * - 13
     - remaining 1oo1 cycles
   * - 14 to 21
     - analog trip states after the agreed pass of cycle k, point p in
       bit p mod 32 of word 14 + p / 32
   * - 22
     - analog group trip word of this vote pass, bit g set when an
       analog point in trip state de-energizes group g
   * - 23, 24
     - applied peer words 0 and 1 of this vote pass, all ones for an
       entry without effect
   * - 25
     - payload CRC of the previous per-cycle output frame
   * - 26
     - pulse test of this cycle's output frame: [4:0] group, [31] valid
   * - 27
     - pulse test mask
   * - 28
     - peer link: [1:0] state (``peer_state_e``), [2] a sent telegram
       is marked, [23:4] round-trip watchdog count in microseconds
   * - 29
     - peer link sequence number of the next telegram to start
   * - 30
     - peer link marked sequence number
   * - 31, 32
     - peer link held words 0 and 1, just after this vote pass sampled
       and restarted them
   * - 33
     - CRC

Words 10 to 13 hold the health state after the decision of cycle k, as
the live consumers read it. The content of every word is that of the
clock on which the vote pass starts. The payload CRC of an output frame
is the CRC-32C of its 34 payload words, in the byte order of `Check
codes`_. It leaves out the header, so the role, side and link sequence
number do not enter it.

.. list-table:: ``TG_TRIP`` payload
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Content
   * - 3
     - current cycle number
   * - 4
     - [11:0] latched causes (``TRIP_CAUSE``)
   * - 5
     - CRC

.. list-table:: ``TG_STATUS`` payload
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Content
   * - 3
     - cycle of the standby's latest evaluation
   * - 4
     - [0] ready, [1] locked, [2] configuration equal, [3] handover
       acknowledged, [4] release of cycle h refused, [15:8] matched
       count
   * - 5
     - acknowledged or refused handover cycle h, 0 when none
   * - 6, 7, 8
     - CRC of the active core bank, analog point table and job table
   * - 9
     - tick error of the newest decision telegram, signed, in clocks
   * - 10
     - CRC

.. list-table:: ``TG_RELEASE`` payload
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Content
   * - 3
     - handover cycle h
   * - 4
     - [0] the sender was tripped on some clock from tick h to the clock
       on which this telegram is built
   * - 5
     - CRC

Connection IDs. Both hubs hold the same ``PAIR_ID``. Side A sends under
``PAIR_ID`` and expects ``PAIR_ID`` XOR 1, and side B sends under
``PAIR_ID`` XOR 1 and expects ``PAIR_ID``. Two hubs set to the same
side therefore fail every CRC and never reach OK, while both hubs can
hold identical configuration banks.

Receive. ``pair_rx_tready_o`` is high outside reset and every beat is
taken, as on the peer link. The type in the first beat selects the
length. A telegram is short when ``tlast`` comes before the length of
its type and long when it does not come on the last word. A type other
than the four above has no length, so its telegram is checked for its
CRC at its ``tlast`` and then fails as a type fault. The reasons and
their order are those of the peer link, and the outcome of a telegram
is decided on the clock after its last beat.

Acting telegrams. A valid telegram acts when the link was OK before it
or it brings the link to OK. Only acting telegrams reach the role,
watchdog, tracking, tick, readiness, trip and handover rules of this
section. A telegram taken while the link relearns its sequence number
only sets that number, so repeated copies of the telegrams of a lost
hub cannot hold off a takeover.
A valid telegram decided in OK on the clock of a round-trip watchdog
expiry acts, because the link was OK before it. One that would bring
the link to OK on such a clock does not, because the expiry wins.

Transmit. One transmitter carries every type. A telegram already
started is sent whole, and one waiting behind it is replaced by the
next one built and counted in ``PAIR_TX_REPLACED``, so a trip telegram
can replace a waiting decision telegram and the reverse. A telegram
whose build falls on the clock of a role change is built with the new
role. The sequence number counts only telegrams that start.

Link states. The pair link has the states of ``peer_state_e`` with the
transitions of the peer link, with these differences:

* ``PAIR_CTRL`` bit 0 takes the place of the peer enable, a new
  ``PAIR_ID`` that of a new sending or receiving ID,
* STARTUP becomes OK after ``PAIR_CTRL`` bits 15:8 consecutive valid
  telegrams, at least 2 (the relearned one and one in sequence after
  it), and a restart of the round-trip watchdog on an echo,
* FAILED always returns to STARTUP at the next configuration boundary,
  and there is no restart command,
* the round-trip watchdog limit is ``PAIR_WDOG``,
* an invalid telegram and a sequence gap do not fail the link.

The pair link therefore leaves OK only on a round-trip watchdog expiry
or at a configuration boundary that disables pairing or changes
``PAIR_ID``. An invalid telegram is dropped and counted. A valid
telegram after a gap is taken, its sequence number is relearned from
it, and the gap is counted in ``PAIR_ERR_SEQ``. In OK that telegram
acts, and in STARTUP it restarts the count of consecutive valid
telegrams at 1, while an invalid telegram sets that count to 0. Both
events clear readiness (see `Readiness`_). The peer link keeps its own
rules, under which either event fails the link.

A paired hub sends at least one telegram per cycle in either role, so
the round trip closes within about one cycle.

Pair watchdog
~~~~~~~~~~~~~

Besides the round-trip watchdog, a STANDBY keeps the pair watchdog. It
counts microseconds and expires when the count reaches ``PAIR_WDOG``.
It restarts on the entry to STANDBY and on the outcome of each acting
telegram from the other hub of one of these kinds:

* a decision telegram whose epoch is at least the standby's own,
* a release whose epoch equals the standby's own,
* a status telegram whose epoch is of the standby's own side (even for
  side B, 0 included, odd for side A) and at least the standby's own.

The hub of the side that claimed the epoch that both hold therefore
waits for the other, and at a cold start, with epoch 0 on both, side B
waits for side A. Two hubs that both stand by thus never hold each
other there, and exactly one of them claims. A trip telegram does not
restart the watchdog.

``PAIR_WDOG`` multiplied by 64 must be at least 3 x ``PERIOD`` + 4,096
clocks (a rule of the core bank). The watchdog must be longer than the
largest gap between two decision telegrams as the standby's ticks see
them. Consecutive decision telegrams of a running primary start less
than ``PERIOD`` + ``WIN_CLOSE`` - ``WIN_OPEN`` + 1,100 clocks apart, so
with the rule a single lost or invalid telegram never lets the watchdog
expire, provided the two clocks are within 100 ppm of each other and
the delay of the pair link varies by less than 1,000 clocks.

Tracking
~~~~~~~~

A STANDBY runs the compare pass, the health decision and the agreed
pass of every cycle itself, from its own image banks. After the agreed
pass it holds its vote pass until the decision telegram of the same
cycle has arrived. The standby keeps the newest acting ``TG_DECISION``
whose epoch is at least its own, and a newer one replaces it. A
decision telegram with a lower epoch is ignored.

.. list-table:: One cycle of a pair
   :header-rows: 1
   :widths: 22 39 39

   * - Step
     - PRIMARY
     - STANDBY
   * - tick k
     - SYNC k; a handover due at k releases here
     - SYNC k at the corrected interval; a takeover happens here
   * - evaluation
     - compare pass, decision, agreed pass
     - the same, from its own frames and filter counters
   * - vote pass start
     - builds ``TG_DECISION`` of cycle k, votes with its own results
     - at the match point compares and loads, then votes with the
       primary's words, or votes alone at L
   * - decision telegram taken
     -
     - tick error and correction, cycle number, pair watchdog restart
   * - configuration boundary
     - swaps the banks announced by ``TG_DECISION`` k, builds the peer
       telegram
     - swaps the banks that match ``TG_DECISION`` k, builds
       ``TG_STATUS``

Let L be the clock ``PAIR_DECIDE_LIMIT`` clocks after the evaluation
start of cycle k. The match point is the first clock m before L, after
the agreed pass has ended, on which the kept telegram is one of cycle k
whose outcome was decided on a clock before m. The vote pass starts on
the clock after the match point. The earliest match point is the clock
after the agreed pass ends, so a standby that matches starts its vote
pass at least one clock later than a PRIMARY, which starts it on the
clock after the agreed pass ends. Without a match point the vote pass
starts on L, or on the clock after the agreed pass ends if that is
later, and the standby votes alone. The frame ends of a STANDBY
therefore move by up to ``PAIR_DECIDE_LIMIT`` + ``PAIR_SLEW`` clocks
against those of the primary, which ``WDOG_MIN`` and ``WDOG_MAX`` must
allow.

At the match point the standby compares and then loads:

.. list-table:: At the match point
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Action
   * - words 10 to 13
     - compared with the standby's own decision of cycle k, then loaded
       into the live result registers of both health copies (copy B
       complemented); from the next clock the loaded state is the
       decision's result for every consumer, the vote pass, the SYNC
       frames, the resync engine, the trip causes and the status
       registers included
   * - words 14 to 21
     - compared with the standby's own analog trip states, then loaded,
       so that the next agreed pass starts from them
   * - word 25
     - compared with the payload CRC of the standby's own previous
       per-cycle output frame
   * - words 22 to 24
     - used by the vote pass in place of the standby's own group trip
       word and applied peer words
   * - words 26, 27
     - put into the standby's output frame of cycle k in place of its
       own pulse test
   * - words 28 to 32
     - loaded into the peer link (see `Duties of a standby`_)

Cycle k matches when all three compared items are equal. A cycle voted
alone does not match. The vote pass reads the demand words of the
loaded voting set, except that a voting channel whose frame failed at
the standby reads as zero, which demands de-energize. A standby whose
own links delivered the same frames as the primary's therefore sends
the same output payload as the primary, and one that missed a frame
still keeps the primary's channel states and can only de-energize
more.

The standby's own decision takes no software command and no resync
result (see `Duties of a standby`_). A cycle in which the primary's
decision changed a channel on such a request therefore does not match,
and readiness is regained after ``PAIR_CTRL`` bits 23:16 matched
cycles.

On a STANDBY the live consumers of a decision (the trip causes, the
SYNC builder, the resync engine and the status registers) take its
result only when the vote pass starts: the loaded state at a match
point, or the standby's own result when it votes alone. A decision that
the load replaces therefore never reaches a trip cause or a SYNC frame.
The health records of the standby's own decision are written as without
pairing, and the load writes none.

Health, analog and vote words are loaded only at a match point. A
cycle voted alone keeps the standby's own results. Filter counters that
differ between the hubs (see `After a takeover`_) can make the
decisions differ until they converge. The load path of the health
copies is an input like any other. In self-test mode it is driven from
the test port, and a match point never falls inside a self-test job,
because jobs run in idle time.

Ticks
~~~~~

The standby keeps its ticks on the primary's, and a PRIMARY never
corrects its own. At the outcome of the first kept decision telegram
after each of its ticks, it computes the tick error

   e = s - p - ``PAIR_LATENCY``

where s is the number of clocks from the standby's latest tick to the
clock on which the telegram's first beat transferred at ``pair_rx``
(the tick clock being 0) and p is word 4 of the telegram. If e is at
least ``PERIOD`` / 2, ``PERIOD`` is subtracted once, and if e is below
-``PERIOD`` / 2, ``PERIOD`` is added once. A positive e means that the
standby's tick came early.

The correction c is e limited to the range -``PAIR_SLEW`` to
+``PAIR_SLEW``. The interval from the standby's latest tick to its next
tick becomes ``PERIOD`` + c, but the next tick never comes earlier than
the second clock after the correction, nor earlier than the clock after
the window close of the current cycle, so that a correction never cuts
a window short. When that tick therefore comes later than ``PERIOD`` + c
clocks after the latest one, the difference becomes the correction of
the interval that starts there, until a telegram corrects that interval.
Without this carry a standby whose decision telegrams arrive in the
last clocks of its cycle would never move its ticks. A telegram later
in the same cycle does not correct again. ``PAIR_SLEW`` must exceed the
drift between the two clocks over one cycle, and ``PAIR_LOCK`` must
exceed that drift plus the variation of the pair link delay.

``PERIOD`` in the corrected interval is the value taken at the latest
tick. A new ``PERIOD`` committed at the configuration boundary of the
cycle therefore takes effect from the next tick, as without pairing,
and a correction made after that boundary still adjusts the interval of
the old ``PERIOD``. A correction made on a tick clock adjusts the
interval that this tick starts. One made on the clock before a tick is
due holds that tick for at least one clock, by the second-clock rule.

The standby is locked from a telegram whose error satisfies
-``PAIR_LOCK`` <= e <= ``PAIR_LOCK`` until one whose error does not.
It is not locked after reset or a role change. A large ``PAIR_SLEW``
locks a new standby in fewer cycles, since a standby that is not ready
drives nothing.

Cycle number. The telegram tells the primary's cycle number of the
standby's current cycle: k when e needed no wrap, k+1 when ``PERIOD``
was added (the standby's tick k+1 came before the telegram) and k-1
when it was subtracted. While the standby is not
ready and that number differs from its own, its next tick starts the
primary's number plus 1. A ready standby never changes its cycle
number, and a decision telegram of another cycle simply leaves it to
vote alone. The next tick is the first tick after the clock on which
the number is taken, also when it falls on the following clock or is
moved by a correction made on the same clock.

A reset discards a correction and a cycle number that no tick has used
yet. The first tick after it comes as in `Safety cycle`_ and starts
cycle 1.

Readiness
~~~~~~~~~

The matched count counts consecutive matched cycles and saturates at
255. Readiness is judged at every match point, after the compare:

.. list-table:: A standby is ready at a match point when
   :header-rows: 1
   :widths: 34 66

   * - Condition
     - Meaning
   * - link
     - the pair link is OK
   * - lock
     - the standby is locked
   * - configuration
     - for each bank, the CRC the standby will hold after this
       boundary (its pending CRC if the bank swaps here, else its
       active CRC) equals words 7 to 9 of the telegram
   * - trip
     - the standby's tripped state equals the telegram's tripped bit
   * - matched count
     - the count, with this cycle added, is at least ``PAIR_CTRL``
       bits 23:16

Between match points readiness holds, so the loss of the primary after
its last telegram leaves the standby ready. These events clear
readiness and set the matched count to 0 at once:

* a cycle that does not match at a match point,
* a differing tripped state at a match point,
* an invalid telegram on the pair link, a sequence gap included,
* a kept decision telegram taken after a cycle that the standby voted
  alone, which shows that the primary was still sending,
* a trip newly latched on the standby, whatever its cause,
* a role change.

A round-trip watchdog expiry, a lost lock or a configuration difference
does not clear the count but makes the standby not ready at the next
match point. A pair link that merely goes silent therefore leaves the
standby ready, and a telegram cut off in mid-stream is seen as invalid
only when later beats arrive. The matched count keeps its value across
a cycle voted alone until a later decision telegram arrives.

Takeover
~~~~~~~~

A STANDBY takes over at one of its ticks when its pair watchdog had
expired on the clock before and no acting telegram that restarts it has
its outcome decided on the tick clock. It becomes PRIMARY on that clock
with the lowest epoch of its side above its own, and the SYNC frame of
that tick is its first PRIMARY frame. A single invalid telegram never
causes a takeover.

A ready standby takes over without a change in any output. One that is
not ready also latches ``TC_PAIR``, because its state may differ from
the primary's. At the takeover the new primary's vote pass stops
waiting for a decision telegram, its peer link continues from the
loaded state, and at its first decision as PRIMARY every channel in
RESYNC is isolated as by a software isolate, so that ``AUTO_RESYNC`` or
a command starts its resync again from the new primary.

Settling. A hub that has claimed PRIMARY, by takeover, by a release or
by claiming again, marks its output frames STANDBY until its claim has
settled, while its SYNC frames and telegrams show PRIMARY at once. The
claim settles when the readback of a per-cycle output frame whose vote
pass started after the claim has been checked as in `Pair trips`_, and
the next per-cycle output frame is the first marked PRIMARY. The
modules therefore act on none of its frames until it has seen outputs
sampled after its claim, so a trip that the old primary made up to the
claim is not undone. A settling frame with the trip flag settles the
claim when its readback passes the checks of `Output frames`_. The
modules must answer a frame before the hub's next vote pass starts, or
settling takes one more cycle. Until the claim settles, the scheduler
reports pulse jobs as not run, as on a standby.

Handover
~~~~~~~~

A handover moves the PRIMARY role to a ready standby in two phases, so
that no trip and no lost telegram can leave the plant without a
primary or undo a trip.

Command. A write of ``PAIR_CMD`` with bit 0 set in a written byte 0
requests it. The request is accepted on a clock where the hub is
PRIMARY, its claim has settled, it is not tripped, no handover is
running, the pair link is OK and the newest acting status telegram
shows the standby ready. Otherwise it is refused, counted, shown in
``PAIR_STATUS`` bit 11 and recorded.

Announcement. The first decision telegram built after an accepted
request, that of cycle k, announces the handover for cycle h = k + 1.

Acknowledgement. A standby that is ready and not tripped at the match
point of the announcing telegram acknowledges h in its status
telegrams while it stays so.

Release. At the primary's tick h the handover goes ahead when the
primary is not tripped, no cause is newly latched on the tick clock, the
pair link is OK and the newest acting status telegram, taken after the
announcing telegram started, acknowledges h and shows the standby ready.
The SYNC frame of tick h is still built as PRIMARY. From the clock after
the tick the hub is STANDBY and released, keeps its epoch e, and builds
a ``TG_RELEASE`` for h. It builds one again on the clock after each
later tick, with its tripped state of that clock in the header and in
word 4 whether it was tripped at any time since tick h. It leaves the
released state as an ordinary standby on an acting decision telegram
with an epoch above e, and no other telegram changes its epoch. It
claims PRIMARY again at its own epoch e, at its next tick, after an
acting status telegram that refuses the release of h, or when its pair
watchdog expires. A hub that claims again latches no pair trip, because
it held the plant's state until its release.

Claim. A standby takes a release only while it acknowledges h, only
when the release's epoch equals its own and its cycle is h, and only
before its own second tick after the announcing telegram. A standby
that is ready on that clock becomes PRIMARY with the lowest epoch of its
side above e, and latches ``TC_PAIR`` when the release shows a trip in
its header or in word 4. A standby that is not ready, or a release that
arrives after that window, is refused. The standby then stays STANDBY,
drops its acknowledgement and shows the refusal in its status
telegrams. Every other release of its own epoch that a standby does
not take is refused in the same way, as not ready inside the window and
as late after it or without an announcement. At the end of the window
the standby drops its acknowledgement in any case. A claim during the
wait for a decision
telegram ends the wait, and the vote pass starts on the next clock
with the claimant's own results.

Because the window closes about one cycle after tick h, and the
released hub cannot claim again before its pair watchdog has run for
three cycles or a refusal has arrived, a release held in the transport
can never make a second PRIMARY beside a released hub that has claimed
again.

Cancel. The handover is cancelled, counted and recorded when a cause
is newly latched on the primary at any clock from the accepted request
up to and including tick h, when the conditions of the release do not
hold at tick h, or when the hub stops being PRIMARY first. The
following decision telegrams no longer announce it, and the standby
drops its acknowledgement.

Split claims. A PRIMARY that takes an acting decision telegram with a
higher epoch becomes STANDBY, so a split after a loss of the pair link
ends when the link returns. It keeps that telegram for the match point
of its cycle but takes no tick correction or lock from it. During a split both hubs act as PRIMARY on
the same channel frames and the modules follow the higher epoch, so
software sends its trip, acknowledge and commit writes to both hubs.

Configuration while paired
~~~~~~~~~~~~~~~~~~~~~~~~~~

The commit check of `Configuration banks`_ is unchanged. What differs
is when a matched bank is swapped.

PRIMARY. A bank whose check matches before the clock on which a vote
pass starts is swapped at the configuration boundary of that cycle, as
without pairing. A bank that matches on or after that clock waits for
the boundary of the next cycle. The decision telegram of every cycle
therefore announces, by words 7 to 9, each swap at its boundary.

STANDBY. A standby never swaps on its own. At the configuration
boundary of a cycle that started its vote pass at a match point, each
matched bank whose CRC equals the telegram's CRC for that bank is
swapped. A matched bank that has not been swapped after
``PAIR_CTRL`` bits 31:24 boundaries, counted from the boundary after
its match and including boundaries of cycles voted alone, is rejected
there. It unlocks, ``COMMIT_STATUS`` shows a CRC mismatch for it,
``IRQ_STATUS`` bit 5 is set and ``PAIR_COMMIT`` shows that no match
came from the primary. A commit
that the standby requests after the primary's swap, or whose first
announcing telegram is lost, is therefore still swapped at the next
boundary that has a decision telegram.

A matched bank that waits at a role change follows the rule of the new
role from the next boundary.

A hub counts as paired here while ``PAIR_CTRL`` bit 0 of the active
core bank is set. The commit that sets the bit is therefore swapped as
without pairing, and the commit that clears it is swapped as while
paired. A bank that the pairing control both allows and rejects at one
boundary is swapped.

Pair trips
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Cause
     - Source
   * - 10
     - ``TC_PAIR_PRIMARY``
     - STANDBY, and the newest acting decision or trip telegram with an
       epoch at least the standby's own, or release of its own epoch,
       shows the sender tripped (present while so)
   * - 11
     - ``TC_PAIR``
     - a takeover while not ready, a release that shows a trip, or the
       readback check below

``TC_PAIR_PRIMARY`` lets the standby follow a trip of the primary at
once. It stops being present at a role change, so a hub that takes
over from a tripped primary stays tripped with the cause latched and
can then be acknowledged. While the primary is tripped the standby's
own acknowledge is refused for a present cause.

Readback check. The readback of a per-cycle output frame without the
trip flag that the hub sent whole while STANDBY, or while its claim
settles, is checked whenever it arrives, also after a role change. The
check applies to the outputs of every group whose word in that frame
equals its word in the per-cycle frame before it, except the pulsed
group. When one of these outputs is
1 in the frame and 0 in the readback, ``TC_PAIR`` is latched, because
a primary that was lost just after it tripped may already have
de-energized outputs that the standby's vote would energize again. Only
readback frames that pass the checks of `Output frames`_ are checked.
An output that fails de-energized in the field therefore also trips a
standby.

Duties of a standby
~~~~~~~~~~~~~~~~~~~

While STANDBY the hub differs from a PRIMARY in these points:

* the resync engine starts no transfer, and one running when the hub
  leaves PRIMARY ends with ``FT_ABORT`` as result code 11 (see
  `Resync`_),
* the scheduler reports output pulse and loopback jobs as not run and
  counts them in ``PAIR_SKIPPED``, because the channels and modules
  answer the followed hub alone,
* writes of ``CHAN_CMD``, ``PULSE_CMD`` and ``PEER_CMD`` complete with
  ``pslverr_o`` and no effect, and pending channel commands and an
  armed ``PULSE_CMD`` are cleared at the entry to STANDBY (a refused
  write from the diagnostic port is recorded as ``EV_PORT_REFUSE`` aux
  1 while the safety gate is closed and aux 3 otherwise),
* the peer link receives and counts but does not transmit, and
  ``TC_PEER`` is not present; a peer telegram already started at the
  entry to STANDBY is sent whole, and a waiting one is discarded,
* the pulse results in the readback of its frames are not taken.

Peer link mirror. At every match point the peer link loads the link
state, the next sending sequence number, the mark and its flag, the
round-trip watchdog count and the held words from words 28 to 32. The
watchdog goes on counting from the loaded count, and the standby's own
receiver ANDs every valid telegram it takes in STARTUP or OK into the
loaded held words, as the primary does. A vote pass that starts at a
match point neither samples nor restarts the held words, because the
load has just replaced them, and one voted alone does both as without
pairing. The standby's receiver keeps its own sequence, echo and
consecutive count. Until the first load after an entry to STANDBY, the
peer link keeps its own state.

The loaded values replace those the link would have had after the
clock of the load. A watchdog expiry due on that clock is not counted,
because its count is replaced, and a telegram that fails on that clock
is counted but leaves the loaded state. A telegram that starts there
carries the loaded sequence number. A configuration boundary that
enables, disables or restarts the link and a commanded or automatic
restart on the clock of a load take precedence, and the load is dropped, as it is
while the link is disabled. A loaded DISABLED state is taken as
STARTUP, since the standby's link is enabled. A load that moves the
link to STARTUP or FAILED starts a relearn of the sequence as an entry
does. A load into OK while the receiver relearns leaves the relearn to
the next valid telegram, which is taken with any number. Each load
clears the echo restart that STARTUP needs before OK, so the loaded
mark must be echoed first.

At a takeover or claim the peer link continues from this state. Its
first telegram takes the loaded sequence number and carries the new
epoch, so the remote solver relearns the sequence without leaving OK
(see `Safety peer link`_) whether or not the old primary sent its last
telegram.

After a takeover
~~~~~~~~~~~~~~~~

After a takeover by a ready standby the channel states, counts, timer,
analog trip states and voted outputs are those the primary would have
had. These differ between the hubs:

* the input discrepancy counters and the analog deviation counters,
  which each hub forms from its own frames. A difference lasts until
  the point agrees across the voting channels, which returns both
  counters to 0, or both counters reach 15, so an alarm and its
  attribution can come up to ``XCHECK_FILTER`` - 1 or the point's
  filter count - 1 cycles earlier or later than on the old primary,
* the agreed data of cycles that did not match,
* link sequence numbers on the channel and output module links,
* the window watchdog phase, the event ring, the proof-test tracker,
  with pulse and loopback jobs aged while standing by, and the due
  times of the scheduler.

Channel processors and output modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units outside the block must follow these rules in a paired
installation. The testbench's channel and output module models follow
them.

* A channel processor sends each frame to both hubs, with the same
  content.
* For each cycle, it takes the SYNC frame with the highest epoch among
  the SYNC frames of that cycle that claim PRIMARY. If none has arrived
  by a deadline of its own that still lets it send its cycle frame in
  time, it takes the SYNC frame of a STANDBY. It answers resync and
  loopback frames of the followed hub only, and abandons a snapshot in
  progress when the hub it follows changes.
* An output module takes the output frames and the enable pair of both
  hubs and acts on those of the hub it follows, the hub whose latest
  output frame claims PRIMARY with the highest epoch. A frame that does
  not claim PRIMARY is never acted on.
* An enable pair that is neither energize nor de-energize, or no frame
  from the followed hub for the module's hold time, is a loss of that
  hub. The module then holds its outputs, follows the next PRIMARY
  claim that arrives within the hold time, and otherwise de-energizes.
* An output module answers every frame it accepts whole from either
  hub with a readback frame on that hub's link, carrying the measured
  output states. It runs a pulse test only from a frame of the followed
  hub and reports its result only in the readback of that frame.

Takeover time. The hold time must exceed the longest time from the end
of the last frame of the followed primary to the end of the first frame
of the next PRIMARY, with no backpressure on the output link.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Term
     - Clocks
   * - last PRIMARY frame to the handover tick, for a release that
       nobody takes
     - ``PERIOD``
   * - last frame to the latest valid telegram, for a lost primary (D
       is the largest delay of the pair link transport)
     - D
   * - pair watchdog, with the microsecond granularity
     - 64 x ``PAIR_WDOG`` + 64
   * - next tick after the expiry, where the claim is made
     - ``PERIOD`` + ``PAIR_SLEW``
   * - settling, one cycle with the output frame marked STANDBY
     - ``PERIOD``
   * - evaluation start after the tick
     - ``WIN_CLOSE`` + 1
   * - output frame start after the evaluation start
     - 1,024
   * - output frame, 38 beats
     - 37
   * - takeover time
     - 64 x ``PAIR_WDOG`` + 3 x ``PERIOD`` + ``PAIR_SLEW`` +
       ``WIN_CLOSE`` + D + 1,126

A lost primary needs every term but the first, and a release that nobody
takes every term but the second, so the sum bounds both. A refused
release ends sooner, because the released hub claims again at its first
tick after the refusal, at most three cycles after tick h. The settling
term assumes that the modules answer a frame before the next vote pass.
With the reset values of the core bank and D = 64 (one microsecond), the
takeover time is 446,054 clocks, so the hold time must exceed 6.97 ms.

Pair records
~~~~~~~~~~~~

An ``EV_PAIR`` record is offered on the clock after each change below,
and every one sets ``IRQ_STATUS`` bit 15. Readiness is recorded only
when it changes, and the pair link only when its state changes, so a
babbling pair link cannot flood the event ring.

.. list-table:: ``EV_PAIR``
   :header-rows: 1
   :widths: 10 24 66

   * - Aux
     - Kind
     - Reason in data bits 11:8
   * - 1
     - role change
     - 1 pairing enabled, 2 pairing disabled, 3 takeover while ready,
       4 takeover while not ready, 5 released, 6 claimed on a release,
       7 stepped down to a higher epoch, 8 claimed again after a
       release
   * - 2
     - readiness change
     - 1 became ready, 2 cycle not matched, 3 invalid telegram, 4
       tripped state differs, 5 telegram after a cycle voted alone, 6
       not locked, 7 configuration differs, 8 pair link not OK, 9 role
       change; a trip newly latched on the standby gives 4
   * - 3
     - handover refused
     - 1 not PRIMARY or claim not settled, 2 standby not ready or link
       not OK, 3 handover running, 4 tripped
   * - 4
     - handover cancelled
     - 1 trip, 2 release conditions not met at tick h, 3 role lost, 4
       release refused as not ready, 5 release refused as late
   * - 5
     - pair trip
     - 1 takeover while not ready, 2 release shows a trip, 3 readback
       check
   * - 6
     - pair link state change
     - data as ``EV_PEER``
   * - 7
     - claim settled
     - 0

For kinds 1 to 5 and 7 the data holds [1:0] the role after, [3:2] the role
before, [4] ready after, [5] side, [7:6] pair link state, [11:8] the
reason and [31:16] the epoch after. A change with several reasons on
one clock gives the lowest. Changes of several kinds on one clock are
offered on consecutive clocks, the lowest kind first, each with the
data of the clock after the change. Counters saturate and return to 0
only at reset.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - handover tick h and a cause newly latched on that clock
     - the handover is cancelled, no release is sent, the hub stays
       PRIMARY and tripped
   * - trip of the released hub after tick h, before the claim
     - the next release shows it, and the claimant latches ``TC_PAIR``
   * - handover command and a newly latched cause on one clock
     - the command is refused for the trip
   * - handover announced and a commit
     - independent; a bank swaps at the boundary its decision telegram
       announces, on either side of tick h
   * - handover announced and the standby's pair watchdog expiring
     - takeover at the standby's next tick, with the takeover rules
   * - handover announced and a reset of either hub
     - see `Pair reset`_
   * - acting telegram that restarts the pair watchdog, decided on the
       tick clock of a takeover
     - the telegram wins, no takeover
   * - repeated copies of a lost hub's telegram
     - taken only while the link relearns, so they do not act and the
       takeover goes ahead
   * - decision telegram whose first beat is on the standby's tick
     - s is 0, the telegram corrects the cycle that starts there
   * - decision telegram decided on the clock before L or later
     - the standby votes alone, and the telegram clears the matched
       count
   * - decision telegram of cycle k+1 before the vote pass of cycle k
     - it replaces the kept telegram, cycle k is voted alone
   * - takeover or claim during the wait for a decision telegram
     - the wait ends, the vote pass starts on the next clock with the
       hub's own results
   * - both hubs claim PRIMARY
     - the hub with the lower epoch becomes STANDBY on the clock after
       the first acting decision telegram of the other; the modules and
       channels follow the higher epoch meanwhile
   * - decision telegram with an epoch below the receiver's
     - ignored by a PRIMARY and by a STANDBY
   * - both hubs STANDBY with the link working
     - the hub of the side that claimed the epoch both hold waits, and
       the other takes over when its pair watchdog expires
   * - release taken by a standby that is not ready, or after its
       window
     - refused; the released hub claims again at its epoch at its next
       tick after the refusal
   * - trip of the old primary before a claim settles
     - the readback of the settling frame shows the de-energized
       outputs and the new primary latches ``TC_PAIR``
   * - commit that enables or disables pairing, or changes ``PAIR_ID``,
       while a telegram arrives
     - the telegram is dropped without a count
   * - standby's matched bank and a boundary voted alone
     - no swap there, the boundary counts towards the rejection
   * - ``TG_TRIP`` built while a decision telegram waits
     - the decision telegram is replaced, the standby follows the trip
       and votes alone
   * - a trip telegram and a decision telegram due on one clock
     - only the decision telegram is built, and its header shows the
       trip

Pair reset
~~~~~~~~~~

During reset ``pair_rx_tready_o`` and ``pair_tx_tvalid_o`` are low, and
a telegram in flight in either direction is abandoned without its
tail. After reset pairing is disabled, so a reset hub is ALONE, sends
no telegram and is followed by no module until a commit enables
pairing again. ``pair_side_i`` must be stable from the assertion of
``rst_ni`` until the domain has left reset.

.. list-table:: Reset of one hub
   :header-rows: 1
   :widths: 18 82

   * - Reset of
     - Effect on the other hub and the plant
   * - PRIMARY
     - during reset its enable pair de-energizes and its first frame is
       a trip frame, so the modules following it de-energize, as with
       an unpaired hub. The standby's pair link goes silent, and the
       standby takes over when its pair watchdog expires. It latches
       ``TC_PAIR`` as a takeover while not ready, or from the readback
       check of its settling frame when it was ready. Both hubs end
       tripped.
   * - STANDBY
     - nothing changes at the primary except that its pair link fails
       and handover requests are refused. A handover released on a
       status telegram sent before the reset is taken by nobody, and
       the released hub claims again when its pair watchdog expires,
       within the takeover time.
   * - both
     - both are ALONE and tripped. When pairing is enabled on both
       within one cycle, both are STANDBY with epoch 0, side B waits for
       side A, and side A takes over with epoch 1 when its pair watchdog
       expires, latching ``TC_PAIR`` beside the trip of the reset.

A reset hub whose pairing is enabled again while the other runs is
STANDBY with epoch 0. It learns the other's epoch from its decision
telegrams, or, when the other is a standby too, waits or takes over by
the rule of `Pair watchdog`_. It never claims at once, so it is never
followed beside a running primary without tracking it.

Diagnostics
-----------

The scheduler runs the jobs of the active job table in idle time. At
the configuration boundary of every evaluation it sweeps the table and
marks every job that is due. The sweep reads one entry per clock and
takes in the last of the 128 entries 131 clocks after the boundary.
Dispatch begins after the sweep. A job is due when its
interval is not 0 and at least that many cycles have passed since it
was last dispatched, or since reset or the commit of the job table if
it has not been dispatched since. Cycles are counted in configuration
boundaries, and the boundary at which a committed table becomes active
counts as the commit, so a job of interval n in a new table is first
due at the nth boundary after it. The due jobs are then dispatched one
at a time in table order. A job is dispatched only when its budget plus
3 clocks is no larger than the clocks left until window k+1 opens, and
otherwise it is reported as not run and stays due. Due jobs still
waiting when idle time ends are reported as not run.

A job works in steps and checks its budget before each step. When its
budget has run out it stops at the next step boundary and is reported
as an overrun, counted in ``DIAG_OVERRUN``, signalled by interrupt bit
9 and recorded as ``EV_DIAG_FAIL``. A job never starts a step outside
idle time. Every result (pass, fail, overrun, not run) goes to the
proof-test tracker with the job index and a channel, which is the
target channel for a loopback and for a march of an image store, and
0 for every other job.

.. list-table:: Job types
   :header-rows: 1
   :widths: 14 22 22 42

   * - Type
     - Target
     - Parameter
     - Job
   * - 1 pulse
     - bits 4:0 group, bit 7 upper half
     - mask of 16 outputs
     - arms a pulse test of the masked outputs of one half of the group
   * - 2 self-test
     - bit 0 voters, bit 1 health managers
     - bits 7:0 first pattern, bits 15:8 count (0 for all)
     - applies stored patterns to both copies
   * - 3 march
     - RAM number
     - bits 11:0 slice length in words (0 for 16)
     - tests the next slice of one RAM
   * - 4 configuration CRC
     - 0 core, 1 analog, 2 jobs
     -
     - recomputes the CRC of an active bank
   * - 5 loopback
     - bits 1:0 channel
     - bits 5:0 pattern length minus 1
     - sends a pattern and checks its echo

Types 0 and 6 to 15 are never dispatched or reported; such a job still
counts in the plan.

Pulse. The job places a pulse command for the next per-cycle output
frame, and its budget covers only that step. A pulse job is not
dispatched while an earlier pulse job's command or result is
outstanding; it is reported as not run and stays due. The result is that
of the readback of the frame that carried it (pass or fail), and a fail
when another frame is sent whole or a vote pass starts before that
readback arrives. The command is taken at the next vote pass start, as a
software command is (see `Output frames`_). A software command in
``PULSE_CMD`` that is armed then goes first, and the job is reported as
not run. A job command is also reported as not run when the system is
tripped at that start, when its frame carries the trip flag or is cut,
and at the end of a vote pass during which it was armed.

Self-test. Each step applies one row of the pattern table to both
voter copies, both health manager copies or both pairs, through their
test ports. A voter row is a whole voter input word. A health row holds
the inputs of one decision, the static inputs (persistence limit,
degraded-timer setting, automatic resync) and the whole decision state:
channel states, probation and persistence counts, degraded timer,
pending records and dropped-record count. The rows load only the
channel state codes 1 to 5, and the start mode of a decision follows
from its channel states. A health row whose four channel state codes
are all 0 loads neither state nor static inputs, and its decision starts
from the live state and the live static inputs, which the earlier steps
of the job have changed.

Each copy takes a pattern by OR into its live inputs. The live voter
input word is all zero between vote words, the live decision inputs are
all zero between decisions, and every pattern is all zero outside a
test of its unit, so a live input is never masked by the test port.
Because one pattern source feeds both copies, the self-test unit also
checks the test port nets on every clock. A pattern bit that is set
while the test enable of its unit is low, or a test enable that is high
outside a self-test job with budget left that the scheduler started for
that unit, is a trip cause (``TC_DUP``) from the next clock on, and so
is the health exchange control while the health test enable is low.

A test decision of the health managers commits into the live result
and record registers of both copies, as a live decision does, and its
records are formed and counted as dropped in the same way. Each copy
therefore has a bank of its own that can hold its live result and
record registers (decision result, pending records, record valid flag,
record and dropped count). The two copies share no register that holds
saved state. On a clock on which the exchange control of the health
test port is high, each copy loads its live registers from its bank
and its bank from its live registers, both in the form in which the
copy stores them, so the bank of copy B holds the complement. No
decision commits on an exchange clock. The job opens with an exchange,
which puts the live state in the bank, and closes with one, which puts
it back. A row of the pattern table can also ask for an exchange pair
after its step: an exchange, a held clock without an exchange and a
second exchange. The pair carries the result of the row's decision
through the bank and back into the live registers, while the saved
state passes through the live registers and back into the bank. On the
held clock the bank keeps the decision's result through its hold path,
which therefore carries test results as well as saved states and can be
tested with both values of every bit. After the opening exchange the live
registers hold what the bank held, which is the live state of the
closing exchange of the previous health job (the reset state after a
reset), and a row whose channel state codes are all 0 starts from
there. A test must not start while records of a live decision are
pending, a record is presented to the recorder, or a live decision is
in flight.

.. list-table:: Health test port over a job
   :header-rows: 1
   :widths: 26 14 14 46

   * - Clocks
     - Test enable
     - Exchange
     - Action
   * - 1
     - high
     - high
     - opening exchange
   * - 3 per row
     - high
     - low
     - step: the decision is sampled on the first clock and commits at
       the end of the third
   * - 3 after a row with a pair
     - high
     - high, low, high
     - exchange pair: exchange, held clock, exchange
   * - 1
     - high
     - high
     - closing exchange
   * - 2
     - low
     - low
     - drain: the restored state is compared, then the result and done

While the health test port is on and for one clock after it, the SYNC
builder, the resync engine, the safe-state cause check and the output
controller read the health decision from registers that hold the last
live result, the decision-done pulse is suppressed and the recorder
receives no health record. The voters hold no state, and their results
for a pattern are ignored by the output controller until two clocks
after the test.

The comparator checks every output of both copies, both next-state
vectors (the decision result and the values that the record registers
would load) and the exchange and commit controls as each copy decodes
them, on every clock of the job, and any difference trips the system
(``TC_DUP``). Inside a pair the outputs show the saved state for two
clocks. On the first clock of the drain they show the restored state,
and the block also compares the channel states, mode and degraded
timer of copy A with the registers that hold the last live result. A
difference there, which a fault of the shared exchange control can
cause in both copies alike, also trips the system (``TC_DUP``) from the
next clock. The job fails when either check has seen a difference on
any clock up to the first of the drain.

A voter job is unchanged by the exchange. A step takes 3 clocks, the
job drains for 4 clocks after the last step (the voter results stay two
clocks, one more for the comparison and one for its flag), and a voter
job of N steps takes 3N + 4 clocks. It starts a step only while at
least 8 clocks of budget are left on the clock before it. A job that
tests the health managers, alone or with the voters, takes 3N + 3P + 4
clocks for N steps of which P end with an exchange pair: the opening
exchange, the steps, the pairs, the closing exchange and the drain of
2. Clocks are counted from the clock after the start to done. The job
checks its budget on its start clock and on the last clock before each
later step, which is the last clock of the previous step or of its
pair, and starts a step only while at least 10 clocks of budget are
left there. These cover the step, a pair, the closing exchange, the
drain and done. On the start clock 11 are needed, one more for the
opening exchange. A job stops at its budget only between steps, so the
saved state is in the bank when the closing exchange runs and the live
state after the job is exactly the state before it. The table holds 256
rows. A health job over the whole table takes 772 + 3P clocks and needs
a budget of at least 776 + 3P', where P' counts the pairs of the first
255 rows. With a pair after every row that is 1,540 clocks and a budget
of 1,541.

With the reset timing of the core bank (``PERIOD`` 64,000,
``WIN_OPEN`` 2,000, ``WIN_CLOSE`` 48,000), the configuration boundary
of a 1 ms cycle comes at most about 1,100 clocks after window close,
which leaves at least 16,900 clocks of idle time. A health job over the
whole table uses 776 + 3P of them with its start clock and the 3 clocks
of its dispatch, at most 1,544, so it fits beside the other 127 jobs of
a full table as long as these need 15,350 clocks together (on average
120 clocks each, budget and dispatch).

March. Each run tests the next slice of the target RAM, wrapping at its
end. A step tests one word: read it, write its complement, read it
back, write the original, read it back. The free image bank (the bank
of the evaluated cycle) is tested destructively with the patterns all
zero and all one and left holding the codeword of zero. Every other RAM
is tested transparently, and its owner yields the port only between
steps. A failed word fails the job, and for a RAM whose data is in use
it also latches ``TC_ECC``.

.. list-table:: RAM numbers
   :header-rows: 1
   :widths: 12 88

   * - Number
     - RAM
   * - 0 to 3
     - image store of channel 0 to 3 (free bank)
   * - 4
     - agreed data store
   * - 5
     - input filter counters
   * - 6
     - analog deviation counters
   * - 7
     - analog point table
   * - 8
     - job table
   * - 9
     - proof-test tracker
   * - 10
     - event ring
   * - 11
     - resync chunk buffer

Configuration CRC. The job computes the CRC-32C of the active bank, one
word per step, and compares it with the CRC of the latest commit of
that bank. After reset the reference is the CRC of the bank's reset
contents. A mismatch fails the job and latches ``TC_CFG_CRC``. Banks are
swapped only at the configuration boundary, before the table sweep, so
a check never spans a swap.

Loopback. The job sends ``FT_LOOP_PAT`` with L pattern words to the
target channel, header word 1 holding the current cycle c. Word i is c
rotated left by i mod 32 bits, XOR i. Its budget covers handing the
frame to the transmitter. The channel echoes the payload in an
``FT_LOOPBACK`` frame with the same word 1. The job passes when a good
echo with the same length and words arrives before the next
configuration boundary, and fails otherwise.

A paired STANDBY reports pulse and loopback jobs as not run (see
`Duties of a standby`_).

Proof-test tracker
------------------

The tracker holds one entry per job and channel, entry 4j + c, with the
cycle of the last pass in bits 31:0, the pass count in bits 47:32 and
the fail count in bits 63:48. Counts saturate. A pass sets the cycle
and counts, a fail or an overrun counts a fail, and a not run changes
nothing. Entries are zero after reset and are kept across commits.
Corrected and uncorrectable errors found on every read of an entry by
the tracker are counted in ``PROOF_ECC``, whether the read serves a
sweep, a result or ``PROOF_SEL``. Both counts saturate.

A job is in the plan when its interval and its weight are not 0. Its
home entry is that of its channel as the scheduler reports it. Once per
cycle, after the table sweep, the tracker sweeps its entries and
computes:

* the plan weight, the sum of the weights of the jobs in the plan,
* the covered weight, the sum of the weights of the jobs whose home
  entry has a pass no older than ``PROOF_INTERVAL`` cycles,
* the overdue set, the jobs in the plan whose age exceeds twice their
  interval, the age running from the later of the last pass and the
  latest job table commit (or reset).

Whether a result reported during a sweep is in it is free. Coverage is
the ratio of the two weights and is reported as both sums. A job newly
overdue raises interrupt bit 11.

Every table sweep gives one result, formed from that sweep alone and
published in sweep order, also when a sweep arrives while the entries
are still being summed for the one before.

A write of 1 to ``PROOF_CTRL`` bit 0 forms the proof-test record from
the latest sweep. It is 11 words, read at ``PROOF_RECORD``: word 0 the
cycle of the sweep, word 1 the covered weight, word 2 the plan weight,
word 3 the number of overdue jobs, words 4 to 7 the overdue set (job j
in bit j mod 32 of word 4 + j / 32), word 8 the sum of the pass counts,
word 9 the sum of the fail counts (both saturating at 2^32 - 1) and
word 10 the CRC-32C of words 0 to 9.

Event recorder
--------------

Every unit that reports events offers them to the recorder, which
takes one event from every source on every clock into a FIFO of 128
entries and writes them into the ring of 4,096 records in arrival
order, sources in the order of the table below at one clock. The worst
burst of one cycle is 89 events (32 output changes, 32 readback
mismatches, four channel faults, four channel state changes, a mode
change, a trip, a resync result, two diagnostic reports, a peer link
state change, a second marker and nine pairing records), so the FIFO
holds it whole. An event is lost only when the FIFO
is full or the ring is frozen, and is then counted in ``SOE_DROPPED``.

.. list-table:: Record
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - 63:58
     - type (``event_type_e``)
   * - 57:52
     - aux
   * - 51:32
     - microsecond within the second, 0 to 999,999
   * - 31:0
     - data

The time is that of the clock on which the source offered the event.
Before the first record of each second the recorder writes an
``EV_SECOND`` record whose data holds the seconds since reset.

.. list-table:: Event types
   :header-rows: 1
   :widths: 18 14 22 46

   * - Type
     - Source
     - Aux
     - Data
   * - ``EV_SECOND`` 1
     - recorder
     - 0
     - seconds since reset
   * - ``EV_TRIP`` 2
     - safe state
     - 0
     - [11:0] newly latched causes
   * - ``EV_TRIP_CLEAR`` 3
     - safe state
     - 0
     - 0
   * - ``EV_ACK_REFUSE`` 13
     - safe state
     - 0
     - [3:1] ``STATUS`` bits 11:9 after the refused confirm
   * - ``EV_MODE`` 4
     - health
     - 0
     - [5:3] previous mode, [2:0] new mode
   * - ``EV_CHAN_FAULT`` 6
     - health
     - channel
     - [11:0] receiver verdict, [12] hash, [13] demand, [14] input,
       [15] analog attributed, [16] probation mismatch
   * - ``EV_CHAN_STATE`` 5
     - health
     - channel
     - [5:3] previous state, [2:0] new state
   * - ``EV_OUT_CHANGE`` 7
     - output control
     - group
     - new output values of the group
   * - ``EV_READBACK`` 11
     - output control
     - group
     - cycle of the mismatching readback
   * - ``EV_RESYNC`` 8
     - resync
     - rejoining channel
     - [3:0] result code, [5:4] donor, [15:8] chunks forwarded,
       [31:16] snapshot cycle bits 15:0
   * - ``EV_DIAG_FAIL`` 9
     - diagnostics
     - 1 fail, 2 overrun
     - [6:0] job, [11:8] job type
   * - ``EV_PORT_REFUSE`` 10
     - diagnostic port
     - 1 safety gate, 2 APB only, 3 other error
     - [15:0] address
   * - ``EV_PEER`` 14
     - peer link
     - 0
     - [2:0] reason of the change (0 none), [5:4] previous state,
       [7:6] new state, [31:16] invalid telegrams since the previous
       ``EV_PEER`` record (saturating)
   * - ``EV_PAIR`` 15
     - pairing control
     - record kind
     - see `Pair records`_

``EV_CHAN_FAULT`` is offered at a decision for every voting or
PROBATION channel whose frame failed or that has one of bits 16:12 set,
start-up decisions included.

Output changes. Output control offers ``EV_OUT_CHANGE`` for a group on
the clock on which the vote pass stores a word of the group that differs
from the image the outputs see. A trip zeroes that image at once, so
every group whose word was not zero offers its record, with data 0,
within 64 clocks of the cause and before the last beat of the trip
frame. These records carry the time of the trip frame, and they follow
the ``EV_TRIP`` record of the cause. The vote passes of the trip store
zero words and offer no record. A vote pass in which a trip latches
stores zero words from then on, without a record. The first pass after
the release offers a record for each word it stores that is not zero.

Freeze. The record of a trip (``EV_TRIP``) arms the freeze. The
causes latched by a reset (``TC_RESET``, and ``TC_NO_VOTER`` until the
first channel votes) are not recorded, so the ring is not armed at
power-up, and the first ``EV_TRIP`` after a reset is that of a cause
latched later. A trip left out this way is not counted as lost. After
``POSTTRIP_RECORDS`` further records the ring freezes, so it keeps the
records before the trip and the post-trip window. A trip while armed or
frozen does not restart the count. While frozen, records can be read
and every new event is lost and counted. A write of 1 to ``SOE_CTRL``
bit 0 unfreezes the ring.

Read-out. Records are read oldest first. A read of ``SOE_DATA_LO``
returns bits 31:0 of the oldest unread record, holds bits 63:32 for
``SOE_DATA_HI`` and removes the record. ``SOE_DATA_HI`` shows the upper
half of the record of the latest ``SOE_DATA_LO`` read by either master.
With no unread record both read 0. An uncorrectable error in the record
completes the read with ``pslverr_o`` high and is counted. When the ring
is full of unread records and not frozen, a new record overwrites the
oldest, which is counted in ``SOE_OVERWRITTEN``. A write of 1 to
``SOE_CTRL`` bit 1 discards every unread record.

Diagnostic access port
----------------------

The port is an IEEE 1149.1 TAP on ``tck_i`` with a 4-bit instruction
register. Capture-IR loads 0b0001. Test-Logic-Reset selects IDCODE.

.. list-table:: Instructions
   :header-rows: 1
   :widths: 12 14 74

   * - Code
     - Name
     - Data register
   * - 0x1
     - IDCODE
     - 32 bits, 0x1E5D_0001
   * - 0x2
     - GETIV
     - 81 bits, [79:0] IV, [80] IV valid, in plain text
   * - 0x8
     - DIAG
     - 64 bits, encrypted, a register access
   * - 0xF
     - BYPASS
     - 1 bit

Every other code selects BYPASS. Data registers shift bit 0 first, and
TDO changes on the falling edge of TCK. ``tdo_oe_o`` is high in
Shift-IR and Shift-DR.

Keystream. Trivium is loaded with the key bits K1 to K80 from
``otp_key_i[0]`` to ``otp_key_i[79]`` and IV1 to IV80 from IV bits 0 to
79, runs its 1,152 setup rounds at 8 rounds per clock (144 clocks) and
then yields the keystream z1, z2 and so on. Shift i of DIAG, counted
from 0 over the DIAG shifts that follow the first GETIV capture showing
the IV valid, uses z(2i+1) and z(2i+2). DIAG shifts before that capture
show 0, are invalid and use no keystream.
The bit entering the register is TDI XOR z(2i+1), and TDO shows
register bit 0 XOR z(2i+2). When the keystream is not available at a
shift, TDO is 0 and every later DIAG shift under that IV shows 0 and
marks its access invalid, so plain text never leaves the chip.

.. list-table:: DIAG register, plain text
   :header-rows: 1
   :widths: 14 43 43

   * - Bits
     - Shifted in
     - Captured
   * - 31:0
     - write data
     - read data of the latest access
   * - 47:32
     - byte address
     - its address
   * - 48
     - write
     - its write flag
   * - 50:49
     - 0
     - status: 0 done, 1 refused or error, 2 pending, 3 invalid
   * - 55:51
     - 0
     - 0
   * - 63:56
     - 0xA5
     - 0x5A

At Update-DR the access is passed to ``clk_i`` when exactly 64 bits
were shifted with keystream since Capture-DR, bits 63:49 hold 0xA5 and
zeros, and no access is pending. Otherwise it is dropped, and the next
capture shows status 3 unless an access is pending. While an access is
pending the capture shows status 2 with zero data and address. Before
the first access after a reset it shows status 0 with zeros. Only
refused writes are recorded as events. The access is made
on the register file as a second master, with the rules of `Register
map`_ for the diagnostic port. A refused write is recorded as
``EV_PORT_REFUSE``.

IV. The IV is drawn from three TRNG words: word 0 gives bits 31:0,
word 1 bits 63:32 and bits 15:0 of word 2 bits 79:64. ``trng_ready_o``
is high only while a draw is running. A word taken while
``trng_health_ok_i`` is low restarts the draw. An IV equal to the one
before it, which reset does not clear, is discarded and drawn again.
The register that holds the previous IV has no reset, so the first IV
after power-up is compared with an arbitrary value. A new IV is drawn
after every system reset, every reset of the TCK domain and every
entry to Test-Logic-Reset. The IV is valid once it is drawn and
``otp_key_valid_i`` is high, and the keystream flows once the setup
rounds are done. An IV change empties the keystream FIFO on both
sides, and the TCK side takes no keystream until the first word of the
new IV.

Resets. The parts of the TCK domain that each reset clears are given
in `Resets`_. A TAP reset by ``trst_ni`` alone puts the TAP in
Test-Logic-Reset, ends the session and makes the clk side draw a new
IV, while the safety function runs on. The clk side catches ``trst_ni``
asynchronously and holds it until the second rising edge of ``clk_i``
after its release, so a pulse of any width draws a new IV, also while
TCK is stopped. A system reset clears this catch too, so the clk side
never reads the reset synchronizer of the TAP, which keeps its
power-up state while ``trst_ni`` is tied high and TCK is stopped. A
system reset alone leaves the TAP controller and the instruction
register as they are, so a probe keeps its place in the TMS sequence
and the TAP answers IDCODE, BYPASS and GETIV through the reset, with
the IV marked invalid until a new one is drawn. It ends the session:
the keystream FIFO is held empty, and DIAG scans show 0 on TDO and are
invalid until GETIV has shown the new IV. Entering Test-Logic-Reset
through TMS ends the session and draws a new IV, but does not touch an
access already passed on.

Handshake crossings. The access request, the drop toggle and the stale
flag leave ``tck_i`` flops, and the acknowledge and the IV valid flag
leave ``clk_i`` flops, each into a two-flop synchronizer. The reset
levels of the TCK side reach their ``clk_i`` synchronizers straight
from the reset synchronizers. No decoded signal enters a synchronizer.

Flush crossing. The flush is a ``clk_i`` register. It reaches the TCK
domain at one place only, the asynchronous clear of the reset
synchronizer of the keystream side, which also takes the reset of the
TCK side. The TAP is in reset from the fall of ``trst_ni`` to the second
rising edge of ``tck_i`` after its rise, and the TCK side is in reset
for the same time. Every TCK register is then held in reset except the
access fields, which load only on the update edge. A flush in that time
therefore changes no TCK register. A flush that starts while the TAP is
in reset and ends after the TCK side has left reset releases the clear
at an arbitrary point of the TCK period, and the first stage of the
synchronizer can go metastable. That stage is read by the second stage
alone, and the keystream side is released from the second stage on a
rising edge of ``tck_i``, the second or third after the flush ends. No
other register takes a value from the first stage, and the session
starts from the keystream side's reset state in every case.

Start state. Once ``rst_ni`` has been asserted, ``trng_ready_o``,
``dap_req_o``, ``event_valid_o`` and the window response depend on no
start state from the second clock after ``rst_ni`` rises, with one
exception: the compare of the first IV after power-up with the
previous IV, whose register has no reset. A simulation that starts
every register unknown therefore sees the IV state and
``trng_ready_o`` unknown from the end of the first draw on. A reset of
that register, or of a flag that marks it valid, would act at every
later reset as well, and an IV repeated across a reset would no longer
be found.
``tdo_oe_o`` follows the TAP state, which is known once ``trst_ni``
has been asserted or five TMS ones have been clocked.

An access is passed to ``clk_i`` on the rising edge of ``tck_i`` that
leaves Update-DR, called the update edge here. It is made on the
register file whole or not at all: either exactly one register-file
access with the write flag, address and data of the scan, or none. A
refused write that is made is counted and recorded as for any other
access. The table gives the outcome of an access in flight at a reset.

.. list-table:: DIAG access in flight at a reset
   :header-rows: 1
   :widths: 60 40

   * - Reset
     - Access
   * - ``trst_ni`` or ``rst_ni`` asserted before the update edge
     - dropped
   * - ``trst_ni`` asserted 3 or more ``clk_i`` periods after the
       update edge
     - made
   * - ``trst_ni`` asserted less than 3 ``clk_i`` periods after the
       update edge
     - made or dropped
   * - ``rst_ni`` asserted after the update edge
     - made or dropped, and the register file is reset with the
       ``clk_i`` domain
   * - Test-Logic-Reset entered through TMS after the update edge
     - made

Because TCK runs at 8 MHz or less, ``trst_ni`` asserted at or after the
falling edge of TCK that follows the update edge comes at least 4
``clk_i`` periods late, and the access is always made. Note that five
TMS ones from Shift-DR pass through Update-DR, so a complete scan is
passed on before the TAP reaches Test-Logic-Reset.

After a TAP reset, DIAG captures show status 2 while an access made
across the reset is still being made, and then the status, write flag,
address and read data of the latest access made, because the result
registers belong to ``clk_i``. After a system reset they show status 0
with zeros until the first access.

Register map
------------

The register file is an APB4 slave with 32-bit registers at byte
addresses. Every access takes one wait state, so read data comes
from a register. Accesses to the analog and job table windows and to
the unit windows (see `Unit register windows`_) take one to eight wait
states when no other access to them is in progress. Behind a
diagnostic-port access a window access can take up to 17 wait states,
and a table access waits for a march step on its table. The table
windows are held, ``pready_o`` low, while their RAM is being cleared
after reset. An access to an unmapped address, a write with ``pprot_i[0]``
low to a register marked S or A, a write to a locked shadow bank, a
write with other than all four strobes to a key register, and a
diagnostic port write refused by the safety gate all complete with
``pslverr_o`` high and no effect. A write to a read-only register has
no effect; whether it completes with ``pslverr_o`` is free. Byte
strobes apply to every other write.

Access: RO read only, RW read and write, WO write only (reads 0), W1C
write 1 to clear. Attribute: S safety register, writable from the
diagnostic port only while the system is tripped or in maintenance
mode; A APB only, never writable from the diagnostic port.

.. list-table:: Control and status
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x000
     - ``ID``
     - RO
     -
     - 0x4552_5944
   * - 0x004
     - ``VERSION``
     - RO
     -
     - 0x0000_0100
   * - 0x008
     - ``STATUS``
     - RO
     -
     - [0] tripped, [1] maintenance, [4:2] mode, [5] no voting channel,
       [7] trip frame accepted, [11:8] ack status
   * - 0x00C
     - ``CYCLE``
     - RO
     -
     - current cycle number
   * - 0x010
     - ``EVAL_CYCLE``
     - RO
     -
     - cycle of the latest evaluation
   * - 0x014
     - ``CHAN_STATE``
     - RO
     -
     - [4c+2:4c] state of channel c
   * - 0x018
     - ``VOTING``
     - RO
     -
     - [3:0] voting channels, [7:4] compare set of the latest evaluation
   * - 0x01C
     - ``TRIP_CAUSE``
     - RO
     -
     - [11:0] latched causes
   * - 0x020
     - ``TRIP_PRESENT``
     - RO
     -
     - [11:0] causes present now
   * - 0x024
     - ``ACK_ARM``
     - WO
     - A
     - key 0xA5A5_5A5A
   * - 0x028
     - ``ACK_CONFIRM``
     - WO
     - A
     - key 0x5A5A_A5A5
   * - 0x02C
     - ``SW_TRIP``
     - WO
     -
     - [0] 1 latches ``TC_SOFTWARE``
   * - 0x030
     - ``MAINT_ARM``
     - WO
     - A
     - key 0x4D41_494E
   * - 0x034
     - ``MAINT_CONFIRM``
     - WO
     - A
     - key 0x434F_4E46
   * - 0x038
     - ``CHAN_CMD``
     - WO
     - S
     - [3:0] channel mask, [5:4] command: 1 isolate, 2 resync, 3
       restart; refused with an error on a paired STANDBY
   * - 0x03C
     - ``CMD_STATUS``
     - RO
     -
     - [3:0] pending isolate, [7:4] pending resync, [8] pending restart,
       [9] the latest restart taken by a decision was refused
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     -
     - [0] trip, [1] trip released, [2] mode change, [3] channel state
       change, [4] commit done, [5] commit rejected, [6] a group newly
       in ``READBACK_ALARM``, [7] acknowledge refused, [8] resync ended,
       [9] job overrun, [10] job failed, [11] proof-test item overdue,
       [12] event ring frozen, [13] event lost, [14] peer link state
       change, [15] pairing record
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     -
     - same bits; ``irq_o`` is high while any enabled status bit is set
   * - 0x048
     - ``PULSE_CMD``
     - RW
     - S
     - [4:0] group, [31] armed; the armed bit clears when the command is
       taken at a vote pass start for its output frame; refused with an
       error on a paired STANDBY
   * - 0x04C
     - ``PULSE_MASK``
     - RW
     - S
     - outputs of the group to pulse
   * - 0x050
     - ``PULSE_RESULT``
     - RO
     -
     - [0] valid, [1] passed, [6:2] group
   * - 0x054
     - ``PULSE_FAIL``
     - RO
     -
     - fail mask of the latest pulse result
   * - 0x060 + 4c
     - ``RX_STATUS[c]``
     - RO
     -
     - verdict of channel c in the latest evaluation: [11] frame ok,
       [10] done (a cycle frame begun in the window ended in it by the
       verdict, with or without faults), [9] crc, [8] seq, [7] cycle,
       [6] length, [5] id, [4] ftype, [3] window, [2] late, [1] missing,
       [0] babble
   * - 0x070
     - ``CMP_STATUS``
     - RO
     -
     - [3:0] compare set, [7:4] hash attributed, [11:8] compared
       channels whose hash equals the majority group's (0 without a
       majority group),
       [12] hash split, [19:16] demand dissenters, [23:20] demand
       matches reference, [27:24] input attributed, [31:28] analog
       attributed
   * - 0x074
     - ``ALARMS``
     - RO
     -
     - [15:0] input points in alarm, [31:16] analog points with a
       channel in alarm
   * - 0x078
     - ``PROBATION``
     - RO
     -
     - [5c+4:5c] probation count of channel c
   * - 0x07C
     - ``PERSIST``
     - RO
     -
     - [8c+7:8c] persistence count of channel c
   * - 0x080
     - ``DEGRADED``
     - RO
     -
     - remaining 1oo1 cycles
   * - 0x084
     - ``LATENCY``
     - RO
     -
     - [15:0] clocks from evaluation start to output frame start in the
       latest cycle, [31:16] largest since reset
   * - 0x088
     - ``ECC``
     - RO
     -
     - [15:0] corrected, [31:16] uncorrectable errors in image reads
   * - 0x08C
     - ``READBACK_ALARM``
     - RO
     -
     - group mismatch of the latest readback compare
   * - 0x090
     - ``READBACK_FAULTS``
     - RO
     -
     - [15:0] rejected readback frames
   * - 0x094
     - ``OUT_FRAMES``
     - RO
     -
     - output frames sent whole

Counters saturate. The status registers hold the result of the latest
evaluation until the next one replaces it.

Configuration banks
~~~~~~~~~~~~~~~~~~~

Three shadow banks hold configuration that takes effect only through a
commit: the core bank, the analog point table and the diagnostics job
table. Software writes a whole shadow bank and its expected CRC-32C, and
writes ``COMMIT_CTRL``. The bank is locked from that write. The
hardware computes the CRC of the shadow bank and checks the core bank's
rules. On a match, the bank waits for the next configuration boundary,
is swapped in there and unlocks. On a mismatch or a failed rule, it is
rejected and unlocks at once. The check of a bank of N words ends
within N + 64 clocks of the request, plus one clock for every APB or
diagnostic-port access to that bank in the meantime and every clock a
march step holds the bank's RAM. While locked, writes to the bank and to
its expected CRC fail with ``pslverr_o``, and a second ``COMMIT_CTRL``
request for it also fails. A paired hub swaps a matched bank as given
in `Configuration while paired`_, and a paired STANDBY can also reject
a matched bank there.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x100
     - ``COMMIT_CTRL``
     - WO
     - S
     - [0] core bank, [1] analog table, [2] job table
   * - 0x104
     - ``COMMIT_STATUS``
     - RO
     -
     - per bank b in bits 4b+3:4b: [1:0] 0 idle, 1 checking, 2 waiting
       for the boundary; [3:2] last result 0 none, 1 committed, 2 CRC
       mismatch, 3 rule failed
   * - 0x108
     - ``CORE_CRC``
     - RW
     - S
     - expected CRC of the core bank
   * - 0x10C
     - ``ANALOG_CRC``
     - RW
     - S
     - expected CRC of the analog table
   * - 0x110
     - ``JOBS_CRC``
     - RW
     - S
     - expected CRC of the job table
   * - 0x114 to 0x11C
     - ``*_CRC_CALC``
     - RO
     -
     - CRC computed at the latest check, core, analog, jobs
   * - 0x200 to 0x260
     - core shadow
     - RW
     - S
     - core bank fields below
   * - 0x300 to 0x360
     - core active
     - RO
     -
     - the core bank in use
   * - 0x1000 to 0x17FC
     - analog shadow
     - RW
     - S
     - analog point table, two words per point
   * - 0x2000 to 0x23FC
     - job shadow
     - RW
     - S
     - job table, two words per job

Core bank
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 16 54

   * - Offset
     - Field
     - Reset
     - Meaning
   * - 0x00
     - ``PERIOD``
     - 64,000
     - safety cycle in clocks, 64,000 to 6,400,000
   * - 0x04
     - ``WIN_OPEN``
     - 2,000
     - window open, clocks after the tick
   * - 0x08
     - ``WIN_CLOSE``
     - 48,000
     - window close clock, after the tick
   * - 0x0C
     - ``PERSIST_LIMIT``
     - 3
     - cycles of disagreement that isolate, 1 to 255
   * - 0x10
     - ``XCHECK_FILTER``
     - 3
     - input discrepancy filter, 1 to 15
   * - 0x14
     - ``GROUP_1OO2``
     - 0
     - bit g sets group g to 1oo2-trip
   * - 0x18
     - ``AUTO_RESYNC``
     - 0
     - bit c sends channel c from ISOLATED to RESYNC by itself
   * - 0x1C
     - ``POSTTRIP_RECORDS``
     - 64
     - event records kept after a trip
   * - 0x20
     - ``DEGRADED_CYCLES``
     - 1,000
     - 1oo1 cycles before the trip
   * - 0x24
     - ``WDOG_MIN``
     - 16,000
     - shortest frame interval in clocks
   * - 0x28
     - ``WDOG_MAX``
     - 112,000
     - longest frame interval in clocks
   * - 0x2C
     - ``ACK_WINDOW``
     - 640,000
     - clocks allowed between the two steps of a two-step write
   * - 0x30
     - ``RESYNC_TIMEOUT``
     - 16
     - ticks allowed for a resync transfer
   * - 0x34
     - ``PEER_CTRL``
     - 0x0000_0300
     - [0] peer link enable, [1] trip on loss, [2] automatic restart,
       [15:8] consecutive valid telegrams from STARTUP to OK, 1 to 255
   * - 0x38
     - ``PEER_MAP``
     - 0
     - map entry k in bits 8k+6:8k: [4:0] target group, [5] enable,
       [6] action while not OK, 1 de-energize the group, 0 ignore the
       peer; [20:16] ``TX_GROUP0``, [28:24] ``TX_GROUP1``
   * - 0x3C
     - ``PEER_WDOG``
     - 300,000
     - round-trip limit in microseconds, 1 to 1,048,575
   * - 0x40
     - ``PEER_TX_ID``
     - 0
     - connection ID of the telegrams sent
   * - 0x44
     - ``PEER_RX_ID``
     - 0
     - connection ID of the telegrams expected
   * - 0x48
     - ``PAIR_CTRL``
     - 0x1010_0300
     - [0] pairing enable, [15:8] consecutive valid telegrams from
       STARTUP to OK, 2 to 255, [23:16] matched cycles for readiness,
       1 to 255, [31:24] boundaries a standby's matched bank waits for
       the primary, 1 to 255
   * - 0x4C
     - ``PAIR_WDOG``
     - 3,200
     - pair watchdog and round-trip limit of the pair link in
       microseconds, 1 to 1,048,575
   * - 0x50
     - ``PAIR_ID``
     - 0
     - connection ID of the pair (side A sends under it, side B under
       it XOR 1)
   * - 0x54
     - ``PAIR_LATENCY``
     - 0
     - pair link delay in clocks taken off the tick error, 0 to 65,535
   * - 0x58
     - ``PAIR_SLEW``
     - 64
     - largest tick correction per cycle in clocks, 1 to 65,535
   * - 0x5C
     - ``PAIR_LOCK``
     - 256
     - largest tick error of a locked standby in clocks, 1 to 65,535
   * - 0x60
     - ``PAIR_DECIDE_LIMIT``
     - 1,024
     - clocks after the evaluation start at which a standby votes
       alone, 1 to 16,383

The core bank's rules are: ``PERIOD`` in range, ``WIN_OPEN`` below
``WIN_CLOSE``, ``WIN_CLOSE`` below ``PERIOD``, a window of at least
1,024 clocks, ``PERSIST_LIMIT`` and ``XCHECK_FILTER`` in range,
``WDOG_MIN`` below ``WDOG_MAX``, a nonzero ``ACK_WINDOW``, ``PEER_WDOG``
in range, a nonzero ``PEER_CTRL`` bits 15:8, ``PAIR_CTRL`` bits 15:8 at
least 2, nonzero ``PAIR_CTRL`` bits 23:16 and 31:24, and ``PAIR_WDOG``,
``PAIR_SLEW``, ``PAIR_LOCK``, ``PAIR_LATENCY`` and ``PAIR_DECIDE_LIMIT``
in range. With ``PAIR_CTRL`` bit 0 set, two more rules apply:
``WIN_CLOSE`` + ``PAIR_SLEW`` + ``PAIR_DECIDE_LIMIT`` + 1,024 below
``PERIOD``, so that on either hub the window and the vote pass start of
a cycle come before the next tick even in a shortened cycle, and 64 x
``PAIR_WDOG`` at least 3 x ``PERIOD`` + 4,096. The pairing fields take
effect at the boundary, and a new ``PAIR_ID`` sends an enabled pair link
to STARTUP. The shadow core bank holds the reset values after reset, and
a commit copies it into the active bank.

Analog point table
~~~~~~~~~~~~~~~~~~

Point p uses the words at 0x1000 + 8p (word 0) and 0x1004 + 8p (word 1).

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - setpoint, signed
   * - 0
     - 31:16
     - hysteresis, unsigned
   * - 1
     - 15:0
     - band, unsigned
   * - 1
     - 23:16
     - filter count (bits 3:0 used)
   * - 1
     - 28:24
     - output group
   * - 1
     - 29
     - group enable
   * - 1
     - 30
     - 1 high trip, 0 low trip
   * - 1
     - 31
     - point enable

The analog and job tables are held in two banks each. A commit swaps
the banks, so that after it the shadow window shows the table that was
in use before. Both banks are zero after reset, so every point is
disabled.

Job table
~~~~~~~~~

Job j uses the words at 0x2000 + 8j and 0x2004 + 8j: word 0 bits 3:0
type (``job_type_e``), bits 15:8 target, bits 31:16 parameter; word 1
bits 15:0 interval in cycles, bits 27:16 budget in clocks, bits 31:28
weight. `Diagnostics`_ gives the meaning of each field.

Unit register windows
~~~~~~~~~~~~~~~~~~~~~

The resync engine, the scheduler, the recorder, the tracker, the port,
the peer link and the pairing control keep their registers in windows
of 0x100 bytes. Offsets in the
tables are from the window base.

.. list-table:: Windows
   :header-rows: 1
   :widths: 20 80

   * - Base
     - Unit
   * - 0x400
     - resync engine
   * - 0x500
     - diagnostics scheduler
   * - 0x600
     - event recorder
   * - 0x700
     - proof-test tracker
   * - 0x800
     - diagnostic access port
   * - 0x900
     - safety peer link
   * - 0xA00
     - pairing control

.. list-table:: Resync window
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x00
     - ``RESYNC_STATUS``
     - RO
     -
     - [1:0] engine 0 idle, 1 transfer, 2 result waiting, 3 marker;
       [3:2] rejoining channel, [5:4] donor, [11:8] channels queued or
       being served, [15:12] latest result code, [16] a result exists,
       [31:24] chunks forwarded
   * - 0x04
     - ``RESYNC_CYCLE``
     - RO
     -
     - snapshot cycle of the current or latest resync
   * - 0x08
     - ``RESYNC_COUNT``
     - RO
     -
     - [15:0] started, [31:16] committed
   * - 0x0C to 0x14
     - ``RESYNC_ABORTS0`` to ``2``
     - RO
     -
     - 8-bit count of result code r in bits 8((r-1) mod 4)+7:8((r-1)
       mod 4) of register (r-1)/4
   * - 0x18, 0x1C
     - ``SYNC_SKIPPED0``, ``1``
     - RO
     -
     - SYNC frames replaced on link 2n in bits 15:0 and link 2n+1 in
       bits 31:16
   * - 0x20
     - ``RESYNC_ECC``
     - RO
     -
     - chunk buffer reads with a corrected error in bits 15:0 and with
       an uncorrectable error in bits 31:16, each saturating

.. list-table:: Diagnostics window
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x00
     - ``DIAG_STATUS``
     - RO
     -
     - [0] job running, [7:1] current or latest job, [23:8] idle clocks
       at the latest table sweep (saturating)
   * - 0x04
     - ``DIAG_RUNS``
     - RO
     -
     - jobs dispatched
   * - 0x08
     - ``DIAG_OVERRUN``
     - RO
     -
     - [15:0] overruns, [22:16] latest overrun job
   * - 0x0C
     - ``DIAG_FAIL``
     - RO
     -
     - [15:0] failed jobs, [22:16] latest failed job
   * - 0x10
     - ``DIAG_NOT_RUN``
     - RO
     -
     - [15:0] jobs reported as not run
   * - 0x14
     - ``DIAG_PASS``
     - RO
     -
     - passed jobs

.. list-table:: Recorder window
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x00
     - ``SOE_CTRL``
     - WO
     -
     - [0] unfreeze, [1] discard unread records
   * - 0x04
     - ``SOE_STATUS``
     - RO
     -
     - [0] frozen, [1] freeze armed, [28:16] unread records
   * - 0x08
     - ``SOE_DATA_LO``
     - RO
     -
     - bits 31:0 of the oldest unread record, removing it
   * - 0x0C
     - ``SOE_DATA_HI``
     - RO
     -
     - bits 63:32 of the record of the latest ``SOE_DATA_LO`` read
   * - 0x10
     - ``SOE_DROPPED``
     - RO
     -
     - events lost
   * - 0x14
     - ``SOE_OVERWRITTEN``
     - RO
     -
     - unread records overwritten
   * - 0x18
     - ``SOE_ECC``
     - RO
     -
     - [15:0] corrected, [31:16] uncorrectable errors on read-out

.. list-table:: Tracker window
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x00
     - ``PROOF_CTRL``
     - WO
     -
     - [0] form the record
   * - 0x04
     - ``PROOF_STATUS``
     - RO
     -
     - [0] record valid, [1] a job overdue, [2] a sweep has completed
   * - 0x08
     - ``PROOF_INTERVAL``
     - RW
     - S
     - proof-test interval in cycles, 3,600,000 after reset
   * - 0x0C
     - ``PROOF_COVER``
     - RO
     -
     - [15:0] covered weight, [31:16] plan weight
   * - 0x10
     - ``PROOF_SEL``
     - RW
     -
     - [8:0] entry shown in ``PROOF_ENTRY``
   * - 0x14, 0x18
     - ``PROOF_ENTRY_LO``, ``HI``
     - RO
     -
     - bits 31:0 and 63:32 of the selected entry
   * - 0x1C
     - ``PROOF_ECC``
     - RO
     -
     - [15:0] corrected, [31:16] uncorrectable errors on tracker reads
   * - 0x20 to 0x2C
     - ``PROOF_OVERDUE0`` to ``3``
     - RO
     -
     - overdue set of the latest sweep
   * - 0x40 to 0x68
     - ``PROOF_RECORD0`` to ``10``
     - RO
     -
     - the proof-test record

.. list-table:: Port window
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x00
     - ``PORT_STATUS``
     - RO
     -
     - [0] IV valid, [1] key valid, [2] TRNG healthy, [3] keystream
       flowing (setup done with a valid IV), [4] TCK domain in reset
   * - 0x04
     - ``PORT_COUNT``
     - RO
     -
     - [15:0] accesses made, refused ones included, [31:16] writes
       refused
   * - 0x08
     - ``PORT_IV``
     - RO
     -
     - [15:0] invalid accesses, not counting scans dropped while
       either domain is in reset, [31:16] IVs kept (a discarded repeat is
       not counted)
   * - 0x0C
     - ``PORT_TRNG``
     - RO
     -
     - [15:0] TRNG words taken while unhealthy, [31:16] repeated IVs
       discarded

.. list-table:: Peer link window
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x00
     - ``PEER_STATUS``
     - RO
     -
     - [1:0] link state (``peer_state_e``), [4:2] reason of the latest
       invalid telegram or expiry, [6] latest restart command refused,
       [7] tripped flag, [10:8] mode and [12:11] link state of the
       newest valid telegram since enable, [23:16] consecutive valid
       telegrams since the entry to STARTUP (saturating), [24] a sent
       telegram is marked
   * - 0x04
     - ``PEER_CMD``
     - WO
     - S
     - [0] restart a FAILED link, refused with an error without the
       safety gate
   * - 0x08
     - ``PEER_RX_SEQ``
     - RO
     -
     - sequence number of the newest valid telegram since enable (the
       echo sent)
   * - 0x0C
     - ``PEER_TX_SEQ``
     - RO
     -
     - sequence number of the next telegram to start
   * - 0x10
     - ``PEER_MARK``
     - RO
     -
     - sequence number of the marked telegram
   * - 0x14
     - ``PEER_WDOG_COUNT``
     - RO
     -
     - [19:0] microseconds since the latest watchdog restart
   * - 0x18, 0x1C
     - ``PEER_HELD0``, ``1``
     - RO
     -
     - held words
   * - 0x20, 0x24
     - ``PEER_APPLIED0``, ``1``
     - RO
     -
     - applied words of the latest vote pass, all ones for an entry
       without effect
   * - 0x28
     - ``PEER_VALID``
     - RO
     -
     - valid telegrams
   * - 0x2C
     - ``PEER_ERR_LEN``
     - RO
     -
     - [15:0] short, [31:16] long telegrams
   * - 0x30
     - ``PEER_ERR_CHECK``
     - RO
     -
     - [15:0] CRC, [31:16] type failures
   * - 0x34
     - ``PEER_ERR_SEQ``
     - RO
     -
     - [15:0] sequence failures, [31:16] watchdog expiries
   * - 0x38
     - ``PEER_TX_COUNT``
     - RO
     -
     - telegrams sent whole
   * - 0x3C
     - ``PEER_TX_REPLACED``
     - RO
     -
     - built telegrams replaced before they started
   * - 0x40
     - ``PEER_EPOCH``
     - RO
     -
     - [7:0] epoch byte of the newest valid telegram, [15:8]
       relearns on a higher epoch, [31:16] telegrams dropped for a
       lower epoch

.. list-table:: Pairing window
   :header-rows: 1
   :widths: 10 18 8 6 58

   * - Offset
     - Name
     - Access
     - Attr
     - Fields
   * - 0x00
     - ``PAIR_STATUS``
     - RO
     -
     - [1:0] role (``pair_role_e``), [2] side, [3] ready, [4] locked,
       [5] configuration equal at the latest match point, [7:6] pair
       link state, [8] handover running, [9] released, [10] handover
       acknowledged, [11] latest handover request refused, [12] the
       other hub shown tripped, [13] pair watchdog expired, [14]
       standby ready in the newest status telegram, [15] claim not yet
       settled, [23:16] matched count, [24] a sent telegram is marked,
       [25] release of the latest handover refused
   * - 0x04
     - ``PAIR_CMD``
     - WO
     - S
     - [0] hand over to the standby
   * - 0x08
     - ``PAIR_EPOCH``
     - RO
     -
     - [15:0] own epoch, [31:16] epoch of the newest acting telegram
   * - 0x0C
     - ``PAIR_HANDOVER``
     - RO
     -
     - cycle h of the current or latest handover
   * - 0x10
     - ``PAIR_HANDOVERS``
     - RO
     -
     - [7:0] releases, [15:8] requests refused, [23:16] handovers
       cancelled, [31:24] claims on a release
   * - 0x14
     - ``PAIR_TAKEOVERS``
     - RO
     -
     - [15:0] takeovers while ready, [31:16] while not ready
   * - 0x18
     - ``PAIR_TICK_ERROR``
     - RO
     -
     - tick error e of the newest decision telegram, signed
   * - 0x1C
     - ``PAIR_TICK_CORR``
     - RO
     -
     - correction c of the current or latest cycle, signed
   * - 0x20
     - ``PAIR_CYCLE``
     - RO
     -
     - cycle of the newest valid decision telegram
   * - 0x24
     - ``PAIR_MATCHED``
     - RO
     -
     - matched cycles
   * - 0x28
     - ``PAIR_UNMATCHED``
     - RO
     -
     - [15:0] cycles not matched at a match point, [31:16] cycles
       voted alone
   * - 0x2C
     - ``PAIR_PARTNER``
     - RO
     -
     - word 4 of the newest acting status telegram
   * - 0x30
     - ``PAIR_COMMIT``
     - RO
     -
     - [2:0] banks waiting for the primary, [6:4] latest rejection of
       bank b for no match from the primary, [15:8] boundaries waited
       by the longest waiting bank
   * - 0x34
     - ``PAIR_SKIPPED``
     - RO
     -
     - [15:0] pulse jobs, [31:16] loopback jobs reported as not run
       while STANDBY
   * - 0x38
     - ``PAIR_WDOG_COUNT``
     - RO
     -
     - [19:0] microseconds counted by the pair watchdog
   * - 0x3C
     - ``PAIR_RT_COUNT``
     - RO
     -
     - [19:0] microseconds since the latest round-trip watchdog
       restart
   * - 0x40
     - ``PAIR_RX_SEQ``
     - RO
     -
     - sequence number of the newest valid telegram (the echo sent)
   * - 0x44
     - ``PAIR_TX_SEQ``
     - RO
     -
     - sequence number of the next telegram to start
   * - 0x48
     - ``PAIR_MARK``
     - RO
     -
     - sequence number of the marked telegram
   * - 0x4C
     - ``PAIR_VALID``
     - RO
     -
     - valid telegrams, those taken after a gap included
   * - 0x50
     - ``PAIR_ERR_LEN``
     - RO
     -
     - [15:0] short, [31:16] long telegrams
   * - 0x54
     - ``PAIR_ERR_CHECK``
     - RO
     -
     - [15:0] CRC, [31:16] type failures
   * - 0x58
     - ``PAIR_ERR_SEQ``
     - RO
     -
     - [15:0] sequence gaps, [31:16] watchdog expiries
   * - 0x5C
     - ``PAIR_TX_COUNT``
     - RO
     -
     - telegrams sent whole
   * - 0x60
     - ``PAIR_TX_REPLACED``
     - RO
     -
     - built telegrams replaced before they started
   * - 0x64
     - ``PAIR_LINK``
     - RO
     -
     - [2:0] reason of the latest invalid telegram or expiry, [23:16]
       consecutive valid telegrams since the entry to STARTUP
       (saturating)

``PAIR_STATUS`` bit 12 is the tripped bit in the header of the newest
acting telegram of any type, and it is kept across a role change. Bit
25 is set when the hub refuses a release or takes a status telegram
that refuses its release of h, and is cleared by an accepted handover
request or a new acknowledgement. Bit 5 keeps the value of the latest
match point until pairing is disabled. ``PAIR_HANDOVER`` holds h from
the announcement on the primary and from the acknowledgement or the
refusal on the standby.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests
     - Outcome
   * - APB and diagnostic port on one register in one clock
     - APB first, then the port; both take effect in that order
   * - APB write to a shadow bank during its commit check
     - refused with ``pslverr_o``, the bank is locked from the commit
       request to the swap or rejection
   * - commit against evaluation
     - a matched commit waits for the configuration boundary, which is
       never inside an evaluation
   * - acknowledge confirm and a new cause in one clock
     - the cause wins, the confirm is refused
   * - last beat on the window-close clock
     - in time
   * - first beat of cycle k+1 frame before window k+1 opens
     - ``window`` fault for cycle k+1, frame not written
   * - software command during a decision
     - taken by the next decision
   * - restart while not tripped
     - refused at the decision
   * - two commands for one channel at one decision
     - restart, then isolate, then resync
   * - readback arriving while an output frame is in flight
     - compared against the last frame sent whole that has the
       readback's trip flag, a trip frame with its zero image
   * - trip during a trip frame
     - the trip frame is cut and offered again
   * - resync markers, chunks, faults and decisions
     - as in the protocol models document, section Resync model
   * - a second channel entering RESYNC during a resync
     - queued, started at a later tick
   * - SYNC frame and a command frame on one link
     - whole frames in order of readiness, the SYNC frame first in one
       clock; neither is cut
   * - march step and the RAM's owner
     - the owner waits until the step has ended
   * - commit of a bank and a due configuration CRC job
     - the swap comes first, at the boundary, and the job checks the
       new bank
   * - events from several sources in one clock
     - all taken, in the source order of the event table
   * - ``SOE_DATA_LO`` read from APB and the port in one clock
     - APB takes the oldest record, the port the next one
   * - DIAG Update-DR while an access is pending
     - the new access is dropped
   * - requests on the safety peer link
     - as in `Safety peer link`_, its own table of requests that meet
   * - requests of the pairing
     - as in `Hot-standby pairing`_, its own table of requests that
       meet

Resets
------

While ``rst_ni`` is low, and until the domain leaves reset, every
output of the ``clk_i`` domain holds its reset value in the port table,
so no port accepts a transfer: ``ch_rx_tready_o``, ``om_rx_tready_o``,
``peer_rx_tready_o``, ``pair_rx_tready_o`` and ``pready_o`` are low,
and no ``tvalid`` is high. The ready outputs
rise on the first clock after the domain leaves reset. A frame in flight
on any link is abandoned without its tail. After reset the receivers
discard up to the first ``tlast``, the link sequence numbers restart,
every channel is in PROBATION, the system is tripped with ``TC_RESET``
latched, the configuration returns to its reset values, and the first
tick comes 8,192 clocks later. ``TRIP_CAUSE`` reads 0x101 (``TC_RESET``
and ``TC_NO_VOTER``) after reset. An APB access in the first clock after
reset completes normally.

The TCK domain is reset in two parts. The TAP controller, the
instruction register and the shared IDCODE, GETIV and BYPASS register
are reset by ``trst_ni`` alone, and by five TMS ones as IEEE 1149.1
provides. The TCK side of the port is reset by ``trst_ni`` or
``rst_ni``. It contains the keystream session, the DIAG register, the
read side of the keystream FIFO and the TCK ends of the handshakes with
``clk_i``. This reset is asserted asynchronously and released on the
second rising edge of ``tck_i`` after both pins are high.

.. list-table:: Effect of each reset alone
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - ``rst_ni`` alone
     - ``trst_ni`` alone
   * - ``clk_i`` domain, safety function
     - reset
     - runs on
   * - TAP controller, instruction register, IDCODE, GETIV and BYPASS
     - runs on
     - reset
   * - TCK side of the port
     - reset
     - reset
   * - Keystream FIFO
     - held empty
     - held empty
   * - IV
     - new IV drawn
     - new IV drawn

A board may tie ``trst_ni`` high and leave TCK stopped. A system reset
then still brings the TCK side to its reset state, without TRST and
without a TCK edge, because ``rst_ni`` reaches the asynchronous reset
of the TCK side's reset synchronizer directly, with no flop between.
The start state of that synchronizer therefore does not matter once
``rst_ni`` has been asserted, and ``rst_ni`` must be asserted at power-up.
Every other reset of the TCK side is derived from it and stays
asserted until TCK has run, so no FIFO pointer or handshake flop is
read before it has been reset. The TAP controller may start in any
state when ``trst_ni`` is tied high, and five TMS ones bring it to
Test-Logic-Reset. An entry to Test-Logic-Reset on one of the first
four rising edges of ``tck_i`` after both reset pins are high draws no
further IV, because no session can have started yet.

The outcome of a diagnostic access in flight at a reset is given in
`Diagnostic access port`_. What a reset of one hub of a pair does to
the other is given in `Pair reset`_.
