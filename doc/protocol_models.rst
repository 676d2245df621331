Protocol models
===============

Three Murphi models check the ordering and ownership rules of the block
before and beside the RTL. ``dv/protocol/resync.m`` follows the resync
transfer message by message, ``dv/protocol/pipeline.m`` follows the
evaluation pipeline clock by clock, and ``dv/protocol/pair.m`` follows
the roles, epochs and handover of two paired hubs telegram by telegram. Both are built at the smallest
sizes at which requests collide. A message or input that a state does
not expect is an error, and every field that has no meaning in the
current state is undefined, so that idle data does not multiply the
states and a read of stale data is reported.

The rules in this document were decided while the models were written
and belong to the specification. Where the checker showed a rule to be
needed, the failure it reported is given with the rule.

Running
-------

``make model`` runs every model outside CI. By hand, from the top of
the repository:

.. code-block:: sh

   mkdir -p build/model
   rumur dv/protocol/resync.m -o build/model/resync.c
   cc -O2 -mcx16 -o build/model/resync build/model/resync.c -lpthread
   build/model/resync

and the same for ``pipeline``. A run passes when the verifier exits 0
and prints ``No error found``, and fails on any error or after five
minutes.

.. list-table:: Results with rumur 2025.02.02, default options
   :header-rows: 1
   :widths: 16 14 16 14 40

   * - Model
     - States
     - Rules fired
     - Run time
     - Result
   * - ``resync.m``
     - 684,027
     - 10,965,203
     - 23 s
     - no error, both liveness properties hold
   * - ``pipeline.m``
     - 1,182,102
     - 19,691,698
     - 88 s
     - no error
   * - ``pair.m``
     - 26,238,045
     - 96,888,843
     - 280 s
     - no error

The times in the table were measured with the commands of ``make
model`` while other builds kept the load average of the 8-core machine
near 40, so each verifier got little more than one core. A later run of
``make model`` itself took 20 s for ``resync.m`` and 54 s for
``pipeline.m``. Translation and compilation take a further 5 s each.
The ``pair.m`` figures come from a later run of ``make model`` on the
same loaded machine, in which ``resync.m`` took 13 s and ``pipeline.m``
50 s with the state counts above. ``pair.m`` is close to the
five-minute limit, and a run on a loaded machine can exceed it.

Resync model
------------

The model contains the engine, the donor, the rejoining channel, the
health decision and the tick. The donor's partner in the healthy pair is
folded into the decision, which may report a donor or pair fault, or
the pair hashes of the snapshot cycle, at any decision.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 34 22 44

   * - Item
     - Model
     - Design
   * - channels
     - 3
     - 4
   * - snapshot
     - 3 chunks
     - up to 256 chunks of up to 256 words
   * - chunk buffer
     - 2 chunks
     - 2 chunks
   * - frames queued on each link direction
     - 2
     - set by the channel
   * - ``RESYNC_TIMEOUT``
     - 2 ticks
     - 16 ticks after reset
   * - decisions outstanding behind the ticks
     - up to 2
     - up to 2

Messages are whole frames, except that a forwarded chunk is a head and
a tail, so that a marker between them shows as a cut frame. The
donor's link is never held. The rejoiner's link and the hub-to-donor
link may stall for any time. Once per snapshot request the donor may
send a chunk with a bad CRC, a wrong index, wrong data under a good
CRC, the last flag too early, or a chunk without a credit, and it may
stall at any point. Ticks and decisions interleave freely, except that
the decision of cycle k always comes before tick k+2.

Engine
~~~~~~

The engine is IDLE, RUN (transfer in progress), HOLD (result known,
waiting for a decision) or CLOSE (result taken, marker not yet sent).

At a tick k at which it is IDLE, a channel is in RESYNC and a healthy
pair exists, the engine goes to RUN. It sends ``FT_SNAP_REQ`` naming
cycle k to the donor, and ``FT_START`` to the rejoiner. It grants two
credits at once and one more each time the last beat of a forwarded
chunk has left, until the chunk flagged last has arrived. Credits that
were granted but not yet sent when the last chunk arrives are
withdrawn. A credit is outstanding from the clock its ``FT_CREDIT``
frame has left until a chunk arrives against it.

