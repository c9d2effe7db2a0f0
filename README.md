# Thielsen-DMC

Thielsen-DMC is a DDR5 memory controller for one server channel. It drives two independent
40-bit subchannels (32 data and 8 check bits each) with one or two ranks of x4 or x8 devices,
from DDR5-3200 to DDR5-7600, and serves four 256-bit AXI4 ports. Speed, geometry, address map,
refresh, RowHammer settings and every timing are set at run time through APB4 registers, so one
netlist serves every DIMM. The controller ends at a command-level PHY interface of our own, with
two command slots of eight CK phases per controller cycle. Everything runs on one 480 MHz clock.

```
 AXI0..3 ──> tmc_axi_port x4 ──> tmc_host_arb ──┬──> tmc_subch A ──> PHY A (cmd slots, wdata, rdata, alert)
 (256 b)     split, map, lookups,  one read and  │    tmc_sched (RQ 64, WQ 32) ─ tmc_timing ─ tmc_phy_if
             W line assembly, B    one write      │    tmc_wbuf ─ tmc_ecc_enc / tmc_ecc_dec
                                   insert per sc  │    tmc_prac ─ tmc_refresh ─ maintenance slot
                                                  └──> tmc_subch B (same)
 R <── tmc_rob (2 banks x 128 lines) <── read returns and forwards of A and B
 APB ──> tmc_regs ──> configuration and active timing set of every unit, interrupt
         tmc_init_seq ──> init program, power-down, self-refresh, speed change (both subchannels)
         tmc_ras ──> error counts and records, patrol scrubber (both subchannels)
```

## Features

Built and tested at the top level:

- Four AXI4 slave ports, 256-bit data, 40-bit address, parameterized ID width. INCR and WRAP of
  any length, sizes 1 to 32 bytes, narrow and unaligned transfers. FIXED bursts get SLVERR and
  lines beyond the programmed capacity DECERR, with no memory access. Exclusive accesses are
  answered OKAY. B once every line sits in a write queue, in AW order. R per ID in AR order,
  never interleaved, under backpressure on any port.
- Address map from registers with XOR hashing of the subchannel, bank-group and bank bits. QoS
  classes from AxQOS.
- Per subchannel a 64-entry read queue and a 32-entry write queue with a three-stage FR-FCFS
  pick pipeline, two command slots per cycle on chosen CK phases, write batching by watermark,
  open, closed and adaptive page policies, read-after-write forwarding, write merging, and
  read-modify-write of partial lines with poisoning of uncorrectable fills. A row opened for a
  queued entry stays open until that entry's column command, and every ACT of the random mix
  is followed by its column command.
- Timing engine with every DDR5 constraint of the specification in CK, including the PRAC
  precharge and row-cycle timings, power-down entry (tRDPDEN, tWRPDEN, tCPDED) and exit (tXP,
  tXS), and the mode-register timings.
- PRAC manager per subchannel: ABO window per rank and per Alert with the ACT limit 0 to 3
  exact at the ACT gate, drain with cut-offs from the active timing set, 1, 2 or 4 RFMab per
  Alert, reload on a second Alert, power-down ranks woken and self-refresh ranks excluded.
  Timing-safe cadence with fixed RFMab and REFab points, RAA counters for devices without PRAC,
  Alert-rate throttling with a per-port ACT budget, Alert counters and interrupts.
- Refresh engine per subchannel: REFab or REFsb, postponement and pull-in limits, doubled rate
  on the temperature flag, opportunistic, normal and urgent refresh, same-bank fallback when the
  ABO window is too short, and the maintenance arbitration of the subchannel.
- Init and power sequencer: a 64-instruction program (MRW, MRR, MPC, wait, DRAM reset, end)
  with cold-start and speed-change entry points, precharge power-down on idle ranks,
  self-refresh on request, speed-bin change through self-refresh with the shadow timing set,
  and shadow apply under traffic. An open Alert obligation pre-empts a program or quiesce step
  at its next boundary, and quiet waits restart after the RFMab.
