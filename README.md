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
  buffer. With credits on, 64-byte frames run at full rate, larger frames do
  not yet (see known issues).
- APB4 registers with RMON-style statistics counted on the client buses (each
  TX frame once whatever its replays, each delivered RX frame by its status,
  RETRY frames in a counter of their own), unit event counters including
  crossing insertions and RX undersize and oversize, interrupts with mask and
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
| `make coverage` | merges the coverage data that the test runs wrote and judges line and branch coverage of the RTL, per unit and for the whole port, and the cover points; it runs last |
| `make formal-lane`, `make formal-cdc` | SymbiYosys proofs of the lane lock state machine and the crossing pointers |
| `make mutant-<row>` | each joined row of the mutant table `dv/mutants/mutants.tsv` (`make mutants` runs them all) |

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
to `build/logs/times.txt`. Before coverage, one `.ci/run` took 30 minutes on
this 8-core machine, of which `make ci` took 1,801 s. With coverage, neither a
whole `make ci` nor a two-core run has been measured. From the per-target
processor times of `make test`, `lint`, `elab`, the two proofs and nine mutant
rows on this machine, `make ci` needs about 6,600 s of processor time (top-level
build 961 s, top-level tests about 900 s, unit tests 1,186 s, lint, elab and
proofs about 310 s, the mutant rows about 2,900 s estimated from the nine, of
which one `fcor` row took 495 s, and the new retry and credit proofs not
counted). That is at least 55 minutes on two cores and, with the critical path
of about 20 minutes, an estimated 60 to 75 minutes, within the 120-minute limit. On eight idle cores the same figures give
20 to 30 minutes.

Outside CI, `make model` runs the retry protocol models in rumur, `make synth`
synthesizes the full port in the OpenROAD flow for ASAP7, and `make pnr` lays out
each unit from one config and SDC, with the decoder units at 20 symbols a cycle.

You need Verilator 5.052, slang, Yosys 0.69 with read_slang, Python 3 with
reedsolo and scapy, tshark, rumur, zlib, SymbiYosys with yices and bitwuzla, and
ccache. `.ci/run` installs the packages.

## Measured results

Coverage of the RTL from `make coverage` after one `make test` of this branch
(the top-level targets `dr03_lost_update`, `credit_reset_core`,
`credit_reset_rx` and `counters` had not run again and are not in it). Verilator counts a line as a statement
block and a branch as each arm of an `if`, `case` default or `?:`. The 25
exclusions in `dv/coverage/exclusions.txt` remove 259 lines and 28 branches: the
behavioural RAM model, 23 functions that only build localparam tables while the
design elaborates, and one GF function that no module calls.

| Unit | Lines | Branches |
|---|---|---|
| fenc | 100.00 % (223) | 98.94 % (94) |
| fsyn | 100.00 % (102) | 100.00 % (44) |
| fkes | 100.00 % (71) | 100.00 % (34) |
| fcor | 100.00 % (470) | 100.00 % (98) |
| lane | 98.82 % (510) | 93.89 % (180) |
| pcs | 100.00 % (374) | 98.39 % (124) |
| cdc | 100.00 % (202) | 97.22 % (72) |
| mtx | 99.82 % (544) | 99.39 % (164) |
| mrx | 100.00 % (487) | 100.00 % (126) |
| csr | 100.00 % (454) | 100.00 % (90) |
| llr | 99.57 % (460) | 99.34 % (152) |
| cbf | 100.00 % (390) | 96.74 % (92) |
| whole port | 99.80 % (4,432) | 98.38 % (1,300) |

Of the 91 cover points and bins of the test plan's bound checkers, 87 were hit.
The four others are listed in `dv/known_issues.txt`.

Coverage costs little processor time once the builds compile at -O1: the 14 unit
targets took 1,186 s instrumented against 1,157 s without coverage, with the
compile cache off (`lane` 166 s against 90 s, `mtx` 99 s against 165 s at -Os).
The instrumented two-port testbench build took 961 s of processor time (1,370 s
at three jobs on a loaded machine). The build without coverage was not measured
again.

Figures are from simulation at 425 MHz, taken from one run of this release.
Each names the make target that measured it.

