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
  any length, sizes 1 to 32 bytes, narrow and unaligned transfers. A WRAP write that comes back
  to its first line inserts that line once, whole. FIXED bursts get SLVERR and
  lines beyond the programmed capacity DECERR, with no memory access. Exclusive accesses are
  answered OKAY. B once every line sits in a write queue, in AW order. R per ID in AR order,
  never interleaved, under backpressure on any port.
- Address map from registers with XOR hashing of the subchannel, bank-group and bank bits. QoS
  classes from AxQOS.
- Per subchannel a 64-entry read queue and a 32-entry write queue, one entry of each kept for
  the patrol scrubber, with a three-stage FR-FCFS
  pick pipeline, two command slots per cycle on chosen CK phases, and two candidates per slot
  (the oldest of each half of the bank groups), of which the issue stage takes the first that
  passes its re-check. Write batching by watermark, with batches that end exactly at
  `BATCH.max` WR or at the low watermark and give way as soon as none of their entries is
  ready soon while the other queue has one, caps on the rows opened ahead for each queue, open,
  closed and adaptive page policies (auto-precharge only where the internal precharge meets
  tRAS and write recovery, otherwise RD or WR and an idle precharge once no queued request hits
  the row), read-after-write forwarding, write merging, and
  read-modify-write of partial lines with poisoning of uncorrectable fills. A row opened for a
  queued entry stays open until that entry's column command, and every ACT of the random mix
  is followed by its column command. The command slots reach the PHY through the PHY
  interface's command register, which every other unit reads a cycle later, and the issue
  stage corrects its timing masks, ACT gates and maintenance grants for that cycle from
  registered per-phase block masks.
- Timing engine with every DDR5 constraint of the specification in CK, including the PRAC
  precharge and row-cycle timings, power-down entry (tRDPDEN, tWRPDEN, tCPDED) and exit (tXP,
  tXS), and the mode-register timings.
- PRAC manager per subchannel: ABO window per rank and per Alert with the ACT limit 0 to 3
  exact at the ACT gate, drain with cut-offs from the active timing set, 1, 2 or 4 RFMab per
  Alert, and a reload on every further Alert in which the earliest waiting Alert's ACT count
  and deadline stay in force and a rank already inside its RFM sequence takes no ACT until
  the reloaded count is served. Power-down ranks are woken, self-refresh ranks excluded, and
  a rank being drained gets no PREpb, so its PREab and RFMab are never held back. A
  rank inside tRFC, tRFM or tXS when its Alert is sampled has its window opened when that time
  ends.
  Timing-safe cadence with fixed RFMab and REFab points, settings taken per point and a window
  that stays closed until every command the point owes has issued, RAA counters for devices
  without PRAC, Alert-rate throttling with a per-port ACT budget that holds from the first
  cycle of a throttled interval, Alert counters and interrupts.
- Refresh engine per subchannel: REFab or REFsb, postponement and pull-in limits, doubled rate
  on the temperature flag, opportunistic, normal and urgent refresh, same-bank fallback when the
  ABO window is too short, and the maintenance arbitration of the subchannel. The tick and the
  debt follow an exact rule of the specification, and no REF from any unit passes either limit.
- Init and power sequencer: a 64-instruction program (MRW, MRR, MPC, wait, DRAM reset, end)
  with cold-start and speed-change entry points, precharge power-down on idle ranks whose
  refresh debt is at or below zero, self-refresh on request, speed-bin change through self-refresh with the shadow timing set,
  and shadow apply under traffic. An open Alert obligation or a REF at the postponement limit
  pre-empts a program or quiesce step at its next boundary, and quiet waits restart after the
  RFMab. MRW, MRR and MPC instructions start on each subchannel as soon as that subchannel is
  settled, so staggered refresh cannot hold a program back, and in timing-safe mode the
  sequencer pauses for every cadence window. A DRAM reset clears the obligations, windows and RAA counts of its ranks, and a
  sequencer command written while a sequence runs sets a status bit. A write that clears
  `DRAM_RESET` under traffic quiesces the subchannels as a cold restart does before the pin
  falls. Refresh is held while the pin is low and while the sequencer is parked, so it starts
  with the cold-start program however long software waits before `cold_start`.
- PHY interface unit with write-data placement, in-order read assembly, a read timeout that
  fences the subchannel, and the registered Alert input.
- RS(10,8) ECC over GF(2^8): single-device correction in x4 mode, single-symbol correction in
  x8 mode, poison pattern, ECC disable. RAS logger with correctable and uncorrectable counts,
  first and last error record, interrupts and a clear that restarts counts and threshold, and
  a patrol scrubber whose write-back never overwrites a host write and whose ACTs are charged
  to no host port.
- Write buffer of 32 lines per subchannel in register-file macros, with merges and RMW fills
  done as read-modify-writes inside it, at most one in flight per line.
- Reorder buffer of two 128-line banks with per-port quotas, in register-file macros, and 64
  outstanding read bursts per port, each freed as soon as its last R beat leaves.
- APB4 register block generated from one description (`rtl/regs/tmc_regs.toml`) together with
  the C header and the register tables of the specification.

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog sources, `rtl/tmc.f` file list, register description and generator in `rtl/regs/` |
| `sw/` | `tmc_regs.h`, the C register header (generated) |
| `dv/` | top-level testbench (`dv/tb/`), tests (`dv/tests/`), unit testbenches (`dv/unit/`), proofs (`dv/formal/`), Murphi models (`dv/model/`), mutants (`dv/mutants/`), netlist checks (`dv/gls/`), coverage report and waivers (`dv/coverage/`), regression (`dv/regress.sh`) |
| `doc/` | specification (`interface.rst`), design, design review, verification |
| `syn/` | flow config and SDC for the OpenROAD flow scripts on ASAP7, the unit-by-unit synthesis and layout make file, the glue, timing, sign-off and report scripts, and the port budgets of every layout target (`syn/ports/`, written by `make synth`) |

## Running