- PHY interface unit with write-data placement, in-order read assembly, a read timeout that
  fences the subchannel, and the registered Alert input.
- RS(10,8) ECC over GF(2^8): single-device correction in x4 mode, single-symbol correction in
  x8 mode, poison pattern, ECC disable. RAS logger with correctable and uncorrectable counts,
  first and last error record, interrupts and a clear that restarts counts and threshold, and
  a patrol scrubber whose write-back never overwrites a host write and whose ACTs are charged
  to no host port.
- Reorder buffer of two 128-line banks with per-port quotas, in register-file macros.
- APB4 register block generated from one description (`rtl/regs/tmc_regs.toml`) together with
  the C header and the register tables of the specification.

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog sources, `rtl/tmc.f` file list, register description and generator in `rtl/regs/` |
| `sw/` | `tmc_regs.h`, the C register header (generated) |
| `dv/` | top-level testbench (`dv/tb/`), tests (`dv/tests/`), unit testbenches (`dv/unit/`), proofs (`dv/formal/`), Murphi models (`dv/model/`), mutants (`dv/mutants/`), netlist checks (`dv/gls/`) |
| `doc/` | specification (`interface.rst`), design, design review, verification |
| `syn/` | flow config and SDC for the OpenROAD flow scripts on ASAP7, the unit-by-unit synthesis make file, timing, sign-off and report scripts |

## Running

