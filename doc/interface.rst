Interface description
=====================

``bd_port`` is one 400 Gb/s Ethernet port. On the line side it drives and
receives eight lanes of 125 bits a cycle. On the client side it has a 1,024-bit
segmented transmit bus, a 1,024-bit segmented receive bus without back-pressure,
time stamp ports, credit ports and an APB4 register interface with one interrupt
line. Every client port and the APB4 port are synchronous to ``clk_core``. Only
``lane_rx`` is synchronous to ``clk_rx``. The line format itself is given in the
line format specification.

Conventions
-----------

A cycle is one period of ``clk_core`` unless a port is said to be on ``clk_rx``.
Every input is sampled on the rising edge and every output changes after the
rising edge. Bit 0 of a bus is the least significant bit. Frame byte k of a
segment or word is bits [8k+7:8k], and byte 0 is the earliest in the frame.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 68

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_core``
     - in
     - 1
     - Core clock, 425 MHz. Drives the TX path, the MAC, the registers and every
       client port.
   * - ``rst_core_n``
     - in
     - 1
     - Core reset, active low, asynchronous.
   * - ``clk_rx``
     - in
     - 1
     - Recovered clock of the eight RX lanes, 425 MHz within 100 ppm of
       ``clk_core``.
   * - ``rst_rx_n``
     - in
     - 1
     - RX reset, active low, asynchronous.

Each reset is synchronized inside the port to its own clock. The internal reset is
asserted at once and released on the second rising edge of its clock after the
input goes high. In this document "in reset" means the internal reset. The
register values never depend on the state of flip-flops before the first reset,
so you must assert both resets once after power-up.

No port accepts a transfer while the logic behind it is in reset. While the core
domain is in reset, ``tx_ready`` is low, ``rx_valid``, ``rx_ts_valid`` and
``txts_valid`` are low, the credit release port is ignored and every APB4
transfer is answered with an error (see `APB4 port`_).

**Core reset alone.** Every register returns to its reset value, and the time
counter and every statistics counter other than ``RX_CNT`` return to zero.
``RX_CNT`` reads zero until the next snapshot brings the running RX counts. The
TX stream stops, and when it starts again it carries remote fault words until
the clock crossing runs, so the link partner loses lock or receives remote
fault, and its link goes down either way. The RX domain keeps running,
but the clock crossing stops both of its sides at once and drops the beats and
messages in flight. The crossing then restarts from empty. Beats offered to it
in the first three RX cycles after the core domain leaves reset are dropped, and
every beat from the seventh RX cycle on is taken, so frames are received again
from the first frame that starts after the restart. The TX restarts and the
partner relocks.

The RX domain keeps the configuration it had before a core reset (``LANE_CFG``,
``CTRL.BYPASS``, ``CTRL.PRBS_RX_EN`` and the degraded alarm thresholds and
window). It takes the register values again as they stand after edge 10, numbered
as for ``lane_tx`` below, and follows every later write. You must write these
registers by edge 10 if the RX path is to keep its marker period and mode
through the reset, because the registers themselves return to their reset values.

Every bit of ``lane_tx`` is zero while the core domain is in reset. The lanes are
cleared as soon as ``rst_core_n`` is asserted, without waiting for an edge of
``clk_core``. Number the rising edges of ``clk_core`` from 1, starting with the
first edge after ``rst_core_n`` goes high. ``lane_tx`` is still all zero after
edges 1 to 15. After edge 16 it carries the first line of the first codeword,
which is a marker codeword whose marker group starts at bit 0 of the lane words
of lanes 0 to 3 and at bit 5 of those of lanes 4 to 7 (see the lanes and
alignment markers sections of the line format specification), and
codewords follow without a gap from then on. No lane word from before the reset
is sent again. These counts hold while ``CTRL.PRBS_TX_EN`` is 0, its reset value.
If you set it, the lanes carry PRBS31 instead, whether or not the first codeword
has left.

**RX reset alone.** Lane lock and alignment are lost, so the link goes down. The
clock crossing stops both of its sides at once and drops the beats and messages in
flight. Every frame cut by the reset ends on the RX client bus with status 5
(error), never poisoned and never OK. A frame that the crossing had begun to pass
is ended by it with ERROR words. A frame open on the RX client bus is ended with
status 5 whatever its own end, and it counts in RX DROP_LINK_DOWN. Number the
rising edges of ``clk_core`` from 1, starting with the first edge after
``rst_rx_n`` is asserted. The rule holds for every last segment driven at edge 2 or
later. A last segment driven at edge 1 or earlier carries the frame's own
status, because that frame crossed whole before the port could see the reset.
Local fault is raised (``LINK_STATUS.LOCAL_FAULT``) at once and, with
``CTRL.FAULT_EN`` set, the TX sends remote fault words to the partner until the
lanes are aligned again. The registers keep their values. The RX counters
(``RX_CNT``) are kept in the RX domain and restart from zero. The crossing
restarts from empty after the RX reset ends, with the same rule as after a core
reset: beats of the first three RX cycles are dropped and every beat from the
seventh RX cycle on is taken.

Lane buses
----------

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 68

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``lane_tx``
     - out
     - 1000
     - Eight TX lanes on ``clk_core``. Lane l is bits [125l+124:125l] and bit 0
       of a lane word is the earliest bit in time.
   * - ``lane_rx``
     - in
     - 1000
     - Eight RX lanes on ``clk_rx``, same layout. The lanes may arrive in any
       order, with any bit offset and with up to 32 cycles of skew between the
       earliest and the latest lane.

Client TX bus
-------------

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 68

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``tx_valid``
     - in
     - 1
     - The beat on the bus is valid.
   * - ``tx_ready``
     - out
     - 1
     - A beat is taken in every cycle with ``tx_valid`` and ``tx_ready`` high.
   * - ``tx_data``
     - in
     - 1024
     - Eight segments of 16 bytes. Segment s is bytes 16s to 16s+15, and byte k
       of the beat is bits [8k+7:8k].
   * - ``tx_sop``
     - in
     - 8
     - Bit s marks the first segment of a frame.
   * - ``tx_eop``
     - in
     - 8
     - Bit s marks the last segment of a frame.
   * - ``tx_err``
     - in
     - 8
     - Bit s, given with ``tx_eop[s]``, marks a frame that must be ended as bad.
   * - ``tx_empty``
     - in
     - 32
     - Bits [4s+3:4s], given with ``tx_eop[s]``, count the unused bytes at the top
       of the last segment (0 to 15).
   * - ``tx_class``
     - in
     - 24
     - Bits [3s+2:3s], given with ``tx_sop[s]``, are the traffic class (0 to 7).
   * - ``tx_ts_req``
     - in
     - 8
     - Bit s, given with ``tx_sop[s]``, requests a TX time stamp for the frame.
   * - ``tx_ts_tag``
     - in
     - 128
     - Bits [16s+15:16s], given with ``tx_sop[s]``, are the tag returned with the
       time stamp.
   * - ``tx_credit_ok``
     - out
     - 8
     - Bit c allows a frame of class c to start in the beat of the next cycle
       (see `Credit ports`_). It is all ones while ``CTRL.CREDIT_EN`` is clear.