The engine goes to HOLD with a commit when the last chunk has left, the
pair hashes of cycle k have been reported equal and the CRC-64 over the
chunks in index order equals them. It goes to HOLD with an abort when a
bad chunk arrives (see below), when the CRC-64 differs, or at the tick
that ends ``RESYNC_TIMEOUT`` ticks after tick k while it is still in
RUN.

The first decision that sees the engine in HOLD takes the result. At
that decision a donor fault, a pair fault or a software isolate of the
rejoiner turns a commit into an abort. The same events at a decision
while the engine is in RUN abort the resync at that decision, and so
does a difference between the pair hashes at the decision that reports
them. After a decision has taken the result the engine is in CLOSE and
sends ``FT_COMMIT`` or ``FT_ABORT``. It returns to IDLE once the marker
has left, so the next resync can start at a later tick. The channel
enters PROBATION or ISOLATED at the decision that takes the result.

The frames on the rejoiner's link keep this order:

1. ``FT_START`` leaves before any forwarded chunk and any marker. When
   a resync ends before ``FT_START`` has left, ``FT_START`` is still
   sent, followed by ``FT_ABORT``.
2. A chunk is forwarded only when it has arrived whole with a good CRC,
   and in index order.
3. After an abort no further chunk is started. A forwarded chunk
   already started is completed, and its buffer slot is held until its
   last beat has left.
4. The marker follows the last beat of any forwarded chunk.

.. list-table:: ``FT_STATE`` on the donor's link, by engine state
   :header-rows: 1
   :widths: 40 20 20 20

   * - Frame
     - RUN
     - HOLD, commit
     - other states
   * - bad CRC
     - abort
     - abort
     - dropped
   * - good CRC, cycle other than k
     - dropped
     - dropped
     - dropped
   * - cycle k, next index, credit outstanding
     - buffered
     - abort
     - dropped
   * - cycle k, any other index
     - abort
     - abort
     - dropped
   * - cycle k, no credit outstanding
     - abort
     - abort
     - dropped

``FT_STATE`` frames on any link other than the donor's are dropped in
every state. A frame with a bad CRC cannot be matched to a cycle, so it
aborts a resync whose result is not yet taken. After the chunk flagged
last, no index is expected, so a further chunk of cycle k is a wrong
index. The model merges other links into frames of another cycle.

Channels
~~~~~~~~

These rules bind the channel processors and their testbench models.

.. list-table:: Donor
   :header-rows: 1
   :widths: 20 80

   * - Frame
     - Effect
   * - ``FT_SNAP_REQ``
     - starts a snapshot of the named cycle with no credit, abandoning
       any snapshot still being sent
   * - ``FT_CREDIT``
     - allows one chunk while a snapshot is being sent, and is
       discarded after the chunk flagged last has been sent

.. list-table:: Rejoining channel
   :header-rows: 1
   :widths: 20 80

   * - Frame
     - Accepted when
   * - ``FT_START``
     - no transfer is in progress
   * - ``FT_STATE_FWD``
     - a transfer is in progress, no chunk frame is open, the chunk
       flagged last has not been received and the index is the next one
   * - ``FT_COMMIT``
     - a transfer is in progress, no chunk frame is open and the chunk
       flagged last has been received
   * - ``FT_ABORT``
     - a transfer is in progress and no chunk frame is open

Any other frame of these types is a protocol error. The rejoiner uses
the loaded state only after ``FT_COMMIT``.

Races
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Requests that meet
     - Outcome
   * - donor or pair fault, or isolate of the rejoiner, at the decision
       that would take a commit
     - abort, and the rejoiner gets ``FT_ABORT``, never ``FT_COMMIT``
   * - chunk of cycle k, or a bad CRC, after the last chunk while a
       commit waits for its decision
     - abort
   * - timeout tick and the last beat of the last chunk in one clock
     - abort
   * - tick while the previous result has not been taken or its marker
       has not left
     - no start, and the next tick is checked again
   * - ``FT_SNAP_REQ`` reaching a donor that still holds credits of an
       earlier request
     - the earlier snapshot and its credits are dropped

