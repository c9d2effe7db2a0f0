Design
======

Thielsen-DMC is built around two identical subchannel slices that share a host front end, a
reorder buffer and the register block. A 64-byte line is one BL16 burst on one subchannel (16
beats of 40 bits, 512 data and 128 check bits), and each subchannel can move one burst per
controller cycle. The host side therefore has to move two lines per cycle, which is exactly
four 256-bit ports at one beat per cycle each. Everything runs on one 480 MHz clock, one eighth
of CK, with one synchronous reset.

::

   AXI0..3 --> tmc_axi_port x4 --> tmc_host_arb --+--> subchannel A --> PHY A
   (256 b)     split, map,         one read and   |    tmc_sched (RQ 64, WQ 32)
               lookups, W lines    one write      |    tmc_wbuf, tmc_timing, tmc_phy_if
                                   insert per     |    tmc_ecc_enc, tmc_ecc_dec
                                   subchannel     +--> subchannel B --> PHY B
   R <-- tmc_rob (one 128-line bank per subchannel) <-- read returns of A and B
   APB --> tmc_regs --> every unit


============================= ======================= =========================================
Unit                          Modules                 Job
============================= ======================= =========================================
Host front end                tmc_axi_port,           AXI4 slave, burst split, address map,
                              tmc_host_arb            lookups, W line assembly, B, insert
                                                      arbitration
Queues and scheduler          tmc_sched, tmc_wbuf     64 read and 32 write entries, three-stage
                                                      pick, batching, forwarding, merging, RMW
Timing engine                 tmc_timing              Every DDR5 constraint as phase masks
PHY interface                 tmc_phy_if              Slots, write data placement, read
                                                      tracking, Alert sampling, timeout fence
ECC                           tmc_ecc_enc,            RS(10,8) encode and decode, x4 and x8
                              tmc_ecc_dec
Read return                   tmc_rob                 Reorder buffer and per-ID R bursts
Registers                     tmc_regs,               APB4, register images, timing sets,
                              tmc_regs_map            interrupts
Subchannel and top            tmc_subch, tmc_top      Wiring
Refresh                       tmc_refresh,            REFab and REFsb, postpone and pull-in,
                              tmc_maint_arb           maintenance arbitration
PRAC manager                  tmc_prac                ABO obligations, cadence, RAA, throttling
RAS                           tmc_ras, tmc_ras_log,   Error counters and records, patrol
                              tmc_ras_scrub           scrubber
Init and power                tmc_init_seq,           Init program, power-down, self-refresh,
                              tmc_init_seq_power      speed-bin change, shadow apply
============================= ======================= =========================================

Shared types and widths live in ``tmc_pkg``. RAMs, synchronizers, FIFOs and the age matrix sit
behind the wrappers ``tmc_ram_1r1w``, ``tmc_sync``, ``tmc_fifo`` and ``tmc_age_matrix``.
Every layout target must stay under about 60,000 cells. Units past that size are laid out by
their parts (the README lists the targets), which is also why the write buffer is a module of
its own.


Host front end
--------------

Each port (``tmc_axi_port``) turns AXI bursts into 64-byte line requests and offers one read
and one write line per cycle to ``tmc_host_arb``. An accepted AR or AW burst waits in a
two-entry queue, and its line count and response are decoded on the way in. At the head of
the AR queue a burst first pushes its descriptor to the reorder buffer and then hands one line
per cycle to the offer register in the order its beats first touch them. A WRAP burst
therefore starts at the line of its start address and wraps inside its container. The next burst's descriptor follows in the cycle after
the last line has moved, so back-to-back single-line bursts still give one line per cycle.

W beats go straight into the tail of a two-entry line queue with their byte enables, limited
to the active lanes of narrow and unaligned beats. A line is closed when the next beat of the
burst falls into another line, or with the last beat, and only then is it offered. A
multi-line WRAP that starts in the middle of a line comes back to that line with its last
beats. Its first piece is held in a park buffer of one line per port and joins the last
beats as they enter the queue, so the line is requested once, with the last beat. Two
requests would let a WR or a forward take the line between them, and a read would see half
of the write. A line in which no byte is enabled is not requested. The B response is queued when
the last line of the burst is granted, so B leaves in AW order, and W is taken only after its
AW.

Lookups
~~~~~~~

The offer register holds the mapped line together with its lookups against the registered
state of both subchannels: the pending write entry that holds the line (``wq_hit``,
``wq_idx``) and whether the target bank has the line's row open (``row_hit``). While a request
waits we redo the lookups every cycle, so the arbiter always sees them against the previous
cycle's tables. A write grant arrives late in the cycle, because it waits for the write
queue's ready, so the write side looks up the held line (with its stored map) and the next
line in parallel and lets the grant pick one. A read grant comes from the arbiter's registers
early in the cycle, so the read side chooses between the held and the next line first and
looks up only that one. With no backpressure a line is offered two cycles after its AR
handshake. Moving the lookups here keeps the insert stage short enough for 2.08 ns.

Address map
~~~~~~~~~~~

Every subchannel, rank, bank-group, bank, row and column bit is taken from the line address
bit named by its select register, and a select of 34 or more gives 0. The subchannel,
bank-group and bank bits are then XORed with the parity of the line address under their
masks. As an example, take the subchannel from bit 0, the column from bits 7:1, the bank from
bits 9:8, the bank group from bits 12:10 and the row from bits 30:13, with the bank group
hashed with bits 15:13, the bank with bits 17:16 and the subchannel with bits 14:13. Address
0xA970C0 is line 0x2A5C3 and maps to subchannel 0, bank group 4, bank 3, row 0x15 and column
0x61. Unused rank and bank-group bits get a select of 34 or more and an empty mask.

Errors
~~~~~~

A burst that is FIXED, of the reserved type, wider than 32 bytes per beat, a WRAP with a bad
length or start, or an INCR touching more than 64 lines (possible only across 4 KB) is
answered SLVERR. Any other burst with a line at or above the capacity is answered DECERR.
Either way the burst makes no memory access. Its W beats are taken and dropped, and a read
descriptor carries the response, so the reorder buffer answers it with ``len + 1`` zero beats
in its place.

Arbitration
~~~~~~~~~~~

Per subchannel, ``tmc_host_arb`` inserts at most one read and one write per cycle. The highest
QoS class among the candidates wins, and within a class a pointer per class rotates among the
ports. We make the pick one cycle ahead and register only the winning port, so in the insert
cycle the arbiter is a 4-to-1 select of the port offer registers and the scheduler's insert
stage has the whole cycle. The lookups in the offer register are therefore still against the
previous cycle's tables when the line is inserted.

A read is a candidate only with ``i_rq_ready``, a free reorder slot and the port's quota. These
are checked again in the insert cycle, and a winner that no longer has them is dropped and
competes again. A read insert raises ``o_rob_alloc`` and carries the offered slot. A write is
presented and granted only if ``i_wr_ins_ready`` accepts it. A port whose request is being
presented is not a candidate for the next cycle, because a grant replaces its offer, so each
port inserts at most every other cycle in each direction. That matches its AXI rate of one
256-bit beat per cycle, which is half a line. A picked write that is refused still moved its
class pointer, so another port is tried next. While ``i_hold`` is high nothing is inserted or
granted and the requests wait at their ports.


Queues and scheduler
--------------------

Each subchannel has a read queue of 64 entries and a write queue of 32 (``tmc_sched_rq``,
``tmc_sched_wq``). An entry holds the decoded address, the source port, the QoS class, an age
stamp and a row-hit bit. A read entry carries its reorder-buffer slot, and write entry e owns
line e of the write buffer. The row-hit bits follow a broadcast of every command that opens or
closes a row (ACT, PREpb, PREab, RDA, WRA, REFab, REFsb and RFMab), registered one cycle after
issue. The bits are therefore one cycle stale, and stage 3 covers that with its own check.

The age stamp is the cycle at which the entry passes ``AGE_CAP``, taken from a free-running
16-bit counter at insert. An entry becomes aged when the counter equals its stamp and stays
aged, so it is aged exactly ``AGE_CAP`` cycles after its insert, as with a down-counter. The
open-page idle timers and the per-bank write recovery of the issue stage work the same way.

Insert
~~~~~~

The insert stage trusts the port's lookup only after checking it. A port looks its line up in
the table of the previous cycle, and an entry is never reallocated while it stays valid, so a
hit is good exactly when the named entry is still valid and unissued. The read queue checks
the entry's pending bit. The write queue, whose ready goes back to the arbiter in the same
cycle, checks only that the entry's WR did not issue in the previous cycle, by comparing the
offered index with the registered index of that WR. Neither compares the line again (a
simulation assertion still does). A miss is checked against the write inserted in the
previous cycle, which is the only change the port's table could not show yet. ``row_hit`` is
corrected the same way with the last broadcast.

A read with a valid hit is tied to that write entry and will be forwarded. A write to the same
line inserted in the same cycle is found one cycle later, from registers, because the write's
own insert decision arrives too late in the cycle for the read. The read entry is then tied in
the cycle after its insert, and stage 1 already treats it as tied in that cycle. If the read
went to stage 3 through the idle bypass, stage 3 drops it and it comes back as a forward. If
the tied entry issues its WR, the tie is cleared and the read becomes an ordinary DRAM read,
which DRAM command order places after the write.

A write with a valid hit merges into the entry by byte mask, unless stage 2 has picked the
entry, which we see by comparing the index with the two stage 3 candidates. In that case
``o_wr_ins_ready`` stays low and the write waits at insert until stage 3 has decided. A write
without a hit takes a free entry.

One entry of each queue is kept for the patrol scrubber. A host read is inserted only while
two read-queue entries are free, and a host write needs two free write-queue entries to take a
new one (a merge needs none), so host requests hold at most 63 read and 31 write entries. Both
tests come from registers. They count the entries after the previous cycle's insert and leave
out the entries freed in that cycle. Without the kept entry, host requests held by the
ACT throttle could fill a queue for a whole interval and shut out the scrubber, whose ACTs the
throttle exempts. Stage 1 leaves the port gate out for scrub entries, so a scrub entry is
picked while every host entry waits for its port's budget.

A scrub read is taken in any cycle in which a read-queue entry is free and no host read is
inserted, even while a host read waits at insert. The host's ready is a register, so this
costs one gate.

A scrub write-back is never merged. Its line is compared with all 32 entries in the cycle it is
first offered and the result is registered, so the write-back is answered in the next cycle.
While an entry is free, that cycle is the write-back's turn, in which ``o_wr_ins_ready`` is low
and the write-back is taken whatever the host offers. We do not let the write-back wait for the
host instead, because whether a host write goes in depends on its merge lookup, which settles
late in the cycle, and that lookup would then sit in front of the write buffer's insert select.
The turn comes from registers only, so the host's ready has no path from the scrubber. The
write-back is dropped if any valid entry then holds the line, counting a write inserted in
between, and otherwise takes a free entry. A host write to the line that waited in the turn goes
in a cycle later and merges into the write-back's entry, so the host data still wins.

Pick pipeline
~~~~~~~~~~~~~

Commands are chosen by a three-stage pipeline.

