# Gate-level simulation

`make synth` writes one netlist per unit and a glue netlist for `bd_port`, in
which the units are black boxes. Together they are the port. The gate-level
targets read them from `GATE_NET` (default `build/syn/full`), so you can point
them at another synthesis folder:

```
make gate-reset GATE_NET=/path/to/build/syn/full
```

`GATE_NET_<unit>` takes one unit from another folder, for example a unit whose
RTL has not changed since an older synthesis run (`GATE_NET_fcor=/other/full`).
Every target first checks that each netlist it needs is present, and fails with
the missing path if one is not.

| Target | Simulator | What it checks |
|---|---|---|
| `make gate-reset` | Icarus | the port netlist leaves reset with every control output known |
| `make gate-reset-<unit>` | Icarus | the same for one unit netlist (every unit has its own list of control outputs) |
| `make gate-compare-<unit>` | Icarus | the light cell primitives and the platform cell models give the same outputs on one unit |
| `make gate-test` | Verilator | one top-level test (`GATE_TEST`) on the netlists in place of the RTL |

None of them runs in `make ci`, because the netlists come from `make synth`.

## Cell models

By default the Icarus targets run the netlists with light cell primitives
(`GATE_MODELS=light`). `dv/gate/light_cells.py` reads the function of every
cell from the ASAP7 liberty files (RVT, typical corner) and writes one
user-defined primitive for each cell into `build/gate/light/primitives.v`. It
then copies each netlist with every cell instance replaced by an instance of
its primitive, whose ports go by position. Tie cells become assignments, and
the source attributes of the netlist are dropped.

| Cell kind | Behaviour of the primitive |
|---|---|
| gate | output known wherever the cell function gives the same value for every value of the unknown inputs |
| flip-flop | clear and preset are levels that win over the clock, and both together give the liberty `clear_preset_var1` value |
| flip-flop | an unknown clear or preset makes the state unknown, unless every value of it gives the same state |
| flip-flop | the next state is taken on the active clock edge, and on a clock change from 0 to X or from X to 1 only where it equals the state |
| flip-flop | a clock change from 1, to X or to 0, keeps the state |

A gate primitive is exact for one cell, so it can be less pessimistic than the
platform model of the same cell, but never more optimistic than the cell.

`GATE_MODELS=platform` runs the ASAP7 cell models of the flow instead
(`$FLOW_HOME/platforms/asap7/verilog/stdcell`, the RVT files and `empty.v`).
They cost about 13 KB of Icarus compile memory for each cell, which puts the
whole port beyond the machine. The light primitives cost about 2.7 KB.

The compile memory was measured on the `cbf` netlist (22,964 cells) in four
forms. A cell module costs about the same whatever its body, because most of
the memory goes to the instance and its ports. The compile time of Icarus grows
faster than the number of `always` blocks, so only the primitive form helps.

| Form | Compile time | Compile memory |
|---|---|---|
| platform cell modules | 4.9 s | 311 MB |
| light cell modules, one assignment or `always` block each | 3.5 s | 303 MB |
| cells written as assignments and `always` blocks in the netlist module | 94 s | 206 MB |
| cell primitives in the netlist module | 1.9 s | 90 MB (79 MB without the source attributes) |

`make gate-compare-<unit>` runs the reset check of one unit with each set of
models and then drives random inputs for `GATE_COMPARE_CYCLES` (2,000) cycles
of the first clock. Every output is written to a trace just after each falling
edge of that clock, from the first reset cycle to the end, and the two traces
must be equal byte for byte.

Delete `build/gate/light` and `build/gate/plain` after you point `GATE_NET` at
an older synthesis folder, because the copies of the netlists are only remade
when a netlist is newer than its copy.

## Reset from X

`dv/gate/reset_tb.py` writes a testbench from the top module's port list. Every
flip-flop of the netlist starts at X. Each clock gets its own period. The
inputs are held at 0 and the active-low resets asserted for eight cycles of the
slowest clock. After the resets are released, the outputs listed in
`GATE_CONTROL_<unit>` are sampled at every rising edge of the first clock from
cycle 16 to `GATE_RESET_CYCLES` (400). An unknown bit fails the target, and the
output is printed. At the end, every output that still holds an unknown bit is
printed, data outputs too, but only the control outputs decide the result. The
values of the control outputs are printed as well, and the count of unknown
samples is printed every 100 cycles while the run goes on.

`GATE_UNITS` chooses the netlists of the port (default `port` and every unit).
A unit left out of the list runs as RTL, and without `port` in the list the RTL
port holds the unit netlists. The port passes parameters to some units (`SYMS`
to `fenc`, `fsyn` and `fcor`, widths and a reset value to `cdc`), which their
netlists have built in. The glue netlist also passes every localparam of a unit
as a parameter, which a simulator refuses. So `dv/gate/params.py` copies the
glue with only the parameters listed in `GATE_PARAMS_<unit>`, and copies each
unit netlist that has such parameters with them declared and unused.