| command | what it does |
|---|---|
| `make lint` | Verible lint and format check, Verilator `-Wall`, slang |
| `make elab` | Yosys elaborates `tmc_top` and fails on any latch, loop, undriven or multiply driven net |
| `make test` | builds every testbench once and runs every test (`dv/run_tests.sh`), ends with `N passed, N failed` |
| `make mutants` | runs the mutant table of the units listed in `dv/mutants/ci_units.txt` |
| `make formal` | SymbiYosys proofs of the ABO window and the refresh debt (outside CI) |
| `make model` | runs the two Murphi models with rumur (outside CI) |
| `make synth` | synthesizes the design unit by unit with the flow and times the linked netlists at the slow corner; `TOP=<unit>` times one unit alone (outside CI) |
| `make pnr UNIT=<module>` | lays out one unit from `syn/config.mk` and `syn/constraint.sdc`, then checks setup at the slow and hold at the fast corner (outside CI) |
| `make coverage` | builds every bench with coverage in `BUILD/coverage`, runs the suite, merges the data and reports line, branch, expression and toggle figures per unit and file, the toggles of the `tmc_top` ports and the covergroup bins (outside CI) |
| `make regress SEEDS=N` | runs every random top-level test at N drawn seeds (`SEED_LIST="..."` for given ones), prints each failure with the command that reruns it and the spread of every `METRIC` figure (outside CI) |
| `make gls UNIT=<module>` | runs a synthesized unit from an unknown state through reset in Icarus and one of its unit tests on the netlist in Verilator (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and `make mutants`.

## Results

### Performance

Measured by the top-level tests of `make test` (`dv/tests/tests.txt`), each of which prints a
`METRIC` line. Timing sets are in `dv/tests/cases/timing/` (x4, one rank, 32 banks). The bound
is the reference model's, from the programmed timings, with refresh on.

| figure | test | measured | target | result |
|---|---|---|---|---|
| sequential 64-byte reads, DDR5-7600 | perf_seq_read_7600 | 0.895 of the data bus, bound 0.924 (97%) | at least 90% of the bound | met |
| sequential 64-byte reads, DDR5-3200 | perf_seq_read_3200 | 0.903, bound 0.924 (98%) | at least 90% of the bound | met |
| random 2:1 read/write mix, DDR5-7600 | perf_mix_7600 | 0.392, bound 0.513 (76% of the bound) | at least 85% of the bound | missed |
| random 2:1 read/write mix, DDR5-3200 | perf_mix_3200 | 0.681, bound 0.851 (80% of the bound) | at least 85% of the bound | missed |
| idle page-hit latency, DDR5-7600 | latency_7600 | 19 cycles, 8 beyond the programmed 11 | at most 10 beyond | met |
| idle page-hit latency, DDR5-3200 | latency_3200 | 14 cycles, 8 beyond the programmed 6 | at most 10 beyond | met |

The mix tests also print command statistics. In both bins there is one ACT per column command
and no PREpb without a column command since its ACT (0.64 wasted ACT and PREpb pairs per line
were measured before the scheduler's row rules were reworked). The remaining gap is the
data-bus turnaround between read and write batches (9,280 CK of data-bus gap over 144 changes
of direction at DDR5-7600, 4,096 CK over 140 at DDR5-3200) and, at DDR5-7600, cycles in which the row slot stays empty because a row
candidate fails at the issue stage on bank-group or rank timing. The tests program the
write-queue settings we recommend for production, `WQ_WM` high 24 and low 8 and `BATCH.max`
32. They come from these measurements only, no sweep of the settings has been run. The
reorder buffer now reports a burst's first line to its port one cycle after the line is
written, which took the DDR5-3200 mix from 0.622 to 0.602. Registering the command slots
then moved the mixes from 0.414 to 0.392 (DDR5-7600) and from 0.602 to 0.681 (DDR5-3200). We
have not traced the causes of either change.

### PRAC and refresh

Measured by the `prac_random_*` tests of `make test`: full random traffic, PRAC-4, Alerts from
the device models' row counters and at random from the PHY models, refresh on.

| test | ACT limit | worst ACTs before first RFMab | worst CK from window start to first RFMab (window) | worst refresh debt (limit) |
|---|---|---|---|---|
| prac_random_7600_l0 | 0 | 0 | 593 (684) | 1 (4) |
| prac_random_7600_l1 | 1 | 1 | 633 (684) | 3 (4) |
| prac_random_7600_l2 | 2 | 2 | 632 (684) | 1 (4) |
| prac_random_7600_l3 | 3 | 3 | 569 (684) | 2 (4) |
| prac_random_3200_l0 | 0 | 0 | 234 (288) | 1 (4) |
| prac_random_3200_l1 | 1 | 1 | 248 (288) | 1 (4) |
| prac_random_3200_l2 | 2 | 2 | 258 (288) | 1 (4) |
| prac_random_3200_l3 | 3 | 3 | 274 (288) | 1 (4) |

No run exceeded its ACT limit, its window or its postponement limit (target met at both bins
and every limit). The window starts at the reference cycle unless a REFab or RFMab was in
progress there, as the specification states, and counted from the reference cycle itself the
first RFMab came at most 1,368 CK (DDR5-7600) and 600 CK (DDR5-3200) later. Each run saw 16 to
80 Alerts. `make formal` proves with property-directed reachability (PDR), for every reachable state and not only to a depth,
that the ABO window and the ACT limit hold at two ranks of two banks with a 100 CK window and
ACT limits 0 to 3, and that the refresh debt stays within its limits and loses no tick
(Verification document, Formal). Both harnesses give the units the command slots a cycle
late, as the PHY interface's register does, and model the issue stage's correction for that
cycle: the ACT gate for one more ACT and the two-cycle hold of a granted request, and in the
ABO harness also the REFab hold at a new window. Both proofs pass on this version. Each one fails on every planted bug
applied to a copy of the RTL (`dv/formal/broken.sh`, 7 bugs, two runs), and two cover runs show
that the harnesses reach the corner cases they are meant to cover. On two cores (`taskset -c
0,1`), on a machine shared with other jobs, one run of `make formal` took 33 minutes 38
seconds of wall time. The ABO proof used 20:33 of processor time and the refresh proof 14:55,
each on one core, and the cover runs 4 and 16 seconds. CI takes the proofs only if they finish
within 5 minutes on two cores, so `make formal` stays outside CI.

### Synthesis

`make synth` synthesizes the design bottom-up with the flow on ASAP7. Every unit is synthesized
on its own from `syn/config.mk` and `syn/constraint.sdc`, the two levels that only wire units
together (tmc_subch and tmc_top) are synthesized with those units as black boxes, and the four
host ports are synthesized inside the tmc_top run because each has its own `PORT` parameter.
OpenSTA then links every netlist and times the whole design at the slow corner with the 480 MHz
clock (2,080 ps), so paths between units are timed as they will be in the chip. Before
placement the reset net is one unbuffered net, so data pins only are timed. A unit runs again
only when a file below it changes. `make synth TOP=<unit>` times one unit alone, with the
SDC's I/O budgets of 40% of the period on its ports.

The whole design has 1,241,930 standard cells and 58 register-file macros. Every netlist of
the linked run comes from the RTL of this version, except those of tmc_init_seq, tmc_subch and
tmc_top, which gained the sequencer's pre-emption after it. The run of tmc_init_seq alone is of
this version.

| unit | instances | cells each | worst slack alone (`make synth TOP=<unit>`) | worst slack of its endpoints, linked (`make synth`) |
|---|---|---|---|---|
| tmc_wbuf | 2 | 25,386 and 12 register-file macros | +479.5 ps | not run for this version |
| tmc_sched | 2 | 127,058 | −483 ps (input-to-output paths only) | +209 ps |
| tmc_phy_if | 2 | 90,308 | +171 ps | +84 ps |
| tmc_rob | 1 | 84,718 and 58 register-file macros | +121 ps | +468 ps |
| tmc_timing | 2 | 83,335 | −17 ps (input to register) | −861 ps (command slots) |
| tmc_axi_port | 4 | 38,855 to 38,955 | not run | +414 ps |
| tmc_regs | 1 | 31,687 | +264 ps | +264 ps (APB read data) |
| tmc_prac | 2 | 21,896 | +43 ps | −833 ps (command slots) |
| tmc_ecc_dec | 2 | 10,599 | +649 ps | +1,100 ps |
| tmc_host_arb | 1 | 10,500 | +177 ps | +1,094 ps |
| tmc_ras | 1 | 8,054 | +226 ps | +674 ps |
| tmc_init_seq | 1 | 7,885 | +156 ps | −112 ps (command slots, before the pre-emption) |
| tmc_ecc_enc | 2 | 4,724 | +847 ps | +1,554 ps |
| tmc_subch (wiring) | 2 | 3,535 | | |
| tmc_refresh | 2 | 1,579 | +133 ps | −453 ps (command slots) |

The linked design fails setup at 13,700 endpoints, all in the four units that follow the
command slots of the issue stage (`o_issue` of tmc_sched, which reaches them without a
register). The worst endpoints are in the timing engine's bank timers (−861 ps), the RAA
counters of tmc_prac (−833 ps), the refresh engine's wake flags (−453 ps) and the sequencer's
power units (−112 ps). The two worst paths we traced (into the bank ACT and bank PRE timers)
also pass through the sequencer before they reach the issue stage: they start at the write
queue's valid flags, leave the scheduler as its per-rank pending flags, go through the
sequencer's maintenance pick (which drops a PDE to a rank with a pending entry in the same
cycle) and the subchannel's maintenance mux into the issue stage, and leave it through the
slot valid bits. The PHY interface registers the same
slots with +84 ps. Every other path of the design has positive slack.

Alone, the scheduler fails only on paths from its input ports (given 832 ps by the SDC) to its
output ports, the worst from the timing masks through the 64-way mask select and the phase
choice to `o_issue`. The timing engine alone fails by 17 ps at seven endpoints of its bank PRE
timers, from the slot phase through the comparison of the two slots' reloads, which drives 64
timers.

The host ports were synthesized only inside the tmc_top run, so they have no figure alone.

### Layout

`make pnr UNIT=<unit>` lays out one unit with the stock flow from the same config and SDC, then
times the routed design with its extracted parasitics, setup at the slow corner (WC) and hold at
the fast corner (BC), counts nets without wires and reads the router's DRC count. It fails when
a figure is missing, a net is unrouted, a DRC violation is left or a slack is negative.

| unit | cells | area | utilization | unrouted nets | DRC | setup WNS (WC) | hold WNS (BC) | run time, peak memory |
|---|---|---|---|---|---|---|---|---|
| tmc_prac | 25,444 | 2,896 µm² | 44.6% | 0 | 0 | +7.6 ps | +45.3 ps | 184 min, 7.1 GB |

The layout ran on an 8-core machine shared with other jobs, on the RTL before the scrub marker,
which adds one input and one gate to tmc_prac. No other unit has been laid out yet. Every layout
target is to stay under about 60,000 cells, the size a 24 GB machine routes. The plan per unit:

| unit | layout |
|---|---|
| tmc_axi_port, tmc_regs, tmc_prac, tmc_ecc_dec, tmc_ecc_enc, tmc_host_arb, tmc_ras, tmc_init_seq, tmc_refresh, tmc_wbuf | whole |
| tmc_sched | by its read queue (52,407 cells), the read queue's age matrix (12,607), the write queue with its age matrix (34,758) and the issue stage (21,342) |
| tmc_rob | by bank (about 9,900 cells and 21 macros each), fetch side per port (about 7,700 and 4 macros) and beat side per port (about 8,500) |
| tmc_timing | by timer row: bank ACT (21,302), bank PRE (21,978), bank column (11,735) and the rest (24,330) |
| tmc_phy_if | by its read side (38,722) and write side (43,433) |

The paths between split targets are timed by `make synth`. Targets whose instances take
parameters other than their defaults need them in the flow's top parameters, which has not been
checked for each target.

### Verification

`make test` runs 301 tests and checks in 13 testbenches (the top level and the units with
benches of their own), of which the three listed under Known issues fail. `checker_selftest`
breaks every rule of the device model and checker once and requires each to fire. Expected ECC
values come from vector files built with galois and cross-checked with reedsolo.

Mutants (`make mutants`, table `dv/mutants/mutants.tsv`): the rows of the units listed in
`dv/mutants/ci_units.txt` run in CI (timing, front end, reorder buffer, ECC, scheduler, RAS,
PRAC manager, refresh engine, init sequencer and write buffer): 42 rows, of which 38 are killed
by a test, 2 are proved equivalent (M32 by SymbiYosys with a miter, M35 by eqy, each proof run by the mutant
runner from `dv/mutants/equivalent.txt`) and 2 are waived with their reasons. Rows M09 and M26
left the table because their lines are gone: the host arbiter was restructured, and M26's line
became the mutant's own text when both queues were made to take an insert in the first cycle
after reset. Rows M47 to M54 (the issue stage's correction, grant hold and gate for one more
ACT, and the PRAC manager's gate for one more ACT) came with the registered command slots and
were run one by one on this version, each killed. The older rows were not run again on it. The register block's three rows stay out of CI because M44 survives (see Known
issues).

Netlist checks (`make gls UNIT=<unit>`, after `make synth TOP=<unit>` into the same BUILD
folder): Icarus runs the netlist with the ASAP7 cell models from an unknown state, holds reset
for 16 cycles with every input at 0, and requires every output bit to be known on each of the
next 200 cycles. Data outputs listed in `dv/gls/payload.txt` may stay unknown while their valid
is low. Verilator then runs one of the unit's own tests on the netlist (`dv/gls/tests.txt`,
`TEST=all` for every test). Results on the netlist of this version for tmc_init_seq and on
the netlists of the previous version for the other units, whose RTL has not changed since:

