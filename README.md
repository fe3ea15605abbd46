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
  duplicate discard, timeout and INIT handshake. Retry at the top level does
  not yet deliver exactly once under dense uncorrectable codewords (see known
  issues).
- Credit flow control over eight classes in 256-byte units, with per-class
  gating of the client bus, cumulative counts and release from the client's
  buffer. With credits on, 64-byte frames run at full rate, larger frames do
  not yet (see known issues).
- APB4 registers with RMON-style statistics, unit event counters, interrupts
  with mask and write-one-to-clear, and a 64-bit nanosecond time counter.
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
| `make formal-lane`, `make formal-cdc` | SymbiYosys proofs of the lane lock state machine and the crossing pointers |
| `make mutant-<row>` | each joined row of the mutant table `dv/mutants/mutants.tsv` (`make mutants` runs them all) |

On this 8-core machine with no other load, one `.ci/run` of this release took 25
minutes, of which `make ci` took 1,487 s. The two-port testbench build takes
about 9 minutes of that.

Outside CI, `make model` runs the retry protocol models in rumur, `make synth`
synthesizes the full port in the OpenROAD flow for ASAP7, and `make pnr` lays out
each unit from one config and SDC, with the decoder units at 20 symbols a cycle.

You need Verilator 5.052, slang, Yosys 0.69 with read_slang, Python 3 with
reedsolo and scapy, tshark, rumur, zlib, SymbiYosys with yices and bitwuzla, and
ccache. `.ci/run` installs the packages.

## Measured results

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
| NACK latency, uncorrectable flag to NACK on the lanes | at most 40 cycles | 13 cycles | `make test-top-dr01_nack_in_replay` |
| Replay latency, NACK at the lanes to replay on the lanes | at most 48 cycles | 33 cycles; up to 66 where an old NACK copy restarts a replay (see known issues) | `make test-top-dr01_nack_in_replay`, `make test-top-retry_uncorr` |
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
module of its own, and cbf -566 ps (20,708 cells) on a path that passes through
the unit without a register. `syn/README.rst` has the details. The whole mtx
again, lane, mrx, fkes, fcor at 100 symbols, llr, the full port and every layout
to route were not completed (see known issues).

Proofs, from `make formal`: the lane lock state machine never drops lock on raw
markers while aligned and drops it after exactly the configured number of bad
post-FEC verdicts (k-induction, depth 12); the crossing pointers lose, duplicate
and reorder nothing at clock ratios 2:3, 3:2, 3:4 and 4:3 (bounded, 72 steps).
`make formal-llr` proves retry unit mutant row 35 equivalent to the product
(k-induction against a miter). The retry protocol models pass in rumur (`make
model`; 911,936 and 484,287 states), run before the retry unit was written and not
rerun since.

Mutants, from `make mutants` and the mutant rows of `make ci`: the table has 38
rows of deliberate test bugs. 37 are joined and each is killed, waived as proved
equivalent (two rows) or proved equivalent by its own target (row 35). Row 32 is
not joined (see known issues).

## Known issues

Tests that fail stay in the suite. `dv/known_issues.txt` lists their targets,
which run in CI and are reported without failing it.