1. **Ready.** Stage 1 registers, per entry, whether a column or a row command could issue
   within two cycles, from the entry state and the timing engine's ``*_soon`` vectors.
2. **Pick.** Stage 2 takes the highest non-empty class and picks its oldest entry with an age
   matrix. The classes, highest first, are entries past the age cap, QoS class 3, row-hit
   column commands and row commands (ACT or PRE). Column candidates come only from the queue
   of the current batch, while row commands serve either queue. We register two candidates
   per slot (see `Second candidate`_) and mask all four entries from stage 2 until stage 3
   has decided. The bank of each possible candidate (read queue, write queue, bypass) is
   decoded to one-hot before the choice between them, and the chosen one-hots are registered
   with the candidates.
3. **Issue.** Stage 3 ANDs each registered bank select with the timing masks, so the masks
   of a candidate's bank come out of a 64-way AND-OR. It checks the live bank table and
   takes the first legal phase for the column slot. The row slot goes to a maintenance
   request, a row candidate or an idle precharge, at the first phase that does not overlap
   the column command on the CA bus. For each of these we work out that phase for all eight
   column phases and for no column command, next to the column's own choice, which then
   selects one. Only the valid bits of the two slots wait for these decisions, because the
   other fields of an empty slot have no meaning (Interface document, section PHY command
   slots). A candidate that neither it nor its second can replace is dropped and picked
   again later. The masks lack the commands of the previous cycle, which stage 3 covers
   itself (see `Registered slots`_).

Within the column class, stage 2 prefers entries outside the bank groups of both column
candidates in stage 3, since either of them may issue, so tCCD_S applies rather than tCCD_L.
Within the row class it prefers entries outside the bank groups of both row candidates in
stage 3, which tRRD_L would hold back.

Both queues share this logic. The class select and the class of a candidate set are functions
of ``tmc_sched_pkg`` (``class_select``, ``class_of``) at the read queue's width, and the write
queue passes its vectors zero-extended. Each entry of either queue has a
``tmc_sched_entry_avoid``, which compares the entry's bank and bank group with the stage 3
candidates and the avoided bank groups.

Second candidate
~~~~~~~~~~~~~~~~

A candidate that fails stage 3 costs its slot, and at DDR5-3200 tFAW allows one ACT per
cycle, which is what a random mix needs, so an empty row slot is lost bandwidth. Stage 2
therefore registers a second candidate per slot, and stage 3 issues the first of the two
that passes.

The bank groups are split into two fixed halves by bank-group bit 0 (even and odd groups,
in either rank). For each slot the age matrix takes three requests side by side: the class
select over all candidates, and the same class select over the candidates of each half. The
overall winner lies in one half and is also that half's winner, because that half holds an
entry of the winning class. The first candidate is that half's winner, and the second is the
other half's winner, which may come from a lower class. So the two are never the same entry
or bank group, and no pick waits for another. We do the field select only for the two half
winners and swap them by one bit, the half of the overall winner. The first row candidate's
class, which chooses between the two queues' row candidates, is the overall class, so it does
not wait for the age matrix. Both candidates of a slot come from the same queue, and a
bypassed read has no second.

In stage 3 both candidates of a slot are checked side by side, each with its own bank
select, correction and bank state, and a 2-to-1 select by the first one's result follows.
For example, stage 3 holds a RD to bank group 2 whose tCCD_L has not run out after the
previous cycle's RD to that group, and a second RD to bank group 5. The first has no legal
phase, so the second issues in this cycle rather than leaving the column slot empty.

A few rules follow the candidate that issued:

* A row candidate to the bank of the column command issued in the same cycle is dropped, and
  the other row candidate can take the slot. The bank compares between every row and column
  candidate are made on the registered fields, beside the column re-check.
* The column command's phase sets the CA window of the row slot. A first candidate without a
  phase leaves its bits clear, so only the second one's bits wait for the first's result.
* The write-buffer read, the forward credit, the tie and the entry that completes
  (``o_col_done``) are those of the issued column candidate. The port and scrub bits of an
  ACT, the queue that claims the bank and the close of an aged row are those of the issued
  row candidate. Our own ACT is counted against tFAW, the PRAC ACT limit and the port's
  budget from the registered slots, so it counts once whichever candidate issued it.
* The candidate that did not issue needs no release. The in-flight mask lasts exactly the
  cycle in stage 3, so the entry is back in stage 1 and 2 in the next cycle, and merges into
  a write entry wait while any of the four candidates holds it.
* Each row candidate sets its own blocked bit when its PRE is refused for waiting hits.

Only one column command fits per cycle, because two bursts cannot share eight CK. A read
inserted while stage 2 has no column candidate goes straight to stage 3, so an idle page hit
reaches the PHY slots two cycles after its insert.

A PRE is held while a row hit of either queue still waits for the open row, because a row
closed under a waiting hit costs a second ACT, and tFAW makes ACTs the scarce resource of a
random mix. The hit bits lag one ACT by two cycles, so each bank also has a claim bit, set by
the ACT and cleared by the first column command to the bank. A claimed bank gets no PRE and
no row candidate in stage 1, except for an entry past the age cap. Stage 1 and stage 2 also
keep back the entries of the banks that the two stage 3 candidates work on in this cycle,
since the bank table they read does not show those commands yet. Without this a miss picked right behind an ACT to its bank would
reach stage 3, find the row just opened and waste the row slot.

The exception is an entry past the age cap (with no aged hit waiting). It may close the row,
and from then on no new column command is picked for the old row, so tRTP or tWR runs out and
the PRE issues. Without this rule a steady stream of hits to row A would hold off a miss to
row B of the same bank forever. A claimed row is no exception. Rows opened ahead for the
writes stay claimed until a write batch runs, and a read batch with a read past the age cap
never gives way, so an aged read that misses on such a row would otherwise wait until the
writes pass the age cap as well. We let it fire only once per ``AGE_CAP.cycles / 16`` cycles,
because under a deep backlog many entries pass the age cap together, and closing rows for
each of them in turn wastes an ACT per close and makes the backlog worse.

The age matrix keeps one flop per pair of entries. Row i holds the pairs of entry i with the
higher indices, so an entry is blocked by an older requester above it through its own row and
by an older requester below it through that requester's row.

Stage 2 of the read queue is a module of its own, ``tmc_sched_rq_pick``, because the queue
with its pick is over the 60,000 cells of a layout target. The queue sends it the stage 1 bits,
the class bits and the entry fields, which come from registers or a few gates behind them, and
the entry of each insert. The
pick does the class select, the age matrix and the field select, and it returns the two
candidates and the picked entries, which the queue marks in flight. The whole stage 2 path of
the read queue therefore lies inside one target. The write queue keeps its smaller pick
inside. The scheduler's layout targets are the read queue, its pick, the write queue and the
issue stage (``tmc_sched_issue``), and ``tmc_sched`` itself keeps the batch state and the
choice between the queues' candidates.

An RMW candidate whose entry took a merge in its pick cycle is dropped in stage 3, and an
entry merged in the previous cycle is not picked for RMW, because the merge may have
completed the mask before ``o_full`` shows it.

Registered slots
~~~~~~~~~~~~~~~~

The two slots leave stage 3 without a register and go straight into the PHY interface's slot
register, so the idle page-hit read gains no cycle. Every other unit (timing engine, PRAC
manager, refresh engine, sequencer, and the status and power logic of ``tmc_top``) takes the
slots from that register, a cycle after they issue. No logic of another unit follows stage 3
in the same cycle. Stage 3 therefore covers the one cycle that its inputs have not seen, from
its own registered copy of the previous cycle's slots:

* **Timing.** ``tmc_sched_corr`` forms, for one bank, the phases each command may take in this
  cycle after the previous cycle's commands. The phases come from block masks that
  ``tmc_sched_corr_table`` registers, one 8-bit mask per delay and issue phase, worked out from
  the engine's delay table less one cycle (``o_delay_next``). A command at phase p of the
  previous cycle selects the masks of phase p, so the correction is an 8-to-1 select of
  registers. It covers tCCD_S/L/L_WR, tWTR_S/L, tRTW, the rank-switch
  distances, tRRD_S/L, tRCD, tRAS, tRTP, write recovery, tRP, tRC, the auto-precharge delays,
  the data bus after an MRR, and the CA spill of a two-CK command at phase 7. For tFAW the
  engine exports per rank the ACT phases for one more ACT (``o_faw_next_mask``), which replace
  its own tFAW term when the previous cycle had an ACT to that rank. A row-slot command other
  than ACT and PREpb closes its rank for a cycle, because only the engine knows what it did
  there. A maintenance command waits a cycle after any command to its rank, so the sleep,
  refresh and quiet rules never need a correction. There are six instances, for the two
  column candidates, the two row candidates, the idle bank and the maintenance rank, and
  they share one table. The masks all come from registers, so the correction is ready early in the cycle.
  The table also registers, per delay and issue phase, whether the next command can still
  issue within two cycles, and ``tmc_sched_soon`` applies those flags to the ``*_soon``
  vectors of every bank for stage 1, with ``o_faw_next_soon`` for tFAW.
  The table lags the engine's delay table by a cycle, which matters only after a change of
  the active timing set (see `Timing set change`_).
* **ACT gates.** The PRAC manager gives each ACT gate twice, as it stands and after one more
  ACT (``act_block_next``, ``bank_act_block_next``, ``port_act_block_next``). Stage 3 takes
  the second where its own ACT of the previous cycle went to that rank, bank or port, so the
  ACT limit of an Alert window (0 to 3), the RAA maximum and the throttle budget stay exact.
* **Maintenance.** The refresh engine and the PRAC manager present registered requests, and
  the sequencer's request, which it decides from the queue state of the same cycle, is
  registered in ``tmc_subch``. A source sees its grant in the slots a cycle after it issues,
  so a granted request can still be presented for one cycle (refresh, PRAC) or two
  (sequencer). Stage 3 does not grant the same command to the same rank again in the two
  cycles after a grant (no second REFab inside tRFC, no extra RFMab, no repeated MRW). The
  PREab that stage 3 puts in front of a drained request is recorded the same way, so a PREab
  request to that rank waits two cycles behind it. The sequencer's acknowledge is registered
  on its way back.
* **Late drops.** A PDE is dropped when its rank had a queued entry or an insert in the
  previous cycle (``pending_r`` in ``tmc_sched``, a registered superset of the queued ranks),
  or when an obligation is open. An SRE is dropped while the registered Alert is high or an
  obligation is open, and ``tmc_top`` holds the clock-change request low under the same
  condition. The sequencer's PDE, SRE and REFab also step aside for an obligation that opened
  after the request was registered, and its REFab steps aside for a rank whose debt is at the
  pull-in limit.

Take tCCD_L = 19 CK at DDR5-7600, a RD to bank group 0 at phase 3 of cycle t and a RD
candidate to bank group 0 in cycle t+1. The engine has not seen the first RD, so its masks
allow every phase. The correction counts ``3 + 19 - 8 = 14`` CK from phase 0 of t+1, past
its last phase, so the mask is zero in t+1. In t+2 the engine has seen the RD and its timer reload of
``3 + 19 - 16 = 6`` gives ``1100_0000`` (phases 6 and 7), which is CK 8t + 22, the first RD
plus tCCD_L.