| unit | reset check | unit tests on the netlist |
|---|---|---|
| tmc_refresh | pass | 23 of 23 |
| tmc_init_seq | pass | 27 of 27 |
| tmc_ras | pass, with the scrub address and write-back line as payload | 17 of 17 |
| tmc_prac | pass | 48 of 48 |
| tmc_regs | pass | 12 of 12 |
| tmc_phy_if | pass, with the returned read's address and tag as payload | 2 of 2 |

The checks were shown to fail on a netlist with one flop made to hold its value, on a netlist
with one reset gate removed (the unit test fails), and on a module with a register without
reset. The whole design and the units over 60,000 cells have not been run through `make gls`.

CI time: `.ci/run` on a fresh clone with an empty HOME, held to two cores (`taskset -c 0,1`)
with `JOBS=2`, took 44 minutes 27 seconds of wall time (78 minutes of user and 6 of system
time): lint and elab side by side 1 minute, the tests 18 minutes and the mutants 25 minutes.
This was measured on the version before the timing engine's rework, which shrank the engine's
part of the top-level and scheduler benches, and with the other six cores busy with other jobs.
Every bench is built by `dv/build_bench.sh` with one object file per generated file and
ccache, so a mutant rebuild compiles only the generated files that its fault changes. The
scheduler bench went from 70 MB to 30 MB of generated C++, most of it by expanding the
testbench's state dump once instead of at every wait of the test program, and the top-level
bench from 121 MB to 83 MB. On this version, `.ci/run` on a fresh clone with all eight cores
took 15 minutes 13 seconds (89 minutes of user and 6 of system time), with 289 passed and 0
failed. That run used 95 minutes of processor time against 84 in the two-core run. The
two-core time of this version was not measured, and with about 44 minutes before it, it may
land on either side of the 45-minute aim.

