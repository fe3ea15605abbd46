Line format specification
=========================

Baudette-PCS carries 400 Gb/s of Ethernet frames over eight lanes at 53.125 Gb/s.
The MAC turns client frames into 64-bit words, the PCS packs sixteen words into a
beat of four 257-bit blocks, and the FEC protects every five beats with an
RS(544,514) codeword. Both clock domains run near 425 MHz and move 1,000 line bits
(100 symbols, 125 bits a lane) a cycle. This document gives every bit of that
format. The ports and registers are in the interface description, and the retry
and credit messages in the retry and credit protocol description.

Rates
-----

A codeword is 544 ten-bit symbols. Its 514 message symbols hold exactly twenty
blocks, that is five beats. A new codeword starts every 5.44 cycles, so 25
codewords fill exactly 136 cycles and carry 125 beats. At 425 MHz this gives
425 MHz x 125/136 x 1,024 bits = 400 Gb/s of MAC words.

Reed-Solomon code
-----------------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Field
     - GF(2^10), primitive polynomial x^10 + x^6 + x^5 + x^3 + x^2 + x + 1 (0x46F)
   * - Primitive element
     - alpha = x (0x002)
   * - Code
     - RS(544,514), t = 15, systematic
   * - Generator
     - g(x) = (x - alpha^1)(x - alpha^2) ... (x - alpha^30)
   * - Syndromes
     - S_j = r(alpha^j), j = 1 to 30

Symbols are numbered s = 0 to 543 in transmission order. Symbol s is the
coefficient of x^(543-s), so symbols 0 to 513 are the message and 514 to 543 the
parity. An error in symbol s has the locator alpha^(543-s).

You can reproduce the code with reedsolo 1.7::

   RSCodec(nsym=30, nsize=544, c_exp=10, prim=0x46F, generator=2, fcr=1)

with a codeword given as a list of 544 integers in transmission order.

Message bits
------------

A codeword carries 5,140 message bits m_0 to m_5139. Bit m_i is bit (i mod 10) of
symbol floor(i/10), where bit 0 is the least significant bit of the symbol. Beat b
(0 to 4) of a codeword is m_(1028b) to m_(1028b+1027), and block q (0 to 3) of a
beat is beat bits 257q to 257q+256.

Symbol stream and line bus
--------------------------

Codewords follow each other without gaps. Codeword j starts at stream symbol
544j, and cycle c carries stream symbols 100c to 100c+99. On the 1,000-bit line
bus the symbol at position k is bits [10k+9:10k], and position 0 is the earliest.
Because 544 and 100 share the factor 4, a codeword starts at a position that is a
multiple of 4, and one cycle can hold the tail of one codeword and the head of
the next.

Line mask
---------

A line stuck at zero or one would otherwise carry valid codewords. The
transmitter therefore XORs the symbol value 0x2D5 onto symbols 96 to 543 of every
codeword after encoding, and the receiver removes it before the syndromes. Symbols
0 to 95 are not masked, so the alignment markers stand on the line as written.
Received all-zero and all-one codewords are uncorrectable once the mask is
removed (checked with reedsolo by the top-level testbench).

Lanes
-----

Stream symbol i is sent on lane i mod 8. Every codeword starts on lane 0 and gives
each lane 68 symbols. A lane sends its symbols in order, each with bit 0 first.
A 125-bit lane word has its earliest bit at bit 0, and lane l occupies bits
[125l+124:125l] of the lane buses. A lane carries 12.5 symbols a cycle, so the
striping pattern repeats every two cycles.

Alignment markers
-----------------

Every N-th codeword is a marker codeword, where N = 2^k and k is set by the
marker period register (2 to 13, reset value 13, so N = 8,192). Beat 0 of a
marker codeword is the marker group, and beats 1 to 4 carry data. The marker group
is protected by the code and is neither scrambled nor masked.

The marker group is beat bits 0 to 959, that is symbols 0 to 95. Symbol 8j+l
(j = 0 to 11) belongs to lane l, so each lane gets a 120-bit marker at the start
of its share of the codeword. Marker bit t (0 to 119) is bit (t mod 10) of symbol
8(t div 10)+l, which is also the t-th bit of the lane's own bit stream for that
codeword. Beat bits 960 to 1027 are zero.

