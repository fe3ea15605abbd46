# Baudette-PCS

Baudette-PCS is a 400 Gb/s Ethernet port for AI scale-out networks, written in
Verilog-2005. It contains the MAC, a 257-bit block PCS and RS(544,514) forward
error correction over eight 53.125 Gb/s lanes. The receive path has a fixed
latency that does not depend on the number of corrected symbols.

```
           clk_core                                                        |  clk_rx
client TX ─> cbf ─> llr ─> mtx ─> pcs tx ─> lane tx ─> fenc ─> lane stripe ─> lane_tx[8 x 125]
  (1,024-bit credit  retry  MAC    words    markers    RS      PRBS31, error injection
  segmented gates   replay  CRC    blocks   schedule   encoder
  bus)              buffer         scrambler
                                                                           |
client RX <─ llr <─ mrx <─ cdc <──── pcs rx <─ fcor <─ fkes <─ fsyn <─ lane rx <─ lane_rx[8 x 125]
  (no ready) seq.   FCS   async    descramble Chien   key eq. syndromes lock, deskew,
             check  check FIFO     decode     Forney  solver  buffer    reorder
       cbf counts delivered and released units; llr sends ACK, NACK, INIT and credit messages
                                                                           |
APB4 ─> csr (registers, statistics, time counter, irq) reaches every unit
```

## Features

- Client TX and RX buses of eight 16-byte segments. Two frames can end and a
  third start in one cycle. Frames are 64 to 9,216 bytes with CRC-32.
- 257-bit blocks, additive scrambler, control words for messages and faults,
  deficit idle count, and idle deletion to pay for alignment markers.
- RS(544,514) over GF(2^10) at 100 symbols a cycle. The encoder, syndromes,
  key-equation solver (three engines of two iterations a cycle) and the Chien
  search and Forney correction each have a fixed latency.
- Detect-only bypass mode, corrected-symbol and per-lane error counters, and a
  degraded-error-rate alarm.
- Eight lanes with alignment markers, BIP-8, lane reorder, deskew of up to 32
  cycles, PRBS31 and symbol error injection.
- Local and remote fault signalling.
- Link-level retry: go-back-N with 12-bit sequence numbers, a 128 KiB replay
  buffer in one-port SRAM macros, cumulative and coalesced ACKs, NACKs with
  loss-event numbers taken from both the raw and the corrected stream,
  duplicate discard, timeout and INIT handshake. A corrected NACK copy is
  taken only when its loss-event number is newer than the last one taken.
- Credit flow control over eight classes in 256-byte units, with per-class
  gating of the client bus, cumulative counts and release from the client's
  buffer. ACK and credit messages ride the IDLE words that the MAC leaves, a
  slot inside a frame is forced only for a NACK, INIT, INIT_ACK or a class low
  on credit, and every SLOT word forced inside a frame is paid back from later
  IDLE words, as marker beats are.
- APB4 registers with RMON-style statistics counted on the client buses (each
  TX frame once whatever its replays, each delivered RX frame by its status,
  RETRY frames in a counter of their own, frames lost to a link drop in RX
  DROP_LINK_DOWN), unit event counters including crossing insertions and RX
  undersize and oversize, interrupts with mask and
  write-one-to-clear, and a 64-bit nanosecond time counter.
  Two-step TX and RX time stamps with the replay count of the stamped copy.

The line format is in `doc/specification.rst`, the ports and registers in
`doc/interface.rst`, and the retry and credit protocol in `doc/retry.rst`. The C
register header is `sw/bd_regs.h`.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs these targets in one scheduler, with the two-port testbench build and
the top-level tests at normal priority and the rest on the idle cores at a lower
priority:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the port, and Verilator on the 20-symbol layout builds |
| `make elab` | Yosys reads the whole port and refuses latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches (including `test-llr` and `test-cbf`) and the two-port top-level testbench, with random initial state; every `test-top-<name>` target runs one top-level test |
| `make formal-lane`, `make formal-cdc`, `make formal-llr-rx`, `make formal-llr-tx`, `make formal-cbf` | SymbiYosys proofs of the lane lock state machine, the crossing with resets of either domain, the retry receiver and sender, and the credit sender |
| `make mutant-<row>` | each joined row of the mutant table `dv/mutants/mutants.tsv` (`make mutants` runs them all) |
| `make coverage` | merges the coverage data that the test runs wrote and judges line and branch coverage of the RTL, per unit and for the whole port, and the cover points; it runs last |

Every test simulator is built with Verilator line, branch and user coverage, so
each test runs once and each run writes its own data file under
`build/coverage/`. Run `make test` (or `make ci`) before `make coverage`. The
exclusions are in `dv/coverage/exclusions.txt`, each with its kind and reason,
and `make coverage` fails when one of them matches nothing or when code excluded
as never run has run. It leaves the merged data, the lines and branches that no
test reached (`gaps.txt`) and annotated sources in `build/coverage/report/`.

`make ci JOBS=2` runs as a two-core machine would: two targets on the critical
path, two more at low priority, every Verilator build and the top-level test
runner at two jobs, and a per-target time-out of 7,000 s instead of 3,600 s.
The scheduler prints the processor time of each target and writes all of them
to `build/logs/times.txt`.