### Coverage

`make coverage` was run on the RTL of this version, with the tests of every bench on the
coverage builds at `JOBS=3`. Because the machine was shared, the tests ran in several groups on
the same builds and their data files were merged once. perf_mix_7600 and perf_mix_3200 fail
(see Known issues) and so wrote no data, and init_seq/cold_rerun_refresh failed in the
coverage build only (see Known issues). Figures are points hit of the total, with the points
waived as unreachable left out of the total (`dv/coverage/waivers.txt`).

| unit | line | branch | expression | toggle | waived as unreachable |
|---|---|---|---|---|---|
| frontend | 28/28 (100%) | 82/82 (100%) | 466/469 (99.4%) | 10,809/11,350 (95.2%) | 2 |
| sched | 203/205 (99.0%) | 214/216 (99.1%) | 4,900/4,910 (99.8%) | 26,863/29,250 (91.8%) | 0 |
| timing | 66/66 (100%) | 78/78 (100%) | 145/147 (98.6%) | 9,177/11,286 (81.3%) | 2 |
| phy_if | 56/56 (100%) | 41/41 (100%) | 94/97 (96.9%) | 2,519/3,486 (72.3%) | 1 |
| prac | 66/66 (100%) | 121/126 (96.0%) | 232/240 (96.7%) | 2,264/3,776 (60.0%) | 0 |
| refresh | 33/33 (100%) | 32/34 (94.1%) | 131/138 (94.9%) | 890/1,540 (57.8%) | 1 |
| ecc_ras | 56/58 (96.6%) | 78/78 (100%) | 160/163 (98.2%) | 4,667/4,970 (93.9%) | 0 |
| rob | 66/66 (100%) | 156/156 (100%) | 267/268 (99.6%) | 11,663/12,264 (95.1%) | 0 |
| init_seq | 80/87 (92.0%) | 80/82 (97.6%) | 154/159 (96.9%) | 1,385/2,000 (69.2%) | 0 |
| regs | 31/31 (100%) | 20/20 (100%) | 77/77 (100%) | 3,658/3,912 (93.5%) | 0 |
| top (tmc_top, tmc_subch, shared parts) | 8/8 (100%) | 22/22 (100%) | 64/64 (100%) | 9,851/13,268 (74.2%) | 0 |

