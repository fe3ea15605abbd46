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
  lane to the cycle in which that byte is on the client bus,
* measures the TX latency of every frame, from the cycle its first segment is
  accepted to the cycle its first byte leaves on the lanes,
* checks time stamps against the cycle in which the symbol holding the START
  block header leaves or arrives on the lanes.

A delivered frame with status OK must equal the next undamaged line frame. A
damaged frame may be lost or delivered with poisoned status, never as OK. A
damaged frame can end poisoned before the transmitter has sent its last word, so
the model counts such a delivery against the frame still on the line, and a
second part of the same frame is an error. While a test resets a domain, kills a
line or switches the bypass, frames on the line may be lost or end with any bad
status, but no frame may be delivered as OK with wrong bytes. A transmitter that
loses its link replaces frames it has already accepted, so in that time the
model also skips client frames that never reached the line.

Reedsolo check
--------------

The observer is bound into every ``bd_fcor``. It collects the received symbols
of each codeword from the codeword buffer output (``bd_fsyn_dly_*``), or in
bypass from the raw tap that feeds the decoder (``bd_fsyn_raw_*``), and the
decoded beats and poison flag (``bd_fcor_beat*``), or the bypass verdict
(``bd_fcor_byp_*``). It pairs them in codeword order and queues them to a sender
thread. When the two streams slip, the observer realigns: on the marker flag,
and on content when a pair differs in more than 100 of its 514 message symbols,
which no decoder can do. A bypass verdict that arrives before the first beat of
any collected codeword belongs to an earlier codeword and is dropped. Pairing
starts again 200 cycles after a bypass switch and after a test breaks a line on
purpose. The suite fails when more than one codeword in twenty is realigned. The simulation never waits. The server decodes each codeword with
``RSCodec(nsym=30, nsize=544, c_exp=10, prim=0x46F, generator=2, fcr=1)`` in a
pool of worker processes and reports a mismatch when a correctable codeword is
poisoned or corrected wrongly, or an uncorrectable one is not poisoned. In
bypass it checks that the data passes unchanged and that the verdict equals
"syndromes not all zero". Codewords with all-zero syndromes are screened with a
table-driven syndrome check before reedsolo is called. At the end of the test
the testbench waits for the server's count and fails when any codeword is
unchecked or mismatched.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where it is counted
   * - Codewords with 0, 1 to 15 errors and uncorrectable, each with a latency
     - ``rx_latency``, latency classes in the model
   * - All 25 codeword phases with a latency sample
     - latency groups in the model
   * - Errors only in parity symbols, only on one lane, bursts
     - ``uncorrectable`` (bursts), ``rx_latency`` (random), damage modes
   * - Marker codewords with 15 errors
     - ``markers_15``
   * - Late lane at 32 cycles of skew, skew of 34 cycles
     - ``marker_max_skew``, ``bringup``, ``skew_over``
   * - Two FCS-error ends in one RX cycle
     - ``fcs_pair``, monitor count
   * - Damaged frame lost, damaged frame delivered poisoned
     - model counts ``lost`` and ``expected bad status``
   * - Each clock domain reset alone in traffic
     - ``reset_core_a``, ``reset_rx_a``, ``reset_core_b``, ``reset_rx_b``
   * - Bypass switched on and off in a frame
     - ``bypass_switch``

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
     - Mixed sizes both ways; A to B every codeword 0 to 16 random symbol errors
     - RX latency at most 56 cycles and the same for every error count at one
       codeword phase; decoder counters of B equal the model
   * - ``bypass_latency``
     - FEC bypass in both ports; 1 or 2 errors in the first beat of every 7th
       codeword
     - Latency at most 24 cycles; frames with a detected error poisoned (DR-08)
   * - ``throughput_64``, ``throughput_jumbo``, ``throughput_mixed``
     - Product marker period, minimum gap both ways
     - MAC rate (length plus 20 bytes a frame) at least 400 Gb/s at both TX and
       RX over 45,000 cycles, longer than one marker period (DR-09)
   * - ``throughput_64@period=4,window=8000``
     - N = 16, minimum-size frames at minimum gap both ways
     - MAC rate at least 400 Gb/s over 8,000 cycles, so every marker beat must
       be paid from IDLE words
   * - ``tx_latency``
     - Sparse traffic both ways
     - Client to lanes at most 24 cycles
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
     - Bypass switched on and off in jumbo traffic (DR-04)
     - One or two frames poisoned in all, none lost or corrupted
   * - ``markers_15``
     - 15 errors in every codeword including markers (DR-11)
     - Lock kept, every frame delivered, counters
   * - ``timestamps``
     - Every frame stamped, frames at all codeword phases (DR-13)
     - RX and TX stamps exact to the cycle at equal clocks