.. list-table::
   :header-rows: 1

   * - Marker bits
     - Field
   * - 0 to 63
     - fixed pattern 0xA5F0_3C96_E14B_7D28 (bit 0 is the least significant bit)
   * - 64 to 67
     - lane number
   * - 68 to 71
     - inverted lane number
   * - 72 to 79
     - BIP-8
   * - 80 to 87
     - inverted BIP-8
   * - 88 to 119
     - fixed pattern 0x5A0F_C369

Bit b of the BIP-8 in marker k of a lane is the XOR of the lane's bits at stream
positions p with (p - p0) mod 8 = b, for p from the first bit of marker k-2 (p0)
up to the bit before the first bit of marker k-1. The interval lags by one marker
because the marker group is built before its codeword is encoded. The BIP is taken
on the transmitted lane bits before symbol error injection. The first two markers
after a TX reset carry a BIP of zero. The receiver checks the BIP from the third
marker after lock on, the first whose whole interval it has accumulated.

Lock
----

Each lane searches all 125 bit offsets of its stream in parallel for the 64-bit
fixed pattern and accepts a match with at most four bit errors. A marker is good
when the pattern matches and the lane number agrees with its inverted copy. A lane
locks after the number of good markers in the lock-good register (reset 2), each
exactly 680N lane bits after the previous one. While it searches, a lane follows
every good marker it finds to the position 680N bits on, up to 64 positions at a
time, so false markers delay lock only when more than 64 of them fall within one
marker distance. The fixed pattern is cut into six pieces (bits 0 to 10, 11 to 21,
22 to 32, 33 to 43, 44 to 53 and 54 to 63), and the receiver judges in full only
the first two offsets of a lane word at which at least two pieces are exact, so a
marker behind two such offsets in the same word is missed. Once every lane is
locked the lanes are reordered by their lane numbers and deskewed against the
latest lane, up to 32 cycles. A larger skew is reported and the lanes relock.
Because a marker carries no index, the skew must stay under half the marker
distance for the lanes to be paired without ambiguity. The full 32 cycles are
available from N = 16 upward. At N = 4 the range is 9 cycles and at N = 8 it is
20 cycles, which matters only for the short marker periods that simulation uses.

Until the lanes are aligned a locked lane's markers are judged on the raw line,
as during the search, because the decoder has no aligned codewords before that.
From alignment on they are judged after correction. For each marker codeword the
FEC compares every lane's corrected marker with the expected fixed pattern and
lane number. The marker is bad when it does not match or its codeword is
uncorrectable. A lane loses lock after the number of bad markers in a row in the
lock-bad register (reset 4). A single bad marker is only counted. This keeps a
lane whose errors the FEC corrects in lock, because such a lane puts errors into
most raw markers.

Scrambler
---------

The PCS scrambles the 256 payload bits of every data-carrying block with the
additive sequence of x^58 + x^19 + 1. The state S[57:0] steps by computing
o = S[57] XOR S[18] and shifting S to {S[56:0], o}. Payload bit j of block k
(block bit j+1) is XORed with output bit o_(256k+j), where k counts blocks since
the last reseed.

The state is loaded with 0x2AA_5555_0F0F_33CC before the first data block of every
marker codeword (block 0 of beat 1). The header bit and the marker group are never
scrambled. The receiver has no scrambler state until it has seen a marker codeword
after lock, and it marks earlier blocks invalid.

Blocks
------

A block is a header bit and four 64-bit words.

.. list-table::
   :header-rows: 1

   * - Header (bit 0)
     - Bits 1 to 256
   * - 1
     - four data words, word w at block bits [64w+64:64w+1]
   * - 0
     - control mask in bits [4:1] (bit w set when word w is a control word),
       then the four words in order from bit 5

In a control block a data word takes 64 bits. The first control word takes 60
bits, its type in the low 4 bits and its payload (word bits 8 to 63) above. Every
later control word takes all 64 bits. A control block with mask 0 is invalid.