The PRAC manager sees the commands that are on the PHY, so its window opens in cycle R with
the commands issued in R - 1. Its gates and its request are used a cycle after the commands
they were formed from were on the pins, so the ACT and column cut-offs start 8 CK earlier.
The PREab of a drain also waits a cycle after the last command to its rank, which takes the
cycle to spare in the cut-off margin, and the drain starts 16 CK earlier. A REFab is
held back for two cycles from the Alert edge, until the PRAC request can reach stage 3,
because a REFab inside a new window would keep the rank busy for tRFC past the deadline. In
timing-safe mode the rank asked in the previous cycle is skipped by the cadence, so the next
rank takes its own slot cycle while the first one's command is on its way back.

Batching and page policy
~~~~~~~~~~~~~~~~~~~~~~~~

Writes are issued in batches. A batch starts when the write queue reaches ``WQ_WM.high``, when
writes are queued and no reads are, or when a write passes the age cap. It ends at
``WQ_WM.low``, when a read passes the age cap, or after ``BATCH.max`` WR commands. After a
batch the high watermark starts a new one only once ``BATCH.max`` reads have issued, so neither
queue can starve the other.

These rules alone lose much of the random mix. With the PRAC-lengthened tRP a bank stays busy
for CWL + 8 + tWR + tRP after a WRA, about 40 cycles at DDR5-7600, while 24 queued writes cover
only about 17 of the 32 banks. The tail of a write batch then waits for banks that the batch
has just closed. We therefore let a batch give way as soon as none of its entries is ready soon
while an entry of the other queue is. Ready soon is a third registered bit per entry, formed in
stage 1 beside the column and row bits: the entry's column command, or its ACT to a closed
bank, could issue within two cycles with every gate of stage 1 applied (bank and rank timing,
row state, the port's ACT budget, the PRAC ACT block and cut-offs, the refresh ACT block, and
the pending fill of a partial entry). It leaves out only the caps on rows opened ahead, which
depend on the direction, so a write that would be held by the cap for the next batch still
counts as ready for its own. An entry in stage 3 keeps its bit, so a candidate that fails its
re-check does not make its queue look empty for a cycle. The rule is an OR over the 64 or 32
registered bits of each queue and adds nothing behind stage 3.

The bits must show one consistent cycle, or a batch gives way to a request that cannot issue.
The engine's ``*_soon`` vectors lack the commands of the previous cycle, while the bank table
already shows them, so without a correction a bank precharged in cycle t looks closed and
ready for an ACT in stage 1 of t + 1, although tRP has just started. ``tmc_sched_soon``
clears, for every bank, the soon bits that the previous cycle's commands rule out, with the
same rules as the mask correction (see `Registered slots`_). The command that stage 3 issues
in the cycle in which stage 1 forms the bits is not in them either. A write batch whose last
ready WR issues in cycle t would see its own queue empty in t + 1, and the reads that this WR
has just put behind tWTR still ready, so a batch does not give way in the cycle after a column
command of its own. A read tied to a queued write has no bit at all, because its forward puts
nothing on the slots. A forward is not counted as the batch's column command or as an issued
read either.

The batch counts follow the issued column commands, while stage 3 already holds the
candidates picked in the previous cycle. A WR there issues only while the batch still has room
by ``BATCH.max`` and the low watermark, and none issues in the cycle after a batch ended by
those rules, so the limits hold exactly with the pick pipeline running at full rate.

A batch gives way like this only after one column command of its own, and never while one of
its own entries is past the age cap, which would start it again at once. A write batch that
gave way comes back as soon as a write is ready soon and no read is, even below the high
watermark, and no read has to issue first. Such a write batch is paced: the low watermark does
not end it, because the high watermark did not start it. For example, take reads to rank 1
and writes to rank 0. A write batch gives way while its last writes wait for banks it has just
written. If rank 1 then enters tRFC, no read is ready soon until tRFC ends, and the writes
resume as soon as their banks recover instead of waiting for the high watermark.

The 16-cycle stall rule stays for the one case the rule above cannot reach, a batch that has
issued no column command. Writes of a port whose ACT budget is spent can fill the write queue
to the high watermark while none of them can take its ACT, so the batch would never issue the
WR that lets it give way, and the reads would wait for their age cap. A batch that has issued
no column command therefore gives way after 16 cycles in which only the other queue had
entries ready soon.

Rows are opened for both queues. A bank stays claimed from its ACT to the first column command
that reaches it, and the issue stage records which queue each claimed bank was opened for. The
claimed banks of each queue are counted and the count registered. Stage 1 offers no ACT or
PRE of a queue whose count has reached its cap, ``AHEAD.current`` for the queue of the running
batch and ``AHEAD.next`` for the other one. Rows opened for the next batch then cannot take
the banks that the running batch needs, which in the measured runs of the earlier rule held 15
to 25 of the 32 banks. Entries past the age cap are exempt, so the age cap bounds every wait,
and partial writes are exempt because their RMW reads run in either batch. The count that
gates a row command was formed from the claims of four cycles before, so up to three rows
beyond the cap can be open. The row slot goes to the higher class and, on a tie, to the batch
queue, so the other queue gets it whenever the batch queue has no row candidate, for example
once its cap is reached. The reset values (32 and 24) come from the random mix at both speed
bins, where each smaller pair that we ran lowered the utilization at one bin or both, so at
these values the caps seldom act.

The page policy is open (a bank is closed after ``idle_timer`` cycles without a column
command, checked against waiting hits like any PRE, with a blocked bank's timer restarted so
the next idle bank gets its turn), closed (every column command auto-precharges) or adaptive
(auto-precharge when no other queued entry hits the row). Stage 3 drops the auto-precharge
where the internal precharge would come before ACT + tRAS or, for a read, inside the bank's
write recovery. For tRAS it keeps per bank, for RDA and for WRA, the CK from which the
internal precharge is past tRAS, loaded by its own ACT and compared with the shared cycle
counter like the recovery timers. These masks are thermometers, so the first legal phase of
a column candidate is in its mask exactly when every legal phase is, and the check runs beside
the phase choice. The random mix target needs closed
or adaptive, because the row slot carries only one ACT or PRE per cycle.

On DDR5 parts without PRAC, tRAS (32 ns) is longer than tRCD plus tRTP (23.5 ns), so most
closed-page reads go out as RD and their rows must still be closed. We use the idle close for
that. Under the closed and adaptive policies, an open bank without a claim can only be one
whose last column command went out without auto-precharge, so that command zeroes the bank's
idle timer instead of loading it. A bank whose close is blocked by waiting hits loads
``idle_timer`` as under the open policy, and its next column command zeroes the timer again.
The pick of the idle bank waits for the timing engine's PRE-soon bit, so it does not hold a
bank whose tRAS or tWR is still running while another bank could close. It also passes over
the bank it holds when that bank's PRE is legal in the current cycle, which avoids picking a
bank again in the cycle its PREpb goes out. A run of closes therefore takes one row slot per
cycle. The new terms of the pick come from registers and the idle PRE mask, so they stay off
the column path.

Forwarding, merging and RMW
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A forward uses the column slot of its cycle but puts nothing on the PHY. Stage 3 first checks
that the tied entry is still pending, because the tie is cleared when the entry's WR issues
first. The forward reads the write buffer with the read's reorder slot, and the line goes to
the reorder buffer through a small forward buffer that waits for a cycle with no DRAM return.
The gap that the forward's column slot leaves in the return stream arrives a full read latency
later, so we issue a forward only while we hold a credit for that buffer (four per subchannel).

A partial write entry first issues an RMW read of its own line (tag kind RD_RMW, index the
entry). The decoded line fills only the bytes whose mask bit is clear in the fill cycle, so a
merge that lands while the read is in flight is kept. The entry then becomes a full write. An
uncorrectable fill sets the entry's poison flag and the line is written with the poison check
pattern. A read tied to a partial entry waits until the entry's mask is complete, by the fill
or by later merges.

Write buffer
~~~~~~~~~~~~

``tmc_wbuf`` keeps the 32 lines of a subchannel in one ``tmc_ram_1r1w`` of 32 by 512 bits,
which maps onto twelve fakeregfile_32x46 macros. The byte masks, the poison flags and the full
flags stay in flops. The macros have no write mask, so every write covers a whole line. An
allocation therefore writes its line straight into the RAM, and the bytes outside its mask are
don't-care until a merge or the fill replaces them.

A read requested in cycle t reads the RAM in t+1 and delivers the line in t+2, the encoder adds
one cycle, and the PHY interface receives the burst in t+3. The read has the RAM's read port to
itself, and nothing else uses the port in t+1.

A merge into a queued entry and an RMW fill are read-modify-writes. Each one goes into one of
five op slots, which holds the new bytes with a mask of the bytes to write. In a cycle with a
free read port the next busy slot in turn reads its line, and in the following cycle we lay
the slot's bytes over the RAM line and write it back, which frees the slot. An entry has at
most one slot. A fill of an entry that already has a slot joins it, even in the slot's
write-back cycle, in which case the fill's bytes go into the write as well. A fill takes only
the bytes whose mask bit was clear before its cycle, so a merge that lands first, or in the
same cycle, keeps its bytes.

