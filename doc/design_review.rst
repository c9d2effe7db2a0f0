Design review
=============

The architecture was reviewed before any design work by engineers who had taken no part in
it and worked from the requirements and the plan alone. They worked concrete cases through
the plan step by step (operations meeting on the same state, full queues, errors and resets
in mid-operation), recomputed its budgets and reported only faults they could demonstrate.
Every fault below was fixed in the plan before design started, and the last column names the
test or run that covers it.

.. list-table:: Review of the architecture
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A read tied to a write entry for forwarding waits while a write batch issues and frees
       that entry. The entry is reused for another line and the read forwards its data.
     - High
     - The tie is cleared when the entry's WR issues and the read goes to DRAM instead. The
       issue stage checks the tie again before a forward.
     - Top-level forward_batch. Scheduler unit f1_tie. Murphi ordering model
   * - 2
     - Port 0 fills its reorder quota with ID 5 reads waiting for R. Its ID 6 burst, split
       over both subchannels, gets a slot in A only and starts on R. It can never finish and
       ID 5 never drains.
     - High
     - Each port may hold 32 slots per bank. A burst starts on R only when all its lines hold
       slots or it is its port's oldest burst. Bursts are split strictly in AR order.
     - Top-level rob_deadlock. Reorder-buffer unit deadlock
   * - 3
     - Three forwards issue beside a streaming read batch. Each leaves a gap in the return
       stream a read latency later, and a two-entry forward buffer overflows.
     - High
     - A forward issues only while the forward buffer has a free entry (credits).
     - Top-level forward_stream. Scheduler unit f3_credit. Reorder-buffer unit forwards
   * - 4
     - Narrow writes from three ports keep the write queue above its low watermark. A read
       past the age cap never issues, because column commands come only from the write batch.
     - High
     - A read past the age cap ends the batch, and a batch has a programmed maximum length.
     - Top-level age_cap. Scheduler unit f4_aged
   * - 5
     - Entry e is picked for WR. In the same cycle a second write to its line merges into e
       and gets B, but the WR data was read without it, so the write is lost.
     - High
     - An entry picked by stage 2 is closed to merges until stage 3 decides, and a write to
       its line waits at insert. A fill uses the mask of its own cycle. An entry is freed only
       after its data has been read.
     - Top-level merge_race. Scheduler unit f5_merge. Murphi ordering model
   * - 6
     - RDA and WRA close rows without telling the row-hit bits, which go stale under the
       closed and adaptive policies.
     - Medium
     - Every command that opens or closes a row is broadcast, RDA and WRA included.
     - Scheduler unit f6_closed and f6_adaptive. Top-level random_mix_closed and
       random_mix_adaptive
   * - 7
     - The Alert passes several registers and a filter before the ACT gate, so at one ACT per
       cycle four or more ACTs go out before the block and the limit (0 to 3) is broken. The
       ABO window was also missing from the shadow set, so after a change from 7600 to 3200,
       684 CK would have meant 427 ns.
     - High
     - The window and the ACT limit are measured at the PHY interface from a fixed reference
       cycle. The registered Alert goes to the ACT gate with no filter, so the count is exact.
       The window belongs to the shadowed timing set.
     - Top-level prac_random_7600_l0 to _l3 and prac_random_3200_l0 to _l3, alert_sweep_speed_*
       (speed-bin change with Alerts). Unbounded SymbiYosys ABO proof at two ranks with ACT
       limits 0 to 3, with planted bugs that it catches (dv/formal/prac_abo.sby)
   * - 8
     - A scrub read finds a correctable error and checks the queue. In the same cycle port 2
       inserts a full write to the line and gets B. The scrub write-back then merges over it
       with stale data.
     - High
     - The scrub write-back is a conditional insert that never merges. The insert-time match
       decides it, and it is dropped if any write to the line was inserted or issued since
       the scrub read.
     - Top-level scrub_race, RAS unit tests race_insert_issue and race_sched_drop, scheduler
       unit test scrub. Murphi ordering model
   * - 9
     - During a speed-bin change rank 0 enters self-refresh, then an Alert is sampled. An
       RFMab to rank 0 is illegal and nothing wakes it, so the subchannel hangs. Power-down
       hangs the same way.
     - High
     - The obligation covers awake ranks only, and a rank in power-down gets PDX first.
       Self-refresh entry and the clock-change request wait until no obligation is open.
     - Top-level alert_sweep_speed_* and alert_sweep_selfref_* (self-refresh entry and
       speed-bin change with two ranks) and alert_power_down
   * - 10
     - Read R1 times out. Its late data lands in R2's window, decodes clean, and R2 returns
       R1's line with OKAY. Every later read shifts by one.
     - High
     - A PHY timeout fences the subchannel until reset. Every read completes with SLVERR,
       late data is dropped, RMW and scrub entries are discarded and queued writes are
       discarded with a fatal status.
     - Top-level phy_timeout. Scheduler unit fence
   * - 11
     - A second Alert arrives 5 ns after an RFM with tRFM near 200 ns, or during a 295 ns
       tRFC. No RFM can reach the rank within 180 ns.
     - Medium
     - For a rank inside an all-bank busy time at the Alert, the window opens when that busy
       time ends. No ACT can reach the rank in between. Specification, device model and
       checker use the same rule. (Narrowed to tRFC and tRFM by case 2 of the interface
       review below, and extended to tXS by case 7.)
     - Top-level second_alert, alert_refresh_ab and alert_refresh_sb, with the checker's
       window rule
   * - 12
     - The planned issue stage (64-to-1 timer select, maximum over six 12-bit counts, phase
       add) takes about 3.5 ns against 2.08 ns, and the loop cannot be pipelined. The row-hit
       broadcast adds about 2,300 compare loads.
     - High
     - Timers are cycle counts with registered 8-bit phase masks and per-phase reload values.
       Stage 2 preselects the candidates' masks with a same-cycle bypass. The row-hit
       broadcast is registered.
     - make synth of the whole design at 480 MHz. Alone, tmc_sched misses by 483 ps on
       input-to-output paths and tmc_timing by 17 ps. Linked, the command slots from the issue
       stage to the timing engine, PRAC manager, refresh engine and sequencer miss by up to
       861 ps (README, Known issues)
   * - 13
     - The idle page-hit budget of 4 plus 5 cycles had no slack, and the insert stage as
       implied (4-way arbitration, 32-entry compare, entry write) takes about 2.4 ns.
     - High
     - The write-queue and row-hit lookups move into each port's map stage, and insert
       compares only with same-cycle events. The reorder-buffer bypass is decided one cycle
       early. The return side is then 4 cycles and the request side 5. The host arbiter later
       took a cycle of its own to meet the clock, so the request side is 6.
     - Top-level latency_7600 and latency_3200 (19 and 14 cycles, 8 beyond the programmed
       latency at both bins). Scheduler and reorder-buffer unit latency. make
       synth of tmc_axi_port (+276 ps) and tmc_host_arb (+177 ps); tmc_sched misses
   * - 14
     - The write buffer (32 lines of 576 bits in flops with byte enables) is about 55,000
       cells and with the scheduler about 90,000 in one layout target. As a plain array it
       also breaks the flow's 4,096-bit memory limit.
     - High
     - tmc_wbuf is a layout target of its own. It was first built as per-entry registers in
       four byte-lane slices and now keeps its lines in register-file macros.
     - make pnr of tmc_wbuf and tmc_sched (not run). The flop buffer synthesized to 128,783
       cells. In register-file macros, make synth TOP=tmc_wbuf gives 25,386 cells and 12
       macros

