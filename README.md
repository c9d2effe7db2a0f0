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
  and shadow apply under traffic.
- PHY interface unit with write-data placement, in-order read assembly, a read timeout that
  fences the subchannel, and the registered Alert input.
- RS(10,8) ECC over GF(2^8): single-device correction in x4 mode, single-symbol correction in
  x8 mode, poison pattern, ECC disable. RAS logger with correctable and uncorrectable counts,
  first and last error record, interrupts, and a patrol scrubber whose write-back never
  overwrites a host write.
- Reorder buffer of two 128-line banks with per-port quotas, in register-file macros.
- APB4 register block generated from one description (`rtl/regs/tmc_regs.toml`) together with
  the C header and the register tables of the specification.

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog sources, `rtl/tmc.f` file list, register description and generator in `rtl/regs/` |
| `sw/` | `tmc_regs.h`, the C register header (generated) |
| `dv/` | top-level testbench (`dv/tb/`), tests (`dv/tests/`), unit testbenches (`dv/unit/`), proofs (`dv/formal/`), Murphi models (`dv/model/`), mutants (`dv/mutants/`) |
| `doc/` | specification (`interface.rst`), design, design review, verification |
| `syn/` | flow config and SDC for the OpenROAD flow scripts on ASAP7, timing and report scripts |

## Running