Words
-----

A data word carries eight frame bytes, byte k in bits [8k+7:8k], byte 0 first. A
control word has its type in bits [3:0], bits [7:4] zero and a 56-bit payload in
bits [63:8].

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - Payload
   * - 0x0
     - invalid
     - never sent
   * - 0x1
     - IDLE
     - zero
   * - 0x2
     - START
     - sequence number [19:8], class [22:20], replay count [24:23], ACK [36:25],
       ACK valid [37], zero [55:38], check [63:56]
   * - 0x3
     - ERROR
     - zero; ends a frame the sender knows is bad or has cut on the line (see
       `Faults`_)
   * - 0x4
     - ABORT
     - zero; ends a frame cut short for a replay
   * - 0x5
     - MSG
     - kind [11:8], fields [55:12], check [63:56]
   * - 0x6
     - FAULT
     - code [15:8] (0x01 local fault, 0x02 remote fault), zero elsewhere
   * - 0x7
     - SLOT
     - used inside the transmitter only, never on the line
   * - 0x8 + n
     - TERM n (n = 0 to 7)
     - the last n frame bytes, byte k in bits [8k+15:8k+8], zero above

The check field is a CRC-8 with polynomial x^8 + x^2 + x + 1 and initial value
0xFF, computed over word bits 8 to 55 in ascending order with no final XOR. For
each bit d the register updates as fb = crc[7] XOR d, crc = {crc[6:0], 0} XOR
(fb ? 0x07 : 0).

The receiver turns a word it cannot accept (type 0 or 7, nonzero reserved bits,
or a START with a failed check) into an ERROR word marked poisoned and keeps the
other words of its block. A control block without control words is poisoned
whole. A MSG word with a failed check is dropped, counted and replaced by IDLE.

Frames
------

A frame on the line is a START word, the frame from destination address through
FCS (L = 64 to 9,216 bytes) in data words, and a TERM word with n = L mod 8
carrying the last n bytes. Frames start only on a word boundary. MSG words can
stand anywhere, inside a frame or between frames, and the receiver removes them.
IDLE words can stand inside a frame as well. The transmitter sends them when its
word buffer runs empty before the next word of an open frame has arrived, for
example when the client drops ``tx_valid`` between beats of a frame, or when a
frame starts part way through a client beat while the buffer is empty, as it is
after a link fault. The receiver removes IDLE words inside a frame as it removes
MSG words, and the frame goes on with its next data word.

The transmitter keeps an average gap of 12 bytes with a deficit idle count D
(0 to 7, reset 0). After each frame it adds 4 + (L mod 8) to D, sends
floor(D/8) IDLE words and subtracts 8 for each. A frame therefore costs L + 20
bytes on average, as on Ethernet.

A marker beat takes the place of 16 words, and a slot beat adds four SLOT words.
The transmitter keeps a marker debt and a slot debt in words (each 0 to 255,
reset 0) and pays them with IDLE words, never a TERM word. It deletes IDLE words
that the deficit idle count produces, and the filler IDLE words that it sends
while it has no frame pay the debt as they are sent, so an idle line pays it too.
The MAC rate stays at 400 Gb/s for every frame
mix at marker periods of 1,024 codewords and more. The shorter marker periods
are for simulation and lower the rate with long frames. The marker debt is paid
first. The receiver accepts the shorter gaps.

The debt shares the IDLE words with the messages. While no message waits, every
IDLE word pays the debt until it is zero. While a message waits, the transmitter
counts the IDLE words it produces and pays the debt with one in four of them
while the two debts together are 16 words or less, and with one in two while
they are more. The
other IDLE words are left for the messages. A message waits when the PCS holds
one other than a NACK or the retry unit offers one.

The slot debt grows in the cycle in which the MAC forms the slot beat, and the
marker debt in the cycle in which the encoder asks for the marker beat. At full
rate the MAC has by then formed the four data beats of the marker codeword and
the beat after them, so the marker debt is paid from the IDLE words of the
second beat after the marker codeword on. A debt that would pass 255 stays at
255. While FAULT words replace the stream, the marker debt keeps growing until
it reaches 255.

