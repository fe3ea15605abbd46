Retry and credit protocol
=========================

Each direction of the link runs go-back-N retry. The sender numbers every new
frame with a 12-bit sequence number, keeps it in the replay buffer until the
receiver acknowledges it, and replays from a given frame when the receiver
reports a loss. The receiver takes frames only in sequence, so every frame
reaches its client exactly once and in order while the link stays up. Credit
flow control runs on top of retry with eight classes of cumulative counts in
256-byte units. The receiver returns acknowledgments, NACKs and credit counts in
MSG words in the opposite direction. This document gives the message fields, the
rules at both ends, what each reset does, and what the Murphi models of the
protocol checked. The line format (words, START fields, check field, SLOT rule)
is in the line format specification.

Message fields
--------------

A MSG word carries its kind in payload bits [11:8], its fields in [55:12] and the
check in [63:56]. Bits not listed below are sent as zero and ignored on receipt.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Kind
     - Bits
     - Field
   * - ACK_CREDIT (1)
     - [23:12]
     - ACK: the receiver's next expected sequence number. Every frame before it
       has been accepted.
   * -
     - [26:24]
     - Class of the credit count.
   * -
     - [42:27]
     - Cumulative released units of that class, mod 2^16.
   * - NACK (2)
     - [23:12]
     - Sequence number to replay from (the receiver's next expected number).
   * -
     - [31:24]
     - Loss-event number, mod 256.
   * - INIT (3)
     - [19:12]
     - Epoch of the session the sender starts, mod 256.
   * - INIT_ACK (4)
     - [19:12]
     - Epoch of the INIT being answered.

The START word carries the sequence number in [19:8], the class in [22:20], the
replay count in [24:23], the ACK in [36:25] and the ACK valid bit in [37]. The
ACK is the receiver's next expected sequence number, as in ACK_CREDIT. The
replay count is 0 on the first transmission and
counts each retransmission of the frame mod 4. It is reported with the TX time
stamp (``txts_replay``) and with the RX time stamp, so you can pair the stamps of
the copy that was accepted.

Sequence numbers and window
---------------------------

The sender holds the oldest unacknowledged number A, the next new number N and
the replay pointer P (the next number to send). A new frame takes N, and N
advances. The window N - A (mod 4,096) never exceeds 2,047 frames, and the
replay buffer is never overwritten before an ACK. Either limit holds
``tx_ready`` low. With a client that sends back to back, the port takes 1,025
beats without an ACK, the 1,024 that fill the replay buffer and one that waits
in the credit unit.

The receiver holds its next expected number E and compares each START with it as
d = (seq - E) mod 4,096.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - d
     - Action
   * - 0
     - Accept. The frame is delivered as it arrives.
   * - 1 to 2,047
     - Future frame. It is dropped before its first segment and counts as a loss
       event (see NACK).
   * - 2,048 to 4,095
     - Duplicate. It is dropped before its first segment and an ACK is made due.

E advances when an accepted frame ends with TERM or ERROR. A frame ended by
ERROR is in sequence, so it is acknowledged and delivered with error status,
never retried. A frame that ends poisoned, with an FCS or length error, or with
ABORT is delivered with RETRY status and E does not advance.

The receiver compares every START of a beat at once, each with E plus the number
of frames accepted and ended earlier in the same beat, so a beat of one-segment
frames can advance E by up to eight. The MAC gives at most two starts a beat,
and the duplicate event count of a beat still counts every duplicate start, up to
eight.

ACK coalescing and refresh
--------------------------

An ACK becomes due after LLR_ACK.FRAMES accepted frames, after LLR_ACK.TIME
cycles with unacknowledged accepted frames, and whenever a duplicate arrives, so
a replay caused by a lost last ACK is acknowledged again. A credit count becomes
due when the client releases space in its class. Every message of kind
ACK_CREDIT carries both the ACK and one class's count, and classes that changed
are sent in the order given under Credit flow control.

Every START word that the MAC places carries the ACK as well. While retry is on
and the receive session is up, the MAC sets the valid bit and writes the
receiver's E into the ACK field of each START word in the cycle in which it
forms the beat that holds the word, so a replayed frame carries the E of its
replay, not that of its first transmission. With retry off and while the
receive session is down, the valid bit and the ACK field are zero. They are also
zero in the first cycle of a new receive session, so that no START word formed
after the session starts carries the E of the session before. While frames flow
the START words bound the age of the ACK by about one frame, and the ACK_CREDIT
words below keep an idle line acknowledged.

The retry unit hands a due message to the PCS as soon as the PCS can take it,
and the PCS places it in the next IDLE word. The PCS holds up to four messages
other than NACK in order, and at most one of them is an ACK_CREDIT that asked
for no slot. A further ACK_CREDIT waits in the retry unit, where its count
stays current. The ACK on the line is the newest: while an ACK_CREDIT waits in
the PCS, the PCS rewrites its ACK field and check in every cycle from the retry
unit's E, so the word carries the E of at most two cycles before the cycle in
which it is placed. A frame accepted while an ACK_CREDIT waits is therefore
acknowledged by that word, and an ACK is never older than the wait for one
IDLE word. An ACK_CREDIT asks for a slot only when the credit unit marks its
class urgent (see Credit flow control). An ACK never asks for a slot by itself,
because the slot beats it would need cost more IDLE words than the MAC has
(Message budget in the line format specification gives the bound on the ACK
delay and this arithmetic). The PCS takes an urgent ACK_CREDIT one cycle later,
behind a queued one, and it takes any ACK_CREDIT while a slot beat is on its way.
Only one message is handed over a cycle, in this order: NACK, INIT_ACK, INIT,
ACK_CREDIT. An INIT, an INIT_ACK and every NACK other than a resend always ask
for a slot, and a resent NACK follows the slot debt rule under NACK and loss
events. The retry unit
offers each message from a register, rebuilt in every cycle from its own state
and the credit unit's candidate, and offers nothing in the cycle after the PCS
takes one. The E in an offered ACK_CREDIT or NACK is that of the cycle in which
the PCS takes it. It reports an ACK_CREDIT taken to the credit unit a cycle later with
its class, count and turn (``bd_llr_cr_sent``), and offers no count in that
cycle, so one count follows another after three cycles at the earliest.

The PCS takes a NACK even while its queue is full, because back-to-back frames
can leave no IDLE word for a long time. A NACK waits only for the copies of the
previous NACK, which take at most eight beats, and then for the 12 cycles of
notice that the PCS gives the MAC before it raises the slot request (Messages in
the line format specification). The PCS holds the slot request
until the beats that the MAC has formed with slots cover every remaining NACK
copy, so a NACK costs eight slot beats. A message that asked for a slot raises
the request when it enters the queue, unless a request is already raised, and
holds it until the MAC has formed a slot beat with at least one block that
carries no NACK copy.

The MAC receiver takes the first MSG word of each block and drops and counts
any later one in the same block, so the PCS places at most one message word in
a block. A block whose word 1 carries a NACK copy carries nothing else. The
queued messages go in order into the first free word of the other blocks, up to
three a beat and two in the beat that carries the first copy of a NACK. A slot
beat therefore carries the message that asked for it together with those around
it, and every message that the PCS places reaches the retry and credit units of
the partner unless its codeword is lost. Note that no queued message leaves
during the eight slot beats of a NACK, and messages other than NACK can still
wait in a full queue for as long as the frames leave no IDLE word.

At a link drop, seen by the PCS as local or remote fault, the PCS empties its
queue, drops the NACK that waits and the copies not yet placed, and lowers its
slot request. It takes no message while either fault is raised. The retry unit
offers no NACK or ACK_CREDIT while the session that the message belongs to is
down, that is, while its receive session is down with retry on and while the
link is down with retry off. An INIT_ACK is due only for an INIT taken since the
link came up. Once the link returns, nothing of the old session is sent, and the
first message is the INIT of the new session or the INIT_ACK that answers the
partner's. A core reset clears the queue and every offer in the same way.

The receiver starts a refresh round LLR_REFRESH cycles after its session comes
up and then every LLR_REFRESH + 1 cycles, whether or not other messages are
being sent. At the start of a round the credit unit offers every class once, as
if its count had changed, and the retry unit offers ACK_CREDIT messages until it
has handed over eight, each with the current ACK. Offered classes go out in the
usual order, so a low class goes first and the others take their turn with the
classes whose counts did change. Once a class has been handed over during the
round, for any reason, the round does not offer it again. A later change of its
count still offers it, as outside a round. A round that has not finished when
the next one starts is started again, so on a link that leaves few IDLE words
the refresh never pauses.

This repairs a lost last count of one class while other classes keep the link
busy, as well as a lost last ACK, and it costs no MAC rate, because the round
asks for no slot. The round rides IDLE words, and an ACK_CREDIT already queued
in the PCS leaves first, so every class is on the line within the count wait W
of the start of a round (Credit counts under Message budget in the line format
specification gives W in cycles). A low class, such as a gated class whose
buffer is under 288 units, goes ahead of its turn and is handed over within two
hand-overs while no other class is low. The refresh runs while the receiver's
session is up, and with retry off while the link is up, so credit counts are
repaired in both modes.

The sender takes an ACK a only if it lies between A and N. It frees every frame
before a and sets A to a. An ACK from a START word is taken by the same test as
one from an ACK_CREDIT. Of the START words of a beat that it accepts with the
valid bit set, the MAC receiver passes the ACK of the last, which is the newest,
in the same cycle as the messages of that beat. A START word whose check failed
has already been turned into a poisoned ERROR word by the PCS, and a START word
in a poisoned block is not accepted, so neither carries an ACK. When one cycle
brings several ACKs, the sender takes the one furthest ahead of A among those
that pass the test. A replay that is running when the ACK arrives is not
shortened, so it can still send frames before a, which the receiver drops as
duplicates.

NACK and loss events
--------------------

The receiver sends NACK(E, n) with a new loss-event number n for each of these
events:

* an uncorrectable codeword (``bd_cdc_uncorr``), at once and even while an
  earlier NACK is outstanding,
* a frame ending with a corrupted end (poisoned, FCS or length error) or a
  future frame, if no NACK is outstanding,
* expiry of the resend timer (LLR_NACK.RESEND) while a NACK is outstanding.

In bypass a codeword found bad starts no loss event of its own and is not
counted in UNCORR_CW, but the frame that it poisons starts one while no NACK is
outstanding. A NACK is outstanding from when its loss event occurs until E
advances. An ABORT never starts a NACK. Loss-event numbers restart at 1 after
each INIT. A NACK carries the E and the loss-event number of the moment it is
handed to the PCS, so a loss event that occurs while an earlier NACK still waits
for the PCS replaces it, and only the newer number is sent. Every NACK is placed
in word 1 of 32 successive blocks (slot request held for 8 beats), so 15 symbol
errors in a codeword cannot hit every copy. Each copy is also seen twice by the
partner, on the early path before correction and on the corrected path after it.
The early path looks for copies in word 1 of each block only. Because the early
path is faster, a copy of an older NACK can arrive after a copy of a newer one.

A resent NACK, the one that the resend timer starts, is handed to the PCS
without the urgent flag. The PCS starts the notice
for its 32 copies only while fewer than 16 slot words are owed (the credit slot
limit of the line format specification) and keeps it until then, and a NACK of a
new loss event or a later resend replaces it while it waits or during its
notice. On a one-way link whose NACK
stays outstanding, every resend therefore starts with less than 16 words owed,
and resends alone never take the slot debt past 47 words. While the debt is
repaid a resend can leave later than LLR_NACK.RESEND, which the sender's
no-progress timeout covers. A resend keeps the E it was handed over with. If E
has advanced meanwhile, the sender replays from that number only while it is
not yet acknowledged, which costs duplicates and loses no frame.

Loss-event numbers are compared mod 256. A number n is newer than m when
(n - m) mod 256 lies between 1 and 127. The receiver must never have NACK copies
in flight whose numbers are 128 or more apart. Loss events come at most once a
codeword apart from resends, whose timer must exceed the round trip, and every
copy of a NACK reaches the partner within about 120 cycles of its loss event
(40 to the lanes, up to 16 beats of copies, 56 through the corrected path), so
fewer than 30 numbers can be in flight at once.

The sender keeps the last loss-event number it took, L, which is unknown at the
start of a session. It takes a NACK(e, n) only if A <= e <= N and n is new. A
corrected copy is new if n is newer than L, because it can trail the early copy
of a later NACK. An early copy is new if n differs from L, because a damaged
early copy can pass its check with any number, and a rule of newer numbers would
then ignore every NACK up to that number. Before the first NACK of a session any
n is new. The sender then sets L to n. If e < N it also ends the frame in
progress on the line with ABORT and replays from e. Repeated copies, the second
path's copy and every corrected copy of an older NACK are therefore ignored.
When NACKs with different numbers arrive together, only the newest of those that
pass is taken, and among copies with the same number the early copy goes first,
then the corrected copies in block order. Early copies arrive together when
their words are complete on the lanes in the same cycle, which is the cycle of
the lane word that holds the last bit of the check field on its own lane, plus
that lane's skew in whole cycles. The early path waits until every raw line that
can end a word of that cycle has arrived, which delays the copy by up to four
cycles. It then hands the retry unit the newest early copy of the cycle that
passes its check and differs from the last one it handed over. The corrected
copies reach the retry unit by MAC receive beat, and those of one beat are
judged together with the early copy that reaches it in the same cycle. A NACK
with e = N has nothing to replay, but its number is recorded all the same.
Otherwise the numbers spent on losses that hit no frame, which are common on an
idle link, would leave L behind until new numbers looked older than L.

A damaged early copy whose check passes and whose e happens to lie in [A, N]
costs one needless replay. If its number is ahead of the receiver's, the
corrected copies of the NACKs after it look older until the receiver's numbers
pass it, but their early copies differ from it and are taken. If 128 NACKs in a
row are lost whole, their successors look older than L on the corrected path
until they pass it again, and the no-progress timeout, which replays from A,
covers a NACK whose early copies were all lost in that time.

Replay and ABORT
----------------

On a NACK or a timeout the sender ends the frame in progress with an ABORT word
and sends from frame e (from A after a timeout) in order. New client beats are
held until the replay has sent the newest stored beat, and then the client
continues, including the rest of a frame whose head was replayed. The receiver
delivers a frame ended by ABORT with RETRY status, does not advance E, sends no
NACK and counts no credit.

A frame is outstanding from the beat that carries its start until an ACK covers
it. When neither A has changed nor a replay has started for LLR_REPLAY.TIMEOUT
cycles with frames outstanding, the sender replays from A. The resend timer and
the timeout must both exceed the round trip including ACK coalescing.

INIT and INIT_ACK
-----------------

A session is started per direction by its sender. When the link comes up, the
sender increments its epoch and sends INIT(epoch) every LLR_NACK.RESEND cycles
until it receives INIT_ACK with the same epoch. It then sets A, N and P to 0,
empties the replay buffer, forgets its last loss-event number, sets its charged
counts to 0, and gates every class until the first ACK_CREDIT of that class
arrives. While it waits for INIT_ACK it ignores NACKs, because the early copy of a
NACK from the new session can overtake the INIT_ACK, and it ignores ACK_CREDIT
and the ACK of START words, which follow an INIT_ACK that was lost.

A receiver that gets INIT with a new epoch sets E to 0, clears its NACK state and
loss-event number, rebases its credit counts (see below), and answers INIT_ACK
unless it is holding after a core reset. The INIT reaches the retry unit ahead
of the frames that the MAC receive path still holds, so the receiver does this
only once every frame start that was on the line ahead of the INIT has been
judged in the old session. Until then it offers no ACK_CREDIT or NACK, and the
INIT_ACK waits. An INIT with the epoch it already
answered is answered again without any other change. While the credit unit holds
INIT_ACK (``bd_cbf_hold_init_ack``) the answer waits, and it is sent as soon as
the hold ends, without waiting for the next INIT copy. An INIT that arrives while
remote fault is still held, up to eight beats after the partner's last FAULT
word, is not taken, and the session starts with the next copy.

While the sender waits for INIT_ACK, and after a drop, ``tx_ready`` is low. The
rest of a client frame that was open at the drop, or at a core reset, is taken
and discarded once ``tx_ready`` returns, so a frame is never sent in part.
Frames that the receiver sees while its own session is down are dropped. A frame whose start reaches the receiver after the link has fallen is dropped in the same way, also in the cycle before the session flag follows. A
receiver forgets the epoch it answered when the link drops, so the first INIT
after a drop always starts a new session, even when a reset sender repeats an
old epoch.

A link drop is any of: local fault, remote fault, or an INIT with a new epoch
that arrives while the session is up in both directions, that is, after this
end's sender has received its INIT_ACK and its receiver has taken an INIT. An
INIT with a new epoch that arrives while the sender still waits for its
INIT_ACK, or before the receiver has taken any INIT since the link came up,
only starts a new receive session. Otherwise the INIT sent after one end's drop
would drop the other end in turn, and the two ends would restart each other
during bring-up. On a drop both directions stop. Frames not yet
acknowledged are discarded and never sent after the new INIT, so retry delivers
at most once across a drop. A frame that the sender has open toward the MAC is
ended with ABORT. The new INIT is offered only once the MAC has sent every beat
it holds of the session before, the ABORT included. A frame open on the RX client bus is delivered to its end and
ends with status 5 (error), whatever ended it on the line, and counts as
delivered for credit. The same holds with retry off (see Retry off).

Credit flow control
-------------------

A frame of L line bytes (destination address through FCS) costs ceil(L/256)
units, so a maximum frame of 9,216 bytes costs 36 units. For each class the
sender keeps the cumulative charged count C and the last released count R it
has received, both mod 2^16. The credit it holds is B - (C - R), where B is
CBF_TX_BUF for the class (below 2^15).

A frame of class c may start only while c holds at least 36 units. The sender
charges 36 units at the start and refunds 36 - ceil(L/256) at the end, so the
balance never goes negative. A frame ended by ERROR is refunded without the last
L mod 8 bytes that its ERROR word drops. ``tx_credit_ok[c]`` is registered and
is computed after every start that can still happen before it updates, so a
client that obeys it is never refused. A frame started against a low gate is
dropped whole and counted. Only first transmissions are charged, because the
credit unit sits at the client bus and never sees a replay.

For each class the receiver keeps the cumulative delivered count D and the
released count Rel, mod 2^16. D grows by ceil(L/256) for every frame delivered
with a status other than RETRY, with L the length as delivered. Rel grows by the
units of each release, and it is the count sent in ACK_CREDIT. Your client must
release, for every frame delivered with a status other than RETRY, the units
computed from its delivered length. Overflow is flagged when D - Rel exceeds
CBF_RX_BUF.

A class runs at full rate only while its buffer covers the round trip of a unit
on top of what the gate needs. The credit round trip T runs from a start on
your client bus through the TX path, the line and the partner's RX path to its
client, then through the release, and from the cycle in which the count leaves
the partner's lanes back over the line to the credit unit. It does not contain
the count wait W, from the release on the release port to the cycle in which
the count leaves the lanes, which the line format specification bounds (Credit
counts under Message budget) whatever the other classes do. For a class that
sends R units a cycle, set CBF_TX_BUF to at least 288 + R x (T + W), with
W = 9 G + 48 while no other class is low and W = 17 G + 72 otherwise. A class at
full rate is not low while its count waits, so the bound for a low class does
not size a buffer. Of the 288
units, 216 keep ``tx_credit_ok`` high, because the flag is computed a beat ahead
of the starts it covers, and 72 cover the maximum charges of the latest starts
before their refunds land. Minimum frames spread over eight classes at 400 Gb/s
give R = 0.175, and with the testbench's short link T + W is about 240 cycles,
so each class needs about 330 units. The line format specification gives W for
other frame sizes.
At 1.4 minimum frames a cycle your client must combine the frames of a class into
one release, because the port takes one release a cycle.

The receiver sends counts in IDLE words and forces a slot beat only for a class
whose credit at the partner may run out first. For each class it keeps S, the
count it last handed to the retry unit, and it takes CBF_RX_BUF - (D - S) as the
most credit the partner can hold. The class is low while that is under 288
units, the credit that the partner's gate needs for full rate, and urgent once
it is low, its changed count has waited CBF_DEADLINE cycles and CBF_RX_BUF of
its class is at least 288 units. Every urgent count asks for a slot. A class
with more credit left waits for an IDLE word however long that takes, and so
does a class with a smaller buffer, because it never runs at full rate and a
forced slot gains it nothing. The age of a count runs from its oldest change
not yet handed to the retry unit.

The credit unit offers one class at a time, in one of two ways. It keeps a
turn over all eight classes and a second turn over the low ones. A hand-over in
turn takes the first offered class at or after the turn and moves only the turn
past it, even when that class is low. A hand-over ahead of turn takes the first
offered low class at or after the low turn, other than the class sent last, and
moves only the low turn past it. A hand-over is made ahead of turn only when
the hand-over before it was in turn, and it is made in turn when no such low
class is offered. A low class that is also the next in turn, the class that a
hand-over in turn would take, counts as in turn. A hand-over in turn can take
the class sent last, so a class that is the only one offered is handed over at
every hand-over. Every offered class is
therefore handed over within 8 hand-overs in turn, which is within 16 in all,
however many classes stay low, and a low class within 2k hand-overs while k
classes are low. With no class low every hand-over is in turn, and every class
is handed over within 8.

Each forced slot beat adds its four SLOT words to the MAC's slot debt, which
later IDLE words pay as they pay for marker beats, so a forced slot does not
lower the long-run MAC rate. A NACK adds 32 words in this way. While 16 or more
slot words are owed, the PCS takes an urgent ACK_CREDIT as one that asked for no
slot, so a class whose client is slow cannot pin the debt, and it holds a
resent NACK back (see NACK and loss events).

On accepting an INIT the receiver rebases each class: Rel becomes Rel - D and D
becomes 0. The first count after INIT_ACK is then minus the space the client
still holds, and the sender, whose C restarted at 0, sees exactly that space in
flight. Frames lost on the link in a drop were never counted by the receiver and
drop out of both sides.

The rebase marks every class for a count. While the credit unit holds INIT_ACK
(``bd_cbf_hold_init_ack``), which it does from every INIT until the rebase and
after a core reset until every class has been seen drained, it offers no marked
class. An ACK_CREDIT that an ACK or the refresh makes the retry unit hand over
during the hold carries the class next in turn, and the partner, which still
waits for INIT_ACK, ignores it. Such a class keeps its mark, and the mark is
cleared only by a count handed over after the hold ends. Every class is
therefore offered again after the hold, behind INIT_ACK in the PCS queue, and
opens at the partner with its first count, without waiting for a refresh
round.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Reset
     - Effect on retry and credit
   * - RX domain alone
     - The lanes lose lock, so the link drops. The RX client bus ends a frame in
       progress with error status. Core state survives, and the next INIT rebases
       the counts.
   * - Core domain, sending end
     - Replay buffer and counts are lost. The partner loses lock or receives
       remote fault, so both ends see a drop, and the session restarts with INIT.
   * - Core domain, receiving end
     - Counts are lost. The RX client bus first sends an end mark with error
       status, so your client discards any frame it holds open. Only after that
       are ``cr_drained`` inputs sampled. Releases of class c are ignored until
       ``cr_drained[c]`` has been seen high, and INIT_ACK is withheld until every
       class has been seen drained. Counts then start at 0 and the full buffer is
       reported. Your client must raise ``cr_drained[c]`` only after presenting
       its last release of a class c frame received before the reset.

Credit flow control assumes retry is on. With retry off a frame lost on the link
leaks its credit until software reinitializes the class.

Retry TX pipeline
-----------------

The retry unit's TX side takes one client beat a cycle and writes it, with the
sequence number of its first start as side band, into the one-port replay buffer
at the write pointer. In the same cycle the beat enters a three-beat output
queue whose head is presented to the MAC, so a client beat reaches the MAC one
cycle after it is taken. Beats that carry no frame segment are neither written,
queued nor replayed. The sequence table, banked on the low sequence bit, records
the beat and segment of each start, so two starts in one beat are both recorded.
The rules below are the ones the pipeline model checked.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Cycle
     - Action on a NACK or timeout that passes its checks in cycle t
   * - t
     - The client beat taken in cycle t is written to the buffer but not queued,
       the output queue is emptied except for a beat the MAC takes in cycle t,
       and the sequence table read of the replay start is issued. ``tx_ready``
       is low from t + 1.
   * - t + 1
     - If a frame is open toward the MAC it is ended with ABORT
       (``bd_llr_abort``). No beat is presented in this cycle. The MAC ends the
       open frame with an ABORT word of its own, after the beats it still
       buffers, so the first replay beat starts a new frame. The read pointer
       and start segment are loaded from
       the table and the first replay beat is read. A NACK in this cycle
       restarts the sequence.
   * - t + 2
     - The first replay beat enters the output queue, with the segments ahead
       of the start segment cleared. It is presented to the MAC in t + 3.

The replay reads one beat a cycle while the output queue has room. After the read
of the newest stored beat ``tx_ready`` returns high, so the next client beat is
taken in the following cycle and is queued directly behind the last replayed
beat. The buffer port is never read and written in one cycle.

An ACK updates A at once and reads the sequence table for the start beat of frame
A, which becomes the buffer tail one cycle later. When a NACK or timeout reads the
same table bank in the same cycle, the ACK's read waits one cycle. The table read
of a replay start always completes, even if an ACK covers that frame meanwhile,
and the table entry under read is not reused until it does. ``tx_ready`` is
computed for the next cycle: it is high only if two more starts fit the window,
one more beat fits the buffer and the output queue, and no replay is running.
The window limit must therefore be at least three frames, or a frame open at the
edge of the window blocks its own end.

The replay count of a frame is 0 when the client hands it over, and it grows by
one each time the frame's start is passed to the MAC. A frame whose first beat
was still in the output queue when a replay started therefore leaves with count
0 from the replay. ``bd_llr_seq`` and ``bd_llr_replay`` are valid with the start
bit of their segment and zero elsewhere.

Retry receive path
------------------

The receive side adds exactly one cycle to the client RX bus and its time stamps,
whatever the mode. It checks each start against E (the table in `Sequence
numbers and window`_), and a dropped frame is removed whole: its segments, its
end and its time stamp. Delivered segments keep their data, and other segments
are zero. When the first of two stamps in a beat is dropped, the second moves to
stamp position 0. ``rx_ts_replay`` is the replay count of the START word of the
stamped frame.

The status that the MAC gives a delivered frame's end is mapped as follows while
retry is on (see `Retry off`_ for the other mode).

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - MAC status
     - Delivered
     - Effect
   * - 0 (OK), 5 (error)
     - unchanged
     - E advances.
   * - 1 (FCS), 2 (length), 3 (poisoned)
     - 4 (RETRY)
     - Loss event if no NACK is outstanding.
   * - 4 (ended by ABORT)
     - 4 (RETRY)
     - None.

In the first cycle after a core reset the RX client bus carries an end mark:
``rx_eop[0]`` with status 5, no ``rx_sop`` and zero data. It ends a frame that
your client may still hold open from before the reset, and a client with no open
frame ignores it. Segments that belong to no frame started since the reset (the
tail of a frame in flight across the reset) are not delivered, with retry on or
off. The retry unit forms the mark from its ``rst_first`` input, which a register
of the port's core reset synchronizer holds high for exactly that cycle, so no
path runs from the reset net to the client bus.

Event counts
------------

The retry unit reports these events to the statistics block, each as a count for
the cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Counted when
   * - NACK sent
     - A NACK is handed to the PCS (its 32 copies count once).
   * - NACK taken
     - The sender takes a NACK and replays (new loss-event number, A <= e < N).
   * - Replay
     - A replay starts, after a NACK or a timeout.
   * - Timeout
     - A replay starts because neither A has changed nor a replay has started
       for LLR_REPLAY.TIMEOUT cycles, and no NACK is taken in the same cycle.
       The retry timeout alarm is raised with it.
   * - Duplicate
     - A start is dropped as a duplicate (up to eight a cycle).
   * - Future
     - At least one start in the beat is dropped as a future frame.
   * - INIT
     - An INIT is handed to the PCS, including each resend.

Retry off
---------

With ``CTRL.RETRY_EN`` clear, which is the reset value, the TX side still numbers
every frame but keeps nothing for replay. ``tx_ready`` then follows the MAC: it is
low while the output queue is full, and while the link is down or remote fault is
received, except to let the client finish a frame it has started. The RX side delivers every frame with the MAC's status,
except that a frame ended by ABORT is delivered with status 5 (error), because
nothing will send it again. Status 4 (RETRY) is never given with retry off. No
NACK, ACK or INIT is sent. START words leave with the ACK valid bit and the ACK
field zero. A received START word whose valid bit is set is still accepted and
its frame delivered, but the sender ignores its ACK, because it takes ACKs only
while retry is on and its session is up. A frame open on the RX client bus when the link goes
down still ends with status 5 (error), whatever ended it on the line, exactly
as with retry on, so it is never delivered as OK. The session signals toward the credit unit follow the
link: the session is up while the link is up, and it starts when the link comes
up. Such a session start keeps the beat that waits in the credit unit for the
retry unit, and the MAC sends it whole. Only a retry session start discards the
starts of that beat. ACK_CREDIT messages still carry the credit counts, when the credit unit asks
and on the refresh timer.

Changing the mode
~~~~~~~~~~~~~~~~~

You should change ``CTRL.RETRY_EN`` only while the link is down. A frame of one
mode is never continued by beats of the other. At every change the retry unit
discards the beats it holds for the MAC and the rest of the client frame that is
open at the change, and it ends a frame that is open toward the MAC with ABORT,
as at a drop. If the link is down at the change, the MAC also discards every
frame and word that it holds, the ABORT included. It sends IDLE words in their
place once the link returns, so no part of a frame taken before the change
reaches the line, and every frame on the line after them is a whole frame that
the retry unit took after the change. A discarded frame that asked for a TX
time stamp still returns its tag, with the time at which the IDLE block that
took the place of its START word left the lanes, so that the stamps of later
frames keep their tags. The frames that the MAC discards are not counted in TX
DROP_LINK_DOWN.

A change while the link is up drops the session and can lose frames. The frames
that the MAC holds then leave as they are, and a frame that has already started
on the line ends with ABORT, which the partner delivers with status 5 if its
retry is off.

Protocol models
---------------

Two Murphi models are checked with rumur by ``make model``. Each model runs on
rumur's threads, must finish within five minutes, and fails on any assertion,
invariant, deadlock or liveness error.

``model/retry_messages.m`` models one direction of the link as messages: the
sender, a lossy channel of sender words (START, TERM, ABORT, INIT), the corrected
return channel (ACK_CREDIT, NACK, INIT_ACK), the early NACK path, the receiver
and the receiving client buffer. A word that a state does not expect stops the
run with an assertion. It checks that:

* every frame is delivered to the client exactly once and in order while the link
  stays up, and no frame is delivered after a drop that was not sent after it,
* no replay buffer entry is freed before the frame was delivered,
* no ACK or NACK from the corrected path lies outside the sender's window,
* the sender takes a genuine NACK exactly when its loss-event number is newer
  than the last one it took, and the numbers in flight lie within half the
  number space (the model keeps the numbers unwrapped and shows the sender only
  their value mod 8),
* the client buffer never holds more than its size,
* while the session is up, the credit in flight seen by the sender (C - R) equals
  the undelivered frames of the window plus the space the client holds plus the
  released units not yet reported, so held plus in flight equals the buffer,
* from every reachable state the link can reach a state with every frame
  delivered and acknowledged and every credit back (rumur liveness).

Channel faults are: loss of any word (on the sender channel this is an
uncorrectable codeword, which poisons an open frame and raises a NACK at once),
damage of a frame end (a miscorrected codeword that fails the FCS), loss of a
corrected or early message, and an early NACK copy whose fields were damaged but
whose check passed, with any sequence number and a loss-event number from 2
behind to 3 ahead of the sender's. The link can also drop, and either end's core can reset.

``model/retry_pipeline.m`` models the retry unit's TX side cycle by cycle with
the replay buffer, the banked sequence table, the write and read pointers, the
table read latency, ABORT insertion, the registered ``tx_ready`` and the tail
update from ACKs, with NACKs, timeouts, ACKs and client beats arriving in any
combination in one cycle. The client beat has two segments and frames span beats.
An observer numbers every client segment and records each frame's start
independently of the design. It checks that no unacknowledged beat is freed or
overwritten, that every START leaves with the next sequence number in order or
the NACKed one after a rewind, that the replay starts exactly at the NACKed frame's
first segment, and that after the replay the client's segments continue with no
loss, repeat or reordering. A NACK cycle brings the early copy of a new loss
event together with the corrected copy of the one before it, which the sender has
not taken, and every other cycle brings a late copy of an event older than the
last one taken. The model checks that the pipeline takes the newest copy and
replays from its e, and that the late copy changes nothing. A progress check fails if ``tx_ready`` stays low for
two cycles while no replay runs and every frame the receiver could accept has
been acknowledged.

Sizes and results
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Model
     - Size
     - Result
   * - retry_messages
     - 2-bit sequence numbers, window 2 (half the space, the largest the
       comparison allows), one class of 2 units, counts mod 4, loss-event
       numbers mod 8, one sender word and two return words in flight, one
       early copy, at most two faults (losses, damage, drops, resets) a run
     - No error. 1,009,841 states, 3,634,296 rules fired, 88 s.
   * - retry_pipeline
     - Sequence numbers mod 6 with wrap, window 3, replay buffer of 3 beats,
       2 segments a beat, frames of 1 or 2 segments
     - No error. 484,287 states, 7,875,075 rules fired, 214 s.

The times are rumur's own, from one ``make model`` run on a machine whose eight
cores carried a load of about 20, and they are shorter on a quiet machine. The
state counts do not depend on the machine.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The message model was cut down to finish within five minutes. It leaves out:

* more than two faults in one run (every single and double fault is covered,
  and each drop or reset is one fault),
* a second credit class (classes share no state, so one class covers the rules,
  but round robin over classes is not checked),
* more than one sender word in flight (the receiver takes each word before the
  next is sent),
* timer values: the ACK, deadline and refresh timers are modelled as "may send
  at any time" and the NACK resend and no-progress timers fire only when nothing
  is in flight, because both are longer than the round trip,
* frames longer than one credit unit, so charging 36 units and refunding at the
  end is not exercised (the credit unit's testbench must cover it),
* the 32 repeated NACK copies, which reduce to one copy on each path because the
  loss-event number removes the others,
* the other direction of traffic, which shares only the word stream,
* an INIT with a new epoch while the session is up, because the model's drop is
  seen by both ends at once.

With loss-event numbers mod 8 and at most two faults, the model cannot lose 128
NACKs in a row, so the two cases that the newer-than rule leaves to the timeout
are not reached.

Counts and loss-event numbers are stored relative to the sender's last seen
value. This is a symmetry reduction and loses nothing, because the protocol
compares them only by difference. Sequence numbers stay absolute, so wrap is
checked.

The pipeline model was cut down in the same way. It leaves out:

* beats of eight segments, frames longer than two segments, and beats that mix
  idle and frame segments (a beat is all idle or all frame),
* ACKs of part of what the receiver has taken (an ACK covers all of it or
  nothing), which only delays the tail,
* NACK copies other than the two of a NACK cycle and the one late copy, and a
  sender that has not taken any number yet (the message model covers both),
* the receive side, credit gating and time stamps.

Decisions
~~~~~~~~~

Writing the models required these decisions, which the rules above state:

* The duplicate range is d >= 2,048. The models show that go-back-N works up to
  a window of exactly half the sequence space, so the 2,047-frame limit has one
  frame of margin.
* The sender takes a loss-event number from the corrected path only if it is
  newer than the last one it took, within half the number space. Under the
  earlier rule, any number that differs, the corrected copy of an older NACK
  restarted a replay after the early copy of a newer one had been taken (M9).
  Early copies keep the rule of any number that differs, because they arrive in
  the order the NACKs were sent and only they can carry a damaged number that
  passed its check. With the newer rule on both paths, such a copy held off the
  NACKs after it for 634 cycles in ``make test-top-dr02_nack_errors``, which
  measures 34 cycles with this rule.
* A NACK whose e is N records its number without a replay, and the sender's last
  number is unknown at the start of a session, so numbers that the sender never
  acted on cannot leave it behind the receiver.
* The receiver's uncorrectable pulse, not the poisoned frame end, is the loss
  event that always sends a new NACK. A poisoned end of a frame sends one only
  when none is outstanding, so a burst of poisoned frames costs one NACK.
* A NACK whose sequence number equals N is ignored. It is sent when a codeword
  without a frame start is lost.
* While waiting for INIT_ACK the sender ignores NACK and ACK_CREDIT rather than
  treating them as errors, because the early path and a lost INIT_ACK produce
  both.
* Credit is rebased at INIT by subtracting D from Rel, so INIT_ACK carries no
  counts and the eight classes need no wider message.
* A class stays gated after INIT until its first ACK_CREDIT, because only that
  message tells the sender how much space the client still holds.
* A frame that the link drop cuts short is counted by the receiver, and the
  client must release it, so both sides agree without a special case.
* In the pipeline, NACK reads of the sequence table win over ACK reads, the
  dropped output beat is always replayed, and idle beats are not stored.

Counterexamples
~~~~~~~~~~~~~~~

Each case below was found by a model, either while it was written or by removing
one rule to confirm that the rule is needed. Each becomes a directed test of the
retry unit's testbench.

.. list-table::
   :header-rows: 1
   :widths: 8 30 30 32

   * - Case
     - Counterexample
     - Rule
     - Directed test (stimulus and expected outcome)
   * - M1
     - With the window at half the sequence space, a replayed frame arrives
       exactly 2,048 numbers behind E and fits neither half.
     - d = 2,048 is a duplicate.
     - Fill the window to 2,047 frames at sequence wrap, force a timeout replay
       after all are accepted. Every replayed frame is dropped as a duplicate,
       and ACK(E) is sent again.
   * - M2
     - The receiver's core is reset while its client has a frame open. The
       client never drains, INIT_ACK is withheld and the link never settles
       (13 steps).
     - End mark with error status after a core reset, before drained is sampled.
     - Reset the receiving core in the middle of a 9,216-byte frame. The RX
       client bus gives an end mark with error status first, ``cr_drained``
       rises, INIT_ACK follows, and traffic resumes.
   * - M3
     - The receiver's core is reset while its client holds frames, and the full
       buffer is reported at once. The sender fills it and the client buffer
       overflows (21 steps).
     - Releases ignored and INIT_ACK withheld until every class is drained.
     - Reset the receiving core with the client holding a full class. No
       INIT_ACK until ``cr_drained`` for every class, releases before that
       have no effect, and the class never overflows.
   * - M4
     - An ABORT taken as an in-sequence end (as an ERROR word is) advances E and
       counts the frame, so its replayed copy is dropped as a duplicate and the
       credit count disagrees (15 steps).
     - ABORT gives RETRY, no advance, no NACK, no credit.
     - Uncorrectable codeword inside a 9,216-byte frame, with the early and
       corrected copies of the NACK and a resend arriving during the replay.
       Every frame is delivered once in order, the aborted copies with RETRY.
   * - M5
     - The first credit update after INIT is lost and nothing else changes. The
       class stays gated for ever (5 steps).
     - A refresh round of ACK and every class's count every LLR_REFRESH
       cycles, busy or not.
     - Bring the link up and poison the codeword with the first ACK_CREDIT. The
       class opens within one refresh period.
   * - M6
     - A NACK or timeout and an ACK that covers its frame meet in one cycle. The
       replay was cancelled, but the output beat had already been dropped, so a
       client beat was lost.
     - The table read always completes and the replay runs.
     - Present a NACK and an ACK that covers the NACKed frame in the same cycle
       as a client beat. The beat leaves after the replay and no segment is lost.
   * - M7
     - Beats without frame segments filled the replay buffer, and no ACK could
       ever free them, so ``tx_ready`` stayed low (pipeline deadlock).
     - Beats without frame segments are not stored.
     - Send idle beats for longer than the buffer with no frames outstanding.
       ``tx_ready`` stays high.
   * - M8
     - With a window of two frames, the client's frame is open and is the only
       one outstanding. ``tx_ready`` waits for room for two starts, the frame
       cannot end, and it is never acknowledged (4 cycles).
     - The window limit is at least three frames (2,047 in the product).
     - Fill the window to 2,046 frames, start one more and hold its end while
       ACKs are withheld. Once the ACKs arrive ``tx_ready`` returns and the frame
       completes.
   * - M9
     - The early copy of NACK 2 is taken, and the corrected copy of NACK 1
       arrives after it. Under the rule "any number that differs" it restarts
       the replay (12 steps).
     - A corrected copy is taken only with a number newer than the last one
       taken.
     - Send NACKs on both paths with the numbers in and out of order, two in
       one cycle, one with e = N, steps of 127 and 128 across the wrap, and
       early copies far ahead and behind. Corrected copies replay only for newer
       numbers, early copies for any other number, each from its own e.

Review cases R3, R5 and R6 are adopted in the rules above. The message model
checks them for safety and progress, but without them it still finds no error,
because the no-progress timeout recovers a NACK that the sender ignored. Their
effect is on the replay latency, which the retry unit's testbench must measure:

* R3: lose the replayed copy of a lost frame again. A second NACK with a new
  loss-event number must start the next replay within the 48-cycle replay
  budget, with no wait for the timeout.
* R5: replay a time-stamped frame twice. The TX and RX stamps of the accepted
  copy carry the same replay count.
* R6: put one symbol error in each of the first 31 NACK copies. The replay starts
  from the 32nd copy, and no second replay follows.

Running the models
------------------

``make model`` generates each model with rumur, compiles it with
``cc -O2 -mcx16`` and runs it with a five-minute limit. Output goes to
``$(BUILD)/model`` (``build/model`` by default), with one log per model. The
target fails on any error and on a run past the limit. It needs the rumur
package and is not part of CI.