The review also confirmed several budgets: each reorder-buffer bank maps onto eight
fakeregfile_128x64 macros, the RS(10,8) locate and correct fits in one stage, and the host side
and insert rate reach two lines per cycle with no slack, so the sequential-read target needs
all four ports. The 64-entry age-matrix pick with its field select is marginal and is watched
from the first synthesis.


Review of the interface decisions
---------------------------------

The interface decisions fixed between the units (port lookup and insert validation, the ABO
reference cycle, the alert quiet time, timing-safe refresh and the age cap) changed the
architecture, so they were reviewed the same way.

.. list-table:: Review of the interface decisions
   :header-rows: 1
   :widths: 4 32 8 28 14 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Status
     - Covered by
   * - 1
     - Entry 5 holds line L. A read of L matches entry 5 and waits on a full read queue.
       Entry 5 issues, is freed and is reused for line M. The read then enters tied to entry 5
       and forwards M's data. A merge can go wrong the same way.
     - High
     - Each port repeats its lookup every cycle while a request waits. The insert stage
       accepts a match only if the entry is still valid, unissued and holds the same line, and
       checks a miss against the writes inserted in the previous and current cycle.
     - Fixed in the specification (Interface, Ordering), the port lookup and the scheduler
       insert stage
     - Scheduler unit ins_race. Top-level random_mix. Murphi ordering model
   * - 2
     - The ABO window was postponed while the rank was in tRFCsb, and the checker shared the
       same error, so a late RFM went unnoticed.
     - High
     - Only the all-bank busy times tRFC and tRFM postpone the window. During tRFCsb the time
       and the ACT count start at the Alert, in the design, the device model and the checker.
     - Fixed in the specification (Interface, Alert and the ABO window) and in the PRAC
       manager, whose window is postponed only by REFab and RFMab
     - Top-level alert_refresh_sb. Checker self-test case for tRFCsb. Unbounded SymbiYosys
       ABO proof, for the REFab and RFMab busy times only (it issues no REFsb)
   * - 3
     - The alert quiet time ignored auto-precharge. After an RDA or WRA a rank could start a
       refresh or go to sleep before the Alert caused by its internal precharge arrived.
     - High
     - The quiet timer is also loaded at the internal precharge start of every RDA and WRA.
       REF, SRE, PDE and the clock-change request wait for it.
     - Fixed in the specification (Interface, Alert quiet time), the timing engine's REF,
       SRE and PDE masks and the refresh engine
     - Timing unit quiet_7600_r2 and quiet_3200_r1. Top-level quiet_ref, and the device
       model's quiet-time check on every REF, PDE and SRE
   * - 4
     - In timing-safe mode an opportunistic or urgent REFab just before a cadence point delays
       the RFM by an amount that depends on traffic, which leaks timing to other tenants.
     - Medium
     - In timing-safe mode refresh is issued at fixed points of the same schedule, with no
       postponement or pull-in, placed so that tRFC always ends before the next RFM drain.
     - Fixed in the specification (Interface, Timing-safe mode) and in the PRAC manager's
       cadence, which issues the REFab of each refresh point itself
     - Top-level timing_safe
   * - 5
     - A continuous stream of hits to row A keeps an age-capped miss to row B of the same bank
       waiting forever, because row commands may not close a row with a hit waiting in the
       batch.
     - High
     - An entry past the age cap may close the row despite waiting hits. From then on no new
       column command to that bank's old row is picked, so tRTP or tWR runs out and the PRE
       issues.
     - Fixed in the specification (Interface, Scheduling) and the scheduler pick
     - Scheduler unit c5_stream



Review of the command path, write buffer and sequencer
------------------------------------------------------

The first synthesis missed 480 MHz on the command slots, which went unregistered from the
issue stage into the timing engine, the PRAC manager, the refresh engine and the sequencer,
and it put the write buffer at about 129,000 cells. The plan then put one register at the
scheduler's boundary and let the issue stage cover the cycle that the other units have not
seen, moved the write buffer into register-file macros, and let an open ABO obligation
pre-empt the sequencer. One reviewer with only the requirements and the plan looked for
failures in those changes. The numbers continue those of the architecture review.