A commit loses against a fault at the same decision because an abort
is always safe and costs only a repeated resync, while a commit would
need proof that the fault did not touch the snapshot, which the
decision does not have. Sending the marker only after the decision
keeps the rejoiner's view and the health state the same.

With T the value of ``RESYNC_TIMEOUT``, the result is taken at a
decision before tick k+T+2. The pair hashes of cycle k are known only
at the decision of cycle k, which can follow tick k+1, so T must be at
least 2. The model does not bound the time between ticks and does not
show this limit.

Checks
~~~~~~

The model checks these properties in every reachable state:

* no chunk is forwarded twice, out of order or after the last one,
* no marker or ``FT_START`` arrives inside a chunk frame,
* granted credits and buffered chunks together never exceed the buffer,
  and a chunk is buffered only into a free slot,
* only chunks of the requested cycle are buffered,
* the result is taken within the bound above,
* ``FT_COMMIT`` reaches the rejoiner only with the whole snapshot, in
  order and with the donor's data,
* the channel is in PROBATION only while the rejoiner holds a committed
  snapshot or ``FT_COMMIT`` is on its way,
* a result is taken only for a channel in RESYNC,
* from every state a resync can still complete, and the engine can
  return to IDLE with the rejoiner's link empty,
* every state has a next state.

