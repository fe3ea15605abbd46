Design review
=============

The architecture was reviewed before any RTL was written by reviewers who had no
part in it and saw only the requirements and the plan. Each worked concrete cases
through the plan and reported only faults shown by a failing case. A second
review of the plan added the cases marked R. Every fault below was fixed in the
plan, and the table names the test or run that covers it. The outcomes in the
last column are from one run of the targets it names on this release. The
top-level tests, ``make test-llr``, the unit test targets and the lane and
crossing proofs of ``make formal`` each ran once. ``make model`` did not run.

.. list-table::
   :header-rows: 1
   :widths: 6 38 10 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A second NACK arrives during a replay. The frame cut short by the replay was
       ended with an ERROR word, taken in sequence by the receiver, and its replayed
       copy was discarded as a duplicate.
     - data loss
     - ABORT word for frames cut short by a replay; the receiver gives RETRY and
       does not advance. One NACK per loss event, acted on once.
     - ``make model`` (message model, not run); top-level
       ``dr01_nack_in_replay`` (pass)
   * - DR-02
     - NACKs taken only from the raw stream fail their check in about 18% of
       codewords with 15 errors, and the replay waits for a resend timer.
     - missed requirement
     - NACK also taken from the corrected stream; duplicates removed by the loss
       event number.
     - top-level ``dr02_nack_errors`` (replay latency measured), ``nack_symbol``
       (both pass)
   * - DR-03
     - The last cumulative credit update or ACK of a quiet link is lost in an
       uncorrectable codeword, and the class stays gated or the sender replays
       forever.
     - deadlock
     - Cumulative ACK and every class's count repeated on a refresh timer in IDLE
       words.
     - ``make model`` (not run); top-level ``dr03_lost_update`` (pass)
   * - DR-04
     - FEC bypass switched in traffic: beats overlap going to bypass, and a gap
       underflows the crossing going back.
     - data corruption
     - The switch is a latency step at a marker codeword boundary. Going into
       bypass, the codewords in the buffer are dropped and one poisoned beat
       stands in their place. A frame that starts in them is lost, which a step
       at full line rate cannot avoid. Going back, nothing is dropped and the
       crossing keeps the frame open over the gap.
     - ``test-fcor`` (switch, chain-switch); top-level ``bypass_switch``
       (exactly the frames whose START lies in the dropped beats lost) and
       ``bypass_switch_retry`` (nothing lost with retry on); all pass
   * - DR-05
     - A core reset clears the receiver's counts while the client still holds
       frames, and INIT reports the full buffer free.
     - credit overflow
     - Per-class drained inputs; after a core reset INIT_ACK waits for them and
       earlier releases are ignored.
     - ``make model`` (not run); top-level ``credit_reset_core`` (credit
       probe, pass)
   * - DR-06
     - A key-equation solver of six engines at one iteration a cycle takes 30
       cycles and breaks the 56-cycle receive target.
     - missed requirement
     - Three engines of two chained iterations, 16 cycles.
     - ``test-fkes`` (latency 16 for every codeword); top-level ``rx_latency``
       (both pass)
   * - DR-07
     - Reading each codeword's lines a fixed time after its own verdict needs two
       buffer reads in 17 of 136 cycles.
     - unbuildable
     - The codeword buffer is a constant delay; each line is read once and gets
       the corrections of both codewords it holds.
     - ``test-fsyn`` and ``test-fcor`` (all 25 offsets, errors in both codewords
       of a shared line; both pass)
   * - DR-08
     - Bypass mode that waits for each codeword's verdict takes 24 to 27 cycles.
     - missed requirement
     - Bypass streams; the verdict crosses separately and poisons the codeword's
       beats on the core side.
     - ``test-fcor`` (bypass beats and verdicts); top-level ``bypass_latency``
       (both pass)
   * - DR-09
     - Paying for markers only from idle words beyond the minimum gap gives
       399.990 Gb/s.
     - missed requirement
     - IDLE words inside gaps are deleted to pay for marker beats.
     - ``test-mtx`` (rate64, rate9216, ratemix at N = 8,192); top-level
       ``throughput_64@period=4,window=8000`` (exact rate with the marker debt
       paid); both pass
   * - DR-10
     - A crossing FIFO in flip-flops under 4,096 bits holds only three full beats.
     - data loss
     - Four block-wide FIFOs sharing one Gray-coded pointer pair, five entries
       or more each.
     - ``test-cdc`` (pass); ``make formal`` (crossing pointers at 2:3, 3:2,
       3:4, 4:3; pass)
   * - DR-11
     - A codeword with correctable errors usually has an error in its marker
       symbols, and raw marker mismatches took the link down.
     - data loss
     - Tolerant match; lock lost only after four bad markers in a row.
     - ``test-lane`` (lock by verdict); ``make formal`` (lock state machine,
       pass); top-level ``markers_15``; ``test-lane`` and
       ``markers_15`` pass
   * - DR-12
     - A crossing that keeps a fixed fill by deleting idle blocks overflows at
       minimum gap, where four aligned idle words never occur.
     - data loss
     - Read whenever the fill is at or above target; the empty write cycles
       absorb drift; idle blocks move only to re-centre.
     - ``test-cdc`` (+-200 ppm, pass)
   * - DR-13
     - RX stamps vary by up to two cycles with the START word's position in its
       codeword.
     - missed requirement
     - The position is carried from destripe and the delay worked out from it.
     - top-level ``timestamps`` (pass)
   * - R1
     - One lane carries all 15 errors of every codeword. The FEC corrects them,
       but the raw marker on that lane has about 13 bit errors, so four bad markers
       in a row come quickly and the link drops.
     - data loss
     - Once locked, a marker is judged after correction; it is bad only if the
       corrected marker is wrong or its codeword is uncorrectable.
     - ``test-lane`` (lock by verdict); ``make formal`` (pass);
       top-level ``markers_15``; ``test-lane`` and ``markers_15`` pass
   * - R2
     - A core reset in the middle of a received frame leaves the client holding
       an open frame. Its drained input never rises, INIT_ACK is withheld and the
       link never recovers.
     - deadlock
     - After a core reset the RX client bus first sends an end mark with error
       status; the drained inputs are sampled only after it.
     - ``make model`` (not run); ``test-llr`` (``reset_rx``, ``m2``);
       ``test-cbf`` (``reset``); top-level ``credit_reset_core``; all three
       pass
   * - R3
     - The replayed copy of a lost frame is lost again. The receiver repeats the
       NACK with the old loss event number, which the sender ignores, and only the
       no-progress timeout recovers.
     - missed requirement
     - Every uncorrectable codeword and every timer resend opens a new loss event.
     - ``make model`` (not run); ``test-llr`` (``r3``, and ``nack_lost`` where
       only the timeout recovers); top-level ``lost_replay``; all pass
   * - R4
     - The lanes stick at zero for a few codewords in mid-frame. The all-zero word
       is a valid codeword, so nothing is poisoned, and the frame ends with an
       error word that retry cannot tell from the partner's own.
     - data loss
     - A fixed mask is XORed onto symbols 96 to 543 of every codeword; error
       words made by the receiver are poisoned.
     - ``test-fenc``, ``test-fsyn`` (mask); ``test-pcs`` (receiver error words
       poisoned); top-level ``stuck_zero``; all pass
   * - R5
     - TX and RX stamps of a replayed frame belong to different transmissions.
     - wrong time stamps
     - A replay count in the START word is reported with both stamps.
     - ``test-llr`` (``r5``); top-level ``retry_stamps``; both pass
   * - R6
     - One symbol error in a NACK word sends the NACK through the corrected path,
       and the replay misses its 48-cycle limit.
     - missed requirement
     - The NACK is repeated in word 1 of 32 successive blocks.
     - ``test-pcs`` (NACK copies, all-corrupted copies ignored); ``test-llr``
       (``r6``); top-level ``nack_symbol``; all pass

