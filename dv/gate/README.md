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
| `make gate-test` | Verilator | one top-level test (`GATE_TEST`) on the netlists in place of the RTL |

None of them runs in `make ci`, because the netlists come from `make synth`.

## Reset from X

`dv/gate/reset_tb.py` writes a testbench from the top module's port list. The
netlist runs with the ASAP7 cell models of the platform
(`$FLOW_HOME/platforms/asap7/verilog/stdcell`, the RVT files and `empty.v`), so
every flip-flop starts at X. Each clock gets its own period. The inputs are held
at 0 and the active-low resets asserted for eight cycles of the slowest clock.
After the resets are released, the outputs listed in `GATE_CONTROL_<unit>` are
sampled at every rising edge of the first clock from cycle 16 to
`GATE_RESET_CYCLES` (400). An unknown bit fails the target, and the output is
printed. At the end, every output that still holds an unknown bit is printed,
data outputs too, but only the control outputs decide the result. The values of
the control outputs are printed as well, and the count of unknown samples is
printed every 100 cycles while the run goes on.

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

## RAM macros

The platform has no usable simulation model of the RAM macros, so
`dv/gate/bd_gate_macros.v` models each macro that the RAM wrappers can
instantiate, with the pin names of its liberty file. Each macro module holds
only its pins and sizes and passes them to one of two shared bodies
(`bd_gate_ram_1p` and `bd_gate_ram_1r1w`).

| Macro | Kind | Behaviour |
|---|---|---|
| `fakeram7_64x256`, `fakeram7_128x64`, `fakeram7_256x256` | one port | read before write, output held while `ce_in` is low |
| `fakeregfile_32x46`, `fakeregfile_64x64`, `fakeregfile_128x64` | one read and one write port | bits written where `wmask_in` is 1, output held while `ren_in` is low |

The liberty files give the pins and their clocks but not what a read returns
during a write or while the macro is disabled, so those two rules are choices of
the models. An unknown enable or address makes the read data unknown, and a
write at an unknown address makes every word unknown.

## Top-level test on the netlist

Verilator does not take the UDP flip-flops of the cell models, so
`dv/gate/plain.tcl` has Yosys read the cell functions from the liberty files,
flatten each netlist into plain gates and flip-flops, and fold the gates back
with `abc`. The result has the same flip-flops and the same functions with about
a third of the gates, which Verilator needs to stay within memory.

`make gate-test` builds the two-port testbench of `dv/top` with these netlists
in place of the RTL and runs `GATE_TEST` (default
`throughput_64@period=4,window=2000`). The observer that sends decoded codewords
to reedsolo is bound to ports of `bd_fcor` only (`dv/gate/bd_gate_bind.sv`),
and the cover modules are left out, because they read RTL names. The retry tests
also read `bd_cdc_uncorr` inside `bd_port`, so the glue netlist must keep that
net name.

`GATE_UNITS` chooses the netlists here as for the reset check, and each set of
netlists gets its own build folder (`build/gate/sim-fenc-fsyn`), with the test
logs below it. A set of a few units helps to find the unit behind a gate-level
failure. Both ports of the testbench hold the same netlists. Verilator inlines
the units into one `bd_port` class that both instances share, so the second
port costs little more to build than the first.

Every build step runs under `ulimit -v $(GATE_MEMORY)` (16,000,000 KB), and the
C++ is compiled at `-O0`, because gcc takes far longer over the gate netlists at
`-O1` than the short test runs.

## Results

The glue and the `cbf`, `csr`, `cdc`, `pcs`, `llr`, `fkes` and `mtx` netlists
below come from unit targets of `make synth` on the RTL as it stood before the
retry receiver came to take every frame start of a beat and the TX stamp came
to be taken in the departure cycle. Those later changes to `llr`, `mtx` and the
port are not in the netlists. The `fenc`, `fsyn` and `fcor` netlists come from
an earlier `make synth` run, and the RTL of those three units and of the files
they include has not changed since. The `mrx` and `lane` syntheses were stopped
before they wrote a netlist, so those two units ran as RTL in every port run
and have not been simulated at gate level. The whole port has therefore not run
as netlists, in Icarus or in Verilator.

Memory is the peak resident size of the largest process, which for Icarus is
the compile. Other builds shared the machine during every run, with a load of
about 20 on eight cores, so the times are several times longer than on an idle
machine. Cells are the instances in the netlist, RAM macros included.