You send a frame of 1 to 9,212 bytes without its FCS. The port pads a frame under
60 bytes to 60 bytes with zero bytes and appends the FCS, so a frame is 64 to
9,216 bytes on the line. These rules apply to every beat that you present:

- A frame starts at a segment boundary, in the segment marked by ``tx_sop``.
- Every segment from the first to the last segment of a frame is full, except the
  last one, whose unused bytes are counted by ``tx_empty``. A frame of up to 16
  bytes has ``tx_sop`` and ``tx_eop`` in the same segment.
- Two frames never share a segment. Segments between the end of one frame and the
  start of the next carry no frame data and are ignored.
- A beat holds at most two ``tx_sop`` bits and at most two ``tx_eop`` bits, so two
  frames can end and a third start in one beat.
- While ``tx_valid`` is high and ``tx_ready`` is low you must hold ``tx_data`` and
  every flag unchanged. You can drop ``tx_valid`` between beats of a frame.

``tx_ready`` is low while the core domain is in reset, while the link is down
(see `Link-down drops`_), while the port input buffer is full and, with retry
on, while the sender has no session. With retry off, when the link goes down
inside a client frame, ``tx_ready`` stays high until the last beat of that frame
is taken, so that you can finish it. That frame, and every frame that the port
took before the fault, is sent whole once the fault ends if it had not yet
started on the line, unless ``CTRL.RETRY_EN`` changed while the link was down
(see Changing the mode in the retry and credit protocol). In either retry mode,
a frame that is already on the line when the port starts to send fault or IDLE
words is cut there and ended with an ERROR word. The rest of it is dropped, and
the frame is counted in TX DROP_LINK_DOWN. A frame that starts
while the link is down is dropped whole and counted in TX DROP_LINK_DOWN. Whether a
frame started while the link was down is judged by ``tx_ready`` in the cycle in
which you hand over its first segment, so a frame taken with ``tx_ready`` high and
no frame open is not dropped whole for the link (it can still be cut on the line
as above). A frame marked with
``tx_err`` is ended on the line with an ERROR word, and the partner receives it
with status 5. A frame longer than 9,212 bytes is ended with an ERROR word and
counted as a length error.

Client RX bus
-------------

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 68

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rx_valid``
     - out
     - 1
     - The beat is valid. There is no ready: you must take every valid beat.
   * - ``rx_data``
     - out
     - 1024
     - Eight segments of 16 bytes, laid out as ``tx_data``.
   * - ``rx_sop``
     - out
     - 8
     - Bit s marks the first segment of a frame.
   * - ``rx_eop``
     - out
     - 8
     - Bit s marks the last segment of a frame.
   * - ``rx_empty``
     - out
     - 32
     - Bits [4s+3:4s], with ``rx_eop[s]``, count the unused bytes at the top of
       the last segment.
   * - ``rx_class``
     - out
     - 24
     - Bits [3s+2:3s], with ``rx_sop[s]``, are the class of the frame.
   * - ``rx_status``
     - out
     - 24
     - Bits [3s+2:3s], with ``rx_eop[s]``, are the status of the frame.

Received frames are 64 to 9,216 bytes including the FCS, which is delivered as
the last four bytes. They follow the same segment rules as the TX bus, with at
most two ``rx_sop`` and two ``rx_eop`` bits a beat. Frames are delivered as they
arrive, so ``rx_valid`` can be low between beats of one frame, and a frame's
status is known only with its last segment.

The MAC receiver holds delivered segments in an output buffer. When it is full,
a frame that starts is dropped whole. A frame whose first segments were already
taken is ended with its next segment, with status 2, and the rest of it is
discarded. RX_OVERFLOW counts every cycle in which a segment is refused.

.. list-table:: RX status codes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - Good frame.
   * - 1
     - FCS error
     - The frame check sequence is wrong.
   * - 2
     - Length error
     - Shorter than 64 bytes, longer than 9,216 bytes (cut at that length), or
       truncated by a START word or a full output buffer.
   * - 3
     - Poisoned
     - Part of the frame came from an uncorrectable codeword or a word the
       receiver could not accept.
   * - 4
     - RETRY
     - The frame will be delivered again by link-level retry. This code is
       given only while ``CTRL.RETRY_EN`` is set.
   * - 5
     - Error
     - The frame was ended by an ERROR word, or by an ABORT word while
       ``CTRL.RETRY_EN`` is clear, or the link went down during it. The sender
       ends a frame with an ERROR word when it was marked with ``tx_err``, was
       too long, or was cut on the line by fault or IDLE words.

Time stamps
-----------

The time counter (see `Time counter`_) gives both time stamps. A time is 80 bits:
bits [79:16] are nanoseconds and bits [15:0] are a binary fraction of a
nanosecond.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 68

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``txts_valid``
     - out
     - 1
     - A TX time stamp is valid.
   * - ``txts_tag``
     - out
     - 16
     - The tag given with ``tx_ts_req``.
   * - ``txts_time``
     - out
     - 80
     - The time stamp.
   * - ``txts_replay``
     - out
     - 2
     - Replay count (mod 4) of the transmission that was stamped. It is 0
       while retry is off.
   * - ``rx_ts_valid``
     - out
     - 2
     - Bit i marks RX time stamp i as valid. Two stamps can be given a cycle.
   * - ``rx_ts_seg``
     - out
     - 6
     - Bits [3i+2:3i] are the segment of the ``rx_sop`` in the same beat to which
       stamp i belongs.
   * - ``rx_ts_time``
     - out
     - 160
     - Bits [80i+79:80i] are stamp i.
   * - ``rx_ts_replay``
     - out
     - 4
     - Bits [2i+1:2i] are the replay count (mod 4) from the START word of the
       frame that stamp i belongs to, so you can pair it with the sender's
       ``txts_replay``.

The TX stamp is the time counter value of the core cycle in which the first bit of
the symbol holding the header bit of the block that contains the frame's START word
leaves on ``lane_tx``. Stamps are given in the order in which the frames were sent, at most
one a cycle.

The RX stamp is the time counter value of the core cycle in which the lane word
holding the first bit of that symbol arrived on its lane of ``lane_rx``, taken
as many cycles later as that lane's skew in whole cycles (see Time stamps in the
specification). It is exact when both clocks have the same frequency and a fixed
phase. Otherwise it is within one core cycle. A write to ``TIME_INCR`` in sample
cycle t reaches the RX stamps on ``rx_ts_time`` from cycle t+8 at the earliest,
and a stamp given from then on is exact if the START symbol of its frame arrived
after cycle t.

Credit ports
------------

Credit flow control is enabled by ``CTRL.CREDIT_EN``. The protocol is given in
the retry and credit protocol specification (section Credit flow control). The
port counts credit in units of 256 bytes per class, and a frame of L line bytes
costs ceil(L/256) units, so a maximum frame costs 36 units.

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cr_release_valid``
     - in
     - 1
     - You release receive buffer space. One release is taken in every cycle in
       which this input is high.
   * - ``cr_release_class``
     - in
     - 3
     - Class of the released space.
   * - ``cr_release_units``
     - in
     - 8
     - Released space in 256-byte units (0 to 255).
   * - ``cr_drained``
     - in
     - 8
     - Bit c is high while your receive buffer holds no frame of class c from
       before a core reset.