Messages
--------

A message replaces an IDLE word. The kinds are ACK and credit update (1), NACK
(2), INIT (3) and INIT_ACK (4). Their fields are given in the retry and credit
protocol description. A message that cannot wait for an IDLE word asks the MAC
for slots: the MAC places a SLOT word at word 1 of every block (words 1, 5, 9 and
13) of each beat it forms while the request is held, inside a frame if need be.
The PCS fills slots with messages and turns unused ones into IDLE. A NACK is sent
in word 1 of 32 successive blocks, so that 15 symbol errors in a codeword cannot
hit every copy, and the receiver acts on the first good copy. The PCS gives the
MAC notice (``bd_pcs_slot_notice``) for exactly 12 cycles before the slot request
of a NACK and raises the request as the notice ends. The MAC holds back admission
room for the SLOT words from the start of the notice, 4 words more in each cycle
up to 24, so that a frame taken just before the request does not wait behind
them. 24 words cover the slot beats that can pass ahead of a START admitted at
the full room, and a larger step would drain the MAC's word buffer into filler
IDLE words. The copies of the NACK follow the notice. Note that the held room
can still leave the word buffer short of what the stages in front of it need
while the line takes whole beats. The filler IDLE words sent then are not owed
back, so a NACK can cost a few words of MAC rate, most with short frames at
full rate.

The MAC receiver takes the first MSG word of each block and drops and counts
every later one in the same block, which gives it a capacity of four messages a
beat. The PCS never places more than one message word in a block, so it never
exceeds that capacity. A beat carries up to three queued messages and the NACK
copies, and a block with a NACK copy carries no other message.

An INIT, an INIT_ACK, a NACK other than a resend (retry and credit protocol
description, NACK and loss events) and an ACK_CREDIT whose class is urgent ask
for slots. A class is urgent when its credit at the partner may run out before
an IDLE word carries its count, as the retry and credit protocol description
defines. Every other ACK_CREDIT waits for an IDLE word, and the ACK and count it
carries stay current while it waits in the retry unit. Each slot beat adds four
words to the slot debt, so the SLOT words themselves cost no MAC rate once the
debt is paid. While the slot debt is 16 words or more, an urgent ACK_CREDIT asks for no
slot and waits for an IDLE word like the others, and a resent NACK waits in the
PCS, without notice, until the debt falls below 16 words. After a NACK this holds until its 32
words are repaid (Debt under Message budget gives the time). The credit slots
and the resent NACKs therefore never add debt faster than the IDLE words pay it
back, and only the other NACKs, INIT and INIT_ACK can raise the
debt further.

Message budget
--------------

Messages travel in the IDLE words that the deficit idle count leaves and that
the debt does not take. At minimum gap a frame of L bytes lasts
F = (L + 20)/117.65 cycles and leaves (4 + L mod 8)/8 IDLE words. With
L mod 8 below 4 two IDLE words can be two frames apart, and with L mod 8 of 4
or more they are at most one frame apart. While a message waits the debt takes
one IDLE word in four, or one in two above 16 words, and never two in a row, so
the longest wait for an IDLE word that carries a message is the message gap G:

.. list-table::
   :header-rows: 1

   * - Frames leaving the port that sends the message
     - G
   * - L mod 8 below 4
     - 4F
   * - L mod 8 of 4 or more
     - 2F
   * - 64 bytes
     - 3 cycles
   * - 9,216 bytes
     - 314 cycles

A port that sends no frames leaves an IDLE word in every cycle, and G is then 1.

ACK
~~~

The replay buffer holds 1,024 beats, which is 1,114 cycles of traffic at full
rate. The round trip R runs from the cycle in which the first beat of a frame
is written into the replay buffer to the cycle in which the sender takes the
ACK that covers it, less the ACK delay X at the receiver. R contains the frame
itself, the TX path, the line both ways and the RX path of the frame and of
the ACK. X runs from the cycle in which the last segment of the frame is on the
receiver's client RX bus to the first cycle in which a word that carries an ACK
covering the frame leaves the receiver's lanes. The sender is never held by a
full replay buffer while R + X is at most 1,114 cycles, so a 2 us round trip
(R = 850 cycles) leaves X at most 264 cycles.