.. list-table:: Review of the command path, write buffer and sequencer
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - The correction covered one cycle while the masks could lack two. At DDR5-7600 a RD to
       bank group 0 in cycle t, bank group 1 in t+1 and bank group 0 in t+2 at phase 0 puts
       16 CK between the two reads of bank group 0 against a tCCD_L of 19. tRRD_L, tWTR_L,
       tRTRS and a fifth ACT inside tFAW fail the same way.
     - High
     - The issue stage corrects every command its masks have not seen. Stage 3 selects the
       engine's registered masks itself, so that is the previous cycle alone, and the
       correction covers every distance that reaches into the cycle (``tmc_sched_corr``). The
       engine exports per rank the tFAW phases for one more ACT.
     - Timing unit corr_short, corr_7600 and corr_3200 (every first command at every phase,
       the corrected masks of every bank against the CK model), and the corrected-mask check
       of every rand_* and retime_* test. Mutants M52 to M56. Scheduler unit tests with the
       timing engine. Top-level random mixes under the device model's checker
   * - 16
     - A REFab granted in cycle t is still requested in t+1, because the refresh engine sees
       the grant only then, and a second REFab goes out inside tRFC. PRAC-1 gives two RFMab,
       and an MRW repeats.
     - High
     - The issue stage does not grant the same command to the same rank in the two cycles
       after a grant, and a rank stays closed for a cycle after any maintenance command.
     - Scheduler unit maint_hold (request held two cycles after its grant) and mutant M57.
       Top-level refresh, PRAC and init program tests
   * - 17
     - A second register after the issue stage, ahead of the PHY interface's own, makes the
       idle page-hit read 11 cycles beyond the programmed latency.
     - High
     - The boundary register is the PHY interface's slot register, which every other unit
       reads (``o_issue`` of ``tmc_phy_if``).
     - Top-level latency_7600 and latency_3200 (19 and 14 cycles, 8 beyond the programmed
       latency at both bins)
   * - 18
     - With the write buffer in register-file macros, which have no write mask, a merge or a
       fill rewrites the whole line. If a fill and a host merge to one entry read the line in
       consecutive cycles, each writes its own copy back and the second one drops the first
       one's bytes. The line then goes to DRAM with good ECC, so the corruption is silent.
     - High
     - At most one read-modify-write per entry is in flight. A later fill joins the entry's
       op slot, even in its write-back cycle, a merge waits while any slot is busy, and a read
       of the entry takes the slot's bytes through a bypass while a write-back that meets it
       retries.
     - Write-buffer unit fill_race, merge_burst, merge_read, forward_stream and the random
       tests. Top-level merge_race and merge_race_seed33
   * - 19
     - A PRE in cycle p loads the quiet timer a cycle late and counts only the device and PHY
       latency. An SRE then goes out before the controller can have seen the rank's own
       Alert, the rank is excluded as quiet, and its Alert goes unanswered.
     - High
     - The quiet time adds the controller's own delay of 16 CK (Interface, Alert quiet time)
       and counts from the command's CK. The issue stage drops an SRE while the registered
       Alert is high or an obligation is open, and the clock-change request is held low then.
     - Timing unit quiet_7600_r2 and quiet_3200_r1. Top-level self_refresh, speed_change and
       alert_power_down under the device model's quiet-rule check with the 16 CK. Top-level
       quiet_ref, and alert_sweep_selfref_quiet_l0 and _l3 (own Alert at the end of the quiet
       time before self-refresh)


Review of the write-batch end rule
----------------------------------

The random mix stayed short of its target because a write batch waited for banks that it had
just closed itself. The plan then let a batch give way as soon as none of its entries is ready
soon while an entry of the other queue is, let a write batch that gave way resume, and capped
the rows opened ahead for each queue. One reviewer with only the requirements and the revised
plan looked for failures in that rule.

.. list-table:: Review of the write-batch end rule
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 26
     - Alert-rate throttling has spent port 3's ACT budget, and port 3 keeps the write queue
       above the high watermark with writes to closed banks while ports 0 to 2 wait with
       reads. A test on bank state sees ready banks and keeps the batch, no write can take
       its ACT, and the reads leave only at their age cap. A partial entry waiting for its
       fill and a rank under an ACT block hold a batch the same way.
     - High
     - The end test and the resume test use the entries' registered ready-soon bits, which
       fold in every gate of stage 1 (bank and rank timing, row state, the port's ACT budget,
       the PRAC and refresh ACT blocks, a pending fill). A batch that has issued no column
       command gives way after 16 cycles.
     - Scheduler unit batch_full_wq. Top-level batch_throttled (worst read latency against
       the bound the test derives from the programmed timings)
   * - 27
     - Adaptive pages, reads from three ports keep two hits to row A of bank 5 queued, and the
       only write goes to row B of bank 5. The write is never ready soon, because stage 2
       refuses to close a row with hits in the current batch, so its batch never starts and
       the age cap bounds nothing.
     - Medium
     - An entry past the age cap may close a row that still has hits in the current batch,
       and its ACT is exempt from the caps on rows opened ahead.
     - Scheduler unit batch_hot_row and batch_busy_bank (the write issues within the age cap)
   * - 28
     - Two ranks, reads to rank 1 and writes to rank 0. Rank 1 enters tRFC, the write batch's
       remaining entries sit in banks it has just written, and the batch ends. No read can
       issue for about 94 cycles, and the writes, between the watermarks, wait although their
       banks recover.
     - Medium
     - A batch gives way only while an entry of the other queue is ready soon, and a write
       batch that gave way resumes as soon as a write is ready soon and no read is, whatever
       the watermarks.
     - Scheduler unit batch_busy (gives way and resumes, no alternation from cycle to cycle).
       Top-level batch_refresh (writes to rank 0 issue while rank 1 is in tRFC or tRFM)