For the port, the control outputs are `tx_ready`, `tx_credit_ok`, `rx_valid`,
`rx_sop`, `rx_eop`, `rx_status`, `rx_ts_valid`, `txts_valid`, `pready`, `pslverr`
and `irq`.

To see that the check can fail, a copy of the `cbf` testbench was run once
with its reset never asserted, with the platform models and again with the
light primitives. Both times `bd_cbf_tx_valid`, `bd_cbf_tx_sop`,
`bd_cbf_cr_due` and other control outputs stayed unknown, and the run failed.

## RAM macros

The platform has no usable simulation model of the RAM macros, so
`dv/gate/bd_gate_macros.v` models each macro that the RAM wrappers can
instantiate, with the pin names of its liberty file. Each macro module holds
only its pins and sizes and passes them to one of two shared bodies
(`bd_gate_ram_1p` and `bd_gate_ram_1r1w`). The light netlists keep the macro
instances as they are.

| Macro | Kind | Behaviour |
|---|---|---|
| `fakeram7_64x256`, `fakeram7_128x64`, `fakeram7_256x256` | one port | read before write, output held while `ce_in` is low |
| `fakeregfile_32x46`, `fakeregfile_64x64`, `fakeregfile_128x64` | one read and one write port | bits written where `wmask_in` is 1, output held while `ren_in` is low |

The liberty files give the pins and their clocks but not what a read returns
during a write or while the macro is disabled, so those two rules are choices of
the models. An unknown enable or address makes the read data unknown, and a
write at an unknown address makes every word unknown.

## Top-level test on the netlist

Verilator takes no user-defined primitives, so `light_cells.py --plain` writes
a two-state copy of each netlist into `build/gate/plain`. Every gate becomes a
continuous assignment of its liberty function, and every flip-flop a register
with one `always` block, whose clear and preset are asynchronous as in the
liberty file. No Yosys step is needed, and a copy of the whole port takes a few
minutes.

`make gate-test` builds the two-port testbench of `dv/top` with these netlists
in place of the RTL and runs `GATE_TEST` (default
`throughput_64@period=4,window=2000`). The observer that sends decoded codewords
to reedsolo is bound to ports of `bd_fcor` only (`dv/gate/bd_gate_bind.sv`),
and the cover modules are left out, because they read RTL names. The retry tests
also read `bd_cdc_uncorr` inside `bd_port`, so the glue netlist must keep that
net name.
The link-drop tests watch the stage-1 TX beat inside `bd_pcs` by its RTL names,
so a build with the `pcs` netlist defines `BD_GATE_PCS` and leaves that watch
out. The INIT drop test then cannot pass on that build, but the default test
does not use the watch.

`GATE_UNITS` chooses the netlists here as for the reset check, and each set of
netlists gets its own build folder (`build/gate/sim-port-cbf-csr`), with the
test logs below it. A set of a few units helps to find the unit behind a
gate-level failure. Both ports of the testbench hold the same netlists.
Verilator inlines the units into one `bd_port` class that both instances share,
so the second port costs little more to build than the first.

Verilator writes the gates of a netlist into a few functions of many thousand
lines, and gcc then needs several GB and many minutes for one file. So the
build splits functions and files at `GATE_SPLIT` (3,000) statements and
compiles every file on its own (`--output-groups 0`), at `-O0` and without
debug information, with `GATE_JOBS` (2) jobs. Every build step runs under
`ulimit -v $(GATE_MEMORY)` (16,000,000 KB), for example:

```
make gate-test GATE_UNITS="port cbf csr" GATE_JOBS=3
```

## Results

The netlists below come from `make synth` on the RTL at the start of this
release. Later in the release `cbf` was reworked for timing, `llr` came to
count every duplicate start of a beat and to take the end mark after a core
reset from a first-cycle flag of the glue's reset synchronizer, and the
duplicate event that `csr` counts was widened. Those four netlists were made
again (`make -C syn synth-cbf`, `synth-llr`, `synth-csr` and `synth-glue`), and
the runs that used the new ones are named as such below.

Memory is the peak resident size of the largest process, which for Icarus is
the compile, and time is the wall time of the whole target, including the light
copy of each netlist that was not yet made. Other builds and a layout run shared
the machine during every run, with a load of about 15 on eight cores, so the
times are longer than on an idle machine. Cells are the standard cells of the
netlist, without the RAM macros.