In the throughput tests the rate is counted from one frame end to another, so
the window holds whole frames. Both client buses stall for a marker beat and
catch up over the following IDLE words, so each end of the window is uncertain
by one beat. A rate is therefore compared with the limit after adding two beats
(256 bytes) over the window, and the log prints that resolution beside the rate.
Over 45,000 cycles the resolution is 0.019 Gb/s, more than the 0.010 Gb/s that
unpaid markers cost at N = 8,192 (DR-09). The marker payment is therefore checked
at N = 16, where unpaid markers would cost 5 Gb/s against a resolution of
0.11 Gb/s.

The symbol that holds a block header bit can straddle two lane words. The model
therefore computes the stamp error against both the cycle of the first and of
the last bit of that symbol, and ``timestamps`` passes when either reading gives
the same error for every frame.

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
       ``markers_15``, ``fcs_pair``, ``stuck_zero``
     - Run in CI. They cover use cases 1 to 4 at N = 4 or 16 and finish in 80
       to 110 seconds with five or six in parallel. Retry is not built yet, so
       use case 2 is covered as far as poisoning and the decoder counters.
   * - ``make test-top-long``
     - ``throughput_64``, ``throughput_jumbo``, ``throughput_mixed``
     - Not in CI. At N = 8,192 lock alone takes 89,000 to 134,000 cycles and a
       test runs up to 250,000 cycles, 10 to 15 minutes, which does not fit
       beside the rest of CI.
   * - ``make test-top-rx_latency``, ``make test-top-bypass_latency``,
       ``make test-top-bypass_switch``, ``make test-top-timestamps``
     - One test each
     - Run in CI and listed in ``dv/known_issues.txt``, so that a known failure
       does not hide the result of ``make test-top``.

Every test keeps its cycle watchdog, and a test whose simulator does not finish
counts as failed. ``TOP_CI_TARGETS`` lists the targets that CI runs.

Results
-------

The latest run used the port as integrated at the time, five or six tests in
parallel on a shared eight-core machine. The build took 5 to 12 minutes,
depending on the load, ``make test-top`` 80 to 110 seconds, each known-issue
target 8 to 30 seconds and ``make test-top-long`` 12 minutes. The simulation
runs at 130 to 380 cycles a second, at ``-O1`` as fast as the earlier ``-O2``
build.

.. list-table::
   :header-rows: 1

   * - Test
     - Status
     - Measured
   * - ``throughput_64@period=4,window=8000``
     - pass
     - MAC rate at N = 16 over 8,000 cycles: A TX 400.044, B RX 399.973, B TX
       400.044 and A RX 399.973 Gb/s, resolution 0.109 Gb/s, limit 400 Gb/s.
       Every frame delivered OK
   * - ``bringup@ppm=200``
     - pass
     - Link up 240 cycles after reset. Lane map and skew register (32 cycles)
       match the channel, and 128 frames each way arrive through 0 to 15
       errors a codeword
   * - ``ppm@ppm=-200``
     - pass
     - 4,096 minimum-size frames each way at minimum gap, none lost, crossing
       error flags clear
   * - ``reset_core_a``, ``reset_rx_a``, ``reset_core_b``, ``reset_rx_b``
     - pass
     - ``tx_ready`` low in reset, ID register read in the first cycle after
       reset, link back up 60 to 180 cycles after release, traffic intact
   * - ``fault``
     - pass
     - B local fault, A remote fault, A holds ``tx_ready`` low for 200 of 200
       cycles, link recovers
   * - ``uncorrectable``
     - pass
     - 92 uncorrectable codewords A to B and 62 B to A, counters equal the
       model, no damaged frame delivered as OK
   * - ``prbs``
     - pass
     - PRBS lock on all lanes, error count equal to the flipped bits on every
       lane (9 to 20 a lane)
   * - ``marker_max_skew``
     - pass
     - 128 frames each way with one lane 32 cycles late
   * - ``inject``
     - pass
     - 139 injected codewords with exactly 8 symbols each, 1,112 corrected
       symbols counted by B
   * - ``tx_latency``
     - pass
     - TX latency 19 cycles (A) and 17 cycles (B), limit 24
   * - ``skew_over``
     - pass
     - Skew error and no alignment at 34 cycles, link up 420 cycles after the
       skew drops to 32
   * - ``markers_15``
     - pass
     - 551 codewords with 15 errors corrected, 8,265 symbols, lock kept
   * - ``fcs_pair``
     - pass
     - 113 frames with FCS errors predicted exactly, 21 cycles with two
       FCS-error ends
   * - ``stuck_zero``
     - pass
     - Zeroed codewords found uncorrectable, the jumbo frame not delivered as OK
   * - ``rx_latency``
     - fail (known issue)
     - RX latency 46 to 52 cycles (limit 56) for 0 to 15 errors. Spread
       2 cycles within one phase and byte position (limit 0), and no sample for
       uncorrectable codewords
   * - ``bypass_latency``
     - fail (known issue)
     - Bypass latency 19 to 221 cycles (limit 24). Of 128 frames 27 arrive OK,
       32 with a bad status and 18 are lost, with 51 mismatches. The decoder
       verdicts agree with reedsolo
   * - ``bypass_switch``
     - fail (known issue)
     - One frame poisoned and two lost over two switches (limit none lost)
   * - ``timestamps``
     - fail (known issue)
     - TX stamps exact, RX stamp error spread 1 cycle over 128 frames (limit 0)
   * - ``throughput_64``, ``throughput_jumbo``, ``throughput_mixed``
     - pass (``make test-top-long``)
     - Link up after 133,860 cycles, 700 seconds a test. MAC rate over 45,000
       cycles (A TX, B RX, B TX, A RX): 399.982, 399.986, 399.982, 399.986 Gb/s
       with 64-byte frames, 400.025, 400.007, 400.025, 400.007 Gb/s with jumbo
       frames, 399.990, 399.988, 399.990, 399.992 Gb/s with mixed sizes,
       resolution 0.019 Gb/s. Every frame delivered OK

