Verification
============

The block is verified at the top level by a class-based SystemVerilog testbench under
Verilator. Four AXI4 master agents and an APB master drive ``tmc_top``, and each subchannel
ends at a PHY model that holds one DDR5 rank model per rank. A transaction-level reference
model, written from the Interface document, says what every response may contain, and a
scoreboard compares each response with it. The expected values come from the reference model
and from the testbench's own RS(10,8) code, never from the design.


Testbench
---------

The testbench is cycle based. At every rising clock edge ``tb_top`` calls the environment once.
The environment first observes the cycle that has just ended (the outputs of the design and
the inputs it was given) and then computes the inputs of the next cycle, which ``tb_top``
applies with non-blocking assignments, like the outputs of a flop. Every model therefore sees
exactly what the design saw, and a handshake is simply valid and ready high in one observed
cycle. Tests run as a separate thread that only queues work and waits for the environment's
cycle event, so no test touches a pin.

.. list-table:: Testbench classes
   :header-rows: 1
   :widths: 28 72

   * - Class
     - Job
   * - ``tmc_tb_env``
     - Builds the models, advances them once per cycle, drives reset and runs the watchdogs
   * - ``tmc_tb_axi_master``
     - AXI4 master of one port. Drives AW, W and AR from its queues, applies random R and B
       backpressure and gaps, and checks the slave side of every handshake
   * - ``tmc_tb_axi_txn``
     - One burst (INCR, WRAP, FIXED, any length, sizes 1 to 32 bytes), with payload, beat
       addresses, expected response and timestamps
   * - ``tmc_tb_apb_driver``
     - APB4 master, one transfer at a time, programs the registers by their generated offsets
   * - ``tmc_tb_phy_model``
     - PHY of one subchannel. Reads the command slots and write UIs, checks the bus-wide rules,
       returns read UIs and drives Alert
   * - ``tmc_tb_ddr5_device``
     - One rank: storage, bank state, per-row activation counters, Alert and the timing check
   * - ``tmc_tb_ecc``
     - RS(10,8) over GF(2^8) and the x4 and x8 burst layouts, for checking written bursts and
       for error injection
   * - ``tmc_tb_ref_model``
     - Memory image, allowed values, expected responses and the throughput bound
   * - ``tmc_tb_scoreboard``
     - Checks every R beat and B response against the reference model, counts forwards,
       merges and read-modify-writes
   * - ``tmc_tb_coverage``
     - Covergroups
   * - ``tmc_tb_test``
     - The tests, selected with ``+test=<name>``

The settings of a run (timing set, geometry, PHY latencies, scheduler and maintenance
settings) are held by ``tmc_tb_config``. A timing set file is loaded with ``+timing=<file>``, and single fields can
be overridden with plusargs of the same name (for example ``+page_policy=1``). The testbench
chooses its own address map and programs it. Consecutive lines go to alternate subchannels,
then over the eight bank groups, the line columns, the banks, the rank and the row, and the
bank-group, bank and subchannel bits are XORed with row bits.

Every test starts from the same base configuration. With the ports disabled, software
programs the geometry, the address map, the scheduler and PHY settings and both timing sets,
releases DRAM reset and loads a short cold-start program: three MRWs, an MPC ZQ calibration
start, a wait of 480 cycles (tZQCAL), the MPC ZQ latch, a wait of 16 cycles and END. It starts
the program, polls ``SEQ_STATUS`` until the sequencer is idle with ``init_done`` set, writes
the PRAC, RAS and power settings, turns refresh on (all-bank, postponement limit 4, pull-in
limit 2) and enables the ports last. PRAC, RAA, throttling, timing-safe mode, power-down and
the scrubber stay off unless a test turns them on. ``+maintenance=0`` skips the program and
the maintenance registers, for a design that has none.

Invariants checked on every run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* No command violates a programmed timing, at CK resolution.
* Every R beat carries a value that the ordering rules allow, on every byte lane the beat
  addresses, and the response its line must have. Every line of a read burst is also checked
  as a whole, so a read that sees part of a write is caught.
* Each rank sees exactly the cold-start program before any other command, no command reaches
  a subchannel while its DRAM reset is asserted or the sequencer is parked, and the refresh
  debt of every rank stays within its programmed limits.
* No AXI transaction is lost, duplicated or reordered within an ID. R beats must belong to
  the oldest outstanding read of their ID, RLAST must fall on the last beat, and bursts of one
  port are never interleaved. B responses must leave each port in AW order. At the end of a
  test every burst must have completed.
* The slave side of the AXI handshakes holds RVALID and BVALID until ready with a stable
  payload. AW and AR ready stay low while a port is disabled, and W is taken only after its
  AW.
* In reset every ready and valid, PREADY, every command slot and write enable, ``o_irq``,
  ``o_phy_clk_chg_req`` and ``o_dram_reset_n`` are low. This is checked from the second
  reset cycle on, because registered outputs change only at the first edge of reset.
* Every written burst has the right check symbols, or zero check lanes with ECC disabled.
* At the end of a test the command bus must fall quiet for 300 cycles within 100,000 cycles,
  so a queued write that never issues, or a bank that keeps being opened and closed, fails
  the test.
* A cycle watchdog fails the test after ``+max_cycles`` cycles (400,000 by default), after
  20,000 cycles with bursts pending and no AXI response, or after 1,000 cycles of an APB
  transfer waiting for PREADY.

Any violation prints ``TEST FAILED:`` with the reason and ends the run with ``$fatal``.


Device and PHY models
---------------------

The PHY model reads both command slots every cycle. A command at phase p of cycle c is at CK
``8c + p``. The model checks that slot 0 carries only column commands and slot 1 the others,
that no command is ``NOP`` with valid set, that unused fields are zero, that the rank is
enabled, and that no CK of the CA bus is used twice, counting the second CK of ACT, RD, RDA,
WR, WRA, MRW and MRR and the spill of a phase-7 two-CK command into the next cycle. The two
commands of a cycle are then handed to their ranks in CK order.

Each rank model keeps its bank state and the CK of the last command of every kind per bank,
bank group and rank, and checks each command against the timing set as programmed:

.. list-table:: Timing checks
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Constraints
   * - ACT
     - Bank closed, tRP after its precharge, tRC, tRRD_L in the bank group, tRRD_S in the
       rank, tFAW over the last four ACTs, tRFCsb of its bank index, tREFSBRD after any REFsb
   * - RD, RDA
     - Bank open, tRCD, tCCD_L and tCCD_S after reads, tWTR_L and tWTR_S after the end of
       write data (CWL + 8 after the WR)
   * - WR, WRA
     - Bank open, tRCD, tCCD_L_WR after writes in the bank group, tCCD_S after writes
   * - PREpb, PREab, and the precharge of RDA (``T + tRTP``) and WRA (``T + CWL + 8 + tWR``)
     - tRAS, tRTP, tWR (CWL + 8 + tWR after the WR)
   * - REFab, RFMab, REFsb, SRE
     - Banks closed with tRP done, and except for RFMab the alert quiet time after the last
       ACT or precharge
   * - Every command
     - Not inside tRFC, tRFM, tXP after PDX, tXS after SRX, tMRW after MRW, tMRR after MRR,
       only PDX in power-down and only SRX in self-refresh. MRW and MRR keep tMRD after MRW,
       and PDX keeps tCPDED after PDE

The PHY model adds the rules that span ranks. Every data burst takes eight CK of the data bus
(from ``T + CL`` for a read and ``T + CWL`` for a write), no two bursts overlap, bursts of
different ranks keep tRTRS apart, and a WR comes at least tRTW after any RD.

For a WR at CK T the model expects UI k of the burst at UI time
``2 * (T + CWL + PHY_WR_OFF) + k`` with its enable set, and any other enable is an error. The
burst is created in the rank's storage when the WR command is seen and filled when its last UI
arrives, so a later read sees DRAM command order. For a read it returns UI k at
``2 * (T + CL + PHY_RD_LAT) + k`` with valid set. For the timeout test one chosen read can be
held back by a number of cycles. Every later read is held back with it, because a PHY returns
bursts in issue order.

PRAC and the ABO window
~~~~~~~~~~~~~~~~~~~~~~~

Each rank counts activations per row exactly. When a row reaches the back-off threshold
(``+alert_threshold``, 0 turns it off) the rank asserts Alert, and the pin reaches
``i_phy_alert`` ``+alert_latency`` cycles later. The rank releases Alert at its next RFMab,
which also resets the highest counter of every bank. A row still at the threshold asserts
Alert again at the rank's next ACT, so every episode gives the controller a new rising edge.
The PHY model can add Alert pulses of 2 to 8 cycles at random (``+random_alert``, pulses per
million cycles), during an RFMab sequence (``+alert_in_sequence``) or inside tRFC and tRFCsb
(``+alert_in_refresh``).

The PHY model checks the window rule of the Interface document for every Alert edge and every
rank that is not in self-refresh at CK ``8R``. The window starts at ``S = 8R``, or where tRFC,
tRFM or tXS ends if the rank is inside one that started before cycle R. tRFCsb never moves it.
Every Alert keeps its own window, with its own ``S``, deadline and ACT count, until the rank's
first RFMab in cycle R or later. The checker requires:

* at most ``act_limit`` ACTs to the rank at CK ``S`` or later before that first RFMab, for
  each window on its own;
* that first RFMab no later than ``S + tABO`` of each window it closes;
* ``N`` RFMab (``rfm_count``, with values other than 1, 2 and 4 taken as 4) and no ACT to the
  rank between the first and the last of them;
* no REFab to the rank in cycle R itself, because it would not postpone the window;
* with PRAC on and neither RAA nor timing-safe mode, no RFMab to a rank that has no open
  obligation, so an Alert never gets more than ``N``;
* no SRE and no clock-change request while an obligation is open, and none open at the end.

Each Alert takes ``prac_en``, ``act_limit`` and ``rfm_count`` from ``PRAC_CTRL`` as it stood
in cycle A + 1, the cycle that sees the edge. The PHY model keeps the last few values written,
each from the cycle after the access phase of its write, so a write inside an open window
changes only the Alerts that come after it. For example, with ``act_limit`` 3 at the edge and
0 written two cycles after R, the window may still take three ACTs, and the next Alert none.

While ``o_dram_reset_n`` of the subchannel is low the checker keeps no obligation. The first
cycle with the pin low drops every open one, and an Alert whose reference cycle R or the cycle
before it has the pin low opens none, so an RFMab sent for such an Alert fails by the rule
above. Both cases are counted for the tests.

With RAA mode on, the rank model also keeps the rolling count of every bank as the controller
must keep it: plus one per ACT up to 2047, minus the RFM amount from every bank at RFMab, minus
the REF amount from every bank at REFab and from bank ``ba`` of every bank group at REFsb, never
below zero, and zero in every cycle with the DRAM reset asserted. Outside timing-safe mode an
RFMab to a rank with no open obligation must then come from these counts, so a bank of the rank
must be at or above the initial threshold, or must have been within the last 40 CK, because the
request runs a few cycles behind the counts. An RFMab drawn by a count that the controller kept
through a DRAM reset, or that a REFsb should have lowered, fails this rule.

A second Alert reloads the count of every awake rank to its own ``N`` and adds its own window, so a
window that is still waiting for the first RFMab keeps its ACT count and its deadline. A rank
that had already received the first RFMab of its sequence gets no ACT until the reloaded count
is served, however many Alerts reload it in the meantime. An RFMab before cycle R still belongs
to the earlier obligation. For example, with ``act_limit`` 1, an Alert, one ACT, a second
Alert five cycles later and another ACT before any RFMab, the second ACT is the second one
after the first window's ``S`` and fails. The checker takes ``tABO`` from the timing set in
force, so it follows a speed-bin change.

Timing-safe cadence
~~~~~~~~~~~~~~~~~~~

The PHY model follows ``PRAC_CTRL`` and ``PRAC_TS`` as they apply after each write and places
the cadence points of the Interface document from the first cycle E with ``ts_en`` seen set.
A point takes its RFMab count, REFab spacing and tRFM in cycle ``P_k - 3``, and the period and
lead of the next point, so a write inside a sequence applies from the next point. For every
point the checker requires:

* every RFMab and REFab of the point to each rank on the slots at exactly its CK, unless the
  rank was in self-refresh in cycle ``P_k - 3``;
* no ACT, RD, RDA, WR, WRA, PDE, SRE, MRW, MRR or MPC to any rank from cycle ``P_k - TS_LEAD``
  to cycle ``P_k + N*G + 2``;
* no other RFMab or REFab inside the window, no RFMab off the cadence without an open
  obligation, and no REFsb.

A point whose window sees an open obligation may have its commands moved. Its RFMab are then
not counted, but each rank must still get its REFab before the next window opens. Outside the
windows a REFab off the cadence is accepted, because the quiesce of a speed-bin change issues
one. A write that clears ``ts_en`` drops whatever the current point still owes.

The alert quiet time is checked twice. The rank model keeps the timer of the Interface document
(see below), and the PHY model checks what the timer is for: a rank whose own Alert reaches the
pin must not be in self-refresh at that Alert's reference CK. A rank counts as the source when
its device model has Alert raised, or when the Alert sweep placed the edge as that rank's own
(see `Alert sweep`_). A failure names the SRE, the CK at which the Alert was on the pin and the
reference CK.

Refresh
~~~~~~~

The refresh check of a rank follows the tREFI phase and the debt of the Interface document
cycle by cycle. The phase starts in the cycle after the access phase of the write that sets
``REF_CTRL.enable``, at 0 for rank 0 and at ``tREFI / 2`` for rank 1. It grows by 8 CK in every
cycle, or by 16 CK in a cycle whose temperature flag is set, and the rank ticks in the cycle in
which it reaches tREFI. The flag of a cycle is the one driven two cycles earlier, as the two
synchronizer flops deliver it. In self-refresh the phase is held at 0, and since the power
state changes in the cycle after the command, the cycle of an SRE still counts and the cycle of
an SRX does not. A tick adds one to the debt, and a REFab or a REFsb that completes a round
over every bank index subtracts one, both at the end of the cycle. The checks are:

* a tick with the debt at ``postpone_max`` (0 read as 1, values above 8 as 8) and no REF in
  the same cycle is lost, and that fails the test;
* no REFab or REFsb is on the slots while the debt is ``-pullin_max``, whichever unit issues
  it and whether or not a REFsb completes its round, unless a tick falls in the same cycle. In timing-safe mode the cadence's REF at
  the limit is not counted and a tick at ``postpone_max`` is lost, and neither fails, because
  the specification leaves that schedule to software;