| Target | Netlists | Cells | Time | Memory | Result |
|---|---|---|---|---|---|
| `make gate-reset` | glue and every unit | 2,184,438 and 58 RAM macros | 618 s | 5.9 GB | 11 port control outputs known |
| `make gate-reset` | glue and every unit, with the new `cbf`, `llr`, `csr` and glue | 2,180,855 and 58 RAM macros | 328 s | 5.9 GB | 11 port control outputs known |
| `make gate-reset-lane` | `lane` | 528,389 | 146 s | 1.4 GB | 19 control outputs known |
| `make gate-reset-fcor` | `fcor` | 367,799 | 45 s | 1.0 GB | 14 control outputs known |
| `make gate-reset-mrx` | `mrx` | 309,558 | 38 s | 0.8 GB | 20 control outputs known |
| `make gate-reset-mtx` | `mtx` | 237,493 | 40 s | 0.6 GB | 16 control outputs known |
| `make gate-reset-fkes` | `fkes` | 193,611 | 22 s | 0.5 GB | 2 control outputs known |
| `make gate-reset-fenc` | `fenc` | 130,511 | 31 s | 0.4 GB | 5 control outputs known |
| `make gate-reset-pcs` | `pcs` | 101,942 | 15 s | 0.3 GB | 14 control outputs known |
| `make gate-reset-fsyn` | `fsyn` | 101,936 and 22 RAM macros | 17 s | 0.3 GB | 8 control outputs known |
| `make gate-reset-llr` | `llr` | 90,376 and 36 RAM macros | 17 s | 0.3 GB | 30 control outputs known |
| `make gate-reset-cdc` | `cdc` | 65,365 | 17 s | 0.2 GB | 18 control outputs known |
| `make gate-reset-csr` | `csr` | 32,059 | 15 s | 0.1 GB | 14 control outputs known |
| `make gate-reset-cbf` | `cbf` | 22,964 | 19 s | 0.1 GB | 12 control outputs known |

All of these ran with the light primitives, and the port run with
`GATE_MEMORY=8000000`. At the end of the port run `tx_ready` is 0 and `pslverr`
is 1, with no partner on the lanes and no APB transfer selected.

The model comparison ran on three units.

| Target | Cells | Time | Memory | Result |
|---|---|---|---|---|
| `make gate-compare-cbf` | 22,964 | 142 s | 0.3 GB | traces equal over 2,407 cycles, 408 of them with unknown data output bits |
| `make gate-compare-csr` | 32,059 | 200 s | 0.5 GB | traces equal over 2,407 cycles, none with an unknown bit |
| `make gate-compare-llr` | 90,376 and 36 RAM macros | 654 s | 1.0 GB | traces equal over 2,407 cycles, none with an unknown bit |

`make gate-test` ran `throughput_64@period=4,window=2000` with the netlists of
the sets below in both ports and RTL for every other unit. The build time is
the Verilator step and then the C++ compile with three jobs unless the table
says otherwise. The last build ran on a nearly idle machine.

| Netlists | Cells | Verilator | C++ compile | Test run | Result |
|---|---|---|---|---|---|
| glue, `cbf`, `csr` | 57,459 | 501 s, 2.0 GB, 990 files | about 15 minutes | 130 s, 0.4 GB | 25 checks passed, 400.000 Gb/s on each TX line, pcap clean |
| glue, `cbf`, `csr`, `cdc`, `pcs`, `llr` | 315,142 and 36 RAM macros | 741 s, 4.7 GB, 2,001 files | about 8 minutes | 77 s, 0.5 GB | 25 checks passed, 400.000 Gb/s on each TX line, pcap clean |
| glue, `cbf`, `csr`, `cdc`, `pcs`, `llr`, netlists of this release | 311,558 and 36 RAM macros | 1,027 s, 4.6 GB | about 7 minutes, four jobs | 76 s | 25 checks passed, 400.000 Gb/s on each TX line, pcap clean |
| glue, `fcor` | 370,235 | 480 s, 5.3 GB, 2,614 files | about 10 minutes, four jobs | 57 s, 0.5 GB | 25 checks passed, 400.000 Gb/s on each TX line, 1,802 codewords agree with reedsolo, pcap clean |

To see that the test reads the netlists, the first set was built once more in
a scratch folder from a copy of the two-state `cbf` netlist, in which the
inverter that drives `bd_cbf_tx_valid` was made a buffer. That build took
8 minutes on an idle machine (Verilator 190 s). Its run failed 6 of its checks,
among them the line frames against the client frames and the frames delivered.

The whole port has not run in `make gate-test`. The Verilator step took 501 s
for the RTL of ten units and three small netlists and 741 s with 315,142 cells,
so the whole port of 2.18 million cells would take Verilator more than an hour
and well over the memory that the machine had free. A build with `fenc` and
`fsyn` added to the second set (547,589 cells) was stopped in its Verilator
step at 7.8 GB after four minutes, to leave memory for the other jobs on the
machine.