The model leaves out the SYNC frames and command frames that share the
rejoiner's link, the donor's own cycle frames, two channels asking for
a resync at once, beats within a donor frame (a frame cut on the
donor's link reaches the engine as a bad CRC or not at all), the CRC-64
arithmetic (a snapshot matches when every chunk carries the donor's
data in order), probation after the commit, resets, and the role
changes of a paired hub.

A role change that ends a transfer (result code 11 in the interface
specification, section Resync) keeps the rejoiner's rules. The hub
starts no further chunk, completes one already offered and sends
``FT_ABORT``, so the rejoiner holds no open transfer when the hub's next
``FT_START`` comes. This differs from rule 1 only in that an
``FT_START`` not yet offered is dropped with its ``FT_ABORT``, and the
rejoiner then sees nothing of the transfer. The resync proof checks this on the RTL with
``EndsOnce`` and ``StopsAtLeave`` (see the verification plan).

Counterexamples and tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The first version of the model followed the architecture text. The
checker reported the cases below in turn, and each led to a rule above.
Each case is a directed top-level test.

Abort before ``FT_START`` has left. The checker found ``FT_ABORT``
reaching a rejoiner that had never seen ``FT_START``. Stimulus: hold
the rejoiner link's ``tready`` low from the tick at which a resync
starts, and corrupt the donor's cycle frame CRC so that the next
decision isolates it. Expected: after ``tready`` returns, the rejoiner
receives ``FT_START`` and then ``FT_ABORT`` with the same snapshot
cycle and no chunk, and the channel is ISOLATED from that decision on.

Second start before the abort is taken. The engine was idle again
before the decision had taken the timeout abort, and the next tick
started a second resync for the channel still in RESYNC. Stimulus: a
donor model that never answers the snapshot request, the pair healthy,
``RESYNC_TIMEOUT`` of 2. Expected: one ``FT_START``, the channel
ISOLATED at the first decision after tick k+2, and no further
``FT_START`` or ``FT_SNAP_REQ`` until software requests a new resync.

Credit after the last chunk. A credit reached a donor that had already
sent its last chunk. Stimulus: a one-chunk snapshot, then a three-chunk
snapshot with rejoiner backpressure that lets the first two forwarded
chunks leave before the last chunk arrives. Expected: no ``FT_CREDIT``
starts on the donor link after the last chunk has been received, at
most one credit more than the number of chunks is sent, and both
resyncs commit.

Chunk sent before its credit. The engine counted the initial credits as
outstanding before they had left, accepted a chunk sent without one,
and later had three credits out for a two-chunk buffer. Stimulus: hold
the hub-to-donor link's ``tready`` low after ``FT_SNAP_REQ`` so that no
credit can leave, and let the donor model send chunk 0. Expected: the
chunk is neither buffered nor forwarded, the resync aborts at the next
decision, and the rejoiner gets ``FT_START`` then ``FT_ABORT``.

Chunk of an aborted resync. A chunk that the donor sent late for a
timed-out resync was taken as chunk 0 of the next one. Stimulus: let a
resync time out while the donor model still holds a credit, request a
second resync from the same donor, and have the model send the old
chunk, with the old cycle number, after the new ``FT_SNAP_REQ``.
Expected: the old chunk is dropped without a fault and the second
resync commits.

Abort inside a forwarded chunk. ``FT_ABORT`` was written between the
beats of a forwarded chunk whose last beat was held by backpressure.
Stimulus: stall the rejoiner link in the middle of a forwarded chunk
until the resync times out. Expected: after ``tready`` returns the
chunk frame completes with its last beat, ``FT_ABORT`` follows, and the
rejoiner model sees no cut frame.

Donor fault against commit. With ``FT_COMMIT`` sent as soon as the
CRC-64 matched, a donor fault at the decision that took the commit left
the rejoiner running the snapshot while the hub isolated it. Stimulus:
complete a transfer with matching hashes, and corrupt the donor's state
hash in the cycle whose decision takes the commit (and, in a second
run, isolate the donor by software at that decision). Expected: that
decision isolates the donor and aborts the resync, the rejoiner
receives ``FT_ABORT`` and never ``FT_COMMIT``, and the channel is
ISOLATED.

Pipeline model
--------------

The model runs one rule per clock. In that clock the sweep takes one
step, the evaluation may start, each receiver may take a beat, the
resync engine may start or report its result, software may write one
command and the tick may come. Every unit reads the registers as they
stood at the start of the clock.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 34 22 44

   * - Item
     - Model
     - Design
   * - channels
     - 2
     - 4
   * - words per frame
     - 2
     - 230
   * - ``PERIOD``
     - 8 clocks
     - 64,000 to 6,400,000 clocks
   * - window
     - clocks 1 to 3, or 1 to 6
     - ``WIN_OPEN`` to ``WIN_CLOSE``
   * - evaluation
     - 2 compare clocks, snapshot, write, agreed pass, vote pass
     - about 450 clocks
   * - probation
     - 1 clean cycle
     - 16 clean cycles

Channel 0 may send a beat on any clock up to one after the window
closes, so its frames can be early, late, cut, repeated or missing.
Channel 1 sends one whole frame inside each window, or none. Software
commands address channel 0 and come at any clock, and a configuration
commit toggles the window between its two settings. The resync transfer
itself is a result that the engine may report at any clock while it
runs.

Rules
~~~~~

1. The verdict of cycle k is taken in the clock in which evaluation of
   cycle k starts. A fault that a receiver finds in that clock or later
   goes into the verdict of cycle k+1. Found while the model was
   written: a fault found in the clock of the verdict was lost.
2. Evaluation of cycle k waits until evaluation of cycle k-1 has ended.
   It then starts on the second clock after the clock on which the last
   expected channel's cycle-k frame has ended with its last beat inside
   the window, or on the clock after the window-close clock, whichever
   comes first. When no channel is expected, it starts on the
   clock after the window-close clock. Found with the wait removed: an
   early start overwrote evaluation k-1 between its snapshot and its
   write, and a command taken by that snapshot was lost.
3. A last beat on the window-close clock is in time. Found with the
   start moved onto the close clock: evaluation started while that last
   beat was arriving.
4. A babble frame is never written. Found with it written: after an
   early start it overwrote a bank that the compare pass was reading.
   A frame of a channel outside the compare set may still be written
   after the verdict, because its bank is not read.
5. Evaluation of cycle k starts before tick k+1 and ends before tick
   k+2, so its bank is free before window k+2 opens. In the design this
   follows from the evaluation budget and the shortest window, and the
   model checks it at its own sizes.
6. The health decision reads its snapshot in one clock and writes the
   channel states in a later clock. Software commands and the resync
   result are latched in a pending set, and the snapshot clock takes
   and clears exactly those pending at its start. Anything that arrives
   in the snapshot clock or later waits for the next decision. The same
   command written twice before a snapshot counts once. Found with the
   set cleared at the write clock: an isolate written in the snapshot
   clock was cleared without being applied.
7. Within one decision restart wins over isolate, isolate wins over the
   resync result and over a resync request, and faults win over a
   probation promotion. In the model a restart is taken only when the
   snapshot shows the system tripped with no voting channel, and then
   overrides every other outcome of that decision. The specification
   takes a restart whenever the system is tripped, voting channels or
   not, so that case is not model-checked.
8. The resync engine checks for a start at each tick against the
   channel states registered before that clock. A tick that falls from
   a snapshot clock to its write clock defers the check to the clock
   after the write. Found without the deferral: a tick in the write
   clock started a resync for a channel that the same decision
   isolated.
9. A decision that takes the resync channel out of RESYNC aborts the
   resync at its write clock, and a result that the engine produced
   after the snapshot is dropped. Found without the abort: the engine
   went on with a resync for an ISOLATED channel.
10. A configuration commit takes effect in the clock after the last
    vote word, and window settings from the next tick. Found with the
    swap moved to the tick: the configuration changed under an
    evaluation that ran across the tick.
11. A trip cause and an acknowledge confirm in one clock leave the
    system tripped. Found with the confirm winning: the trip was
    released with no voting channel.

Checks
~~~~~~

The model checks these properties in every reachable state:

* no bank of the compare set is written while its evaluation runs, and
  no bank is read and written in one clock,
* every read finds the whole frame of its cycle, untouched since,
* no evaluation starts while an expected frame is arriving inside its
  window,
* every receiver fault reaches a verdict,
* every command and resync result is applied exactly once, by the first
  decision whose snapshot follows it,
* a result is applied, and the engine runs, only for a channel in
  RESYNC,
* the configuration never changes during an evaluation,
* the trip is released only with a voting channel,
* evaluations run once per cycle, in cycle order, each starting before
  the next tick and ending before the one after.

The clock rule is always enabled, so progress is checked by these
bounds rather than by deadlock detection.

The model leaves out SUSPECT and the comparisons (faults come from
frame arrival alone), CRC, sequence and header faults, the analog
filters, the duplicated managers, the degraded timer, the output frame
and its link, the diagnostics scheduler's use of idle time, and
resets.

Tests
~~~~~

Evaluation after a long previous one. Stimulus: a window that closes
on the clock before the next tick, so that evaluation k runs into cycle
k+1, all frames of cycle k+1 complete early, and software writes an
isolate during the decision of cycle k. Expected: evaluation k+1 starts
only after the last vote word of cycle k, the isolate is applied once,
and both cycles get their own decision and output frame.

Fault in the verdict clock. Stimulus: with every expected frame
complete early, a channel starts a second frame on the clock on which
evaluation starts, and in another run a late frame's beat lands on
that clock. Expected: the vote of cycle k uses the first frame, the
second frame is not written, and the fault appears in the verdict of
cycle k+1.

Last beat on the close clock. Stimulus: one channel's last beat lands
on the window-close clock while the other frames ended earlier.
Expected: evaluation starts on the next clock, the frame is in the
compare set and no late fault is recorded.

Babble after an early start. Stimulus: all frames complete early and
one channel sends a second frame while the compare pass runs.
Expected: the bank under comparison is unchanged, the vote uses the
first frame, and the babble is a fault in the verdict of cycle k+1.

Command against the decision. Stimulus: write a resync request, and in
other runs an isolate or a restart, in the snapshot clock of a decision
and in each clock up to its write. Expected: each is applied by exactly
one decision, the next one whenever it arrived in or after the snapshot
clock, and ``CMD_STATUS`` shows it pending until then.

Resync start inside a decision. Stimulus: a channel in RESYNC with a
healthy pair, and a decision whose write clock is the tick clock which
isolates that channel by software. Expected: no ``FT_SNAP_REQ`` and no
``FT_START`` for that channel, and the channel is ISOLATED.

Result after the snapshot. Stimulus: a resync whose commit is reported
between the snapshot and the write of a decision that isolates the
channel by software. Expected: the channel is ISOLATED, the rejoiner
gets ``FT_ABORT``, and no later decision applies the commit.

Commit across the tick. Stimulus: a configuration commit with a
matching CRC while an evaluation runs across a tick. Expected: the new
bank takes effect in the clock after the last vote word, never during
the evaluation, and a new window setting from the following tick.

Acknowledge against a trip. Stimulus: write the acknowledge confirm in
the clock in which a decision isolates the last voting channel.
Expected: the confirm is refused, the system stays tripped and the
acknowledge status shows the refusal for a present cause.

Pairing model
-------------

The model contains two hubs (side A and side B), the pair link in each
direction, the output modules and software. It was written before the
RTL of ``ery_pair_ctrl``, so its rules are the specification of the
roles, the epoch and the handover, and its cases are tests to come.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 34 22 44

   * - Item
     - Model
     - Design
   * - hubs
     - 2
     - 2
   * - epoch
     - 0 to 2 (0 is none known after reset)
     - register width, never wraps in service
   * - telegrams queued in each direction
     - 2
     - set by the transport
   * - pair watchdog
     - 3 ticks of the waiting hub
     - register-set
   * - tick skew between the hubs
     - 1 tick
     - locked ticks, one cycle at most
   * - matched cycles to become ready
     - 1
     - N, register-set
   * - consecutive valid telegrams for link OK
     - 2 (the relearned one and one in sequence)
     - register-set, at least 2
   * - faults per run (link faults, long delays and hub losses together)
     - 1
     - any
   * - software trips per run
     - 1
     - any

A tick is the start of a hub's cycle. At its tick a PRIMARY sends its
decision telegram, which is the claim of its role and epoch, and a
STANDBY sends its status telegram. A trip of a PRIMARY also sends a
short trip telegram at once. A hub that has released sends the release
telegram at its ticks instead. The link keeps order, may hold any
telegram across one tick of its receiver, and with one fault of the
budget may lose a telegram, repeat one, swap two, or hold one longer.
The sequence check is abstracted: a telegram behind a loss, a repeated
copy and both telegrams of a swap fail it unless the receiver relearns.
A telegram held across a second tick expires the round-trip watchdog
and is dropped. Each hub may also be lost at any point, as a fault, and
return from reset. Software may trip either hub, acknowledge a trip
whose cause is gone, command a handover on the PRIMARY, and a standby
cycle may fail to match at any time. The modules follow the running hub
that claims PRIMARY with the highest epoch, and a trip of that hub
de-energizes the outputs at once. The readback a hub checks at its tick
is the output state of its previous tick.

Rules
~~~~~

1. After reset a hub is STANDBY and tripped and knows no epoch. It
   claims PRIMARY only when no valid telegram has restarted its pair
   watchdog for the watchdog time. A hub that hears the peer takes the
   higher of the two epochs. This replaces the plan's reset rule (side
   A PRIMARY with epoch 1 at once), under which a side A that returns
   while side B is PRIMARY claims epoch 1 beside it, untracked, and is
   followed by the modules as soon as side B is lost. The model was
   not run with the plan's rule.