`.ci/run` on a clean clone of commit `1dcd6ab` with an empty HOME and a cold
compile cache passed on this 8-core machine in 17 minutes 38 s, while a
gate-level testbench build shared the machine: 6,507 s of processor time in
`build/logs/times.txt`. By group: top-level tests 2,713 s, unit tests 1,435 s,
mutant rows 1,092 s, the two-port testbench build 787 s, proofs 307 s, `make
elab` 101 s, `make lint` 69 s and `make coverage` 3 s. 122 targets passed and 5
ran as known issues. Coverage was 99.78 % of lines and 98.81 % of branches,
with 96 of 96 cover points hit. Only documents changed after that run. No `make
ci JOBS=2` run of this release was made.

Outside CI, `make model` runs the retry protocol models in rumur, `make synth`
synthesizes every unit at full size and times the port from the unit netlists,
and `make pnr` lays out each unit from one config and SDC, with the decoder units
at 20 symbols a cycle (`syn/README.rst`).

You need Verilator 5.052, slang, Yosys 0.69 with read_slang, Python 3 with
reedsolo and scapy, tshark, rumur, zlib, SymbiYosys with yices and bitwuzla, and
ccache. `.ci/run` installs the packages.

## Measured results

Figures are from simulation at 425 MHz, taken from the unit and top-level test
runs of this release's RTL, except where a row says otherwise. Each names the
make target that measured it.