Sending
~~~~~~~

Every class is closed after reset and again whenever the sender's session
starts (INIT_ACK received). A class opens when its first credit count of the
session arrives. Counts are taken while the session is up, and from the beat
that carries the INIT_ACK only those that follow it. Each count is delayed by
two cycles before this decision, because the retry unit registers the receive
path's messages and raises its session flag two cycles after the INIT_ACK beat.
Both units must keep that delay equal. The credit held by class c is
CBF_TX_BUF[c] less the units in flight, which are the units charged less the
last released count received.

A frame of class c may start only while class c is open and holds at least 36
units. A second start of the same class in one beat needs 72 units. A frame
that starts against a closed or low class is dropped whole: none of its
segments is sent, and one drop is counted for it. A frame that may start is
charged 36 units when its first segment is taken, and the unused part,
36 - ceil(L/256), is refunded when its last segment is taken. L is the frame
as sent on the line: your bytes padded to 60, plus the 4-byte FCS. A frame
marked with ``tx_err`` ends with an ERROR word, which drops its last L mod 8
bytes, so it is refunded for 8 floor(L/8) bytes, as its receiver counts it. Only
first transmissions are charged, because retry replays frames behind this point.

``tx_credit_ok`` is registered, and it is computed from registers only. You
can build the beat of cycle t+1 from ``tx_credit_ok`` in cycle t, with up to two
starts of every class whose bit is high, and no start will be dropped. For this
the port raises bit c in cycle t+1 only when class c is open and its credit
before the beat of cycle t, less the starts that the beats of cycles t and t+1
can still hold, covers two more maximum frames. The beat of cycle t counts with
the starts of the beat held on the bus in cycle t-1 (``tx_valid`` high and
``tx_ready`` low), or with two starts if no beat was held and bit c was high in
cycle t-1. The beat of cycle t+1 counts with two starts if bit c is high in
cycle t. Bit c therefore never rises for a class that holds less than 72 units,
and it stays high while idle only from 216 units up, so CBF_TX_BUF[c] must be
at least 72 for a client that obeys ``tx_credit_ok`` to send class c.

Changes reach the gate, and the credit from which ``tx_credit_ok`` is computed,
with the delays below. The flag is registered, so its output shows a change one
cycle after the cycle in the last column. The register block passes a written
CBF_TX_BUF[c] value on in the cycle after the sample cycle of the write.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Event in cycle t
     - Gate changes in cycle
     - Flag credit changes in cycle
   * - Start taken (charge)
     - t+1
     - t+1
   * - Last segment taken (refund)
     - t+3
     - t+2
   * - ACK_CREDIT passed on by the receive path (class opens)
     - t+5
     - t+4
   * - Higher CBF_TX_BUF[c] value passed on by the register block
     - t+2
     - t+1
   * - Lower CBF_TX_BUF[c] value passed on by the register block
     - u+3
     - t (closes the flag), u+2
   * - Session starts (every class closes)
     - t+1
     - t

A lower CBF_TX_BUF[c] value closes the flag at once, and it reaches the gate
only when no beat built under the old value can still be taken. In the table, u
is the first cycle from t-1 on in which bit c of ``tx_credit_ok`` is low in that
cycle and in the next and no beat is held on the bus. A class whose flag was high in cycle t therefore sees
the lower value at its gate in cycle t+4 at the earliest. While credit flow
control is off, a lower value is taken at once, like a higher one.

The data of a beat passes the credit unit in one cycle. ``tx_ready`` is the
retry unit's ready, and it is low while the core domain is in reset. It is also
low in the cycle in which the sender's session starts and, while credit flow
control is on, as long as a beat held on the bus since before that start has a
start of a class that is not yet open again.

Receiving
~~~~~~~~~

Each class keeps two counts: the units delivered and the units released. A
frame is counted with its last segment, as ceil(L/256) units with L the bytes
delivered including the FCS, unless its status is RETRY. Because every segment
but the last is full, this is the number of segments divided by 16 and rounded
up. A frame ended by a link drop is counted. For every frame counted you must
release the same number of units once you have freed its space, in one release
or several.

The released count, mod 2^16, is what the port reports to the partner. A count
that changes is sent in the next idle word that the MAC leaves for messages. A
class is low while CBF_RX_BUF[c] - (D - S) is under 288 units, where D is the
delivered count and S the released count last handed over for sending (the retry
and credit protocol description defines both). Only the count of a low class
that has waited CBF_DEADLINE.TIME cycles, and whose CBF_RX_BUF[c] is at least
288 units, asks for a slot of its own. A class with a smaller buffer never runs
at full rate, so its count waits for an idle word. While 16 or more slot words
are owed to the MAC, an urgent count waits for an idle word as well. Low classes
are sent ahead of the others. The other changed classes take turns. A refresh
round starts LLR_REFRESH.TIME cycles after the session comes up and then every
LLR_REFRESH.TIME + 1 cycles, whether the link is busy or not. In each round
every class is offered once, as if its count had changed, in idle words only
(the retry and credit protocol description, ACK coalescing and refresh, gives
the exact rule). When the receiver accepts an INIT with a new epoch, the
released count of each class becomes the released count less the delivered
count, and the delivered count becomes 0. Every class is then sent again.

When the units delivered less the units released exceed CBF_RX_BUF[c], the
credit overflow alarm is raised and counted once, and stays raised until the
class is back within its buffer.

After a core reset
~~~~~~~~~~~~~~~~~~

A core reset loses the counts of the receiving side. The RX client bus first
gives an end mark with error status (``rx_eop`` on segment 0, status 5, no data),
which is never counted. From the cycle after the mark on, ``cr_drained`` is
sampled. A release of class c is taken only if ``cr_drained[c]`` was sampled high
in an earlier cycle, and other releases are ignored. The port answers no INIT
until every bit of ``cr_drained`` has been sampled high, so the partner cannot
send until your buffer is empty. Counts then start at 0 and the partner is given
the full buffer. You must raise ``cr_drained[c]`` only after your last release
of a class c frame received before the reset.

The hold applies whatever the value of ``CTRL.CREDIT_EN``. If you do not use
credit flow control, tie ``cr_drained`` high.

While ``CTRL.CREDIT_EN`` is clear, ``tx_credit_ok`` is all ones and no frame is
gated or dropped. Starts are still charged and refunded, so the balance is right
when you set the bit. The receiving side still counts, takes releases and sends
its counts.

APB4 port
---------

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 68

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``psel``
     - in
     - 1
     - Select.
   * - ``penable``
     - in
     - 1
     - Access phase.
   * - ``pwrite``
     - in
     - 1
     - Write when high.
   * - ``paddr``
     - in
     - 12
     - Byte address. Bits [1:0] are ignored.
   * - ``pwdata``
     - in
     - 32
     - Write data.
   * - ``pstrb``
     - in
     - 4
     - Write byte strobes. Bit n enables bits [8n+7:8n].
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``prdata``
     - out
     - 32
     - Read data.
   * - ``pready``
     - out
     - 1
     - Ends the access phase.
   * - ``pslverr``
     - out
     - 1
     - Error response.
   * - ``irq``
     - out
     - 1
     - Interrupt, active high level.