Every START word carries the cumulative ACK in its ACK field, as the retry and
credit protocol description defines. The MAC writes the field, its valid bit
and the check in the cycle in which it forms the beat that holds the START
word, from the receiver's E of the cycle before. A replayed frame therefore
carries the E of the moment it is replayed, not that of its first
transmission. While the port that returns the ACK sends frames back to back,
the next START word after E advances leaves within one frame, and

  X <= F + 20 cycles

where F is the line time (L + 20)/117.65 of the longest frame that port sends,
rounded up. The 20 cycles cover the retry unit, the MAC, one marker beat, the
slot beats of a NACK and the TX path to the lanes. LLR_ACK.TIME does not enter
this bound, because a START word carries E whether an ACK is due or not.

.. list-table::
   :header-rows: 1

   * - Frames both ways
     - F
     - X
     - R covered
   * - 64 bytes
     - 1
     - 21
     - 1,093
   * - 2,191 bytes
     - 19
     - 39
     - 1,075
   * - 7,155 bytes
     - 61
     - 81
     - 1,033
   * - 9,216 bytes
     - 79
     - 99
     - 1,015

The replay buffer therefore covers a 2 us round trip for every frame length
and every value of LLR_ACK.TIME while frames flow both ways. These figures count
the buffer in full beats. A client that starts every frame in a fresh beat
fills it sooner, as case A2 of the design review shows, and that case is still
open.

A port that sends few frames or none returns the ACK in ACK_CREDIT words. Such
a word carries the receiver's E of the cycle in which the PCS places it. The
retry unit hands an ACK_CREDIT over when an ACK is due and whenever a credit
count is offered, and the PCS keeps it until an IDLE word comes. The ACK is
therefore never older than the wait for one IDLE word, and

  X <= LLR_ACK.TIME + G + 20 cycles

where the 20 cycles cover the retry unit, the PCS and the TX path to the lanes.
The LLR_ACK.TIME term counts only while no ACK_CREDIT waits in the PCS. A port
that sends no frames leaves an IDLE word in every cycle, so X is then at most
LLR_ACK.TIME + 21 cycles, 149 at the reset value of 128. Whichever of the two
words leaves first acknowledges the frame, so X never exceeds the smaller of
the two bounds that apply.

An ACK never asks for a slot. A slot beat adds four words of debt and only
IDLE words pay it, so with 9,216-byte frames every forced ACK would cost more
IDLE words than the line leaves, and the START words already bound its age.

Credit counts
~~~~~~~~~~~~~

A class that sends R_c units a cycle into a buffer of B units runs at full rate
while B is at least 288 + R_c (T + W). T is the credit round trip of the retry
and credit protocol description, which does not contain the count wait W. W runs
from the cycle in which the release that changed a count is on the release port
to the cycle in which a word that carries the count leaves the lanes.

The retry unit hands over one ACK_CREDIT for each IDLE word that carries a
message, and each carries one class's count. Low classes go ahead of their turn
at most every second hand-over (the retry and credit protocol description gives
the order), so a changed count is handed over within 16 hand-overs, whatever the
other classes do. An ACK_CREDIT is handed over only after the one before it has
left the PCS and at least 3 cycles after that one was handed over, and only then
does its wait for an IDLE word start, so each hand-over costs up to G + 3
cycles. With the ACK_CREDIT already waiting in the
PCS ahead of it, the count is on the lanes within

  W <= 16 (G + 3) + G + 24 = 17 G + 72 cycles

where the 24 cycles cover the release pipeline and the TX path. While no class
is low, a changed count is handed over within 8 hand-overs and
W <= 9 G + 48 cycles. A low class is handed over within 2k hand-overs while k
classes are low, so its count is on the lanes within (2k + 1) G + 6k + 24
cycles.

.. list-table::
   :header-rows: 1

   * - Frames leaving the port that sends the counts
     - G
     - W, no class low
     - W, any classes low
   * - 64 bytes
     - 3
     - 75
     - 123
   * - 2,191 bytes (L mod 8 = 7)
     - 38
     - 390
     - 718
   * - 9,216 bytes
     - 314
     - 2,874
     - 5,410