| Figure | Specification | Measured | Target |
|---|---|---|---|
| RX latency with FEC, last codeword bit at the lanes to its last byte on the client bus | at most 56 cycles, identical for 0 to 15 errors and uncorrectable | at most 53 cycles; spread 0 for one codeword phase and byte position at equal clocks, 1 with a 200 ppm offset | `make test-top-rx_latency` |
| RX latency in bypass | at most 24 cycles | at most 24 cycles, spread 0 | `make test-top-bypass_latency` |
| RX and TX time stamps against the lane arrival and departure cycles of the first bit of the header symbol | exact at equal clocks | 0 cycles of error for every frame | `make test-top-timestamps` |
| RX stamps with the partner's lanes in phase, with whole-cycle skew, at lane leads of 0 to 188 bits, at random bit phases and after relocks, retry off and on | exact at equal clocks, by the stamp rule of the specification (own lane word plus the lane's skew in whole cycles) | 0 cycles of error for every frame, split header symbols on all eight lanes | `make test-top-timestamps_phase`, `make test-top-timestamps_phase_retry` |
| Time stamps while `TIME_INCR` is written and the counter loaded in traffic | exact, with the interface description's rules for RX stamps across a change | every TX stamp exact; RX stamps exact under the `TIME_INCR` rule, and exact or larger by the step across a load, at seeds 1 to 3 | `make test-top-timestamps_incr` |
| TX latency, client to lanes | at most 24 cycles | at most 23 (A) and 19 (B) cycles; 16 to 24 under back-to-back minimum frames (14,155 frames a port); at most 24 with both clients at full rate, 64-byte then mixed frames, and at most 24 with B's client at full rate while B sends NACK slot beats (about 28,000 frames) | `make test-top` (tx_latency, throughput_64), `make test-top-txlat_full`, `make test-top-txlat_nack` |
| MAC rate at minimum gap, marker period 16, 64-byte frames | 400 Gb/s each way | exactly 400.000 Gb/s on both lines over 92 whole marker periods | `make test-top` (throughput_64) |
| MAC rate with credits on over eight classes, 64-byte frames | 400 Gb/s each way | exactly 400.000 Gb/s on both lines; no class sent without credit, the credit invariant held every cycle | `make test-top-credit_rate_64` |
| MAC rate with credits on, mixed and 9,216-byte frames, marker period 1,024 | 400 Gb/s each way | exactly 400.000 Gb/s on both lines for both, counted in line words over two whole marker periods | `make test-top-credit_rate_mixed`, `make test-top-credit_rate_jumbo` |
| MAC rate with credits on, one class slow beside seven at full rate, 9,216-byte frames | 400 Gb/s each way | 400.000 Gb/s on both lines | `make test-top-sched_slow_jumbo` |
| Relock without an RX reset, then 1 to 15 symbol errors in every third codeword, five relocks | every codeword with up to 15 errors delivered exact | 160 of 160 frames OK and exact, corrected and uncorrectable counts as the model, every decoder verdict as reedsolo | `make test-top-relock_errors` |
| FAULT words with the remote fault code in bypass codewords with a detected error, whole-codeword and one-symbol forms | poisoned with their blocks, no remote fault | REMOTE_FAULT clear, no frame ended with status 5, RX DROP_LINK_DOWN unchanged, the 20 frames over the FAULT words poisoned | `make test-top-bypass_fault_word` |
| Credit of frames marked bad, 40 of 253 bytes and 300 of every length, class buffer 216 units | the whole buffer back once everything is released | 216 of 216 units held, `tx_credit_ok` never low while idle, invariant held every cycle | `make test-top-credit_bad_frames` |
| CREDIT_EN set at both ports after 300 frames with credit off, receiver client holding everything | the gate closes at the 600-unit buffer | peak 562 units of a class, CBF_OVERFLOW 0, no client overflow | `make test-top-credit_enable_running` |
| Credit gating, class 3 with an 80-unit buffer and a slow client | only class 3 gated, 400 Gb/s | only class 3 gated; 400.000 Gb/s on both lines | `make test-top-credit_gated` |
| Lost last credit count of a gated class, other classes busy | open again within one refresh period | open 187 cycles after the line is clean, against the test's limit of 1,000 | `make test-top-sched_lost_busy` |
| Lost credit count with 9,216-byte frames in the other direction | open again within one refresh period | open 385 cycles after the line is clean, against the test's limit of 600 | `make test-top-sched_refresh_jumbo` |
| Counts of a low class under 288 units, no other class low, 9,216-byte frames the other way | within three message intervals, no slot beat | at most 912 cycles against 986, no slot beat | `make test-top-sched_low_small` |
| Counts of a low class with a 320-unit buffer, 9,216-byte frames the other way | within CBF_DEADLINE and one message interval (412 cycles) while under 16 slot words are owed | 28 of 28 counts timed after the slot debt of the session start was paid, longest 379 cycles, 15 slot beats, counts with a slot beat in 81 to 86 cycles | `make test-top-sched_low_age` |
| Retry with the window full across a sequence wrap and a lost codeword | every frame once and in order | 2,046 frames in the window at the wrap, the replay crossed the wrap, every frame once and in order; NACK 14 cycles, replay 33 cycles | `make test-top-sched_wrap_full` |
| MAC rate at the product marker period of 8,192 codewords | 400 Gb/s | 400.000 Gb/s each way with 64-byte and with 9,216-byte frames, run on the RTL of an earlier release, before its crossing, retry and decoder changes, and not run on this release; the mixed-frame and bypass cases of the target were stopped unfinished, and the target is not in CI | `make test-top-long` (throughput_64, throughput_jumbo) |
| Retry delivery through uncorrectable codewords, lost ACKs and sequence wrap | every frame exactly once and in order | every frame once and in order, sequence numbers wrapped, 185 uncorrectable codewords A to B and 71 B to A | `make test-top-retry_uncorr` |
| NACK latency, uncorrectable flag to NACK on the lanes | at most 40 cycles | 26 to 29 cycles, 12 of them the slot notice to the MAC, also in bursts of uncorrectable codewords and with slot debt owed | `make test-top-retry_uncorr`, `make test-top-sched_nack_burst`, `make test-top-sched_nack_debt` |
| Replay latency, NACK at the lanes to replay on the lanes | at most 48 cycles | 32 to 36 cycles | `make test-top-retry_uncorr`, `make test-top-dr02_nack_errors`, `make test-top-sched_nack_burst` |
| Bypass switch in traffic, 14 switches at marker periods 4 to 256 | latency step at the switch marker, losses only in the dropped lines | every frame end after the switch marker in the new mode; exactly the 3 frames whose START lay in the dropped lines lost and counted, none delivered as OK | `make test-top-bypass_switch` |
| Bypass switch with retry on | nothing lost, repeated or reordered | every frame once and in order, 15 frames replayed over 14 switches | `make test-top-bypass_switch_retry` |
| Link cut with a frame open on the client RX bus, retry off and on | RX DROP_LINK_DOWN as the model | 1 at B and 0 at A, as predicted | `make test-top-link_down`, `make test-top-link_down_retry` |
| Frame cut by a link drop, retry off | ends with status 5, counted; a frame the sender drops while the link is down is counted in TX DROP_LINK_DOWN | 4 of 4 cut frames end with status 5, RX DROP_LINK_DOWN 4; B's TX DROP_LINK_DOWN 4, the 3 frames cut on B's line by its IDLE words and the 1 frame started while the link was down, and every other client frame whole on B's line | `make test-top-link_down_cut` |
| Frames across a loss of lock and a remote fault in traffic, retry off and on, and retry switched off while the link is down | no data, TERM, ERROR or ABORT word outside a frame; a frame cut on the line never continued, and counted in TX DROP_LINK_DOWN; every frame taken with `tx_ready` high and not cut on the line sent whole; START words without ACK after retry is off | all hold in six losses of lock at A (A sends FAULT words, B IDLE words), and in 16 remote faults of 101 to 119 cycles with 60-byte frames (15 frames cut on the line, each ended by the ERROR word of the cut and counted, none dropped at the MAC input) | `make test-top-cut_relock`, `make test-top-cut_relock_retry`, `make test-top-cut_relock_retry_off`, `make test-top-held_remote` |
| Both lines cut in traffic until both ports show local fault, retry on, twelve rounds at their own seeds, cut points and line delays | sessions back after every drop, no frame left open on the line | both sessions back in every round, 84 to 168 cycles after the link returned, with one INIT each; every START on both lines ended by TERM, ERROR, ABORT or FAULT words before the next START; every frame at most once and in order, all frames after the last drop delivered | `make test-top-drop_both_retry` |
| Retry switched off at both ports while the link is down, three rounds | no part of a frame of the retry session on the line after the return, no RETRY status with retry off | no ABORT and no fragment on either line after the return, every START without ACK, no RETRY status, 48 of 48 checks | `make test-top-retry_off_down` |
| Retry unit and MAC transmitter, 16 drops with the retry mode toggled while the link is down; ABORT-ended frames with retry off | every frame on the line whole and of the new mode; an ABORT-ended frame with retry off ends with status 5 | 18,591 checks pass; 77 of 77 ABORT-ended frames delivered with status 5 | `make test-llr-mode_change`, `make test-llr` (retry_off_abort) |
| Frames across RX and core resets at 20 phases each, retry off and on | every OK frame whole and exact, every frame ended, once and in order with retry on | every OK frame whole and exact and every frame ended in all four tests, once and in order with retry on, and every status across each reset as the interface description gives it; 100 RX resets at random points of back-to-back frames (12 with retry on) end every frame that crossed whole and reached the client bus from core edge 2 with status 5 | `make test-top-reset_phases_rx`, `make test-top-reset_phases_core`, `make test-top-reset_phases_rx_retry`, `make test-top-reset_phases_core_retry` |
| Counts with three classes low throughout and five at full rate, 9,216-byte frames the other way | a changed count on the lanes within 17G + 72 cycles, a low class within 7G + 42; the test checks the older, tighter 5,387 and 2,237 cycles | longest 5,036 cycles for a full-rate class and 2,166 for a low class; 400.000 Gb/s each way | `make test-top-credit_low_three` |
| ACK age and rate at the 850-cycle round trip of the budget (322 cycles of line each way), retry and credits on | ACK within F + 20 cycles while frames flow (106 with the model's decoding), 400 Gb/s each way, the sender never held by the replay buffer | ACK age 26 cycles with 9,216-byte frames and 93 with mixed frames; at most 803 and 836 of 1,024 beats in the replay buffer; 400.000 Gb/s each way | `make test-top-ack_round_trip_budget` |
| The same with 425 cycles of line each way | as above | fails with 9,216-byte frames; the figures and their conditions are in the known issues | `make test-top-ack_round_trip` |
| Stale INIT_ACK after a link drop, partner's core reset and its first INIT lost | the session starts | nothing of the old session sent after the drop; session up 1,499 cycles after the link returned | `make test-top-stale_init_ack` |
| NACK left outstanding on a one-way link | resends within the slot debt limit, 400 Gb/s | slot debt at most 40 words against 47; 400.000 Gb/s | `make test-top-nack_one_way` |
| MAC rate with an outstanding NACK resent every 604 cycles, N = 1,024, short frames at full rate | 400 Gb/s, TX latency at most 24 cycles | 399.925 Gb/s with 64-byte frames, 399.929 with 65-byte and 399.812 with 64- to 71-byte frames, TX latency at most 24 cycles; the MAC alone 399.934 and 399.973 Gb/s (see the known issues) | `make test-top-nack_rate_short`, `make test-mtx-nack_rate` |
| Three or more messages in a beat | at most one message word a block, none dropped | 128 beats with three or more, at most four a beat, none in the same block; RX_MSG_DROP 0 at both ports | `make test-top-msg_three` |
| Core reset of the receiving end under credits | end mark, rebase, no replay owed | passes, 44 checks | `make test-top-credit_reset_core` |
| Core reset with a client frame open and `cr_drained` held low | end mark alone with status 5 in the first cycle out of reset | in the first cycle out of reset, alone, status 5, zero data, at seeds 1 to 3 | `make test-top-reset_open_held` |
| Statistics of both ports after retry traffic with errors and replays | every counter as the model | every TX and RX bank counter and the unit event counters equal the C model | `make test-top-counters` |
| Frames dropped at a low credit gate, client ignoring `tx_credit_ok` | dropped and counted, left out of the TX bank | 16 of 256 class 3 frames dropped as an independent predictor of the gate rule gives; CBF_DROP 16, TX bank 240 frames | `make test-top-credit_gate_stats` |
| Retry unit, timeout after every NACK of one loss event is lost | exactly once and in order | recovered by the timeout replay, every frame accepted once and in order | `make test-llr` (nack_lost) |
| Retry unit, NACK while the replay buffer is full | replay from the NACKed frame, every frame once and in order | 15 frames in 1,024 beats, replay 4 cycles after the NACK, every frame once and in order | `make test-llr` (nack_buffer_full) |
| Retry unit, ACK carried in START words | taken by the window test, ignored outside it | 1,162 START ACKs moved the oldest unacknowledged number as the model did, 868 outside the window ignored; 531 and 753 on a lossy line | `make test-llr` (start_ack, start_ack_lossy) |
| Wait of a new ACK for a START word, frames back to back | one frame | at most 81 cycles with 9,216-byte frames (limit 87), 79 with mixed frames, 3 to 4 with 64-byte frames; every START carries the E of the cycle its beat was formed | `make test-mtx` |
| PCS message queue at a link drop and a core reset | nothing of the old session sent after it; one message word a block | both hold in directed and random drops; a resent NACK waits while 16 slot words are owed | `make test-pcs` |
| Retry unit, replay start after a NACK at its input | 4 cycles in the plan | 4 cycles without back-pressure from the MAC, 5 to 9 with it | `make test-llr` |
| Retry window and replay buffer | 2,047 frames, 1,024 beats | 2,046 frames in 1,023 beats at sequence wrap; 1,024 beats full | `make test-llr` (wrap_full, window) |
| Lock under 32 cycles of skew, lane reorder and +-200 ppm | lock | locked, skew register 32, lane map correct, no frame lost | `make test-top` (bringup, ppm) |
| 15 errors in every codeword, markers included | lock kept, frames exact | lock kept, every frame exact | `make test-top` (markers_15) |
| MAC rate of the transmitter alone with forced slot beats | 400 Gb/s | 400.008 Gb/s with 1,420 slot words paid back | `make test-mtx` |
| Key-equation solver latency | fixed | 16 cycles for every codeword at 100 symbols a cycle (three engines) and at 20 (one engine), 0 to 15 errors, uncorrectable and back-to-back codewords | `make test-fkes` |
| Syndromes, Chien search and Forney | verdict by E + 26 | verdict at E + 25 for every codeword at 100 symbols a cycle, and at E + 38 at 20; every codeword exact against reedsolo at both widths | `make test-fcor` |
| Encoder and syndromes at both widths | exact | every codeword exact at 100 and 20 symbols a cycle | `make test-fenc`, `make test-fsyn` |
| Crossing resets of either domain in traffic | nothing read that was not written since the reset, nothing lost after it | 70 resets (25 RX, 25 core, 20 with the FIFO near full), every check passed | `make test-cdc` |
| Transmit lanes in a core reset | zero from the assertion to release edge 15, first codeword after edge 16 | as specified, with stale words driven at the encoder input; at the top level zero in every cycle of the reset and after release edges 1 to 15, the marker after edge 16 at bit 0 of lanes 0 to 3 and bit 5 of lanes 4 to 7, no lane word from before the reset repeated | `make test-lane` (reset_in_traffic), `make test-top-reset_core_lanes` |
| Credit counts with three classes low beside five changing | every changed class within 16 hand-overs, a low class within 6 | at most 15 and 6 hand-overs, seeds 1 and 2 | `make test-cbf` (lowmany) |
| Word buffer of the MAC transmitter under runs of short frames | no IDLE word beyond the deficit idle count | none at the seed that showed two, and at 17 more seeds | `make test-mtx` (ratemix_short_runs) |
| Marker and slot debt on a line with no frames | every IDLE word pays the debt while no message waits | 80 marker beats and 25 slot beats paid, debt within 0 words of the model's share rule, longest debt 11 cycles | `make test-mtx` (idle_debt) |
| Several ACKs in one cycle, in message words and a START word | the one furthest ahead of A among those in the window | as the model in every case | `make test-llr` (ack_several) |
| A START held in the MAC receive path behind the partner's new INIT (sequence number 509, then 0) | the frame judged in the old session and dropped, no future frame, no NACK, nothing of it delivered in the new session | pass, 255,263 checks | `make test-llr-init_behind_start` |
| Old-session frames at B across a retry switch and twelve link drops | B delivers what the model expects, drops what starts while its receive session is down and counts each in RX DROP_LINK_DOWN, no future frame, no NACK | pass, 36 checks | `make test-top-drop_init` |
| Credit unit: bad frames of 18 lengths, CREDIT_EN set in traffic, a beat held across a session start, 30 lower CBF_TX_BUF writes, a beat taken just before a drop with retry on and with retry off | both ends count the same units, no start of an obeying client dropped, nothing sent uncharged, and with retry off the beat sent whole | pass, seed 1 | `make test-cbf` (badcharge, creditset, restart, lowbuf, dropbeat, dropkeep) |
| PCS receiver and transmitter: FAULT words in bypass codewords, bad words beside a START, several NACKs whose words complete in one lane cycle, NACK copy placement, frames cut by fault words, the NACK notice | as the line format specification and the retry description | remote fault 0 times from 75 FAULT words of bad codewords and once from good ones; 12 STARTs delivered beside bad words, each of 28 bad words counted; the newest NACK of every lane cycle taken, also for pairs that end in two raw lines (103 of 103 at shift 60); every cut frame stopped and counted once; every NACK slot request after 12 cycles of notice | `make test-pcs` |
| MAC receiver: bursts of runts, empty and 64-byte frames at minimum gaps (up to eight starts a beat), frames of 9,217 to 9,516 bytes, beats of empty frames and MSG words | whole frames lost at overflow, nothing repeated or reordered; oversize cut at 9,216 bytes; each event counted in full | 1,760 frames exact, 4 cut with status 2 and 161 lost whole in 71 overflow cycles (1,093, 2 and 73 with poisoned codewords); every oversize frame cut at 9,216 bytes; empty-frame and message-drop counts as the model | `make test-mrx` (burst, burstpoison, oversize, dense) |
| Decoder after a codeword cut mid-way (a relock without an RX reset) and after marker codewords zeroed from one symbol on, 1 to 15 errors in every codeword | every codeword exact or poisoned, never corrected with another codeword's values | every beat as the reference and every codeword as reedsolo, at 100 and 20 symbols a cycle (relock 1,639, tail 828 checks at 100) | `make test-fcor` (relock, chain-relock, syms20-relock, tail, chain-tail, syms20-tail) |
| Clock crossing latency | constant within one cycle | 3.0 to 4.0 core cycles at +-200 ppm | `make test-cdc` |
| Deskew | 32 cycles | 32 cycles from N = 16; 9 at N = 4 and 20 at N = 8 | `make test-lane`, `make test-lane-lock_n4_skew32_ambiguous`, `make test-lane-lock_n8_skew32_ambiguous` |
| Lock among false markers | every lane locks and the lanes align, never on a false marker | 31 of 31 starts aligned within 300 cycles (slowest 272) with false markers in most slots; relock after an RX reset in at most 268 cycles against 292; no lane locked on a false marker, at seeds 1 to 9 | `make test-lane-lock_marker_flood`, `make test-lane-relock_fragment_flood` |

Coverage of the RTL from `make coverage` after the `.ci/run` above. Verilator counts a
line as a statement block and a branch as each arm of an `if`, `case` default or
`?:`. The 26 exclusions in `dv/coverage/exclusions.txt` cover the behavioural RAM
model and 25 functions that only build localparam tables while the design
elaborates.

| Unit | Lines | Branches |
|---|---|---|
| fenc | 100.00 % (227) | 98.96 % (96) |
| fsyn | 100.00 % (102) | 100.00 % (44) |
| fkes | 100.00 % (71) | 100.00 % (34) |
| fcor | 100.00 % (532) | 100.00 % (118) |
| lane | 98.74 % (635) | 96.05 % (228) |
| pcs | 100.00 % (545) | 98.78 % (164) |
| cdc | 100.00 % (178) | 98.39 % (62) |
| mtx | 99.84 % (617) | 99.53 % (212) |
| mrx | 100.00 % (707) | 100.00 % (220) |
| csr | 100.00 % (512) | 100.00 % (92) |
| llr | 100.00 % (611) | 99.48 % (194) |
| cbf | 100.00 % (555) | 96.15 % (104) |
| whole port | 99.78 % (5,444) | 98.81 % (1,598) |

All 96 cover points and bins in the bound cover checkers were hit.

Proofs, from `make formal`:

| Target | Module | Property | Depth |
|---|---|---|---|
| `formal-lane` | lane lock state machine | never drops lock on raw markers while aligned, drops it after exactly the configured number of bad post-FEC verdicts | k-induction, 12 |
| `formal-lane` | lane marker candidate list, 4 entries, any marker distance | reports lock only at a hit whose lane number was seen exactly one marker distance earlier | k-induction, 8 |
| `formal-cdc` | crossing run handshake and pointers, with a reset of either domain at any step | nothing read that was not written since the last reset of both sides, nothing lost or duplicated between resets, at clock ratios 2:3, 3:2, 3:4 and 4:3, with the synchronizer wrappers and with synchronizers that resolve one edge late | bounded, 100 steps |
| `formal-llr-rx` | retry receiver with its session, frames of any length and any number of starts a beat | every delivered start carries the expected number E, nothing delivered twice or past E, E only moves forward, by at most eight a beat | k-induction, 6 |
| `formal-llr-tx` | retry sender at proof size (4-beat buffer, window of 7) | window, buffer fill and no-overwrite limits, tail behind the oldest frame, replay reads intact beats, replay starts at the NACKed frame and segment, cumulative ACK only forward | k-induction, 8 |
| `formal-cbf` | credit sender, 2 classes, 8-bit counts | every start fits its class's balance | k-induction, 3 |
| `formal-cbf` | same, with CREDIT_EN free | credits held plus in flight equal the buffer, per class | bounded, 7 steps |
| `formal-llr` | retry unit mutant rows 32, 34 and 35 | equivalent to the product | k-induction against a miter |

Each proved property also runs as a concurrent assertion in the bound checkers
of `test-llr`, `test-cbf` and the top-level tests. The retry protocol models
pass in rumur (`make model`; 1,009,841 and 484,287 states), which were not run
again for this release.

Mutants, from the mutant rows of `make ci`: the table has 36 rows of deliberate
test bugs, all joined. Each is killed, waived as proved equivalent (two rows) or
proved equivalent by its own target (rows 32, 34 and 35). Row 34 became
equivalent when the retry mode input of `llr` was registered, because the
receive session flag that it changes is read only with retry on. Row 20 left the
table earlier, because its line in the old crossing run state machine is gone.
Rows 17, 22, 23, 25, 26, 31, 34 and 36 to 39 follow lines that moved in this
release. A mutant run stops at the first check that its testbench
reports failed.

Synthesis and layout at 425 MHz in ASAP7 are in `syn/README.rst`, with the
commit of the RTL behind each figure. Slack is the worst setup slack in
picoseconds. The unit netlists of the port timing below are those of this
release: `pcs`, `llr`, `mtx`, `mrx` and the glue were synthesized at commit
`e7721d7`, and the other units at `51fab2b`, whose RTL of those units is
unchanged in the release.

| Unit or run | Result | Target |
|---|---|---|
| Every unit at full size | fits the machine; largest `lane` 533,389 cells; `mrx` 246,473 cells; unit figures in `syn/README.rst` | `make -C syn synth-<unit>` |
| Whole port from the twelve unit netlists and the glue | 2,095,677 cells, 332,996 um2; setup +2.7 ps on `clk_core` (client input `tx_sop` into `cbf` at the 60 % input delay) and +185.3 ps on `clk_rx` at WC, +462.6 and +884.9 ps at BC; crossing paths +2,184.4 ps into `clk_rx` and +1,755.7 ps into `clk_core` at WC; no failing path | `make -C syn synth-port` |
| cbf layout (commit `29979d9`) | passes: every net routed, no router violation, setup +21.9 ps (WC) and +404.9 ps (BC), hold +54.1 ps (WC) and +3.1 ps (BC), 31,507 cells | `make pnr UNITS=cbf` |
| csr layout (commit `9fc923d`, unchanged since) | passes: setup +5.7 ps (WC) and +102.2 ps (BC), hold +45.2 ps (WC) and +2.1 ps (BC), 46,803 cells | `make pnr UNITS=csr` |
| fcor parts at 20 symbols | `bd_fcor_asm` at `eb37f14` passes (setup +23.7 and +465.5 ps, hold +41.3 and +6.3 ps, 10,744 cells); `bd_fcor_seq` and `bd_fcor_forney` at `d38e3cd`, unchanged since, pass (+286.1 and +22.4 ps at WC, hold at BC +6.2 and +6.9 ps); `bd_fcor_chien` at `51fab2b` passes (setup +335.9 and +608.5 ps, hold +74.5 and +8.6 ps, 24,686 cells); `bd_fcor_store` fails setup (-736.8 ps at WC) only on paths from inputs through gates to outputs, every register endpoint passing, and `bd_fcor_mode` (259 cells) fails setup by 680.7 ps at WC on such a path; `bd_fcor_mk` and `bd_fcor_deg` at `51fab2b` pass (+44.0 and +138.4 ps at WC, hold at BC +65.4 and +6.4 ps); `bd_fcor_cut` (26,523 cells) fails setup by 70.9 ps at WC on a path from its input `bd_fcor_as_shift` at the 60 % budget, which starts at a register of `bd_fcor_asm` in the port; all 0 DRC, 0 open | `make pnr UNITS=fcor PART=<module>` |
| fsyn layout at 20 symbols, hold margin 20 ps | passes: setup +45.7 ps (WC) and +476.3 ps (BC), hold +51.6 ps (WC) and +9.4 ps (BC), 22,590 cells | `make pnr UNITS=fsyn` |
| Reset from X at gate level in Icarus | every control output known from cycle 16 to 400 for the netlists of this release of `pcs`, `mtx` and `llr`; `cbf`, `fcor`, `mrx`, `lane`, `csr` and `cdc` passed it on netlists of the same RTL from an earlier synthesis, and their netlists of this run were not checked | `make gate-reset-<unit>` (`dv/gate/README.md`) |
| Top-level test on netlists | `throughput_64` (N = 16, 2,000-cycle window) passes, 25 checks, with the glue, `pcs` and `llr` netlists of this release, and again with the glue and the `mtx` netlist; the other units ran as RTL | `make gate-test GATE_UNITS="port pcs llr"`, `make gate-test GATE_UNITS="port mtx"` |

Every layout in the table is of logic that the release does not change,
because this release changes only `pcs`, `llr`, `mtx` and the glue, none of
which has been laid out. `pcs`, `mtx`, `mrx`, `llr`, `lane`, `cdc`, `fenc` and
`fkes` were not laid out.

## Known issues

Tests that fail stay in the suite. `dv/known_issues.txt` lists their targets,
which run in CI and are reported without failing it.

| Issue | Reason or state |
|---|---|
| ACK delay on a 2 us link (`make test-top-ack_round_trip`) | Every START word carries the receiver's E, so while frames flow an ACK is at most F + 20 cycles old, and `test-top-ack_round_trip_budget` passes at the 850-cycle round trip of the budget (322 cycles of line each way). With 425 cycles of line each way (marker period 1,024, credit buffers of 1,024 units a class, LLR_ACK.FRAMES 1, a 6,000-cycle window) the round trip with both port paths and the frame is about 1,058 cycles, past the budget. In this release's run the replay buffer then wanted 1,037 of its 1,024 beats with 9,216-byte frames, and that rate window ended with 166 words of marker debt owed, so no rate was measured for them. The ACK ages (82 and 83 cycles, 94 and 85 with mixed frames) meet the bound of 106. The test's one window of mixed frames ran at 400.000 Gb/s each way, under its own conditions only: the frames of `mixed.pcap` (96 frames of twelve sizes from 60 to 9,212 bytes and 32 of random length) in file order behind the 9,216-byte frames still queued, classes 0 to 7 in turn, each frame released 8 cycles after delivery, and one window of 6,000 cycles. The rate of a mix depends on its order, classes, release delay and window, and no other case of it was measured, so 400 Gb/s at 425 cycles of line each way is listed as missed for mixed frames too, as it is for 9,216-byte frames and for mixes with more long frames. Two attempts were made. |
| Message scheduling review | The review of the ACK rule and the class order (design review, ACK placement and class order) left three findings without a test. The replay buffer figures assume full client beats, and no budget is given for frames that leave most of a beat empty (A2). The ACK_CREDIT bound of an idle line leaves out the slot words formed during its wait (A3). The slot debt after a NACK is given by arithmetic and not measured (A10). |
| `make test-top-retry-long` | Its link-up limit now follows the marker period (four periods and 20,000 cycles). On the previous release's RTL at N = 8,192 the link came up after 178,320 cycles, and the target was not run on this release. `sched_ack_age` measured 347 cycles from a frame's delivery at B to its ACK on B's line (662 in the release before) and fails, because it still checks the 264 cycles of the old budget, not the specification's LLR_ACK.TIME + G + 20. `credit_rate_mixed` had not finished when this release was cut, so no rate is given. Not in CI. |
| `make test-lane-lock_n4_skew32_ambiguous` and `make test-lane-lock_n8_skew32_ambiguous` fail | 32 cycles of skew cannot be resolved at marker periods 4 and 8, because markers closer than twice the skew make the lane pairing ambiguous. The specification limits the range there. |
| Lane search limits | A lane follows at most 64 candidate positions, and only the first two offsets of a lane word that pass the six-piece screen get the full error count. A line with more than 64 false good markers in one marker distance, or with two offsets ahead of the marker that pass the screen, can still delay lock. In `lock_marker_flood` at seed 1 one lane's list was full for 19 cycles and dropped 6 of 2,059 hits, and every start still aligned in time. |
| Unit timing at unit level | Timed alone, each unit gives its inputs and outputs 60 % of the period outside it, so `pcs` (-812.1 ps from `bd_mtx_beat` into the message queue count), `mtx` (-315.4 ps from `bd_pcs_slot_req` into the admission), `llr` (-804.5 ps from `bd_cbf_tx_sop` into the replay count table), `fcor` and `mrx` fail on paths that start or end at another unit. The same paths pass in the port timing, where they start at the other unit's registers (`syn/README.rst`). Every path inside a unit passes at both corners. `mrx` needs 38 to 47 minutes of synthesis on this machine, and the port timing run about 9 GB, so it cannot run beside a detailed route. |
| Layout (`make pnr`) | `cbf`, `csr` and `fsyn` at 20 symbols pass laid out whole. Of `fcor` at 20 symbols `bd_fcor_asm`, `bd_fcor_seq`, `bd_fcor_forney`, `bd_fcor_chien`, `bd_fcor_mk` and `bd_fcor_deg` pass, `bd_fcor_store` and `bd_fcor_mode` fail on input-to-output paths, which cannot pass with 60 % outside on both sides, and `bd_fcor_cut` fails by 70.9 ps on a path from an input at the 60 % budget; `bd_fcor_value` and `bd_fcor_bank` were not laid out. `pcs` and `llr` cannot be laid out by parts, because `bd_pcs_snoop` and `bd_llr_tx` are past 40,000 cells with no smaller module, and `bd_llr_rx` was not laid out again after it failed setup by 214.1 ps in the previous release. `mtx` (242,183 cells) and `mrx` (246,473) have no reduced-size build and were not laid out, nor were `cdc`, `lane`, `fenc` and `fkes`. A detailed route of 20,000 to 47,000 cells needs 10 to 13 GB, so one layout runs at a time. |
| MAC rate with NACKs resent (`make test-top-nack_rate_short`, `make test-mtx-nack_rate`) | From the start of the 12-cycle NACK notice the MAC holds back admission room for the SLOT words, 4 words more a cycle up to 24, so that the TX latency stays within 24 cycles while NACKs are sent. At full rate that hold can leave the word buffer short of what the three stages in front of it need, and the filler IDLE words sent then are not owed back. With a NACK resent every 604 cycles at N = 1,024 the MAC rate is 399.925 Gb/s with 64-byte frames and 399.812 Gb/s with 64- to 71-byte frames, against 400 Gb/s. Two attempts were made. Holding at most 16 words until the last four notice cycles gave 400.000 Gb/s with 64- and 65-byte frames and 399.988 Gb/s with 64- to 71-byte frames, but 25 cycles of TX latency for 3 of 28,491 frames in `txlat_nack`, and counting the stage in front of the buffer at its real words did not remove that conflict in the unit test. The hold that keeps the latency was kept. Owing back the filler words that the hold forces, as SLOT words are owed, would change the debt rule and was not tried. |
| Link drops and mode changes, cases not tested | A frame whose START reached the receiver's delineation before its lanes lost lock, and whose first segment had not yet reached the client bus, is not covered by the link-down rule, so the next START would end it with status 2 (found by reading, no test shows it). In `drop_both_retry` the check that a frame open on the client RX bus at the fall ends with status 5 never ran, because with no signal the open frame is poisoned and ends with RETRY before local fault rises. Not examined: a frame open on the client RX bus when retry is switched off with the link up, old-session messages in the PCS queue after such a change, and a CTRL write within about 2 cycles of the link's return, where the MAC's discard follows the registered link state. With retry on, frames not acknowledged at a drop are discarded (at most once across a drop, as the retry and credit protocol states), so `drop_both_retry` checks delivery at most once and in order and that every frame after the last drop arrives. |
| Statistics gaps | Crossing insertions are counted in every core cycle without a beat between frames, parity gaps included, so only a bound is checked. |
| Synthesis size | At 100 symbols a cycle `lane` is 533,389 cells, `fcor` 334,871, `mrx` 246,473, `mtx` 242,183 and `fkes` 194,135. |
| Inputs through `llr` | `bd_pcs_msg_ready`, the `bd_cbf_cr_*` inputs and `bd_cbf_hold_init_ack` end at registers in `llr`, and the sent report to `cbf` leaves `llr` registers with a 10 % input budget at `cbf`. The client TX bus reaches `llr` at the port too, because it records the link state of each hand-over; the port timing passes with it. |
| Gate-level top-level test | Only `throughput_64` ran on this release's netlists, once with the glue, `pcs` and `llr` and once with the glue and `mtx`, the other units as RTL. The whole port has not run a top-level test as netlists, because its Verilator step needs far more memory than the machine leaves beside other jobs. In a build with the `mtx` netlist, `drop_held` cannot check that A's MAC held words at the remote fault, because that probe reads a signal inside `mtx`. |
| RX stamps across a counter load (`timestamps_incr`) | The RX stamp is counted back from the counter of a later cycle, so a frame that arrived before a load and is stamped after it can carry the loaded time base, larger than the counter of its arrival cycle by the step of the load. This is stated as a rule in the time counter section of `doc/interface.rst` and checked by `timestamps_incr`, but it is a weaker promise than a stamp exact to the cycle. TX stamps are taken in the departure cycle and are exact across loads and `TIME_INCR` writes at seeds 1 to 3. |
| Crossing reset paths | Every path between the two clocks has a maximum datapath delay of one period in `syn/constraints.sdc`, and the `cdc` synthesis run times it (worst crossing slack +1,755.7 ps into `clk_core` and +2,184.4 ps into `clk_rx` at WC). The `cdc` run also times the assertion of each reset at every register output of both sides, bounded to one period after the reset input. Into `clk_core` it fails at WC by 882.9 ps (`rst_rx_n`) and 779.2 ps (`rst_core_n`) after synthesis, because one unbuffered AND gate drives 1,364 clear pins, so these paths must be read again after the reset nets are buffered, and `cdc` has not been laid out. The port run does not time them, and its crossing figures cover data pins only. |
| CI processor time | `make ci` used 6,507 s of processor time in the last `.ci/run`, past the 6,000 s aim, on a machine shared with a gate-level testbench build. No run of this release was made on an idle machine or on two cores, so whether `make ci` fits two cores within 120 minutes is not known; at 6,507 s of processor time on two cores it would need about an hour. |
| Proof depths | The crossing proof with resets is bounded at 100 steps at each of its four clock ratios, and the credit balance proof at 7 steps (9 before this release), because no solver closed its induction step and, with CREDIT_EN free and the new session start and buffer holds, depth 8 ran past two minutes. |