* no ACT reaches a rank whose debt was ``postpone_max`` in the previous cycle, that is at the
  end of the cycle before it. The ACT in the cycle right after the tick therefore passes, and
  this covers the REF owed after an Alert sequence on an urgent rank;
* every bank index gets exactly one REFsb per round, and tRFCsb and tREFSBRD are kept;
* with RAA mode on, the rolling count of every bank (plus one per ACT, minus the programmed
  amounts at RFMab and REF, never below zero) stays at or below the maximum threshold. A
  REFsb lowers only the banks it refreshes.

For example, with tREFI 6243 CK and refresh enabled by a write whose access phase is in cycle
w, rank 0 ticks in cycles ``w + 781`` and ``w + 1561``. At a postponement limit of 1 the second
tick is lost unless a REF to the rank is on the slots in cycle ``w + 1561``, and a REF at phase
0 of the next cycle, one CK later, fails the test.

Refresh is held at its start values in every cycle in which the subchannel's
``o_dram_reset_n`` is low or the init sequencer is parked, and no command may reach the
subchannel while it is parked. We place the park from the ports alone. The sequencer is parked
from reset. A write to ``DRAM_RESET`` that clears a bit outside the park starts a quiesce, and
the park begins in the cycle in which the pins of the cleared bits fall, on both subchannels.
A ``SEQ_CMD.cold_start`` written in cycle w while parked and with both ``DRAM_RESET`` bits set
is taken, and the rank models count from cycle w + 2, as after an enable written in cycle
w + 1. A hold that ends when a pin rises outside the park (a RESET instruction) counts from the
cycle of the rise. If software sets both bits again before any pin falls, the park cannot be
seen at the ports, and a later ``cold_start`` fails the test rather than guess its cycle.

Power states and init
~~~~~~~~~~~~~~~~~~~~~

The rank model allows only PDX in power-down and only SRX in self-refresh, and keeps tXP,
tXS, tCPDED, tMRW, tMRR, tMRD (after MRW or MPC, before MRW, MRR or MPC), tRDPDEN and tWRPDEN
before PDE and SRE, and the alert quiet time before REFab, REFsb, PDE and SRE. The PHY model
follows the loaded cold-start program: each rank must receive its MRW, MRR and MPC commands in
program order with their mode register fields, at least the programmed waits apart, and nothing
else until the waits after its last one have passed, except the RFMab of an obligation and the
REFab of a rank at ``postpone_max``, which may pre-empt any program. Before a program is loaded
no command may reach a rank. A PDE is allowed only while the debt of its rank is at most zero in
its cycle and in the next one, so a tick in the PDE's cycle makes it fail. The same maintenance
command (same code, rank and fields) to one rank must not be on the slots in two cycles less than
three apart.

Write batches are checked from what the ports show. Per subchannel the PHY model counts the
lines accepted at AW and answered with B (B means the line is in a write queue) and the WR
issued, so the writes queued and not issued lie between the answered and the accepted lines
less the WR. A run is the WR of a subchannel between two RD of host reads. The fill read of a
partial write serves the write queue and keeps the run going. Where a host read and a partial
write wait for the same line, the ports do not show which of the two an RD serves, so every RD
of that line up to its WR may be either.

A batch can also start inside a run, and the run is split wherever one may start: at an RD
that may serve a host read, at an ACT to the row of a read that is still waiting (a batch may
give way to a read whose ACT is ready and start again once the ACT has issued), and after 16
cycles without a WR, since a read batch with no column command gives way after 16 cycles and
a fill read in between does not show whether one ran. The WR count and the fall to the low
watermark start again at each split.

A run is held to ``BATCH.max`` only while a read accepted at least 32 cycles before the
previous WR still waits, its port holds fewer lines than its reorder quota of 32 (so it is in
the read queue) and no write can be past the age cap. A read that may have been forwarded from
a write to its line does not count. A WR after the accepted lines less the WR have fallen to
``WQ_WM.low`` fails only while every start that the run allows was by watermark. Such a start
needs more answered lines than ``WQ_WM.low`` queued and a row-hit read ready within two cycles
(as the rank timings show) in every cycle from four cycles before the split, and in the
``ceil(tRCD / 8) + 7`` cycles before the WR after it, which rules out a batch that a give-way
started. A read counts in a cycle only if its line gets no RD in that cycle or the next,
because a read picked for the next cycle may already have left the queue. The check is off
with the scrubber on and after a write met a queued one to its line.

A speed-change program and a cold restart are followed in the same way from the test's pulse
on, except that the drain before the program may issue anything. From the first program command
until the waits after the last one only RFMab may come between program commands, and REFab to a
rank whose debt, counted with the early ticks, is at ``postpone_max``. An MRW, MRR
or MPC that no loaded program has due fails, so a program command served twice is caught, as
are a second REFab inside tRFC (the rank model's tRFC) and an RFMab above ``N`` (the window
rule).

The PHY model answers the clock-change request after ``+clk_ack_delay`` cycles (24) and holds
the acknowledge until the request falls. The request must find every rank in self-refresh,
with no obligation open and the alert quiet time over, and no command may be issued while it
is high. In the cycle the acknowledge is driven the checkers take the shadow timing set.

For a shadow apply without a clock change the copy cycle c is not seen at the ports. The PHY
model therefore takes every run of six command-free cycles after the pulse (cycles ``c - 2``
to ``c + 3``) as a candidate, with the latest c of the run, provided that every constraint of
the old set has ended by the end of cycle c. Each candidate goes on with its own copy of the
rank models, in the new set and with their history dropped, while the models without the copy
go on in the old set. A command that breaks a rule drops the models it breaks, and the test
fails only when none is left. Once the sequencer reports the apply done, the latest candidate
that is left becomes the rank models. Until then the bus rules and the ABO windows use the old
set, and a candidate's tREFI takes effect in cycle ``c + 4`` rather than ``c + 1``.

Storage is sparse and holds whole 640-bit bursts keyed by rank, bank group, bank, row and
line column. A location never written reads as zero, which is a valid codeword. Each
written burst is checked against the testbench's own encoder. A burst is accepted with wrong
check symbols only if every codeword differs by the same pair and the test has made that
line uncorrectable, which is how a poisoned line is written.


Reference model
---------------

Allowed values
~~~~~~~~~~~~~~

The model keeps, for every line ever written, the writes to it as records: the AW handshake
cycle (start), the B handshake cycle (done), the data and the byte mask. A read is issued in
the cycle of its AR handshake (``t_ar``) and checked when each R beat arrives (``t_now``).
Record B is ordered after record A when B's AW handshake came after A's B handshake, or when
both came from one port and B's AW came later.

For one byte of a line, the values a read may return are:

1. the value of every record that wrote the byte and was done before ``t_ar``, unless another
   such record that also wrote the byte and was done before ``t_ar`` is ordered after it;
2. the value of every record that wrote the byte, started no later than ``t_now`` and was not
   done before ``t_ar`` (a write concurrent with the read);
3. the initial value (zero, or the DRAM content after a reset), if no record that wrote the
   byte was done before ``t_ar``.

For example, port 0 writes A and gets B in cycle 100, and port 1 writes B with its AW in
cycle 90 and its B in cycle 130. A read with its AR in cycle 120 may return A or B. The same
read with its AR in cycle 140 may also return either, because the two writes overlapped and
their order is free. Had B's AW come in cycle 105, only B would be allowed at cycle 140.

This check alone is made per byte and would accept a line torn between two writes. Each
line of a read burst is therefore also checked whole when the burst ends. A byte is a
witness of write W when its value is one that only W can give among the allowed values. Once
a line has a witness of W, every other byte that W wrote and the read returned must show W's
value or the value of a write that may come after W, that is one that is not ordered before
it. Anything else, such as the value W replaced, means the line was torn. For example, if
port 0 writes the whole line as 0x11 and gets its B, and port 1 then writes it as 0x22 while a
read is outstanding, the read may return all 0x11 or all 0x22, but 0x22 in the upper half
with 0x11 in the lower half fails.

A record is dropped once every byte it wrote is overwritten by a record ordered after it that
was done before the oldest open read, so the history stays short. A reset loses every queued
write, so the model then takes the DRAM content of each line as its new initial value, and a
line whose write data was cut off by the reset may return anything.

Responses
~~~~~~~~~

.. list-table:: Expected responses
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Expected
   * - FIXED, reserved burst type, size above 32 bytes, WRAP with a bad length or an
       unaligned start
     - SLVERR, zero read data, no DRAM access
   * - Otherwise any line at or above the programmed capacity
     - DECERR, zero read data, no DRAM access
   * - Read line made uncorrectable by the test, or poisoned by a partial write over it
     - SLVERR until a full-line write
   * - Read line of a fenced subchannel, AR more than four cycles after the timeout
     - SLVERR
   * - Read line of a fenced subchannel, AR earlier
     - OKAY with an allowed value, or SLVERR
   * - Every other read line
     - OKAY with an allowed value
   * - Write
     - The burst's response in AW order, OKAY on a fenced subchannel as well

The timeout cycle is computed by the PHY model from the held-back read: the end of the cycle
that holds its last expected UI, plus the programmed read window.

Throughput bound
~~~~~~~~~~~~~~~~

The bound is the data-bus time that a traffic pattern needs at least on one subchannel, and
the bound on utilization is the burst time divided by it. For a pattern of R reads and W
writes of one line each (N = R + W), A activations over K ranks and G bank groups, and write
batches of ``B = min(BATCH.max, WQ_WM.high - WQ_WM.low)`` writes:

* bus time ``N * max(8, tCCD_S)``;
* bank-group time ``(R * tCCD_L + W * tCCD_L_WR) / G``;
* activation time ``(A / K) * max(tRRD_S, tFAW / 4)``;
* turnaround ``ceil(W / B) * ((tRTW - 8) + (CWL + tWTR_S))`` when the pattern has both reads
  and writes.

The time needed is the largest of the first three plus the turnaround. With all-bank
refresh on and one rank it is divided by ``1 - tRFC / tREFI``, because the data bus has no use
during tRFC. The bound is ``8 * N`` divided by the time needed, at most 1. A and G are taken from the stimulus, not from the design:
an activation is counted for every line whose bank last served another row in stimulus order,
or for every line under the closed page policy. For sequential 64-byte reads at DDR5-3200 the
bound is 1.0, and for a random 2:1 mix at DDR5-7600 with one rank it is set by tFAW (51 CK per
four ACTs, so about 0.63 before the turnaround).

Utilization is measured from the data-bus start of every burst on both subchannels. The first
and last tenth of the bursts are left out. Utilization is 8 CK per kept burst divided by twice
the time between the first and the last kept start, so two fully busy subchannels give 1.0. It
is compared with the mean of the two subchannels' bounds.


Timing sets
-----------

The timing sets in ``dv/tests/cases/timing`` hold the nanosecond figures of JESD79-5C, DDR5
SDRAM (speed-bin tables and timing parameters by speed bin), rounded up to whole CK. tRP, tRAS
and tRC are the PRAC-lengthened values (36, 16 and 52 ns), and tRFM is taken equal to tRFC.
The 32-bank sets model 16 Gb devices and the 16-bank sets 8 Gb devices.

.. list-table:: Timing sets (CK)
   :header-rows: 1

   * - Parameter
     - DDR5-3200 (0.625 ns)
     - DDR5-7600 (0.263 ns)
   * - CL, CWL, tRCD
     - 26, 24, 26
     - 62, 60, 62
   * - tRP, tRAS, tRC
     - 58, 26, 84
     - 137, 61, 198
   * - tRRD_S, tRRD_L, tFAW
     - 8, 8, 32
     - 8, 19, 51
   * - tCCD_S, tCCD_L, tCCD_L_WR
     - 8, 8, 32
     - 8, 19, 76
   * - tWTR_S, tWTR_L, tRTP, tWR
     - 4, 16, 12, 48
     - 10, 38, 29, 114
   * - tRTRS, tRTW
     - 2, 12
     - 4, 16
   * - tRFC, tRFCsb (16 Gb)
     - 472, 208
     - 1121, 494
   * - tRFC, tRFCsb (8 Gb)
     - 312, 184
     - 742, 438
   * - tREFSBRD, tMRW, tMRD, tMRR
     - 48, 16, 23, 23
     - 114, 38, 54, 54
   * - tXP, tCPDED, tREFI, tABO, tALERT_QUIET
     - 12, 8, 6240, 288, 96
     - 29, 19, 14820, 684, 228
   * - tRDPDEN, tWRPDEN (CL + 9, CWL + 9 + tWR)
     - 35, 81
     - 71, 183
   * - PHY_RD_LAT, PHY_WR_OFF, RD_WINDOW
     - 8, 2, 8
     - 12, 2, 8

.. list-table:: Timing set files
   :header-rows: 1

   * - File
     - Devices
   * - ``ddr5_7600_x4_1r_32b.txt``
     - x4, one rank, 32 banks
   * - ``ddr5_7600_x8_2r_32b.txt``
     - x8, two ranks, 32 banks
   * - ``ddr5_7600_x4_2r_16b.txt``
     - x4, two ranks, 16 banks
   * - ``ddr5_3200_x4_1r_32b.txt``
     - x4, one rank, 32 banks
   * - ``ddr5_3200_x8_2r_32b.txt``
     - x8, two ranks, 32 banks
   * - ``ddr5_3200_x8_1r_16b.txt``
     - x8, one rank, 16 banks


Running
-------

The testbench is built like every other bench, from the repository root::

   dv/build_bench.sh dv/tb/files.f tb_top build/top 4
   build/top/sim +test=random_mix +timing=dv/tests/cases/timing/ddr5_7600_x4_1r_32b.txt

``dv/run_tests.sh`` builds it and runs every line of ``dv/tests/tests.txt``. A test listed in
``dv/known_issues.txt`` names, in double quotes, an extended regular expression for its one
expected failure message (for the random mix, the utilization message of its target). The
runner reads the log of a failing listed test and counts it as a known issue only if its single
``TEST FAILED`` line matches that expression and the log holds no other error, assertion or
crash. Any other failure of a listed test, a time-out included, fails the run. A seed is given
with ``+verilator+seed+<n>``, and ``+verbose=1`` prints APB transfers and commands
(``+verbose=2`` adds AXI handshakes). ``+trace_line=<hex>`` follows one line address through
its AXI bursts, its DRAM commands and its write data, which is usually the quickest way into a
data mismatch. ``+no_wrap`` turns the random WRAP bursts into INCR bursts, for diagnosis only.