Review of the second candidate
------------------------------

The random mix at the CI seeds left the read queues a quarter full, because each port's
reorder table of 32 outstanding bursts was full in most cycles, and it lost ACT slots in
stage 3 and stage 2. The plan then gave each port 64 outstanding bursts and let stage 2
register a second candidate per slot. One reviewer with only the requirements and the revised
plan found no fault in the burst table. It noted that the per-port quota of 32 lines per
bank, rather than the table, will usually be the next limit. Its findings on the second
candidate follow.

.. list-table:: Review of the second candidate
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - Bank X is open on row r. Stage 2 picks a first column candidate in bank group 0, a
       second that hits r in bank group 1, and as row candidate an aged entry's PRE of X,
       which only had to avoid the first column candidate's bank group. The first column
       candidate fails stage 3 and the second issues RD to X beside the PRE. The RD reaches a
       precharged bank, or the PRE breaks tRTP.
     - High
     - Stage 3 drops a row candidate whose bank is that of the column command it issues, from
       the registered fields, and the other row candidate may take the slot.
     - Scheduler unit second_col_row_bank (no row and column command to one bank in a cycle,
       checked by the testbench)
   * - 42
     - The plan said the masks lack two cycles of commands while the engine exports tFAW
       masks for one and two more ACTs, so a third ACT in three cycles could break tFAW by
       one CK.
     - High as stated in the plan
     - The engine folds the slots it receives into the masks it registers, so only one cycle
       is unseen and at most one own ACT. The plan now says so.
     - Scheduler unit faw_run (ACTs to one rank in three consecutive cycles, tFAW binding on
       the third, every command checked against the testbench model)
   * - 43
     - A second row candidate that must avoid the first one's bank group puts two 64-entry
       picks with their field selects in series, where one is already marginal at 2.08 ns.
     - Medium
     - Two fixed halves of the bank groups. The overall winner and each half's winner are
       picked in parallel from one age matrix, and the second candidate is the other half's
       winner.
     - Linked ``make synth``, issue stage and pick slack
   * - 44
     - Stage 2 picks the next column candidate while stage 3 decides between the two, so it
       can avoid only the first candidate's bank group. When the second issues, the next pick
       can be in its bank group and fail tCCD_L at DDR5-7600.
     - Low
     - The column pick avoids the bank groups of both column candidates in stage 3.
     - ACT-slot and idle-cause tables of the mix tests (top-level perf_mix_7600,
       perf_mix_3200). Scheduler unit col_avoid and row_avoid (the first candidate is never
       held by tCCD_L or tRRD_L)
   * - 45
     - Hits to an open row keep coming from the current batch and tRTP never passes between
       them, so the PRE of an aged entry to another row of that bank never issues.
     - Medium, before the revision
     - Once the aged entry's PRE is picked, no new column command to the old row is picked.
       The design did this already and the plan now states it.
     - Scheduler unit aged_stream (the miss completes within its age cap)


Findings from tests and known issues
------------------------------------

These weaknesses were found by tests, by the regression at drawn seeds or while the units
were changed, not by a review. Each was fixed the same way as a review finding and has its row
here.

