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
| `syn/` | flow config and SDC for the OpenROAD flow scripts on ASAP7, the unit-by-unit synthesis make file, timing, sign-off and report scripts |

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
| `make synth` | synthesizes the design unit by unit with the flow, times the linked netlists and writes the port budgets of every layout target; fails on a negative endpoint, an overfull boundary or a stale section in `syn/ports`; `TOP=<unit>` times one unit alone (outside CI) |
| `make pnr UNIT=<module>` | lays out one unit from `syn/config.mk` and `syn/constraint.sdc`, then checks setup and hold at the slow and at the fast corner (outside CI) |
| `make coverage` | builds every bench with coverage in `BUILD/coverage`, runs the suite, merges the data and reports line, branch, expression and toggle figures per unit and file, the toggles of the `tmc_top` ports and the covergroup bins (outside CI) |
| `make regress SEEDS=N` | runs every random top-level test at N drawn seeds (`SEED_LIST="..."` for given ones, `FILTER=<regex>` for the tests whose names match), prints each failure with the command that reruns it and the spread of every `METRIC` figure over the passed runs, with the figures of failed runs apart (outside CI) |
| `make gls UNIT=<module>` | links the netlists of a synthesized unit and every run below it, runs them from an unknown state through reset in Icarus and one of the unit's tests on the netlist in Verilator; `UNIT=all` checks every unit and part below tmc_top, `UNIT=tmc_top` the whole design, `GLS_STEPS=reset` the reset check alone (outside CI) |

CI runs `.ci/run`, which calls `make test` with `make lint`, `make elab` and `make formal-bmc`
beside it, then `make mutants` with the coverage verdict on the test run's data beside it
(`make coverage-check COVERAGE_DATA=build/test COVERAGE_KINDS="line branch"`). The `make test`
benches carry line, branch and covergroup points of the RTL, so the suite runs once.

## Results

### Performance

Measured by the top-level tests of `make test` (`dv/tests/tests.txt`), each of which prints
`METRIC` lines. Timing sets are in `dv/tests/cases/timing/` (x4, one rank, 32 banks). The bound
is the reference model's, from the programmed timings, with refresh on.

| figure | test | measured | target | result |
|---|---|---|---|---|
| sequential 64-byte reads, DDR5-7600 | perf_seq_read_7600 | 0.920 of the data bus, bound 0.924 (99.6%) | at least 90% of the bound | met |
| sequential 64-byte reads, DDR5-3200 | perf_seq_read_3200 | 0.903, bound 0.924 (97.7%) | at least 90% of the bound | met |
| random 2:1 read/write mix, DDR5-7600 | perf_mix_7600 | 0.434, bound 0.513 (84.6% of the bound) | at least 85% of the bound | missed at the CI seed and at 5 of 20 drawn seeds |
| random 2:1 read/write mix, DDR5-3200 | perf_mix_3200 | 0.724, bound 0.851 (85.1% of the bound) | at least 85% of the bound | met at the CI seed, missed at 8 of 20 drawn seeds |
| idle page-hit latency, DDR5-7600 | latency_7600 | 19 cycles, 8 beyond the programmed 11 | at most 10 beyond | met |
| idle page-hit latency, DDR5-3200 | latency_3200 | 14 cycles, 8 beyond the programmed 6 | at most 10 beyond | met |

In this version a batch gives way only to a request that can be on the slots within two
cycles. The ready-soon bits now include the previous cycle's commands, a batch does not give
way in the cycle after a column command of its own, and a read that will be forwarded is not
ready soon. The version before gave way to reads that its own last WR or PREpb had just put out
of reach, and to forwards, and then started a new batch, so its runs of WR broke `BATCH.max` and
perf_mix_7600 failed the write-batch check at 6 of the 20 drawn seeds below. At the CI seeds
the random mix went from 91.6% to 84.6% of the bound at DDR5-7600 and from 87.5% to 85.1% at
DDR5-3200. Over the drawn seeds the mean went from 88.4% (the 14 seeds that passed) to 87.1% at
DDR5-7600 and from 85.9% to 85.1% at DDR5-3200. The probe puts the loss on cycles without a
column candidate, where a write batch now waits for its own writes rather than give way to
reads that tWTR still holds.

Since an earlier version the write batches end exactly at `BATCH.max` and at the low
watermark, where WR already in the pick pipeline used to issue after the end.

At the 20 seeds that `make regress SEEDS=20 FILTER='^perf_mix'` drew (2173616, 612913784,
574037115, 865310603, 491898002, 842823736, 228089742, 837873773, 786279789, 781740109,
378189511, 1015887527, 161872520, 445868965, 606399539, 1037051478, 105618024, 3435942,
1005812651 and 484676934) the random mix reached, as a share of the bound:

| test | minimum | median | maximum | seeds below 85% |
|---|---|---|---|---|
| perf_mix_7600 | 73.1% | 88.6% | 91.8% | 5 of 20 |
| perf_mix_3200 | 78.7% | 85.4% | 88.2% | 8 of 20 |

The random-mix tests program the closed page policy (`PAGE`), `WQ_WM` high 24 and low 8,
`BATCH.max` 32 and `AHEAD` at its reset values (10 rows opened ahead for the running batch and 4
for the next), the settings we recommend for production.

Each perf test gives every idle CK of the data bus one cause, over the middle 80% of its
bursts, and every cycle in which tFAW and tRRD_S would have allowed an ACT but none issued one
cause as well (Verification document, Performance). The causes come from the PHY command
stream and from a diagnostic probe of the scheduler's stage signals, and the test fails if
they do not add up to the totals counted from the bursts and the ACTs alone. Before is the
previous version (32 bursts per port, one candidate per slot, `AHEAD` 32 and 24), after is
this one, both at the CI seeds.