Every transfer has exactly one wait state. It takes three cycles: the setup cycle
(``psel`` high, ``penable`` low), the first access cycle with ``pready`` low and
the second access cycle with ``pready`` high. You can start the next setup cycle
right after the second access cycle. ``prdata`` and ``pslverr`` are valid only in
the cycle in which ``pready`` is high.

The first access cycle is the sample cycle of the transfer. A read returns the
value that the register has in the sample cycle. A write takes effect at the end
of the sample cycle, so the configuration outputs and a following read show the
new value from the second access cycle on. Bytes whose strobe is low keep their
value. Reserved bits read as zero and ignore writes.

A transfer ends with ``pslverr`` high and has no effect in these cases:

- The address is not in the register map, for a read or a write. ``prdata`` is zero.
- A write to a read-only (RO) register.

Reading a write-only (WO) register returns zero without an error. A write with an
error response still takes three cycles.

While the core domain is in reset, ``pready`` and ``pslverr`` are driven high and
``prdata`` is zero, so every transfer ends in its first access cycle with an error
and has no effect. The same holds for a transfer whose setup cycle was in reset
and whose access phase falls in the first cycle after reset. A transfer whose
setup cycle is the first cycle after reset works normally. If reset is asserted
during a transfer, the transfer ends with an error at the next rising edge in its
access phase, and every register is at its reset value afterwards.

Interrupt
---------

``irq`` is high in every cycle in which ``IRQ_STATUS & IRQ_ENABLE`` is not zero. It
is a level, so it stays high until you clear the status bits or disable them. Each
status bit is set by its event (see the ``IRQ_STATUS`` table in `Register fields`_)
and cleared by writing one to it. A written zero leaves a bit unchanged.
``IRQ_ENABLE`` masks only ``irq`` and ``IRQ_PENDING``, so a disabled bit is still set
by its event and can be read.

Every status and alarm input is registered once in the register block. A change
of a status input that is first present in cycle t shows in ``LANE_STATUS``,
``LANE_MAP`` and ``LINK_STATUS`` from sample cycle t+1. An event whose input is
first present in cycle t sets its interrupt bit at the end of cycle t+1, so a read
whose sample cycle is t+2 or later returns it, and ``irq`` rises in cycle t+2 when
the bit is enabled. A write to ``IRQ_STATUS`` clears at the end of its sample
cycle. When a set and a clear of the same bit fall at the end of the same cycle, the
set wins and the bit stays set. For a write whose sample cycle is s, the bit reads
as follows afterwards:

.. list-table:: Write-one-to-clear meeting an event
   :header-rows: 1
   :widths: 50 50

   * - Event input first present in
     - Bit after the write
   * - Cycle s-2 or earlier
     - Cleared
   * - Cycle s-1 (the setup cycle)
     - Set, because the event and the clear meet and the event wins
   * - Cycle s or later
     - Set, because the event follows the clear

Most bits are set by an edge of their input, so a level that stays high sets its
bit once. ``CREDIT_OVERFLOW`` and ``RETRY_TIMEOUT`` are set in every cycle in which
their input is high, so a clear has no effect while the input stays high. After a
core reset the block compares every input with zero in the first cycle, so a fault
input that is already high sets its bit at the end of the second cycle after reset.

Statistics
----------

Two banks of 64-bit counters, one for TX and one for RX, count frames on the
client side. The TX bank counts every frame that you hand over on the client TX
bus exactly once, as its last segment passes from the credit unit to the retry
unit. A replay is therefore never counted, and a frame dropped whole at a low
credit gate is counted only in CBF_DROP. The RX bank counts every frame delivered
on the client RX bus by its status, with its last segment.

A counter wraps at 2^64. Read the low word first. The low-word read returns bits
[31:0] in its sample cycle and takes a snapshot of bits [63:32] at the same
instant. A read of the high word returns that snapshot, whatever the counter has
done since. Each counter has its own snapshot, which is zero after reset until the
first low-word read.

A frame whose last segment is on the client RX bus in cycle t counts in reads
whose sample cycle is t+7 or later. A TX frame counts from the same distance to
the cycle in which its last segment passes to the retry unit, which is the cycle
after the client TX bus takes it unless retry holds the beat. The DROP_LINK_DOWN
input and the unit event inputs count two cycles after their event, so an event
in cycle t counts in reads whose sample cycle is t+2 or later. An event in the
sample cycle of a low-word read is therefore not in the value read, and shows in
the next read.

.. list-table:: Statistics counters (index i, low word at base + 8i, high word at base + 8i + 4)
   :header-rows: 1
   :widths: 6 20 37 37

   * - i
     - Name
     - TX bank (base 0x200)
     - RX bank (base 0x300)
   * - 0
     - FRAMES_OK
     - Frames of up to 9,212 bytes without ``tx_err``.
     - Frames delivered with status 0.
   * - 1
     - FCS_ERR
     - Always zero.
     - Frames delivered with status 1.
   * - 2
     - LEN_ERR
     - Frames longer than 9,212 bytes without ``tx_err``. The port cuts them and
       ends them with an ERROR word.
     - Frames delivered with status 2.
   * - 3
     - POISONED
     - Always zero.
     - Frames delivered with status 3.
   * - 4
     - BIN_64
     - Frames of 64 bytes on the line, including padded frames.
     - Frames of 64 bytes.
   * - 5
     - BIN_65_127
     - Frames of 65 to 127 bytes.
     - Same.
   * - 6
     - BIN_128_255
     - Frames of 128 to 255 bytes.
     - Same.
   * - 7
     - BIN_256_511
     - Frames of 256 to 511 bytes.
     - Same.
   * - 8
     - BIN_512_1023
     - Frames of 512 to 1,023 bytes.
     - Same.
   * - 9
     - BIN_1024_1518
     - Frames of 1,024 to 1,518 bytes.
     - Same.
   * - 10
     - BIN_1519_MAX
     - Frames of 1,519 to 9,216 bytes.
     - Same.
   * - 11
     - CLIENT_ERR
     - Frames marked with ``tx_err``, whatever their length.
     - Frames delivered with status 5.
   * - 12
     - DROP_LINK_DOWN
     - Frames that the MAC dropped whole because the link was down, and frames
       cut on the line by fault or IDLE words (see `Client TX bus`_). They were
       handed over, so they are also counted above.
     - Frames ended or discarded because the link went down (see `Link-down
       drops`_).
   * - 13
     - BYTES_OK
     - Line bytes of the frames counted in FRAMES_OK, including pad and FCS.
     - Bytes of the frames counted in FRAMES_OK, including FCS.