Message scheduling
------------------

The change that lets ACK and credit messages wait for IDLE words, forces slots
only for NACK, INIT, INIT_ACK and low credit classes, and pays slot words back
from IDLE words was reviewed in the same way, from the requirements and the
specification alone. The cases marked S are its findings. Tests named ``sched_``
come from that review.

.. list-table::
   :header-rows: 1
   :widths: 6 38 10 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - 9,216-byte frames both ways on a 2 us round trip. IDLE words come every
       157 cycles, and a queued ACK_CREDIT keeps the ACK it had when handed over,
       so the ACK arrives up to 314 cycles late, 471 while debt is paid. The
       sender's replay buffer (1,114 cycles) fills and ``tx_ready`` falls.
     - missed requirement
     - None in the RTL. Any IDLE word that pays debt opens a 314-cycle gap with
       such frames, so only a larger replay buffer or forced ACK slots would
       close it. The budget now gives the round trip that such frames support
       at full rate (643 cycles) and the known issues list it.
     - Message budget arithmetic; no run, because the channel model holds at
       most 40 cycles
   * - S2
     - On a busy link the last count of a gated class with a small buffer is
       lost. Its count never changes again, and the refresh never runs, because
       ACK_CREDITs of the other classes restart its timer.
     - deadlock of one class
     - A refresh round starts every LLR_REFRESH cycles, busy or not. The credit
       unit offers every class once in it, in turn with the changed classes and
       behind the low ones, so a quiet class is repeated while the others keep
       changing.
     - ``test-llr`` (round timing in every case, pass);
       ``test-top-sched_lost_busy`` (pass)
   * - S3
     - A low class's count is handed to the PCS without a slot when the queue
       has room, and then waits a whole message interval in the queue, up to 250
       cycles past CBF_DEADLINE.
     - rate of a starved class
     - None. The count waits at most one message interval once queued. The age
       of a count is stated to run from its oldest change not yet handed over.
     - ``test-top-sched_low_age`` (pass, with a 320-unit buffer and the slot
       debt paid before the counts are timed)
   * - S4
     - A slow client holds one class below the low mark while 9,216-byte frames
       run on the others. Each release forces a slot beat, about 2 words a frame,
       more than the debt share pays, so the debt stays at 255 and the line loses
       about 0.15 %.
     - missed requirement
     - Credit slots are held back while 16 or more slot words are owed, so they
       never add debt faster than the IDLE words pay it. A class whose buffer
       is under 288 units never forces a slot, because it never runs at full
       rate.
     - ``test-mtx`` (``a_slot_owed``, ``rate64_slots``); ``test-pcs``;
       ``test-top-sched_slow_jumbo`` (pass)
   * - S5
     - The refresh round rides IDLE words, so the last refresh message leaves up
       to eight message intervals after the timer, against "within one refresh
       period".
     - wrong figure
     - The retry and credit protocol description gives the repair time, nine
       message intervals from the start of a round (1,413 cycles with
       9,216-byte frames, 2,826 while debt is paid) and three for a low class.
     - ``test-top-sched_refresh_jumbo`` (pass)
   * - S6
     - The interface description still says every changed count and every
       retry message asks for a slot after CBF_DEADLINE.
     - wrong documentation
     - The interface description is changed by its owner. TX_DEBT_PAID still
       counts marker words only, because marker and slot debt are kept apart.
     - ``test-top-counters``
   * - S7
     - The budget paid slot debt from the whole spare, but while messages wait
       the debt gets only its share, so a slot beat takes 41 frames of 9,216
       bytes to repay, not 23, and 166 at N = 1,024.
     - wrong figure
     - Message budget corrected.
     - Message budget arithmetic
   * - S8
     - A class with a small buffer is low in every cycle and has a new count
       before each message IDLE word, so it goes first every time and the other
       classes wait far longer than eight message intervals.
     - rate of the other classes
     - The class sent last is never sent ahead again, so one such class takes
       at most every other IDLE word. Two or more such classes can still take
       every IDLE word until the others turn low. The retry and credit protocol
       description states both bounds, and the known issues list the second.
     - ``test-top-credit_gated`` (one small class, pass); no run with two
   * - S9
     - After a NACK, the 32 slot words owed keep credit slots off for about
       5,600 cycles with 9,216-byte frames, so credit urgency is off when retry
       is busy.
     - rate of a starved class
     - None. The hold cannot tell credit slot words from NACK slot words, and
       without it a slow class pins the debt (S4). A class waits for IDLE words
       in that time and nothing is lost. The specification states it.
     - ``test-top-sched_nack_debt``
   * - S10
     - The 5,000-byte limit for the ACK figure holds only while the debt is 16
       words or less. With one IDLE word in two to the debt it is about 3,800
       bytes.
     - wrong figure
     - Message budget corrected.
     - Message budget arithmetic
   * - S11
     - One class is low throughout and the class after it changes between its
       sends. Every send moved the turn past the class sent, so the low send put
       the turn back on that class each time, and the two took every count while
       the others waited, refresh rounds included.
     - rate of the other classes
     - A low class sent ahead of its turn leaves the turn where it was.
     - ``test-cbf`` (turn)