With three classes low throughout and five at full rate, every changed count
is thus on the lanes within 17 G + 72 cycles, and that of a low class within
7 G + 42 cycles. A count that asked for a slot, as the count of a low class
whose credit may run out does, leaves sooner, and a refresh round adds offers
but does not change the bound, because the classes it offers take their turn
with the changed ones. The bounds assume that no NACK is sent during the wait.
No queued message is placed in the eight slot beats of a NACK, so each NACK adds
up to 9 cycles (8 beats at 136/125 cycles a beat).

Debt
~~~~

The MAC rate stays at 400 Gb/s as long as the forced slot beats add less debt
than the IDLE words pay. Only NACK, INIT, INIT_ACK and the count of a low class
force slots. A count forces none
while 16 or more slot words are owed, and a resent NACK waits until fewer are
owed. On a one-way link with an outstanding NACK the resends therefore add 32
words only when the slot debt is under 16 words, and they never take it past 47
words.

The figures below are for 9,216-byte frames (F = 78.5 cycles, 0.5 IDLE words a
frame) at N = 8,192, with a message waiting throughout, as under credit
traffic. A marker period then holds 568 frames (8,192 x 5.44/78.5), so the
markers add 0.028 words a frame. The debt is paid with one IDLE word in four
(0.125 words a frame) while the two debts together are 16 words or less and
with one in two (0.25 words a frame) above that, and the marker debt is paid
first. A forced slot beat adds four words, which such frames pay back in 41
frames (0.097 words a frame at one in four, after the markers).

A NACK forces eight slot beats, 32 words. The slot debt before it can be up to
19 words (15 words and a credit slot that asked just before the limit). It
then falls below 16 words after at most 140 frames at one in two (35 words at
0.25), 64 frames for a marker beat that falls in that time (16 words paid
first) and 8 frames for the last word at one in four, 212 frames or about
16,600 cycles. Urgent counts force no slot during that time. From a slot debt
of zero and without a marker beat it takes 72 frames, about 5,650 cycles.

At N = 1,024 a marker period holds 71 frames, and the markers take 0.226 words
a frame, nearly all of the 0.25 that one IDLE word in two pays. The slot debt
then falls by about 0.025 words a frame while it is 16 words or more, about
110,000 cycles for the 35 words above, and below 16 words it is paid only while
the marker debt keeps the total above 16 words, so it stays close to 16 words.
The figures above hold only at the product marker period.

Faults
------

While its receiver is not aligned a port sends FAULT words with the remote fault
code in place of the whole stream. While it receives remote fault, it sends IDLE
words only and holds the client TX bus. The MAC keeps the frames it holds while
fault or IDLE words are sent, and sends every frame that has not started on the
line whole once the fault ends, unless the retry mode changed while the link was
down (retry and credit protocol, Changing the mode). A port raises local fault while its lanes are
not locked, reordered and deskewed, and after that until its descrambler has
been seeded by a marker codeword. Without the second condition the partner could
send for up to one marker period before the receiver can decode anything.

A frame that is open on the line when the first beat of fault or IDLE words goes
out is cut there and not continued. Word 0 of that beat is an ERROR word in place
of its first FAULT or IDLE word, and the partner's receiver ends the frame there.
The ERROR word is needed because a receiver keeps a frame open through IDLE
words, and its clock crossing through FAULT words too, so without it the frame
would stay open until the next START. A receiver that has no frame open ignores
the ERROR word. The MAC still delivers the rest of the cut frame, and the PCS
sends IDLE words in place of its data words and its closing word (TERM, ERROR,
or the ABORT that the retry unit adds at a link drop), so that no word of it
follows the fault. The cut frame is counted in TX DROP_LINK_DOWN.

Fixed latencies
---------------