Every unit meets the 90% line and branch target. Six points are waived as unreachable, each
the flag of an assertion or a clamp that an assertion rules out, and 11 missed points are listed
as known gaps (constant functions, default arms of state cases, `postpone_max` and
`pullin_max` above 8, and pass commands of the sequencer that no test reaches). `make
coverage` still fails on this run, because four `tmc_top` ports (`i_axi_wdata`,
`o_axi_rdata`, `o_phy_wdata`, `i_phy_rdata`) are wider than the 256-bit toggle width of the
build and got no toggle points.

Of the other 1,011 port bits, 843 toggled both ways. The bits that never toggled are AXI ID bits
3 to 7 (the testbench uses IDs 0 to 7), address bits 35 to 39, AxCACHE bits 2 and 3, AxPROT,
ARLEN bit 6 of port 0, `i_apb_paddr` bits 1 and 0, `i_apb_pprot` and `i_phy_ready`.

Functional coverage, bins hit of the total: 404 of 458 (88.2%).

| covergroup | bins hit | covergroup | bins hit |
|---|---|---|---|
| alert_cg | 24/27 | event_cg | 3/3 |
| backpressure_cg | 14/14 | occupancy_cg | 32/33 |
| bank_cg | 48/48 | power_cg | 9/9 |
| burst_cg | 78/80 | ras_record_cg | 10/11 |
| command_cg | 124/163 | refresh_cg | 13/17 |
| config_cg | 21/21 | response_cg | 11/11 |
| ecc_cg | 17/21 | | |