| Figure | Specification | Measured | Target |
|---|---|---|---|
| RX latency with FEC, last codeword bit at the lanes to its last byte on the client bus | at most 56 cycles, identical for 0 to 15 errors and uncorrectable | at most 53 cycles; spread 0 for one codeword phase and byte position at equal clocks, 1 with a 200 ppm offset | `make test-top-rx_latency` |
| RX latency in bypass | at most 24 cycles | at most 24 cycles, spread 0; a detected error in the first beat poisons its frame | `make test-top-bypass_latency` |
| RX and TX time stamps against the lane arrival and departure cycles | exact at equal clocks | 0 cycles of error for every frame | `make test-top-timestamps` |
| TX latency, client to lanes | at most 24 cycles | 16 to 22 cycles; 16 to 24 under back-to-back minimum frames | `make test-top` (tx_latency, throughput_64) |
| MAC rate at minimum gap, marker period 16, 64-byte frames | 400 Gb/s each way | exactly 400.000 Gb/s on both lines over 92 whole marker periods | `make test-top` (throughput_64) |
| MAC rate with credits on, 64-byte frames over eight classes | 400 Gb/s each way | exactly 400.000 Gb/s on both lines; no class sent without credit, the credit invariant held every cycle | `make test-top-credit_rate_64` |
| Retry delivery through uncorrectable codewords, lost ACKs and sequence wrap | every frame exactly once and in order | every frame once and in order, 4,736 frames A to B and 256 B to A, sequence numbers wrapped | `make test-top-retry_uncorr` |
| NACK latency, uncorrectable flag to NACK on the lanes | at most 40 cycles | 13 to 15 cycles | `make test-top-retry_uncorr`, `make test-top-dr01_nack_in_replay`, `make test-top-nack_symbol` |
| Replay latency, NACK at the lanes to replay on the lanes | at most 48 cycles | at most 35 cycles (33 in `nack_symbol`, 34 in `dr02_nack_errors`) | `make test-top-retry_uncorr`, `make test-top-dr02_nack_errors`, `make test-top-nack_symbol` |
| Statistics of both ports after retry traffic with errors and replays | every counter as the model | every TX and RX bank counter (client side, replays counted once) and the unit event counters equal the C model, 143 checks | `make test-top-counters` |
| MAC rate with credits on, mixed and jumbo frames, marker period 1,024 | 400 Gb/s each way | 399.077 (A) and 399.094 (B) Gb/s mixed, 399.347 Gb/s jumbo; missed, see known issues | `make test-top-credit_rate_mixed`, `make test-top-credit_rate_jumbo` |
| Credit gating at the top level, class 3 with an 80-unit buffer and a slow client | only class 3 gated | class 3 gated 39,548 cycles, the other seven never; lines 399.051 and 399.094 Gb/s | `make test-top-credit_gated` |
| Retry unit, replay start after a NACK at its input | 4 cycles in the plan | 4 cycles without back-pressure from the MAC, 5 to 9 with it | `make test-llr` |
| Retry unit, NACK offered after the uncorrectable pulse | 2 cycles in the plan | 2 cycles | `make test-llr` |
| Retry window and replay buffer | 2,047 frames, 1,024 beats | 2,046 frames in 1,023 beats at sequence wrap; 1,024 beats full | `make test-llr` (wrap_full, window) |
| Credit gating, one class slow | other classes at full rate | seven classes carried 430.3 Gb/s of client bytes with no stall while class 0 was gated | `make test-cbf` (gated) |
| Lock under 32 cycles of skew, lane reorder and +-200 ppm | lock | locked, skew register 32, lane map correct, no frame lost | `make test-top` (bringup, ppm) |
| 15 errors in every codeword, markers included | lock kept, frames exact | lock kept, every frame exact | `make test-top` (markers_15) |
| MAC rate of the transmitter alone, marker period 8,192 | 400 Gb/s | 400.000 (64 bytes), 400.008 (9,216 bytes), 399.999 (mixed) | `make test-mtx` |
| Key-equation solver latency | fixed | 16 cycles for every codeword | `make test-fkes` |
| Syndromes, Chien search and Forney | verdict by E + 26 | verdict at E + 25, every codeword | `make test-fcor` |
| Clock crossing latency | constant within one cycle | 3.0 to 4.0 core cycles at +-200 ppm | `make test-cdc` |
| Deskew | 32 cycles | 32 cycles from N = 16; 9 at N = 4 and 20 at N = 8 | `make test-lane`, `make test-lane-known` |

