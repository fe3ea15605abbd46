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
the control outputs are printed as well.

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
instantiate, with the pin names of its liberty file.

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
failure. Both ports of the testbench hold the same netlists. Verilator compiles
a module that is too large to inline once for all its instances, so the second
port costs little more to build than the first.

Every build step runs under `ulimit -v $(GATE_MEMORY)` (16,000,000 KB), and the
C++ is compiled at `-O0`, because gcc takes far longer over the gate netlists at
`-O1` than the short test runs.

## Results

These runs used the unit netlists of one `make synth` of the RTL before the
timing rework of `llr` and `cbf` and the credit refresh round, so those two
netlists are older than the RTL of this release. That run
had not reached the glue, and its `lane` synthesis stopped without a netlist, so
the whole port has not been simulated at gate level, and `make gate-test` has not
been run. The `lane` reset check has not run either. Memory is the
peak resident size of the largest process. Other builds shared the machine
during every run, so the times are longer than on an idle machine.

| Target | Netlists | Cells | Time | Memory | Result |
|---|---|---|---|---|---|
| `make gate-reset-fkes` | `fkes` | 193,611 | 55 s | 1.9 GB | 2 control outputs known |
| `make gate-reset-llr` | `llr` | 83,701 | 45 s | 0.9 GB | 30 control outputs known |
| `make gate-reset-mtx` | `mtx` | 240,042 | 246 s | 2.5 GB | 16 control outputs known |
| `make gate-reset-cbf` | `cbf` | 22,795 | 5 s | 0.3 GB | 12 control outputs known |
| `make gate-reset GATE_UNITS="llr mtx"` | `llr`, `mtx`, RTL for the rest | 323,743 and RTL | 136 s | 3.6 GB | 11 port control outputs known |
| `make gate-reset GATE_UNITS="fkes llr mtx cbf"` | `fkes`, `llr`, `mtx`, `cbf`, RTL for the rest | 540,149 and RTL | 113 s | 5.8 GB | 11 port control outputs known |

To see that the check can fail, the `llr` testbench was run once with its reset
never asserted. Then `bd_llr_tx_ready`, `bd_llr_tx_valid`, `bd_llr_tx_sop`,
`bd_llr_tx_eop`, `bd_llr_tx_err` and `bd_llr_replay` stayed unknown and the run
failed.

Icarus needs about 10 KB for each cell, so a port of 1.5 million cells would
reach the 16,000,000 KB limit.

The plain-gate step and the Verilator build were measured on `fkes` alone.

| Step on `fkes` | Time | Memory | Size |
|---|---|---|---|
| `dv/gate/plain.tcl`, flattened | 82 s | 2.2 GB | 573,919 gates |
| `dv/gate/plain.tcl`, folded with `abc` | 101 s of processor time | 2.3 GB | 179,632 gates |
| Verilator on the folded gates | 210 s | 1.0 GB | 63 MB of C++ |
| gcc at `-O0`, two jobs | 244 s | 0.9 GB | |
| Verilator on the flattened gates, for comparison | 230 s | 3.0 GB | 161 MB of C++ |
| gcc at `-O1`, three jobs, for comparison | 1,727 s | 0.5 GB | |