Every empty bin has its reason in the waiver file. Most are maintenance commands (MRR, MRW,
MPC, PDE, PDX, SRX, REFsb) on phases they never fell on, because few are issued per test. The
x8 error injection damages only devices 0 to 2, and no REF left the debt at its postponement
limit. In this build the per-value bins of the refresh debt were empty of bins (Verilator makes
no bins of a negative range) and the testbench decoder took poisoned bursts as uncorrectable.
Both are fixed in the testbench since, and neither fix has been measured yet.

### Regression at drawn seeds

`make regress SEEDS=20 JOBS=3` ran the 59 random top-level tests at 20 drawn seeds on the RTL
of this version, 1,180 runs: 1,116 passed and 64 failed. The seeds and every failure, with the
command that reruns it, are printed by the run. The failures:

| test | failed runs | what failed |
|---|---|---|
| perf_mix_7600 | 20 of 20 | the 2:1 mix below 85% of the bound (known issue) |
| perf_mix_3200 | 20 of 20 | the same (known issue) |
| alert_sleep | 19 of 20 | `a_deadline` of tmc_prac_abo: the first RFMab comes after the ABO deadline (known issue) |
| random_mix_adaptive | seed 213223916 | a read returned a torn line: byte 33 from one write, byte 22 still 00 |
| random_mix_closed | seeds 137164043, 140428677 | torn lines of the same kind |
| speed_change | seed 11408853 | a REF pulls refresh in by 3 against a pull-in limit of 2 |
| scrub_race | seed 140266603 | the test finds no injected error pattern with the decode it wants and stops before its checks |

Spread of the performance figures over the 20 seeds (minimum, median, maximum):

| figure | min | median | max |
|---|---|---|---|
| mix_util_7600 (bound 0.511 to 0.516) | 0.354 | 0.393 | 0.414 |
| mix_util_3200 (bound 0.850 to 0.855) | 0.585 | 0.669 | 0.711 |
| act_per_column_7600 | 1.002 | 1.005 | 1.007 |
| act_per_column_3200 | 1.007 | 1.010 | 1.016 |
| turnaround_cycles_7600 | 773 | 1,254 | 1,680 |
| turnaround_cycles_3200 | 330 | 533 | 720 |

The sequential-read and latency tests have no random seed and are not part of the regression.
The PRAC figures of the `prac_random_*` tests stayed within their limits at every seed. The
ACTs before the first RFMab never passed the ACT limit, the first RFMab came at most 640 CK
after the window start at DDR5-7600 (window 684) and 240 CK at DDR5-3200 (window 288), and the
worst refresh debt was 4, at its limit of 4.

## Known issues

Failing tests, kept in the suite and listed in `dv/known_issues.txt` (they do not fail CI):

- perf_mix_7600 and perf_mix_3200: the random 2:1 mix misses 85% of the bound (see
  Performance).

Failures at drawn seeds, listed in `dv/known_issues.txt` as `test@seed` (see Regression at drawn
seeds). Each reruns with `make regress SEED_LIST=<seed>` or the command the regression prints.
The three torn lines are data corruption and block a release.

- random_mix_adaptive at seed 213223916, random_mix_closed at 137164043 and 140428677: a read
  returns a line with bytes of one write next to bytes that no allowed write gave.