| command | what it does |
|---|---|
| `make lint` | Verible lint and format check, Verilator `-Wall` and slang, on the design and on the proof harnesses of `dv/formal` (waivers with reasons in `dv/formal/lint.vlt`) |
| `make elab` | Yosys elaborates `tmc_top` and fails on any latch, loop, undriven or multiply driven net |
| `make test` | builds every testbench once and runs every test (`dv/run_tests.sh`), ends with `N passed, N failed` |
| `make mutants` | applies each row of the mutant table (units in `dv/mutants/ci_units.txt`) to a copy and runs the test named in its `test` field, which must fail; `MUTANT=<ids>` picks rows, `WHOLE=1` runs a row against its whole bench and `RECORD=1` writes the first killing test into the table |
| `make formal-bmc` | bounded SymbiYosys runs of both proofs (ABO to depth 32, refresh debt to depth 80) with their cover runs |
| `make formal` | unbounded SymbiYosys proofs of the ABO window and the refresh debt, with their cover runs (outside CI) |
| `make model` | runs the two Murphi models with rumur (outside CI) |
| `make synth` | synthesizes the design unit by unit with the flow, times the linked netlists and writes the port budgets of every layout target; fails on a negative endpoint, an overfull boundary, a level without a glue layout or a stale section in `syn/ports`; `TOP=<unit>` times one unit alone (outside CI) |
| `make pnr` | lays out every layout target (see Layout) with the stock flow from `syn/config.mk` and `syn/constraint.sdc`, one at a time or `PNR_JOBS` at once, checks each for unrouted nets, DRC, setup and hold at the slow and the fast corner, the clock and the delays of every port, and ends with one line per target; fails if any target fails or did not finish; `UNIT='<targets>'` lays out those alone (outside CI) |
| `make coverage` | builds every bench with coverage in `BUILD/coverage`, runs the suite, merges the data and reports line, branch, expression and toggle figures per unit and file, the toggles of the `tmc_top` ports and the covergroup bins (outside CI) |
| `make regress SEEDS=N` | runs every random top-level test at N drawn seeds (`SEED_LIST="..."` for given ones, `FILTER=<regex>` for the tests whose names match), prints each failure with the command that reruns it and the spread of every `METRIC` figure over the passed runs, with the figures of failed runs apart (outside CI) |
| `make gls UNIT=<module>` | links the netlists of a synthesized unit and every run below it, runs them from an unknown state through reset in Icarus and one of the unit's tests on the netlist in Verilator; `UNIT=all` checks every unit and part below tmc_top, `UNIT=tmc_top` the whole design, `GLS_STEPS=reset` the reset check alone (outside CI) |

CI runs `.ci/run`, which calls `make test` with `make lint`, `make elab` and `make formal-bmc`
beside it, then `make mutants` with the coverage verdict on the test run's data beside it
(`make coverage-check COVERAGE_DATA=build/test COVERAGE_KINDS="line branch"`). The `make test`
benches carry line, branch and covergroup points of the RTL, so the suite runs once.

## Results

Every figure below was measured on this version unless its text names another.

### Performance

Measured by the top-level tests of `make test` (`dv/tests/tests.txt`) at their CI seeds, each of
which prints `METRIC` lines. Timing sets are in `dv/tests/cases/timing/` (x4, one rank, 32
banks). The bound is the reference model's, from the programmed timings, with refresh on.

| figure | test | measured | target | result |
|---|---|---|---|---|
| sequential 64-byte reads, DDR5-7600 | perf_seq_read_7600 | 0.920 of the data bus, bound 0.924 (99.6%) | at least 90% of the bound | met |
| sequential 64-byte reads, DDR5-3200 | perf_seq_read_3200 | 0.903, bound 0.924 (97.7%) | at least 90% of the bound | met |
| random 2:1 read/write mix, DDR5-7600 | perf_mix_7600 | 0.464, bound 0.513 (90.4% of the bound) | at least 85% of the bound | met at the CI seed and at 20 of 20 drawn seeds |
| random 2:1 read/write mix, DDR5-3200 | perf_mix_3200 | 0.724, bound 0.851 (85.1% of the bound) | at least 85% of the bound | met at the CI seed, missed at 8 of 20 drawn seeds |
| idle page-hit latency, DDR5-7600 | latency_7600 | 19 cycles, 8 beyond the programmed 11 | at most 10 beyond | met |
| idle page-hit latency, DDR5-3200 | latency_3200 | 14 cycles, 8 beyond the programmed 6 | at most 10 beyond | met |

At the 20 seeds drawn by `make regress SEEDS=20 FILTER='^perf_mix'` (472375276, 333437360,
877682744, 112208079, 637422102, 859690504, 598875421, 465950860, 611761881, 661770724,
503596279, 40567204, 267771613, 657208383, 342890923, 903530014, 895998686, 740383375,
631195355 and 713284461), run again with `SEED_LIST` on this version's last RTL, the random
mix reached, as a share of the bound:

| test | minimum | median | maximum | seeds below 85% |
|---|---|---|---|---|
| perf_mix_7600 | 87.0% | 90.6% | 91.8% | 0 of 20 |
| perf_mix_3200 | 83.3% | 85.2% | 87.8% | 8 of 20 |

The random-mix tests program the closed page policy (`PAGE`), `WQ_WM` high 24 and low 8,
`BATCH.max` 32 and `AHEAD` at its reset values (10 rows opened ahead for the running batch and 4
for the next), the settings we recommend for production.

Each perf test gives every idle CK of the data bus one cause, over the middle 80% of its
bursts, and every cycle in which tFAW and tRRD_S would have allowed an ACT but none issued one
cause as well (Verification document, Performance). The causes come from the PHY command
stream and from a diagnostic probe of the scheduler's stage signals, and the test fails if
they do not add up to the totals counted from the bursts and the ACTs alone. At the CI seeds:

| cause of idle CK | DDR5-7600 | DDR5-3200 |
|---|---|---|
| no column candidate | 18,144 | 6,652 |
| turnaround | 8,028 | 2,110 |
| issue phase (the burst started later in its cycle) | 8,235 | 60 |
| refresh | 5,781 | 3,756 |
| insert limit (a port's next line waits for a full read queue) | 3,177 | 548 |
| candidate failed at stage 3 | 1,045 | 1,532 |
| idle CK of the window's CK | 44,410 of 82,808 | 14,658 of 53,052 |

| cycle allowing an ACT with none issued | DDR5-7600 | DDR5-3200 |
|---|---|---|
| refresh or maintenance | 719 | 469 |
| every queued miss to an open bank | 0 | 105 |
| every closed-bank miss inside tRP | 254 | 276 |
| held by the cap of the next batch | 2,000 | 924 |
| held by the cap of the running batch | 7 | 0 |
| held by the PRAC gate | 90 | 16 |
| held by the stage 3 re-check of the gates | 56 | 5 |
| candidate failed at stage 3 on tRRD_L or the CA bus | 349 | 0 |
| cycles without an ACT of the cycles allowing one | 3,477 of 8,307 | 1,799 of 6,632 |

What is left, and what would remove it:

| cause | CK at DDR5-7600 (3200) | what would remove it |
|---|---|---|
| no column candidate | 18,144 idle CK (6,652) | a write batch waits for its own writes where the reads are still held by tWTR or tRCD, because it gives way only to requests that can issue within two cycles; an earlier give-way with a rule the specification allows |
| the cap of the next batch | 2,000 (924) | intended: the cap keeps rows for the running batch |
| a full read queue on one subchannel holds the port's lines for the other (insert limit) | 3,177 idle CK (548) | a per-subchannel split of a port's reads |
| every closed-bank miss inside tRP | 254 (276) | more distinct banks among the queued reads |
| refresh | 719 (469) | nothing (tRFC) |

### PRAC and refresh

Measured by the `prac_random_*` tests of `make test`: full random traffic, PRAC-4, Alerts from
the device models' row counters and at random from the PHY models, refresh on.

| test | ACT limit | worst ACTs before first RFMab | worst CK from window start to first RFMab (window) | worst refresh debt (limit) |
|---|---|---|---|---|
| prac_random_7600_l0 | 0 | 0 | 599 (684) | 1 (4) |
| prac_random_7600_l1 | 1 | 1 | 623 (684) | 3 (4) |
| prac_random_7600_l2 | 2 | 2 | 632 (684) | 2 (4) |
| prac_random_7600_l3 | 3 | 3 | 595 (684) | 1 (4) |
| prac_random_3200_l0 | 0 | 0 | 226 (288) | 1 (4) |
| prac_random_3200_l1 | 1 | 1 | 248 (288) | 1 (4) |
| prac_random_3200_l2 | 2 | 2 | 226 (288) | 1 (4) |
| prac_random_3200_l3 | 3 | 3 | 226 (288) | 1 (4) |

No run exceeded its ACT limit, its window or its postponement limit (target met at both bins
and every limit). The window starts at the reference cycle unless a REFab, RFMab or the tXS of
an SRX was in progress there, as the specification states. Counted from the reference cycle
itself, the first RFMab came at most 1,248 CK (DDR5-7600, a window postponed by a tRFC) and
464 CK (DDR5-3200) later. Each run saw 19 to 104 Alerts, and the checker holds every Alert to
its own window, ACT limit and RFM count, as read in the cycle after its edge, also when a later
Alert reloads the count or a write of `PRAC_CTRL` falls inside the window (abo_limit_lowered,
abo_limit_raised, abo_limit_ts_end, abo_count_change).

`make formal` proves, for every reachable state and not only to a depth, that the ABO window
and the ACT limit hold at two ranks of two banks with a 100 CK window, ACT limits 0 to 3 and
PRAC-1, -2 and -4, with the ACT limit and the RFM count free to change in every cycle, and that
the refresh debt stays within its limits and loses no tick at every `postpone_max` and
`pullin_max` of the register fields and every tREFI from 320 CK up (Verification document,
Formal). The ABO reference is written from the per-Alert rule of the specification. The ABO
proof uses property-directed reachability (PDR), and the refresh proof uses k-induction with
Yices at depth 48. On this version's PRAC manager the ABO proof passed in 49 minutes 43 seconds
(JOBS=3, shared machine), and the refresh proof on this version's refresh engine in 1 minute 48
seconds. `make formal-bmc` (ABO to depth 32, refresh to depth 80) runs in CI. The nine planted
bugs of `dv/formal/broken.sh --bounded` fail the bounded run. The ABO proof cannot reach a third
Alert that drops the hold of a reload, which the PRAC unit tests `third_alert_*` and the
top-level `third_alert_hold` cover.

### Synthesis

`make synth` synthesizes the design bottom-up with the flow on ASAP7. Every unit is synthesized
on its own from `syn/config.mk` and `syn/constraint.sdc`, the levels that wire units together
(tmc_top, tmc_subch, and tmc_sched, tmc_timing, tmc_phy_if and tmc_rob above their parts) are
synthesized with those units as black boxes, and the four host ports are synthesized inside
the tmc_top run because each has its own `PORT` parameter. OpenSTA then links every netlist
and times the whole design at the slow corner with the 480 MHz clock (2,080 ps), so paths
between units are timed as they will be in the chip. Before placement the reset net is one
unbuffered net, so data pins only are timed. The run then writes the port budgets of every
layout target and of the glue of each wiring level (see Layout), and fails on a negative
endpoint, an overfull boundary between two targets, a level with cells of its own but no glue
layout, or a section that differs from the one in `syn/ports/`.

`make synth` on this version passes: no negative endpoint, the worst slack +17.7 ps into the
issue stage (from the init sequencer's state register), over 1,257,830 cells, and all 29,546
wired boundaries between layout targets fit, the fullest (tmc_host_arb `o_wr_ins[1]` to
tmc_sched_wq `i_ins[1]`) with 2,079.9 of 2,080.0 ps. It ran from a copy of this version's tree. The
first run took 37 minutes on 8 cores and stopped on two faults of the report and section
checks that this version repairs, and the passing run reused its netlists. Per unit
(worst slack of any path ending in the unit, and of the paths that enter it through its
inputs):

| unit | instances | cells each | worst slack | worst entering |
|---|---|---|---|---|
| tmc_sched_issue | 2 | 48,628 | +17.7 ps | +17.7 ps |
| tmc_sched_rq | 2 | 65,481 | +97.4 ps | +97.4 ps |
| tmc_phy_if_rdata | 2 | 38,290 | +227.6 ps | +227.6 ps |
| tmc_sched_wq | 2 | 50,123 | +253.2 ps | +241.7 ps |
| tmc_phy_if | 2 | 8,038 | +254.2 ps | - |
| tmc_sched | 2 | 7,329 | +287.1 ps | - |
| tmc_ras | 1 | 8,104 | +287.1 ps | +287.1 ps |
| tmc_rob_fetch | 4 | 18,329 | +338.7 ps | +338.7 ps |
| tmc_axi_port | 4 | 42,460 to 42,719 | +387.8 ps | +387.8 ps |
| tmc_wbuf | 2 | 25,386 | +429.4 ps | +429.4 ps |
| tmc_timing_control | 2 | 30,903 | +562.2 ps | +562.2 ps |
| tmc_subch | 2 | 4,214 | +641.9 ps | - |
| tmc_rob_bank | 2 | 10,288 | +652.5 ps | +652.5 ps |
| tmc_prac | 2 | 27,893 | +667.7 ps | +17.7 ps |
| tmc_rob_beat | 4 | 8,369 | +718.8 ps | +652.5 ps |
| tmc_regs | 1 | 30,495 | +824.4 ps | +274.1 ps |
| tmc_init_seq | 1 | 7,992 | +939.9 ps | +94.6 ps |
| tmc_sched_rq_pick | 2 | 35,217 | +1,048.1 ps | +29.4 ps |
| tmc_timing_bank_act | 2 | 18,785 | +1,063.9 ps | +790.6 ps |
| tmc_refresh | 2 | 1,872 | +1,065.9 ps | +79.1 ps |
| tmc_ecc_dec | 2 | 10,599 | +1,100.2 ps | +1,329.7 ps |
| tmc_ecc_enc | 2 | 4,724 | +1,101.0 ps | +1,100.9 ps |
| tmc_rob | 1 | 518 | +1,107.0 ps | - |
| tmc_host_arb | 1 | 10,500 | +1,132.0 ps | +515.9 ps |
| tmc_timing_bank_pre | 2 | 18,786 | +1,136.9 ps | +1,111.0 ps |
| tmc_phy_if_wdata | 2 | 43,931 | +1,142.2 ps | +1,189.6 ps |
| tmc_sync | 2 | 8 | +1,205.9 ps | +1,205.9 ps |
| tmc_timing_bank_column | 2 | 10,946 | +1,307.9 ps | +1,074.7 ps |
| tmc_top | 1 | 12 | +1,439.3 ps | - |
| tmc_maint_arb | 2 | 72 | - | +148.8 ps |
| tmc_timing | 2 | 0 | - | - |

tmc_maint_arb (the maintenance pick of tmc_subch) has no register, and tmc_timing has no cells
of its own.

### Layout

`make pnr` lays out every layout target with the stock flow from the same config and SDC, in
the flow folder of `make synth`, so it takes the netlists that `make synth` left and
synthesizes only what is missing. The design has 1,257,830 cells, far past the 40,000 at which
the requirements allow a layout unit by unit, so it is laid out in 28 targets:

- the units whole: tmc_axi_port, tmc_regs, tmc_prac, tmc_wbuf, tmc_host_arb, tmc_ecc_dec,
  tmc_ecc_enc, tmc_ras, tmc_init_seq and tmc_refresh;
- tmc_sched, tmc_timing, tmc_phy_if and tmc_rob by their parts: tmc_sched_rq, tmc_sched_rq_pick,
  tmc_sched_wq and tmc_sched_issue, tmc_timing_bank_act, tmc_timing_bank_pre,
  tmc_timing_bank_column and tmc_timing_control, tmc_phy_if_rdata and tmc_phy_if_wdata,
  tmc_rob_bank, tmc_rob_fetch and tmc_rob_beat;
- the glue of the five wiring levels (tmc_top, tmc_subch, tmc_sched, tmc_phy_if and tmc_rob),
  that is their own cells with every unit cut out and its pins made ports. `syn/glue.py` cuts
  it from the level's netlist. tmc_timing has no cells of its own, and the small modules that a
  level's netlist holds (tmc_sync, tmc_maint_arb) are part of its glue.

Each layout is timed after routing with its extracted parasitics, setup and hold at the slow
corner (WC) and at the fast corner (BC), and fails when a figure is missing, a net is unrouted,
a DRC violation is left, a slack is negative, the clock is not 2,080 ps or a port lacks a
minimum or a maximum delay. `make pnr` ends with one line per target and fails if any target
fails or did not finish. One layout runs at a time unless `PNR_JOBS` says more, because detailed
routing of tmc_sched_rq took 21 GB and that of tmc_phy_if_wdata 14 GB, and two such runs at once
were ended by the kernel for memory on 24 GB. `UNIT='<targets>'` lays out only those. Units with
many pins get a lower utilization or a die sized by their pins in `syn/config.mk`.

Every layout target, whole unit or part, takes its port delays from its section in
`syn/ports/`. `make synth` (TOP=tmc_top) writes the sections from the linked timing of the
target's instances in the whole design, and fails while one of them differs from what the run
wrote. At each port the linked delays of the worst path through it are stretched until they
fill the period, so each piece of the path (the two targets, the glue of the wiring levels
between them, and a target that the path only passes through) gets its own delay and a share of
the slack in proportion to it. Each side of a boundary then gives up half of a wire allowance
of 104 ps (5% of the period). Ports on a path from an input of the target to one of its
outputs give up none, so that such a path keeps at least its own linked delay. They are found
by `syn/through.tcl`, which times each target's own netlist with every path from or to a
register false.

Two rules correct the unplaced netlist where a layout always grows. A registered output, with
its flop's clock-to-output and the flow's output buffer, took 131.6 ps at WC in a tmc_prac
layout where the linked netlist shows about 100 ps, so no output is budgeted less than 140 ps.
An input wired straight from a raised output moves later by as much, and a target that the
moved input passes through moves its through outputs as far, so the receiving side gives up
the difference. `make synth` checks every wired boundary against the period less the
allowance (less half of it where one side passes through). Minimum delays are the earliest
linked arrivals at the fast corner, which the driving side must keep, and a bit that no timed
path reaches gets no maximum delay. Port delays are given from the clock pin of one of the
target's own registers, so after clock-tree synthesis they include the insertion delay of the
registers on the far side. `make synth TOP=<unit>` times one unit alone, with 40% of the period
on each side of a port.

The glue of a level gets its section (`syn/ports/<level>_glue.sdc`) the same way, from the
linked pins that its ports stand for. Where a glue port faces a target that gives up half of
the allowance, the glue takes half of that half (26 ps), because its layout holds the wire from
its pins to its cells. A glue input from a raised output moves with it, but the target inputs
behind the glue do not, so the glue's own budget takes the whole difference. Glue ports get no
buffers (`DONT_BUFFER_PORTS`), because in the chip a glue cell drives, or is driven by, the
port buffer of the target on the far side.

The layouts below ran on this version, from the sections in `syn/ports/`, as `make pnr
UNIT=...` runs of one target at a time, several side by side on 8 cores and 24 GB. Figures
are those that `make pnr` prints. Run time is the sum of the flow's steps and counts the time
that a run was paused for memory beside the others, and peak memory is that of the largest
step.

| target | cells | utilization | unrouted nets | DRC | setup WNS WC / BC | hold WNS WC / BC | run time, peak memory | result |
|---|---|---|---|---|---|---|---|---|
| tmc_sched_rq | | | | | | | | not finished |
| tmc_sched_issue | | | | | | | | not finished |
| tmc_sched_wq | | | | | | | | not finished |
| tmc_phy_if_wdata | 45,021 | 41.5% | 0 | 0 | +5.7 / +90.6 ps | +59.6 / +15.2 ps | 105.8 min, 14.4 GB | pass |
| tmc_axi_port | | | | | | | | not finished |
| tmc_phy_if_rdata | | | | | | | | not finished |
| tmc_sched_rq_pick | | | | | | | | not finished |
| tmc_timing_control | | | | | | | | not finished |
| tmc_regs | | | | | | | | not finished |
| tmc_prac | 27,385 | 39.7% | 0 | 0 | +4.6 / +74.9 ps | +65.3 / +2.4 ps | 86 min, 10.6 GB | pass |
| tmc_wbuf | | | | | | | | not finished |
| tmc_timing_bank_pre | | | | | | | | not finished |
| tmc_timing_bank_act | | | | | | | | not finished |
| tmc_rob_fetch | | | | | | | | not finished |
| tmc_timing_bank_column | 11,589 | 41.5% | 0 | 0 | +14.8 / +52.9 ps | +82.4 / +7.7 ps | 55.1 min, 5.3 GB | pass |
| tmc_ecc_dec | 12,203 | 43.3% | 0 | 0 | +4.2 / +77.5 ps | +73.2 / +11.0 ps | 54.2 min, 5.6 GB | pass |
| tmc_host_arb | | | | | | | | not finished |
| tmc_rob_bank | | | | | | | | not finished |
| tmc_phy_if glue | 8,140 | 40.7% | 0 | 0 | +1.1 / +31.6 ps | +31.6 / −19.2 ps | 72.9 min, 5.0 GB | fails hold BC |
| tmc_rob_beat | | | | | | | | not finished |
| tmc_ras | 11,241 | 24.8% | 0 | 0 | −75.3 / −37.7 ps | +70.3 / +4.5 ps | 79.0 min, 6.0 GB | fails setup WC, setup BC |
| tmc_init_seq | 11,249 | 18.0% | 0 | 0 | +5.8 / +76.3 ps | +71.2 / +3.0 ps | 61.9 min, 6.1 GB | pass |
| tmc_sched glue | 7,844 | 25.4% | 0 | 0 | −152.5 / −140.6 ps | −0.8 / −24.7 ps | 41.4 min, 5.2 GB | fails setup WC, setup BC, hold WC, hold BC |
| tmc_subch glue | | | | | | | | not finished |
| tmc_ecc_enc | 6,314 | 46.4% | 0 | 0 | +171.6 / +255.4 ps | +77.4 / +12.9 ps | 12.2 min, 4.2 GB | pass |
| tmc_refresh | 2,137 | 43.9% | 0 | 0 | +1.1 / +73.2 ps | +64.4 / +0.3 ps | 7.9 min, 3.5 GB | pass |
| tmc_rob glue | 859 | 26.7% | 0 | 0 | +4.3 / +31.1 ps | −3.9 / −32.5 ps | 6.7 min, 1.9 GB | fails hold WC, hold BC |
| tmc_top glue | 151 | 3.8% | 0 | 0 | −49.5 / −48.5 ps | −6.5 / −6.9 ps | 3.9 min, 1.8 GB | fails setup WC, setup BC, hold WC, hold BC |

Seven of the 28 targets signed off: tmc_prac, tmc_init_seq, tmc_refresh, tmc_ecc_enc,
tmc_ecc_dec, tmc_timing_bank_column and tmc_phy_if_wdata. Five missed at sign-off. Of the
targets without a sign-off figure, these were stopped before landing or ended by the kernel for
memory, with their last timing figure:

| target | stopped in | worst setup slack at WC so far |
|---|---|---|
| tmc_sched_rq | detailed routing, 26,633 violations after the first pass at 21 GB | −720.5 ps after global routing |
| tmc_sched_wq | detailed routing, ended for memory beside tmc_sched_rq | −96.7 ps after global routing |
| tmc_sched_issue | repair after clock-tree synthesis, still running after about three hours | −178.7 ps after detailed placement |
| tmc_phy_if_rdata | repair after clock-tree synthesis | −141.9 ps after detailed placement |
| tmc_rob_beat | detailed routing | −109.3 ps after global routing |
| tmc_timing_bank_pre | detailed routing, ended for memory at 694 violations | +0.3 ps after global routing |
| glue of tmc_subch | detailed routing | −156.7 ps after global routing |

tmc_axi_port, tmc_regs, tmc_wbuf, tmc_sched_rq_pick, tmc_timing_control, tmc_timing_bank_act,
tmc_rob_fetch, tmc_rob_bank and tmc_host_arb were not laid out on this version.

Where the time goes in the targets that miss, from their timing reports after global routing or
sign-off:

| target | worst path | cause |
|---|---|---|
| tmc_sched_rq | −720.5 ps after global routing, an entry's address register (`o_addr[614]`) to a row-ready register (`row_rdy_r[44]`) | the address bit crosses the die through six placement buffers (about 770 ps) before its compare, and detailed routing left 26,633 violations after its first pass at 21 GB and was stopped |
| tmc_sched_wq | −96.7 ps after global routing, `i_col_done` to the pending register; detailed routing was ended by the kernel for memory beside tmc_sched_rq | the issue stage's column-done input arrives at 1,811 ps and six gates follow it, which the unplaced netlist timed at about 200 ps |
| glue of tmc_subch | −156.7 ps after global routing (−205.1 ps at WC after sign-off on the sections before the glue share), `u_sched/o_wbuf_rd_idx` to `o_wr_event_line[1]` | the write-event line (`o_wr_event_line[1]`) is a 32-to-1 mux of the write queue's lines, whose 1,120 inputs come from pins on all four sides of a 78 µm die |
| glue of tmc_sched | −152.5 ps at WC, `u_wq/o_discard` to `o_wq_discard` | the write queue's output is raised to the launch floor, and the glue input moves with it, but the receiving target behind the glue does not, so the AND between them has a budget of −129 ps |
| glue of tmc_top | −49.5 ps at WC, `u_init_seq/o_dram_reset_n` to the subchannel's `i_dram_reset` | the same overlap: the init sequencer's registered output is raised by the floor, and the inverter between it and the subchannel is left a budget of −45.8 ps |
| glue of tmc_rob | −32.5 ps hold at BC | the minimum delays ask the glue to keep the earliest linked arrival at its outputs, which includes the delay of driving every load of the net in the bank unbuffered (up to 107 ps from `o_rd_req` to `i_rd_valid`), and hold repair stops at the flow's limit of 20% added area |
| tmc_ras | −75.3 ps at WC, `i_wr_event_line` to the scrubber's event register | the write-event line leaves the subchannel's glue mux at 2,052 ps, so the two gates before the register get 28 ps, less than the flow's input buffer (31 ps) |
| glue of tmc_phy_if | −19.2 ps hold at BC, the issue register to `o_phy_cmd` | the linked earliest arrival at the output includes the flop driving its whole unbuffered load, and hold repair did not add the difference |
| tmc_sched_issue | −178.7 ps after detailed placement, `i_rq_chk_hit[1]` to the auto-precharge due register (`ap_due_r`) | about 20 gates from the read queue's hit input through the column pick to the tRAS compare, which the linked netlist times with +17.7 ps of slack for the whole path; the flow's repair after clock-tree synthesis had not ended after two hours |
| tmc_rob_beat | −109.3 ps after global routing, `i_fetch[1]` to the in-flight free register | the input's maximum delay is 2,149 ps, longer than the period, after the launch floor of the fetch side moved it |
| tmc_phy_if_rdata | −141.9 ps after detailed placement, `i_rdata_valid[0]` to `o_burst[503]` | 17 gates and 7 placement buffers after the valid input, which reaches the unit at 990 ps; the buffers, about 370 ps, are absent from the unplaced netlist. Clock-tree synthesis and its repair had not ended |

### Verification

`make test` runs 564 tests and checks in 13 testbenches (the top level and the units with
benches of their own). `checker_selftest` breaks every rule of the device model and checker once, the ABO
window with its busy times and a `PRAC_CTRL` write inside it, the quiet rule, the init
program's command stream and each refresh rule at its boundary and one CK or one REF beyond it
among them, and requires each to fire. The refresh checks follow the tick and the debt of the
specification cycle by cycle. Expected ECC values come from vector files built with galois and
cross-checked with reedsolo, and the errors that the ECC and scrub tests inject are placed on a
clean encoding of the line, so their decode is known by construction.

The ABO checker keeps every Alert's own window, start, deadline, ACT limit, RFM count and ACT
count until the rank's first RFMab, and a hold on ACTs through every reload of a started
sequence. The cadence checker requires every timing-safe point's RFMab and REFab at their CK
unless an obligation moves them, and no ACT, RD, WR, power entry or program command inside a
window. Further rules cover the internal precharge of RDA and WRA against tRAS, the three-cycle
repeat of a maintenance command, power-down only at a debt at or below zero, the write batch's
`BATCH.max` and low watermark as far as the ports show them, and the scrubber's progress beside
throttled host traffic (scrub_throttle, scrub_throttle_writeback). The checker fails any command
to a subchannel while its DRAM reset pin is low. The scheduler's unit bench checks every command
against its own timing model, fails any cycle with a row and a column command to one bank, and
fails any cycle in which host requests hold more than 63 read or 31 write entries.

Mutants (`make mutants`, table `dv/mutants/mutants.tsv`): every row names the test that kills
it, and CI applies each row to a copy and runs that test alone, which must fail. M32, M35 and
M44 (and M86) are proved equivalent by the runner from `dv/mutants/equivalent.txt`, and M02
and M13 are waived with their reasons. M86 to M92 were drawn on the lines of the earlier
repairs (`draw_mutants.py --since`) and first ran against their whole benches. M89 is killed
by the timing bench's rand_7600_r2_b32, whose model checks the corrected soon bits, and M90
(the issue stage's AND of the engine's read-soon bits with the corrected ones made an OR) by
the scheduler bench's rd_soon_exact, which compares those bits with the bench model's. In the
CI run below 77 of the 79 rows were killed or proved equivalent, with M02 and M13 waived.

Netlist checks (`make gls UNIT=<unit>`) link a synthesized unit's netlists, run them from an
unknown state through reset in Icarus and one of the unit's tests on the netlist in Verilator.
They were not run on this version.

CI: `.ci/run` on a fresh clone of this version with an empty HOME and `JOBS=8` took 22 minutes
8 seconds, with three layouts running beside it: the tests 16 minutes 20 seconds (564 passed,
0 failed, perf_mix_7600 and perf_mix_3200 listed and passing), and lint, elab, the bounded
proofs, the coverage verdict and the mutants passed (569 passed, 0 failed in all). CI was not
timed with `JOBS=2` on two cores on this version.

Every bench is built by `dv/build_bench.sh` with one object file per generated file and ccache,
and the mutant benches reuse the test builds' cache. `dv/run_tests.sh` and the mutant runner
write the processor seconds of every build, test and proof to `times.txt` in their build
folders.

### Coverage

CI judges line and branch coverage and the covergroup bins on the data of its own `make test`
run (`make coverage-check COVERAGE_DATA=build/test COVERAGE_KINDS="line branch"`). In that CI run every unit met 90% line and branch coverage:

| unit | line | branch |
|---|---|---|
| frontend | 34/34 (100%) | 92/92 (100%) |
| sched | 272/274 (99.3%) | 406/408 (99.5%) |
| timing | 71/71 (100%) | 83/83 (100%) |
| phy_if | 58/58 (100%) | 41/41 (100%) |
| prac | 83/83 (100%) | 155/162 (95.7%) |
| refresh | 38/38 (100%) | 40/40 (100%) |
| ecc_ras | 57/59 (96.6%) | 84/84 (100%) |
| rob | 72/72 (100%) | 178/178 (100%) |
| init_seq | 100/107 (93.5%) | 94/94 (100%) |
| regs | 28/28 (100%) | 16/16 (100%) |
| top | 15/15 (100%) | 34/34 (100%) |

Expression and toggle figures come only from `make coverage`, which takes about 8 hours on the
shared machine and was not run on this version.

### Regression at drawn seeds

`make regress SEEDS=3` on this version's RTL before its last change (the aged close) ran the
163 random top-level tests at seeds 914141092, 627366376 and 209119915: 577 passed and 5 failed.
perf_mix_3200 at 209119915 missed its utilization target, and four runs broke a write-batch rule
(forward_batch at 627366376, ts_ctrl_rewrite_off at 627366376, ts_ref_after_obligation at
209119915 and 627366376). On the last RTL, `make regress` with `SEED_LIST` ran perf_mix,
forward_batch, ts_ctrl_rewrite_off and ts_ref_after_obligation at the 20 seeds named above and
at 627366376 and 209119915: 90 passed, 20 failed. Nine perf_mix_3200 runs missed their
utilization target, and forward_batch at 627366376 and the two timing-safe tests at 10 seeds
failed the write-batch check. Those failures were traced to the checker (see Known issues, weak
checks), and with its repair every listed test@seed, forward_batch at 397573017 and 20 further
drawn seeds of each of the three tests pass (plain build of the top-level bench, with every
top-level test at its CI seed). No run broke a timing, ABO window, RFM count, refresh limit,
data or ordering rule. The other random tests were not run at drawn seeds on the last RTL.

## Known issues

Failing tests, kept in the suite and listed in `dv/known_issues.txt`. Each line names the test
and the one failure message it is listed for, and `dv/run_tests.sh` counts a listed test as
known only when its log holds that message and no other error, assertion or crash, so any other
failure of a listed test fails CI:

- perf_mix_3200: the random 2:1 mix reaches 85.1% of the bound at its CI seed, and 8 of 20
  drawn seeds fall below 85% (see Performance). perf_mix_7600 meets the target at its CI seed
  and at the 20 drawn seeds, and stays listed with perf_mix_3200 until both hold at drawn seeds.

Missed targets and open weaknesses:

- Layouts: `make pnr` fails on this version. Seven of the 28 layout targets sign off (tmc_prac,
  tmc_init_seq, tmc_refresh, tmc_ecc_enc, tmc_ecc_dec, tmc_timing_bank_column and
  tmc_phy_if_wdata). Five miss at sign-off (tmc_ras and the glue of tmc_top, tmc_sched,
  tmc_phy_if and tmc_rob), seven were stopped or ended for memory before sign-off, six of them
  already negative, and nine were not laid out on this version (see Layout for each target's
  figures and the causes). The layouts ran as `make pnr UNIT=<target>` runs side by side, and
  plain `make pnr` (every target in turn) was not run end to end. tmc_sched_rq, tmc_sched_issue,
  tmc_sched_wq, tmc_phy_if_rdata and the glue of tmc_subch need RTL changes: their worst paths
  are 97 to 721 ps over after placement. tmc_sched_rq has 65,481 cells, over the design's budget
  of about 60,000 per layout target. tmc_ras misses on the write-event line, which leaves the
  subchannel's glue so late that the flow's input buffer takes more than the unit's share, and
  the sections give no allowance for that buffer. The port budgets behind the glue of a wiring
  level are not moved with a raised output, so an input of a target behind the glue keeps a
  budget that can overlap its driver's, and the glue layouts of tmc_top and tmc_sched show that
  overlap as a negative budget. The minimum delays ask the driving side to keep the earliest
  linked arrival, which includes the delay of driving the whole unbuffered load of the net, and
  the small glue of tmc_rob cannot add that much hold delay. The sign-off after layout uses the
  one typical RC extraction for both corners, and the fakeregfile liberty is one table for both
  corners.
- Netlist: `make gls` was not run on this version. The benches of tmc_sched and tmc_rob read
  registers inside their unit by hierarchical name (the issue stage's row and column slots, the
  banks' held bits), which a netlist does not keep, so they do not build on one. The reset check
  of tmc_sched_rq cannot pass, because its entry fields (`o_addr`, `o_port`, `o_slot`, `o_tie`)
  are unknown until written and the valid bits that qualify them are not ports. Which of the
  other benches build on this version's netlists is not known.
- `make coverage` (expression and toggle) was not run on this version, because the suite takes
  about 8 hours with coverage on the shared machine. CI's line and branch verdict covers the
  whole suite (see Coverage).
- The patrol scrubber: a host that inserts a read in every cycle keeps a scrub read waiting,
  since a scrub read goes in only in a cycle without a host insert, and a scrub write-back's
  turn holds a host write for one cycle. The scrub_throttle tests set the age cap to 65535,
  because the Scheduling rules bound no wait of a scrub read while every aged request is
  throttled (one run at the default cap also passed). With a fence, a host write waiting in a
  write-back's turn can set `IRQ_RAW.wq_discard` one cycle before the write is dropped.
- A count kept for several Alerts is held to the smallest of their ACT limits, so after a
  write that lowers `act_limit` a waiting window can take fewer ACTs than its own limit.
- The write buffer lets an issue or forward read of an entry go ahead while that entry's merge
  or fill is in flight, and has the read-modify-write retry (the read takes the merged bytes
  through the bypass). The plan has the read wait instead. Any busy read-modify-write slot holds
  every insert, so merge-heavy traffic is slower.
- A cold restart waits for every timer to run out before its program, which delays its start
  by up to one tRFC.
- The reorder buffer picks a port's oldest burst first and otherwise the first eligible burst
  from the oldest one's table entry on, which is no longer strict age order among bursts of
  different IDs since entries are freed out of order. Every burst still starts once it is the
  oldest of its port.
- Host requests to a rank in software self-refresh wait until `sr_req` is cleared. A command
  instruction of a program waits until its subchannels' timers have all run out, also the
  short ones such as tMRD, so programs run a little slower.
- Timing-safe mode: cadence commands restart a quiet wait, so a quiet wait longer than the gap
  between two windows never ends, and cadence commands to a subchannel held by a RESET
  instruction are not issued, so software enables the mode after the cold-start program (the
  register description says so). An SRX is issued only in cycles P_k - 3 and P_k - 2 of a point, so a
  subchannel leaves self-refresh one rank per point. A point's owed commands that cannot issue
  for `2N + 2` slots with no obligation open (a DRAM reset, for example) are dropped.
- Under the closed and adaptive page policies a row that could not take auto-precharge (tRAS or
  write recovery) is closed by the idle precharge, which has the lowest priority on the row
  slot, so under heavy ACT traffic the close can wait up to two cycles per other row command.
  The write-batch limits are waived while a write is past the age cap, and reads already in the
  pick pipeline still issue after a read phase has ended.
- After a DRAM reset through the register, the sequencer parks until the next `cold_start`.
  An Alert between the release and the end of the program opens an obligation whose RFMab
  waits for the program's first boundary, so with PRAC on the specification asks software to
  pulse `cold_start` soon after the release. The top-level checker cannot place a park that
  begins with no pin falling (both bits set again during the quiesce), and fails such a
  `cold_start` rather than guess. Clearing one bit of `DRAM_RESET`
  quiesces and parks both subchannels. A burst that a port accepted before the write but had
  not yet queued is served after the next cold start, from the re-initialized devices.
- The precharge gate of a drain also holds PREpb under refresh, RAA and sequencer drains, and
  the idle-close pick takes the lowest expired bank, so a bank of a drained rank can hold back
  the idle precharge of the other rank until its PREab goes.
- Weak checks: the checker finds the copy cycle of a shadow apply by trying every six-cycle
  gap without commands after the pulse, applies the new tREFI from the fourth cycle after a
  candidate copy rather than the first, and keeps the bus rules and ABO windows on the old set
  until done. No top-level test has an Alert obligation open in the cycle in which a DRAM
  reset pin falls (the checker self-test has it). The `aged_close` scheduler test, which kills M72, allows the aged
  close four cycles and its PRE two cycles beyond the bench model's first legal cycle, from the
  depth of the pick pipeline. The ABO proof covers awake ranks only (no power-down or
  self-refresh), no REFsb and no SRX, and ignores the precharge gate (which only widens its
  environment). The refresh proof assumes the environment bounds listed in the Verification
  document (Formal), holds its settings from reset, runs with timing-safe mode off, and shows
  no lost tick only at the harness's scaled waits (its issue bound leaves out drain, tRP and
  tRFC waits). The timing engine's registered timer reloads were proved equivalent to the
  previous timers at four timers per row (`dv/unit/timing/equiv_timer.sh`), not at the full 64.
  The row-cap count of the scheduler is four cycles old, so up to the cap plus three rows can
  be open ahead, which the specification states. The ABO proof cannot reach a third Alert that
  drops the hold of a reload (unit and top-level tests cover it), and in a probe that let the
  harness take the RFMab request one cycle late, the repaired manager missed the first-RFMab
  deadline of the harness's 100 CK window at step 15. The 48 CK margin is sized for the issue
  stage as it is, whose grant is not delayed that way, but the probe shows the margin has no
  cycle to spare at that window. The refresh harness ties off obligations, `sr_req` and the
  timing-safe window, and does not model the sequencer's priority over refresh. The write-batch
  checker assumes a read is in its queue 32 cycles after AR while its port holds fewer than 32
  read lines (the specification gives no such bound) and counts a port's reads over both
  subchannels against that quota. It splits a run wherever a batch may start (an RD that may
  serve a host read, the ACT of a waiting read, 16 cycles without a WR) and restarts the
  `BATCH.max` count there, so a batch that runs too long across such a point is not flagged.
  It checks the low watermark only while every start in the run was by watermark, judged with
  a margin of four cycles of its own. In the drawn runs of forward_batch,
  ts_ctrl_rewrite_off and ts_ref_after_obligation (20 seeds each) it checked 84, 0 and 0 WR
  against the low watermark, so in the timing-safe tests that rule is left to the directed
  batch_low_watermark. Earlier failures of these tests at drawn seeds were traced to the
  checker, which took two batches for one run or a batch started by a give-way for one started
  by watermark, with the design following the Scheduling rules. The specification does not say
  which rule started a batch when the high watermark and a give-way hold at once, whether a
  batch that gave way keeps its `BATCH.max` count, or whether a fill read counts as a batch's
  column command. Outside the timing-safe windows the cadence checker accepts a REFab
  off the cadence. No top-level test runs the closed-page close of a row kept open for tRAS,
  because the timing sets' PRAC tRAS is shorter than tRCD + tRTP (the scheduler unit bench
  covers it).
- The Murphi models leave out exact timer failures at the issue stage and bound the number of
  writes per line (dv/model/README.rst).