Every stage moves one beat or one line a cycle with a fixed latency. The
transmit request loop is fixed at 7 cycles: the encoder asks for each beat 7
cycles before it needs it. The receiver's FEC path is fixed as follows, where E
is the cycle in which a codeword's last symbol enters the syndrome unit.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Syndromes ready
     - E + 2
   * - Key equation solved
     - E + 18
   * - Chien search and error values done
     - E + 26
   * - A line leaves the codeword buffer
     - 32 cycles after it entered

The codeword buffer is a constant delay, so a codeword with 15 errors and an
uncorrectable codeword leave exactly when a clean one does.

The decoder units also build at 20 symbols a cycle for layout, where a codeword
arrives every 27.2 cycles. The key-equation solver then has one engine of two
iterations a cycle instead of three, and still answers 16 cycles after the
syndromes. The Chien search and Forney stage test 32 positions a cycle in 17
cycles instead of 136 in 4, so the verdict comes at E + 38 instead of E + 25,
and the codeword buffer delay is 76 lines instead of 32. Each width has one
latency for every codeword, whatever its error count.

The RX latency of a codeword is counted in core cycles from the cycle in which
its last bit is on the latest RX lane to the cycle in which its last frame byte
is on the client RX bus. It is at most 56 cycles with the FEC and at most 24
cycles in bypass. With the FEC it is the same for 0 to 15 errors and for an
uncorrectable codeword at each codeword phase and byte position, when both
clocks are equal and in fixed phase. With a clock offset the crossing can add
one core cycle, and no other variation is allowed.

A byte that is not the last of its frame leaves the bus only with the next word
of its frame, so its latency also depends on what follows it. Latencies are
therefore compared only between codewords that agree in phase, in the position
of the last byte, in whether a marker codeword follows and in whether the frame
ends in the codeword. A bus cycle carries at most two frame starts, two frame
ends and eight segments, and a segment that waits behind other frames for that
reason is not compared.

An uncorrectable codeword delivers no byte. Its latency sample is taken in the
cycle in which the frame that it cuts ends with poisoned status on the client
bus. That end appears when the codeword's first data beat reaches the client
bus, so the sample is compared with clean codewords whose first data beat holds
the end word of a frame, at the same phase.

In bypass the syndrome verdict of a codeword reaches the core side up to three
cycles after the codeword's first beat. The MAC holds every bypass beat for two
cycles and classifies its words in a third before it applies the verdict, so the
verdict is known before any word of the codeword is delineated and every block
of a codeword with a nonzero syndrome is poisoned. The hold is included in the
bypass latency above. The PCS receiver takes remote fault and the INVALID_BLOCK
and MSG_DROP counts of a bypass beat five cycles after it decodes the beat, and
takes none from a codeword with a nonzero syndrome.

Bypass switch
-------------

A change of the bypass bit (CTRL.BYPASS) takes effect when the next marker
codeword reaches the decoder input. The decoder then takes its lines from the
other tap, and the two taps are 31 lines apart, so the RX latency steps by about
that much. The scrambler is seeded again by the marker codeword, so the first
beat after the switch is decoded correctly in either direction.

Going into bypass, the decoder drops the beats that are still in the codeword
buffer and sends one poisoned beat in their place. Let the marker codeword of
the switch start at stream symbol S, which is carried in cycle L = floor(S/100).
Every beat of an earlier codeword whose last symbol lies in cycles L-31 to L is
dropped, so the dropped beats cover every symbol from stream symbol 100(L-31) to
S-1 and the start of the first dropped beat. That is about 3,600 bytes of frame
data. These beats cannot be sent later, because the decoder already sends a beat
in almost every cycle at full line rate. The outcome depends on what the dropped
beats carry:

* The frame that is open after the last beat sent before them ends poisoned at
  the stand-in beat. Any of its words after the switch have no START, so the MAC
  discards them. If no frame is open there, no frame is poisoned.
* A frame whose START word lies in a dropped beat is lost.
* Every other frame arrives as it would without the switch.

To switch without losing frames, switch while the partner does not send, or
with retry on, which resends a lost frame as it does one lost to an
uncorrectable codeword.