2. Side A claims odd epochs and side B even ones. A takeover, a
   handover and a hub alone after reset take the lowest epoch of the
   hub's own side above the highest epoch it knows. Found with every
   claim at one above the known epoch: both hubs alone after a reset
   claimed epoch 1. Two hubs therefore never claim one epoch, and the
   rule that the same epoch from side A wins is not needed.
3. A STANDBY restarts its pair watchdog on a valid decision telegram
   at or above its epoch, on a valid release of its epoch, and on a
   valid status telegram whose epoch belongs to its own side (0 counts
   as side B's) and is not below its own. The hub whose side claimed
   the epoch the peer still holds therefore waits for the peer, and at
   a cold start side B waits for side A. Found without the condition
   on the epoch's size: a returning side A learned the epoch from side
   B's status and waited for side B, while side B, restarted by side
   A's earlier status at epoch 0, waited too, and no PRIMARY appeared
   within the bound.
4. A telegram taken while the link relearns its sequence number only
   sets that number. Roles, readiness and the watchdog act only on
   telegrams that find or bring the link OK, and OK needs the relearned
   telegram and one in sequence after it. Found with roles acting on
   the relearned telegram: repeated copies of a lost hub's telegram,
   each taken on a relearn, kept the waiting hub's watchdog from
   expiring.
5. The pair watchdog is longer than the largest gap between two
   decision telegrams as the standby's ticks see them, that is the
   tick skew plus one cycle, plus the link latency. Found with two
   ticks: the standby took over while the primary still ran, one tick
   apart, and the primary's trip telegram was lost.
6. Readiness is judged at each valid decision telegram and holds
   between them. An invalid telegram, a cycle that does not match, a
   differing tripped flag and the standby's own trip clear it. A
   round-trip watchdog expiry fails the pair link but does not clear
   readiness, because the loss of the primary always ends in that
   expiry.
7. A PRIMARY steps down to STANDBY on a valid decision telegram with a
   higher epoch and ignores one with a lower epoch. A STANDBY ignores a
   decision telegram below its epoch.
8. A handover command is taken on an untripped PRIMARY with no handover
   in progress. The next decision telegram announces it. A ready,
   untripped standby acknowledges it in each status telegram. At its
   next tick the primary releases if the acknowledgement arrived and it
   is not tripped, and otherwise cancels. A trip of the primary cancels
   the handover at once.
9. The released hub is STANDBY and repeats the release at each tick
   with its current tripped flag. It stays STANDBY on a valid decision
   telegram above its epoch, and claims PRIMARY again at its own epoch
   on a refusal or when its pair watchdog expires.
10. A standby takes a release of its epoch only while it acknowledges,
    and only up to its second tick after the announcing telegram. A
    ready standby claims the next epoch and latches a trip if the
    release shows one. A standby that is not ready refuses, and says
    so in its status telegram. Found without the window: a release held
    in the transport reached the standby after the released hub had
    claimed again and tripped, and the standby claimed untripped above
    it. The released hub's watchdog must exceed this window plus the
    age bound of the link, so the handover depends on the round-trip
    watchdog of the pair link.
11. A STANDBY at every tick, and a new PRIMARY at its first tick after
    the claim, latch a pair trip when the readback shows the outputs
    de-energized while they are not tripped. Found with the check made
    only while STANDBY: the old primary tripped after the new one's
    last readback sample as a standby, and the new primary re-energized
    the outputs. A new PRIMARY's first output frame therefore waits for
    a readback sampled after its claim. Found with the sample of the
    tick before the claim: a handover was refused, the standby took
    over without being ready, was acknowledged, tripped by software and
    lost, and the released hub claimed again and re-energized the
    outputs from its old sample.
12. A standby that takes over without being ready latches a pair trip.
    A ready one takes over without a trip.

Checks
~~~~~~

The model checks these properties in every reachable state:

* no two hubs ever claim PRIMARY for one epoch, by a history of the
  claimant of each epoch over the whole run, resets included,
* the epoch of a running hub never falls,
* a handover goes only to a standby that is ready when it takes the
  release,
* a release sent by a tripped primary makes a tripped PRIMARY,
* the outputs are never re-energized after a software trip of the
  followed hub until that trip is acknowledged, whoever the modules
  follow in between,
* a takeover by a standby that was ready at the primary's last decision
  telegram latches no trip,
* from any point at which no hub is lost or returns, a PRIMARY runs
  within 6 ticks of each running hub. Murphi checks safety only, so each hub
  counts its ticks without a running PRIMARY and the count is bounded
  by an invariant.

The epoch bound ends the check of this time once a hub would need an
epoch above it.

The model leaves out the CRC and connection IDs (an invalid telegram is
a sequence fault), the telegram data (health state, analog trip states,
configuration CRCs, cycle numbers and tick errors are folded into the
cycle that does not match), the configuration commit and its pending
bank, the peer link and its mirrored state, two hubs set to the same
side, the acknowledge's two steps, more than one fault or software trip
per run, and epochs above 2. A software trip in a split is written to
one hub only, so the model accepts the outputs re-energizing when the
higher hub of a split is lost and the modules fall back to the lower
one. Software writes trips to both hubs during a split for that reason.
The pair trip of a standby that takes over without being ready is not
a trip demand. When that hub is lost and a released hub claims again,
the outputs can be re-energized, and the model accepts it, because the
hub that claims again held the plant's state until its release.

Design review cases
~~~~~~~~~~~~~~~~~~~

Each case of the review of the pairing was run against a model with
the rule it fixed taken out.

* Trip around the handover tick. The plan's first handover (the
  standby claims at the announced tick without a release, and a trip
  does not cancel) was run without link faults and with one software
  trip. The checker found no failure in 11.6 million states before the
  five-minute limit, so the case stands as covered by rules 8 to 11
  and by its test, not as a counterexample.