In every passing test the reedsolo check agreed with the decoder on every
codeword, with at most one codeword realigned.

Known issues
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Issue
   * - ``rx_latency``
     - The latency varies by 2 cycles within one group of codeword phase
       (index mod 25) and byte position. In the widest group a clean codeword
       took 52 cycles and one with 14 errors took 50, so the spread does not
       grow with the error count. It more likely comes from the RX bus, which
       realigns every frame to a segment boundary, and the grouping does not
       yet include the frame start. The model measures latency at the last byte
       of a codeword that reaches the client, and the port ends a poisoned frame
       early, so uncorrectable codewords get no sample.
   * - ``bypass_latency``
     - In bypass the port loses frames, delivers frames from codewords with a
       detected error as OK or with an FCS error instead of poisoned. The
       decoder verdicts themselves agree with reedsolo, so the fault lies after
       the decoder.
   * - ``bypass_switch``
     - Two frames are lost over the two switches, where the fix of DR-04 allows
       one poisoned frame at each switch and no loss.
   * - ``timestamps``
     - The RX stamp differs from the lane arrival cycle by one of two values at
       equal clocks in fixed phase, where the interface requires it exact.
   * - all tests at N = 16 and above
     - A receiver has no descrambler state until its first marker after lock,
       but local fault clears at alignment, so frames that arrive in between are
       lost. The tests wait one marker period after link-up. At N = 8,192 that
       window is up to 44,565 cycles.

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
       deadline and the overflow at one unit above the buffer.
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
   * - ``nocredit``
     - 1
     - Credit off: every ``tx_credit_ok`` bit high and nothing dropped, while
       counts are still offered.
   * - ``wrap``
     - 1
     - Maximum frames in one class each way until both counts pass 2^16.

Credit unit results
~~~~~~~~~~~~~~~~~~~

The latest ``make test-cbf`` ran all 13 runs against the unit as merged at the
time. The build took 4 to 11 minutes on the loaded shared machine and the runs
took 1 to 4 seconds each, about 70,000 cycles a second.

.. list-table::
   :header-rows: 1

   * - Test
     - Status
     - Measured
   * - ``obey``
     - pass
     - About 8,150 frames forwarded, none dropped, about 9,500 RX frames and
       one message in five lost, each seed
   * - ``disobey``
     - pass
     - 13 and 35 frames dropped and counted. A further 251 and 665 frames
       started against a low ``tx_credit_ok`` with credit held were forwarded
   * - ``charge``
     - pass
     - The class opens at 72 units held. With 73 units held and no starts,
       ``tx_credit_ok`` alternated every cycle. Refunds exact for all 15
       lengths
   * - ``gated``
     - pass
     - Classes 1 to 7 carried 430.3 Gb/s of client bytes (the bus carries
       435.2 Gb/s at 425 MHz) with no stall cycle, while class 0 was gated
       98,687 of 100,000 cycles and sent 34 frames
   * - ``lost``
     - pass
     - Every class opened from a later count, and the drained class from the
       refresh after its update was lost
   * - ``rxcount``
     - pass
     - Count urgent 42 cycles after the release with a 40-cycle deadline
   * - ``reset``
     - pass
     - Four core resets each, with 137 and 169 frames dropped
   * - ``drop``
     - pass
     - Four link drops
   * - ``nocredit``
     - pass
     - 4,322 frames, none dropped
   * - ``wrap``
     - pass
     - 73,260 units charged in one class and 70,380 released in another, so
       both 16-bit counts wrapped

Two faults were found and fixed on the way: ``tx_ready`` followed
``bd_llr_tx_ready`` during reset, and counts stayed due while releases were
ignored during the drain hold.

What the testbench does not cover: frames that end on the RX bus within
3 cycles of an INIT (the tests keep the RX bus idle around it, because no
frame can arrive then), a change of the buffer registers during traffic, and
the message word check, which the retry unit handles.