Going back to the FEC, nothing is dropped and no beat is poisoned. The decoder
ends the codeword before the marker codeword from the raw tap and sends no beat
until the marker codeword leaves the codeword buffer. With the marker beat, which
carries no data, that is a gap of about 32 cycles inside the frame in progress. The clock crossing keeps a frame open over
a gap of up to 47 cycles and closes it with a poisoned beat after 48, so the
frame arrives whole.

A bypass bit written in the first cycle after a reset takes effect at the first
marker codeword after lock. Nothing is dropped there, because no beat is decoded
before that codeword seeds the scrambler.

Clock crossing
--------------

The RX beats cross from ``clk_rx`` to ``clk_core`` through a FIFO of eight beats
with Gray-coded pointers, and NACKs, uncorrectable flags and bypass verdicts cross
in order through a message FIFO of eight entries with the same pointer pair. The
read side takes a beat whenever the FIFO holds one. While the write side sees six
or more beats in the FIFO, it deletes idle beats between frames. The PCS marks a
beat of IDLE words alone with a flag in its output register, and the write side
deletes by that flag rather than by comparing the beat. Status levels
cross through two-flop synchronizers, the RX counters through a request and
acknowledge snapshot, and the RX-domain configuration the same way in the other
direction.

Each domain also carries the reset of the other domain, through a reset
synchronizer that asserts at once and releases on the second rising edge of its
own clock. The crossing logic of each side is reset by either reset, so a reset of
one domain stops both sides of the crossing at once, before the other side can
see a pointer move. The table gives what each reset does to the crossing.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Part
     - RX reset
     - Core reset
   * - Beat and message FIFOs
     - Both pointers return to zero and both sides stop at once. Beats and
       messages in flight are dropped.
     - Same as for an RX reset.
   * - Frame open on the core side
     - Ended with an error beat.
     - Cleared with the core domain. No error beat.
   * - Status levels, faults and crossing errors
     - Read as zero at once, with local fault raised, and follow the RX domain
       again after the crossing restarts.
     - Cleared with the core domain, and follow the RX domain two core cycles
       after the reset ends.
   * - RX counter copy
     - Zero at once. The next snapshot carries the counts from zero.
     - Zero, then the next snapshot of the running RX counts.
   * - RX-domain configuration
     - Reset value until the next copy from the core domain.
     - Kept. The register values are taken again after the tenth core clock
       edge from the end of the reset (interface description, Core reset
       alone).

After a reset the read side leaves reset first and raises a ready flag. The write
side starts when it sees that flag through a synchronizer, and the read side runs
when it sees the write side running. Both sides therefore restart from equal,
empty pointers, and no entry written before the reset can be read. Beats and
messages offered in the first three RX cycles after the later reset ends are
dropped, and every one offered from the seventh RX cycle on is taken. A frame cut
by the restart reaches the MAC without its START word and is not delivered.

Note that a pointer cleared by a reset needs two clock edges to pass a
synchronizer. The two assertion paths of each reset, into its own domain and into
the reset synchronizer of the other domain, must therefore arrive within one clock
cycle of each other.

Time stamps
-----------

The TX stamp of a frame is the time counter value of the core cycle in which the
first bit of the symbol holding the header bit of the block that contains its
START word leaves on the TX lanes. The RX stamp is the time counter value of the
core cycle that comes k cycles after the one in which the lane word holding the
first bit of that symbol arrived on its own RX lane, where k is the skew of that
lane in whole cycles. The skew of a lane is the number of bits by which its
codeword share starts ahead of the share on the latest lane (the lane whose
share starts last), rounded to the nearest whole cycle of 125 bits. A lead of up
to 62 bits therefore counts as phase and adds nothing, because the receiver
cannot tell the sender's lane phase from skew. With the lanes in phase, or with
lanes 4 to 7 five bits behind lanes 0 to 3 as this port sends them, every lane
has a skew of 0. A symbol split across two lane words is stamped by the word
that holds its first bit. The RX stamp is exact when both clocks are equal and
in fixed phase. Otherwise the clock crossing makes it uncertain by one core
cycle. The time counter section of the interface description gives the two cases
in which the counter is reprogrammed while a frame is on its way (a
``TIME_INCR`` write and a load), and no other tolerance applies.