.. list-table:: Findings from tests and known issues
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - An Alert sampled while the sequencer owns the subchannel (the speed-change program after
       SRX) gets no RFMab within its window, because the sequencer keeps the maintenance slot
       for the whole program.
     - High
     - An open obligation on an awake rank pre-empts the sequencer at its next instruction or
       quiesce-step boundary. The PRAC manager's RFMab takes the slot, a plain WAIT keeps
       counting, and a WAIT with rank targets (a quiet wait, such as tZQCAL) restarts.
     - Init sequencer unit preempt_r2, preempt_r1 and preempt_alerts. Top-level
       alert_sweep_* across the speed-change, cold-restart, self-refresh and shadow-apply
       sequences at ACT limits 0 and 3
   * - 21
     - The ABO and refresh-debt proofs were bounded (depth 36 and 96), so they proved nothing
       about longer traces.
     - Medium
     - The ABO proof runs with PDR and the refresh proof with k-induction at depth 48, each of
       which decides every reachable state, at two ranks of two banks for the ABO window, with
       the invariants they need proved alongside.
     - make formal, and the planted bugs of dv/formal/broken.sh, each of which makes its proof
       fail (outside CI, see the Verification document)
   * - 22
     - Mutant M44 of the register block (APB setup term) survived, so the register block's
       mutant rows were out of CI.
     - Low
     - M44 is proved equivalent under legal APB timing by the equivalence script of the
       register bench, and the rows run in CI again.
     - Register unit apb_corners. make mutants (M44 equivalent, M45 and M46 killed)
   * - 23
     - A RAS clear was kept as a base subtracted in the register block. After a count
       saturated a clear read zero, and the CE-over interrupt still counted from reset.
     - Medium
     - The clear resets the logger's counts and records, and the CE threshold counts from the
       clear. An error logged in the clear's cycle is counted after it.
     - RAS unit clear, register unit ras_clear, top-level ras_clear
   * - 24
     - Scrub reads carried port 0, so port 0's ACT budget was spent by the scrubber and a
       throttled port 0 held scrub ACTs back.
     - Medium
     - Queue entries of the scrubber carry a scrub marker to the ACT port output, and the
       throttle neither charges nor blocks their ACTs.
     - PRAC unit throttle_scrub, scheduler unit scrub_throttle, top-level throttle_scrub
   * - 25
     - An Alert sampled in the cycle after an SRX, or later within tXS, cannot be answered in
       its window, because tXS is longer than the window at both bins (1159 CK against 684 at
       DDR5-7600, 488 against 288 at DDR5-3200).
     - Medium
     - tXS after an SRX postpones the window like tRFC and tRFM. No command, so no ACT, can
       reach the rank before tXS ends. This changes the same rule as interface finding 2.
     - PRAC unit xs_7600_l2_n2, xs_7600_l0_n1, xs_3200_l3_n4 and xs_3200_l1_n2. Checker
       self-test cases for tXS. Top-level alert_sweep_speed_srx* and alert_sweep_selfref_srx*
   * - 29
     - An Alert obligation reaches its drain on a rank with many open banks that no queued
       request wants. The row candidates and the idle timer close them one PREpb per cycle,
       and a maintenance command waits a cycle after any command to its rank, so the PREab
       waits behind each PREpb. At DDR5-3200 a run of 16 PREpb put the RFMab 2 CK past the
       ABO deadline. With two ranks the drain request names the draining rank only every
       other cycle, so a hold on the request alone lets PREpb through in between.
     - High
     - The PRAC manager registers each rank's drain state as a precharge gate, and a
       timing-safe window sets it on every rank. The issue stage sends no PREpb to a rank
       with its gate set or named by a drain request it is shown.
     - Top-level alert_power_down_s89424057 and alert_refresh_ab_s89424057. PRAC unit
       drain_prepb_7600_r2, drain_prepb_3200_r2 and drain_prepb_small_r2. Assertion
       a_pre_gate. make regress over the Alert tests (README, Regression at drawn seeds)
   * - 30
     - Speed change at DDR5-7600: opportunistic REFs bring rank 0 of subchannel A to the
       pull-in limit of 2 during the drain, and the sequencer's refresh step before SRE still
       gives it a REFab, so refresh is pulled in by 3. The checker's allowance for a REF
       before SRE hid it at the CI seed.
     - High
     - The refresh step skips, in every cycle, a rank whose debt is at the pull-in limit, and
       the subchannel drops a sequencer REFab to such a rank. The refresh engine asserts that
       no REF from any unit takes the debt past the limit outside timing-safe mode.
     - Top-level speed_change_s11408853. Init sequencer unit speed_floor_r2 and
       speed_floor_r1. Refresh unit pre_sre and pre_sre_one_rank. Assertion
       a_no_ref_past_floor
   * - 31
     - The checker let the refresh debt run one tick period plus 64 CK past its limits,
       excused a pull-in past the limit before SRE and checked a shadow apply against the
       smaller of the two timing sets, so a limit could be broken by one REF unseen (row 30).
     - Medium
     - The specification states the tick, the debt and every input's timing exactly
       (Interface, Refresh), and the checker follows them cycle by cycle with no allowance.
       The ACT block after the tick that brings the debt to the postponement limit starts in
       the second cycle after the tick.
     - checker_selftest, with each refresh rule at its boundary and one CK or one REF beyond
       it. Top-level refresh, power and sweep tests at drawn seeds
   * - 32
     - The issue stage's correction reads block masks registered from the timing engine's
       distance table. After a timing-set copy in cycle c the new masks arrive in cycle c + 4,
       so a command in cycle c + 2 would be corrected with the old set.
     - Medium
     - The sequencer keeps the slots through cycle c + 3, so the first command after a copy
       is corrected with the new set. Assertion a_block_settled.
     - Timing unit retime_* (a copy that hands the slots back in c + 2 fires the assertion in
       a copy of the bench). Top-level speed_change, shadow_apply and the handback sweeps
   * - 33
     - A runtime program with a WAIT longer than the postponement limit times tREFI holds
       every REF of its ranks, so ticks are lost.
     - High
     - A REF at the postponement limit on an awake rank pre-empts the program at its next
       instruction boundary, like an open obligation. Inside a quiet wait it goes at the
       boundary after the wait, because a REF inside the wait would restart it.
     - Init sequencer unit preempt_ref_r2, preempt_ref_r1, speed_urgent, apply_urgent and
       cold_rerun_urgent. Top-level seq_refresh
   * - 34
     - An Alert sampled during a RESET instruction gets its RFMab before the devices are
       initialized, so software had to clear prac_en across a cold restart.
     - Medium
     - While the DRAM reset is asserted, the PRAC manager drops every obligation, opens no
       window for an Alert and clears the RAA counts.
     - PRAC unit dram_reset_7600 and dram_reset_small_r1. Init sequencer unit
       reset_alerts_r2 and reset_alerts_r1. Top-level seq_dram_reset
   * - 35
     - A sequencer command written while a sequence runs was dropped with no trace.
     - Low
     - The command sets the sticky status bit IRQ_RAW.seq_rejected, which can raise the
       interrupt.
     - Init sequencer unit reject_apply and reject_speed. Register unit irq. Top-level
       seq_reject
   * - 36
     - A cold-start program waits in a quiet WAIT (tZQCAL) on both subchannels at a
       postponement limit of 1 while Alerts come on subchannel 0 only. Every RFMab restarts
       the wait. Subchannel 1 has no obligation, so its urgent REF waits for the end of the
       wait, which runs past a tREFI, and a tick is lost. With PRAC-1 the yield also ended with
       the obligation, before the REFab to the same rank had waited out tRFM.
     - High
     - While an obligation is open on either subchannel, an urgent REF yields its subchannel
       inside a quiet wait too, and a yield lasts while a REF is urgent on an awake rank of
       that subchannel. The REFab restarts the wait like an RFMab.
     - Top-level seq_refresh. Init sequencer unit preempt_both_r2 and preempt_both_r1
   * - 37
     - seq_refresh at a drawn seed (postponement limit 1, PRAC-2, random Alerts): a
       pre-emption's last RFMab to rank 0 of subchannel 1 closes the obligation as a plain WAIT
       runs out. The next MRW starts at once, and its command to rank 0 waits out tRFM (59
       cycles) on the maintenance slot. An Alert on rank 1 that opens meanwhile misses its
       36-cycle window at DDR5-3200.
     - High
     - An MRW, MRR or MPC instruction starts only once every subchannel it targets has
       settled. Until then an obligation or an urgent REF pre-empts at the boundary as usual.
     - Top-level seq_refresh_s865118656 and seq_refresh at the drawn seeds that failed. Init
       sequencer unit preempt_* and prog_*. Top-level alert_sweep_cold_* and
       alert_sweep_speed_*
   * - 38
     - alert_postponed at a drawn seed: the Alert pin rises in cycle 1022 and the write that
       sets ``prac_en`` has its access phase in cycle 1023, so R = 1024 is the first cycle of
       the new setting. The specification did not say which cycle's ``prac_en`` decides
       whether the Alert obliges, and the testbench expected an obligation that the controller
       does not open.
     - Low
     - The specification states the rule that the PRAC manager keeps: ``prac_en`` is read in
       cycle A + 1, so an Alert obliges only if its edge is in the cycle of the enabling write
       or later. The testbench's model reads ``prac_en`` in R - 1 from the write's access phase.
     - Top-level alert_postponed_s866162604 and alert_postponed at the drawn seeds
   * - 39
     - The issue stage timed alone with its port section misses by 269 ps from ``i_maint`` to
       ``o_issue``. The section writer followed a part's outputs only into other instances, so
       every output that leaves the part's unit (the issue stage's command slots into the PHY
       interface) had no loads and kept the budget of 40%.
     - Medium
     - The section writer also follows a net up through the output port of the unit around
       the part. The sections were written again from the same netlists.
     - The issue stage timed alone with its new section: +323.9 ps on that path. ``make synth``
       fails when a section in the repository differs from the one it writes.
   * - 40
     - ``make pnr UNIT=tmc_prac`` misses setup by 130 ps from ``i_issue`` into the RAA
       counters' need and ACT-block flags. The previous version passed only because its input
       delays were given from the ideal clock edge.
     - Medium
     - tmc_prac_raa compares every bank's count against both thresholds ahead, for each
       command the bank can see, so the command slots only select among registered-input
       compares. The counts and flags are the same in every cycle.
     - Unit bench of tmc_prac (all tests), top-level raa_mode and prac_random_*, ``make synth
       TOP=tmc_prac`` and ``make pnr UNIT=tmc_prac``
   * - 46
     - Under the random mix every port's table of 32 outstanding bursts was full in most
       cycles, AR ready was low on all four ports in 63% of the cycles at DDR5-7600, and the
       read queues held 8 to 31 of their 64 entries, too few to keep the rows of 32 banks
       busy. At 64 bursts the table was still full in three quarters of the cycles, because a
       finished burst kept its entry until every older burst of its port had finished.
     - Medium
     - 64 bursts per port, and a burst's entry is freed when its last R beat leaves. The age
       order for the oldest-burst rule is a doubly linked list per port, and the line ring
       holds 128 lines, so a port's 64 bursts of one line each fit.
     - Reorder-buffer unit table_full and table_full_one_id (64 unfinished bursts with older
       ones finished around a late one), top-level rob_stall, the queue occupancy line of
       perf_mix_7600 and perf_mix_3200
   * - 47
     - A row candidate that failed the stage 3 re-check lost the row slot for that cycle, in
       10% (DDR5-3200) and 8% (DDR5-7600) of the cycles in which tFAW and tRRD_S allowed an
       ACT.
     - Medium
     - A second candidate per slot from the other half of the bank groups (review of the
       second candidate).
     - Scheduler unit second_row_rrd_l, second_row_faw, second_row_ca, second_row_correction,
       second_row_column_bank and second_col. ACT-slot table of perf_mix_7600 and
       perf_mix_3200 (ACTs of the second candidate, stage 3 failures by constraint)
   * - 48
     - An entry was row-ready in the previous cycle while stage 2 gave no row candidate, in 8%
       of the cycles in which tFAW and tRRD_S allowed an ACT, by a probe that did not count a
       candidate still in stage 3 as opening its bank.
     - Low
     - None needed. The ACT-slot table counts a row candidate taken by stage 2 as in flight,
       and then finds no cycle with a row-ready entry and no candidate at either bin, before
       or after the second candidate.
     - ACT-slot table of perf_mix_7600 and perf_mix_3200 (cause "no ACT candidate")
   * - 49
     - A write that clears ``DRAM_RESET`` under traffic lowers the reset pin at once, and a
       command issued in that cycle reaches the pins while the devices are in reset.
     - High
     - The write takes the route of a cold restart: host hold, drain, PDX or SRX, PREab, the
       slots taken and the timers waited out, and only then the pin falls. The subchannel
       grants no maintenance command while its pin is low, and the checker fails any command
       then. Bursts accepted but not yet queued wait for the next cold start.
     - Top-level dram_reset_traffic and dram_reset_traffic_7600_2r, checker_selftest (command
       during and right after a reset pulse), init sequencer unit dreset_r2, dreset_a_r1 and
       dreset_b_alerts
   * - 50
     - A cold-restart program with a DRAM reset and refresh left enabled let the debt run on
       through the reset, so an urgent REF met the program and a tick was lost.
     - Medium
     - While the pin is low the refresh engine holds the subchannel as with refresh disabled,
       so debts and rounds start again from zero when the pin rises.
     - Refresh unit dram_reset and dram_reset_refsb, top-level dram_reset_restart
   * - 51
     - The sequencer cleared a request's target when it saw its own command in the current
       cycle, a term that only its unit bench needed, because that bench drove the slots
       without the subchannel's register.
     - Low
     - The unit bench models the subchannel's request, slot and acknowledge registers, and
       the term is gone.
     - Init sequencer unit bench (every test)
   * - 52
     - The PHY model's check for an RFMab without obligation read ``prac_en`` in the cycle of
       the RFMab, while the obligation rule reads it in the cycle after the Alert edge, so a
       ``prac_en`` write between the two could make them disagree.
     - Low
     - The check reads ``prac_en`` of the cycle before the RFMab, the cycle that the
       obligation rule uses.
     - checker_selftest (the four cases at a ``prac_en`` write), top-level
       alert_postponed_s866162604
   * - 53
     - ras_log_x4 at a drawn seed: the correctable and the uncorrectable lines of the test were
       drawn independently and shared a line. Its second write was still queued when the
       testbench put the uncorrectable error on the device's copy, landed over it, and the read
       returned OKAY where the model expected SLVERR.
     - Low (testbench)
     - The lines that a test damages are distinct.
     - Top-level ras_log_x4_s360734326 and the ECC, RAS and scrub tests
   * - 54
     - After a DRAM reset through the register the sequencer parks until the next
       ``cold_start``, but refresh ran again from zero debt as soon as the pin rose. A parked
       sequencer lets no command out, so a wait of more than the postponement limit before the
       ``cold_start`` left a REF urgent and lost a tick. Enabling refresh before the first
       ``cold_start`` had the same effect.
     - Medium
     - The refresh engine holds a subchannel as with refresh disabled while its pin is low or
       the sequencer is parked, so refresh starts with the cold-start program. The sequencer
       exports a registered park flag, and the subchannel asserts that no command leaves while
       it is set.
     - Refresh unit park_long, park_refsb and park_one_rank, init sequencer unit dreset_long,
       top-level dram_reset_late_cold_start (3200 and 7600 two-rank) and bringup_refresh_early,
       checker_selftest (six park cases)
   * - 55
     - In RAA mode the checker tied no RFMab to the RAA counts, so a controller that kept its
       counts through a DRAM reset or let a REFsb lower every bank of a rank would have passed
       every test.
     - Medium (testbench)
     - The checker fails an RFMab to a rank with no open obligation unless a bank of that rank
       is at or above ``RAA_IMT``, or was within the last 40 CK, and the device model caps its
       counts at 2047 as the specification does.
     - Top-level raa_same_bank_refresh (3200 and 7600 two-rank), raa_dram_reset,
       raa_dram_reset_restart, checker_selftest (five RAA cases)
   * - 56
     - The read and write queues carried their own copies of the class select and of the
       per-entry bank and bank-group compares against the stage 3 candidates, so a fix to one
       could miss the other.
     - Low
     - One class select in ``tmc_sched_pkg`` and one per-entry compare module
       (``tmc_sched_entry_avoid``) serve both queues. Each changed module was proved equivalent
       to its previous version with Yosys at full size. Mutant M69, which now reaches both
       queues, is killed by a new directed test.
     - ``dv/unit/sched/equiv_dedupe.sh``, scheduler unit col_avoid_first, the scheduler bench
   * - 57
     - A second Alert before the rank's first RFMab restarted the ACT count and moved the
       deadline to the later window, so the first Alert's limits no longer held.
     - High
     - Until the first RFMab the earliest waiting Alert's ACT count and deadline stay in
       force, and every cut-off compares both deadlines.
     - PRAC unit second_alert_*, top-level second_alert_window, ABO proof (reference per
       Alert)
   * - 58
     - A third Alert recomputed the hold of a started sequence from a flag that the second one
       had cleared, so ACTs reached the rank between the RFMab of the reloaded count.
     - High
     - The hold stays set through every further reload until the count is served.
     - PRAC unit third_alert_*, top-level third_alert_hold
   * - 59
     - With a device whose tRAS exceeds tRCD + tRTP, an RDA put its internal precharge before
       ACT + tRAS, and a WRA could do the same.
     - High
     - Stage 3 keeps per bank the CK from which the internal precharge of an RDA and of a WRA
       meets tRAS, and sends RD or WR before it. Under the closed and adaptive policies such a
       row is then closed by the idle precharge once no queued request hits it.
     - Scheduler unit ap_tras_rd, ap_tras_wr, close_left_rd, close_left_wr,
       close_left_adaptive, top-level rda_tras_3200 and wra_tras
   * - 60
     - An obligation served at a timing-safe point ended the point's sequence before its
       REFab, the window closed, and one REFab at the next point served both. The settings
       of a point were read live, so a PRAC_CTRL write inside a sequence gave a REFab per slot.
     - High
     - The cadence counts the commands each rank still owes, keeps the window closed until
       they have issued and takes its settings per point at ``P_k - 3``.
     - PRAC unit ts_point_*, top-level ts_ref_after_obligation, ts_ctrl_rewrite_off and
       ts_ctrl_rewrite_count
   * - 61
     - With staggered dense refresh on the two subchannels, some tRFC ran in every cycle, and an
       MRW that needed both settled in one cycle never started.
     - High (hang)
     - An MRW, MRR or MPC starts on each subchannel once that subchannel is settled and has no
       urgent REF, and a subchannel whose part waits is yielded as at a boundary.
     - Init sequencer unit stagger_r1 and stagger_r2, top-level program_refresh_dense
   * - 62
     - With ``THR_BUDGET`` 0 an ACT picked in the last cycle of an interval reached the slots in
       the first cycle of the throttled one.
     - Medium
     - The throttle decision is registered two cycles before the interval, and the gates seen in
       a cycle are those of the next slot cycle.
     - PRAC unit throttle_edge_b0, throttle_edge_b1, throttle_edge_b1_i1, top-level
       throttle_budget_zero
   * - 63
     - The PREab that the issue stage put in front of a draining request did not load the
       maintenance repeat guard, so the step's own PREab followed two cycles later.
     - Medium
     - Every maintenance command that stage 3 emits loads the guard.
     - Scheduler unit maint_repeat, top-level maint_repeat_shadow, checker rule
   * - 64
     - The power sequencer entered power-down on a rank that had just ticked to a debt of 1.
     - Medium
     - The refresh engine raises a registered flag from before each tick, and no PDE is decided
       while the debt is above zero or the flag is set.
     - Init sequencer unit power_debt, refresh unit tick_near_hot, top-level pde_debt, refresh
       proof with the power unit
   * - 65
     - Write batches ran two WR past ``BATCH.max`` and past the low watermark, because picks
       already in the pipeline issued after the counts said the batch had ended.
     - Medium
     - A WR at stage 3 issues only while its batch has room under both limits.
     - Scheduler unit batch_max_exact and batch_lwm_exact, top-level batch_max_exact and
       batch_low_watermark
   * - 66
     - In timing-safe mode the power sequencer entered power-down or self-refresh inside a
       window, the init sequencer issued program commands there, and a quiesce REFab or an SRX
       just before a window kept the rank busy at its cadence slot.
     - High
     - The PRAC manager gives the sequencer its windows ahead of the lead. Programs and quiesce
       steps pause for them and yield the subchannel to the cadence, the quiesce issues no REFab
       in this mode, and an SRX goes out only in cycles ``P_k - 3`` and ``P_k - 2`` of a point.
     - Init sequencer unit ts_r1, ts_r2, ts_alerts and ts_srx, top-level ts_power_window,
       ts_power_window_s11, ts_program_window and ts_speed_window
   * - 67
     - The ABO proof's reference and the top-level checker restarted a window on a second
       Alert as the design did, the refresh proof assumed a power-down rule the design did not
       have, a coverage waiver called a reachable clamp unreachable, and the known-issue list
       forgave any failure of a listed test.
     - Medium (verification)
     - The reference and the checker keep each Alert's own window, the refresh proof takes
       power-down entry from the power unit, the clamp is reached in timing-safe mode, and a
       listed test is known only with its listed message.
     - ``dv/formal/broken.sh`` (second-Alert rows), checker_selftest, refresh unit
       ts_mode_lost, ``dv/run_tests.sh``
   * - 68
     - The port budgets of the layouts let a path between two whole units take 120% of the
       period and gave both sides of a part boundary the same slack, and sign-off judged two of
       the four corner checks.
     - Medium
     - Every layout target gets a section from the linked design that splits each path's
       period in proportion to its linked delays with a wire allowance, and sign-off judges
       setup and hold at both corners.
     - ``make synth`` (boundary check), ``make pnr``
   * - 69
     - A write of ``PRAC_CTRL.act_limit`` inside an open ABO window changed that window's
       limit: a lowered limit fired the manager's own assertions on an ACT that the gate had
       already let through, and a raised one let ACTs into a window that opened at limit 0.
     - High
     - Each window keeps the ACT limit and RFM count read in cycle A + 1, and a count kept for
       several Alerts is held to the smallest of their limits. Gates and assertions use the
       kept values.
     - PRAC unit ctrl_lower_*, ctrl_raise_*, ctrl_count_*, ctrl_ts_off_*, top-level
       abo_limit_lowered, abo_limit_raised, abo_limit_ts_end, abo_count_change, the ABO proof
       with both fields free in every cycle
   * - 70
     - Host reads held by the throttle filled the read queue for a whole interval, and a scrub
       read needed a free entry in a cycle without a host insert, so the scrubber stopped. The
       write-back had the same shape in the write queue.
     - High
     - One entry of each queue is kept for the scrubber. A scrub read goes in whenever no host
       read is inserted, and a scrub write-back takes the cycle after its offer, in which the
       write queue takes no host write.
     - Scheduler unit scrub_full_rd, scrub_full_wr, scrub_busy_rd, scrub_busy_wr, top-level
       scrub_throttle, scrub_throttle_writeback
   * - 71
     - The port sections took half of the wire allowance out of a registered output's own
       delay, which an unplaced netlist underestimates, and found 2 of the 39 ports of tmc_prac
       that lie on paths through it, so its registered outputs missed their budgets after
       layout by up to 77 ps and its through paths by up to 110 ps.
     - Medium
     - No output is budgeted less than 140 ps, the inputs wired from it and the through
       outputs behind them move as far, and through ports come from each target's own netlist.
       Inputs behind the glue of a wiring level are not moved (README, Known issues).
     - ``make synth`` (boundary check), ``make pnr UNIT=tmc_prac``
   * - 72
     - The glue of the wiring levels (tmc_top, tmc_subch, tmc_sched, tmc_phy_if, tmc_rob) was
       in no layout target, ``make pnr`` took one named unit only, and a layout did not check
       its clock or that every port has a minimum and a maximum delay.
     - Medium
     - ``make pnr`` lays out every target and the glue of each level, which ``syn/glue.py``
       cuts from the level's netlist and ``make synth`` gives a section of its own. A layout
       fails on a clock other than 2,080 ps or a port without both delays, and the summary
       fails on any target that misses or did not finish.
     - ``make synth``, ``make pnr`` (README, Layout)
   * - 73
     - The PRAC manager's request passed through tmc_refresh to the maintenance pick and the
       issue stage, a path through a third layout target whose linked slack (157.1 ps) was less
       than the two wire allowances it crossed.
     - Medium
     - The maintenance arbiter sits in tmc_subch, and the refresh engine sends its registered
       request.
     - Refresh unit bench (all tests), top-level tests, ``make pnr UNIT=tmc_refresh``
   * - 74
     - The top-level write-batch check failed at 12 drawn seeds where the design follows the
       Scheduling rules. It counted two batches as one run where an RD of a line with both a
       partial write and a host read waiting was taken for a fill read, or fill reads bridged a
       16-cycle gap, and it applied the low watermark to batches started by a give-way.
     - Low
     - Runs split wherever a batch may start, an RD of such a line counts as either, and the
       low watermark applies only while every start was by watermark. The check is weaker
       for it (README, Known issues).
     - checker_selftest, the listed test@seed runs and 20 drawn seeds of forward_batch,
       ts_ctrl_rewrite_off and ts_ref_after_obligation
