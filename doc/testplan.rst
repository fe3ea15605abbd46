Top-level test plan
===================

The top-level testbench links two ``bd_port`` instances, A and B, back to back
and checks everything at the ports: the client buses, the lanes and the APB
registers. It is written from the line format specification and the interface
description only. Expected values come from a transaction-level model in C, from
zlib's CRC-32, from reedsolo and from tshark, never from the design.

You run the CI set with ``make test-top``. One test runs with
``make test-top TEST=rx_latency``, and a test can take options after an ``@``
(``TEST=bringup@ppm=-200``). Build output goes to ``build/top/`` and the logs of
each target to ``build/top/<target>/``. Every target ends with a line
``N passed, N failed`` and exits non-zero on any failure.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - What it does
   * - Testbench top
     - ``dv/top/bd_top_tb.sv``
     - Clocks, resets, the two ports, checks and the closing summary
   * - Tests
     - ``dv/top/bd_top_tests.svh``
     - One task per test, selected with ``+test=``
   * - Retry, credit and counter tests
     - ``dv/top/bd_top_tests_retry.svh``
     - Retry and credit setup, the tests of use cases 2 and 3 and the counter
       comparison
   * - Credit client and class driver
     - ``dv/top/bd_top_credit.svh``
     - Charges, holds and releases credit units and checks the credit invariant
       every cycle; TX driver with a queue per class
   * - Register access
     - ``dv/top/bd_top_regs.svh``
     - The register fields the tests use, from ``rtl/include/bd_regs.vh``
   * - Client driver and monitor, APB master
     - ``dv/top/bd_top_pkg.sv``
     - Segmented TX bus at minimum gap or with idle cycles, RX bus monitor
   * - Channel model
     - ``dv/top/bd_top_channel.sv``
     - Per-lane skew, bit offset, lane permutation and raw bit flips
   * - Bound observer
     - ``dv/top/bd_top_observer.sv``, ``dv/top/bd_top_bind.sv``
     - Sends every decoded codeword to the reedsolo server
   * - Transaction-level model
     - ``dv/model/bd_model.c``, ``dv/model/bd_rs.c``
     - Codeword damage, line decoding, frame prediction, scoreboard, latency
   * - Reedsolo link
     - ``dv/model/bd_obs.c``, ``dv/scripts/bd_rs_server.py``
     - Non-blocking TCP link on 127.0.0.1 to one Python process
   * - Traffic
     - ``dv/scripts/bd_make_traffic.py``, ``dv/tests/cases/*.pcap``
     - scapy-built client frames (60, 9,212 and mixed sizes, without FCS)
   * - Capture check
     - ``dv/scripts/bd_pcap_check.py``
     - tshark dissection of the RX client capture of each port
   * - Runner
     - ``dv/scripts/bd_top_run.py``, ``dv/top/test.mk``
     - Starts the server, runs the tests in parallel, stops the server by its
       process id

Each RX clock is the partner's core clock. The A-to-B channel runs on A's clock
and the B-to-A channel on B's, so a channel needs no crossing. B's clock can be
offset from A's with ``+ppm=N``.

The channel first passes each TX cycle through the model, which finds the
codeword boundary from the first alignment marker on each lane and from then on
places symbol errors by codeword: random positions, bursts, parity symbols only,
one lane, the first beat, three all-zero codewords, or a crafted error that is
itself a codeword (so the FEC cannot see it and the frame ends with an FCS
error). The channel then delays each lane by whole cycles plus a bit offset and
permutes the lanes. Raw bit flips for the PRBS test are added in the channel.

To look at the raw TX lanes, set the environment variable ``BD_MODEL_DUMP`` to
a number of cycles. The model then prints that many lane words of each
direction, lane 0 first, each as 125 bits in hexadecimal with bit 0 the earliest.

Model
-----

The model destripes A's TX lanes, removes the line mask, checks every TX
codeword against its own RS(544,514) encoder, descrambles, decodes the blocks
and rebuilds the frames on the line. It then:

* compares every line frame with the client frame it came from, after padding
  and a zlib CRC-32 (class, bytes, error ending),
* decodes what the partner receives with its own decoder to decide which
  codewords are corrected and which are uncorrectable, and counts corrected
  codewords, uncorrectable codewords and corrected symbols per lane,
* predicts every frame the partner client receives, with its bytes, class and
  status: OK, FCS error, poisoned when any of its words is in an uncorrectable
  codeword, error for an ERROR ending,
* measures the RX latency of every codeword whose last frame byte is delivered,
  from the cycle in which the codeword's last bit is on the partner's latest
  lane to the cycle in which that byte is on the client bus, and of every
  uncorrectable codeword at the poisoned end of the frame that it cuts, as the
  line format specification (Fixed latencies) defines the sample,
* measures the TX latency of every frame, from the cycle its first segment is
  accepted to the cycle its first byte leaves on the lanes and to the first
  cycle of the symbol that holds the header bit of its START block. With retry
  on only the second is measured, on the first send of each client frame, and
  replayed STARTs are counted apart,
* checks time stamps against the cycle in which the first bit of the symbol
  holding the START block header leaves or arrives on the lanes.

With retry on, the model also follows the retry and credit protocol on the
lines. It reads the sequence number and replay count of every START word, the
ABORT words and every MSG word, and keeps both ends of each direction:

* The sender side maps every START to its client frame. A START that carries the
  sender's next new number is the next client frame, and any other START must lie
  inside the window and replays the client frame of its number. After an INIT
  with a new epoch the first frame must carry number 0, and the first new frame
  is found by its content among the client frames, because a sender discards
  what it held at a drop.
* The receiver side keeps the expected number E and decides every START as the
  retry and credit protocol description does: accept, future frame or
  duplicate. An accepted frame advances E when it ends with TERM and a good FCS,
  or with ERROR. Duplicates and future frames must never reach the client, an
  accepted frame that ends corrupted or with ABORT must be delivered with RETRY
  status, and a damaged frame may also be lost.
* Every frame delivered with status OK or error must be the next client frame.
  Only across a link drop may client frames be skipped, and they are counted.
* NACK words are grouped by loss-event number. The NACK latency runs from each
  uncorrectable flag (``bd_cdc_uncorr`` of the receiving port) to the next NACK
  with a new loss-event number on that port's TX lanes. The replay latency runs
  from the arrival of the first NACK copy that is free of channel errors at the
  sender's latest lane to the next START of the NACKed number on the sender's TX
  lanes. A rewind is a START whose number does not follow the previous one.
* The released count of every class in the ACK_CREDIT words of the return line
  is kept, and words lost in uncorrectable codewords are counted.
* TX and RX statistics are counted as the interface description defines the
  register banks, from the client frames sent and the frames delivered.

A delivered frame with status OK must equal the next undamaged line frame. A
damaged frame may be lost or delivered with poisoned status, never as OK. A
damaged frame can end poisoned before the transmitter has sent its last word, so
the model counts such a delivery against the frame still on the line, and a
second part of the same frame is an error. While a test resets a domain or kills
a line, frames on the line may be lost or end with any bad status, but no frame
may be delivered as OK with wrong bytes. A transmitter that loses its link sends
every accepted frame that has not yet started on the line whole after the fault.
A frame that fault or IDLE words cut on the line is not continued. The rest of
it is dropped, and it is counted once in TX DROP_LINK_DOWN. A frame that starts
while the link is down is dropped whole and counted there too. A beat that waits
at the MAC input is judged by the link state of the cycle in which the client
bus took it. A core reset stops the TX stream, but the lanes can still finish
the codeword in flight, so the model reads on until the first word on the lanes
that is not a codeword. A sender whose core was reset, or whose port receives
fault words, owes no replay for a NACK until its next INIT, and a START it sends
in that time belongs to no session.

A bypass switch is predicted exactly. The observer passes the first marker
codeword that reaches B's decoder input after the bypass bit changes to the
model, which finds it on the line by its content. Going into bypass, the model
drops every beat of an earlier codeword whose last symbol lies in the 32 line
cycles that end with the one carrying the marker's first symbol, with line
cycles counted on the TX lanes. A frame whose START lies in a dropped beat must
be lost, the frame open before the dropped beats must end poisoned with only
the bytes before them, and every other frame must arrive unchanged. With retry
on, the model's receiver side does not see the dropped frames, so the frames
after them are future frames until the replay. Every frame end must show the
latency of the old mode (more than 24 cycles with the FEC) if its codeword lies
before the switch marker, and that of the new mode otherwise.

For RX DROP_LINK_DOWN the model marks every frame that fault words cut on the
line and every START it sees between fault words and the next INIT. With retry
on each such frame counts once, and a cut frame that reaches the client must
end with status 5. With retry off a cut frame counts if it is delivered with
status 5.

The tests ``cut_relock``, ``cut_relock_retry``, ``cut_relock_retry_off`` and
``held_remote`` also have the model follow each TX line word by word, apart from
its frame parse, together with the link state of the sending port as its
registers show it. It finds each frame on the line among the client frames by
its bytes and FCS, so that a frame sent again after a cut is found too. A line
fails when a data, TERM, ERROR or ABORT word stands outside a frame, when a
frame goes on after the FAULT or IDLE words that cut it, or when a frame matches
no client frame. Where a test settles the account, every client frame must be
whole on the line exactly once, cut there, or started while the link was down.
TX DROP_LINK_DOWN must equal the sum of the last two. No fixed delay is given
from the link state in the registers to the MAC, so a frame that starts within 8
cycles of a change may be either sent or dropped.

Reedsolo check
--------------

The observer is bound into every ``bd_fcor``. It collects the received symbols
of each codeword from the codeword buffer output (``bd_fsyn_dly_*``) and from
the raw tap that feeds the decoder (``bd_fsyn_raw_*``), and the decoded beats
with their poison and bypass flags (``bd_fcor_beat*``) and the bypass verdict
(``bd_fcor_byp_*``). Every codeword is numbered in its own stream by its place
after the last marker codeword. A decoded codeword is paired with the latest
received codeword of its mode (the buffer output with the FEC, the raw tap in
bypass) that has the same place and started no later than the decoded one.
Because a decoded codeword trails its received copy by less than one marker
period, no other codeword fits the rule, even when the line repeats itself every
marker period, as a stream of fault words does after a reset of the partner. A
decoded codeword without a partner, and a received codeword that the decoder
skipped in the same mode, count as realigned. A bypass verdict belongs to the
latest bypass codeword whose first beat has been seen. Pairing needs no pause
at a bypass switch. It starts again 200 cycles after a test breaks a line on
purpose, and after a reset of the decoder at the first marker codeword.
The observer also prints the longest time from a received codeword's start to
its decoded first beat, for each tap. The suite fails when more than one codeword
in twenty is realigned. The simulation never waits. The server decodes each
codeword with
``RSCodec(nsym=30, nsize=544, c_exp=10, prim=0x46F, generator=2, fcr=1)`` in a
pool of worker processes and reports a mismatch when a correctable codeword is
poisoned or corrected wrongly, or an uncorrectable one is not poisoned. In
bypass it checks that the data passes unchanged and that the verdict equals
"syndromes not all zero". Codewords with all-zero syndromes are screened with a
table-driven syndrome check before reedsolo is called. A mismatch names the
decoder cycle of the pair, and a bypass data mismatch also names the differing
symbols and beats and any whole-beat shift under which the beats agree. The
observer prints each bypass change and each restart of its pairing with the
same cycle count. At the end of the test the testbench waits for the server's
count and fails when any codeword is unchecked or mismatched.

Cover points
------------

Each cover point is an SVA cover property or a covergroup in a bound checker:
``dv/top/bd_top_cover.sv`` is bound into every ``bd_port``,
``dv/fcor/bd_fcor_cover.sv`` into ``bd_fcor_forney`` and
``dv/llr/bd_llr_cover.sv`` into ``bd_llr_tx``, so the last two also count in the
``fcor`` and ``llr`` unit tests. Every test simulator is built with
``--coverage-user``, and ``make coverage`` reads the counts from the merged
coverage data of the last ``make test`` or ``make ci``. It fails on a point
that was never hit unless ``dv/known_issues.txt`` lists it as
``cover-<point>``. The model still counts the latency classes, losses and retry
events that the tests check.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Property or covergroup
   * - Codewords with 0 to 15 located errors, uncorrectable codewords
     - ``cg_codeword_errors`` (16 bins), ``cg_corrected`` (1 to 15 corrected
       symbols), ``cp_uncorrectable``
   * - All 25 codeword phases
     - ``cg_codeword_phase``, the start position of each codeword in the
       decoder line (0 to 96 in steps of 4)
   * - 15 errors all in parity symbols, 15 errors all on one lane
     - ``cp_parity_only_15`` (every Chien root at symbol 514 or later),
       ``cp_one_lane_15``
   * - Marker codewords with 15 errors
     - ``cp_marker_15_errors``
   * - Late lane at 32 cycles of skew, skew past the limit
     - ``cp_skew_max``, ``cp_skew_over``
   * - A marker in the last cycle of a codeword at maximum skew
     - ``cp_marker_last_cycle_max_skew``: a marker codeword starts in the line
       that ends the codeword before it, with the skew register at 32
   * - Two frames ending in one cycle, both with FCS errors
     - ``cp_fcs_pair`` on the client bus
   * - Damaged frame delivered poisoned
     - ``cp_poisoned_delivered``
   * - Each clock domain reset alone in traffic
     - ``cp_reset_core_alone``, ``cp_reset_rx_alone``
   * - Bypass switched on and off under traffic
     - ``cp_bypass_on_in_traffic``, ``cp_bypass_off_in_traffic``
   * - Link taken down with a frame open on the client RX bus
     - the tests ``link_down`` and ``link_down_retry``, which check the count
   * - Duplicate, future frame, RETRY end, ABORT, rewind, sequence wrap
     - ``cp_duplicate``, ``cp_future``, ``cp_retry_end``, ``cp_abort``,
       ``cp_rewind``, ``cp_sequence_wrap`` (a START numbered 0 after one
       numbered 4,095)
   * - NACK sent and taken, replayed copy lost again
     - ``cp_nack_sent``, ``cp_nack_taken``, ``cp_replay_lost_again``
   * - A NACK at sequence wrap with the replay buffer full
     - ``cp_nack_wrap_full``: a NACK taken while the frames waiting for an ACK
       straddle the wrap and the buffer or window has no room, with
       ``cp_nack_wrapped``, ``cp_nack_buffer_full`` and
       ``cp_nack_window_full`` for its parts
   * - A credit update lost in an uncorrectable codeword
     - ``cp_credit_lost_uncorrectable``: an ACK and credit message word in a
       poisoned block at the MAC receiver input
   * - Class gated, class reopened
     - ``cp_class_gated``, ``cp_class_reopened``
   * - Core reset with a frame open and frames held by the client
     - ``cp_core_reset_open``, ``cp_core_reset_held``,
       ``cp_core_reset_open_held``
   * - Stamp pair of a replayed copy
     - ``cp_tx_stamp_replay``, ``cp_rx_stamp_replay``

The first NACK copy hit and all copies of a codeword hit are counted by the
model only, because no port of the receiver tells the copies apart.

Tests
-----

The marker period register is set to 4 codewords, except where a lane is 32
cycles late. The specification resolves that skew only from N = 16 upward, so
``bringup``, ``marker_max_skew`` and ``skew_over`` use N = 16. The throughput
tests keep the product period of 8,192 codewords, and ``throughput_64`` also
runs at N = 16 with ``@period=4``. After the link comes up every test waits one
marker period before it sends traffic, because a receiver descrambles nothing
until it has seen a marker after lock.

Every test runs from random initial state (``+verilator+rand+reset+2``) with
assertions on, has a cycle watchdog, prints its progress and every measured
figure with the limit it is held to and the make target that measured it, and
checks the delivered frames of both directions, the TX line format, the tshark
dissection of both RX captures and the reedsolo verdicts. The resets start
released and are asserted a quarter cycle after a clock edge, so that every
flip-flop sees a reset edge and the client bus is never sampled in the same
step in which a reset changes. The ``tx_ready`` check ignores the first clock
edge after time zero, because a simulated flip-flop keeps its random start value
until then.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and limits
   * - ``rx_latency``
     - Mixed sizes both ways; A to B every codeword 0 to 16 random symbol errors;
       then A to B again with B's clock 200 ppm slow
     - RX latency at most 56 cycles; at equal clocks the same for 0 to 15 errors
       and uncorrectable in every latency group, with the offset within one
       cycle; decoder counters of B equal the model
   * - ``bypass_latency``
     - FEC bypass in both ports; 1 or 2 errors in the first beat of every 7th
       codeword, then one error in the first beat of one or two codewords inside
       jumbo frames
     - Latency at most 24 cycles; every frame that touches a codeword with a
       detected error poisoned, no other frame lost or damaged (DR-08)
   * - ``bypass_fault_word``
     - N = 256, B's receiver in bypass, mixed frames A to B; ten FAULT words
       with the remote fault code written into codewords that then get one
       symbol error in beat 0, and ten made from an IDLE or TERM 0 word by one
       symbol error
     - B's LINK_STATUS.REMOTE_FAULT and IRQ_STATUS.REMOTE_FAULT stay clear, no
       frame at B ends with status 5, B's RX DROP_LINK_DOWN unchanged, and the
       frames over the FAULT words delivered poisoned
   * - ``throughput_64``, ``throughput_jumbo``, ``throughput_mixed``
     - Product marker period, minimum gap both ways
     - MAC rate (length plus 20 bytes a frame) at least 400 Gb/s on both TX
       lines over one whole marker period (DR-09); client bus rates printed
   * - ``throughput_64@period=4,window=8000``
     - N = 16, minimum-size frames at minimum gap both ways
     - MAC rate at least 400 Gb/s on both TX lines over 91 marker periods, so
       every marker beat must be paid from IDLE words
   * - ``tx_latency``
     - Sparse traffic both ways
     - Client to lanes at most 24 cycles
   * - ``txlat_full``
     - Retry and credits off, N = 16 (``@period=`` changes it); both clients at
       full rate with 64-byte frames and then mixed frames, so every START
       waits behind a full MAC word buffer and some wait through a marker beat
     - TX latency measured on more than 8,000 frames of each line, at most 24
       cycles on both lines, and the START header figures agree with the first
       byte figures
   * - ``txlat_nack``
     - Retry on, credits off, N = 16; B's client at full rate with 64-byte and
       then mixed frames while a codeword of A's line is lost every 234 cycles,
       so B's NACK stays outstanding and is resent every 128 cycles; then A's
       client at full rate too, with a codeword lost every 484 cycles
     - TX latency of every first send at most 24 cycles on B's line, with at
       least 1,000 frames taken within 8 beats of a NACK slot request
   * - ``bringup``
     - N = 16, B at +200 ppm, random lane order, skew to 32 cycles and bit
       offsets both ways, 0 to 15 errors a codeword
     - Lock, lane map register, skew register, traffic intact
   * - ``ppm``
     - B at -200 ppm; minimum-size frames at minimum gap both ways
     - No loss, crossing error flag clear (DR-10, DR-12)
   * - ``marker_max_skew``
     - N = 16, one lane exactly 32 cycles late in each direction
     - Lock and traffic intact
   * - ``skew_over``
     - N = 16, one lane 34 cycles late, then 32
     - Skew error reported and no alignment, then lock
   * - ``prbs``
     - PRBS31 from A to B; one raw bit flip every 37 cycles
     - B counts the flipped bits per lane
   * - ``inject``
     - A's own error injection, 8 symbols in every 4th codeword
     - Injected symbols as configured; B corrects them and counts them
   * - ``fault``
     - A to B line all zero for 400 codewords
     - B local fault, A remote fault, A holds its client bus, recovery
   * - ``drop_held``
     - N = 4, retry off; 64-byte frames back to back A to B, mixed frames B to
       A; B's RX domain reset for 40 cycles eight times, at a different moment
       each time, so that remote fault reaches A while A's MAC holds words
     - A sees remote fault and the link returns after every reset, A's MAC
       holds words at least once as the fault arrives, and every frame that A's
       client handed over reaches A's line or is counted once in A's TX
       DROP_LINK_DOWN
   * - ``held_remote``
     - N = 4, retry off, B locks on one good marker; A's client sends 60-byte
       frames back to back, two whole frames a beat, while B's RX domain is
       reset 16 times for 2 to 20 cycles at random moments, so that A receives
       remote fault for about 60 to 120 cycles each time
     - A sees remote fault and the link returns after every reset. A's line
       passes the cut checks of the model with the account settled, no frame
       is dropped at A's MAC input, and A's TX DROP_LINK_DOWN counts exactly
       the frames cut on the line
   * - ``cut_relock``
     - N = 16, retry off, lock-bad count 2; both clients send frames of 60 to
       2,060 bytes on random classes back to back. Six times the lane number in
       B's markers on one lane is spoiled until A loses lock on that lane, so
       that A sends FAULT words and B IDLE words, and good markers follow until
       the link is back
     - Both lines pass the cut checks of the model with the account settled.
       Every frame whole on A's line reaches B's client exactly once, with
       status OK, or with status 5 if it was open on B's client bus as B's link
       fell
   * - ``relock_errors``
     - N = 16, lock-bad count 2; five rounds in which A's marker codewords are
       spoiled until every lane of B loses lock, then B relocks without an RX
       reset and A sends jumbo frames with 1 to 15 symbol errors in every third
       codeword
     - Every lane of B lost and the link back in each round, every frame after
       the relock as the model predicts, and B's CORR_CW, UNCORR_CW and
       CORR_SYM counters grown by the model's counts in each round
   * - ``uncorrectable``
     - 16 to 24 random errors in every 6th codeword A to B, bursts of 16 to 40
       B to A
     - Frames poisoned, none corrupted delivered as OK, counters
   * - ``fcs_pair``
     - Minimum-size frames; two crafted bit flips 84 bytes apart in every
       codeword
     - FCS-error status predicted exactly; two FCS-error ends in one cycle
   * - ``stuck_zero``
     - All lanes zero for three codewords in a jumbo frame
     - The frame is not delivered as OK
   * - ``reset_core_a``, ``reset_rx_a``, ``reset_core_b``, ``reset_rx_b``
     - One domain reset alone in mid-traffic, APB read in the first cycle after
     - ``tx_ready`` low in reset, ID register read, recovery, traffic after it
   * - ``bypass_switch``
     - B's receiver switched into bypass and back in jumbo traffic at N = 4 to
       256; from N = 8 on the period changes through a reset of both ports and
       B's first register access after it writes the bypass on (DR-04)
     - Going into bypass exactly the frames whose START lies in the dropped
       beats are lost and the frame open before them ends poisoned; going back
       nothing is lost or poisoned; no other frame lost or damaged; the
       latency steps at the switch marker codeword
   * - ``bypass_switch_retry``
     - As ``bypass_switch`` with retry on
     - Every client frame delivered once and in order, the cut frames
       replayed, the latency step as above
   * - ``markers_15``
     - 15 errors in every codeword including markers (DR-11)
     - Lock kept, every frame delivered, counters
   * - ``timestamps``
     - Every frame stamped, frames at all codeword phases (DR-13)
     - RX and TX stamps exact to the cycle at equal clocks
   * - ``timestamps_incr``
     - TIME_INCR written five times and the counter loaded once on each port
       while frames flow both ways
     - TIME_NOW and every TX stamp exact against the counter model, RX stamps
       exact from t+8 for frames that arrived after the write, and within k
       changes of increment for the others
   * - ``timestamps_phase``
     - N = 16, retry off, every frame A to B stamped, 64 to 200 bytes on the
       line. The link comes up with A's lanes in phase at B's receiver (the
       model finds A's codeword shares while the line is dark, and the channel
       moves each lane into line). B then relocks without a reset, after
       spoiled markers, into eight other lane set-ups: in phase again, in phase
       with up to 30 cycles of skew, lanes 0 to 3 five bits behind, the lanes
       as A sends them, two sets of leads of 62, 63, 187 and 188 bits (either
       side of the rounding to whole cycles), and two of random skew, bit
       offsets and lane order
     - Every RX stamp at B equals the counter of the cycle in which the lane
       word holding the first bit of its header symbol arrived, later by that
       lane's skew in whole cycles. Every frame delivered OK has its stamp
       checked, header symbols of all eight lanes are stamped, split header
       symbols are seen on lanes 4 to 7 (and on lanes 0 to 3 in phase), and the
       leads measured at B equal those set
   * - ``timestamps_phase_retry``
     - As ``timestamps_phase`` with retry on, in phase and after one relock at
       a random phase, with 16 to 24 random errors in every 47th codeword A to B
     - The same stamp rule for replayed copies too, frames replayed, every
       frame once and in order

The throughput and credit rate tests decide the rate on the TX lanes of both
ports, where the model counts whole frames between marker codewords. Each frame
counts its length plus 20 bytes, and the window counts every line word, marker
beats included. The model runs the deficit idle count of the line format
specification and corrects for its value at both ends. It also keeps the marker
debt as the specification defines it: 16 words for each marker beat, less the
IDLE words that the deficit idle count asked for in a gap but that are missing
from it (a MSG word between frames stands for an IDLE word). The window starts
at the first START after a marker codeword and ends at the first START after
the marker that closes the last whole marker period in the test window (one
period at N = 8,192, 91 periods at N = 16) at which no more debt is owed than at
the start. Debt for earlier markers that was paid inside the window is added
back to its words. The rate is then exact, with no resolution, and it is 400
Gb/s exactly when every marker beat is paid and no IDLE word is added. A window
that never closes, because the debt keeps growing, fails the test. The client
bus rates are still printed, with their resolution of two beats, but they
decide nothing.

A marker beat can only be paid where the deficit idle count produces IDLE
words, about one for every two frames. At N = 16 a marker period of 1,280 words
holds enough of them only for short frames, so the rate with mixed or jumbo
frames is decided at N = 1,024 or above. ``throughput_mixed@period=4`` measured
396.303 Gb/s (8,672 bytes short over 92 periods), which is this limit of the
format at N = 16 and not a fault.

Latency samples are grouped before their spread is checked, because a byte can
wait on the client bus for reasons that have nothing to do with the decoder. A
byte that does not end its frame leaves with the next word of its frame, which
comes a beat slot later when a marker codeword follows, and a segment waits a
cycle when the bus already carries two frame starts, two ends or eight
segments. The model therefore groups samples by codeword phase (index mod 25),
byte position, marker codeword next and frame end in the codeword, and leaves
out of the groups a sample taken right after a full bus cycle. Grouping by phase
and byte position alone showed a spread of two cycles between clean codewords.
The error count is never part of a group, so the check still finds a latency
that depends on it. An uncorrectable codeword's sample is the poisoned end of the
frame that it cuts, grouped with clean frame ends in a first data beat.

The symbol that holds a block header bit can straddle two lane words. The first
bit of that symbol decides, so such a header is stamped by the lane word that
holds its first bit, and the model computes the stamp error against that cycle.

Retry, credit and counter tests
-------------------------------

These tests program both ports with retry on (and credits on where named),
ACK coalescing of 8 frames or 64 cycles, a replay timeout of 3,000 cycles, a NACK
resend time of 1,500 cycles and a refresh of 1,024 cycles, all longer than the
round trip of the testbench. They wait for the INIT and INIT_ACK of both
directions on the lines before they send. Every test checks, besides the common
checks, that each client frame reaches the partner exactly once and in order,
that every replayed START lies inside the window, and that every loss event with
frames to replay started a replay.

With credits on, a client model for each direction holds every frame delivered
with a status other than RETRY and releases its units after a delay per class.
Each cycle it releases every due frame of one class, up to 255 units, round
robin over classes, because minimum frames arrive at 1.4 a cycle. After a core reset of its port,
what it still holds counts as earlier frames, and ``cr_drained`` of a class rises
only after the release of its last earlier frame was presented. Every cycle it
checks, per class, that credits in flight (charged units less the released count
on the return line) plus credits held equal the buffer, with the flight made of
frames on the way, frames in the client's buffer and releases not yet reported,
each of them never negative and the client's buffer never above its size. Every
accepted start must find the class holding at least one maximum frame (36
units). The credit probe holds all releases and offers jumbo frames of every
class: a class with buffer B must admit floor(B/36) of them, or one less because
``tx_credit_ok`` may close a frame early to cover the starts it cannot see yet.
Credit granted twice shows as a frame more, and credit lost as two fewer.

The client follows the sessions on the lines. When a new INIT of its direction
has been answered by an INIT_ACK, and no received frame is open on the client
bus, it rebases as the retry and credit protocol description does: the charged
count restarts at 0, the released count becomes the released count less the
delivered count, and the delivered count becomes 0, so what the client still
holds stays in flight. A frame that the sender had open at the drop is not
refunded. A class is checked again, and may start a frame, only after its first
credit count that follows the INIT_ACK on the line. After a core reset of the
receiving port the client drops its held frames from the counts, because the
port restarts its own counts at 0.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and limits
   * - ``retry_uncorr``
     - 4,608 minimum-size and 128 mixed frames A to B, 256 mixed B to A;
       uncorrectable codewords every 31st A to B and 47th B to A, and a run of
       about four every 700 cycles A to B
     - Use case 2: exactly once and in order through single and runs of
       uncorrectable codewords and lost ACKs, sequence numbers wrapped, NACK
       latency at most 40 cycles and replay latency at most 48 cycles both ways
   * - ``dr01_nack_in_replay``
     - Jumbo frames; exactly one uncorrectable codeword inside a frame, and a
       second one 30 cycles after the first replayed START; NACK resend time 200
       cycles at B
     - Both codewords uncorrectable by the model and flagged at B, the second
       one inside a replayed frame, ABORT ends, exactly once, no rewind without
       a new loss event (DR-01)
   * - ``dr02_nack_errors``
     - One symbol error in word 1 of blocks 0 to 14 of every codeword B to A
       (where NACK copies stand), uncorrectable codewords A to B
     - Replay latency at most 48 cycles from the first clean copy, no second
       replay for one loss event (DR-02)
   * - ``nack_symbol``
     - As ``dr02_nack_errors`` with blocks 0 to 7 hit
     - The first NACK copy hit at least once, replay within 48 cycles of the
       first copy, no second replay (R6)
   * - ``lost_replay``
     - Jumbo frames; each replay that follows a loss is lost again, three times
     - Replayed copies lost again, a new loss event and replay within 48 cycles
       each time (R3)
   * - ``retry_stuck_zero``
     - Lanes A to B all zero for three codewords in a jumbo frame
     - The frame ends with RETRY and is replayed (R4)
   * - ``retry_stamps``
     - Every frame stamped, uncorrectable codewords every 23rd A to B
     - RX stamp replay count equal to the accepted copy's, a TX stamp of the
       same transmission for every RX stamp, RX less TX stamp constant within one
       cycle (R5)
   * - ``poison_no_retry``
     - Retry off, uncorrectable codewords A to B
     - Poisoned status, nothing replayed
   * - ``credit_rate_64``, ``credit_rate_mixed``, ``credit_rate_jumbo``
     - Credits on, 512 units a class, minimum gap over all eight classes both
       ways; N = 16 for minimum-size frames, N = 1,024 for mixed and jumbo
       frames
     - Use case 3: rate over whole marker periods at least 400 Gb/s each way,
       no start without credit, no overflow, the credit invariant every cycle
   * - ``credit_gated``
     - Class 3 buffer 80 units, its client releasing after 400 cycles; the
       other classes 512 units; per-class queues at A
     - Class 3 gated, the other classes open, rate at least 400 Gb/s
   * - ``dr03_lost_update``
     - N = 16; class 0 buffer 72 units filled by jumbo frames with releases
       held; the return line poisoned for 150 cycles while the client releases,
       and for 200 cycles as the last frame reaches B; refresh 400 cycles
     - Class 0 reopens within one refresh period plus 200 cycles, the link
       stays up, every frame acknowledged on the line, the lost last ACK causes
       no replay, the credit invariant every cycle (DR-03)
   * - ``credit_reset_core``
     - B's core reset while a frame is open on B's client bus and B's client
       holds class 1 frames; APB read in the first cycle after the reset
     - End mark with error status as the first RX beat, link and sessions back,
       no overflow, credit probe exact (DR-05, R2)
   * - ``credit_reset_rx``
     - B's RX reset alone in mid-traffic, as above
     - Link back, at most once across the drop, no overflow, credit probe exact
   * - ``link_down``, ``link_down_retry``
     - Retry off and on; the B-to-A line held at zero for 300 codewords while
       a jumbo frame from A is open on B's client bus, so that A's fault words
       cut A's next frame and take B's link down
     - RX DROP_LINK_DOWN of both ports equals the model's count, a cut frame
       ends with status 5 with retry on, link and sessions back
   * - ``link_down_cut``
     - Retry off, four link drops, each cutting a frame open on the client RX bus
     - Every cut frame ends with status 5, never OK and never left open, and RX
       DROP_LINK_DOWN agrees
   * - ``cut_relock_retry``
     - As ``cut_relock`` with retry on, credits off and lock-bad count 1, and
       new sessions after each relock
     - Both lines pass the cut checks of the model, so neither a cut frame nor
       the ABORT that ends it stands outside a frame ahead of the new INIT, and
       every frame once and in order after the link returns
   * - ``cut_relock_retry_off``
     - N = 16, retry on and credits off until A first loses lock as in
       ``cut_relock``. Once B receives remote fault, both ports clear
       CTRL.RETRY_EN while the link is down, and two more rounds follow with
       retry off
     - Both lines pass the cut checks of the model, so no frame of the retry
       session leaves in part, and every START after the link returns carries
       no ACK (ACK valid and ACK field zero)
   * - ``drop_both_retry``
     - Retry on, credits off, N = 16, frames of 60 to 2,059 bytes back to back
       both ways. Twelve rounds, each with its own seed, cut point and line
       delay of 0 to 90 cycles each way: both lines cut until both ports show
       local fault and restored 200 cycles later
     - Every START on a line ends with TERM, ERROR or ABORT or at FAULT words
       before the next START, both sessions return within the bound from
       LLR_NACK.RESEND and the line delay, traffic resumes, and every frame
       reaches the client at most once and in order, with every frame after
       the last drop delivered
   * - ``retry_off_down``
     - Retry on, frames of 60 to 1,560 bytes both ways, three rounds of both
       lines cut, CTRL.RETRY_EN cleared at both ports while they are cut, and
       the lines restored
     - After the return no ABORT and no part of a frame of the retry session
       is on either line, every START carries no ACK, no frame is delivered
       with RETRY status, and every frame sent in the new mode arrives whole
   * - ``nack_rate_short``
     - Retry on, credits off, N = 1,024, LLR_REPLAY.TIMEOUT at its maximum,
       LLR_NACK.RESEND 604. One uncorrectable codeword on A's idle line leaves
       B's NACK outstanding, so B resends it every 604 cycles, while B's client
       sends 60-byte frames over eight classes, then 61-byte frames, then 60 to
       67 bytes in turn
     - The MAC rate is 400 Gb/s in each phase, counted between STARTs at which
       no debt is owed (after four kept IDLE words in a row with no marker or
       slot beat since), the TX latency to the START header is at most 24
       cycles, and every frame arrives once and in order
   * - ``reset_phases_rx``, ``reset_phases_core``
     - Retry off, B's RX or core reset at 20 moments of mixed traffic (in a
       frame, between frames, in a marker beat, in an idle beat), B's clock
       150 ppm fast, APB access in the first cycle after each reset
     - Every frame from before an RX reset whose last segment is driven at
       core edge 2 or later ends with status 5, and every earlier end keeps
       its own status. After a core reset no tail of a frame is delivered,
       every frame is whole with its own status or ends with status 5, and A
       ends B's cut frames poisoned or with status 5. Every OK frame is exact
       and none is left open. ``reset_phases_rx`` then adds 100 RX resets at
       random points of back-to-back frames of 64 to 3,064 bytes
   * - ``reset_phases_rx_retry``, ``reset_phases_core_retry``
     - The same with retry on, and 12 random RX resets in
       ``reset_phases_rx_retry``
     - As above, and every frame once and in order after the link returns
   * - ``ack_round_trip``
     - Retry and credits on, 425 cycles of line delay each way, 9,216-byte
       frames both ways and then mixed frames
     - ACK age within LLR_ACK.TIME + G + 20 cycles, 400 Gb/s each way, the
       replay buffer never full
   * - ``credit_low_three``
     - Three classes with buffers under 288 units and busy clients, five at full
       rate, 9,216-byte frames the other way
     - Every changed count on the lanes within 17 message gaps and 24 cycles, a
       low class within 7 gaps, 400 Gb/s
   * - ``credit_bad_frames``
     - Credits on, N = 16, 216 units a class; on class 5, 40 frames of 253
       bytes marked with ``tx_err``, then 300 frames of 1 to 9,400 bytes that
       are marked bad or longer than 9,212 bytes or both
     - After B's client has released everything, B's released count reaches A
       on the line, the class holds its whole 216 units and A's
       ``tx_credit_ok[5]`` stays high in every idle cycle
   * - ``credit_enable_running``
     - Credits off, 600 units a class; 300 frames of 64 to 3,063 bytes on
       random classes, then CREDIT_EN set at both ports while B's client holds
       every frame and A's client offers 320 frames of 3,004 to 9,216 bytes
       until the gates stop them; then B's client releases
     - B never holds more than 600 units of a class, no client buffer
       overflow and B's CBF_OVERFLOW zero; after the release every frame sent
   * - ``drop_init``
     - N = 4, retry on, credits off; twelve times A's line falls quiet for 400
       cycles, B's RETRY_EN is written off and on, and A's client sends 64-byte
       frames back to back at once, so A's MAC is full when B's new INIT
       arrives
     - A sends an INIT with a new epoch after every drop, A's PCS places no
       START between its own INIT and the INIT_ACK, A's line matches the client
       frames, and every replayed START lies inside the window. B delivers
       every frame that the model expects and drops every frame that starts
       while its receive session is down. B's RX DROP_LINK_DOWN equals the
       number of those frames, and B counts no future frame and sends no NACK
   * - ``counters``
     - Retry on, every ninth frame A to B with a client error, uncorrectable
       codewords A to B, 0 to 15 errors a codeword B to A
     - Every TX and RX statistics counter of both ports and the decoder counters
       equal the model, and the unit event counters of both ports as listed
       below

``counters`` reads the unit event counters of both ports at the end and
compares them as follows. A port's TX events are taken from its own TX line and
its RX events from the partner's TX line.

.. list-table::
   :header-rows: 1

   * - Counter
     - Expected
   * - TX_ABORT
     - ABORT words on the line
   * - TX_DEBT_PAID
     - At most 16 for each marker codeword on the line (the model cannot tell a
       paid IDLE word from a missing filler word)
   * - TX_FILLER, RX_MSG_DROP
     - Printed only, because they depend on when the port's buffers run empty
       and on cycle boundaries that the line does not show
   * - TX_TS_LOST, RX_VERDICT_BAD, RX_OVERFLOW
     - Zero, because no stamp is requested, bypass is off and the client takes
       every beat
   * - TX_MSG_SENT
     - Between the MSG words on the line before the reads and 50 cycles after
       them, because the refresh keeps sending (the copies of one NACK count
       once)
   * - LLR_NACK_SENT, LLR_INIT
     - NACK and INIT words on the line, the copies of one NACK counted once
   * - TX_INJ_SYM
     - Symbols that differ from the model's own encoding of the line
   * - RX_RETRY
     - Frames delivered with RETRY status, as the model accepted them
   * - RX_EMPTY_FRAME
     - At least the undamaged line frames without a byte, and at most one more
       for each uncorrectable codeword, which can hold the first data word of a
       frame
   * - LLR_REPLAY
     - At least the rewinds on the line, because a replay that a NACK restarts
       in its second cycle sends no START, and equal to LLR_NACK_TAKEN plus
       LLR_TIMEOUT
   * - LLR_DUP
     - Frames the model's receiver finds duplicate
   * - LLR_FUTURE
     - Between half and all of the future frames the model's receiver finds,
       because the counter counts beats
   * - CBF_DROP, CBF_OVERFLOW
     - Starts without credit and buffer overflows seen by the credit client

Where the tests run
-------------------

The build compiles the generated C++ at ``-O1`` (``TOP_OPT_FAST``), with
``OPT_SLOW=-O0`` and the verilation and C++ compile spread over all cores. It
takes 5 to 12 minutes on an eight-core machine, depending on its load, against
20 minutes at ``-O2``. Assertions stay on and no trace is built. The targets
share one build, and the first target to start builds it while the others wait
on a lock.

.. list-table::
   :header-rows: 1

   * - Target
     - Tests
     - Why
   * - ``make test-top``
     - ``throughput_64@period=4,window=8000``, ``bringup@ppm=200``,
       ``ppm@ppm=-200``, the four reset tests, ``fault``, ``uncorrectable``,
       ``prbs``, ``marker_max_skew``, ``inject``, ``tx_latency``, ``skew_over``,
       ``markers_15``, ``fcs_pair``, ``stuck_zero``, ``poison_no_retry``
     - Run in CI. They cover use cases 1 to 4 at N = 4 or 16 and finish in 80
       to 110 seconds with five or six in parallel. With retry off, use case 2
       is covered as far as poisoning and the decoder counters.
   * - ``make test-top-long``
     - ``throughput_64``, ``throughput_jumbo``, ``throughput_mixed``,
       ``bypass_switch@max_period=13``
     - Not in CI. At N = 8,192 lock alone takes 89,000 to 134,000 cycles and a
       test runs up to 250,000 cycles, 10 to 15 minutes, which does not fit
       beside the rest of CI. The bypass switch at every marker period the
       register allows (N = 4 to 8,192) runs here, and ``make
       test-top-bypass_switch`` runs N = 4 to 256 in CI.
   * - ``make test-top-rx_latency``, ``make test-top-bypass_latency``,
       ``make test-top-bypass_switch``, ``make test-top-bypass_switch_retry``,
       ``make test-top-timestamps``, ``make test-top-timestamps_incr``,
       ``make test-top-timestamps_phase``,
       ``make test-top-timestamps_phase_retry``
     - One test each
     - Run in CI and listed in ``dv/known_issues.txt``, so that a known failure
       does not hide the result of ``make test-top``.
   * - ``make test-top-<test>`` for each retry, credit and counter test, and
       for ``txlat_full``, ``txlat_nack``, ``drop_held``, ``held_remote``,
       ``cut_relock``, ``relock_errors`` and ``bypass_fault_word``
     - One test each
     - A test joins ``make test-top`` once it passes. Until then it is listed in
       ``dv/known_issues.txt``.
   * - ``make test-top-retry-long``
     - ``credit_rate_mixed@period=13,window=45000``
     - Not in CI, for the same reason as ``make test-top-long``.

Every test keeps its cycle watchdog, and a test whose simulator does not finish
counts as failed. ``TOP_CI_TARGETS`` lists the targets that CI runs.

Results
-------

Each test prints its checks and measured figures as it runs and ends with its
pass or fail line. The figures of the release, each with the target that
measured it, are in the measured results of the README, and the targets that
fail for a known reason are listed in ``dv/known_issues.txt`` with the reason.

Test limits
-----------

.. list-table::
   :header-rows: 1

   * - Test
     - Limit
   * - ``bypass_switch``
     - Periods from N = 512 up run only in ``make test-top-long``.
   * - ``credit_reset_core``
     - The test writes B's RETRY_EN only after B's link is back, so B sends
       seven client frames with retry off, which A drops while its receive
       session is down, and the test allows that loss.


Retry unit testbench
--------------------

The retry unit has its own testbench, ``dv/llr/tb_llr.sv``, written from the
retry and credit protocol description and the interface description without
reading the unit's RTL. It drives every port of one ``bd_llr`` at full rate and
models both ends around it. On the TX side a client driver sends random frames of
1 to 9,212 bytes under the segment rules, and a partner receiver takes what the
unit sends toward the MAC, drops or poisons frames on a modelled line, and
answers with ACK and NACK words on the early and the corrected path. On the RX
side a partner sender produces MAC-format beats with sequence numbers, replay
counts, statuses and time stamps, replays on the unit's own NACKs and timeouts,
and loses, poisons or damages frames. A credit-unit stand-in offers counts and a
PCS stand-in takes messages with random back-pressure.

Expected values come from the reference model ``dv/llr/bd_llr_model.svh`` (the
receiver's sequence check, end-status mapping and loss events, and the sender's
ACK and NACK acceptance), applied to exactly what the unit sees at its inputs.
The testbench checks:

* every START toward the MAC against the next frame of the client, a replay
  target or a skip over acknowledged frames, with its replay count, class, stamp
  request and data, and every ABORT against a NACK or timeout,
* the window (2,047 frames) and the replay buffer (1,024 beats) at every client
  beat taken, and that ``tx_ready`` returns once both have room and no replay
  runs,
* every client RX beat one cycle after its MAC beat: starts, ends, data, class,
  status, stamps and their replay counts, with duplicates and future frames
  removed whole, and zero data in the other segments,
* end to end, that the partner receiver and the RX client see every frame
  exactly once and in order within a session,
* every message offered to the PCS: kind, fields, the NACK flag, a new
  loss-event number, ACK and NACK values that the receiver's expected number
  had, the credit half equal to the credit unit's candidate, urgency, and that
  every due ACK, NACK, INIT_ACK and credit count leaves within 8 cycles that are
  not stalled by the PCS,
* the replay start within 8 cycles of a NACK at the unit's input that the model
  acts on, and within 16 cycles of the model's replay timeout,
* the session, drop, init and event outputs against the model's counts, and the
  end mark as the first RX beat after every reset,
* with retry on, that no INIT is handed to the PCS while the MAC still holds
  beats of the session before. The MAC stand-in holds every beat or ABORT it
  takes for 12 cycles and keeps its empty input low meanwhile, and the test
  prints how many INITs were handed over within 20 cycles of the MAC
  emptying.

Every test starts from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``) with assertions on, including the designer's bound
checker ``dv/llr/bd_llr_checker.sv``. It has a cycle watchdog, prints a progress
line every 10,000 cycles, and ends with ``PASS llr <test>`` or ``FAIL llr
<test>``, a ``MEASURED`` line for the replay and NACK latencies and a ``cover``
line with the counts of the cover points below. Each core reset is asserted and
released a quarter cycle after a clock edge, and the first cycle after it carries
a client beat, the partner's INIT and, in the reset tests, the tail of a frame
that was in flight across the reset. The testbench holds ``rst_first`` high from
the release to the next edge, as the port's reset synchronizer does.

You run every test with ``make test-llr`` and one with ``make
test-llr-<test>``. The tests use seed 3, and ``rand<N>`` uses seed N. Add
``+trace`` to the simulator command line printed in ``build/llr/<test>.log`` to
see every message, START, ABORT and due message.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Test
     - Stimulus
     - Covers
   * - ``basic``
     - Mixed sizes both ways, clean channel, back-pressure from the MAC and PCS
     - Numbering, delivery, ACK coalescing, refresh, credit half
   * - ``lossy``
     - ACKs lost, NACK copies lost on either path, doubled, stale and damaged,
       frames lost and poisoned both ways, stray uncorrectable pulses
     - Lossy and corrupting message channel, early path ahead of ACKs
   * - ``wrap``
     - More than 12,000 small frames each way with losses
     - Sequence wrap, several times
   * - ``wrap_full``
     - ACKs withheld until the window and buffer are full across the wrap, a
       NACK for the frame at the wrap, then a timeout replay of the full window
     - NACK at wrap with the replay buffer full, timeout
   * - ``window``, ``m8``
     - ACKs withheld, 2,040 one-segment frames, then a jumbo frame open at the
       edge of the window
     - Window limit (M8)
   * - ``nack2``
     - Jumbo frames, poisoned often, partner NACK resend of 150 cycles
     - Second NACK during a replay (DR-01)
   * - ``timeout``
     - Every ACK lost for 10,000 cycles both ways
     - Replay timeout, duplicates acknowledged again
   * - ``init``
     - Partner INIT with a new epoch, link down, remote fault, each in traffic
     - INIT in mid-traffic, drops, no INIT to the PCS while the MAC holds beats
   * - ``ack_several``
     - ACKs held until 300 or more 64-byte frames wait, then five cycles that
       each carry several ACKs in ACK_CREDIT words, one of them also in a START
       word, with some ACKs behind A or beyond the window
     - The sender moves A to the ACK furthest ahead among those inside the
       window, and the model agrees
   * - ``init_behind_start``
     - After a link drop a START (sequence number 509, then 0) is held in the
       MAC for three cycles after the partner's INIT
     - The held frame is judged in the old session and dropped as a frame lost
       to the link drop, with no future frame, no NACK and nothing delivered
       from it in the new session
   * - ``retry_off_abort``
     - Retry off, the partner ends about 4 % of its frames with ABORT
     - Every frame ended by ABORT is delivered with status 5, never RETRY
   * - ``mode_change`` (``make test-llr-mode_change``, ``dv/llr/tb_llr_mode.sv``)
     - The retry unit and the MAC transmitter from the client bus to the line
       words, 16 link drops with CTRL.RETRY_EN toggled while the link is down,
       frames in flight at each drop
     - After each return every frame on the line is whole, of the new mode and
       in order, no ABORT or fragment of a frame taken before the change
       leaves, and the TX stamps stay with their frames
   * - ``rx_reset_short``, ``rx_reset_short_retry``
     - Back-to-back frames of one to three segments, the link flag falling at
       40 random cycles, retry off and on
     - Every end on the client bus from the second core edge after the fall
       until the link returns has status 5, and with retry on a start after
       the fall is dropped
   * - ``reset_tx``, ``reset_rx``, ``m2``
     - Core reset with a client TX jumbo frame open, or in a 9,216-byte frame on
       the client RX bus
     - Reset in mid-traffic on TX and RX, first cycle after reset (M2)
   * - ``m1``
     - Partner window of 2,048 frames across the wrap, ACKs withheld, full
       replay, then one START 2,047 ahead of E
     - d = 2,048 is a duplicate, ACK sent again, d = 2,047 is a future frame (M1)
   * - ``m3``
     - INIT_ACK held 2,500 cycles after the reset
     - INIT_ACK withheld until the hold ends (M3)
   * - ``m4``
     - Uncorrectable codeword in 9,216-byte frames both ways, NACK resend of 100
       cycles so that a resend arrives during the replay
     - ABORT gives RETRY without NACK, exactly once delivery (M4)
   * - ``m5``
     - First ACK_CREDIT lost after bring-up, partner timeout disabled
     - Refresh repairs the lost ACK (M5)
   * - ``m6``
     - NACK and an ACK covering the NACKed frame in one cycle with a client beat
     - Replay runs and no segment is lost (M6)
   * - ``m7``
     - Idle client beats for 3,000 cycles with nothing outstanding
     - ``tx_ready`` stays high (M7)
   * - ``r3``
     - A frame and its replayed copy lost, both ways, timeout disabled
     - Second NACK replays at once (R3)
   * - ``nack_lost``
     - One frame lost, and the first NACK and every resend of its loss event
       lost on both paths until the replay timeout of 4,000 cycles is due
       (resend 900 cycles)
     - The timeout alone recovers, no NACK taken before it, every frame
       accepted once and in order after it
   * - ``r5``
     - Every frame stamped, frames poisoned on their first two transmissions
     - Replay count 2 on the accepted copy and its stamp (R5)
   * - ``r6``
     - Every NACK as 32 corrected copies, four a cycle, and a late early copy
     - One replay per NACK (R6)
   * - ``deadline``
     - The PCS takes 3 % of offers, CBF_DEADLINE 24 cycles
     - ACK_CREDIT asks for a slot after the deadline, and a late count of a
       class with a small buffer goes out without one
   * - ``retry_off``
     - Retry off, poisoned and FCS-error frames, link down and remote fault in
       traffic
     - Pass-through both ways, statuses unchanged, no new frame taken while the
       link is down
   * - ``rand1`` to ``rand4``
     - Random sizes, rates, delays and fault rates; ``rand2`` and ``rand4`` also
       reset the core in traffic
     - Random mix on fixed seeds

Cover points
~~~~~~~~~~~~

The ``cover`` line of each test counts these events. A count is printed only
when it is not zero.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Event
   * - ``nack_acted_early_path``, ``nack_acted_corrected_path``
     - The copy that made the model act came from that path
   * - ``nack_copy_ignored``
     - A NACK copy with a loss-event number already acted on
   * - ``nack_during_replay``
     - A NACK acted on while a replay is due or running
   * - ``ack_and_nack_same_cycle``
     - An ACK and a NACK reach the unit in one cycle
   * - ``abort_with_frame_open``
     - ABORT toward the MAC with an open frame
   * - ``frame_sent_three_times``
     - A frame leaves with replay count 2
   * - ``tx_sequence_wrap``
     - A new frame with sequence number 0 after the first session frame
   * - ``tx_two_ends_in_beat``, ``rx_two_ends_delivered``
     - Two frame ends in one beat toward the MAC and to the client
   * - ``rx_line_status_<s>``
     - A frame taken in sequence ends with MAC status s (0 to 5)
   * - ``rx_duplicate_at_2048``, ``rx_future_at_2047``
     - A START exactly 2,048 behind or 2,047 ahead of E
   * - ``rx_stamp_moved_to_position_0``
     - The first of two stamps is dropped and the second delivered
   * - ``rx_beat_all_starts_dropped``
     - Every start of a beat is a duplicate or future frame
   * - ``retry_with_stamp``
     - A frame delivered with RETRY status in a beat with a stamp
   * - ``ack_credit_urgent``, ``ack_across_wrap``
     - ACK_CREDIT asking for a slot, and an ACK that wraps past 0
   * - ``late_count_small_buffer``
     - ACK_CREDIT with a count past its deadline from a class whose buffer is
       under the low mark, which the credit unit never makes urgent
   * - ``init_same_epoch``, ``rx_init_new_epoch``
     - INIT answered again, INIT with a new epoch
   * - ``window_full``, ``buffer_full``
     - The window reaches 2,045 frames, the buffer 1,023 beats
   * - ``link_drop``, ``reset_end_mark``, ``timeout_replay``
     - Drops, reset end marks and timeout replays of the model

Results
~~~~~~~

``make test-llr`` prints each test's checks, its cover line and a pass or fail
line. The unit figures of the release are in the measured results of the README.

Credit unit testbench
---------------------

The credit unit ``bd_cbf`` has its own testbench, ``dv/cbf/tb_cbf.sv``, written
from the retry and credit protocol and the interface description without
reading the RTL. The testbench plays every neighbour of the unit. It drives the
client TX bus at full rate with frames of 1 to 9,212 bytes over all eight
classes, up to two ends and a third start in one beat, and applies back-pressure
on ``bd_llr_tx_ready``. It acts as the retry unit (session pulses, end mark,
``bd_llr_cr_sent``) and as the partner in both directions. The partner receiver
delivers the forwarded frames into a buffer of ``CBF_TX_BUF`` units, releases
them and returns ACK_CREDIT messages through a channel that loses and repeats
them. The partner sender obeys the counts that ``bd_cbf_cr_count`` offers and
delivers frames of every status on the client RX bus, with RETRY copies ahead
of the counted copy, and the local client releases what it received.

The reference model, ``dv/cbf/cbf_ref.sv``, holds the sender's charged and
released counts and the receiver's delivered and released counts of each class,
all mod 2^16, the drain hold and the overflow flags. The testbench checks
against it every cycle:

* Forwarded frames leave unchanged, in order and in their segments, and the
  output beat is held while ``bd_llr_tx_ready`` is low.
* No class starts a frame, and no ``tx_credit_ok`` bit is high, with fewer than
  36 units held or before the first count of the session. A class that has
  held 72 units or more for 8 cycles is not kept closed for 8 more, unless a
  beat with a start of the class waits on ``tx_ready``.
* A frame started against a low ``tx_credit_ok`` is dropped whole and counted
  in ``bd_cbf_ev_drop``, unless the class still holds 36 units, in which case it
  may be forwarded and charged. A dropped frame that a core reset cuts short
  may go uncounted.
* Per class, credit held plus units on the link, in the receiver's buffer and
  released but not yet reported equals the buffer, in both directions, and no
  buffer overflows.
* ``bd_cbf_cr_count`` is the released count of ``bd_cbf_cr_class``, and a
  released class becomes due within 8 cycles (16 after an INIT).
* ``bd_cbf_hold_init_ack`` stays high until every class was seen drained after
  the end mark and falls within 8 cycles after, and ``bd_cbf_ev_overflow``
  matches the model.

The testbench raises ``bd_llr_tx_session_up`` and pulses
``bd_llr_tx_init_done`` two cycles after the INIT_ACK word, as the retry unit
does, and delivers no other message until two cycles later. It allows the unit
8 cycles to act on a message, release, refund, INIT or drained input. Within 8 cycles of an INIT the offered count is not
checked, because the rebase may take several cycles while INIT_ACK is held.

You run the tests with ``make test-cbf`` and one test with
``make test-cbf-<test>``. Build output and one log per run go to
``build/cbf/``. Every run starts from random initial state
(``+verilator+rand+reset+2``) with assertions and the unit's bound checkers on,
and ends with a ``PASS`` or ``FAIL`` line. The main loop prints progress every
50,000 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - Stimulus
   * - ``obey``
     - 1, 2
     - 200,000 cycles of random closed-loop traffic with a client that obeys
       ``tx_credit_ok``. No frame may be dropped.
   * - ``obeylate``
     - 1
     - As ``obey``, with a client that builds each beat from the
       ``tx_credit_ok`` of the cycle before, as late as the interface allows.
   * - ``disobey``
     - 1, 2
     - The same with a client that ignores ``tx_credit_ok``. Frames must be
       dropped and counted.
   * - ``charge``
     - 1
     - Raises the credit of one class a unit at a time to find where it opens,
       then checks the refund of frames of 1 to 9,212 bytes: the class holds
       exactly the opening credit after a frame, and one unit less keeps it
       closed.
   * - ``badcharge``
     - 1
     - As ``charge`` with every frame ending in error, over lengths of 1 to
       9,300 bytes that include frames past the maximum. A bad frame costs the
       units of its line length without the bytes of its last partial word,
       and never more than 36 units.
   * - ``gated``
     - 1
     - Class 0 with 80 units and a release every 3,000 cycles beside seven
       classes with 4,000 units, at full rate for 100,000 cycles.
   * - ``lost``
     - 1
     - The first count of every class after INIT is lost, and later the update
       that frees a drained class is lost. Each class opens from a refresh.
   * - ``rxcount``
     - 1
     - Frames of every status and of lengths around the unit, counted through an
       INIT rebase, round robin over changed classes, refresh rotation, the
       deadline, a class with a 20-unit buffer that never turns urgent, and the
       overflow at one unit above the buffer.
   * - ``reset``
     - 1, 2
     - Four core resets in random traffic, each with a received frame open and
       one class of the client holding frames for 4,000 cycles (counterexamples
       M2 and M3). In half the resets ``cr_drained`` is all ones until the end
       mark, which must not end the hold. Beats, releases and RX beats are
       presented in the first cycle after the reset.
   * - ``drop``
     - 1
     - Four link drops in random traffic, with the open RX frame ended with
       error status.
   * - ``droplate``
     - 1
     - As ``drop``, with the late client of ``obeylate``.
   * - ``restart``
     - 1
     - Six times a beat with two starts of an open class is built while
       ``bd_llr_tx_ready`` is low and held on the bus while the session drops
       and returns. Both frames must be sent once the class opens again, and
       none dropped.
   * - ``dropbeat``
     - 1
     - Six times a maximum frame is taken in the last cycle before a link drop
       that stops the retry unit at once. Exactly these six frames must be
       discarded at the session start. The partner then holds every release
       while the client sends maximum frames, and must never hold more than its
       360-unit buffer.
   * - ``dropkeep``
     - 1
     - With retry off, six times a maximum frame is taken in the last cycle
       before a link drop. Each must leave the credit unit whole after the
       session start that follows the link, and none is discarded.
   * - ``nocredit``
     - 1
     - Credit off: every ``tx_credit_ok`` bit high and nothing dropped, while
       counts are still offered.
   * - ``creditset``
     - 1
     - Credit off, one class at full rate with maximum frames until more than
       2^15 units were exchanged. CREDIT_EN is then set while the partner keeps
       everything and the client obeys. The partner must never hold more than
       its 600-unit buffer, and the class must close.
   * - ``lowbuf``
     - 1
     - CBF_TX_BUF of an idle class lowered and raised, and a frame refunded,
       with the cycle in which ``tx_credit_ok`` and the gate change printed.
       Then a class at full rate with its buffer lowered to 80 units and raised
       to 600 thirty times at random phases, with a late client that obeys. No
       start may be dropped or counted as a drop.
   * - ``wrap``
     - 1
     - Maximum frames in one class each way until both counts pass 2^16.

Credit unit results
~~~~~~~~~~~~~~~~~~~

``make test-cbf`` prints each run's checks and a pass or fail line. The unit
figures of the release are in the measured results of the README.

What the testbench does not cover: frames that end on the RX bus within
3 cycles of an INIT (the tests keep the RX bus idle around it, because no
frame can arrive then), a change of the buffer registers during traffic, and
the message word check, which the retry unit handles.

MAC, PCS and decoder unit testbenches
-------------------------------------

The MAC transmitter, the MAC receiver, the PCS and the Chien search and Forney
unit have testbenches of their own. You run them with ``make test-mtx``,
``make test-mrx``, ``make test-pcs`` and ``make test-fcor``. The MAC runners
(``dv/mtx/run_mtx.py``, ``dv/mrx/run_mrx.py``) build the stimulus of each case on
a fixed seed and compare the logged outputs with the unit's Python reference
model. The PCS testbench (``dv/pcs/tb_pcs.sv``) runs its directed phases one
after another in one simulation. ``dv/fcor/run_fcor.py`` runs the fcor cases at
100 and at 20 symbols a cycle against one reedsolo server, and the stamp cases
on a third build, ``dv/fcor/tb_fcor_stamp.sv``, in which the real lane unit,
syndrome unit and solver stand ahead of fcor. ``make test-fcor`` builds all
three and runs every case. Among their cases are the following.

.. list-table::
   :header-rows: 1
   :widths: 10 18 40 32

   * - Unit
     - Case or phase
     - Stimulus
     - Covers
   * - mtx
     - ``idle_debt``
     - No client frames, a marker every 16 codewords, bursts of slot beats
       every 2,500 cycles from cycle 1,000 as a NACK forces them, and messages
       waiting from cycle 3,000 to 5,000, through the middle burst
     - The filler IDLE words alone pay the marker and slot debt. In every cycle
       the debt stays within 2 words of the sharing rule of the line format
       specification (Words), nothing is owed at the end and no frame appears
       on the line.
   * - mtx
     - ``nack_latency``, ``nack_latency_mixed`` (``make test-mtx-nack_latency``)
     - Full rate with 64-byte or 64- to 1,518-byte frames, messages waiting,
       a marker every 16 codewords, and the eight slot beats of a NACK every
       234 cycles, each burst announced by the slot notice 12 cycles ahead, as
       the PCS gives it
     - The START latency of every frame is no longer than in the same run
       without slot beats.
   * - mtx
     - ``nack_rate``, ``nack_rate_mixed`` (``make test-mtx-nack_rate``)
     - Full rate over eight classes at N = 1,024 with 60-byte or 60- to
       1,514-byte frames, no message waiting, and a NACK notice and its eight
       slot beats every 604 cycles
     - Each stretch of line from the last START before one notice to that
       before the next holds exactly the words of its frames and their deficit
       IDLE words, because by the debt rule every slot and marker word has been
       paid back by then.
   * - mtx
     - ``link_fall_held``
     - Two whole 60-byte frames a beat at full rate, and 16 link falls of 90
       cycles, 400 cycles apart. The falls take phases 0 to 3 in turn: the MAC
       sees the fall in the cycle after it passed a beat straight on (phase
       0), or 1, 2 or 3 cycles after it took the beat that it still holds at
       its input.
     - Every frame of a beat taken with no frame open is on the line whole and
       in order, none is counted as dropped, and every phase occurs.
   * - mrx
     - every case
     - Any stimulus
     - Every start on the client bus was counted in the held-start count four
       cycles earlier, and the count is 0 after 1,000 idle cycles.
   * - mrx
     - ``burst``
     - 30 stretches of 10 to 30 good frames, each followed by a burst of 50 to
       60 runts of 1 to 15 bytes, empty frames and 64-byte frames at minimum
       gaps, so that up to eight frames start in one line beat. Each short
       frame carries its number in its first byte and in its START sequence
       field.
     - The segment buffer overflows and loses whole frames. Every delivered
       frame is the next one sent, exact or cut short with length error status,
       never repeated, reordered or spliced, and its RX stamp is exact. The
       case fails if no frame is lost to overflow.
   * - mrx
     - ``burstpoison``
     - As ``burst`` with 20 bursts, 2 % of the blocks poisoned and a stretch of
       bypass beats with 15 % bad verdicts
     - The same through poisoned blocks and bad bypass verdicts
   * - mrx
     - ``oversize``
     - 120 frames with a good FCS of 9,217 to 9,516 bytes, of exactly 9,216
       bytes and of 64 to 200 bytes
     - A frame past 9,216 bytes is cut before its first byte past the maximum,
       ends with length error status and counts as oversize, and a 9,216-byte
       frame passes. Bytes, statuses, statistics and size bins equal the model.
   * - mrx
     - ``dense``
     - 400 beats packed with eight empty frames, sixteen STARTs back to back,
       sixteen message words, or a mix of STARTs, messages and TERM words,
       with an idle cycle after about one beat in three
     - Frames ended by the next START, empty-frame counts, messages, START
       ACKs and dropped message words equal the model.
   * - pcs
     - Fault cutting a frame open on the line (``phase_fault_cut``)
     - Long frames, and local fault, then remote fault in a second run, raised
       for 40 cycles right after a START has left on the line
     - The fault cuts exactly one frame. Word 0 of the first fault beat is an
       ERROR word that ends it, its remaining words leave as IDLE,
       ``bd_pcs_ev_cut`` pulses once for it, and the frames after it leave
       whole.
   * - pcs
     - Cuts at several beat phases (``phase_cut_phases``)
     - Remote fault and then local fault raised with a START in word 0, 12 or
       15 of the beat before the fault or three beats before it, and with a
       frame closed in the last word before the fault
     - Every open frame ends with the ERROR word in word 0 of the first fault
       beat and nothing of it follows. A frame closed before the fault gets no
       ERROR word.
   * - pcs
     - Slot notice ahead of NACKs (``phase_nack_notice``)
     - Two NACKs of new loss events back to back, a resend while slot debt is
       owed, and a resend that a new NACK replaces during its notice
     - One notice for each NACK sent, every slot request of the phase after a
       full notice, no notice while a resend waits for the slot debt, and only
       the newer of the replaced pair sent
   * - pcs
     - Remote fault words in bypass codewords with a bad verdict
       (``phase_bypass_fault``)
     - Receive path held in bypass, a remote fault word in one block of each
       codeword for 400 cycles with every verdict bad, then for 40
       cycles with good verdicts
     - More than 20 fault words are placed, none of them raises remote fault
       while the verdict is bad, and remote fault rises once it is good.
   * - pcs
     - Bad words ahead of the next START in one block (``phase_bad_words``)
     - FEC path, three beats whose every block holds a bad word, a data word, a
       TERM and the next START, then one beat of sixteen bad words
     - All 12 STARTs beside a bad word are delivered, and every bad word is
       counted (28, sixteen of them in one beat).
   * - pcs
     - NACKs with different numbers in one lane cycle
     - Sixteen beats whose four blocks carry NACKs in word 1 with four
       different loss-event numbers in random order, lane shifts of 40 (lanes
       0 to 3) and 45 (lanes 4 to 7) and a cycle count of 1 on every lane
     - The early-path snoop reports the newest number of every lane cycle (the
       earlier block on a tie) 4 cycles after the raw line that closes the
       cycle, reports nothing else, and more than ten cycles hold several NACKs.
   * - pcs
     - NACK pairs split between lane cycles and raw lines
     - NACKs with adjacent numbers, in either order, in word 1 of two adjacent
       blocks. In 60 codewords the first head begins a line before the one in
       which both heads end, at shifts of 40 and 45 and of 125. In 50 codewords
       the two words end in one lane cycle and two raw lines, or in two lane
       cycles and one raw line, at shifts of 125, 60, 3 and 8, and random shifts
       and counts. At shift 60, NACK(1533, 237) and NACK(1532, 238) stand in
       blocks 0 and 1 of beat 3, once in each order.
     - Of a pair in one lane cycle only the newer NACK is reported, and of a
       pair in two lane cycles both are, each when its cycle closes. The
       testbench finds the lane cycle of each word from the shifts and counts
       it drives, and the raw line is full throughout.
   * - fcor
     - ``relock``
     - 240 codewords with a marker every 8, clean for 4 and then 1 to 15 errors
       in turn. Twelve times the stream is cut in the codeword before a marker
       codeword, as a relock without an RX reset does. The cut codeword keeps 1
       to all but one of its lines, the stream stops for 1, 2, 3, 12 or 40
       lines, and the marker codeword restarts at a new offset, a multiple of 4.
     - Every beat of a cut codeword that is sent is poisoned, every other
       output is as specified, and every decoded codeword agrees with
       reedsolo.
   * - fcor
     - ``chain-relock``
     - As ``relock``, with the real syndrome unit and solver ahead of fcor
     - The same, and the ``bd_fsyn`` outputs hold the specified timing across
       the cuts.
   * - fcor
     - ``syms20-relock``
     - As ``chain-relock`` at 20 symbols a cycle, with 120 codewords and five
       cuts
     - The same at 20 symbols a cycle
   * - fcor
     - ``tail``, ``chain-tail``, ``syms20-tail``
     - Every other marker codeword zero on the line from one symbol on, each
       checked uncorrectable by the generator's decoder and reedsolo, with cuts
       before marker codewords 16, 20 and 24
     - Every beat of such a codeword is poisoned and its marker is not taken,
       at 100 and 20 symbols a cycle
   * - fcor
     - ``stamp-inphase``, ``stamp-inphase-mid``, ``stamp-own``,
       ``stamp-skew``, ``stamp-own-skew``, ``stamp-phase``
     - 300 codewords with clean markers every 8 and up to 15 symbol errors in
       the others, as raw bits on the eight lanes of ``bd_lane`` and on through
       ``bd_fsyn``, ``bd_fkes`` and ``bd_fcor`` at 100 symbols a cycle. The
       lanes start their shares in phase, in the port's own pattern (lanes 4
       to 7 five bits later) or up to 120 bits apart, each case at its own
       start bit, with up to 8 cycles of skew in some cases and a random lane
       order.
     - Every beat is exact and not poisoned, and the age of each of its four
       blocks gives the cycle in which the lane word holding the first bit of
       the block's header symbol arrived, later by that lane's skew in whole
       cycles (line format specification, Time stamps). A case fails without
       alignment, with fewer than 1,000 blocks checked, or when no header
       symbol is split across two lane words.

Throughout the PCS run the testbench also checks that each of the 32 copies of
a NACK stands in word 1 of the block right after the block of the copy before,
and that data and closing words stand on the line only inside a frame and
START words only between frames. Every slot notice must last exactly
``BD_PCS_NACK_NOTICE`` (12) cycles and end as the slot request rises, unless a
fault came within 2 cycles, and the first copy of every NACK must follow a full
notice.