The size bins count lengths with the FCS. A TX frame takes the bin of its line
length, which is your bytes padded to 60, plus the FCS, or 9,216 for a frame cut
for length. Every TX frame takes one bin. An RX frame takes the bin of the bytes
delivered, and only when it is 64 to 9,216 bytes long and its status is not
RETRY. A frame delivered with RETRY status is counted in RX_RETRY below and
nowhere in the RX bank, because retry delivers it again. The end mark that
follows a core reset (see `After a core reset`_) is an end outside a frame and is
not counted.

The TX bank has no undersize count, because the port pads short frames, and its
LEN_ERR is the oversize count. The RX LEN_ERR counts every frame delivered with
status 2, which includes undersize, oversize and truncated frames. RX_UNDERSIZE
and RX_OVERSIZE below count the first two at the MAC.

The RX counters below are counted in the RX domain, 32 bits wide and wrapping, and
copied to the core domain by a repeating snapshot. A read returns the latest copy,
which lags the RX domain by a few cycles.

.. list-table:: RX counters (address 0x400 + 4i)
   :header-rows: 1
   :widths: 12 20 68

   * - i
     - Name
     - Counts
   * - 0 to 7
     - BAD_MK
     - Bad markers on physical lane i while locked, judged on the raw line until
       the lanes are aligned and after correction from then on.
   * - 8 to 15
     - BIP_ERR
     - Markers on physical lane i-8 whose BIP-8 does not match, one count a
       marker.
   * - 16 to 23
     - PRBS_ERR
     - Received bits in error on physical lane i-16 while its PRBS31 checker
       is locked, one count a bit.
   * - 24
     - CORR_CW
     - Codewords with at least one corrected symbol.
   * - 25
     - UNCORR_CW
     - Uncorrectable codewords.
   * - 26
     - CORR_SYM
     - Corrected symbols.
   * - 27 to 34
     - LANE_SYM
     - Corrected symbols at codeword positions s with s mod 8 = i-27.
   * - 35
     - INVALID_BLOCK
     - Control blocks without control words, and every other word turned into a
       poisoned ERROR word (up to 16 a beat).
   * - 36
     - MSG_DROP
     - Message words dropped for a failed check.
   * - 37
     - MK_CW
     - Marker codewords received, counted as their syndromes are computed.
   * - 38
     - CDC_DELETE
     - Idle beats deleted between frames by the RX clock crossing to keep its fill.

The unit event counters form a third bank of 64-bit counters at base 0x500, with
the low word of counter i at 0x500 + 8i and the high word at 0x500 + 8i + 4. They
are read like the TX and RX banks, with the same snapshot of the high word, and an
event in cycle t counts in reads whose sample cycle is t+2 or later. Each counter
adds the per-cycle count of one input of the register block (see `Register block
connections`_).

.. list-table:: Unit event counters (low word at 0x500 + 8i, high word at 0x500 + 8i + 4)
   :header-rows: 1
   :widths: 6 20 26 48

   * - i
     - Name
     - Input
     - Counts
   * - 0
     - TX_ABORT
     - ``bd_mtx_ev_abort``
     - Frames ended on the line with an ABORT word because a replay cut them short.
   * - 1
     - TX_DEBT_PAID
     - ``bd_mtx_ev_debt_paid``
     - Idle words that paid for marker beats, left out of inter-frame gaps or
       sent as filler while the MAC had no frame to send.
   * - 2
     - TX_FILLER
     - ``bd_mtx_ev_filler``
     - Idle words placed in TX beats because the TX buffer ran empty.
   * - 3
     - TX_TS_LOST
     - ``bd_mtx_ev_ts_lost``
     - Cycles in which TX time stamps were dropped because the stamp report queue
       was full.
   * - 4
     - TX_MSG_SENT
     - ``bd_pcs_ev_msg_sent``
     - Retry and credit messages sent. A NACK, which goes out in several copies,
       counts once.
   * - 5
     - TX_INJ_SYM
     - ``bd_lane_ev_inj_sym``
     - Symbols made wrong by the error injection.
   * - 6
     - RX_RETRY
     - ``bd_csr_rx_retry``
     - Frames delivered on the client RX bus with RETRY status. They count like
       the RX bank, from cycle t+7 for a frame that ends in cycle t.
   * - 7
     - RX_MSG_DROP
     - ``bd_mrx_ev_msg_drop``
     - Message words dropped by the MAC receiver because another message word of
       the same block position arrived in the same cycle.
   * - 8
     - RX_EMPTY_FRAME
     - ``bd_mrx_ev_empty_frame``
     - Frames that ended without a data byte. They are not delivered.
   * - 9
     - RX_VERDICT_BAD
     - ``bd_mrx_ev_verdict_bad``
     - Codewords with a detected error in FEC bypass, whose blocks were poisoned.
   * - 10
     - RX_OVERFLOW
     - ``bd_mrx_ev_overflow``
     - Cycles in which the MAC receiver output buffer refused a segment.
   * - 11
     - LLR_NACK_SENT
     - ``bd_llr_ev_nack_sent``
     - NACK messages handed to the PCS (32 copies count once).
   * - 12
     - LLR_NACK_TAKEN
     - ``bd_llr_ev_nack_taken``
     - NACK messages received and acted on.
   * - 13
     - LLR_REPLAY
     - ``bd_llr_ev_replay``
     - Replays started.
   * - 14
     - LLR_TIMEOUT
     - ``bd_llr_ev_timeout``
     - Replay timeouts.
   * - 15
     - LLR_DUP
     - ``bd_llr_ev_dup``
     - Duplicate frames dropped by the receiver.
   * - 16
     - LLR_FUTURE
     - ``bd_llr_ev_future``
     - Beats at the retry receiver's input in which at least one start ahead of
       the expected sequence number was dropped.
   * - 17
     - LLR_INIT
     - ``bd_llr_ev_init``
     - INIT messages handed to the PCS, resends included.
   * - 18
     - CBF_DROP
     - ``bd_cbf_ev_drop``
     - TX frames dropped whole because they started against a low credit gate.
   * - 19
     - CBF_OVERFLOW
     - ``bd_cbf_ev_overflow``
     - Times a class's receive buffer occupancy first exceeded its size.
   * - 20
     - CDC_INSERT
     - ``bd_cdc_ev_insert``
     - Core cycles between frames in which the RX clock crossing passed no beat,
       because its fill was below the target. The MAC sees each as an inserted
       idle beat. The cycles that the decoder leaves empty for parity are among
       them, so the count grows at equal clocks too.
   * - 21
     - RX_UNDERSIZE
     - ``bd_mrx_ev_undersize``
     - Frames that the MAC receiver ended with length error status shorter than
       64 bytes. They are counted before retry, so a duplicate or future frame
       that retry drops is counted too.
   * - 22
     - RX_OVERSIZE
     - ``bd_mrx_ev_oversize``
     - Frames that the MAC receiver cut with length error status because they
       were longer than 9,216 bytes, counted before retry like RX_UNDERSIZE.

Link-down drops
~~~~~~~~~~~~~~~

The link is down while ``LINK_STATUS.LOCAL_FAULT`` or
``LINK_STATUS.REMOTE_FAULT`` is set. With retry on, the retry receiver also has
a receive session. It ends when the link goes down, and it comes up when an INIT
from the partner is received. An INIT with a new epoch while it is up ends it and
starts a new one at once. After a reset and after retry is switched on, it is
down until the first INIT. The RX DROP_LINK_DOWN counter counts these frames,
each once:

- A frame that is open on the client RX bus (its first segment delivered, its
  last not yet) when the link goes down or, with retry on, when the receive
  session ends. It counts in the cycle in which its last segment is on the
  client RX bus. The port gives that segment status 5 with retry on or off,
  whatever ended the frame on the line, so a frame cut by a link drop is never
  delivered as OK. The end is the frame's own end or the ERROR word with which
  the clock crossing ends a frame that it cannot finish, so the frame is never
  left open. Because the frame is delivered, it is also counted in CLIENT_ERR
  and, at 64 to 9,216 bytes, in a size bin.
- With retry on, a frame that reaches the retry receiver while the receive
  session is down. It is discarded whole and never appears on the client RX bus.
  It counts in the cycle in which its first segment would have been on the client
  RX bus.

Frames lost before the MAC while the link is down, for example while the lanes
are not locked or the clock crossing has stopped, are not seen as frames and are
not counted. With retry off, a frame that starts while the link is down and is
ended by the ERROR word with which the partner cuts it (see the faults section of
the line format specification) is delivered with status 5 and not counted
either. A port with retry on whose partner has retry off never brings its
receive session up, so it counts every frame that reaches its MAC and delivers
none. A frame open on the client RX bus when the RX domain is reset counts once
in either mode. The counter follows the timing of the unit event inputs, so a
frame counted in cycle t counts in reads whose sample cycle is t+2 or later.

Time counter
------------

The time counter is 80 bits: bits [79:16] count nanoseconds and bits [15:0] a
fraction of a nanosecond. If T(t) is the counter in cycle t and I(t) the value of
``TIME_INCR`` in cycle t, then T(t+1) = T(t) + I(t) modulo 2^80. The reset value of ``TIME_INCR``, 0x0002_5A5A, is
2.353 ns, one period of the 425 MHz clock. The counter is zero after a core reset.

To load the counter, write the new value to ``TIME_LOAD0`` (bits [31:0]),
``TIME_LOAD1`` (bits [63:32]) and ``TIME_LOAD2`` (bits [79:64]), then write 1 to
``TIME_CMD.LOAD`` with ``pstrb[0]`` set. If t is the sample cycle of that write,
T(t+1) is the loaded value, and the increment of cycle t is lost. A write to
``TIME_INCR`` in sample cycle t changes I from cycle t+1 on, like any register.

The RX stamp is worked out from the counter of a later cycle less the path
delay, so a load can reach the stamps of frames that are already on their way.
If you load the value L in sample cycle t, the RX stamp of a frame whose START
symbol arrived in or before cycle t is either exact or larger than the exact
value by the step of the load, L - T(t) - I(t) modulo 2^80. Only a stamp given
on ``rx_ts_time`` after cycle t can be larger. RX stamps of frames that arrive
after cycle t are exact. The TX stamp is taken in the departure cycle itself,
so it is exact across a load or a ``TIME_INCR`` write.

To read the counter, read ``TIME_NOW0`` first. It returns bits [31:0] in its
sample cycle and takes a snapshot of bits [79:32] at the same instant.
``TIME_NOW1`` and ``TIME_NOW2`` return that snapshot.

Register map
------------

Addresses are byte offsets. Access types are RO (read-only, a write gives an
error), RW (read and write), W1C (write one to clear) and WO (write-only, reads
zero).

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 14 48

   * - Offset
     - Register
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x4244_5043
     - Block identifier.
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0002
     - Register map version: MAJOR [31:16], MINOR [15:0].
   * - 0x008
     - SCRATCH
     - RW
     - 0x0000_0000
     - Free for software.
   * - 0x040
     - CTRL
     - RW
     - 0x0000_0002
     - Mode enables.
   * - 0x044
     - LANE_CFG
     - RW
     - 0x0000_420D
     - Marker period and lock counts.
   * - 0x048
     - INJ_CTRL
     - RW
     - 0x0000_0000
     - Symbol error injection.
   * - 0x04C
     - INJ_PERIOD
     - RW
     - 0x0000_0000
     - VALUE [15:0]: inject into every (VALUE+1)-th codeword.
   * - 0x050
     - INJ_SEED
     - RW
     - 0x0000_ACE1
     - VALUE [15:0]: seed of the injection position generator.
   * - 0x054
     - DEG_WINDOW
     - RW
     - 0x0006_7C28
     - Degraded alarm window in core cycles (reset 425,000, 1 ms).
   * - 0x058
     - DEG_THRESH
     - RW
     - 0x07D0_4E20
     - Degraded alarm thresholds.
   * - 0x060
     - LLR_ACK
     - RW
     - 0x0080_0010
     - Retry ACK coalescing.
   * - 0x064
     - LLR_REPLAY
     - RW
     - 0x0000_1000
     - TIMEOUT [19:0]: cycles without ACK progress or a replay start before a
       replay (reset 4,096).
   * - 0x068
     - LLR_NACK
     - RW
     - 0x0000_0800
     - RESEND [15:0]: cycles before an outstanding NACK is sent again (reset
       2,048).
   * - 0x06C
     - LLR_REFRESH
     - RW
     - 0x0000_0400
     - TIME [15:0]: refresh timer of ACK and credit messages in cycles (reset
       1,024).
   * - 0x070
     - CBF_DEADLINE
     - RW
     - 0x0000_0040
     - TIME [15:0]: cycles the changed count of a low credit class may wait
       in the retry unit before it asks for a slot (reset 64).
   * - 0x080 + 4c
     - CBF_TX_BUF[c]
     - RW
     - 0x0000_0080
     - UNITS [14:0]: receive buffer of the partner for class c in 256-byte units
       (c = 0 to 7).
   * - 0x0A0 + 4c
     - CBF_RX_BUF[c]
     - RW
     - 0x0000_0080
     - UNITS [14:0]: own receive buffer for class c in 256-byte units.
   * - 0x0C0
     - TIME_INCR
     - RW
     - 0x0002_5A5A
     - Time counter increment per cycle.
   * - 0x0C4
     - TIME_LOAD0
     - RW
     - 0x0000_0000
     - Load value bits [31:0].
   * - 0x0C8
     - TIME_LOAD1
     - RW
     - 0x0000_0000
     - Load value bits [63:32].
   * - 0x0CC
     - TIME_LOAD2
     - RW
     - 0x0000_0000
     - VALUE [15:0]: load value bits [79:64].
   * - 0x0D0
     - TIME_CMD
     - WO
     - 0x0000_0000
     - LOAD [0]: writing 1 loads the time counter.
   * - 0x0D4
     - TIME_NOW0
     - RO
     - 0x0000_0000
     - Time bits [31:0]. A read takes the snapshot.
   * - 0x0D8
     - TIME_NOW1
     - RO
     - 0x0000_0000
     - Snapshot bits [63:32].
   * - 0x0DC
     - TIME_NOW2
     - RO
     - 0x0000_0000
     - VALUE [15:0]: snapshot bits [79:64].
   * - 0x100
     - LANE_STATUS
     - RO
     - 0x0000_0000
     - Lane lock, alignment and skew.
   * - 0x104
     - LANE_MAP
     - RO
     - 0x0000_0000
     - MAP [23:0]: bits [3p+2:3p] are the logical lane found on physical lane p.
   * - 0x108
     - LINK_STATUS
     - RO
     - 0x0000_0000
     - Faults and alarms.
   * - 0x140
     - IRQ_STATUS
     - W1C
     - 0x0000_0000
     - Interrupt status.
   * - 0x144
     - IRQ_ENABLE
     - RW
     - 0x0000_0000
     - Interrupt enables, same bits as IRQ_STATUS.
   * - 0x148
     - IRQ_PENDING
     - RO
     - 0x0000_0000
     - IRQ_STATUS AND IRQ_ENABLE.
   * - 0x200 to 0x26C
     - TX_STAT
     - RO
     - 0
     - TX statistics, see `Statistics`_.
   * - 0x300 to 0x36C
     - RX_STAT
     - RO
     - 0
     - RX statistics.
   * - 0x400 to 0x498
     - RX_CNT
     - RO
     - 0
     - RX counters, see `Statistics`_.
   * - 0x500 to 0x5B4
     - EV_STAT
     - RO
     - 0
     - Unit event counters, see `Statistics`_.