Crossing reset, link drops and the transmitter buffer
-----------------------------------------------------

These faults were found while the crossing was reworked for resets of either
domain and the delineation, register block and credit transmit side were split
into modules.

.. list-table::
   :header-rows: 1
   :widths: 6 38 10 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - An RX reset clears the write pointer of the beat crossing while the core
       side's run flag and pointer synchronizers resolve a cycle apart, so the
       read side takes one entry that was never written since the reset. The
       counter snapshot and the configuration copy can be sampled while they are
       cleared in the same way.
     - data corruption
     - Each domain synchronizes the other's reset, asserted at once, and either
       reset clears both sides of every crossing in ``cdc``. The write side
       restarts only after the read side is ready, so both restart from equal,
       empty pointers.
     - ``test-cdc`` (70 resets of one domain in traffic); ``formal-cdc`` (reset
       of either domain at any step, four clock ratios, with synchronizers that
       resolve one edge late, 100 steps); top-level ``reset_phases_rx`` and
       ``reset_phases_core``
   * - C2
     - With retry off, a frame cut by a link drop ended with whatever status the
       receive path gave it, OK included.
     - data corruption
     - The retry unit ends a frame open on the client RX bus at a link drop with
       status 5, with retry on or off.
     - ``test-llr`` (``retry_off``); ``formal-llr-rx`` (``a_rx_cut_error``);
       top-level ``link_down``
   * - C3
     - The MAC transmitter's admission counted the words that the line takes in
       the same cycle, so it held the client back with the word buffer half
       empty, and runs of short frames drained it into IDLE words beyond the
       deficit idle count.
     - missed requirement
     - The admission leaves out the words read in that cycle.
     - ``test-mtx`` (``ratemix_short_runs``, the seed that showed it)
   * - C4
     - While the core domain is in reset the lane output register kept its old
       value for about three edges, and words from before the reset could be
       sent again after it.
     - wrong line content
     - The lane output register clears at reset assertion and stays zero until
       the first codeword reaches it, 16 edges after release.
     - ``test-lane`` (``reset_in_traffic``); top-level ``reset_core_lanes``
   * - C5
     - A frame that the crossing had begun to pass when an RX reset cut it ended
       poisoned (status 3), and a frame open on the client RX bus could end with
       status 0 one cycle after the link fell.
     - wrong status
     - The crossing ends a cut frame with ERROR words (status 5), and the retry
       receiver ends the open frame in the cycle the link falls. The interface
       description gives the one-edge window in which a frame that crossed
       whole keeps its own status.
     - top-level ``reset_phases_rx``, ``reset_phases_rx_retry``,
       ``reset_phases_core``
   * - C6
     - The lane map and skew status crossed from the RX domain bit by bit, so a
       register read could mix old and new bits.
     - wrong status
     - Both fields cross as one word through a hold-and-toggle handshake.
     - ``formal-cdc`` (word tasks at four ratios, 100 steps, fails on a bit by
       bit crossing at step 14); ``test-cdc``
   * - C7
     - With retry off the MAC transmitter kept ``tx_ready`` high through remote
       fault whenever the beat that ended one frame started the next, so it took
       and dropped every frame the client sent while the link was down.
     - missed requirement
     - ``tx_ready`` stays high after a link fall only until the frame open at
       the fall ends.
     - ``test-mtx`` (``linkdown``); top-level ``link_down_cut``
   * - C8
     - The RX-domain configuration copy was cleared by a core reset, so lane
       settings written before the reset were lost on the RX side.
     - wrong configuration
     - The copy is kept through a core reset and cleared only by an RX reset.
     - ``formal-cdc`` (independent resets); top-level ``reset_phases_core``