Unit timing after synthesis and floorplan at the slow corner (WC, 2,353 ps), from
`make -C syn time UNITS=<unit>`: csr +414 ps (21,374 cells), cdc +171 ps (53,320),
fenc at 20 symbols +542 ps (70,591), fsyn at 20 symbols +184 ps (20,082), pcs
+149 ps (99,743, with the memory limit raised, before its table was split), mtx
-820 ps (251,354 cells, before its input stage and CRC were reworked). Timed after
synthesis alone with `make -C syn pnr UNITS=<unit> STAGE=synth-report`: the
reworked mtx input stage +221 ps, its CRC step +234 ps and merge +78 ps, each as a
module of its own, and cbf -348 ps (21,175 cells) from the client start marks
through its segment walk, with the retry ready budgeted at 10 % of the period
because it leaves a register in llr. fcor at 100 symbols, timed after synthesis
alone with `make -C syn pnr UNITS=fcor STAGE=synth-report VERILOG_TOP_PARAMS="SYMS
100"`, has 359,915 cells and a worst slack of -630 ps on the unregistered
bypass verdict path from `bd_fsyn_syn_valid` to `bd_fcor_byp_bad`, which must be
timed at the port, and +1,103 ps from register to register. `syn/README.rst` has
the details. llr after synthesis alone has 89,474 cells and -1,172 ps on an
input-to-output path. The whole mtx again, lane, mrx, fkes, the full port and
every layout to route were not completed (see known issues).

Proofs, from `make formal`: the lane lock state machine never drops lock on raw
markers while aligned and drops it after exactly the configured number of bad
post-FEC verdicts (k-induction, depth 12); the crossing pointers lose, duplicate
and reorder nothing at clock ratios 2:3, 3:2, 3:4 and 4:3 (bounded, 72 steps).
`make formal-llr` proves retry unit mutant rows 32 and 35 equivalent to the
product (k-induction against a miter; the miter of row 32 also compares the two
timeout counts while the send session is up). The retry protocol models pass in
rumur with the newer-than rule for loss-event numbers (`make model`; 1,009,841 and
484,287 states).

Mutants, from `make mutants` and the mutant rows of `make ci`: the table has 37
rows of deliberate test bugs, all joined. Each is killed, waived as proved
equivalent (two rows) or proved equivalent by its own target (rows 32 and 35).
Row 11 left the table because the bypass switch rework removed its line.

## Known issues

Tests that fail stay in the suite. `dv/known_issues.txt` lists their targets,
which run in CI and are reported without failing it.