| Target | Netlists | Cells | Time | Memory | Result |
|---|---|---|---|---|---|
| `make gate-reset-mtx` | `mtx` | 238,189 | 85 s | 2.5 GB | 16 control outputs known |
| `make gate-reset-fenc` | `fenc` | 130,511 | 235 s | 1.5 GB | 5 control outputs known |
| `make gate-reset-fsyn` | `fsyn` | 101,958 | 55 s | 1.2 GB | 8 control outputs known |
| `make gate-reset-fkes` | `fkes` | 193,611 | 103 s | 1.9 GB | 2 control outputs known |
| `make gate-reset-fcor` | `fcor` | 367,799 | 213 s | 3.9 GB | 14 control outputs known |
| `make gate-reset-pcs` | `pcs` | 101,942 | 61 s | 1.0 GB | 14 control outputs known |
| `make gate-reset-cdc` | `cdc` | 65,365 | 97 s | 0.8 GB | 18 control outputs known |
| `make gate-reset-csr` | `csr` | 32,059 | 89 s | 0.5 GB | 14 control outputs known |
| `make gate-reset-llr` | `llr` | 81,476 | 39 s | 0.9 GB | 30 control outputs known |
| `make gate-reset-cbf` | `cbf` | 22,370 | 39 s | 0.3 GB | 12 control outputs known |
| `make gate-reset GATE_UNITS=port` | glue, RTL units | 2,459 and RTL | 86 s | 0.3 GB | 11 port control outputs known |
| `make gate-reset GATE_UNITS="port fenc fsyn fcor"` | glue, `fenc`, `fsyn`, `fcor`, RTL for the rest | 602,727 and RTL | 1,543 s | 6.7 GB | 11 port control outputs known |
| `make gate-reset GATE_UNITS="port cbf csr cdc pcs llr"` | glue, `cbf`, `csr`, `cdc`, `pcs`, `llr`, RTL for the rest | 305,671 and RTL | 292 s | 3.6 GB | 11 port control outputs known |
| `make gate-reset GATE_UNITS="port fkes cbf csr cdc pcs llr"` | glue, `fkes`, `cbf`, `csr`, `cdc`, `pcs`, `llr`, RTL for the rest | 499,282 and RTL | 330 s | 5.5 GB | 11 port control outputs known |
| `make gate-reset GATE_UNITS="port mtx cbf csr cdc pcs llr"` | glue, `mtx`, `cbf`, `csr`, `cdc`, `pcs`, `llr`, RTL for the rest | 543,860 and RTL | 330 s | 6.1 GB | 11 port control outputs known |

The port runs with the encoder take far longer than the others, because the TX
path sends idle words from reset on and the encoder's gates then switch in
every cycle. A first run of the last set was ended by the kernel, short of
memory, after 300 cycles, and the run in the table is its repeat.

The Icarus compile needs about 11 KB for each cell. The netlists above hold
1.34 million cells without `mrx` and `lane`, so the whole port would need more
than 15 GB, about the 16,000,000 KB limit and more than the machine had free. That is why the port runs above take the unit
netlists in groups.

To see that the check can fail, a copy of the `cbf` testbench was run once with
its reset never asserted. Then `bd_cbf_tx_valid`, `bd_cbf_tx_sop`,
`bd_cbf_tx_eop`, `bd_cbf_tx_err`, `bd_cbf_cr_due` and other control outputs
stayed unknown, and the run failed.

The table below gives the plain-gate step of each netlist, which `make gate-test`
needs. The `fcor` step was stopped unfinished and has no figures.

| Netlist | Time | Memory | Gates after `abc` |
|---|---|---|---|
| glue | 6 s | 0.1 GB | 2,678 |
| `fenc` | 462 s | 1.8 GB | 119,969 |
| `fsyn` | 329 s | 1.4 GB | 92,047 |
| `fkes` | 390 s | 2.4 GB | 179,632 |
| `llr` | 148 s | 1.1 GB | 99,191 |
| `pcs` | 144 s | 1.2 GB | 80,028 |
| `cdc` | 56 s | 0.8 GB | 59,222 |
| `csr` | 36 s | 0.5 GB | 36,258 |
| `cbf` | 19 s | 0.3 GB | 25,920 |

`make gate-test` has been started with the glue, `fenc` and `fsyn` as netlists
and RTL for the rest (`GATE_UNITS="port fenc fsyn"`), and has not run its test.
Verilator took 779 s and 3.1 GB and wrote 255 MB of C++ in 282 files, which it
joined into one group per build job. The compile of the first group held
6.2 GB in one gcc process after 14 minutes and was stopped. The build now
compiles every file on its own (`--output-groups 0`). The same C++ was then
compiled that way, with the groups split in the build folder by hand. The first
files took seconds each, but the fourth `bd_port` file (`Vbd_top_tb_bd_port__3.cpp`)
took eight minutes, and after nine minutes 8 of about 280 files were done, so
that compile was stopped too. Until a build completes, no top-level test has run on
any netlist.