ACK placement and class order
-----------------------------

The rule that an ACK_CREDIT carries the cumulative ACK of the cycle in which
it is placed, and the hand-over order that lets a low class go ahead of its
turn only every second hand-over, were reviewed from the requirements and the
specification alone. The cases marked A are its findings. Where the last column
says open, the fault is in the known issues. Rows A1, A9, A11 and A12 were
fixed in the RTL, and the other rows in the text of the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 38 10 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - 9,216-byte frames both ways. IDLE words that carry messages are 314
       cycles apart, so even an ACK that is current when placed can be 334
       cycles old, and the replay buffer covers 780 cycles instead of 850.
     - missed requirement
     - Every START word carries the receiver's E and a valid bit under its
       check, written as the MAC forms the beat, and the sender takes it by the
       ACK_CREDIT window test. While frames flow an ACK is at most F + 20
       cycles old (99 at 9,216 bytes), so the buffer covers 1,015 cycles.
     - ``test-mtx``, ``test-mrx``, ``test-llr`` (``start_ack``,
       ``start_ack_lossy``); top-level ``ack_round_trip_budget``; the 425-cycle
       line of ``ack_round_trip`` still fails (known issue)
   * - A2
     - The replay buffer stores whole beats, and a client may start each frame
       in a fresh beat. 1,040-byte frames then fill 1,024 beats in 1,025
       cycles, not 1,114.
     - wrong figure
     - The specification now says that its buffer figures assume full beats.
       The budget for frames that leave most of a beat empty is not given.
     - open
   * - A3
     - A slot beat carries 12 MAC words, not 16. During a NACK burst every beat
       can be a slot beat, and the ACK_CREDIT waits up to 419 cycles against
       the bound of 334.
     - wrong figure
     - While frames flow the ACK rides in START words, which slot beats delay
       by no more than one frame. The ACK_CREDIT bound of an idle line still
       leaves out the slot words formed during the wait.
     - ``ack_round_trip_budget`` (frames flowing); open for an idle line
   * - A4
     - The specification gave three rules for the cycle whose E an ACK_CREDIT
       carries (placement, two cycles before placement, and the take).
     - unclear rule
     - The PCS rewrites the ACK field of every queued ACK_CREDIT with the live
       E, so the word carries the E of at most two cycles before placement.
     - ``test-pcs``
   * - A5
     - With 64-byte frames the 3-cycle hand-over cannot overlap the wait for the
       next IDLE word, so W reaches 123 cycles with a class low against 75.
     - wrong figure
     - Each hand-over costs G + 3 cycles, so W is at most 17G + 72 with a class
       low and 9G + 48 with none, and a low class among k waits at most
       (2k + 1)G + 6k + 24.
     - ``test-cbf`` (``lowmany``); top-level ``credit_low_three`` (checks the
       older, tighter figure)
   * - A6
     - "Never the class sent last" could be read as covering every hand-over,
       which would stall a lone busy class until the next refresh round.
     - unclear rule
     - The text says that only a hand-over ahead of turn skips the class sent
       last.
     - ``test-cbf`` (``lone``)
   * - A7
     - A class sent in a refresh round could be read as withdrawn from real
       changes for the rest of the round.
     - unclear rule
     - The text says that a round withdraws only its own offer, and a later
       change offers the class again.
     - ``test-cbf`` (``lone``)
   * - A8
     - The credit round trip T was defined once with the IDLE wait inside it and
       once outside.
     - unclear rule
     - T leaves W out in both documents, and the buffer rule is 288 + R(T + W).
     - text only
   * - A9
     - The PCS can place three messages in one beat, while the MAC receiver
       drops a message word that meets another of the same block position in
       one cycle.
     - unclear rule (message loss)
     - The receiver takes the first message word of each block, four a beat,
       and the PCS places at most one message word in a block.
     - ``test-pcs`` (every block checked); top-level ``msg_three``
   * - A10
     - After a NACK the slot debt stays above the credit slot limit for up to
       18,600 cycles with 9,216-byte frames, and at N = 1,024 it never falls
       below about 14 words.
     - wrong figure
     - From 19 owed words the debt is under the limit after about 212 frames
       (16,600 cycles) at N = 8,192. At N = 1,024 the markers take most of the
       IDLE words and the debt stays near 16 words. Both are stated.
     - arithmetic only; ``sched_nack_debt`` does not measure the debt
   * - A11
     - One-way link with an outstanding NACK. The NACK is resent every 2,048
       cycles with eight slot beats, the debt reaches 255 and the sender loses
       0.09 % of its rate while the partner stays idle.
     - missed requirement
     - A resent NACK asks for no slot and starts only while fewer than 16 slot
       words are owed, and a newer NACK replaces it.
     - ``test-pcs`` (resend phase), ``test-llr``; top-level ``nack_one_way``
       (debt at most 40 words against 47, 400 Gb/s)
   * - A12
     - The PCS message queue is not emptied at a link drop. A stale INIT_ACK
       left in it can answer a new INIT of a partner that reset its core, and
       if that INIT was lost the receiver's session never starts.
     - deadlock
     - The PCS empties its queue, its pending NACK and its slot request at a
       local or remote fault and takes nothing while either is raised, and the
       retry unit offers a NACK or count only while its session is up.
     - ``test-pcs`` (link drop and core reset phases), ``test-llr``
       (``drop_offers``); top-level ``stale_init_ack``
   * - A13
     - After a core reset of the receiving end, the counts sent during the
       INIT_ACK hold are ignored by the partner, and the classes open only at
       the next refresh round.
     - unclear rule
     - The text says that counts sent during the hold are sent again after it,
       so a class opens without waiting for a refresh round.
     - ``credit_reset_core`` (the hold itself is not measured)