- speed_change at seed 11408853: a REF to rank 0 of subchannel 0 pulls refresh in past the
  pull-in limit.
- alert_sleep fails at 19 of 20 drawn seeds (see below).
- scrub_race at seed 140266603: the testbench finds no error pattern for one line and stops.
- init_seq/cold_rerun_refresh fails in the coverage build of `make coverage` (a sequence does
  not complete in 4,000 cycles) and passes in the `make test` build and at eight Verilator
  seeds there. The cause is not known.
- `make coverage` fails until the four data ports of `tmc_top` get toggle points (see
  Coverage).

Missed targets and open weaknesses:

- The whole design misses 480 MHz by 861 ps on the paths through the command slots (see
  Synthesis). The slots go from the issue stage to the timing engine, the PRAC manager, the
  refresh engine and the sequencer without a register, because each of them must see the
  commands of cycle t in its state for cycle t+1 (the timing masks and the exact ACT gate rest
  on this). The two worst paths traced also run from the scheduler's per-rank pending flags through the
  sequencer's same-cycle PDE check back into the issue stage, so that check must come off the
  path as well. Two rounds of restructuring brought the scheduler alone from −1,008 ps to −483 ps
  but did not close the linked paths: into the PRAC manager they went from −557 ps (previous
  scheduler, subchannel linked alone) to −833 ps. The fix we plan is to register the slots once for
  these units and have each unit correct its next state for the commands of the previous cycle,
  which the issue stage can give them a cycle early. It is not made.
- tmc_timing alone misses by 17 ps (seven endpoints of the bank PRE timers) since it was cut
  from 126,446 to 83,335 cells. The comparison of the two slots' reloads that drives a whole
  row of 64 timers is the path to take off.
- Sizes: tmc_sched (127,058 cells), tmc_phy_if (90,308), tmc_rob (84,718) and tmc_timing
  (83,335) are over the 60,000-cell layout size and are to be laid out by their parts (see
  Layout). The scheduler's read queue alone is 52,407 cells with its age matrix apart. Only
  tmc_prac has been laid out.
- The sign-off after layout uses the one typical RC extraction for both corners.
- The reorder buffer's beat side assumes a two-line buffer per port without a check for it.
- REFs wait while a program owns the slots, also while an Alert obligation pre-empts it, so a
  long WAIT in a program postpones refresh. Host requests to a rank in software self-refresh
  wait until `sr_req` is cleared. A sequencer command written while a sequence runs is dropped.
- The scrubber's requests carry port 0 and QoS class 0, so port 0's ACT throttle also applies
  to scrub reads. RAS counts saturate, and a clear through `RAS_CLEAR` is kept as a base that
  is subtracted, so after saturation a clear reads zero, and the CE-over interrupt still
  counts from reset.
- Mutant M44 (the APB setup term of tmc_regs) survives. It only changes the decode register in
  idle bus cycles, which the next setup phase reloads, so it is equivalent under legal APB
  timing. A SymbiYosys proof with APB assumptions did not finish its induction, so tmc_regs
  stays out of the CI share of the mutants.
- Weak checks: the checker allows the refresh debt one tick period plus 64 CK past its limits,
  it excuses a pull-in past its limit when the rank's next command is SRE, and it checks a
  shadow apply against the smaller of the two timing sets. RAA checking under same-bank refresh
  has not been run. Coverage is not collected by `make test`. The ABO proof covers awake ranks
  only (no power-down or self-refresh) and no REFsb, and the refresh proof assumes the
  environment bounds listed in the Verification document (Formal). The refresh proof's PRAC
  requests are free inputs, so it does not model the REFab hold at a new window, which can keep
  a REFab back for two more cycles. The timing engine's rework was
  checked against the previous engine by random co-simulation (5 million cycles, outputs
  compared every cycle) in a bench outside the repository, not by a formal equivalence proof.
- A multi-line WRAP write that starts in the middle of a line inserts its first line in two
  pieces. The Murphi models leave out exact timer failures at the issue stage and bound the
  number of writes per line (dv/model/README.rst).