| cause of idle CK | 7600 before | 7600 after | 3200 before | 3200 after |
|---|---|---|---|---|
| no column candidate | 38,009 | 20,149 | 7,724 | 5,584 |
| turnaround | 6,852 | 8,964 | 1,950 | 1,948 |
| issue phase (the burst started later in its cycle) | 9,389 | 8,256 | 20 | 52 |
| refresh | 7,602 | 5,708 | 3,740 | 3,732 |
| insert limit (a port's next line waits for a full read queue) | 0 | 5,319 | 0 | 24 |
| candidate failed at stage 3 | 1,440 | 2,120 | 2,700 | 1,912 |
| queue empty | 1,398 | 0 | 0 | 0 |
| idle CK of the window's CK | 64,690 of 103,086 | 50,516 of 88,912 | 16,134 of 54,536 | 13,252 of 51,644 |

| cycle allowing an ACT with none issued | 7600 before | 7600 after | 3200 before | 3200 after |
|---|---|---|---|---|
| refresh or maintenance | 959 | 717 | 467 | 465 |
| no queued miss | 240 | 0 | 12 | 0 |
| every queued miss to an open bank | 799 | 23 | 151 | 13 |
| every closed-bank miss inside tRP (or tRRD_L) | 3,537 | 869 | 694 | 76 |
| held by the cap of the next batch | 0 | 2,177 | 0 | 906 |
| held by the cap of the running batch | 0 | 72 | 0 | 21 |
| held by the stage 3 re-check of the gates | 76 | 66 | 0 | 2 |
| row-ready entry with no stage 2 candidate | 0 | 0 | 0 | 0 |
| candidate failed at stage 3 on tRP | 353 | 241 | 665 | 134 |
| candidate failed at stage 3 on tRRD_L | 209 | 142 | 0 | 0 |
| candidate failed at stage 3 on the CA bus | 165 | 163 | 0 | 0 |
| cycles without an ACT of the cycles allowing one | 6,338 of 11,162 | 4,470 of 9,298 | 1,989 of 6,818 | 1,617 of 6,454 |
| ACTs issued by the second candidate | - | 183 | - | 165 |

Three changes moved these figures. Each port now keeps 64 outstanding read bursts, and a
burst's entry is freed when its last R beat leaves, so the read queues went from a median of
15 to 19 entries to 31 to 62, and AR ready was low on all four ports in 46% of the cycles at
DDR5-7600 instead of 59%. The scheduler offers a second candidate per slot, which issued 3%
to 4% of the ACTs, and the rows opened ahead are capped lower (`AHEAD` 10 and 4 instead of 32
and 24), because with fuller read queues rows opened for the next batch took the banks of the
running one. Measured one change at a time at the CI seeds, the larger burst table took
DDR5-7600 from 72.7% to 84.8% of the bound and left DDR5-3200 at 82.1%. The second candidate
then gave 81.1% and 85.0%, and the lower caps 78.4% and 87.0% before the burst table freed its
entries early, which gave the previous version's 84.2% and 87.3%. The caps were chosen on the version
before that last change, at 12 drawn seeds per bin: 10 and 4 gave a mean of 83.5% (DDR5-7600)
and 84.7% (DDR5-3200) against 76.7% and 83.7% for 32 and 24, and at 6 of those seeds 8 and 2
had a median of 81.4% and 85.0%, and 16 and 8 of 80.0% and 84.9%.

What is left, and what would remove it:

| cause | cycles at DDR5-7600 (3200) | what would remove it |
|---|---|---|
| the cap of the next batch | 2,177 (906) | intended: the cap keeps rows for the running batch, and lifting it cost more than it gained at the drawn seeds |
| a full read queue on one subchannel holds the port's lines for the other (insert limit) | 5,319 idle CK (24) | the lines of one burst are inserted in order, so a port waits for the fuller subchannel; a per-subchannel split of a port's reads would let the other run |
| every closed-bank miss inside tRP | 869 (76) | more distinct banks among the queued reads |
| stage 3 failed on tRP, tRRD_L or the CA bus | 546 (134) | a stage 1 ready bit that sees the banks closed in the last two cycles, a stage 2 pick that avoids the bank group of the previous cycle's ACT, and a column phase that leaves the ACT two CK |
| refresh | 717 (465) | nothing (tRFC) |

### PRAC and refresh

Measured by the `prac_random_*` tests of `make test`: full random traffic, PRAC-4, Alerts from
the device models' row counters and at random from the PHY models, refresh on.

| test | ACT limit | worst ACTs before first RFMab | worst CK from window start to first RFMab (window) | worst refresh debt (limit) |
|---|---|---|---|---|
| prac_random_7600_l0 | 0 | 0 | 569 (684) | 2 (4) |
| prac_random_7600_l1 | 1 | 1 | 623 (684) | 2 (4) |
| prac_random_7600_l2 | 2 | 2 | 640 (684) | 2 (4) |
| prac_random_7600_l3 | 3 | 3 | 603 (684) | 1 (4) |
| prac_random_3200_l0 | 0 | 0 | 218 (288) | 1 (4) |
| prac_random_3200_l1 | 1 | 1 | 248 (288) | 1 (4) |
| prac_random_3200_l2 | 2 | 2 | 226 (288) | 1 (4) |
| prac_random_3200_l3 | 3 | 3 | 226 (288) | 1 (4) |

No run exceeded its ACT limit, its window or its postponement limit (target met at both bins
and every limit). The window starts at the reference cycle unless a REFab, RFMab or the tXS of
an SRX was in progress there, as the specification states. Counted from the reference cycle
itself, the first RFMab came at most 1,576 CK (DDR5-7600, a window postponed by a tRFC of
1,121 CK) and 442 CK (DDR5-3200) later. Each run saw 15 to 84 Alerts, and the checker holds
every Alert to its own window, also when a later Alert reloads the count. The `alert_sweep_*` tests place an Alert at every instruction of the
speed-change and cold-restart programs, around the drain, the SRE, the clock change, each SRX,
the hand-back and a shadow apply under traffic, at ACT limits 0 and 3: all 83 pass.

`make formal` proves, for every reachable state and not only to a depth, that the ABO window
and the ACT limit hold at two ranks of two banks with a 100 CK window, ACT limits 0 to 3 and
PRAC-1, -2 and -4, and that the refresh debt stays within its limits and loses no tick at every
`postpone_max` and `pullin_max` of the register fields and every tREFI from 320 CK up
(Verification document, Formal). The ABO reference is written from the per-Alert rule of the
specification: until the first RFMab the earliest waiting Alert's ACT count and deadline bind,
and a reload inside a sequence keeps ACTs off until the reloaded count is served. The refresh
environment takes power-down entry from the sequencer's power unit (`tmc_init_seq_power`) with
the subchannel's debt flag, rather than assuming it. The ABO proof uses property-directed
reachability (PDR), and the refresh proof uses k-induction with Yices at depth 48. The
harnesses model the issue stage as it is now: the units see the slots a cycle late, the ACT
gate uses the manager's gate after one more ACT, a maintenance grant is held for two cycles,
and other units' REFab is gated at the pull-in limit.

One run of `make formal` (JOBS=2, shared machine) on this version's PRAC manager and refresh
engine as of the merge that brought in the proof changes passed all four tasks in 43 minutes 8
seconds of wall time: the ABO proof in 43 minutes 7 seconds and the refresh proof in 1 minute
24 seconds. After that run the cadence gained its SRX window flag and the power unit its SRX
gate, both of which the harnesses tie off (timing-safe mode off, no self-refresh request), and
the proofs were not run again. `make formal-bmc` (ABO to depth 32, refresh to depth 80) passes
on the final RTL.

The ABO proof cannot reach a third Alert that drops the hold of a reload, because its issue
stage sends the RFMab before a third Alert can come, so that case is covered by the PRAC unit
tests `third_alert_*` and the top-level `third_alert_hold` only. The six ABO rows of
`dv/formal/broken.sh` (two of them second-Alert faults) fail the bounded run on this version,
and failed the unbounded run on the proof's own branch. The three refresh rows fail the bounded
run.

### Synthesis

`make synth` synthesizes the design bottom-up with the flow on ASAP7. Every unit is synthesized
on its own from `syn/config.mk` and `syn/constraint.sdc`, the two levels that only wire units
together (tmc_subch and tmc_top) are synthesized with those units as black boxes, and the four
host ports are synthesized inside the tmc_top run because each has its own `PORT` parameter.
OpenSTA then links every netlist and times the whole design at the slow corner with the 480 MHz
clock (2,080 ps), so paths between units are timed as they will be in the chip. Before
placement the reset net is one unbuffered net, so data pins only are timed. `make synth
TOP=<unit>` times one unit alone, with the SDC's I/O budgets of 40% of the period on its ports.

The reorder buffer, the PHY interface, the scheduler and the timing engine are synthesized by
their parts, which are their layout targets, and their own runs keep only the glue between the
parts. The linked timing also writes an SDC section per part with the port delays that its
instances see in the linked netlist. The sections in `syn/ports/` are those of `make synth`
(TOP=tmc_top), which fails when one of them differs from what the run wrote.

The linked `make synth` of this version, at the slow corner and 2,080 ps, has no negative
endpoint: the worst slack is +18.7 ps, from the read queue's address fields into the issue
stage's column bank select, over 1,232,036 cells. The issue stage grew from 38,271 to 46,859
cells with the per-bank tRAS points of auto-precharge and the idle close of the closed and
adaptive policies, which took its worst linked slack from +104.2 ps. Its synthesis runs flat
and without Yosys's SAT-based resource sharing, which did not finish in 50 minutes on the new
logic. The linked timing with the section writer took 22 minutes 44 seconds of wall time and
about 6.4 GB on the shared machine, with the unit netlists already built. The per-unit table
below is of the previous version, except for the issue stage (46,859 cells, +18.7 ps), the
PRAC manager (27,606 cells, +825.1 ps, +41.8 ps entering) and the refresh engine (1,868 cells,
+1,050.8 ps). Per unit,
linked (worst slack of any path ending in the unit, and of the paths that enter it through its
inputs):

| unit | instances | cells each | worst slack | worst entering |
|---|---|---|---|---|
| tmc_sched | 2 | 185,470 in five parts | +132.1 ps (issue stage) | +132.0 ps (from the read queue) |
| tmc_timing | 2 | 79,398 in four parts | +361.6 ps (control) | +361.6 ps (from the bank PRE row) |
| tmc_phy_if_rdata | 2 | 38,290 | +227.6 ps | +227.6 ps (from `i_phy_rdata_valid`) |
| tmc_phy_if_wdata | 2 | 43,931 | +1,142.2 ps | +1,191.0 ps |
| tmc_axi_port | 4 | 42,460 to 42,719 | +387.8 ps | +387.8 ps |
| tmc_regs | 1 | 30,495 | +824.4 ps | +274.1 ps (from the APB inputs) |
| tmc_prac | 2 | 26,882 | +796.9 ps | +146.2 ps (a path through it into the PHY interface) |
| tmc_wbuf | 2 | 25,386 and 12 register-file macros | +373.9 ps | +373.9 ps |
| tmc_rob_fetch | 4 | 18,329 and 3 register-file macros | +338.7 ps | +338.7 ps |
| tmc_ecc_dec | 2 | 10,599 | +1,100.2 ps | +1,329.7 ps |
| tmc_host_arb | 1 | 10,500 | +1,132.0 ps | +373.9 ps |
| tmc_rob_bank | 2 | 10,288 and 21 register-file macros | +652.5 ps | +652.5 ps |
| tmc_rob_beat | 4 | 8,369 | +718.8 ps | +652.5 ps |
| tmc_ras | 1 | 8,104 | +153.5 ps | +153.5 ps |
| tmc_init_seq | 1 | 7,919 | +810.0 ps | +255.3 ps |
| tmc_ecc_enc | 2 | 4,724 | +1,101.0 ps | +1,100.9 ps |
| tmc_refresh | 2 | 1,622 | +1,025.4 ps | +354.0 ps |

The scheduler's parts are the read queue (58,089 cells), the write queue (46,569), the issue
stage (38,271), the read queue's pick (35,217) and the glue (7,324). The second candidate grew
the pick from 16,713 cells and the issue stage from 33,565, and took the issue stage's worst
linked slack from +329.8 ps to +132.0 ps. Timed alone against the budgets of 40% of the period
on its ports (`make synth TOP=tmc_sched_issue`), the issue stage's worst register-to-register
path has +754.4 ps against +896.6 ps before, and the pick's age matrix +1,862 ps. The first row
candidate's class comes from the overall class select rather than after the age matrix, which
took the pick from −37.5 ps to +120.9 ps on its path from input to output when timed alone.
The reorder buffer's fetch side grew from 7,495 to 18,329 cells with the 64-entry table, its
age list and the 128-line ring, and its worst linked slack is +338.7 ps, from one port's ring
RAM through the bank-read arbitration to another port's ring read enable.

### Layout

`make pnr UNIT=<unit>` lays out one unit with the stock flow from the same config and SDC, then
times the routed design with its extracted parasitics, setup and hold at the slow corner (WC)
and at the fast corner (BC), counts nets without wires and reads the router's DRC count. It fails when
a figure is missing, a net is unrouted, a DRC violation is left or a slack is negative. Units
with many pins get a lower utilization in `syn/config.mk`, so that the pin placer has room.

Layouts of this version, on the port sections of this version's linked `make synth`, judged
at both corners (setup and hold at WC and BC):

| unit | cells | utilization | unrouted nets | DRC | setup WNS WC / BC | hold WNS WC / BC | run time, peak memory | result |
|---|---|---|---|---|---|---|---|---|
| tmc_refresh | 2,182 | 44.6% | 0 | 0 | −120.8 / −79.1 ps | +46.3 / +9.6 ps | 8 min, 2.3 GB | fails setup on `i_prac_req[29]` to `o_maint[26]`, a path through the unit |
| tmc_init_seq | 11,198 | - | - | - | −71.0 ps at WC after global routing | +3.2 ps after global routing | stopped in detailed routing after 20 min | setup misses on `state_r` to `o_host_hold`, a registered output under its new output budget |
| tmc_prac | 27,236 | - | - | - | −77.3 ps at WC after global routing | +1.3 ps after global routing | stopped in detailed routing after 20 min | setup misses on `o_rd_block` of the ABO window to `o_gate[75]`, a registered output under its new output budget |

The rows below are of earlier versions, on the previous budgets (whole units at 40% and 5% on
every port), with setup judged at WC and hold at BC only.

| unit | cells | area | utilization | unrouted nets | DRC | setup WNS (WC) | hold WNS (BC) | run time, peak memory | result |
|---|---|---|---|---|---|---|---|---|---|
| tmc_ecc_enc | 6,156 | 858 µm² | 45.8% | 0 | 0 | +666.4 ps | +48.6 ps | 50 min, 2.4 GB | pass (previous SDC) |
| tmc_ecc_dec | 12,656 | 1,747 µm² | 44.1% | 0 | 0 | +523.8 ps | +48.3 ps | 153 min, 4.2 GB | pass (previous SDC) |
| tmc_ras | 11,955 | 1,304 µm² | 25.6% | 0 | 0 | +171.2 ps | +44.3 ps | 35 min, 4.4 GB | pass (previous SDC) |
| tmc_host_arb | 15,134 | 1,239 µm² | 18.5% | 0 | 0 | +77.3 ps | +53.2 ps | 195 min, 5.6 GB | pass |
| tmc_refresh | 2,018 | 236 µm² | 44.4% | 0 | 0 | +43.1 ps | +44.4 ps | 23 min, 1.1 GB | pass |
| tmc_init_seq | 11,117 | 957 µm² | 18.0% | 0 | 0 | +57.3 ps | +49.5 ps | 129 min, 4.2 GB | pass |
| tmc_rob_fetch | 8,617 | 1,601 µm² | 42.1% | 0 | 0 | +24.2 ps | +0.3 ps | 155 min, 3.3 GB | pass (previous port section) |
| tmc_rob_beat | 11,150 | 1,480 µm² | 34.6% | 0 | 0 | +359.1 ps | +51.5 ps | 72 min, 3.8 GB | pass |
| tmc_timing_bank_column | 11,287 | 1,357 µm² | 40.8% | 0 | 0 | +303.8 ps | +59.8 ps | 42 min, 3.6 GB | pass |
| tmc_timing_bank_act | 19,510 | 2,324 µm² | 40.9% | 0 | 0 | +58.2 ps | +70.1 ps | 139 min, 6.4 GB | pass (previous port section) |
| tmc_refresh (previous version) | 1,920 | 227 µm² | 44.7% | 0 | 0 | +56.0 ps | +49.4 ps | 6 min, 1.4 GB | pass |
| tmc_init_seq (previous version) | 11,138 | - | 18.1% | 0 | 0 | +62.8 ps | +46.3 ps | 26 min, 4.2 GB | pass |
| tmc_rob_beat (previous version) | 11,008 | 1,480 µm² | 34.0% | 0 | 0 | +392.0 ps | +50.0 ps | 48 min, 4.7 GB | pass |
| tmc_wbuf (previous version) | 27,819 | 5,490 µm² | 42.1% | 0 | 0 | +41.1 ps | +49.9 ps | 80 min, 11.1 GB | pass |
| tmc_timing_bank_pre | 19,633 | 2,331 µm² | 41.0% | 0 | 0 | +24.6 ps | +69.6 ps | 86 min, 6.4 GB | pass (previous port section) |
| tmc_prac (previous version) | 26,670 | 3,186 µm² | 40.1% | 0 | 0 | −23.4 ps | +49.3 ps | 92 min, 8.8 GB | fails setup |
| tmc_prac (earlier run) | 26,670 | 3,186 µm² | 40.1% | - | 1,486 (second pass) | +5.3 ps (global routing) | +50.8 ps (global routing) | 60 min, 8.8 GB | stopped in detailed routing |
| tmc_timing_bank_pre | 19,633 | 2,331 µm² | 41.0% | - | 455 (half of fourth pass) | +5.2 ps (global routing) | +72.1 ps (global routing) | 55 min, 6.4 GB | stopped in detailed routing (previous port section) |
| tmc_wbuf | 27,819 | 5,490 µm² | 42.1% | - | 10,670 (second pass) | +25.5 ps (global routing) | +51.3 ps (global routing) | over 200 min, 9.6 GB | stopped in detailed routing |
| tmc_regs | 31,683 | 4,343 µm² | 31.3% | - | 9,230 (second pass) | +2.2 ps (global routing) | +54.7 ps (global routing) | over 200 min, 11.0 GB | stopped in detailed routing |
| tmc_axi_port | 48,793 | 5,608 µm² | 39.0% | - | - | −0.7 ps (global routing) | +43.2 ps (global routing) | 68 min to global routing | stopped in detailed routing |
| tmc_phy_if_wdata | 44,471 | 5,747 µm² | 41.2% | - | - | +514.9 ps (global routing) | +49.3 ps (global routing) | 89 min, 10.1 GB | stopped in detailed routing |
| tmc_sched_rq_pick | 21,195 | 2,683 µm² | 46.8% | - | 12,401 (first pass) | +2.4 ps (global routing) | +55.3 ps (global routing) | 98 min, 6.1 GB | stopped in detailed routing |
| tmc_timing_control | 38,678 | 5,007 µm² | 27.1% | - | 1,877 (40% of first pass) | +80.5 ps (global routing) | +21.6 ps (global routing) | 136 min, 11.6 GB | stopped in detailed routing (previous port section) |
| tmc_sched_issue | 35,156 | 4,744 µm² | 35.3% | - | - | −9.2 ps (global routing) | +49.6 ps (CTS) | 70 min | stopped in global routing |

The rows marked previous version ran on the RTL and port sections of the previous version. In the latest
round, tmc_axi_port, tmc_phy_if_rdata and tmc_phy_if_wdata were stopped by the machine running
out of memory in detailed routing (13.5, 11.9 and 12.3 GB), and a tmc_rob_bank run collided
with a second run in the same folder, so its figures are not counted. tmc_prac's third layout
routed cleanly but missed setup by 23.4 ps.

The figures come from `make pnr UNIT=<unit>` and `syn/report.py layout`, or for a run that did
not finish, from the flow's metrics of its last finished step (named in brackets). The runs
shared an 8-core machine with up to seven other layouts and ran out of memory more than once,
so their run times are long, and several were stopped in detailed routing to let others finish.
 The timing rows ran on the
port sections of the previous version, which later linked timings changed.
tmc_phy_if_rdata, tmc_rob_bank, tmc_sched_wq and tmc_sched_rq have no layout. The ECC and RAS
rows are from the previous SDC,
whose port delays were given against the ideal clock edge, and tmc_rob_fetch's from the port
section that the reorder buffer's own linked timing wrote, before the sections came from the
whole design (its `o_desc_ready` now gets 353.6 ps of output delay instead of 832 ps).

tmc_prac missed setup by 130 ps in the previous version, from `i_issue` into the RAA counters'
need and ACT-block flags, because the command decode, the selected decrement, the 11-bit
subtract, the threshold compare and the OR over the banks did not fit behind the whole unit's
input budget of 40%. The counters now compare every bank's count against both thresholds
ahead, for each command the bank can see, and the command only selects among those flags. That
grew the unit from 21,496 to 26,882 cells, and its layout reached +18.7 ps after clock-tree
synthesis and +5.3 ps after global routing, where the worst path now starts at a configuration
input through the threshold-plus-decrement adder into `o_need`. It was stopped in detailed
routing with 1,486 violations after the second pass. The per-command flags were proved equal to
the previous compare for every 11-bit count with a Yosys SAT check, and the unit's 62 tests
pass. An equivalence check of the whole unit with the registers cut did not decide in 25
minutes.

tmc_regs had 11,810 routing violations after the first pass with pins on M4 to M7, against
12,279 with pins on M4 and M5, nearly all of them on M2 and M3 and none from global routing
overflow, so the cause lies in the placed cells and not at the pins. `syn/config.mk` now runs it
at 25% with a placement density of 0.45 and cell padding, which has not been laid out yet.
tmc_wbuf, which stopped in clock-tree synthesis on the
previous SDC with 4,828 hold failures from its input ports, held +47.0 ps after CTS on this
one with no hold buffer. tmc_sched_issue's repair left −9.2 ps on 23 paths from
`i_maint` into `idle_due_r`, which run from the pin edge of its pin-sized die.

Every layout target, whole unit or part, takes its port delays from its section in
`syn/ports/`. `make synth` (TOP=tmc_top) writes the sections from the linked timing of the
target's instances in the whole design, and fails while one of them differs from what the run
wrote. The sections split every boundary between two targets so that both layouts, a wire
allowance of 104 ps (5% of the period) at each boundary and the glue of the wiring levels
between them fit in one period. At each port the linked delays of the worst path through it
are stretched until they fill the period, so each piece of the path (the two targets, the glue
such as the maintenance pick of tmc_subch, and a target that the path only passes through)
gets its own delay and a share of the slack in proportion to it. Each side of the port then
gives up half of the allowance, except a side on a path that only passes through its target,
which gives up none, so that a short path through a target keeps at least its own delay. Where
an output drives several loads, or a target has several instances, the worst figure is taken.
For example, `o_bank_act_reload[30]` of tmc_timing_control and `i_reload[30]` of
tmc_timing_bank_act now leave the two layouts 1,975.9 ps of the 2,080 ps period together,
where before each was given the whole linked slack (2,893.7 ps together), and tmc_refresh must
deliver `o_maint[0]` by 363.8 ps where the issue stage assumes it at 549.8 ps. Minimum delays
are the earliest linked arrivals at the fast corner: an input assumes its driver's arrival
(45.9 ps for the registered command slots, for example), and the driving target must keep it.
A bit that no timed path reaches (a constant, or a bit without loads) gets no maximum delay,
an input keeps 5% as its minimum, and the reset keeps 40% and 5%. `make synth` checks every
wired boundary against the period less the allowance (less half of it where one side passes
through). Port delays are given from the clock pin of one of the target's own registers, so
after clock-tree synthesis they include the insertion delay of the registers on the far side.
`make synth TOP=<unit>` times one unit alone, with 40% of the period on each side of a port.
The glue of tmc_subch, tmc_sched, tmc_phy_if, tmc_rob and tmc_top lies in no layout target. Its
delay is inside the linked paths that the budgets split, but it is not laid out.

Units with many pins get a die sized by their pins in `syn/config.mk`. The host arbiter's 5,004
pins take an 86 µm square with pins on M4 to M7, which holds 6,144 pin slots at the pin
placer's two-track spacing, and its cells fill 14% of it. tmc_init_seq (4,184 pins) runs at
14% with pins on M4 to M7 after failing pin placement at 40% on M4 and M5, and tmc_refresh
(1,323 pins) passed on M4 to M7 after failing on M4 and M5. The AXI port's 6,474 pins fill 74%
of the 8,776 slots of a 122 µm square at 35%, the issue stage's 6,641 pins get a 120 µm die
and the timing engine's control with 8,065 pins a 140 µm die.

The units over 60,000 cells are laid out by parts:

| unit | layout |
|---|---|
| tmc_axi_port, tmc_regs, tmc_prac, tmc_ecc_dec, tmc_ecc_enc, tmc_host_arb, tmc_ras, tmc_init_seq, tmc_refresh, tmc_wbuf | whole |
| tmc_sched | by its read queue (tmc_sched_rq, 58,089 cells), the read queue's stage 2 pick with its age matrix (tmc_sched_rq_pick, 35,217), the write queue with its age matrix (tmc_sched_wq, 46,569) and the issue stage (tmc_sched_issue, 38,271), each synthesized as a unit of its own in `make synth` |
| tmc_rob | by bank (tmc_rob_bank, 10,288 cells and 21 macros each), fetch side per port (tmc_rob_fetch, 18,329 and 3 macros) and beat side per port (tmc_rob_beat, 8,369), each synthesized as a unit of its own in `make synth` |
| tmc_timing | by timer row: bank ACT (tmc_timing_bank_act, 18,785 cells), bank PRE (tmc_timing_bank_pre, 18,786), bank column (tmc_timing_bank_column, 10,946) and the rest (tmc_timing_control, 30,881), each synthesized as a unit of its own in `make synth` |
| tmc_phy_if | by its read side (tmc_phy_if_rdata, 38,290) and write side (tmc_phy_if_wdata, 43,931), each synthesized as a unit of its own in `make synth` |

The part figures are from the linked `make synth` of the previous version. The split of tmc_timing was
proved equivalent to the previous engine at full size (`dv/unit/timing/equiv_engine.sh`, 35,431
pairs). The read queue's pick moved to tmc_sched_rq_pick in an earlier version without an
equivalence proof, and the top-level tests were run on both versions with their logs compared.

### Verification

`make test` runs 542 tests and checks in 13 testbenches (the top level and the units with
benches of their own), of which perf_mix_7600, listed under Known issues, fails with its listed
message. `checker_selftest`
breaks every rule of the device model and checker once, the ABO window with its busy times,
the quiet rule, the init program's command stream and each refresh rule at its boundary and
one CK or one REF beyond it among them, and requires each to fire. The refresh checks follow
the tick and the debt of the specification cycle by cycle, with no allowance for self-refresh
entry, the temperature flag or a timing set change. Expected ECC values come from vector files
built with galois and cross-checked with reedsolo, and the errors that the ECC and scrub tests
inject are placed on a clean encoding of the line, so their decode is known by construction.

The ABO checker keeps every Alert's own window, start, deadline and ACT count until the
rank's first RFMab, and a hold on ACTs through every reload of a started sequence. The cadence
checker requires every timing-safe point's RFMab and REFab at their CK unless an obligation
moves them, and no ACT, RD, WR, power entry or program command inside a window. Further rules
cover the internal precharge of RDA and WRA against tRAS, the three-cycle repeat of a
maintenance command, power-down only at a debt at or below zero, and the write batch's
`BATCH.max` and low watermark as far as the ports show them (Verification document).
The checker fails any command to a subchannel while its DRAM reset pin is low, and after the
pin rises any command to a rank before the first command of its program, except an RFMab that
an obligation asks for and an urgent REFab, which may also come between program commands. The device models lose their bank state, timing
history, mode registers and row counts while the pin is low. The scheduler's unit bench checks
every command against its own timing model and fails any cycle with a row and a column command
to one bank.

Mutants (`make mutants`, table `dv/mutants/mutants.tsv`): every row names the test that kills
it, and CI applies each row to a copy and runs that test alone, which must fail. The table has
72 rows: 67 are killed by their named test, 3 are proved equivalent and 2 are waived. M32, M35
and M44 are proved equivalent by the runner from `dv/mutants/equivalent.txt` (M32 by
SymbiYosys with a miter, M35 by eqy, and M44, the APB setup term, by the register bench's
Yosys equivalence script with legal APB timing built into its inputs), and M02 and M13 are
waived with their reasons. M60 to M66 were drawn for the write-batch rule, M67 to M72 for the
second candidate and M80 to M85 for the reorder buffer's 64-burst table and its out-of-order
freeing, each with the script's operators on the lines that the change added
(`draw_mutants.py --since`). Rows M09, M26 and M51 left the table because their lines are gone.
The killing tests were found with `make mutants WHOLE=1` (the first failing test of the bench
in list order). M72, which leaves the close of an aged row unregistered in a cycle in which
the other row candidate issues, survived the existing tests and is killed by `aged_close`,
written for it. `make mutants` in the CI run of this version killed or proved equivalent 70 of 72
rows, with the two waived.

`make formal-bmc`, which CI runs beside the other stages, checks both proofs to a bounded
depth with abc bmc3: the ABO harness to 32 cycles, which covers reset, a REFab one cycle before
the Alert, the 100 CK window with the harness's longest busy time and drain (18 cycles) and the
other three RFMab of PRAC-4, and the refresh harness to 80 cycles, three ticks at the doubled
rate with the longest tREFI of the harness (Verification document, Formal). `make formal-bmc`
passed on this version (see CI time). The refresh bounded run keeps tREFI at 320 to 400 CK,
`postpone_max` up to 2 and `pullin_max` up to 1. The nine planted bugs of
`dv/formal/broken.sh --bounded` fail it on this version, the six ABO rows at steps 5, 15, 8,
5, 7 and 15 and the three refresh rows at steps 41, 3 and 41.

Netlist checks (`make gls UNIT=<unit>`, after `make synth` into the same BUILD folder with TOP
set to the unit or to tmc_top): the netlists of the unit and of every run below it are linked
into one. Icarus runs it from an unknown state, with each ASAP7 cell replaced by the primitives
of its PDK model, holds reset for 16 cycles with every input at 0, and requires every output
bit to be known on each of the next 200 cycles. Data outputs listed in `dv/gls/payload.txt` may
stay unknown while their valid is low. Verilator then runs one test of the unit's bench on the
netlist, with the cells as their Liberty functions (`dv/gls/tests.txt`, `TEST=all` for every
test). `make gls UNIT=all` checks every unit and part below tmc_top, and a part without a bench
of its own gets the reset check only. On the netlists of the previous version's linked `make synth`:

| unit | reset check | test on the netlist |
|---|---|---|
| tmc_top (1,212,689 cells) | pass, with the AXI B and R payloads as payload | not run (see below) |
| tmc_subch | pass | no bench |
| tmc_timing, and its four parts | pass | the bench does not build, because it connects the unpacked `o_delay_next` |
| tmc_sched | pass | the bench does not build, because it reads the queues' internal state |
| tmc_sched_wq, tmc_sched_issue, tmc_sched_rq_pick | pass | no bench |
| tmc_sched_rq | fails: its entry fields are unknown until written, and their valid bits are not ports | no bench |
| tmc_wbuf | pass | random_s1 |
| tmc_phy_if, and its two parts | pass | read_address |
| tmc_prac | pass | window_7600_l3_n4 |
| tmc_ecc_enc, tmc_ecc_dec | pass | random_x4_x8 |
| tmc_refresh | pass | random_1 |
| tmc_rob | pass | the bench does not build, because it reads the banks' `held_r` |
| tmc_rob_bank, tmc_rob_beat, tmc_rob_fetch | pass | no bench |
| tmc_regs | pass | random |
| tmc_init_seq | pass | speed_r2 |
| tmc_host_arb | pass | arb_s7 |
| tmc_ras | pass | race_insert_issue |

`make gls UNIT=all` ran the 27 units and parts below tmc_top in 56 minutes with JOBS=2 on the
shared machine, at most 2.7 GB, and ends with `GLS FAILED` for the reset check of tmc_sched_rq
and the three benches that do not build. The reset check of tmc_top took 8 minutes and 6.4 GB
on the shared machine (the Icarus compile
6 minutes at 6.3 GB, the run 1 minute 26 seconds at 2.2 GB). The whole design has not run a
test in Verilator. On the previous version's netlist its build passed 7 GB while reading the
netlist within a minute, both with the cells beside the netlist and with every unit built on
its own (`GLS_HIER=1`), and both attempts were stopped there. `gls_bringup`, the test named for
it (reads and writes on all four ports over both subchannels), passes on the RTL.

CI time on two cores: `.ci/run` with `JOBS=2` on a fresh clone of this version's RTL and
testbench with an empty HOME, pinned to two cores of the shared machine (`taskset -c 6,7`) while
synthesis and layouts ran on the other cores, took 36 minutes 51 seconds and ended with 546
passed, 0 failed: the tests 19.5 minutes (541 passed, perf_mix_7600 failing with its listed
message), then the mutants (70 of 72 killed or proved equivalent, 2 waived) with the coverage
verdict beside them, and lint, elab and the bounded proofs (8 minutes) beside the tests. After
that clone, besides `syn/`, the README and the documents, one testbench change moved the
fill-read test into the scoreboard and one change of `tmc_init_seq` gave a repeated readiness
condition a name, without a change of behaviour. After them `make lint`, the sequencer's unit
tests and eight top-level sequencer and timing-safe tests were run and pass, and neither the
whole suite nor `make synth` was run again.

Every bench is built
by `dv/build_bench.sh` with one object file per generated file and ccache, code that runs once
is compiled at -O0, and the benches whose tests take less than a tenth of their build
(prac, sched, wbuf, axi_port, ras, phy_if, init_seq and ecc) compile their model at -O0,
which saved about 9.5 of 71.6 minutes of processor time in a measured run. Mutant benches are
built with the flags of `make test`, so every generated file that a fault leaves unchanged
comes from the test builds' cache. `dv/run_tests.sh` and the mutant runner write the
processor seconds of every build, test and proof to `times.txt` in their build folders.

### Coverage

CI judges line and branch coverage and the covergroup bins on the data of its own `make test`
run, whose benches carry those points. On the previous version, from the whole suite (`.ci/run` on
eight cores, `make coverage-check COVERAGE_DATA=build/test COVERAGE_KINDS="line branch"`):

| unit | line | branch |
|---|---|---|
| frontend | 34/34 (100%) | 92/92 (100%) |
| sched | 260/270 (96.3%) | 358/364 (98.4%) |
| timing | 71/71 (100%) | 83/83 (100%) |
| phy_if | 58/58 (100%) | 41/41 (100%) |
| prac | 75/75 (100%) | 137/142 (96.5%) |
| refresh | 34/34 (100%) | 34/34 (100%) |
| ecc_ras | 57/59 (96.6%) | 84/84 (100%) |
| rob | 72/72 (100%) | 178/178 (100%) |
| init_seq | 93/100 (93.0%) | 89/90 (98.9%) |
| regs | 28/28 (100%) | 16/16 (100%) |
| top | 13/13 (100%) | 34/34 (100%) |

Functional coverage on the same data reached 413 of 474 bins. Every bin of
`dv/coverage/required_bins.txt` is hit and every other empty bin has its reason in
`dv/coverage/waivers.txt`. The phase bins of MRW, MRR and MPC other than phase 0 are empty by
design: a command instruction waits until every timer of its subchannels has run out, so it
always takes phase 0. Expression and toggle figures come only from `make coverage`.

`make coverage` has not been run on this version. It was started on the previous version
with `JOBS=3` on the shared machine (load average
25 to 31 on eight cores) and did not finish. The 13 coverage builds took 36 minutes. A coverage
test takes 20 to 30 times the processor time of a normal one (random_mix 112 s against 4 s)
and writes 64 MB of data per top-level test, so the suite would have taken about 8 hours there.
The figures below come from part of the suite, run on the same builds with the arguments of
`dv/run_tests.sh`: every unit test except 28 of the 30 timing engine tests, and 12 of the 165
top-level tests (random_mix_closed, bringup, prac_random_3200_l2, alert_postponed,
self_refresh, ecc_uncorrectable_x8, speed_change, narrow, power_down, scrub_race,
reset_traffic, second_alert). They were measured by `make coverage-check
COVERAGE_DATA=<folder>`, which fails on these data because 179 tests have none. Every test that
ran passed in the coverage build. The top-level data were taken before scrub_poison,
scrub_poison_x8, temp_double_sb and the present `refresh_cg` edge bins, which are not measured
yet. Figures are points hit of the total, with the points waived as unreachable left out of the
total (`dv/coverage/waivers.txt`).

| unit | line | branch | expression | toggle | waived as unreachable |
|---|---|---|---|---|---|
| frontend | 34/34 (100%) | 92/92 (100%) | 493/496 (99.4%) | 21,826/26,154 (83.5%) | 2 |
| sched | 247/249 (99.2%) | 316/318 (99.4%) | 5,886/5,963 (98.7%) | 76,481/89,576 (85.4%) | 0 |
| timing | 70/70 (100%) | 83/83 (100%) | 155/158 (98.1%) | 39,949/50,700 (78.8%) | 1 |
| phy_if | 56/58 (96.6%) | 40/41 (97.6%) | 82/97 (84.5%) | 23,169/25,924 (89.4%) | 1 |
| prac | 71/71 (100%) | 127/132 (96.2%) | 255/263 (97.0%) | 4,648/10,346 (44.9%) | 0 |
| refresh | 34/34 (100%) | 34/34 (100%) | 139/145 (95.9%) | 1,311/3,486 (37.6%) | 1 |
| ecc_ras | 57/59 (96.6%) | 84/84 (100%) | 166/169 (98.2%) | 30,949/34,638 (89.3%) | 0 |
| rob | 66/66 (100%) | 156/156 (100%) | 267/268 (99.6%) | 35,388/36,968 (95.7%) | 0 |
| init_seq | 96/103 (93.2%) | 90/92 (97.8%) | 240/246 (97.6%) | 2,182/4,554 (47.9%) | 0 |
| regs | 28/28 (100%) | 16/16 (100%) | 73/73 (100%) | 9,206/10,774 (85.4%) | 0 |
| top | 15/15 (100%) | 30/32 (93.8%) | 93/103 (90.3%) | 61,531/70,604 (87.1%) | 0 |

Every unit meets the 90% line and branch target on this part of the suite. Five points are
waived as unreachable, each the flag of an assertion, a clamp or a case that an assertion rules
out. Nine missed points are known gaps: a constant function, two default arms of state cases,
and pass commands of the sequencer that no test reaches. Of the `tmc_top` port bits, 5,442 of
5,619 toggled both ways. The bits that never toggled are AXI ID bits 3 to 7, address bits 35 to
39, AxCACHE bits 2 and 3, AxPROT, a few AxLEN bits, `i_apb_paddr[1:0]`, `i_apb_pprot`,
`i_phy_ready`, `i_temp_high` and `o_irq`. Functional coverage reached 357 of 474 bins, which is
low because only 12 top-level tests ran.

`make coverage` fails, with a `coverage: FAIL` line and its reasons, when a test fails, a bench
does not build, a test has no data, a data line or file cannot be parsed, a unit is below 90%
line or branch, a port has no toggle points, a waiver's source text is gone or a bin required
in `dv/coverage/required_bins.txt` is empty. `make coverage-check COVERAGE_DATA=<folder>` gives
the same report and verdict on an existing data folder.

### Regression at drawn seeds

`make regress SEEDS=10` was started on the previous version's RTL and stopped after eight whole seeds,
126047324, 916461245, 920974709, 822251869, 579109041, 360734326, 521451266 and 206907386:
1,304 runs of the 163 random top-level tests, of which 1,284 passed and 20 failed. No failure
broke a timing, ABO window, RFM count, refresh limit, data or ordering rule.

| test | failed runs | cause | now |
|---|---|---|---|
| perf_mix_7600, perf_mix_3200 | 3 and 4 of 8 seeds | the missed utilization target (see Performance) | known issue |
| 12 tests at seed 920974709 | 12 | the bench was rebuilt while the regression ran, so these runs could not start | all 12 pass at that seed on the final bench |
| ras_log_x4 | seed 360734326 | the testbench drew the same line for its correctable and its uncorrectable list, and the line's second write landed over the injected error (design review, row 53) | the lines a test damages are distinct; `ras_log_x4_s360734326` is in the suite |

Spread over those eight seeds (minimum, median, maximum), from the `METRIC` lines of the passed
runs:

| figure | minimum | median | maximum | limit |
|---|---|---|---|---|
| ACTs after an Alert, `prac_random_*` at ACT limit 0, 1, 2, 3 | 0, 1, 2, 3 | 0, 1, 2, 3 | 0, 1, 2, 3 | the limit |
| first RFMab after the window start, DDR5-7600 (`prac_random_7600_*`, second_alert) | 569 CK | 592 to 624 CK | 640 CK | 684 CK |
| first RFMab after the window start, DDR5-3200 (`prac_random_3200_*`, alert_postponed, power_down, refab) | 202 CK | 226 to 248 CK | 248 CK | 288 CK |
| first RFMab after the window start, alert_refsb (tABO 600 CK) | 506 CK | 506 CK | 514 CK | 600 CK |
| first RFMab after the window start, seq_refresh | 24 CK | 212 CK | 234 CK | 288 CK |
| refresh debt, `prac_random_*` | 0 | 1 | 4 | 4 |
| refresh debt, dram_reset_traffic and dram_reset_restart | 0 | 1 | 1 | 4 |
| RAA count, raa_mode | 16 | 16 | 16 | 24 |
| ACTs per interval of the hammering port, throttle | 8 | 8 | 8 | 8 |
| read latency under a throttled batch, batch_throttled_7600 | 52 | 53 | 54 | 343 cycles |
| bursts held by a port with its R channel stalled, rob_stall | 66 | 66 | 66 | 64 to 66 |
| worst read latency of the other ports beside it, rob_stall | 67 | 77 | 77 | 122 cycles |

The random mix at 20 drawn seeds is in the Performance section. `make regress` now takes its
spread from the passed runs of that regression only and prints the figures of failed runs in a
table of their own.

## Known issues

Failing tests, kept in the suite and listed in `dv/known_issues.txt`. Each line names the test
and the one failure message it is listed for, and `dv/run_tests.sh` counts a listed test as
known only when its log holds that message and no other error, assertion or crash, so any other
failure of a listed test fails CI:

- perf_mix_7600: the random 2:1 mix reaches 84.6% of the bound at its CI seed against 85%.
  perf_mix_3200 passes at its CI seed (85.1%) but stays listed, because drawn seeds fall
  below 85% (see Performance). The command path, the pick and the read supply have been
  reworked five times against this target. The exact write-batch end and the batch rule that
  gives way only to requests that can issue within two cycles each cost both bins a little
  (see Performance).

Missed targets and open weaknesses:

- Sizes: tmc_sched, tmc_timing, tmc_phy_if and tmc_rob are over the 60,000-cell layout size and
  are synthesized and laid out by their parts, each under 60,000 cells (see Layout).
- Layouts: no layout target has signed off on this version's budgets. tmc_refresh routed
  cleanly but misses setup by 120.8 ps at WC on `i_prac_req[29]` to `o_maint[26]`, a path that
  only passes through the unit: the section writer takes each port's figure from the worst
  path through that port, so an input and an output of a through path can get figures from two
  different paths whose budgets together exceed the period. Only direct wires between targets
  are checked against the period (29,260 boundaries, all within it), and through ports are
  marked from the 2,000 worst input-to-output paths of each instance, because asking for all of
  them held over 20 GB. A per-path split, or a timing run of the assembled layouts, is still
  needed. The glue of the wiring levels (the maintenance pick of tmc_subch among it) is inside
  the budgets but in no layout target. tmc_init_seq and tmc_prac, laid out on the same sections, missed setup after global routing by 71.0 ps and 77.3 ps on registered outputs whose new output budgets leave less than their own output paths, and were stopped in detailed routing to land this version. No other target was laid out on these budgets. The earlier layouts in the Layout section
  ran on the previous budgets and, for several units, on earlier RTL. Detailed routing of a
  unit of 20,000 to 50,000 cells takes 6 to 12 GB, so the 24 GB machine holds about two of them
  beside the other work. The sign-off after layout uses the one typical RC extraction for both
  corners, and the fakeregfile liberty is one table for both corners.
- Netlist: the whole design (`make gls UNIT=tmc_top`) passes the reset check in Icarus but has
  not run a test in Verilator, whose build passed 7 GB within a minute of reading the netlist in
  both ways tried and was stopped (see Verification). The reset check of tmc_sched_rq alone
  fails, because its entry fields are unknown until written and the valid bits that qualify
  them are not ports, and the benches of tmc_timing, tmc_sched and tmc_rob do not build on a
  netlist.
- `make coverage` has not completed on this version. At `JOBS=3` on the shared machine the
  suite takes about 8 hours, so the coverage figures come from part of the suite (see
  Coverage). The timing, PHY interface and ECC unit benches draw each random number in a
  statement of its own and print a stimulus digest, and their logs were the same in the plain
  and the coverage build for six timing tests and four PHY interface runs. The other unit
  benches and the top-level testbench still draw inside `&&`, `||` or `?:`, which does not
  change their coverage runs as long as `dv/coverage_rtl.vlt` keeps coverage points out of the
  testbench.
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
  read lines (the specification gives no such bound), counts a port's reads over both
  subchannels against that quota, and checks the low watermark only for runs it can show were
  not started by a give-way. Outside the timing-safe windows the cadence checker accepts a REFab
  off the cadence. No top-level test runs the closed-page close of a row kept open for tRAS,
  because the timing sets' PRAC tRAS is shorter than tRCD + tRTP (the scheduler unit bench
  covers it).
- The Murphi models leave out exact timer failures at the issue stage and bound the number of
  writes per line (dv/model/README.rst).