A read of an entry that has a slot takes the slot's bytes through a bypass in t+2, over the
line read from the RAM. This covers a merge in the read's own cycle or just before it, which
sits in a slot while the read is served. The slot is chosen in t+1, so a merge in t+1 (only a
forward's entry can take one) stays out, and every read returns the line as it was at the end
of t. If the slot's write-back falls in t+1, the cycle of the
read's RAM access, the write-back is cancelled and retried later, because the macro returns
undefined data for a read of the line it is writing. The RMW of that entry therefore gives way
to the read rather than the other way round. A WR read ends the slot of its entry once it has
delivered the line, because the write queue frees the entry in t+2 and a late write-back must
never land on the next allocation of that entry.

The buffer holds the scheduler with two signals. ``o_ins_hold`` is asserted while any slot is
busy, and the write queue then takes no insert (host write, merge or scrub write-back).
``o_rd_hold`` is asserted while two or more slots are busy, and the issue stage then drops a
WR or forward candidate as if it had failed its re-check, so it is picked again later. A merge
therefore only arrives while every slot is free and always takes slot 0, and a write-back never
meets an allocation on the write port. With one slot busy, reads keep the read port and the
slot waits for a free read cycle. Fills are not held, because they come from reads issued long
before. Five slots are enough: the cycle before the read hold can bring a merge and a fill, and
three more fills can arrive before the first write-back under that hold frees a slot.

.. list-table:: Write-buffer ports beyond the insert, fill and read groups
   :header-rows: 1
   :widths: 18 10 72

   * - Port
     - Direction
     - Meaning
   * - ``o_full``
     - out
     - Per entry, the byte mask is complete. Registered, it shows an insert or fill of cycle t
       in t+1.
   * - ``o_ins_hold``
     - out
     - At least one op slot is busy. Driven from the slot flags. While it is asserted no
       insert may be presented.
   * - ``o_rd_hold``
     - out
     - At least two op slots are busy. Driven from the slot flags. While it is asserted no
       WR or forward read may be presented.

.. list-table:: Synthesis of tmc_wbuf alone (``make synth TOP=tmc_wbuf``, slow corner,
   2,080 ps, 40% I/O budgets)
   :header-rows: 1

   * - Cells
     - Macros
     - Worst setup slack
     - Worst path
   * - 25,386
     - 12 fakeregfile_32x46
     - +479.5 ps
     - ``i_ins_merge`` to the macros' write enable. The read data path through the bypass to
       ``o_rd_data`` has +700 ps.

Fence
~~~~~

After a PHY read timeout the PHY interface raises a sticky fence. The scheduler then issues no
read, RMW read or write, completes every queued host read with an error, one per cycle, and
discards queued writes and RMW entries, pulsing the write-discard event once. New inserts are
still taken and completed the same way, so the host keeps getting responses.


Timing engine
-------------

``tmc_timing`` keeps every constraint as a timer holding the CK still to wait, counted from
phase 0 of the next cycle. The low three bits are a phase and the rest whole cycles, so a
cycle of waiting only decrements the upper bits. The engine takes the slots from the PHY
interface's register, a cycle after they issue, and still counts each timer from the
command's own CK. A command issued at phase p with a delay of d CK therefore reloads a timer
with ``p + d - 16``, or zero if that is negative. The engine registers the active timing set
and then ``d - 16`` for every derived delay (and ``d - 8`` for the issue stage's correction),
so a new set takes effect two cycles after it is written, and in the issue stage's block masks
three cycles after. Each slot adds its own phase to the low three bits. The carry into
the cycle part is at most one, so both cycle values and their flags come from the register,
and the issue path holds only a three-bit add and a select. The legal phases of a timer in the
next cycle are the phases q with q at least the count. Because the maximum of two counts gives
the AND of their masks, the mask never waits for the comparison. The masks the scheduler sees
are the AND of every timer that applies to the command (bank, bank group, rank and bus),
registered, and they include the commands up to the cycle before the previous one.

Take tRCD = 22 CK and an ACT at phase 5 of cycle c. The engine sees it in cycle c+1 and
reloads 5 + 22 - 16 = 11, which is one whole cycle and phase 3. The correction in stage 3
keeps the RD off in cycle c+1, and the RD mask of that bank is zero in cycle c+2 and
``1111_1000`` (phases 3 to 7, phase 7 on the left) in cycle c+3, which starts at CK 8c + 27,
the ACT plus tRCD. If an RD to another bank group went out at phase 6 of cycle c+2, the data
bus keeps the next RD off until phase 6 of c+3, so that timer's mask is ``1100_0000``. The RD
mask of our bank in cycle c+3 is the AND, ``1100_0000``, and stage 3 places the RD at phase 6.

Timers are kept per bank (64 at two ranks of 32 banks), per bank group, per rank (tFAW keeps
the times of the last four ACTs) and per subchannel (data bus, turnaround and rank switch).
Timers of one kind sit in a row (``tmc_timing_timer``): 64 per bank for ACT, for RD and WR,
and for PRE, 16 per bank group for ACT, RD and WR, and one per rank for each rank rule. A slot
holds one command, so its reload is picked once per slot and each timer sees only a select bit
for its address. Where both slots can load one timer, the two reloads are compared once for
the whole row. The bank PRE timers skip that comparison, because a column command and an ACT
never go to one bank in the same cycle (one needs it open, the other closed), which an
assertion checks. This keeps the slot phase off a compare that drove all 64 timers. Timers that only take single fields are 12 bits wide. Rank-wide commands have
no timers of their own. Every bank of such a group gets the same reload from a slot, so we AND
the bank masks as they stand before this cycle's reloads and apply the group's reloads once. REFab, RFMab, PDE and SRE wait until every bank of the rank could be activated,
leaving out tRRD and tFAW. PREab waits for tRAS, tRTP and write recovery of every bank, and
REFsb waits for the banks of its bank address in every bank group plus tREFSBRD after any
REFsb. Every command to a rank waits tMRW after MRW, tMRR after MRR, tXP after PDX, tXS after
SRX, tCPDED after PDE or SRE, tRFC after REFab and tRFM after RFMab. MRW, MRR and MPC also wait
tMRD after an MRW or MPC, on a rank timer of their own. A rank timer loaded by RD, RDA and MRR
with tRDPDEN and by WR and WRA with tWRPDEN holds PDE and SRE back until the last burst is
done.

A timer applies the reloads of a cycle only at the start of the next one. Each row registers
the reload value of each slot, the order of the two slots and, per timer, the load select of
each slot (decoded from the command and its address). The count of a cycle is the registered
aged count, raised to a registered reload where that one is larger, and it feeds the masks and
the next aged count. The masks still AND in the legal phases of the reloads in the cycle they
arrive, so they and every count are the same in every cycle as with the compare at the end of
the cycle. The slots from the PHY register then reach only the mask AND and registers of the
row. Before, the command decode of the column slot drove the reload values of all 64
bank PRE timers and through them the compares and count multiplexers, which made the longest
path of the unit. ``dv/unit/timing/equiv_timer.sh`` proves the timer rows equivalent to those
of an earlier revision with Yosys's ``equiv_simple`` and ``equiv_induct``, at four timers per
row.

The three rows of 64 bank timers are modules of their own (``tmc_timing_bank_act``,
``tmc_timing_bank_pre`` and ``tmc_timing_bank_column``), and ``tmc_timing_control`` holds the
rest: the slot decode and reload pick, the bank-group, rank, bus and tFAW timers, the power
states, ``o_settled`` and the fold into the registered masks. ``tmc_timing`` only wires the
four together, so that each is a layout target under 60,000 cells. The control module hands
each bank row its slot reloads and load selects and takes back its legal phases (before and
after this cycle's reloads) and its settled flag. The column row is loaded from the row slot
only, so it gets that slot's reload alone.

The engine keeps its own copy of the power state of each rank from the PDE, PDX, SRE and SRX
it sees. While a rank sleeps, every mask of the rank is zero except PDX in power-down and SRX
in self-refresh, so neither the scheduler nor a maintenance source can reach a sleeping rank.
``o_settled`` is set when every count will be zero in the next cycle. We build it as a
balanced AND of one flag per timer row (every count zero before this cycle's reloads), one
term per slot and row (the slot loads nothing or a zero value) and the tFAW entries, so the
slot commands pass only a few gates on the way. The subchannel clears it while a slot of the
PHY register is valid, since the engine has not seen that command yet. The init sequencer copies a new timing set only
while it is set, which is how a timing set change avoids timers that hold old-set values. The data bus rules between
ranks and directions are listed in the Interface document, section Commands.

The two commands of one cycle constrain each other only on the CA bus, which the scheduler
handles. No DDR5 constraint between a column command and a row command to a different bank is
shorter than eight CK, and same-bank pairs in one cycle are never issued. The CA spill of a
two-CK command at phase 7 into the next cycle is the issue stage's alone, since the engine
sees that command only then.

``o_quiet[r]`` is set once every alert quiet time of rank r has ended by phase 0 of the cycle.
A quiet time starts at every ACT, PREpb and PREab, at ``T + tRTP`` for RDA and at
``T + CWL + 8 + tWR`` for WRA, and lasts tALERT_QUIET plus the controller's 16 CK
(Interface document, section Alert quiet time). The masks of REFab, REFsb, PDE and SRE also AND in the phase
mask of the quiet timer, so these commands never issue inside a quiet time whoever asks for
them. RFMab does not wait for it, because it answers the Alert.
All masks are zero in the first cycle after reset, and a ``*_soon`` bit means the command is
legal by phase 7 of the cycle after next.


PHY interface
-------------

``tmc_phy_if`` registers both slots onto the PHY unchanged, and the same register with the
read tags is the ``o_issue`` that every other unit takes. The fields a command does not
use set to zero (MRW keeps ``mra`` and ``mrd``, MRR keeps ``mra`` and MPC keeps its opcode in
``mrd``). A write burst arrives two cycles after its WR is on the PHY, is rotated once into its
UI positions and waits in an eight-entry buffer until its first UI is due. That buffer is why
``CWL + PHY_WR_OFF`` must lie between 24 and 81 CK.

Each RD, RDA and MRR enters a 32-entry in-flight queue with its tag, its DRAM address and its
deadline, the cycle holding its last UI at ``CL + PHY_RD_LAT`` plus ``RD_WINDOW`` cycles. A RD
carries no row, so we keep the row of every bank from the ACTs on the PHY (64 rows of 18 bits)
and look it up when the RD goes out. tRCD keeps an ACT and a RD to the same bank more than a
cycle apart, so the table already holds the row. MRR gets a zero address. Valid UIs are
compacted and appended to the burst being assembled, and the sixteenth completes the oldest
read. A read whose burst is not complete by its deadline, or a queue holding 24 reads, fences
the subchannel, because the queue must never overflow. Each queued read then completes as
fenced, one per cycle, and all later UIs are dropped. Valid UIs with no read outstanding are
dropped and reported as unexpected. The Alert input is registered once and passed on with no
filter.


ECC
---

A burst carries eight RS(10,8) codewords over GF(2^8). Codeword k is beats 2k and 2k+1, its
data symbols are line bytes 8k to 8k+7, and its two check symbols always sit in bits 39:32.
The device width only changes which bits form a symbol. The exact layout and code are in the
Interface document, section ECC codeword.

================= ====================================== ======================================
                  x4 (10 devices)                        x8 (5 devices)
================= ====================================== ======================================
Symbol s          nibble s of beat 2k (low) and of       byte s/2 of beat 2k + (s mod 2)
                  beat 2k+1 (high)
Device d carries  symbol d of every codeword             symbols 2d and 2d+1
Check symbols     devices 8 and 9                        device 4
Correction        one device per burst                   one symbol per codeword
================= ====================================== ======================================

Take line byte 0x13 with value 0xB7. It is symbol 3 of codeword 2. In x4 mode it goes out as
nibble 7 in bits 15:12 of beat 4 and nibble B in the same bits of beat 5. In x8 mode it is
bits 15:8 of beat 5.

Because both modes use the same code, one encoder and one decoder serve both. The encoder is
an XOR network of constant multiplications with one output register. The decoder computes
``S1 = c(alpha)`` and ``S2 = c(alpha^2)`` for each codeword in its first stage and sends the
reorder buffer a hint with the tag. In the second stage it compares S2 with S1 times
alpha^(9-i) for all ten positions at once, and an error found in symbol i has the value S1
times alpha^(i-9). Both are multiplications by constants, so the decoder needs no inverse
table. In x4 mode the burst is corrected only if every codeword in error names the same device,
and in x8 mode each codeword stands alone.

========= ==================================================================================
Result    Condition
========= ==================================================================================
OK        Every syndrome is zero, or ECC is disabled
CE        x8: every codeword in error names one symbol. x4: they all name the same device
UE        Any codeword names no symbol, or in x4 two codewords name different devices
POISON    All eight codewords show exactly the poison syndrome pair
FENCED    The read was completed by the timeout fence, with zero data
========= ==================================================================================

A UE or POISON line is passed on as received, without correction. For the error log the
decoder also gives the lowest codeword in error (``o_codeword``), its {S2, S1} pair
(``o_syndrome``) and the device it locates (``o_device``, 0 to 9 in x4, 0 to 4 in x8, or F
when that codeword names no symbol), together with the DRAM address that came in with the
burst (``o_addr``). The codeword select is a priority encoder and an 8-to-1 mux of 16 bits
beside the locate logic, so it adds nothing to the stage. All three read zero for clean,
disabled and fenced lines.

A generic Yosys synthesis of the decoder alone (two-input gates and muxes, no PDK) gives about
8,400 cells, 1,260 of them flops. The longest path is 8 gate levels in stage 1 and 26 in
stage 2, from the registered syndromes through locate, the burst verdict and the correction
mux to the data register.

Poison is 0xA5 XORed onto check symbol 8 and 0x5A onto check symbol 9 of every codeword. The
syndromes are then 0x0D and 0xF4, whose ratio alpha^126 lies far outside the ten positions of
the shortened code, so every codeword is uncorrectable in both modes. A poisoned line that also
takes a real error reads as UE. With ECC disabled the check lanes are written as zero, so
poison cannot be recorded. The vector script checks the pair against galois and reedsolo every
time it runs.


RAS logger and scrubber
-----------------------

``tmc_ras`` is shared by both subchannels. It holds one ``tmc_ras_log`` per subchannel and a
single ``tmc_ras_scrub``.

A clear (``i_clear``, one bit per subchannel, from the register block) restarts the counts and
records. The logger first forms the state after the clear (zero counts and an empty first
record) and then applies the record of the same cycle to it. So a read logged in the cycle of
the clear is the first one after it, and the CE-over compare uses that restarted count. There
is no base kept anywhere, so a count that had saturated before the clear counts again from
zero, and the CE threshold counts from the clear.

Each subchannel sends ``tmc_ras_log`` one record per logged read, built from the decoder
outputs and the read's tag. The logger keeps two saturating 16-bit counts, the first and the
last record and two one-cycle events, all registered. Poison counts as UE and keeps its kind in
the record. The CE-over event compares the incremented count with the threshold, so it fires
once per clear, when the count reaches it. A threshold lowered below the count afterwards does
not fire.

``tmc_ras_scrub`` walks the line range as a small state machine, because only one line is
ever outstanding and its throughput does not matter:

========= ==========================================================================
State     What happens
========= ==========================================================================
OFF       Scrubber disabled. Setting ``scrub_en`` loads ``scrub_start``
MAP       The line goes through ``tmc_addr_map`` and the subchannel and DRAM address
          are registered. A line past the capacity is skipped here
READ      The read is offered once the interval counter has run out and no hold is
          present. The offer is withdrawn if the hold rises before it is taken
RETURN    Waits for the scrub return of that subchannel. CE goes to WRITE with the
          corrected line, anything else to the next line
WRITE     The write-back is offered until it is taken or a host write to the line
          is seen. Both end the line
========= ==========================================================================

The next line's read is offered two cycles after the previous line ends, or later if the
interval has not run out. The interval counter is loaded with ``scrub_interval - 1`` when a
read is taken and counts down to zero, so reads are at least ``scrub_interval`` cycles apart.
Past the capacity every line up to the end of its run is past it too, so instead of walking
them one per cycle we jump to ``scrub_start``, or to 0 when the line lies above ``scrub_end``
in a range that wraps through zero.

The write events of the line's subchannel are registered before we compare them, to keep the
scheduler's issue path out of our timing. An event in cycle t therefore shows in cycle t+1. A
dirty flag is cleared in the cycle the read is taken and set by every event hit after that, and
the write-back is offered only while neither the flag nor the current hit is set. So an event
in the cycle before the take withdraws the offer in time, and the event of the take cycle itself
is left to the scheduler, which drops the write-back while any write-queue entry holds the line
and takes it only in a cycle with no host write insert. An event registered in the take cycle of
the read came from the cycle before it and is ignored.

While ``i_hold`` is high neither a read nor a write-back is offered. Holding the write-back as
well keeps a write from entering a queue that the sequencer has just seen drained. Note that a
subchannel that never returns a scrub read would stop the walk, so the scheduler must return
every scrub read it takes, as FENCED if it is fenced. The write-back data waits in a 512-bit
register, which with the two records is most of the unit's area (about 5,200 cells in a
generic synthesis). Its longest path, 36 gate levels there, is the 34-bit line increment into
the next-line select.

Read return path
----------------

``tmc_rob`` holds read lines between the subchannels and the four R channels. It has one bank
per subchannel, each 128 lines of 512 bits in a 1R1W RAM behind ``tmc_ram_1r1w`` (eight
fakeregfile_128x64 macros in layout), and every bank writes one line and reads one line per
cycle.

Slots and bursts
~~~~~~~~~~~~~~~~

Each bank offers one free slot per cycle, which the arbiter allocates to a port's line
request. At AR accept the port pushes a descriptor into its burst table. Every slot allocated
for a port goes to that port's oldest burst that still lacks lines and is appended to the
port's line ring, so the lines of a burst sit at consecutive ring positions. Lines are
allocated in the order the beats first touch them, the same order in which the port splits
the burst. Because of that, the ring position of a burst's first line is already known at AR
accept: it is the running count of lines pushed so far.

A burst is picked for R once every earlier burst of its ID has been picked, its first line
(the one holding the start address) is present or hinted, and it either holds slots for all
its lines or is the oldest burst of its port. The oldest burst goes first when it qualifies.
Otherwise we take the first one found by searching the table entries as a ring from the oldest
burst's entry. The burst is sent whole and its lines are fetched in beat order. A burst that starts partly allocated is therefore always its
port's oldest, and the slots it frees let its own remaining lines in, so a port cannot
deadlock on itself. Each bank's read port is shared round-robin by the ports, and a port asks
for a read only while its two-line buffer has room, so R backpressure on one port never holds
a bank read.

The burst table keeps only what the pick needs in flops: the state bits, the ID for the
same-ID link, the successor link and the links of the AR order list. Everything read only at the pick (address, length, size,
WRAP shape, response, visit count, ID and first-line ring position) sits in a 64-entry RAM
per port, written at AR accept (one fakeregfile_64x64 in layout). The pick is registered and
reads the record in the same cycle, so the record reaches the beat side and the line walker
one cycle after the pick. A burst can be picked every cycle. The walker takes records through
a two-entry queue, and the beat side keeps a four-entry start queue that signals ready while
two entries are free, because a pick and the record in flight may both arrive. A picked burst
is marked, and its same-ID successor released, in the cycle after the pick, and the pick of
that cycle skips it.

The queue of bursts waiting for slots keeps its two oldest entries in flops and the rest in a
64-entry RAM (one fakeregfile_64x64). The RAM refills the flops one cycle after its read, and
a push goes straight to the flops while the RAM is empty, so a burst can take its first slot
in the cycle after its push.

The line ring is a 128-entry RAM per port (one fakeregfile_128x64). We read it one cycle ahead,
at the walker's next position, so the walker sees its entry from the RAM's output register.
When a slot is allocated onto that position in the same cycle, the RAM read is dropped and
the allocated slot is used instead, because the macro does not return data written in the
cycle it is read.

================================================================ ========
Limit                                                            Value
================================================================ ========
Slots per port in each bank (``o_quota_ok`` low at the limit)    32
Outstanding bursts per port (``o_ar_desc_ready`` low when full)  64
Ring positions from the oldest line not yet fetched per port     128
Forward buffer per bank                                          4 lines
================================================================ ========

``o_quota_ok`` is also low while the port's next ring position is still held by an older
line. That happens only when one line has waited while 127 younger lines of the port were
allocated, and it clears as that line leaves. Positions are taken in order but freed as lines
leave, which is why the ring has twice as many positions as the port has slots. With 64
positions, a single-line burst waiting on a row miss would hold back the port's allocation
after 63 younger lines, as tight a limit as a table freed in AR order.

A descriptor takes any free table entry, and the entry is free again one cycle after the
handshake of its burst's last R beat, whatever the older bursts are doing. The count that
``o_ar_desc_ready`` compares is therefore the number of unfinished bursts. For example, an ID
3 burst that waits on a row miss while 100 younger bursts of other IDs finish holds one entry
throughout, and the port keeps taking bursts as long as fewer than 64 are unfinished. The
entry for the next descriptor is chosen a cycle ahead and registered. It is the lowest entry
that is free or retiring in this cycle, leaving out the one on offer, so the choice never
waits for the descriptor handshake.

Because entry numbers no longer follow AR order, the live entries of a port are kept in a
doubly linked list in AR order, with a head (the oldest burst) and a tail. A new descriptor is
appended at the tail. A finished burst is unlinked in one cycle by joining its predecessor to
its successor, and the head or tail moves on if it was that burst. The unlink uses the
registered retire, so the head names the finished burst for one more cycle, which can only
delay a partly allocated start. The oldest-burst rule then needs just a compare of each entry
with the head.

Returns and beats
~~~~~~~~~~~~~~~~~

The write port of a bank takes a DRAM return whenever one arrives, otherwise the oldest
forwarded line, otherwise an error completion. A forwarded line that finds the write port free
in a cycle with no return is written at once, and ``o_fwd_credit`` pulses in the cycle after
every forwarded line is written. The forward buffer is a four-entry RAM of its own
(``tmc_ram_1r1w``, twelve fakeregfile_32x46 in layout). Because every return is hinted one
cycle ahead, we read the buffer's head in a cycle whose next cycle has no return, and write
it into the bank in that next cycle. ``o_err_ready`` is registered and high only in a cycle
with no return, no buffered forward being written and an empty forward buffer.

Every bank keeps the owner of each slot (port, burst and whether it is the burst's first
line) twice. The hint looks its owner up in flops, because it needs the answer in the same
cycle. A line write looks its owner up in a RAM copy (one fakeregfile_128x64), so the port
learns that a burst's first line has arrived one cycle after the write. That cycle delays
only the pick of a burst whose first line was not taken from the hint.

The decoder's hint, one cycle ahead of a return, lets the port decide early whether the line
is the next one it needs. If it is, the returning line is written into the bank and loaded into
the R register in the same cycle, so its first beat is on R in the cycle after
``i_ret_valid``. The same holds for a later line of a burst that is already on R and waiting
for it.

Each beat carries the 32-byte half of its line that holds the beat address, so a narrow beat
carries the whole half. A slot is freed once the last beat taken from its line is in the R
register. A WRAP burst that starts inside a line visits that line twice, so its slot is kept
until the second visit. With lines present, every port sends one beat per cycle. The line in
flight comes from one of four sources (either bank's read port or either bank's return), and
we register that choice one-hot with the fetch, so the 512 data bits pass a flat AND-OR
rather than a mux chain.


Register block
--------------

``tmc_regs`` keeps all 267 registers as one array of 32-bit images. The generator writes the
decode and access rules into ``tmc_reg_pkg`` as constant tables indexed like that array: word
address, reset value, write mask, read mask, command (pulse) bits, and one flag each for
read-only, write-one-to-clear and locked registers. Everything else is hand-written: the
routing from images to the configuration structs (``tmc_regs_map``), the status inputs that
load the read-only images, the interrupt registers and the timing-set copy. Bits outside every
field are masked on the way into the flops, so synthesis keeps only the field bits.

The APB setup phase always precedes the access phase with the same address, so we decode
PADDR in the setup phase against the 267 word addresses and register the one-hot hit vector,
together with whether the address is mapped, read-only or locked. The access phase then needs
only a few gates for PSLVERR and the write enables. The read data is an AND of each image with
its hit bit followed by a 9-level OR tree. We pair the leaves explicitly because synthesis runs
without abc and would keep a chain of ORs as written. The decode register is loaded in every
setup phase, during reset too, so an access phase in the first cycle after reset finds its
setup from the last reset cycle.

Status images are loaded from their inputs every cycle, so a read sees the value of the cycle
before its access phase, and no status input reaches PRDATA without a flop. Command bits are
set by the write and cleared in the next cycle, which gives the sequencer a one-cycle pulse.
``i_tim_copy`` loads every active timing image from its shadow image in one cycle and
overrides a write to the active set in that cycle.

Loading the decode register outside a setup phase would do no harm, because it is only read in
an access phase, and under APB the cycle before an access phase is always its setup phase with
the same address. That is why mutant M44, which also loads it in idle and access cycles, cannot
be told apart by any legal bus sequence. It is proved equivalent with the Yosys equivalence
passes on a wrapper (``dv/unit/regs/equiv_regs.sv``) that builds that one rule into the inputs.
The ports, the images, the interrupt flop and the write enables are matched by name and proved
equal by induction, while the decode registers are left unmatched and followed through two
cycles. Logic past the matched points is the same in both copies, so it is merged into one
before the SAT passes, and only the cones that reach back to the decode registers are solved. The
``apb_corners`` unit test runs the bus corners around it (setup phases held for several cycles
with other addresses, back-to-back transfers with PSEL held high, and idle cycles with junk on
every other signal) on every register.

A write to ``RAS_CLEAR`` leaves the block as ``o_ras_clear`` in its own access phase, taken
from the write enable of that image and PWDATA. Unlike the configuration outputs it does not
come from a flop. We do it so that the logger is cleared at the end of the access phase, and a
read in the next transfer, which shows the status of the cycle before its access phase, already
sees the cleared log. With a registered clear that read would still see the old counts.


Maintenance
-----------

Each subchannel has one maintenance request (command, rank, bank, drain, block-ACT) into
slot 1. ``tmc_subch`` picks the init sequencer's request whenever it is valid or the sequencer
owns the subchannel, and the refresh engine's otherwise. The refresh engine has already set its
own REF request against the PRAC manager's request. While the sequencer yields the subchannel,
that result is taken only if it is an RFMab to a rank with an obligation or a REFab to a rank
whose refresh is urgent, so that nothing else slips into a pre-empted program. The urgent flag
is the refresh engine's ACT block, which is set exactly while the debt is at the limit, so the
refresh engine needs no new output for it. Requests are served in this order:

1. Alert obligations (N RFMab per awake rank, first one inside the ABO window)
2. Urgent refresh (debt at the postponement limit)
3. Timing-safe cadence RFMs and REFs
4. RAA RFMs
5. Normal refresh
6. Opportunistic refresh (debt at or below zero, rank idle)

The registered Alert goes straight to the ACT gate of stage 3, so the ACT count after an Alert
is exact. Drain cut-offs come from the active timing set: an ACT may still issue while tRAS
plus tRP fits before the deadline, and a column command while its recovery plus tRP fits. In
timing-safe mode the cadence and the refresh points are one fixed schedule, so neither depends
on traffic.

Refresh engine
~~~~~~~~~~~~~~

``tmc_refresh`` keeps three things per rank: a 17-bit tREFI phase in CK, a 5-bit signed debt
and a 4-bit same-bank round. The phase adds 8 or 16 CK per cycle and we tick when the sum
reaches tREFI, taking tREFI off in the same add, so a tREFI that is not a multiple of 8 CK
keeps its exact average rate. The sum and the difference are computed side by side, which is
one 17-bit add and one 18-bit subtract in the cycle. The debt then adds the tick, subtracts a
REFab or a completed round seen on the row slot, and clamps. Everything the engine sees on the
slots comes from ``i_issue``, so REFs of the PRAC manager and the sequencer are counted like
our own and there is no separate acknowledge. The clamps keep the register in range, and
outside timing-safe mode neither is reached, because urgent refresh pays each tick back before
the next one and every REF source stops at ``-U``. ``a_no_ref_past_floor`` checks the lower
clamp and ``a_no_lost_tick`` the upper one.

A hold (``i_hold``) is folded into the enable, so while it is set the phase, debt and round
take their start values and no request, ACT block or wake is registered. ``tmc_subch`` raises
it while the DRAM reset pin is low or the sequencer is parked in ``ST_UNINIT``. The devices
lose their refresh state in the reset, and a debt carried over would send urgent REFs to
devices that the program has not initialized yet. A parked sequencer issues nothing, so without
the park term the ticks after the pin rises would reach the postponement limit and be lost if
software waited long enough before its ``cold_start``. The park term is a flop of its own in
the sequencer (``o_parked``, equal to ``state_r == ST_UNINIT``), so the hold adds one OR gate
to the path into the phase and debt logic. The engine also exports its pull-in limit
compare (``o_floor``), which ``tmc_subch`` passes to the sequencer and uses for its own REFab
gate, so the limit is decoded in one place.

The phase keeps its value across a timing set copy and is compared with the new tREFI from the
next cycle on, so a shorter tREFI can give ticks in consecutive cycles until the phase is below
it. We keep the phase rather than restart it because a restart would lose up to one tREFI of
elapsed time and so postpone the next REF past what the debt shows.

From the debt each rank gets a class (urgent, normal, opportunistic or none), and one rank is
picked, highest class first and round robin within a class. The pick is registered as
``ref_req_r`` together with its class. A rank that has a REF, SRE or PDE on the row slot in
this cycle is left out of the pick, so the registered request never repeats a REF that has
just issued and never follows a rank into sleep. That costs one idle cycle after every REF,
which is nothing next to tRFC. The ACT block and the wake request are registered from the
next debt, so they already include the REF or tick of the current cycle.

``tmc_maint_arb`` sits after the register, in ``tmc_subch`` next to the two units. It compares
the class of ``ref_req_r`` with the class of the PRAC request, which is registered inside
``tmc_prac``, and passes the higher one. The two sources use different classes, so they never
tie. Keeping this compare after both registers adds no cycle of latency to Alert obligations,
and a PRAC request that drops is never seen stale. Placing it in the subchannel rather than in
the refresh engine keeps the PRAC request's path to the issue stage out of a third layout
target.

Every refresh request carries drain, so the issue stage closes the rank with PREab and holds
its ACTs while it is presented. Urgent adds ``o_act_block`` for the rank, which stays set
while an Alert sequence holds the slot. Take two ranks with ``postpone_max`` 2 where rank 0
reaches debt 2 while an Alert obligation is open. Rank 0 gets no ACT from the next cycle on.
The RFMab that are still due for their window go first. As soon as every open window has had
its first RFMab, the PRAC request drops below urgent and the REFab of rank 0 is the highest
request, so it is issued before any ACT to rank 0 can be.

Same-bank mode asks for the lowest bank address missing from the round, and the round
completes when every bank address in use (four with 32 banks, two with 16) has been seen. An
urgent rank gets a REFab instead, because it is closed to ACTs anyway. The PRAC check of
same-bank refresh is a three-stage pipeline (tRAS plus tRP and CWL plus 8 plus tWR plus tRP,
then their maximum, then the compare with tABO minus tRFCsb), so no stage holds more than one
add. Its reset value means no fit, and all of its inputs take the same three cycles.

PRAC manager
------------

``tmc_prac`` sits beside the refresh engine in each subchannel. It watches the commands on the
slots and the registered Alert bit, and hands back one registered maintenance request and the
ACT and column gates. Nothing in it searches: every rank and every bank has its own counters
and compares.

============================ ===============================================================
Module                       Contents
============================ ===============================================================
``tmc_prac``                 Alert edge, Alert counter, cut-off thresholds, request choice,
                             gate OR
``tmc_prac_abo``             One per rank: remaining RFMab, ACT count, deadline countdown,
                             REFab, RFMab and SRX busy time, gates
``tmc_prac_cadence``         Timing-safe cadence counter, slots, owed commands and window
``tmc_prac_raa``             Rolling activation count and threshold flags per bank
``tmc_prac_throttle``        Alert count per interval and ACT budget per port
============================ ===============================================================

ABO window
~~~~~~~~~~

The Alert bit from ``tmc_phy_if`` is already a flop, so its rising edge is seen in cycle
A + 1. Our commands also pass one flop in ``tmc_phy_if`` on their way to the pins, so the
commands we issue in cycle A + 1 are on the pins in cycle R = A + 2. The window therefore
opens in the cycle that sees the edge, and that cycle's commands already belong to it: an ACT
there is counted and an RFMab there is the first of the new sequence. The deadline is kept as
a countdown of the CK left from phase 0 of the current issue cycle. It starts at tABO plus
whatever is left of the rank's busy time and drops by eight per cycle. The busy time is a
second countdown loaded from the phase of each REFab, RFMab and SRX with tRFC, tRFM or tXS.
REFsb does not load it, because the rule postpones the window only for the rank-wide busy
times. We need the SRX load because tXS is longer than the window at both bins (1159 CK
against 684 at DDR5-7600, 488 against 288 at DDR5-3200), so an Alert just after SRX could not
be answered otherwise. The countdown is 13 bits, which holds the largest programmable tXS
(4095 CK) plus phase 7.

Each Alert takes the ACT limit ``L`` and the RFM count ``N`` of ``PRAC_CTRL`` as read in cycle
A + 1, where ``prac_en`` is read as well, and its window keeps them (``limit_r`` and the
loaded count), so a write applies to later Alerts only. It is A + 1 and not R because the ACT
gate of A + 1 already decides an ACT that is on the pins in R. ``tmc_prac`` registers both
fields for R, where the window takes them with the start pulse.

Every gate and the request are computed from next-state values and registered. The gate of
cycle t therefore covers the ACTs of cycle t - 1, and an ACT count of ``L`` closes the gate
for the very next cycle. The issue stage sends at most one ACT per cycle, so the count never
passes the limit. The start cycle is the exception. At ``L = 0`` its ACT gate is the edge
itself, ANDed with the limit, and the same edge is ORed into ``o_obligation`` so that the
sequencer sends no SRE or PDE in it. In R the window's registers do not hold the new Alert
yet, so the ACT gates of R are two more registers of ``tmc_prac_abo`` (``open_block_r`` and
``open_next_r``), formed in A + 1 from the limit read there and, if an earlier Alert will
still be waiting in R, from that Alert's count, and ANDed with the start of R. A rank whose
SRX is on the pins in that cycle counts as awake there already, because ``i_pwr`` shows the
exit only a cycle later and the rank is awake at ``8R``. A REFab in the start cycle would
reach the pins in cycle R, where it does not postpone the window but still keeps the rank busy for tRFC, past
the deadline. ``tmc_subch`` holds any REFab to the rank back for that one cycle.

The cut-off thresholds are sums of the active timing fields plus the phase and the margin,
registered once, so each cycle only compares a 15-bit countdown against four constants. The
margin is 48 CK. It covers the worst delay between a precharge becoming legal and the PREab
issuing, and again between the RFMab becoming legal and issuing, which is one cycle of the
ranks taking turns plus a column command on the CA bus. The drain starts 24 CK before the
last cut-off so that the PREab request is already there when the last precharge becomes
legal.

Worst case at DDR5-7600, with ``tABO = 684`` and no postponement: the last cycle that may
carry a WR starts 310 CK after ``S``, so the WR is at ``S + 317`` at most. Its write recovery
ends 182 CK later, at ``S + 499``, and the PREab goes out by ``S + 515``, counting one cycle
of the other rank's turn. The RFMab becomes legal 137 CK later, at ``S + 652``, and issues by
``S + 668``, 16 CK inside the deadline. A read at ``S + 470`` and an ACT at ``S + 438`` reach
the same ``S + 499`` for their precharge, because every cut-off aims at ``D - 48 - tRP``.
tRC is covered by the ACT cut-off, which takes the larger of tRC and tRAS plus tRP.

The drain state of each rank is also registered as ``pre_block``, which keeps PREpb off the
rank. A maintenance command waits a cycle after any command to its rank, so without it the row
candidates and the idle timer could close the open banks one PREpb per cycle and hold the PREab
back for as many cycles as there are open banks. In one run at DDR5-3200, 16 PREpb went out in
a row and the RFMab missed its deadline by 2 CK. The issue stage also holds PREpb off the rank
of any drain request it is shown. That alone would do for one rank, but with two ranks the
request names the draining rank only every other cycle. A timing-safe window sets
``pre_block`` on every rank, for the same reason.

The request alternates between the two ranks every cycle while both have obligations,
because we cannot see which of them the timing engine would let through first. Requests that
do not drain issue an RFMab only when every bank of the rank is already closed, so a quiet
rank is served early at no cost. A second Alert reloads the remaining count. While an earlier
Alert still waits for its first RFMab, the window keeps that Alert's ACT count, because it has
counted every ACT the new one has, and the earlier of the two deadlines (``left_r``). The
kept count then stands for both Alerts, so ``limit_r`` takes the smaller of their limits and
no window gets more than its own ``L``. A window is held tighter than its own limit only
while it shares the count with another, and the reload takes the new Alert's ``N``. Each
cut-off compares both deadlines and ORs the results, so the pick of the earlier one stays off
the gate paths. A rank that was already inside its RFM sequence sets ``hold_r``, which keeps
its ACTs closed until the reloaded count is served, whatever further Alerts reload it.

``i_dram_reset`` is the inverted DRAM reset pin of the subchannel, decoded from flops of the
sequencer and the register block. While it is high we mask the Alert edge and the window
opening, mask ``o_obligation``, show every ``tmc_prac_abo`` a rank in self-refresh and turn the
RAA counters off. The per-rank window then drops its obligation by the rule it already has for
self-refresh entry, and the RAA counters clear by the rule they have for ``raa_en`` low, so
neither submodule needed a change. The registered request and gates follow one cycle later, and
the RAA request one cycle after that, which does no harm because the sequencer owns the slots
during a DRAM reset and ``tmc_subch`` grants no maintenance command while the pin is low.

The request is presented in the ABO class while some rank still waits for the first RFMab of
its window. Once every open window has had its first RFMab, the rest of the sequences has no
deadline, and we present the same request in the cadence class, below urgent refresh. An
urgent REFab can then go in between two RFMab of a sequence. Take back-to-back Alerts on two
ranks, each raised during the previous RFMab sequence. The RFMab keep the slot for as long
as the Alerts keep coming, but a first RFMab is due for at most one window at a time, so the
urgent REFab gets the slot well inside its tREFI.

Timing-safe cadence
~~~~~~~~~~~~~~~~~~~

A 16-bit counter marks the cadence points from the cycle the mode is seen enabled. The first
point is counted one cycle short, because the schedule holds at the pins and our commands
reach them a cycle after they issue. At the
lead it raises a window flag, which closes the gates of every rank in the next cycle, and
makes one PREab pending per rank. At the point it runs a slot counter of ``G`` cycles per
slot, and in cycle r of each slot it makes the RFMab (or, in the last slot of a refresh
point, the REFab) of rank r owed. An owed command is requested in the next cycle.

The point also latches ``N``, ``G`` and the refresh decision for its own slots and the lead
for the next point, so a register write during a sequence cannot move the slot counter past
the count it started with. Owed commands are counts per rank (three bits of RFMab, two of
REFab), and every RFMab or REFab seen on the slots retires one. An Alert obligation wins the
request register, and its RFMab retire the owed cadence RFMab, so the point's remaining
commands come late rather than twice. After the last slot the sequence therefore stays in a
tail until nothing is owed, and the window flag drops in the cycle that sees the last command,
so the registered gates open a cycle after that command is on the pins. A grace count of
``2N + 2`` slots, restarted while any obligation is open, ends a tail whose commands cannot
issue (the sequencer holding the slots, a DRAM reset) and drops what is still owed, so the
window cannot stay shut and no drain request is left outside it.

``o_ts_window`` is the OR of three flops: the lead and sequence flags and a flag set while
the counter is within ``TS_LEAD + TS_SEQ_AHEAD`` of the point. It is a compare rather than an
event so that it stays up when that margin reaches back past the previous point.

The point also latches which ranks are in self-refresh, and a latched rank gets no owed command
in that point, even once an SRX has woken it. ``o_srx_allowed`` is a flop set while the counter
is 3 or 4 (and whenever the mode is off), so it is high in ``P_k - 6`` and ``P_k - 5``. An SRX
decided in those two cycles is on the pins in ``P_k - 3`` or ``P_k - 2``. The point latches the
rank as asleep in ``P_k - 3``, before the SRX has changed its power state, and the SRX comes
before the first RFMab of another rank at phase 0 of ``P_k``.

The schedule is exact because nothing else can reach a rank inside the window. ACT and
column commands are gated, PREpb has no open bank left after the PREab, the refresh engine
is quiet in this mode and the RAA request is off. The lead must cover the last traffic
command plus its precharge and tRP, so the first RFMab of a point finds the rank free at
phase 0. Each later RFMab to the rank comes ``8G >= tRFM`` CK after the previous one, so
it is legal at phase 0 of its own slot cycle too. The CA bus at phase 0 is free, because the
cycle before holds at most our own one-CK PREab or RFMab. The testbench checks this by running
the same registers under two different traffic streams and comparing every RFMab and REFab
CK.

RAA and throttling
~~~~~~~~~~~~~~~~~~

Each of the 64 RAA counters updates in place from the commands of its cycle (an ACT, an
RFMab, a REFab or a REFsb, never more than one per bank), and the initial and maximum
threshold flags are compares of the next count, registered. The rank request is the OR of
its banks' initial flags. The command slots come late in the cycle, so each flag is compared
ahead from the registered count for every command the bank can take, and the slots only pick
one of the results. A count ends at or above a threshold T after an ACT when it was at T - 1 or
above, and after a decrement d when it was at T + d or above (any count does when T is zero).
The throttle keeps one interval timer, an Alert count and a 12-bit ACT count per port. The
per-port gate is the compare of the next ACT count against the budget, so a port is stopped in
the cycle after its last allowed ACT. The issue stage uses the gate for an ACT that is on the
slots a cycle later, so we register the decision for an interval two cycles before it starts,
and the gate seen in an interval's last cycle is already the next interval's, with nothing
spent. Counting each Alert in the interval of its reference cycle, one cycle after we see the
edge, leaves that decision every Alert of its interval.

Scrub requests carry port 0 in their request, because the port field has no spare code. We
mark them instead with the scrub bit that the read queue keeps per entry for the tag, and with
a like bit in the write queue for the write-backs. The row candidate carries that bit to the
issue stage, which leaves the port gate out for a scrub candidate and sends the bit beside
``o_act_port``. The PRAC manager then counts only ACTs without it. So the scrubber neither
spends port 0's budget nor stalls behind it.

Init and power sequencer
------------------------

``tmc_init_seq`` is one state machine shared by both subchannels, with a power unit
(``tmc_init_seq_power``) per subchannel beside it. In normal operation the power units drive
the two maintenance requests. During a program or a quiesce the command engine of the state
machine drives them instead.

============== ======================================================================
State          What happens
============== ======================================================================
UNINIT         After reset, and parked after a DRAM reset through the register. Slots
               owned, host held, the pin follows DRAM_RESET, waiting for ``cold_start``
               with both register bits set
RUN            Normal operation. The power units ask for PDE, PDX, SRE and SRX. A
               DRAM_RESET bit at 0 starts the cold-restart quiesce
HOLD           Host held. Four cycles, then wait for both ``i_idle``. The power units
               may only wake ranks here
PASS           One quiesce step (PDX, SRX, PREab, REFab, SRE or the final SRX) on a
               set of ranks
SETTLE         Wait for quiet ranks, no obligation, no urgent REF and no timing-safe
               window, and before a clock change also for ``i_settled`` of both
               subchannels
CLOCK          Clock-change request and acknowledge
OWN            Slots owned, ``i_settled`` read from the third cycle on, then the copy,
               the program of a cold restart or the park of a DRAM reset
COPY           ``o_tim_copy`` in the first cycle, four cycles owned in all
FETCH, EXEC    One program instruction each, fetched into a register. FETCH waits while
               an obligation or a window is open, and for a WAIT, RESET or END also
               while a REF is urgent. A command instruction starts per subchannel
============== ======================================================================

Command engine
~~~~~~~~~~~~~~

Every program instruction and every quiesce step becomes a target set of one bit per
subchannel and rank, loaded in the cycle we enter it. A command instruction loads the targets
of a subchannel only once that subchannel is ready (no urgent REF on it, ``i_settled``, not
paused, no obligation anywhere), and ``part_r`` remembers the subchannels still waiting, so EXEC
ends when both the target set and ``part_r`` are empty. Each subchannel presents a registered
request for its lowest target. A target is cleared when slot 1 of its subchannel carries the
same command to the same rank and our request was presented two cycles earlier, since the
subchannel registers the request and we see the slots a cycle after the grant. An obligation
that opens in between withdraws the current request, and the command must still count. A PREab
that the issue stage puts in front of a drain does not match, so the request simply stays. The
step is over once the target set is empty, so the request of the next instruction is up three
cycles after the last command of the previous one.

Quiesce targets come from the registered power state, which is current when a step starts
because the previous step ended a cycle after its last command. The refresh step also leaves out
every rank that the refresh engine reports at the pull-in limit (``i_ref_floor``), and it clears
such a rank from its targets in any cycle in which the report is set, because the refresh engine
can bring a rank to the limit while the step waits for the quiet time. ``tmc_subch`` drops a
sequencer REFab to a rank at the limit in the same way, which covers the two cycles in which our
request is still on its way. The report is the registered debt compared with ``-U`` in
``tmc_refresh``. That debt has seen every REF granted up to two cycles ago, and tRFC or tRFCsb
keeps a REF granted in the previous cycle from meeting a second one to the rank, so the gate is
exact. Without it, a rank that the refresh engine had already pulled in to the limit was pulled
in by one more right before its SRE. Moving out of HOLD also waits until no power-unit request
is valid, so a PDX that issues in the last HOLD cycle cannot leave a stale PDX target behind.

Power units
~~~~~~~~~~~

Each power unit tracks the power state of its ranks from both slots and keeps a 16-bit
saturating idle count per rank. The count stops while ``i_debt_due`` or ``i_ts_window`` is set.
``i_debt_due`` comes from the subchannel as the debt above zero or the refresh engine's
``o_tick_near``, a registered compare of the phase plus 80 CK with tREFI, because a PDE decided
now is on the slots three cycles later and the tick may come in between. The window also holds
back SRE, an SRX waits for ``i_srx_allowed``, and the window flag rises early enough that a PDE or SRE decided just before it is
on the pins before the cadence decides its first request. Its request is recomputed every cycle from the state after this
cycle's commands, so a command never gets asked for twice. Exits (PDX, SRX) come first, then SRE,
then PDE, lowest rank first. PDE and SRE requests carry ``drain``, which makes the issue stage
close open rows with PREab and hold ACTs to the rank while the request is up.

Gating
~~~~~~

The request of each subchannel passes one AND stage on its way out, using registered inputs
only. PDE, SRE, REFab and PREab are withdrawn while any rank of the subchannel has an open
obligation, because our request would hold the slot the RFMab need. PREab is in the list because
a precharge step that started just before the Alert can wait a whole tRFC behind a REFab of the
refresh engine. PDX and SRX stay, since an RFMab needs an awake rank. A withdrawn request clears
no target, so a PREab that the issue stage puts in front of the PRAC manager's RFMab does not
count for our step, and the step issues its own PREab later. PDE is also withdrawn for a queued
request, a wake request or a self-refresh request to its rank, and in RUN an SRE or SRX that no
longer matches ``sr_req`` is withdrawn. These cover the cycle between computing a request and
presenting it. We do not gate on the quiet time, because dropping a drain request would let
host ACTs reopen the rank after each PREab. The timing engine holds the command back instead.

Pre-emption
~~~~~~~~~~~

An open obligation stops the state machine at its next boundary. FETCH does not fetch, and HOLD
and PASS do not start the next step, while any obligation is open on either subchannel. An
urgent REF of an awake rank stops FETCH for a WAIT, RESET or END in the same way, yields the
subchannel except inside a quiet wait, and sends OWN back to SETTLE. HOLD and
PASS need not wait for it, because the refresh engine has the slot whenever the sequencer
does not own it. The ranks are masked to the awake ones, because no program or copy wakes a
rank, and the flag of a rank in self-refresh stays set while its debt is at the limit. We keep
one order of instructions for both subchannels, which is simpler to specify than letting them
drift apart, but a command instruction starts on each subchannel on its own. Requiring one cycle
in which both are settled and neither has an urgent REF can starve: with the REFs of the two
subchannels staggered by less than tRFC, some tRFC runs on one of them in every cycle.

Ownership is given back per subchannel through ``yield_r``, a register computed from the next
state. A subchannel is yielded when it has an obligation or an urgent REF, nothing of the
current target set is left on it, and the next state is FETCH, EXEC of anything but RESET, or
the final SRX step. Our request on a yielded subchannel is invalid by construction, because the
target set is empty, and an assertion checks it. The register keeps the obligation flags off
the path into the issue stage. It costs nothing, since the PRAC manager's RFMab request is
itself one cycle behind the obligation.

A WAIT counts on during a pre-emption. A WAIT with targets is reloaded by any command on either
slot to one of its targets and does not finish while an obligation is open, so its full length
always follows the last RFMab to its ranks. The alternative, letting a quiet wait run to its
end before the RFMab, would hold an Alert for up to tZQCAL, which is several ABO windows. For an
urgent REF we chose the other way. The REFs of two ranks come half a tREFI apart, a quarter
while hot, which is less than tZQCAL, so a quiet wait that every REF reloads might never end.
The REF instead waits for the end of the quiet wait, which costs no tick while the wait is
shorter than a tREFI, since FETCH has let every rank start the wait below the limit. The
yield register therefore ignores the urgent flags while the next state is a quiet wait, with
two exceptions. Alerts break the argument above, because every RFMab restarts the wait on both
subchannels, and a wait that Alerts keep going would hold the REF for longer than a tREFI. So
while an obligation is open on either subchannel, an urgent REF yields its subchannel inside a
quiet wait too, since the wait is being restarted anyway. The yield then lasts until the REFs
of the subchannel are out. This matters for PRAC-1, whose RFMab closes the obligation while an
urgent REFab to the same rank must still wait out tRFM. A yield that ended with the obligation
would hand the slots back before the REFab could go.

Timing-safe windows
~~~~~~~~~~~~~~~~~~~

The cadence must not be moved, so the sequencer stays out of its windows. An instruction that
would run into a window cannot be known in advance, because the timing engine spaces its
commands, so we pause instead. ``pause_r`` per subchannel is set by ``i_ts_window`` and held
after the window until the subchannel is ready as for the start of a part, so an urgent REF or
an obligation that is served under the pause keeps the subchannel yielded. While paused, the engine's request is masked, and the
subchannel is yielded at any point of a program or final SRX step, with or without targets left,
except on a subchannel held by a RESET. In timing-safe mode the refresh engine and the RAA logic
raise no request, so ``tmc_subch`` serves every request on a yielded subchannel, which is then
the PRAC manager's. No step, instruction, OWN or copy starts inside a window, except in a speed
change, whose ranks are all in self-refresh. OWN falls back to SETTLE when one opens, and a copy decided in the last cycle before the window keeps the slots
five more cycles, which is why ``TS_SEQ_AHEAD`` is 5. The SRE of a quiesce and the power unit's
PDE and SRE are decided from the window too, so none is on the pins when the cadence decides a
request for the rank, which would then name a rank in self-refresh.

Keeping commands out of the window is not enough for the two long rank-wide times. A REFab or
SRX just before the lead keeps its rank busy for tRFC or tXS, past the point's first RFMab. The
refresh step of a speed change therefore issues no REFab in timing-safe mode, which costs
nothing because the cadence refreshes the ranks and self-refresh may be entered at any debt. An
SRX cannot be left out, and waiting for a gap of tXS between windows could wait forever at the
minimum period, so every SRX goes just before a point instead, where the point has found the
rank asleep and keeps its slots empty. ``srx_allowed_r`` is ``i_srx_allowed`` registered for the
cycle in which the request is presented, and it masks every SRX request, of the power units and
of the engine alike, in place of the pause. Only one SRX per subchannel fits, because the
request for the next rank is still computed from the state before the first SRX. The final SRX
step of a speed change is not yielded while its SRX is presented, and while its SRX waits for a
point an obligation yields the subchannel as if no SRX were left, or the RFMab could wait a
whole period.

Timing set change
~~~~~~~~~~~~~~~~~

We chose to wait all timers out rather than reload them at the copy. Reloading would need the
largest new-set value of every timer kind at the copy, which is a second copy of the reload
logic, while the quiesce point already stops every command, so waiting costs at most the
longest constraint (tRFC or tXS). We only take the slots once every rank is quiet and no
obligation is open, because the refresh engine could otherwise keep one timer running for as
long as its pull-in allows, and an owned wait must not hold back an RFMab. OWN gives two cycles
for ``o_seq_own`` to take effect in the subchannel multiplexers before ``i_settled`` is read,
and COPY covers the cycle the register block needs to update the active set and the two
register stages of the reload tables. The issue stage's block masks follow a cycle after the
reload tables, in cycle c + 4 for a copy in cycle c. They correct the commands of the previous
cycle, so from c + 4 on they hold the new set for every command from c + 3 on, and the slots
are owned through c + 3. An assertion in ``tmc_sched_corr_table`` checks that no correction
reads masks that differ from their table input, which would be masks of the old set.

Budgets and limits
~~~~~~~~~~~~~~~~~~

The instruction fetch is a 64-to-1 select of 43 bits into a register, and the request gating is
a few gates behind registers, so nothing here is near the clock. The unit has no RAM.

Known limits:

* The four owned cycles from the copy pulse are not pre-empted, and neither is a RESET
  instruction, so an obligation that opens in them waits for their end. An Alert during a
  RESET opens none anyway, because the PRAC manager keeps no obligation while the DRAM reset
  pin is low.
* After a DRAM reset the refresh phases start again, so an urgent REF can still reach the
  devices before the program has initialized them if the program runs for more than
  ``postpone_max`` tREFI after the reset.
* An urgent REF waits for the end of a quiet wait while no obligation is open, so a quiet
  wait of a tREFI or more can lose a tick.
* Host requests to a rank in self-refresh wait until software clears ``sr_req``, except during
  a quiesce drain, which wakes the rank so that the drain ends.
* A command pulse while a sequence runs is dropped, not queued, and sets the sticky
  ``IRQ_RAW.seq_rejected``. Software waits for ``busy`` to fall.
* In timing-safe mode a quiet wait longer than the gap between two windows never ends, because
  the cadence's commands restart it, and the cadence's commands to a subchannel held by a RESET
  instruction are not issued.


Budgets
-------

================================= ===========================================================
Budget                            Figure
================================= ===========================================================
Clock                             2.08 ns at the ASAP7 slow corner, about two 32-bit adds per
                                  stage
Idle page-hit read, request side  AR handshake to RD on the PHY in at most 6 cycles (AR
                                  register, arbiter pick, map and lookups, insert, issue, PHY
                                  register)
Idle page-hit read, return side   Last read UI to first R beat in at most 4 cycles (assembly,
                                  syndromes, locate and correct, R register)
Idle page-hit read, total         Programmed latency plus at most 10 cycles
Column rate                       One CAS per subchannel per cycle, sustained
Insert rate                       One read and one write per subchannel per cycle
Reorder buffer                    One line written and one read per bank per cycle
ABO window                        180 ns is 684 CK (85 cycles) at DDR5-7600 and 288 CK (36
                                  cycles) at DDR5-3200. The drain takes at most tRAS plus tRP
                                  (68 ns), or CWL plus burst plus tWR plus tRP
Layout                            every layout target under about 60,000 cells, with the
                                  scheduler, timing engine, reorder buffer and PHY interface
                                  laid out by their parts
================================= ===========================================================

The paths to watch are the 64-entry age-matrix pick with its field select (marginal), the
issue-stage loop, the insert stage, the write-buffer read-modify-write, the ECC decode
and the R output select. Each has a stage of its own.