* Lost announcing or release telegram. With the released hub never
  claiming again, a lost release left both hubs STANDBY and the
  checker reported no PRIMARY within the bound.
* Loss of the primary with a ready standby. With readiness cleared at
  a standby tick without a decision telegram, the checker reported a
  takeover that latched a trip.
* The peer link across a takeover is not in the model. Its relearn on
  a higher epoch relies on rules 1 and 2: the epoch of every running
  hub rises at each takeover, and only a restart of both hubs starts
  it again, after which the remote solver's link fails once and
  restarts.
* The standby's configuration commit is not in the model.

Tests
~~~~~

These top-level tests on the paired bench follow from the cases above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and expected result
   * - ``pair_return_of_primary``
     - Lose side A while side B is ready, and reset side A during the
       takeover and after it. Side A claims nothing before its watchdog
       time, then follows side B at side B's epoch, and no output
       changes.
   * - ``pair_cold_start_split``
     - Reset both hubs with the pair link cut, then restore it. Side A
       claims epoch 1, side B epoch 2, the modules follow side B, and
       side A steps down when the link returns.
   * - ``pair_cold_start``
     - Reset both hubs with the link working. Exactly one claim, by
       side A at epoch 1, and side B ready after N matched cycles.
   * - ``pair_relearn_stale``
     - Lose side A and have the link model repeat its last telegram
       every cycle. Side B takes over after the watchdog time.
   * - ``pair_watchdog_phase``
     - Ticks of the two hubs as far apart as the lock limit allows,
       the primary's trip telegram dropped. No takeover while the
       primary runs, and side B trips at the next decision telegram.
   * - ``pair_handover_release_late``
     - Hold the release in the link model past the standby's window.
       The standby refuses, the released hub claims again at its epoch,
       a trip on it then holds the outputs de-energized, and the
       standby never claims.
   * - ``pair_handover_refused_loss``
     - Make the standby's cycle fail to match after it acknowledged, so
       that it refuses the release and takes over tripped, acknowledge
       and trip it by software, and lose it. The released hub claims
       again tripped from the readback and the outputs stay
       de-energized.
   * - ``pair_takeover_readback``
     - Trip the primary by software and lose it before its trip
       telegram leaves, on each clock of the cycle before the standby's
       tick. The new primary trips from the readback and the outputs
       stay de-energized.
   * - ``pair_handover_trip_tick``
     - Trip the primary on each clock around the handover tick. The
       handover is cancelled or the new primary is tripped, and the
       outputs stay de-energized.
   * - ``pair_handover_lost``
     - Lose the announcing, the acknowledging and the release telegram
       in turn. The handover is cancelled or completes, and a PRIMARY
       runs within the watchdog time.
   * - ``pair_loss_ready``
     - Lose the primary at each phase of a cycle with a ready standby,
       and in another run cut only the pair link. No trip and no
       output change.