Every other address is unmapped. The status registers show the inputs of the
cycle before the sample cycle (see `Interrupt`_), and their reset value is what
they show while the RX domain reports nothing.

``CBF_DEADLINE`` applies only to the counts of low credit classes. ACK,
NACK, INIT and INIT_ACK messages never wait for it.

Register fields
~~~~~~~~~~~~~~~

.. list-table:: CTRL (0x040)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - BYPASS
     - 0
     - FEC detect-only bypass.
   * - 1
     - FAULT_EN
     - 1
     - Send remote fault while local fault is raised, and send idle only while
       remote fault is received.
   * - 2
     - PRBS_TX_EN
     - 0
     - Send PRBS31 on every lane instead of data.
   * - 3
     - PRBS_RX_EN
     - 0
     - Check PRBS31 on every lane.
   * - 4
     - RETRY_EN
     - 0
     - Link-level retry. Change it only while the link is down. A change then
       discards the frames that the port holds for the line (see Changing the
       mode in the retry and credit protocol).
   * - 5
     - CREDIT_EN
     - 0
     - Credit flow control.

.. list-table:: LANE_CFG (0x044)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 3:0
     - MK_PERIOD_LOG2
     - 13
     - A marker codeword every 2^MK_PERIOD_LOG2 codewords. A written value below
       2 is stored as 2 and a value above 13 as 13.
   * - 11:8
     - LOCK_GOOD
     - 2
     - Good markers in a row to gain lock. A written 0 is stored as 1.
   * - 15:12
     - LOCK_BAD
     - 4
     - Bad markers in a row to lose lock. A written 0 is stored as 1.

.. list-table:: INJ_CTRL (0x048)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - EN
     - 0
     - Inject symbol errors on the TX lanes.
   * - 12:8
     - COUNT
     - 0
     - Symbols in error per injected codeword (0 to 31).
   * - 17:16
     - MODE
     - 0
     - 0 random positions, 1 one lane, 2 parity symbols only, 3 consecutive
       burst.
   * - 22:20
     - LANE
     - 0
     - Lane used in mode 1.

.. list-table:: DEG_THRESH (0x058)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 15:0
     - SET
     - 20,000
     - The degraded alarm is raised when the corrected symbols in one window
       exceed SET.
   * - 31:16
     - CLR
     - 2,000
     - The alarm is cleared when the corrected symbols in one window are below
       CLR.

.. list-table:: LLR_ACK (0x060)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 7:0
     - FRAMES
     - 16
     - Send an ACK after this many accepted frames. A written 0 acts as 1.
   * - 31:16
     - TIME
     - 128
     - Send an ACK after this many cycles with unacknowledged frames.

.. list-table:: LANE_STATUS (0x100)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 7:0
     - LOCK
     - 0
     - Bit p: physical lane p is locked.
   * - 15:8
     - PRBS_LOCK
     - 0
     - Bit 8+p: the PRBS31 checker of physical lane p is locked.
   * - 16
     - ALIGN
     - 0
     - Every lane locked, reordered and deskewed.
   * - 17
     - SKEW_ERR
     - 0
     - Skew beyond 32 cycles.
   * - 29:24
     - SKEW
     - 0
     - Cycles between the earliest and the latest lane.

.. list-table:: LINK_STATUS (0x108)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - LOCAL_FAULT
     - 0
     - The own RX is not aligned, or not yet seeded by a marker codeword.
   * - 1
     - REMOTE_FAULT
     - 0
     - Remote fault is received from the partner.
   * - 2
     - DEG_ALARM
     - 0
     - Degraded error rate alarm.
   * - 3
     - CDC_ERR
     - 0
     - The RX clock crossing overflowed or underflowed (sticky until an RX
       reset).

.. list-table:: IRQ_STATUS (0x140), IRQ_ENABLE (0x144), IRQ_PENDING (0x148)
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - Set by
   * - 0
     - LOCK_LOST
     - Any bit of LANE_STATUS.LOCK falling.
   * - 1
     - ALIGN_CHANGE
     - LANE_STATUS.ALIGN rising or falling.
   * - 2
     - LOCAL_FAULT
     - LINK_STATUS.LOCAL_FAULT rising.
   * - 3
     - REMOTE_FAULT
     - LINK_STATUS.REMOTE_FAULT rising.
   * - 4
     - DEG_ALARM
     - LINK_STATUS.DEG_ALARM rising.
   * - 5
     - UNCORR
     - An uncorrectable codeword.
   * - 6
     - CDC_ERR
     - LINK_STATUS.CDC_ERR rising.
   * - 7
     - SKEW_ERR
     - LANE_STATUS.SKEW_ERR rising.
   * - 8
     - CREDIT_OVERFLOW
     - Every cycle in which the credit overflow alarm is high (a class's receive
       buffer overflowed).
   * - 9
     - RETRY_TIMEOUT
     - Every cycle in which the retry timeout alarm is high (one cycle for each
       replay timeout).

Bits [31:10] of the three registers are reserved.

The software register header ``sw/bd_regs.h`` and the RTL include
``rtl/include/bd_regs.vh`` carry these offsets, field positions and reset values.
Both are generated by ``scripts/gen_regs.py``.

Register block connections
--------------------------

This section is for the integrator of ``bd_port``. The register block
``bd_csr`` runs on ``clk_core`` with the synchronized core reset. Its
configuration outputs are named as the ``cfg_`` inputs of the units they drive.
Outputs for RX-domain units go through the configuration crossing.