For coverage, add ``--coverage-user`` to the build, give each run its own data file with
``+verilator+coverage+file+<file>``, and merge and read them with::

   verilator_coverage --write merged.dat build/top/cov/*.dat
   verilator_coverage --annotate build/top/annotated merged.dat

The covergroup bins are listed per source line of ``tmc_tb_coverage.svh`` in the annotated
file, with their hit counts.

The measurements print one line each, for example::

   METRIC seq_read_util_7600 0.930 bound 1.000 target 0.90
   METRIC idle_hit_latency_3200 14 bound 5 target 15

The utilization target is a fraction of the bound, and the latency target is the programmed
latency plus 10 cycles. A missed target fails its test.

Each utilization test also explains where the data bus stood idle. Over the same middle 80%
of the bursts, every idle CK of each subchannel gets exactly one cause, and the test fails if
the causes do not add up to the idle CK counted from the bursts alone. For example::

   METRIC idle_ck_7600 54266 of 92672 CK: turnaround 5064, no candidate 32808, failed at stage 3 2079, forward 0, row slot maintenance 0, refresh 5703, queue empty 0, insert limit 0, issue phase 8612
   METRIC row_slot_7600 ACT or PRE 4823, candidate not issued 1483, maintenance 9, empty 6463 cycles
   METRIC act_rate_7600 0.634 of the tFAW and tRRD_S limit (4837 ACT in 97230 CK)

An idle CK inside a change of direction is a turnaround up to the least gap that the
programmed timings allow (CL plus tWTR_S after a write burst, tRTW plus CWL minus CL minus
eight after a read burst). Any other idle CK is charged to the controller cycle whose column
command would have started a burst there, with the latency of the burst that came next. That
cycle's cause is taken in this order:

.. list-table:: Idle-cause classes
   :header-rows: 1
   :widths: 26 74

   * - Cause
     - The column slot of that cycle
   * - issue phase
     - carried a burst, which started later in the cycle than the idle CK
   * - refresh
     - found every rank inside tRFC or tRFM of a REFab or RFMab, or a maintenance request
       draining the rank
   * - queue empty
     - found both queues empty, or the queue of the current batch empty
   * - forward
     - was taken by a forward, which puts no burst on the bus
   * - failed at stage 3
     - had a candidate in stage 3 that did not issue
   * - row slot maintenance
     - had no candidate while the row slot carried a maintenance command
   * - insert limit
     - had no candidate while an AXI master held requests back at its outstanding limit
       (64 reads or 32 writes per port), so the queues were not refilled
   * - no candidate
     - had no candidate for any other reason

The turnaround, the bursts, REFab and RFMab come from the PHY command stream, and the
outstanding limits from the testbench's own masters. The rest comes
from a probe in ``tb_top`` that reads a few scheduler signals by hierarchical reference (the
stage 3 column and row candidates, the column done flag, the slots, the queue counts, the
batch mode and the maintenance drain). It is a diagnostic probe only. No check of the design
depends on it, except that the test fails when the probe and the PHY disagree about a column
command, which would make the breakdown wrong. The row-slot line counts the cycles of the
window by what the row slot did, and the ACT rate is the ACT count against the tFAW and
tRRD_S limit.

The same tests account for the row slot in the same window. A controller cycle is open for an
ACT when tFAW and tRRD_S, counted from the ACTs on the PHY with the programmed timings, allow
one to some rank at one of its phases. Every open cycle without an ACT gets exactly one cause,
and the test fails if the causes do not add up to the open cycles less the ACTs of the window,
or if the probe and the PHY disagree about an ACT. For example::

   METRIC act_slot_7600 6338 of 11162 cycles that allowed an ACT had none (4824 ACT): refresh or maintenance 959, precharge 0, no queued miss 240, every miss to an open bank 799, bank timing 3537, held by a gate 76, no ACT candidate 0, failed at stage 3 727
   METRIC act_slot_timing_7600 tRP 3531, tRC 0, tRRD_L 6, other 0
   METRIC act_slot_gate_7600 refresh block 0, PRAC 0, port budget 0, cap of the current batch 0, cap of the next batch 0, re-check 76
   METRIC act_slot_stage3_7600 no candidate 0, precharge candidate 0, failed on same bank 0, gate 0, tRP 353, tRC 0, tRRD_L 209, other timing 0, CA bus 165
   METRIC queue_occupancy_7600 subchannel 0 read median 19, 0.005 at 64, write median 29; subchannel 1 read median 15, 0.000 at 64, write median 6; every AR ready low 0.589

The ACT on the PHY in cycle C was decided by stage 3 in C - 1, from a row candidate that
stage 2 picked in C - 2 from the stage 1 bits of C - 3. The probe therefore reads stage 3 in
C - 1 and stage 1 in C - 3, and only the ranks that the timings allowed count. The first
line also counts the ACTs that the second row candidate of stage 3 issued. A queued miss
is an entry that needs a row command: valid, not in flight, not tied to a write (reads), with
its data in the write buffer (writes), and not a row hit. The two entries that stage 2 takes
for the row slot in C - 3 no longer count as queued, and their banks, like that of an ACT of
stage 3 in C - 3, count as open. The cause is the first that applies:

.. list-table:: ACT-slot causes
   :header-rows: 1
   :widths: 26 74

   * - Cause
     - The cycle
   * - refresh or maintenance
     - carried a maintenance command in the row slot, or found every rank inside tRFC or tRFM
       of a REFab or RFMab or drained for maintenance
   * - precharge
     - carried a PREpb in the row slot
   * - failed at stage 3
     - had a row candidate to a closed bank in stage 3 (the first of the two, if both are)
       that did not issue, because a column command went to its bank, an ACT gate closed, bank
       timing held it (named as below), or no CA phase was left beside the column command
   * - no queued miss
     - found no queued miss in stage 1
   * - every miss to an open bank
     - found every queued miss to an open bank, whose row must be closed first
   * - bank timing
     - found every miss to a closed bank without the soon bit of its ACT from the timing
       engine. The bank that comes free first names the constraint: tRP (from the PREpb, or
       from tRTP after an RDA and CWL + 8 + tWR after a WRA), tRC, tRRD_L, or another one when
       the PHY's commands show none of these
   * - held by a gate
     - found misses to a closed bank with their ACT timing met, none of them ready for the row
       pick. Each held entry counts at the first gate that holds it, in the order refresh block
       (an urgent REF), PRAC (ABO window, ACT limit, RAA bank block), port ACT budget, cap on rows
       opened ahead of the running batch, the same cap of the next batch, re-check (an entry
       blocked after a failed stage 3 check, or in the bank of a stage 3 candidate), and the
       cycle goes to the gate that holds the most entries
   * - no ACT candidate
     - had a miss ready for the row pick in stage 1 but no ACT candidate in stage 3. The stage 3
       line tells the cycles with no row candidate from those whose candidate was a precharge
       that did not issue

The occupancy line gives the median number of entries of each queue and the fraction of the
window's cycles with all 64 read entries taken, and the fraction of cycles in which no port
asserted AR ready.

The PRAC and refresh tests print their worst case over both subchannels, for example::

   METRIC abo_acts_7600_l2 2 bound 2 alerts 131 obligations 244
   METRIC abo_first_rfm_ck_7600_l2 402 bound 684 from_reference 402
   METRIC refresh_debt_7600_l2 3 bound 4 lowest -2 pullin 2

.. list-table:: Maintenance metrics
   :header-rows: 1
   :widths: 34 66

   * - Metric
     - Meaning
   * - ``abo_acts_<bin>_l<L>``
     - Most ACTs to one rank at CK ``S`` or later before its first RFMab, against ``L``, with
       the numbers of Alert edges and met obligations
   * - ``abo_first_rfm_ck_<bin>_l<L>``
     - Most CK from the window start ``S`` to the first RFMab, against tABO, and the same from
       the reference CK ``8R``
   * - ``refresh_debt_<tag>``
     - Highest debt of any rank against the postponement limit, and the lowest
   * - ``throttle_others_off``, ``throttle_others_on``
     - Lines per cycle of the three ports that do not hammer, with the Alert count and, with
       throttling on, the hammering port's most ACTs in one interval
   * - ``throttle_scrub_intervals``
     - Intervals throttled for certain, with the scrub ACTs of the hammered subchannel in them
       and those after port 0 had spent its budget
   * - ``abo_limit_lowered``, ``abo_limit_raised``, ``abo_limit_ts_end``
     - Rounds whose window took ACTs before and after the ``PRAC_CTRL`` write, and the ACTs of
       the windows opened after it
   * - ``scrub_throttle``, ``scrub_throttle_writeback``
     - Scrub reads and write-backs of each subchannel over the throttled intervals, with the
       least bound of any interval
   * - ``timing_safe_commands_<bin>``
     - Cadence RFMab and REF compared between the two runs
   * - ``raa_worst_count_<bin>``
     - Highest rolling count of any bank against the maximum threshold
   * - ``refresh_rate_hot_over_cold``
     - REF count with the temperature flag high over the count with it low
   * - ``scrub_ue_logged``
     - UEs logged by demand reads and the scrubber on one bad line

A maintenance test whose corner case never happened (no Alert, no Alert inside tRFCsb, no REF
after an auto-precharge) fails, because then nothing was checked.


Test plan
---------

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it covers
   * - checker_selftest
     - Feeds hand-made command sequences to fresh rank and PHY models and requires each
       violation to be caught (one case per rule, listed in `Checker self-test`_), then
       one write and read through the design
   * - bringup
     - APB read of ID and an AXI read in the first cycle after reset, readies low while the
       ports are disabled, reset values, PSLVERR on reserved, read-only and locked timing
       registers, programming, then writes and read-backs on every port
   * - reset_traffic
     - Random traffic with backpressure, reset in mid-traffic, APB and AXI in the first cycle
       after it, new traffic and read-back of the lines in flight at the reset
   * - seq_rw_7600, seq_rw_3200_x8_2r
     - Sequential 256-byte writes from every port, read back by another port
   * - random_mix and variants
     - 2:1 read and write mix over every bank and port with narrow, unaligned and WRAP bursts,
       a hot set of lines so that requests meet, random R and B backpressure. Run on every
       timing set and on the closed and adaptive page policies
   * - id_order
     - Multi-line bursts of four IDs per port with R ready 25% of the time
   * - narrow, narrow_x8
     - Sizes 1 to 32 bytes, unaligned, WRAP of every length, FIXED, malformed WRAP, size 64,
       reserved burst type, exclusive, INCR bursts of 17 to 256 beats, and bursts beyond a reduced capacity (DECERR)
   * - wrap_order
     - WRAP reads of 2 to 16 beats and 4 to 32 bytes whose 128- or 256-byte container spans
       two to four written lines and starts past its first beat
   * - forward_batch
     - Design review case 1: short write batches with immediate read-back of the lines
   * - forward_stream
     - Design review case 3: a streaming reader beside write and double read-back of lines
   * - age_cap
     - Design review case 4: narrow-write flood from three ports, one reader, read latency
       bounded by the age cap
   * - merge_race
     - Design review case 5: back-to-back half-line and narrow writes to one line from one or
       two ports, with read-back
   * - rob_deadlock
     - Design review case 2: port 0 reads multi-line bursts across both subchannels with
       eight IDs and R ready 5% of the time, beside three busy ports, under the watchdog
   * - phy_timeout
     - Design review case 10: the 41st read of subchannel 0 is held past its window. Reads
       there then complete with SLVERR, the other subchannel is unaffected, the fence status
       and the timeout interrupt are set
   * - ecc_x4_chipkill, ecc_x8_symbol
     - One failed device (x4) or one symbol (x8, any of the ten, so every device and both
       check symbols) injected into stored lines, read back corrected
   * - ecc_uncorrectable_x4, ecc_uncorrectable_x8
     - Two symbols per codeword, read back with SLVERR; a partial write over a bad line is
       written poisoned, and a full write makes it good again
   * - ecc_disabled
     - Zero check lanes written and data passed through
   * - perf_seq_read_7600, perf_seq_read_3200
     - Sequential 64-byte reads from four ports, utilization at least 90% of the bound
   * - perf_mix_7600, perf_mix_3200
     - Random 2:1 mix of 64-byte accesses with closed pages and random IDs, at least 85% of
       the bound
   * - latency_7600, latency_3200
     - Idle page-hit latency from AR handshake to the first R beat, at most the programmed
       latency plus 10 cycles. A sample with a maintenance command within tRFC of it is taken
       again
   * - random_mix_seed31, id_order_seed32, merge_race_seed33
     - The same tests on further seeds and timing sets
   * - wrap_write_whole
     - random_mix on the closed page policy at a seed where a 128-byte WRAP write starts in the
       middle of a line that a waiting read then takes. The line must be inserted once, or the
       read sees the last 48 bytes of the write without its first 16
   * - line_atomic
     - Full-line writes from two ports race reads of the same twelve lines, read as two
       32-byte beats and as eight 8-byte beats, so a torn line fails the line check
   * - prac_random_7600_l0 to _l3, prac_random_3200_l0 to _l3
     - Design review case 7: full traffic on a hot set with PRAC-4, the device threshold at 24
       and random Alerts, ACT limits 0 to 3 at both speed bins. Prints the worst ACT count,
       the worst CK to the first RFMab and the worst refresh debt
   * - alert_postponed
     - Alerts while the refresh debt is at its limit (postponement limit 1, so every tick
       makes the rank urgent). Requires such Alerts to occur
   * - second_alert
     - Design review case 11: Alerts raised during PRAC-4 RFMab sequences, two ranks
   * - alert_refresh_ab, alert_refresh_sb
     - Design review case 11 and interface review case 2: Alerts inside tRFC, and inside
       tRFCsb with same-bank refresh and a window long enough that REFsb is kept
   * - quiet_ref
     - Interface review case 3: closed pages under traffic with refresh, so REF follows the
       quiet time of RDA and WRA precharges. After the traffic, each rank waits until its
       pull-in is used up and one REF has come from a tick. One read is then sent half a
       quiet time (tRCD, tRTP, tALERT_QUIET and the controller's 16 CK) before the next tick,
       so the REF of that tick must wait for the quiet time of the RDA precharge. Requires a
       REF within 64 CK of the end of such a quiet time
   * - timing_safe
     - Interface review case 4: timing-safe mode run under heavy traffic and, after a reset,
       under a trickle. The CK of every cadence RFMab and REF from the mode entry must match
       between the runs and the times the Interface document gives for them
   * - throttle
     - Port 0 alternates two rows of one bank while three ports read at random. Measures the
       other ports' throughput with throttling off and on, and requires the throttle to engage
       and the hammering port to keep within twice its budget in any interval
   * - throttle_scrub
     - Port 0 hammers as in throttle while the scrubber reads with a closed page and no other
       port sends. In every interval that is throttled for certain port 0 must make exactly its
       budget of ACTs, and scrub ACTs must go on after port 0 has been stopped
   * - throttle_budget_zero
     - ``THR_BUDGET`` 0 and ``THR_ALERTS`` 0 with Alerts on both subchannels in the middle of
       every even interval, so every odd interval is throttled. Each port sends to rows whose
       number modulo 4 is its own, so every ACT names its port. No ACT may fall in a throttled
       interval, its first cycle included
   * - abo_limit_lowered
     - One rank at DDR5-3200 with row misses on every port and ``PRAC_CTRL`` 0x30101
       (PRAC-1, ``act_limit`` 3). In each of eight rounds an Alert edge on subchannel B is
       followed by a write of 0x101 (``act_limit`` 0) whose access phase is two cycles after
       R, and a second Alert after the first window has closed. The first window may take
       three ACTs and the second none. Requires windows with ACTs both before and after the
       write
   * - abo_limit_raised
     - The same with 0x101 at the edge and 0x30101 written two cycles after R. The first
       window may take no ACT, and the windows after the write must take ACTs
   * - abo_limit_ts_end
     - Timing-safe mode (period 1500, lead 24) with ``PRAC_CTRL`` 0x30105. An Alert edge on
       subchannel B between two cadence windows, and once its window has taken two ACTs,
       0x100 is written, which ends the mode and clears ``prac_en`` and ``act_limit``. The
       window keeps its limit of 3 and its obligation is served. Requires four windows with
       exactly two ACTs when the write applies, and enters the mode again for each
   * - abo_count_change
     - ``PRAC_CTRL`` changed between PRAC-4 and PRAC-1 (``act_limit`` 2) inside the windows
       of Alerts on subchannel B: written two cycles after R either way, after the rank's
       first RFMab, and with a second Alert after or before the first RFMab that reloads the
       count to its own ``N``. The last Alert of each round must receive exactly its own
       ``N`` RFMab, counted on the slots from its R to the next ACT to the rank
   * - scrub_throttle
     - ``THR_INTERVAL`` 2000, ``THR_ALERTS`` 0 and ``THR_BUDGET`` 0, with an Alert edge on
       both subchannels 100 cycles into each of the first five intervals, so intervals 1 to 5
       are throttled. The scrubber walks lines 0x1800 to 0x183F (row 0 of bank 3 in every
       bank group of both subchannels) with ``SCRUB_INTERVAL`` 20, while every port sends
       full-line reads and writes to random rows of banks 0 to 2 and the age cap is 65535.
       In throttled intervals 1 to 4 no host ACT may issue, and each subchannel must take at
       least the bound of `Scrubber under throttling`_ of scrub reads and of scrub ACTs
   * - scrub_throttle_writeback
     - The same with a correctable error put on every scrubbed line before the scrubber reads
       it and half of the host requests writes. The host writes answered and not yet issued
       must reach 31 on each subchannel, so throttled writes fill the write queue, and each
       subchannel must also take at least the bound less one of scrub write-backs
   * - second_alert_window
     - One rank, PRAC-1 with ``act_limit`` 1, traffic that opens rows all the time and pairs
       of Alerts 5 to 40 cycles apart. Requires second Alerts that arrive before the first
       RFMab, so the ABO checker must hold each Alert to its own count and deadline
   * - third_alert_hold
     - Two ranks, PRAC-4 with ``act_limit`` 2. An Alert, a second one in the tRFM of the
       rank's first RFMab and a third one 15 cycles later. Requires reloads of a started
       sequence, during which no ACT may reach the rank
   * - ts_ref_after_obligation
     - One rank at DDR5-3200, cadence period 780 (one tREFI), lead 22, a REFab at every
       point and PRAC-2, with traffic and partial writes throughout and an Alert 2 to 23
       cycles before every point. Every point's REFab must issue, and points without an
       obligation keep their times
   * - ts_ctrl_rewrite_off, ts_ctrl_rewrite_count
     - Timing-safe mode with N = 4 under traffic, and ``PRAC_CTRL`` rewritten in the third
       slot of the fourth point, with ``ts_en`` cleared or with N = 1. The point keeps one
       REFab, traffic must resume within tRFC plus 60 cycles of the window's end, and the new
       count applies from the next point
   * - ts_power_window, ts_power_window_s11
     - Two ranks, period 260, lead 26, a REFab every third point, power-down after 6 idle
       cycles and almost no traffic, then three self-refresh stays requested at random
       offsets. No PDE or SRE may land in a window, and the cadence keeps its times
   * - ts_program_window
     - The same cadence with eight cold restarts of the program MRW, WAIT 50, MRW at random
       offsets. No program command may land in a window, and the cadence keeps its times
   * - ts_speed_window
     - Two ranks, period 400 and lead 40, with four speed-bin changes between DDR5-7600 and
       DDR5-3200 at random offsets. The quiesce must not take a window or move a cadence
       command
   * - raa_mode
     - RAA mode with PRAC off on a hot set. Requires RAA RFMab, and no bank above the maximum
       threshold
   * - raa_same_bank_refresh, raa_same_bank_refresh_7600_2r
     - PRAC-2 and RAA mode with same-bank refresh, and the ABO window widened until REFsb is
       kept (360 CK at DDR5-3200, 820 CK at DDR5-7600). Closed pages and single-line bursts to
       one hot bank per bank address and rank, six rows each, so every access is an ACT and
       each REFsb of a round lowers a different hot bank. Requires REFsb with no fallback, RAA
       RFMab and REFsb that lowered a count. ``IRQ_RAW.raa_rfm`` must match the RFMab that the
       model saw with a bank at the initial threshold, and once traffic stops no bank of an
       awake rank may stay at that threshold
   * - raa_dram_reset
     - Counts built as above under PRAC-1 with no pull-in, a hot bank within two of the initial
       threshold and an Alert forced just before DRAM_RESET is written under traffic. In the
       first cycles of the reset the model holds no count and PRAC_STATUS shows no obligation.
       After the release and the cold start, reads bring every hot bank to one below the
       initial threshold, and no RFMab and no ``IRQ_RAW.raa_rfm`` may follow. Hammering then
       resumes and must draw RAA RFMab again
   * - raa_dram_reset_restart
     - Six cold restarts under the same traffic and settings, each with a program whose RESET
       instruction follows an MRW and an Alert edge placed 1 to 6 cycles after that MRW, then
       the check of raa_dram_reset after each reset. Requires Alerts that the reset kept from
       opening an obligation
   * - temp_double, temp_double_sb
     - REF count over 16 tREFI with the temperature flag low and then high, the second about
       twice the first, with all-bank and with same-bank refresh. The counts may differ from
       exactly twice by the postponement limit plus two on each subchannel, counted in whole
       rounds of REFsb in the same-bank run
   * - pullin_idle
     - With no traffic every rank is refreshed ahead down to the pull-in limit
   * - mrr_capture
     - Cold-start program with MRW, MRR and MPC. ``SEQ_MRR`` must hold the device's value
   * - power_down
     - Bursts of traffic with idle gaps, power-down on after 48 idle cycles, two ranks
   * - self_refresh
     - Traffic, self-refresh of every rank for three tREFI, exit and read-back
   * - speed_change
     - DDR5-7600 to DDR5-3200 and back with traffic queued throughout. The checkers change
       timing sets at the clock-change acknowledge
   * - speed_change_s11408853
     - The same at a seed where rank 0 of subchannel 0 is at the pull-in limit when the
       refresh step before SRE starts, so the sequencer must skip its REFab
   * - shadow_apply
     - tRP, tRAS, tRC, tFAW, tRFC, tRFM, tREFI and tABO changed through the shadow set under
       traffic
   * - alert_sweep_*
     - Design review cases 9 and 11 and the quiet time before self-refresh: one Alert edge
       at each point of the speed-change program, the self-refresh entry, a cold restart and a
       shadow apply, at ACT limits 0 and 3 (see `Alert sweep`_)
   * - alert_power_down
     - Design review case 9: traffic to rank 0 only, so rank 1 sits in power-down while
       Alerts arrive
   * - scrub_ue_pending
     - An uncorrectable line is scrubbed every 40 cycles while demand reads of it are pending.
       Reads return SLVERR, UEs are logged with their interrupt, and nothing is written back
   * - scrub_poison, scrub_poison_x8
     - A partial write over an uncorrectable line writes it poisoned, and the scrubber then
       reads it. Both records must be POISON from a scrub read with codeword 0, syndrome
       0xF40D and device 0xF, counted as UE with no CE, the line must stay poisoned, a host
       read must return SLVERR, and a full write must make the line good again
   * - scrub_race, scrub_race_s140266603
     - Design review case 8: correctable lines scrubbed every 8 cycles while hosts write and
       read them. The host data must survive every write-back. Each injected error goes onto
       a clean encoding of what the line decodes to, so its decode is known by construction
       (one x4 device or one x8 symbol is correctable, a symbol pair with S1 = 0 is not), and
       no seed can leave a line without its error
   * - batch_throttled
     - Design review of the write-batch end rule, throttled writes holding a batch: port 3
       has spent its throttled ACT budget and keeps a write queue above the high watermark
       with writes to bank groups 0 to 3, while ports 0 to 2 read row 0 of bank groups 4 to
       7. Every read completes within the bound that the Scheduling rules give (one write
       batch of ``BATCH.max`` WR at the tFAW rate plus 16 cycles with nothing offered, the
       turnaround, twelve reads ahead, one REFab with its drain and the read latency), with
       the age cap set far above it
   * - batch_refresh, batch_refresh_s593120927
     - Design review of the write-batch end rule, a batch ended for reads that cannot issue:
       two ranks, reads to rank 1 over random rows and writes to row 0 of bank group 0 of
       rank 0, RAA mode. The writes are sent so that each subchannel holds halfway between the
       watermarks of them, unissued, for as long as reads are outstanding, because writes
       spread over every bank group drained as fast as they came and at some seeds never stood
       above the low watermark when rank 1 went busy. Whenever rank 1 is inside tRFC or tRFM
       while more than the low watermark of writes to rank 0 are queued and rank 0 is not
       busy, a WR to rank 0 must be on the PHY before rank 1's busy time ends
   * - ras_log_x4, ras_log_x8
     - CE and UE reads one at a time. Exact counts per subchannel, first and last records,
       the CE-over and UE interrupts
   * - reset_sequencer
     - Reset in mid-traffic with the scrubber running, then again while the cold-start program
       runs, each followed by an APB read and an AR in the first cycle after reset
   * - seq_refresh
     - Three cold restarts under random Alerts whose program takes five tREFI, with
       postponement limit 1, so every tick makes a rank urgent during the program. The debt
       check must hold, REFab must come between program commands, and the ZQ latch after the
       quiet wait of 480 cycles must come at least 480 cycles after the last command to any
       rank. The quiet wait is longer than half a tREFI, so the run hangs if an urgent REF
       restarts it
   * - dram_reset_late_cold_start, dram_reset_late_cold_start_7600_2r
     - ``DRAM_RESET`` cleared under mixed traffic with refresh on, the park seen in
       ``SEQ_STATUS``, the reset held for 500 cycles and released, then twelve tREFI with the
       sequencer parked before ``cold_start``. Port 3 then queues more reads than a port can
       hold during the program, so an AR is presented in the first cycle after the program
       ends (the cycle before ``o_irq`` rises on ``init_done``). Traffic and read-back follow,
       and every burst accepted before the write must complete. At DDR5-3200 and at DDR5-7600
       with two ranks
   * - bringup_refresh_early
     - ``REF_CTRL.enable`` set before the first cold start and the ``cold_start`` written
       twelve tREFI after ``DRAM_RESET`` releases the pins, then traffic for two more tREFI
   * - rda_tras_3200, wra_tras
     - Closed page policy with single-line accesses on a DDR5-3200 set without the
       PRAC-lengthened timings (tRAS 52, tRP 26, tRC 78 CK), so an RDA at tRCD would precharge
       before tRAS. wra_tras raises tRAS to 120 CK, so that CWL + 8 + tWR is shorter than
       tRAS - tRCD, and issues writes only
   * - program_refresh_dense
     - Two ranks, ``tREFI`` 1844 CK and refresh enabled before the cold start. The program is
       MPC, a RESET of subchannel A alone for 46 cycles, a plain WAIT of 1416 cycles, MRW and
       END, so every rank reaches ``P`` with the ticks of A behind those of B. The program must
       end within its own cycles plus two tREFI and four tRFC and 64 cycles, then traffic runs
   * - maint_repeat_shadow
     - Six shadow applies, each while random traffic still keeps rows open, so every quiesce
       closes them with PREab
   * - pde_debt
     - ``REF_CTRL`` with ``P`` 4 and ``U`` 0, ``tREFI`` 2071 CK, power-down after 16 idle
       cycles and short bursts of traffic with idle gaps for 60,000 cycles, so ticks meet idle
       ranks
   * - batch_max_exact, batch_low_watermark
     - Row-hit reads to one bank of subchannel A from every port, then full-line writes to other
       banks of A, with refresh off and the age cap at 65535. batch_max_exact has WQ_WM high 10,
       low 2, ``BATCH.max`` 3 and 28 writes; batch_low_watermark has high 12, low 4,
       ``BATCH.max`` 64 and 14 writes and requires a batch to reach the low watermark
   * - seq_dram_reset
     - Cold restarts with PRAC on whose program starts with a RESET of 200 cycles. In each,
       one Alert edge in the middle of the reset and one at 3 cycles before to 6 cycles after
       its last cycle. Edges whose next or reference cycle has the pin low must open nothing,
       later ones must be answered in their window, and ``ALERT_COUNTn`` must count them all.
       Refresh is off across each restart
   * - seq_reject
     - ``SEQ_CMD`` written with two commands at once and with each command while a cold
       restart or a shadow apply runs. ``IRQ_RAW.seq_rejected`` must be set exactly for the
       commands not carried out, pending in ``IRQ_STATUS`` only with its enable, cleared by a
       write of one to either register, and no rejected command may run later

Alert sweep
~~~~~~~~~~~

``alert_sweep`` places one Alert edge at a chosen point of a sequencer sequence and leaves the
verdict to the window rule and the quiet rule. The point is given by what the PHY model sees on
subchannel A, so the test depends only on the Interface document: the edge goes on
``i_phy_alert`` ``+edge_offset`` cycles after the ``+edge_nth`` command of kind
``+edge_event`` since the sequence started. ``MR`` counts MRW, MRR and MPC together, and
``PULSE`` counts from the register write that starts the sequence. The edge is a pulse of four
cycles. ``QUIET`` is the own Alert of rank ``edge_nth - 1``, placed in the cycle that holds the
CK where the alert quiet time of its latest ACT or precharge ends, the latest the timer allows.
Every new ACT or precharge to the rank moves it, until it is on the pin, and the quiet rule then
requires the rank to be awake at the reference CK. ``+edge_after_rfc`` adds tRFC, in cycles
rounded up, to the offset, which puts an edge counted from the refresh step of a speed change
on the SRE that follows it.

Each case queues random traffic on all ports, starts the sequence with more traffic waiting
behind the host hold, and then waits until the traffic has drained and every obligation is
met. PRAC-2 is used, with the device threshold and the random Alerts off, so the placed edge is
the only Alert. A case fails when its trigger never appears, when the pin was already high, or
when the edge neither opened an obligation nor found every rank asleep. A range such as
``+edge_offset=16:20`` runs one sequence for each value in one simulation, and a speed change
always swaps the two bins, so one run can hold several changes.

.. list-table:: Alert sweep points
   :header-rows: 1
   :widths: 16 34 50

   * - Sequence
     - Setting
     - Points (edge placed after)
   * - ``speed``
     - DDR5-7600 x8, two ranks, to DDR5-3200. Program at entry 16: MRW, MRW, MPC (ZQ start),
       WAIT 480, MPC (latch), WAIT 16, END
     - the pulse (1 and 24 cycles, the drain), the drain PREab, the own Alert of rank 0 at
       the end of its quiet time, the REFab step, 2 cycles before to 1 cycle after the SRE
       (REFab plus tRFC), 8 cycles after the second SRE (the clock change), the cycle after
       each SRX, the first command of every MRW and MPC instruction, 100 and 400 cycles into
       the tZQCAL wait, 8 cycles into the last wait, 16 to 20 cycles after the last command
       (the hand-back)
   * - ``selfref``
     - DDR5-7600 x8, two ranks, ``sr_req`` set as soon as the traffic has drained
     - the own Alert of rank 0 at the end of its quiet time and 2 cycles before, the own
       Alert of rank 1, the cycle after the SRE and after the SRX
   * - ``cold``
     - DDR5-3200 x8, two ranks, a cold restart with the base cold-start program
     - the pulse (1 and 24 cycles), the first PREab, the first command of every instruction,
       100 cycles into the tZQCAL wait, 8 cycles into the last wait, 16 to 20 cycles after the
       last command
   * - ``shadow``
     - DDR5-3200 x8, two ranks, a shadow apply under traffic that changes tRP, tRAS, tRC,
       tFAW, tRFC, tRFM and tABO
     - the pulse (1 and 24 cycles), the first PREab, 1 to 8 cycles after the second PREab
       (slots owned, timer wait and copy) and 9 to 24 cycles after it (hand-back)

Every point runs at ACT limits 0 and 3, each line with its own seed. The first cold start after
reset is not swept, because refresh and PRAC are held until it ends and PRAC is enabled only
after it.

On this version all 82 lines pass (``make test``). Before the sequencer was pre-empted by an
open obligation, 31 of them failed, and before tXS postponed the window, the six lines after
SRX failed too. The 82 lines took 137 seconds in all, run two at a time on a loaded machine,
on an earlier version.

.. list-table:: Alert sweep results
   :header-rows: 1
   :widths: 34 14 52

   * - Points
     - Failing lines
     - What is seen
   * - The cycle after SRX (speed change and ``sr_req`` exit)
     - 0 of 6
     - Answered since tXS postpones the window. Before that no design could meet the window,
       because tXS is longer than it at both bins
   * - All other points
     - 0 of 76
     - Window and quiet rules kept

Scrubber under throttling
~~~~~~~~~~~~~~~~~~~~~~~~~

The scrubber's reads and write-backs belong to no port, so in a throttled interval they go on
while every host request that needs an ACT waits. scrub_throttle counts, per subchannel and
throttled interval, the RD and RDA to bank 3 (scrub reads), the WR and WRA to bank 3
(write-backs) and the ACTs to bank 3, and compares each with a lower bound taken from the
Interface document with margin. Lines alternate between the subchannels and are handled one
at a time, so an interval of ``I`` cycles holds at least ``floor((I - 64 - B) / T) - 2`` lines
of both subchannels, half of them on each. Here:

* ``T = SCRUB_INTERVAL + ceil((tRP + tRCD) / 8) + ceil((CL + PHY_RD_LAT + 8) / 8) + 10 + 16``
  is one line: the interval, an ACT after a precharge, the programmed latency, the 10 cycles
  of the latency target and 16 cycles for a write batch that has issued nothing to give way.
  A write-back adds ``ceil((tRP + tRCD) / 8) + 10 + 16``.
* ``B`` adds ``ceil((tRP + tRFC) / 8) + 8`` for every REFab and ``ceil((tRP + tRFM) / 8) + 8``
  for every RFMab of either subchannel in the interval.
* 64 cycles cover host requests inserted ahead of a scrub request, and the two lines in
  progress at the ends of the interval are not counted.

At DDR5-3200 with ``SCRUB_INTERVAL`` 20, ``T`` is 63 cycles, or 100 with a write-back, and an
interval with three REFab per subchannel gives at least 10 scrub reads per subchannel (6 with
write-backs). A row of bank 3 is read at most once every 16 lines (320 cycles or more), far
longer than the idle time of 64 cycles, and no host request uses bank 3, so every scrub read
needs its own ACT and the scrub ACTs are held to the same bound. The age cap is raised to 65535 so that no host
request passes it during the run, because the batch rules for aged requests do not bound the
wait of a scrub request while every aged request is held by the throttle.

Checker self-test
~~~~~~~~~~~~~~~~~

``checker_selftest`` breaks every rule once and requires the checker to report it. For the
refresh rules it also runs the case at the boundary, which must pass, so a check that is
looser or stricter than the rule fails the test. The cases are run on fresh models, so a configuration can be made wrong on purpose, for example a window
shorter than the design's or a postponement limit of 0.

.. list-table:: Checker self-test cases
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Cases
   * - Bank and rank timing
     - tRCD, tRAS, ACT to an open bank, RD to a closed bank, tRP, tRC, tRRD_S, tFAW, tCCD_S,
       tCCD_L_WR, tWTR_L, tWTR_S, tRTP, tWR, RDA precharge, REFab with a bank open, tRFC,
       a second REFab inside tRFC, tRFM, alert quiet time before REFab
   * - Bus
     - Phase 7 spill, overlapping slots, slot rule, unused fields, rank switch, tRTW, missing
       write data
   * - ABO window
     - ACT limit 3 and 0, no RFMab in the window, a window shorter than the design's, N of 2
       with an ACT after the first RFMab, a second Alert reloading N, ``act_limit`` lowered
       from 3 to 0 two cycles after R with three ACTs (passes) and with four, a later Alert
       under the lowered limit, ``act_limit`` raised from 0 to 3 with one ACT, ``rfm_count``
       raised from 1 to 4 with an ACT after one RFMab (passes) and lowered from 4 to 1 with
       the same, an RFM count of 3 taken
       as 4, tRFCsb not postponing the window, a late RFMab after a window postponed by tRFC
       and by tRFM, a late RFMab and one ACT over the limit after a window postponed by tXS,
       a REFab in the reference cycle, a second RFMab with PRAC-1, SRE with an obligation
       open, SRE before the rank's own Alert is seen
   * - Refresh
     - Each rule at its boundary, which must pass, and one CK or one REF beyond it, which must
       be caught: a REF in the cycle of the tick at the postponement limit and one CK later,
       for rank 0, for rank 1 (half a tREFI later), for a REFsb that completes its round,
       after an SRE in the tick cycle and an SRX, and with the temperature flag set at tREFI
       6240 and 6244 CK (the flag acting one cycle early or late would move the tick); an ACT
       in the cycle after the tick that brings the debt to the limit and one CK later; a
       REFab down to the pull-in limit and one past it; a REFsb at the pull-in limit; a REFab
       past the pull-in limit before SRE; a REFab at the pull-in limit in the cycle of a tick
       and one CK before it. Also REFsb twice in one round, tRFCsb, tREFSBRD, RAA above the
       maximum threshold
   * - Power and mode registers
     - SRE and PDE inside the alert quiet time, tRDPDEN, a command in power-down, tCPDED, tXP,
       a command in self-refresh, tXS, tMRW, tMRD, tMRR, a PDE in the cycle after a tick and in
       the cycle of a tick (one cycle before the tick passes)
   * - Auto-precharge, maintenance repeats and batches
     - An RDA and a WRA whose internal precharge comes before ACT + tRAS and one at it (passes),
       an ACT inside tRP of a WRA's internal precharge, PREab to one rank two cycles apart and
       three cycles apart (passes), five WR in a batch with ``BATCH.max`` 4 and 5 (passes), five
       WR with ``BATCH.max`` 4 and an ACT after the second, to a row no read waits for and to
       the row of a waiting read (passes), with a fill read between, with the second RD of a
       line that a partial write and a host read wait for (passes), and with a fill read in a
       gap of 15 and of 16 cycles (passes), a WR after the queue fell to a low watermark of 4
       and a batch that ends at 3 (passes), the same WR past the ACT of a waiting read in a
       batch started by watermark, and with no read ready 5 cycles and 2 cycles (passes) before
       the last host RD
   * - Init, reset and clock
     - ACT before the init program, a wrong program command, a program wait too short, a
       program command repeated after the program, a REFab inside a program that follows a
       drain, a command with DRAM reset asserted, a clock-change request with a rank awake.
       For the park, with postponement limit 1 and pull-in limit 0 after a park of three
       tREFI: an MRW in cycle w + 2 after the ``cold_start`` and a REFab at the first tick
       (both pass), a REFab one cycle before that tick, a REFab right after the park as if
       refresh had run through it, an MRW in cycle w + 1, and on the subchannel whose pin
       stays high in a park through ``DRAM_RESET`` the first tick and an early REFab
   * - Reference model
     - A line torn between two writes, and a whole line that must pass


Timing engine and issue-stage correction
----------------------------------------

The timing unit bench (``dv/unit/timing``) gives ``tmc_timing`` the slots a cycle after they
issue, as the PHY interface does, and checks its masks every cycle against a history model
that leaves out the previous cycle. It also places one ``tmc_sched_corr`` per bank on the
previous cycle's slots, and the AND of the engine's masks with that correction must equal the
model's masks over every command, CA spill included. The engine's soon bits ANDed with
``tmc_sched_soon`` must equal the model's soon bits in the same way. Where a maintenance command
went to a rank in the previous cycle, the corrected masks and soon bits of that rank must be
empty.

.. list-table:: Correction tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - corr_short, corr_7600, corr_3200
     - RD, WR, RDA, WRA, ACT, PREpb, MRR and MRW at each of the eight phases of cycle t in a
       settled engine, then the corrected masks of every bank and rank in cycle t+1 and a
       second command at their first phase. The short set gives every corrected constraint
       its own value below 16 CK
   * - every rand_* and retime_* test
     - The same check on random streams, with every phase offset reached by the small set

The scheduler bench adds maint_hold, a maintenance request held for two cycles after its
grant that must be served once, and gate_next, where the gate for one more ACT must keep a
rank from ACTs in back-to-back cycles.

Its batch_runs and batch_runs_close follow the runs of WR on the slots like the top-level
checker, but with the bench's own record of the queued reads. A run ends at a host RD, at an
ACT to the row of a queued read and after 16 cycles without a WR, and it is held to
``BATCH.max`` while a read has been queued since its first WR and no write is past the age cap.
Both tests place forwarded reads beside a stream of other reads, with writes to two bank groups
that tCCD_L_WR paces and a tWTR longer than the gap between their WRs. batch_runs_close also
reads another row of the written banks, with ``AHEAD.next`` at 0. A write batch that gives way
to a forward, to a read that its own last WR has just put behind tWTR, or to a read of a bank
that it has just precharged makes a run longer than ``BATCH.max``.

The scheduler bench also checks every command against its own timing model at the falling
edge, where the model has seen every earlier command, while the design works from the
engine's masks and its correction. The model adds tRP to the refresh and RFM times and the
engine does not, so this check ends at a run's first maintenance command. At the same edge
the bench reads the registered stage 3 candidates and counts the cycles in which a second
candidate issued, and for a row candidate it asks the model why the first one could not go.
It also fails a run in which a row and a column command go to one bank in one cycle.
In rd_soon_exact the bench compares the read-soon bits that the issue stage gives stage 1 with
the model's own, for every open bank until the first maintenance command. The test requires
bits held back by a command older than the previous cycle, which the engine's bits carry, and
bits cleared by a command of the previous cycle alone, which only the correction clears.

.. list-table:: Second-candidate tests of the scheduler bench
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - second_col
     - Random traffic against the testbench model with random mask holes. The first column
       candidate fails stage 3 and the second issues
   * - second_col_row_bank
     - The same with a short age cap and eight banks, so that an aged PRE meets a second
       column candidate to its bank, which must drop the row candidate
   * - second_row_rrd_l, second_row_faw, second_row_ca, second_row_correction,
       second_row_column_bank
     - Random traffic on the engine's masks (tRRD_S 4, tRRD_L 20, tFAW 40 CK). The first row
       candidate is passed over for tRRD_L, for tFAW, for want of a phase clear of the column
       command, for a command of the previous cycle that only the correction sees, and for
       the bank of the column command, and each time the second issues in that cycle
   * - faw_run
     - Closed-page reads to one rank with tFAW 36 CK. ACTs go out in three consecutive cycles
       and tFAW places the third inside its cycle
   * - aged_stream, aged_stream_busy
     - Reads keep hitting the open row of one bank, and a read to another row of it completes
       within its age cap, also while misses in the other half of the bank groups keep the
       second row candidate busy
   * - wr_unblocked
     - Writes to closed banks under random mask holes. Only a PRE refused for waiting hits
       marks an entry blocked, so every write issues well before its age cap
   * - col_avoid, row_avoid
     - Hits in four bank groups with tCCD_L 16 CK, and misses in eight with tRRD_L 16 CK, held
       by a gate until the queue is full. The next pick keeps out of the bank groups of both
       candidates in stage 3, so the first candidate is never held by tCCD_L or tRRD_L
   * - col_avoid_first
     - Hits to bank groups 0 and 2 of rank 0, and in a second run to bank group 0 of rank 1
       as well, are held by the gate and then let go, first as reads and then as a write
       batch. All of them are in the even half, so only the first column candidate is in
       stage 3. The bench takes the entries it knows to be ready (leaving out the stage 3
       candidates of the last two cycles) and fails a pick in the candidate's rank and bank
       group while another entry was ready, or a pick that passed over an older entry outside
       it. An entry of the other rank in the candidate's bank group must not be avoided

The engine's split into ``tmc_timing_control`` and its three bank rows changed no logic, and
``dv/unit/timing/equiv_engine.sh <revision>`` checks that. Yosys reads ``tmc_timing`` of the
working tree and of the given revision, flattens and optimizes each side, and drops the new
instance levels from the gate's names, so that every register and internal net pairs with its
old counterpart. ``equiv_simple`` and ``equiv_induct`` then prove the pairs, ports included.
The registers pair by name, so the proof covers every state in which paired registers agree,
which reset gives for the reset registers, while the timing table's registers load from the
timing set in every cycle. The check runs at the full size of the package (two ranks of 32
banks, 64 timers in each bank row). Against the revision before the split it proved all
35,431 pairs. On a copy whose bank PRE row had its slot order tied the other way, it failed with two
pairs unproven.

PRAC manager unit bench and proof
---------------------------------

The PRAC manager has a unit bench of its own (``dv/unit/prac``). It drives ``tmc_prac`` with
random Alerts and with a model of the issue stage that keeps the bank and rank timers in CK,
obeys the gates, drains and serves the maintenance request at its first legal phase, issues
REFab and REFsb for a stand-in refresh engine and PDE, PDX, SRE and SRX for a stand-in power
sequencer. The slots, the ACT port and the power states reach the manager a cycle late, as
they do through the PHY interface and the sequencer, and the issue-stage model counts its own
ACT of the previous cycle against the gates for one more ACT. Like the real issue stage, the
model sends a maintenance command only when the previous cycle had no command to its rank,
sends nothing to a rank in the cycle after a maintenance command to it, and sends no PREpb to
a rank whose ``pre_block`` is set or that a presented drain request names. An independent copy
of the window rule checks every ACT and RFMab, each Alert against the ACT limit and RFM count
of the cycle that sees its edge. With neither RAA nor timing-safe mode on, an RFMab to a rank
without an open obligation fails, so no Alert gets more than its ``N``. The bench
also carries references for the RAA counters and the throttle, and it checks the cadence
against the schedule formula and across two runs with different traffic.

.. list-table:: PRAC unit tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - window_<speed>_l<L>_n<N>
     - Random Alerts under full random traffic, every limit L = 0 to 3 and N = 1, 2 and 4, at
       DDR5-7600 and DDR5-3200, with Alerts inside tRFC and tRFM required
   * - window_small_*, reload_*, refsb_*
     - Small timings, frequent Alerts with reloads inside a sequence, and Alerts inside tRFCsb
   * - powerdown_*, selfrefresh_*, asleep
     - Ranks in power-down woken with PDX, ranks in self-refresh excluded, and Alerts while
       every rank sleeps counted only
   * - ts_*
     - Cadence RFMab and REFab at the CK the schedule gives, identical under two traffic
       streams, and with Alerts still answered
   * - raa_*
     - Per-bank counts, ACT blocks at the maximum threshold and RFMab requests
   * - throttle_*
     - Interval decisions, per-port budgets and the throttle-on pulse. In throttle_scrub a
       quarter of the ACTs are the scrubber's, with port 0, and must leave every budget alone
   * - reset_*
     - Four resets with obligations open and throttling on, no state left over in reset,
       then a full checked run
   * - act_edge_small_l<L>
     - The ACT gate as the issue stage applies it must be closed exactly when the window
       holds L ACTs, from the cycle the window opens (an ACT issued in the cycle before
       counts), at L = 0 to 3 with a long window
   * - xs_<speed>_l<L>_n<N>
     - One Alert per run after an SRX of rank 0, at eight distances from the cycle after the
       SRX to past the end of tXS, at the DDR5-7600 and DDR5-3200 values. Inside tXS the
       window must open where tXS ends, and the ACT gate is checked as in act_edge
   * - drain_prepb_<speed>_r2
     - Two ranks with most banks open at each Alert. Close to a deadline the model sends a
       PREpb to the rank in every cycle the gates and the rank rule allow, also while the
       request names the other rank. The first RFMab must still meet its deadline, a drain
       request of the ABO class must come with the rank's ``pre_block``, and ``pre_block``
       must drop within two cycles of the last RFMab
   * - ctrl_<kind>_<speed>
     - ``PRAC_CTRL`` written inside Alert windows: the limit lowered from 3 after one or two
       ACTs (lower), raised inside a window opened at L = 0 (raise), the RFM count changed in
       cycle R or near it (count), and timing-safe mode ended with 0x100 after one or two ACTs
       (ts_off). Every window must keep its own L and N, and except in count the ACT gate is
       checked as in act_edge. In half of the lower and raise episodes a second Alert follows
       the write before the first RFMab

The window rule is also proved formally, unbounded, at two ranks and small timings (see
`Formal`_). The same
rules are concurrent assertions in ``tmc_prac_abo`` and run in every simulation.

Refresh engine testbench
------------------------

``dv/unit/refresh`` drives one ``tmc_refresh`` and the ``tmc_maint_arb`` that follows it in
the subchannel. Its model is written from the Refresh
section of the Interface document: the tREFI phase, the debt with its clamps, the same-bank
round, the class and round-robin pick of the next request, the PRAC fallback three cycles
behind the timing set, the ACT block, the wake request and the hold of a DRAM reset or a parked
sequencer, which the model takes as a disable. Every cycle the testbench compares the
arbiter's ``o_maint`` and the engine's ``o_debt``, ``o_floor``, ``o_act_block``, ``o_wake`` and
``o_refsb_fallback`` with the model.
The tick and temperature tests also count the ticks of each rank against
``floor(counted CK / tREFI)``. With the flag clear, the first tick after an enable and after an
SRX is checked against its closed form from the Interface document, ``ceil((tREFI - phase) / 8)``
cycles into the enabled run and ``ceil(tREFI / 8)`` cycles after the SRX. Any REF that would
take the debt below the pull-in limit outside timing-safe mode fails the test, whoever issued
it.

Around the engine sit an issue stage that takes the presented request when its rank is not
busy (an urgent REF or a PRAC request at once, others at a chosen rate, none later than a
chosen wait), ACTs that obey the gates, a PRAC request stream of the three RFM classes, and a
power sequencer that enters and leaves power-down and self-refresh with their commands on the
slots and answers a wake request within six cycles. Like tRFC and the issue stage's grant
hold, the issue-stage model never puts a REF to a rank in the cycle after another REF to it.
REFab of another unit pass the gate of the subchannel: none while ``o_debt`` is at the pull-in
limit. A tick lost at the limit fails the test.

.. list-table:: Refresh tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it covers
   * - tick_rate_r2, tick_rate_r1
     - Tick count per rank for tREFI values that are not multiples of 8 CK
   * - temp_double
     - The temperature flag toggled every 700 cycles
   * - postpone_limit, postpone_max8, postpone_one_rank
     - Only urgent REFs are served, so the debt rides at the limit; ACTs held back while urgent
   * - postpone_max15
     - As postpone_max8 with the field at 15, which the engine reads as 8
   * - pullin_idle, pullin_busy
     - Opportunistic REFs down to the pull-in limit, never past it
   * - pullin_max12
     - As pullin_idle with the field at 12, which the engine reads as 8
   * - refsb_rounds_b32, refsb_rounds_b16, refsb_postpone
     - REFsb rounds in bank-address order, a REFab only when urgent
   * - prac_fallback
     - PRAC on and off with timing sets that do and do not fit, REFsb and REFab in turn
   * - arb_order, arb_order_postponed
     - A random PRAC request stream against normal and urgent refresh
   * - sleep, sleep_one_rank
     - Power-down with wake requests, self-refresh with the debt kept, and the first tick after
       every SRX
   * - ts_mode
     - Timing-safe mode: no REF of the engine, cadence REFs counted
   * - ts_mode_lost
     - Timing-safe mode with a cadence REF in 1% of cycles, so the debt stays at
       ``postpone_max`` and ticks at the limit are lost
   * - foreign_refs
     - REFab from another unit counted, and held back while the debt is at the pull-in limit
   * - pre_sre, pre_sre_one_rank
     - A REFab of another unit followed by SRE, as in the refresh step of a speed change, at
       debts above and at the pull-in limit, with the debt kept across self-refresh
   * - refi_change, refi_change_hot
     - tREFI changed every 1500 cycles as by a shadow apply, at times to a third, so that the
       kept phase gives ticks in consecutive cycles; the second with the temperature flag
   * - enable_toggle
     - Refresh disabled and enabled again, with the half-tREFI start of rank 1 and the first
       tick of each rank at its closed-form cycle
   * - random_1 to random_3
     - Everything at once, with reset in mid-run on two of them
   * - dram_reset, dram_reset_refsb
     - DRAM resets of 1 to 300 (40) cycles, started where possible while a rank is urgent or a
       REF is requested. Serving nothing and serving every REF alternate between resets, so resets
       meet the debt at both limits. From the second cycle of a reset the debt, ACT block, wake
       and refresh request must be clear, and the first tick after it is checked against its
       closed form. The second runs in same-bank mode, 16 banks and with the temperature flag
   * - park_long, park_refsb, park_one_rank
     - Parks of the sequencer with the pin high for longer than the postponement limit allows,
       each begun with the pin low for a few cycles or, every third one, not at all, and started
       at either debt limit. Two of them also start parked from reset, as at bring-up. Nothing
       may tick or be requested while parked, and after every release the first tick of each
       rank is checked against the closed form of an enable written in the cycle before it


Formal
------

``make formal`` runs the SymbiYosys tasks in ``dv/formal`` (two proofs and two cover runs)
side by side and passes only if every one reports PASS. Any other status (FAIL, UNKNOWN,
ERROR, or none because a tool crashed) fails the target. Both proofs are unbounded, so a pass
covers every reachable state and not only a fixed number of cycles. The ABO proof uses ABC's
property-directed reachability (``abc pdr``), which ends either with a counterexample from
reset or with an inductive invariant. The refresh proof uses k-induction with Yices
(``smtbmc yices``) at depth 48. Its base case checks every assertion in the first 48 cycles
from reset. Its induction step shows that from any state, 48 consecutive cycles in which every
assertion holds are followed by a cycle in which they all hold again. An induction step that
fails gives UNKNOWN, which fails the target like a counterexample does.

Each harness also asserts strengthening invariants over the design's and its own state. They
are proved like every other assertion and are never assumed. Without them the ABO proof did
not finish within 14 minutes and the refresh proof's induction step fails. The ABO invariants
compare the manager's state with the harness's reference, so they are compiled only into the
unbounded proof (``LEMMAS``), and the bounded ABO run checks the properties alone.

ABO window
~~~~~~~~~~

``prac_abo.sby`` checks ``tmc_prac`` inside ``prac_abo_wrap.sv``. The harness plays the issue
stage. It keeps the bank and rank timers in CK, issues only legal commands that the gates
allow, and keeps a reference of each rank's window, written from the rule for every Alert in
the Interface document (Alert and the ABO window). Every Alert still waiting for its first
RFMab is answered by the same next RFMab, so the earliest deadline of them binds, and a later
Alert does not change it. Each Alert takes the ACT limit and the RFM count of the cycle with
its edge. Every ACT from the window start on counts for every waiting Alert, so the reference
keeps one number for the ACTs they may still take together: the smallest of their limits less
their counts. A new Alert adds its own limit to that minimum, or sets it when none waits. An
Alert that finds a sequence under way sets a hold that only the
served count clears: no ACT reaches the rank until N RFMab have followed the latest reload,
whatever further Alerts come. The environment is:

* Two ranks of two banks each, both awake. Power-down, self-refresh, timing-safe mode, RAA and
  throttling are not part of this proof.
* tRCD 3, tRP 5, tRAS 6, tRC 11, tRTP 3, CWL 2, tWR 4, tRFM 12 and tRFC 20 CK, and a window
  of 100 CK, which is above the longest drain (19 CK) plus 48 CK.
* The ACT limit (0 to 3) and the RFM count (1, 2 or 4) are free in every cycle, so a write
  of ``PRAC_CTRL`` can land in any cycle of a window.
* The Alert bit is free in every cycle, so Alerts can arrive inside an RFM sequence, inside
  tRFC of a REFab and inside tRFM of an RFMab.
* The manager takes the slots from a register, so it sees each command a cycle after it
  issues, as it does from the PHY interface's command register in the subchannel.
* The harness's issue stage follows the real one in one marked block. It uses a rank's
  ``act_block``, or its ``act_block_next`` when it sent an ACT to that rank in the previous
  cycle. It does not grant the same maintenance request to the same rank again in the two
  cycles after a grant. A maintenance command waits a cycle after any command to its rank, and
  a rank takes no other command in the cycle after a maintenance command to it.
* The maintenance request issues at its first legal phase, with PREab first while it drains,
  unless a column command to the same rank takes that cycle.
* PREpb may go to an open bank in any cycle the bank and rank timers allow. The harness leaves
  out the precharge gate (``pre_block``) and the issue stage's hold of PREpb during a drain,
  which only widens the environment. With two banks a run of PREpb holds a PREab back by two
  cycles at most, so the proof does not show why the gate is needed. The PRAC unit bench does
  (drain_prepb_*).
* A stand-in refresh engine may send a REFab to a closed rank in any cycle, except while a
  request of the ABO class is shown, in the cycle a window opens and in the cycle after it,
  as the subchannel holds it.

.. list-table:: ABO window properties (per rank)
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - a_act_limit
     - No ACT beyond the limit before the first RFMab of the window, for each waiting Alert
       with the limit of the cycle with its edge
   * - a_no_act_in_sequence
     - No ACT between the first and the last RFMab of a sequence, including after a reload
   * - a_first_rfm_deadline
     - The first RFMab is on the slots no later than the deadline, which is 100 CK after the
       reference cycle or after the end of a tRFC or tRFM in progress there
   * - a_obligation_shown
     - The obligation is shown to the power sequencer while RFMab are owed
   * - a_gate_at_limit
     - The ACT gate that the issue stage uses (``act_block_next`` after its own ACT to the rank
       in the previous cycle) is closed while the count is at the limit
   * - a_same_need, a_same_acts, a_same_limit, a_same_first, a_same_hold, a_slack_bound
     - Strengthening invariants of the unbounded proof: the remaining count, the ACT count
       before the first RFMab, the smallest limit of the waiting Alerts and the sequence flags
       of ``tmc_prac_abo`` equal the reference of the previous cycle, because the manager sees
       the slots a cycle late, and the ACTs the reference still allows are at least that limit
       less that count

The harness issues a maintenance request at its first legal phase, so after a reload inside a
sequence the next RFMab goes out before a third Alert can find the rank without it. A copy of
the manager whose reload takes the hold from the first RFMab alone, so that a third Alert
drops it, passes the bounded run at depth 32 (and at depth 40 with a 200 CK window), and the
proof does not cover that case. Letting the harness hold the request for one cycle finds that
copy, but the repaired manager then also fails a_first_rfm_deadline at step 15, so the harness
keeps the issue at the first legal phase.

Refresh debt
~~~~~~~~~~~~

``refresh_debt.sby`` checks ``tmc_refresh`` inside ``refresh_debt_env.sv``. Every input is free
within these rules:

* One or two ranks, 16 or 32 banks, any ``postpone_max`` and ``pullin_max`` of their 4-bit
  fields (limits of 1 to 8 and 0 to 8 as read) and any tREFI from 320 CK to the largest value
  of the register are chosen at reset and then held. The temperature flag is free in every
  cycle, so the doubled rate comes and goes at any time. The lower bound of tREFI is the
  smallest value for which the argument for a_no_lost_tick below holds.
* The engine takes the slots and the power state from registers, so it sees each command and
  each power change a cycle late.
* The issue stage does not grant the same request to the same rank again in the two cycles
  after a grant. It takes a request only to an awake rank, and a request or a power change
  only if its rank had no command in the previous cycle.
* A request offered unchanged is issued by its second cycle, unless a PDX that is due takes
  the slot in that cycle or the rule above keeps it back.
* PRAC requests of the ABO class last at most two cycles, with at least three cycles free after
  each burst. PRAC requests of the lower classes (cadence and RAA) are free, so they can hold
  normal refresh back until the debt reaches its limit.
* A rank stays at least four cycles in a power state, except that PDX may come at any time.
  It gets PDX within two cycles of asking to wake. PDX, SRE and SRX are free, but a PDE goes
  on the slots only in a cycle in which the sequencer's power unit asks for it. The harness
  runs ``tmc_init_seq_power`` with the debt flag of the subchannel (debt above zero, or zero
  with the tick look-ahead set), the engine's wake request, free queue and quiet flags, a
  ``pd_idle`` of 0 to 15 chosen at reset, and no obligation, self-refresh request or
  timing-safe window, each of which only holds a PDE back. Its request is registered once on
  the way to the issue stage, as in the subchannel. The power unit is read with ``SYNTHESIS``
  defined, which leaves its own assertions out, because they use implications.
* REFab from other units may come to an awake rank that had no command in the previous cycle,
  except while its debt is at the pull-in limit, as the subchannel's gate and tRFC allow.

The PRAC requests are free inputs here, with no Alert behind them, so the environment does not
hold a REFab in the two cycles in which a new ABO window opens, as the subchannel does. That
hold can delay an urgent REFab by two more cycles, which this proof does not cover. PRAC
requests may name either rank, also rank 1 of a one-rank configuration, which only widens the
environment. Timing-safe mode is off, because the REF schedule is then the software's, and a
lost tick or a REF past the pull-in limit is no failure there. The settings never change after
reset, so a shadow apply of tREFI, a change of the limits and refresh turned off and on again
are left to the unit testbench (refi_change, enable_toggle).

The lower-class PRAC stream can take the debt to ``postpone_max`` and hold it there until the
urgent REFab wins, and an ABO burst can then delay that REFab on the urgent rank. Opportunistic
REFs can take the debt down to ``-pullin_max``. The counterexamples of planted bugs 5 and 6
below reach both limits.

The properties are the concurrent assertions of ``tmc_refresh``, each one expression, and the
same assertions run in every Verilator test:

.. list-table:: Refresh properties
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - a_debt_in_range
     - The debt lies within ``[-pullin_max, postpone_max]``
   * - a_no_lost_tick
     - No tick arrives at the postponement limit without a REF in the same cycle
   * - a_own_ref_above_floor
     - The engine never asks for a REF at the pull-in limit
   * - a_no_ref_past_floor
     - Outside timing-safe mode no REF, from any unit, takes the debt below the pull-in limit
   * - a_no_ref_to_sleeper
     - No REF on the slots to a rank in power-down or self-refresh
   * - a_no_act_while_urgent
     - No ACT to a rank whose ACT block is set
   * - a_block_iff_urgent
     - The ACT block is set exactly while the debt is at the limit
   * - a_refi_range
     - tREFI is at least 64 CK while refresh is enabled

The first four are what the proof is about. The clamps in the debt update would hide a lost
tick or a REF past the pull-in limit, so a_no_lost_tick and a_no_ref_past_floor are the
properties that show the debt stays in range by itself. The environment asserts these
strengthening invariants:

.. list-table:: Refresh strengthening invariants (per rank unless marked)
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - a_phase_below_refi
     - The tREFI phase is below tREFI
   * - a_urgent_served
     - A running rank whose debt is at the limit gets its REF within 18 cycles
   * - a_phase_since_urgent
     - While the debt is at the limit, the phase is at most 16 CK per cycle since it got
       there, plus 15
   * - a_power_state_known, a_power_hold_bound
     - The environment's power state of the rank is one of its three values, and its hold count
       is at most four
   * - a_abo_run_bound, a_abo_gap_bound
     - The ABO burst count is at most two and the gap count at most three, and only one of them
       is nonzero (once per subchannel)
   * - a_grant_hold_bound
     - The grant hold count is at most two (once per subchannel)

The first three give the argument for a_no_lost_tick. While the debt is at the limit the phase
is at most ``16 * 18 + 15 = 303`` CK, and with a step of at most 16 CK it cannot reach tREFI
(at least 320 CK) before the REF.

The induction step starts from any state in which the assertions hold, also from states that
the environment never reaches, such as a power state with the unused encoding, which would
keep a rank running but never awake. The bounds on the environment's own counters rule such
states out, and the settings are registers only where they are free, so every other field of
the timing set and the PRAC settings is a constant. With these invariants induction closes
from depth 21 on. At depth 20 the step still fails on a_urgent_served, whose count needs that
much history. The run uses depth 48 so that its base case also reaches the counterexamples of
the planted bugs below, the longest of which ends at step 41.

Reachability
~~~~~~~~~~~~

A proof over an environment can pass because the environment never reaches the case it is
meant to cover. ``prac_abo_cover.sby`` and ``refresh_debt_cover.sby`` therefore run the same
harnesses in cover mode (bounded, depth 30 and 48, Yices) with the cover statements enabled by
``COVER``. They pass only if every statement is reached. Steps count from the first reset
cycle.

.. list-table:: Cover statements
   :header-rows: 1
   :widths: 28 56 16

   * - Cover
     - Case
     - Reached at
   * - c_window_after_refab
     - A window opened inside tRFC of a REFab gets its first RFMab (each rank)
     - step 6 and 7
   * - c_alert_in_sequence
     - An Alert arrives after the first RFMab of a sequence (each rank)
     - step 7 and 6
   * - c_reload_served
     - The last RFMab of a reloaded sequence issues (each rank)
     - step 8 and 7
   * - c_three_acts
     - Three ACTs counted in one window at limit 3 (each rank)
     - step 8 and 7
   * - c_limit_zero
     - A first RFMab at limit 0 (each rank)
     - step 6 and 5
   * - c_act_over_field
     - An ACT in a window while the ACT limit field is below the window's count (each rank)
     - step 4 and 4
   * - c_raised_field
     - A first RFMab of a window opened at limit 0 while the field holds 3 (each rank)
     - step 6 and 5
   * - c_reload_at_limit
     - A second Alert, with a limit above 0 that the kept count already reaches, arrives
       before the first RFMab (each rank)
     - step 5 and 5
   * - c_alert_before_first
     - A second Alert arrives after an ACT of the window and before its first RFMab (each rank)
     - step 5 and 5
   * - c_alert_in_hold
     - A third Alert arrives while the hold of a reload is set and before its first RFMab
       (each rank)
     - step 9 and 8
   * - c_postponed_two_hot
     - Debt 2 at ``postpone_max`` 2 with the temperature flag set
     - step 42
   * - c_abo_on_urgent
     - An ABO-class RFMab issues to a rank whose debt is at the limit
     - step 22
   * - c_urgent_ref_hot
     - The urgent REFab issues with the temperature flag set
     - step 22
   * - c_pulled_in
     - Debt -1 at ``pullin_max`` 1
     - step 4

Planted bugs
~~~~~~~~~~~~

``dv/formal/broken.sh`` applies each bug below to a copy of the RTL in a scratch folder, runs
the proof on the copy and requires it to fail. The product RTL has no switch for any of them.
The length is the counterexample's last step from the first reset cycle (step 0), as
SymbiYosys reports it. On this version the script was run with ``--bounded`` only (see
`Bounded runs in CI`_), where ``bmc3`` stops at the shortest counterexample, and the table gives
that run. Rows 8 and 9 are the two ways in which a second Alert can break the first one's
window. Against the unbounded ABO proof the six ABO rows failed as planted in 3 minutes 45
seconds of wall time in all, PDR stopping at these counterexamples: row 1 a_gate_at_limit at
step 6, row 2 a_first_rfm_deadline at step 20, row 3 a_same_hold at step 8, row 4 a_same_acts
at step 5, row 8 a_same_acts at step 8 and row 9 a_first_rfm_deadline at step 21. The refresh
rows were not run against the unbounded proof on this version.

.. list-table:: Planted bugs
   :header-rows: 1
   :widths: 12 22 30 20 16

   * - Proof
     - Line
     - Change
     - Failing assertion
     - Counterexample
   * - prac_abo
     - tmc_prac_abo.sv 226
     - ``acts_nxt >= limit_nxt`` made ``acts_nxt > limit_nxt``, so the ACT gate closes one ACT
       late
     - a_act_limit
     - step 5
   * - prac_abo
     - tmc_prac_abo.sv 193
     - ``drain_cut_nxt`` taken out of ``drain_nxt``, so the request drains only after the first
       RFMab
     - a_first_rfm_deadline
     - step 15
   * - prac_abo
     - tmc_prac_abo.sv 160
     - ``hold_nxt`` set to 0, so a reload inside a sequence opens the ACT gate
     - a_no_act_in_sequence
     - step 8
   * - prac_abo
     - tmc_prac.sv 213
     - every ACT counted on rank 0 (``act[0]`` for ``act[r]``)
     - a_gate_at_limit
     - step 5
   * - refresh_debt
     - tmc_refresh.sv 241
     - urgent class only above the limit (``>`` for ``>=``), so it is never reached
     - a_no_lost_tick
     - step 41
   * - refresh_debt
     - tmc_refresh.sv 238
     - the engine may ask for a REF at the pull-in limit (``>=`` for ``>``)
     - a_own_ref_above_floor
     - step 3
   * - refresh_debt
     - tmc_maint_arb.sv 14
     - a valid PRAC request always wins, so a cadence or RAA stream holds the urgent REFab off
     - a_no_lost_tick
     - step 41
   * - prac_abo
     - tmc_prac_abo.sv 161
     - a reload always restarts the ACT count (``if (1'b1)`` for ``if (!waiting)``), so a
       second Alert before the first RFMab allows L more ACTs
     - a_act_limit
     - step 7
   * - prac_abo
     - tmc_prac_abo.sv 181
     - a reload always takes the new deadline, so the first Alert's deadline is lost
     - a_first_rfm_deadline
     - step 15

In rows 5 and 7 the strengthening invariant a_urgent_served fails in the same step. A copy in which ``tmc_prac`` always serves rank 0 first, instead
of letting the ranks take turns, passed the proof of an earlier version at these timings, so
it is not in the table. It has not been run against the current harness.

Bounded runs in CI
~~~~~~~~~~~~~~~~~~

The ABO proof takes an hour or more of wall time on a shared machine, which CI cannot spend, so
``make formal-bmc`` checks the same harnesses and assertions from reset to a fixed depth with
ABC's ``bmc3`` (``prac_abo_bmc.sby`` and ``refresh_debt_bmc.sby``) and runs the two cover
tasks with them. A bounded pass only says that no assertion fails within that many cycles of
reset. ``make formal`` keeps the unbounded proofs and is run before a release. Each task of
either target stops after ``FORMAL_TIMEOUT`` seconds (1,800 for the bounded runs, none for the
proofs), and a time-out, an undecided run or any status other than PASS fails the target.

The ABO depth covers the longest window of the harness with the drain in front of its first
RFMab, and the rest of a PRAC-4 sequence after it. The harness counts 8 CK per cycle:

.. list-table:: Depth of the bounded ABO run
   :header-rows: 1
   :widths: 60 20 20

   * - Part
     - CK
     - Cycles
   * - Reset (steps 0 and 1)
     -
     - 2
   * - REFab at phase 7 of the cycle before the Alert, which stretches the window most
     -
     - 1
   * - Longest window: what is left of tRFC at the reference cycle (7 + 20 - 8 = 19 CK) plus
       the 100 CK of the window
     - 119
     -
   * - Longest drain: a WR's recovery and precharge (CWL + 8 + tWR + tRP = 2 + 8 + 4 + 5)
     - 19
     -
   * - Window and drain together, 138 CK rounded up to whole cycles
     - 138
     - 18
   * - The three further RFMab of PRAC-4 (3 x tRFM = 36 CK)
     - 36
     - 5
   * - Total
     -
     - 26

The run goes to depth 32, which leaves room for an ACT and a WR ahead of the Alert and covers
every counterexample of the planted bugs above (the longest ends at step 15).

The bounded refresh run sets parameters of the environment that narrow tREFI to 320 to 400
CK, ``postpone_max`` to 0 to 2 and ``pullin_max`` to 0 or 1, because with the whole ranges of
the proof ``bmc3`` had only reached cycle 51 after 9 minutes on the shared machine. Its
depth covers three ticks at the doubled rate with the longest tREFI of that range (400 CK, 16
CK of phase per cycle, so 25 cycles a tick and 75 for three), after the one reset cycle. Three
ticks take the debt from zero to ``postpone_max`` 2 and bring the tick that would be lost at
the limit, and the urgent REFab must come within 18 cycles of reaching it. The run goes to
depth 80. The normal rate, longer tREFI values and larger limits need more cycles, which only
the unbounded proof covers.

``dv/formal/broken.sh --bounded`` runs each planted bug of the table above against the
bounded task of its proof instead. On this version the six ABO rows took 37 seconds and the
three refresh rows 30 seconds of wall time.

Run time
~~~~~~~~

On this version each task was run on its own, on one core of a machine that other jobs
shared, next to one other run of ours:

.. list-table:: Proof run times
   :header-rows: 1
   :widths: 28 24 24 24

   * - Task
     - Result
     - Wall time
     - Processor time
   * - prac_abo
     - PASS
     - 41:38
     - 41:24
   * - refresh_debt
     - PASS
     - 2:45
     - 1:50
   * - prac_abo_cover
     - PASS
     - 0:15
     - 0:07
   * - refresh_debt_cover
     - PASS
     - 0:15
     - 0:14

The refresh proof runs its base case and its induction step as two processes side by side,
and its processor time is their sum. With PDR, and before the bounds of the environment's
counters were asserted, the same proof had no verdict after 86 minutes. PDR's time varies
from run to run, and the ABO proof needs far more than CI can spend, so ``make formal`` stays
outside CI, and CI runs ``make formal-bmc`` instead.

One run of ``make formal-bmc`` with ``JOBS=1`` on the same shared machine took 5:28 of wall
time and 3:32 of processor time:

.. list-table:: Bounded run times
   :header-rows: 1
   :widths: 28 24 24 24

   * - Task
     - Result
     - Wall time
     - Processor time
   * - prac_abo_bmc (depth 32)
     - PASS
     - 0:35
     - 0:25
   * - refresh_debt_bmc (depth 80)
     - PASS
     - 4:25
     - 2:46
   * - prac_abo_cover
     - PASS
     - 0:11
     - 0:07
   * - refresh_debt_cover
     - PASS
     - 0:18
     - 0:14

``dv/formal/broken.sh`` takes ``--bounded``, an output folder and, optionally, the row
numbers to run.

Coverage
--------

Code coverage
~~~~~~~~~~~~~

``make coverage`` builds every bench a second time with Verilator's line, expression, toggle
and covergroup points (``dv/build_bench.sh --coverage``, in ``BUILD/coverage``), runs the whole
suite there and then makes ``coverage-check`` on the data. ``make coverage-check
COVERAGE_DATA=<folder>`` does the second half alone, on the folder of an earlier run. It merges
the data file of every test of the test lists (``<folder>/dat/<bench>.<test>.dat``) with
``verilator_coverage --write`` and reads the merged file with ``dv/coverage/report.py``, which
writes ``<folder>/report.txt``. The ``make test`` builds carry the line, branch and covergroup
points alone (``dv/build_bench.sh --lines``, at the normal ``-O1``), and each test writes its
data file to ``BUILD/test/dat``, so CI judges line and branch coverage and the required bins
from the test run itself (``COVERAGE_KINDS="line branch"``). Expression and toggle points
triple the generated code and need ``-O0``, and only ``make coverage`` builds them. Neither
build gives the testbench files points of their own (``dv/coverage_rtl.vlt``). Verilator's line
coverage counts blocks of statements and places a branch point on each arm of every ``if``,
``case`` and ``?:``, so the report gives line and branch figures separately. A point counts as
hit when any instance of its module, in any bench, hit it.

The exit status of either target is the whole verdict, and the last line of the report says
``coverage: PASS`` or ``coverage: FAIL`` with every reason. ``make coverage`` fails when a test
fails or a bench does not build in the coverage build, and both targets fail when:

* a test of the lists has no data file, or one that does not end with a whole line, except
  that a test listed in ``dv/known_issues.txt`` may have none, because its failing run ends in
  ``$fatal`` and writes none (the report names it);
* the merge fails, or a line of the data file or a toggle point of ``tmc_top`` cannot be
  parsed;
* an RTL file of ``rtl/tmc.f`` belongs to no unit or to two, or a unit has no line, branch,
  expression or toggle figure;
* a unit is below 90% of its line or branch points;
* a ``tmc_top`` port has no toggle points;
* a waiver names source text that no line of its file contains any more, or an
  ``unreachable`` waiver names an assertion text that its file does not contain;
* a covergroup bin fails one of the rules of `Functional coverage`_.

The units are groups of RTL files, listed in ``dv/coverage/units.txt``. The report gives the
figures per unit and per file, lists the toggle coverage of every ``tmc_top`` port bit and
writes each missed point to ``<folder>/uncovered.txt``. The build gives toggle points to
signals of up to 1,280 bits (``--coverage-max-width``), the width of ``o_phy_wdata`` and
``i_phy_rdata``, so the four data ports of ``tmc_top`` have them too. Internal signals between
257 and 1,280 bits wide get toggle points as well, and unpacked arrays of more than 1,280 bits
in all, such as the RAM contents, still get none. A filtered run (``FILTER=<bench>``) replaces
the data of its own benches only, and the verdict is still taken over every test.

Expression coverage evaluates every term of a condition built with ``&&`` or ``||``, including
the terms that the operator would skip, and a function call among them may run several times.
A testbench therefore never draws a random number inside such a condition. It tests the draw
in an ``if`` of its own, so that the coverage build follows the same stimulus as the test
build. For example, a draw of host traffic at the end of such a chain in the init sequencer
bench gave its cold_rerun_refresh test a different stimulus in the coverage build, in which the
cold restart did not finish within the 4,000 cycles of the test.

Points that stay missed are listed in ``dv/coverage/waivers.txt``, one a line with the file,
the kind of point, a piece of the source line that identifies it, a class and a reason. The
class ``unreachable:<text>`` is only allowed on defensive code that an assertion rules out,
and the report checks that an ``assert`` in the same file contains the given text. Such a
point leaves the unit's total. The class ``gap`` marks a known gap in the stimulus, which stays
a miss. Waivers name source text rather than line numbers so that they survive edits to the
RTL. A waiver whose text is gone from its file fails the report, and one whose text is still
there but matches no missed point is only listed.

Functional coverage
~~~~~~~~~~~~~~~~~~~

The covergroups of ``tmc_tb_coverage`` are read back from the same data file, because
``get_coverage()`` returns 0 under Verilator. The report gives the bins hit of the total for
each group and names every empty bin.

``dv/coverage/required_bins.txt`` lists the bins that must be hit, as patterns over
``group.coverpoint.bin`` in which ``*`` is the only wildcard (for example
``alert_cg.sequence_cp.*``). A bin that is not required has a ``bin`` line in the waiver file
with its reason, and such a line may also end in ``*`` to cover a whole coverpoint. A reason
takes a bin out of a pattern with ``*``, but never out of a pattern that names it in full, so
the bins of the test plan's corner cases are named in full and cannot be waived. The report
fails when a required bin is empty, when a bin is neither required nor given a reason, when a
bin named in full also has a reason, or when a pattern or a reason matches no bin. The bins
named in full are the corner cases of the requirements and the test plan: an Alert at the
postponement limit, inside an RFMab sequence, inside tRFC and tRFCsb, in power-down, in
self-refresh and during a clock change, a REF at each refresh limit, REFab and REFsb at the
doubled rate, the clock change itself, poisoned reads in x4 and x8, and UE and POISON records
found by the scrubber and by a demand read. The refresh
debt per value (``refresh_cg.debt_cp``) is the only coverpoint left out as a whole, because its
values depend on the limits each test programs and the limits themselves are the bins of
``edge_cp``.

.. list-table:: Covergroups
   :header-rows: 1
   :widths: 20 80

   * - Group
     - Sampled
   * - command_cg
     - Every command on the slots by type and phase. The slot follows from the type (slot 0
       carries the column commands), so the cross of type and phase covers each slot too
   * - bank_cg
     - Rank, bank group and bank of ACT, PREpb and column commands, and row hits and misses
   * - config_cg
     - The programmed configuration of each test: ranks, 16 or 32 banks, x4 or x8, page
       policy, speed bin and ECC enable
   * - occupancy_cg
     - Outstanding reads and writes of each port, every cycle
   * - event_cg
     - Forwards, merges and read-modify-writes
   * - burst_cg
     - Direction, burst type, size, length and lock of each AXI burst, narrow and unaligned
       bursts, and the QoS class of AxQOS as programmed
   * - response_cg
     - OKAY, SLVERR and DECERR on R and B
   * - backpressure_cg
     - R and B valid held against a low ready, per port
   * - alert_cg
     - For every Alert edge and rank: the ACTs already taken in an open window, per programmed
       ACT limit, and whether the rank was inside an RFMab sequence, tRFC, tRFCsb, at its
       postponement limit, asleep or inside a clock change
   * - refresh_cg
     - The debt of the rank at every REFab and REFsb, before the REF counts, by value and
       against the limits (a REF at the postponement limit, and one at one above the pull-in
       limit, which is the last that pull-in allows), and whether the rate was doubled
   * - power_cg
     - PDE, PDX, SRE and SRX per rank, and the clock change in self-refresh
   * - ecc_cg
     - Each read burst with ECC on, decoded by the testbench decoder: clean, corrected with
       the failed device, uncorrectable or poisoned, in x4 and in x8 mode
   * - ras_record_cg
     - The first and last error records read back at the end of the ECC and RAS tests, by
       kind and by whether a scrub read found the error

Forwards, merges and read-modify-writes are recognized from the DRAM commands: a read that
completes with no DRAM read of its line was forwarded, a WR after two or more writes to its
line merged them, and a DRAM read of a line with a partial write pending is a
read-modify-write.


Mutants
-------

A mutant is a one-line fault in a copy of the RTL. ``dv/mutants/mutants.tsv`` holds every
mutant with the test that kills it, and CI applies each row of the units listed in
``dv/mutants/ci_units.txt`` to a copy of ``rtl/`` and ``dv/``, builds the row's bench on the
copy and runs that one test there. The row passes when the test fails on the copy (a
``TEST FAILED`` line, an assertion, a cycle watchdog or a nonzero exit). A build error or a
run past the wall-clock limit (600 seconds) is no kill, and the row fails. A mutant bench is
built with the flags of ``make test`` (``dv/build_bench.sh --lines``), and one test runs on it.
Verilator writes the same text for every generated file that the fault does not touch, in any
folder, and the compile lines hold no path of the copy, so those files come from the compiler
cache that ``make test`` filled. Most rows recompile one to four files of their bench. A fault
that removes or adds a variable changes the class headers, and then the whole bench compiles
again (M01, for example).

The table is tab separated and starts with a header line. Each row has nine fields:

.. list-table:: Mutant table fields
   :header-rows: 1
   :widths: 14 86

   * - Field
     - Content
   * - id
     - ``M`` and a number. Numbers are never reused, so a row that left the table leaves a gap
   * - unit
     - The unit of ``dv/mutants/units.txt`` whose share the row belongs to
   * - kind
     - ``control`` or ``data``, as the draw classified the line
   * - file, line
     - The RTL file, relative to the repository root, and the line number
   * - bench
     - The bench that the row runs on, ``top`` or a unit bench of ``dv/unit``
   * - old, new
     - The line without its indentation, before and after the fault. A row whose line no
       longer reads ``old`` fails, and it leaves the table only if the line is gone
   * - test
     - The test of the bench's list that kills the row, ``-`` for a row that no test kills
       (proved equivalent or waived), or ``?`` for a row whose test is not yet recorded

A row with ``-`` runs no simulation in CI. If ``dv/mutants/equivalent.txt`` names a command
for it, that command must prove the mutant equivalent, and otherwise the row must have a reason
in ``dv/mutants/waivers.txt`` (at most two rows). A row with ``?`` runs against every test of
its bench, as a row of a new draw does until its test is recorded, and the run names the test
that killed it.

New rows come from ``make mutants-draw``, which adds rows for the units whose share of
``dv/mutants/units.txt`` is not yet full and writes ``?`` in the test field. The killing test is
then found and written by ``make mutants MUTANT=M60 WHOLE=1 RECORD=1``, which runs the row
against every test of its bench in list order and records the first one that fails. The same
command updates a row whose test was changed or removed, and the new table is committed with
the change that made it. ``WHOLE=1`` alone reports the killing
tests without writing them, and with it a survivor gets its equivalence command or its waiver
as before. A test listed in ``dv/known_issues.txt`` never counts as a kill.


Regression
----------

``make regress SEEDS=N`` (``dv/regress.sh``) runs every random top-level test, that is every
line of ``dv/tests/tests.txt`` with a ``+verilator+seed+`` argument, at N seeds that it draws
and prints. ``SEED_LIST="s1 s2"`` runs given seeds instead, and ``FILTER`` (an extended regular
expression, for example ``FILTER='^(alert_|second_alert)'``) keeps only the tests whose names
match it. The script builds the top-level bench in ``BUILD/regress``, or with ``REUSE=1`` runs
the one already built there and fails if there is none. It prints each failing run with the
one command that reruns it, prints the spread (minimum, median and maximum) of every
``METRIC`` figure over the runs, and ends
with ``N passed, N failed``. A failing run counts as failed even when its test is listed in
``dv/known_issues.txt``, and the listing marks it as a known issue only if it failed with the
listed message. A failure found at a drawn seed is listed
there as ``top/<test>@<seed>``, which the CI run of the fixed seeds does not match. CI keeps
the fixed seeds of ``dv/tests/tests.txt``.


Results
-------

The measured figures are listed in the README, each with the test and the make target
(``make test``) that measured it. Each performance test prints a line of the form
``METRIC <name> <measured> bound <bound> target <target>`` and fails when the target is missed.
Coverage and regression figures are listed in the README with the version of the RTL they
were measured on. CI judges line and branch coverage and the required bins from the data of
``make test``, and runs neither ``make coverage`` nor the regression.