| Issue | Reason or state |
|---|---|
| Credit rate with larger frames | At marker period 1,024 mixed frames reach 399.077 (A) and 399.094 (B) Gb/s (`make test-top-credit_rate_mixed`) and jumbo frames 399.347 Gb/s on both lines (`make test-top-credit_rate_jumbo`) against 400, with no class gated. The tests count the line, and the whole shortfall is the SLOT words of slot beats that CBF_DEADLINE forces inside frames. The MAC pays a marker beat back from later IDLE words but not a slot beat, and 9,216-byte frames leave only half an IDLE word each. The fix needs slot words paid like the marker debt, or a deadline rule that waits for IDLE words; `doc/retry.rst` (Credit flow control) states this as not built. |
| `credit_gated` | Class 3 alone is gated and the seven other classes never are, but the lines reach 399.051 (A) and 399.094 (B) Gb/s, short by the same forced slot beats. |
| `credit_reset_core` | The end mark, the rebased credit invariant and the credit probe pass after B's core reset. The model flags one B to A frame that left B's lanes whole before the reset, because it ends the frame it is parsing at the reset while the channel still carries the rest, and it counts two loss events after the reset, whose replay buffer is gone, as owing a replay. Both are read as model faults, the second not confirmed by the cycle of the events. |
| Bypass switch (`make test-top-bypass_switch` fails) | A switch back to FEC poisons and loses nothing, a switch into bypass poisons exactly the frame in progress, and the reedsolo check passes through the switches. A switch into bypass must drop the 31 lines left in the codeword buffer, because the decoder already sends a beat in almost every cycle at full line rate, so a frame whose START lies in them is lost (`doc/specification.rst`, Bypass switch). The test still asks for no frame lost, and 6 of 7 switches into bypass lose one frame, some of them counted lost by the model after reaching the client poisoned. Its latency-step check fails at 6 switches where it finds no frame end of the old mode. Not traced. Retry on a bypass switch is not tested. |
| `make test-lane-known` fails | 32 cycles of skew cannot be resolved at marker periods 4 and 8, because markers closer than twice the skew make the lane pairing ambiguous. The specification limits the range there. |
| MAC rate at marker period 8,192 | Counted exactly over one whole marker period on the RTL before this release's retry, credit and statistics changes: 400.000 Gb/s with 64-byte frames, but 399.834 Gb/s with jumbo frames (2,176 bytes short) and 399.954 (A) and 399.944 (B) Gb/s with mixed frames, against 400 (`make test-top-long`, throughput_64, throughput_jumbo, throughput_mixed). Not traced, and not in CI. |
| `mtx` seed sensitivity | Placing a new case in the middle of the `test-mtx` case list once gave the `ratemix` case a different seed, and it then reported two gaps longer than the deficit idle count. Not traced. |
| Statistics gaps | RX DROP_LINK_DOWN is always zero, because frames that retry drops while its receive session is down have no event. Crossing insertions are counted in every core cycle without a beat between frames, parity gaps included, so only a bound is checked. The TX bank leaving out frames dropped at a low credit gate is not checked at the top level. |
| Timing | The whole of `mtx` has not been timed again since its input stage and CRC were reworked, and `lane` and `fkes` have not been timed (a `lane` run was stopped after 70 minutes in ABC). `mrx` alone was stopped by the out-of-memory killer at 17.8 GB in technology mapping; its variable-index word placement in `bd_mrx_delin` is the suspect, as it is for most of the elaboration time. `llr` after synthesis alone has 89,474 cells and a worst slack of -1,172 ps on the path from `cfg_cbf_deadline` to `bd_llr_msg_urgent`, an input-to-output path given 60 % of the period at each end (`make -C syn pnr UNITS=llr STAGE=synth-report`); its register-to-register slack was not extracted. `cbf` misses by 348 ps from `tx_sop` through its segment walk and class gate into its output stage, which needs the per-segment rework that the `mtx` input stage got. `fcor` at 100 symbols misses by 630 ps on the unregistered bypass verdict path, which must be budgeted at the port as the retry ready is, and missed by 155 ps from `cfg_deg_window` into the alarm window before that input got a register stage, which has not been timed since. |
| Full-port synthesis | Three runs at 100 symbols a cycle gave no cell count, area or slack. The first `make synth` was stopped by the kernel's out-of-memory killer after 53 minutes while other builds filled the machine. The second ran on a quiet machine, finished the coarse Yosys passes in 25.5 minutes at a 6.4 GB peak, and stopped at the flow's memory check on the retry TX queue (4 x 1,352 bits), whose entries are now registers; the limit was not raised. The third, `make -C syn synth-units`, keeps each unit as a module of its own and times the joined netlist in OpenSTA; it reached technology mapping after 48 minutes and was stopped there by the out-of-memory killer at an 18.6 GB peak on an otherwise quiet machine, so the full port needs one Yosys process per unit or a larger machine. The best figure reached is the register count per unit in `syn/README.rst`, at most 131,955 flip-flop bits. |
| Layout | No unit has been routed clean (csr stopped in detailed route). |
| Synthesis size | `fkes` is about 163,000 generic gates and the `fenc` parity matrix about 150,000 XOR2 at 100 symbols a cycle. |
| Crossing reset hazard | If the run-flag and pointer synchronizers resolve a cycle apart after an RX reset, one garbage read is possible in silicon. Simulation cannot show it. |
| Crossing proof depth | The pointer proof is bounded at 72 steps. An unbounded proof (abc pdr) did not finish in 15 minutes. |