| Issue | Reason or state |
|---|---|
| Retry does not yet deliver exactly once under dense uncorrectable codewords | With an uncorrectable codeword every few hundred cycles in both directions, B's client receives 5 frames out of order or repeated and misses 12 (`retry_uncorr`), and `dr02_nack_errors` and `counters` each see one or two repeated frames. Single losses, lost replays and a stuck line deliver exactly once (`dr01_nack_in_replay`, `lost_replay`, `retry_stuck_zero`). Not traced. |
| Old NACK copies restart replays | The corrected-path copy of an older loss event can arrive after the early path has acted on a newer one, and the sender acts on any number that differs from the last one it took, so it rewinds again (47 rewinds for 43 loss events in `nack_symbol`, 57 for 49 in `dr02_nack_errors`). Such a rewind makes the worst replay latency 58 cycles against 48 in `retry_uncorr`. The fix needs a newer-than rule for loss-event numbers in the protocol and its models. |
| `retry_stamps` | Every stamp pairs by replay count and every frame is delivered once, but the stimulus puts an uncorrectable codeword on the line about every 125 cycles, close to the retry round trip, so the sender still had frames to send when the test ended. |
| Statistics banks count at the MAC | The register map says the TX and RX banks count frames on the client side, but the events come from the MAC, so the TX bank counts every transmission including replays and the RX bank counts duplicates and frames that retry turns into RETRY (`counters`: A TX FRAMES_OK 521 and B RX FRAMES_OK 441 against 228). The unit event counters agree with the model. |
| Credit rate with larger frames | At marker period 1,024 mixed frames reach 398.83 and 398.86 Gb/s (`credit_rate_mixed`) and jumbo frames 378.83 and 378.80 Gb/s (`credit_rate_jumbo`) against 400. Credit is not the limit, because no class is gated. The suspect, not yet confirmed by a count, is credit messages that find no IDLE word within CBF_DEADLINE and take SLOT beats inside frames. |
| `credit_gated` | The test now decides the rate at marker period 1,024 with 12 copies of the mixed frames on each line, as the other credit rate tests do. Class 3 is gated, but so are the seven other classes for more than a quarter of its gated cycles, and the lines measure 399.03 Gb/s (A) and 359.97 Gb/s (B). Not traced; the testbench class driver and the credit return path are both suspects. |
| `credit_reset_core` | The end mark, the rebased credit invariant and the credit probe pass after B's core reset, but B to A has one frame unlike the model and two loss events that started no replay. |
| `credit_reset_rx` | The link comes back and every credit check passes after B's RX reset, but the reedsolo check fails, most likely on the observer's pairing of idle codewords. |
| `make test-top-bypass_switch` fails | 14 switches at N = 4 to 256 give 6 poisoned frames and 10 lost frames, where one poisoned frame and none lost are specified. A switch into bypass drops the codewords still in the codeword buffer, so a frame that starts in them is lost. The loss on a switch back to FEC is not traced. N = 512 to 8,192 are in `make test-top-long`, which was not run. |
| `make test-lane-known` fails | 32 cycles of skew cannot be resolved at marker periods 4 and 8, because markers closer than twice the skew make the lane pairing ambiguous. The specification limits the range there. |
| Retry unit mutant 32 | Resetting the timeout count to all ones is equivalent by reading, because the count is cleared while the send session is down. `make formal-llr-m32` passes its base case but not its induction step, which needs an invariant that pairs the two copies' counts, so the row is not joined. |
| MAC rate at marker period 8,192 | Not measured with the exact count in this release (`make test-top-long` was not run). |
| `mtx` seed sensitivity | Placing a new case in the middle of the `test-mtx` case list once gave the `ratemix` case a different seed, and it then reported two gaps longer than the deficit idle count. Not traced. |
| Statistics gaps | Crossing insertions have no event output and are not counted. RX undersize and oversize are one length event. The carry of the unit event counters into their high word is not exercised in `test-csr`. |
| Timing | The whole of `mtx` has not been timed again since its input stage and CRC were reworked. `lane`, `mrx`, `fkes`, `fcor` at 100 symbols and `llr` have not been timed. `cbf` misses by 566 ps on the path from `bd_llr_tx_ready` to `tx_ready`, which passes through it without a register and must be timed at the port, and by 404 ps from its inputs into `tx_credit_ok`. |
| Full-port synthesis | The three memories that the flow refused (retry replay counts, `mtx` input buffer, `mrx` segment buffer) are now flops. `make synth` was started once more and was stopped after 53 minutes by the kernel's out-of-memory killer at 3.5 GB, in the coarse Yosys passes, while other builds filled the machine. The full port has no cell count or timing yet. |
| Layout | No unit has been routed clean (csr stopped in detailed route). |
| Synthesis size | `fkes` is about 163,000 generic gates and the `fenc` parity matrix about 150,000 XOR2 at 100 symbols a cycle. |
| Crossing reset hazard | If the run-flag and pointer synchronizers resolve a cycle apart after an RX reset, one garbage read is possible in silicon. Simulation cannot show it. |
| Crossing proof depth | The pointer proof is bounded at 72 steps. An unbounded proof (abc pdr) did not finish in 15 minutes. |