| command | what it does |
|---|---|
| `make lint` | Verible lint and format check, Verilator `-Wall`, slang |
| `make elab` | Yosys elaborates `tmc_top` and fails on any latch, loop, undriven or multiply driven net |
| `make test` | builds every testbench once and runs every test (`dv/run_tests.sh`), ends with `N passed, N failed` |
| `make mutants` | runs the mutant table of the units listed in `dv/mutants/ci_units.txt` |
| `make formal` | SymbiYosys proofs of the ABO window and the refresh debt (outside CI) |
| `make model` | runs the two Murphi models with rumur (outside CI) |
| `make synth TOP=<module>` | synthesizes one module with the flow and times it at the slow corner (outside CI) |
| `make pnr UNIT=<module>` | takes one unit through the flow from `syn/config.mk` and `syn/constraint.sdc` (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and `make mutants`.

## Results

### Performance

Measured by the top-level tests of `make test` (`dv/tests/tests.txt`), each of which prints a
`METRIC` line. Timing sets are in `dv/tests/cases/timing/` (x4, one rank, 32 banks). The bound
is the reference model's, from the programmed timings, with refresh on.

| figure | test | measured | target | result |
|---|---|---|---|---|
| sequential 64-byte reads, DDR5-7600 | perf_seq_read_7600 | 0.898 of the data bus, bound 0.924 (97%) | at least 90% of the bound | met |
| sequential 64-byte reads, DDR5-3200 | perf_seq_read_3200 | 0.907, bound 0.924 (98%) | at least 90% of the bound | met |
| random 2:1 read/write mix, DDR5-7600 | perf_mix_7600 | 0.410, bound 0.513 (80% of the bound) | at least 85% of the bound | missed |
| random 2:1 read/write mix, DDR5-3200 | perf_mix_3200 | 0.622, bound 0.851 (73% of the bound) | at least 85% of the bound | missed |
| idle page-hit latency, DDR5-7600 | latency_7600 | 19 cycles, 8 beyond the programmed 11 | at most 10 beyond | met |
| idle page-hit latency, DDR5-3200 | latency_3200 | 14 cycles, 8 beyond the programmed 6 | at most 10 beyond | met |

The mix tests also print command statistics. In both bins there is one ACT per column command
and no PREpb without a column command since its ACT (0.64 wasted ACT and PREpb pairs per line
were measured before the scheduler's row rules were reworked). The remaining gap is the
data-bus turnaround between read and write batches (860 cycles over 142 changes of direction
at DDR5-7600, 587 cycles over 140 at DDR5-3200) and, at DDR5-7600, cycles in which the row slot stays empty because a row
candidate fails at the issue stage on bank-group or rank timing. The tests program the
write-queue settings we recommend for production, `WQ_WM` high 24 and low 8 and `BATCH.max`
32. They come from these measurements only, no sweep of the settings has been run.

### PRAC and refresh

Measured by the `prac_random_*` tests of `make test`: full random traffic, PRAC-4, Alerts from
the device models' row counters and at random from the PHY models, refresh on.

| test | ACT limit | worst ACTs before first RFMab | worst CK from window start to first RFMab (window) | worst refresh debt (limit) |
|---|---|---|---|---|
| prac_random_7600_l0 | 0 | 0 | 627 (684) | 1 (4) |
| prac_random_7600_l1 | 1 | 1 | 627 (684) | 2 (4) |
| prac_random_7600_l2 | 2 | 2 | 632 (684) | 2 (4) |
| prac_random_7600_l3 | 3 | 3 | 617 (684) | 1 (4) |
| prac_random_3200_l0 | 0 | 0 | 210 (288) | 1 (4) |
| prac_random_3200_l1 | 1 | 1 | 240 (288) | 1 (4) |
| prac_random_3200_l2 | 2 | 2 | 226 (288) | 1 (4) |
| prac_random_3200_l3 | 3 | 3 | 210 (288) | 1 (4) |

No run exceeded its ACT limit, its window or its postponement limit (target met at both bins
and every limit). The window starts at the reference cycle unless a REFab or RFMab was in
progress there, as the specification states, and counted from the reference cycle itself the
first RFMab came at most 1,115 CK (DDR5-7600) and 536 CK (DDR5-3200) later. Each run saw 9 to
67 Alerts. `make formal` checks the ABO window for one rank and two banks with a 100 CK
window, bounded to depth 36, and the refresh debt limits, bounded to depth 96 (Verification
document, Formal). Both bounded proofs pass.

### Synthesis

`make synth TOP=<unit>` for each unit on its own: the flow's synthesis on ASAP7, then OpenROAD
timing at the slow corner with the 480 MHz clock (2,080 ps) and the SDC's I/O budgets of 40% of
the period, before placement, data pins only. Cells are ASAP7 standard cells.

| unit | cells | worst setup slack |
|---|---|---|
| tmc_sched | 138,687 | −1,008 ps (4,218 failing endpoints) |
| tmc_timing | 126,446 | +294 ps |
| tmc_wbuf | 128,783 | +743 ps |
| tmc_rob | 126,261 and 44 register-file macros | +118 ps |
| tmc_phy_if | 90,308 | +171 ps |
| tmc_axi_port (each of four) | 38,832 | +276 ps |
| tmc_regs | 31,687 | +264 ps |
| tmc_prac | 21,896 | +43 ps |
| tmc_ecc_dec (each of two) | 10,599 | +649 ps |
| tmc_host_arb | 10,500 | +177 ps |
| tmc_ras | 8,099 | +311 ps |
| tmc_init_seq | 7,733 | +89 ps |
| tmc_refresh | 1,579 | +133 ps |

The figures were taken on the integrated design during its last changes: tmc_prac after its
final change, the other units before the last small edits of the scheduler (reset values of
its ready flags) and of the RAS scrubber. The whole design (`make synth TOP=tmc_top`) has not
completed: its first attempt was stopped by the machine's memory limit after two hours, with
every small timer of the timing engine synthesized on its own, and tmc_subch was not run to
the end either. Layout (`make pnr`) has not been run.

Layout plan. Every unit that is a layout target of its own is to stay under about 60,000
cells. tmc_axi_port, tmc_regs, tmc_prac, tmc_ecc_dec, tmc_host_arb, tmc_ras, tmc_init_seq and
tmc_refresh are laid out whole. tmc_sched, tmc_timing, tmc_wbuf, tmc_rob and tmc_phy_if are
over the limit. tmc_rob is to be laid out by its sub-blocks (each bank about 11,000 cells,
each port's fetch and beat sides 12,000 to 14,000), tmc_wbuf by byte-lane slice, tmc_timing by
bank group, and tmc_sched by its read queue, write queue and issue stage, each from the same
config and SDC. The boundary paths of such splits are not timed yet.

### Verification

`make test` runs 288 tests and checks in 12 testbenches (the top level and the units with
benches of their own), of which the three listed under Known issues fail. `checker_selftest` breaks every rule of the device model and checker
once and requires each to fire. Expected ECC values come from vector files built with galois
and cross-checked with reedsolo.

Mutants (`make mutants`, table `dv/mutants/mutants.tsv`): the rows of the units listed in
`dv/mutants/ci_units.txt` run in CI (timing, front end, reorder buffer, ECC, scheduler, RAS,
PRAC manager, refresh engine and init sequencer): 38 rows, of which 34 are killed by a test, 2
are proved equivalent (M32 by SymbiYosys with a miter, M35 by eqy, each proof run by the mutant
runner from `dv/mutants/equivalent.txt`) and 2 are waived with their reasons. Rows M09 and M26
left the table because their lines are gone: the host arbiter was restructured, and M26's line
became the mutant's own text when both queues were made to take an insert in the first cycle
after reset. The register block's three rows stay out of CI because M44 survives (see Known
issues).

CI time: `.ci/run` on a fresh clone with an empty HOME took 52 minutes of wall time on
this 8-core machine (177 minutes of processor time), with the mutant stage about 25 of them.
It was not measured with `JOBS=2` on two cores. From the processor time it would exceed the
45-minute aim there.

## Known issues

Failing tests, kept in the suite and listed in `dv/known_issues.txt` (they do not fail CI):

- perf_mix_7600 and perf_mix_3200: the random 2:1 mix misses 85% of the bound (see
  Performance).
- alert_sleep: an Alert raised while the sequencer owns the slots after a speed-bin change
  (self-refresh exit and the speed-change program) is not answered within its window, and the
  PRAC manager's own assertion fires. See below.

Missed targets and open weaknesses:

- perf_mix_7600 and perf_mix_3200 miss 85% of the bound (see Results). Two reworks of the
  scheduler's row rules were made. The host arbiter, which now picks a cycle ahead to meet the
  clock, lets each port insert at most every other cycle per direction, which costs some of the
  DDR5-3200 figure.
- tmc_sched misses 480 MHz by 1,008 ps. The worst paths run from the write-insert lookup through
  the write queue's ready and the scrub write-back choice into the read queue's tie compare and
  the stage-2 bank decode, and from the 64-way mask select of the issue stage through the phase
  fit into the slots. The fixes (ready from registered state, parallel bank decode, masks
  preselected by the timing engine) are not made yet.
- Sizes: tmc_sched, tmc_timing, tmc_wbuf, tmc_rob and tmc_phy_if are over the 60,000-cell layout
  target (see Synthesis). Whole-design synthesis and layout have not been run.
- The commands on the slots go unregistered from the issue stage to the PRAC manager, the
  refresh engine, the timing engine and the sequencer. Their sums were estimated from unit
  figures at about 0 ps of slack, not measured.
- An Alert raised while the sequencer owns the slots after a speed change (SRX and the
  speed-change program) cannot be answered within its window, because no RFMab can issue then
  and tXS is longer than the window at DDR5-3200 (alert_sleep).
- RFMs and REFs wait while a program owns the slots, so a long WAIT in a program postpones
  refresh. Host requests to a rank in software self-refresh wait until `sr_req` is cleared. A
  sequencer command written while a sequence runs is dropped.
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
  has not been run. Coverage is not collected by `make test`. The proofs are bounded (depth 36
  and 96) and the ABO proof covers one rank without power-down.
- A multi-line WRAP write that starts in the middle of a line inserts its first line in two
  pieces. The Murphi models leave out exact timer failures at the issue stage and bound the
  number of writes per line (dv/model/README.rst).