.. list-table:: bd_csr inputs besides clock, reset and APB4
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Width
     - Meaning
   * - ``bd_cdc_rx_lock``
     - 8
     - Lock per physical lane.
   * - ``bd_cdc_rx_align``
     - 1
     - Lanes aligned.
   * - ``bd_cdc_rx_skew``
     - 6
     - Skew in cycles.
   * - ``bd_cdc_rx_skew_err``
     - 1
     - Skew beyond the limit.
   * - ``bd_cdc_rx_map``
     - 24
     - Logical lane of each physical lane.
   * - ``bd_cdc_prbs_lock``
     - 8
     - PRBS31 checker lock per lane.
   * - ``bd_cdc_local_fault``
     - 1
     - Own RX not aligned.
   * - ``bd_cdc_remote_fault``
     - 1
     - Remote fault received.
   * - ``bd_cdc_deg_alarm``
     - 1
     - Degraded alarm.
   * - ``bd_cdc_uncorr``
     - 1
     - One-cycle pulse per uncorrectable codeword.
   * - ``bd_cdc_err``
     - 1
     - Crossing error, a level.
   * - ``bd_cdc_rx_counters``
     - 39 x 32
     - RX counter snapshot, counter i at [32i+31:32i], in the order of the RX
       counter registers.
   * - ``bd_csr_tx_frame``
     - 24
     - TX frame counts from the TX tap: bits [2i+1:2i] count the frames (0 to 2)
       of statistic i (0 to 11) that end in this cycle.
   * - ``bd_csr_tx_bytes``
     - 16
     - TX bytes of the frames counted in FRAMES_OK in this cycle.
   * - ``bd_mtx_ev_drop``
     - 2
     - Count for TX DROP_LINK_DOWN.
   * - ``bd_csr_rx_frame``, ``bd_csr_rx_bytes``
     - 24, 16
     - RX frame counts and bytes from the RX tap, as for TX.
   * - ``bd_csr_rx_retry``
     - 2
     - Count for EV_STAT 6 from the RX tap.
   * - ``bd_llr_ev_link_drop``
     - 4
     - Count for RX DROP_LINK_DOWN from the retry receiver: frames ended or
       discarded in this cycle for the link (0 to 8).
   * - ``bd_mtx_ev_abort``, ``bd_mtx_ev_debt_paid``, ``bd_mtx_ev_filler``,
       ``bd_mtx_ev_ts_lost``
     - 2, 5, 5, 1
     - Unit event counts of this cycle for EV_STAT 0 to 3.
   * - ``bd_pcs_ev_msg_sent``, ``bd_lane_ev_inj_sym``
     - 2, 5
     - Counts for EV_STAT 4 and 5.
   * - ``bd_mrx_ev_msg_drop``, ``bd_mrx_ev_empty_frame``, ``bd_mrx_ev_verdict_bad``,
       ``bd_mrx_ev_overflow``
     - 4, 5, 1, 1
     - Counts for EV_STAT 7 to 10. The message drop count is 0 to 12 and the empty
       frame count 0 to 16.
   * - ``bd_llr_ev_nack_sent``, ``bd_llr_ev_nack_taken``, ``bd_llr_ev_replay``,
       ``bd_llr_ev_timeout``, ``bd_llr_ev_dup``, ``bd_llr_ev_future``,
       ``bd_llr_ev_init``
     - 1, 1, 1, 1, 4, 1, 1
     - Counts for EV_STAT 11 to 17. The duplicate count is 0 to 8.
   * - ``bd_cbf_ev_drop``, ``bd_cbf_ev_overflow``
     - 2, 1
     - Counts for EV_STAT 18 and 19.
   * - ``bd_cdc_ev_insert``, ``bd_mrx_ev_undersize``, ``bd_mrx_ev_oversize``
     - 1, 2, 2
     - Counts for EV_STAT 20 to 22.
   * - ``bd_llr_alarm_timeout``
     - 1
     - Retry timeout alarm, a one-cycle pulse for each replay timeout. Sets
       IRQ_STATUS.RETRY_TIMEOUT.
   * - ``bd_cbf_alarm_overflow``
     - 1
     - Credit overflow alarm. Sets IRQ_STATUS.CREDIT_OVERFLOW in every cycle in
       which it is high.

All status inputs must already be synchronous to ``clk_core``. An event input
gives the number of events of its cycle, and it must be zero in cycles without
events.

The frame counts come from two taps (``bd_csr_tap``) placed in ``bd_port``. The TX
tap watches the bus from the credit unit to the retry unit, taking a beat when
``bd_cbf_tx_valid`` and ``bd_llr_tx_ready`` are both high, and the RX tap watches
the client RX bus. A tap registers its bus and gives the counts of a beat's frame
ends five cycles later, up to two ends a cycle. It follows the frame across beats
to find each length.

The widths in this section are named in ``rtl/include/bd_regs.vh`` (the APB4
widths as ``BD_APB_*_W``, the event inputs as ``BD_EVS_*_W``, the configuration
outputs by their register fields), and the RTL ports use these names. The RX-domain events MK_CW and CDC_DELETE reach the block
through the RX counter snapshot, like the other RX counters.

.. list-table:: bd_csr outputs besides APB4 and irq
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Width
     - Register field
   * - ``cfg_bypass``
     - 1
     - CTRL.BYPASS
   * - ``cfg_fault_en``
     - 1
     - CTRL.FAULT_EN
   * - ``cfg_prbs_tx_en``, ``cfg_prbs_rx_en``
     - 1
     - CTRL.PRBS_TX_EN, CTRL.PRBS_RX_EN
   * - ``cfg_retry_en``, ``cfg_credit_en``
     - 1
     - CTRL.RETRY_EN, CTRL.CREDIT_EN
   * - ``cfg_mk_period_log2``
     - 4
     - LANE_CFG.MK_PERIOD_LOG2
   * - ``cfg_lock_good``, ``cfg_lock_bad``
     - 4
     - LANE_CFG.LOCK_GOOD, LANE_CFG.LOCK_BAD
   * - ``cfg_inj_en``, ``cfg_inj_count``, ``cfg_inj_mode``, ``cfg_inj_lane``
     - 1, 5, 2, 3
     - INJ_CTRL fields
   * - ``cfg_inj_period``, ``cfg_inj_seed``
     - 16
     - INJ_PERIOD, INJ_SEED
   * - ``cfg_deg_window``
     - 32
     - DEG_WINDOW
   * - ``cfg_deg_set``, ``cfg_deg_clr``
     - 16
     - DEG_THRESH.SET, DEG_THRESH.CLR
   * - ``cfg_llr_ack_frames``, ``cfg_llr_ack_time``
     - 8, 16
     - LLR_ACK fields
   * - ``cfg_llr_replay_timeout``
     - 20
     - LLR_REPLAY.TIMEOUT
   * - ``cfg_llr_nack_resend``, ``cfg_llr_refresh``
     - 16
     - LLR_NACK.RESEND, LLR_REFRESH.TIME
   * - ``cfg_cbf_deadline``
     - 16
     - CBF_DEADLINE.TIME
   * - ``cfg_cbf_tx_buf``, ``cfg_cbf_rx_buf``
     - 8 x 15
     - CBF_TX_BUF[c], CBF_RX_BUF[c] at [15c+14:15c]
   * - ``time_now``
     - 80
     - Time counter
   * - ``time_incr``
     - 32
     - TIME_INCR
