# Baudette-PCS

Baudette-PCS is a 400 Gb/s Ethernet port for AI scale-out networks, written in
Verilog-2005. It contains the MAC, a 257-bit block PCS and RS(544,514) forward
error correction over eight 53.125 Gb/s lanes. The receive path has a fixed
latency that does not depend on the number of corrected symbols.

```
           clk_core                                          |  clk_rx
client TX ─> mtx ─> pcs tx ─> lane tx ─> fenc ─> lane stripe ─> lane_tx[8 x 125]
  (1,024-bit         words    markers    RS        PRBS31, error injection
  segmented bus)     blocks   schedule   encoder
                     scrambler
                                                             |
client RX <─ mrx <─ cdc <──── pcs rx <─ fcor <─ fkes <─ fsyn <─ lane rx <─ lane_rx[8 x 125]
  (no ready)  FCS   async    descramble Chien   key eq. syndromes lock, deskew,
              check FIFO     decode     Forney  solver  buffer    reorder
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
- APB4 registers with RMON-style statistics, interrupts and a 64-bit nanosecond
  time counter. Two-step TX and RX time stamps.

The line format is in `doc/specification.rst`, the ports and registers in
`doc/interface.rst`, and the retry and credit protocol in `doc/retry.rst`. The C
register header is `sw/bd_regs.h`.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs these targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the port, and Verilator on the 20-symbol layout builds |
| `make elab` | Yosys reads the whole port and refuses latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches and the two-port top-level testbench, with random initial state |
| `make formal` | SymbiYosys proofs of the lane lock state machine and the crossing pointers |
| `make mutants` | the joined rows of the mutant table `dv/mutants/mutants.tsv` |

Outside CI, `make model` runs the retry protocol models in rumur, `make synth`
synthesizes the full port in the OpenROAD flow for ASAP7, and `make pnr` lays out
each unit from one config and SDC, with the decoder units at 20 symbols a cycle.

You need Verilator 5.052, slang, Yosys 0.69 with read_slang, Python 3 with
reedsolo and scapy, tshark, rumur and zlib. `.ci/run` installs the packages.

## Measured results

## Known issues
