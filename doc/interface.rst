Interface
=========

Thielsen-DMC controls one DDR5 channel made of two independent 40-bit subchannels (A and B,
index 0 and 1). Hosts reach it through four AXI4 slave ports with 256-bit data, software
programs it through an APB4 slave, and each subchannel ends at a command-level PHY interface
that carries eight CK phases per controller cycle. This document gives everything that can be
seen at those ports and in the registers. The microarchitecture is described in the Design
document.

The whole block runs on one clock (``clk``) and one synchronous active-low reset (``rst_n``).
At DDR5-7600 the clock is 475 MHz, one eighth of CK, and every slower speed bin runs the same
clock slower, so a controller cycle always holds exactly eight CK.


Top-level ports
---------------

The top level is ``tmc_top``. Its only parameter is ``ID_W``, the AXI ID width (default 8).
Ports named with ``[p]`` exist once per AXI port (p = 0 to 3) and those named with ``[sc]``
once per subchannel. All ports are synchronous to ``clk`` except the two status inputs marked
as synchronized.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ===== ===== ==============================================================
Port         Dir   Width Description
============ ===== ===== ==============================================================
clk          in    1     Controller clock
rst_n        in    1     Synchronous active-low reset of the whole block
o_irq        out   1     Interrupt, level, high while any enabled interrupt status is set
============ ===== ===== ==============================================================

AXI4 slave ports
~~~~~~~~~~~~~~~~

The four ports are identical. Every AXI4 signal that is not listed (AxREGION, AxUSER, WUSER,
BUSER, RUSER) is absent. AxCACHE and AxPROT are accepted and ignored.

==================== ===== ====== ========================================================
Port                 Dir   Width  Description
==================== ===== ====== ========================================================
i_axi_awvalid[p]     in    1      AW valid
o_axi_awready[p]     out   1      AW ready
i_axi_awid[p]        in    ID_W   AW ID
i_axi_awaddr[p]      in    40     AW byte address
i_axi_awlen[p]       in    8      AW burst length minus one
i_axi_awsize[p]      in    3      AW beat size, 1 to 32 bytes
i_axi_awburst[p]     in    2      AW burst type
i_axi_awlock[p]      in    1      AW exclusive flag, treated as a normal access
i_axi_awcache[p]     in    4      Ignored
i_axi_awprot[p]      in    3      Ignored
i_axi_awqos[p]       in    4      AW QoS, mapped to a class by register
i_axi_wvalid[p]      in    1      W valid
o_axi_wready[p]      out   1      W ready
i_axi_wdata[p]       in    256    W data
i_axi_wstrb[p]       in    32     W byte strobes
i_axi_wlast[p]       in    1      W last beat
o_axi_bvalid[p]      out   1      B valid
i_axi_bready[p]      in    1      B ready
o_axi_bid[p]         out   ID_W   B ID
o_axi_bresp[p]       out   2      B response
i_axi_arvalid[p]     in    1      AR valid
o_axi_arready[p]     out   1      AR ready
i_axi_arid[p]        in    ID_W   AR ID
i_axi_araddr[p]      in    40     AR byte address
i_axi_arlen[p]       in    8      AR burst length minus one
i_axi_arsize[p]      in    3      AR beat size, 1 to 32 bytes
i_axi_arburst[p]     in    2      AR burst type
i_axi_arlock[p]      in    1      AR exclusive flag, treated as a normal access
i_axi_arcache[p]     in    4      Ignored
i_axi_arprot[p]      in    3      Ignored
i_axi_arqos[p]       in    4      AR QoS, mapped to a class by register
o_axi_rvalid[p]      out   1      R valid
i_axi_rready[p]      in    1      R ready
o_axi_rid[p]         out   ID_W   R ID
o_axi_rdata[p]       out   256    R data
o_axi_rresp[p]       out   2      R response
o_axi_rlast[p]       out   1      R last beat
==================== ===== ====== ========================================================

APB4 slave
~~~~~~~~~~

=============== ===== ===== ===================================================
Port            Dir   Width Description
=============== ===== ===== ===================================================
i_apb_psel      in    1     Select
i_apb_penable   in    1     Enable (access phase)
i_apb_pwrite    in    1     Write
i_apb_paddr     in    12    Byte address, 32-bit registers on word addresses
i_apb_pwdata    in    32    Write data
i_apb_pstrb     in    4     Write byte strobes
i_apb_pprot     in    3     Ignored
o_apb_pready    out   1     Ready
o_apb_prdata    out   32    Read data
o_apb_pslverr   out   1     Error response
=============== ===== ===== ===================================================

PHY interface and subchannel pins
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ===== ================== =========================================
Port                   Dir   Width              Description
====================== ===== ================== =========================================
o_phy_cmd[sc][slot]    out   tmc_phy_cmd_t      Two command slots per cycle (slot 0, 1)
o_phy_wdata[sc][ui]    out   16 x 40            Write data, UI 0 to 15 of the cycle
o_phy_wdata_en[sc]     out   16                 Write data enable, one bit per UI
i_phy_rdata[sc][ui]    in    16 x 40            Read data, UI 0 to 15 of the cycle
i_phy_rdata_valid[sc]  in    16                 Read data valid, one bit per UI
i_phy_alert[sc]        in    1                  Alert as sampled by the PHY, active high
o_dram_reset_n[sc]     out   1                  DRAM reset, active low
i_phy_ready[sc]        in    1                  PHY ready, synchronized, status only
o_phy_clk_chg_req[sc]  out   1                  Clock-change request
i_phy_clk_chg_ack[sc]  in    1                  Clock-change acknowledge
i_temp_high[sc]        in    1                  Temperature flag, synchronized
====================== ===== ================== =========================================

``i_phy_ready`` and ``i_temp_high`` pass through a two-flop synchronizer and may be
asynchronous. Every other input, including ``i_phy_alert``, must be synchronous to ``clk``.


PHY command slots
-----------------

Each slot is a packed ``tmc_phy_cmd_t`` of 60 bits. The fields below are listed from the most
significant end.

======== ===== =================================================================
Field    Width Meaning
======== ===== =================================================================
valid    1     The slot carries a command. The other fields have no meaning while it is low
phase    3     CK phase 0 to 7 within the cycle
cmd      5     Command, encoded as in the table below
rank     1     Rank (chip select)
bg       3     Bank group
ba       2     Bank within the bank group
row      18    Row address
col      11    Column address, ``col[3:0]`` always 0
mra      8     Mode register address
mrd      8     Mode register data, or the MPC opcode
======== ===== =================================================================

Fields that a command does not use are driven to zero.

======= ===== ==== ==== ===================== ==========================================
Command Code  Slot CK   Fields used           Notes
======= ===== ==== ==== ===================== ==========================================
NOP     0     none none none                  Never sent with ``valid`` set
ACT     1     1    2    rank, bg, ba, row
RD      2     0    2    rank, bg, ba, col
RDA     3     0    2    rank, bg, ba, col     RD with auto-precharge
WR      4     0    2    rank, bg, ba, col
WRA     5     0    2    rank, bg, ba, col     WR with auto-precharge
PREpb   6     1    1    rank, bg, ba
PREab   7     1    1    rank
REFab   8     1    1    rank
REFsb   9     1    1    rank, ba              Bank ``ba`` in every bank group
RFMab   10    1    1    rank
MRW     11    1    2    rank, mra, mrd
MRR     12    1    2    rank, mra             Returns a burst like RD
MPC     13    1    1    rank, mrd             ZQ calibration and other MPC opcodes
PDE     14    1    1    rank                  Power-down entry
PDX     15    1    1    rank                  Power-down exit
SRE     16    1    1    rank                  Self-refresh entry
SRX     17    1    1    rank                  Self-refresh exit
======= ===== ==== ==== ===================== ==========================================

A line is one BL16 burst, so ``col[10:4]`` is the line column. x8 devices use ``col[9:4]`` and
the line column bit 6 is then 0. The rank, bank group, bank, row and column of a host access
come from the address map. Devices with 32 banks per rank have eight bank groups of four
banks. Devices with 16 banks (x4 and x8 8 Gb parts) have eight bank groups of two, so ``ba[1]``
is always 0 for them and software leaves that bank bit unmapped. Rank 1 is used only when two
ranks are enabled.


PHY interface timing
--------------------

Cycles and CK
~~~~~~~~~~~~~

CK time is counted from an arbitrary origin in whole CK. Phase p of controller cycle c is CK
``8c + p``. Read and write data run at two UIs per CK, and UI u (0 to 15) of cycle c is at UI
time ``16c + u``. Every rule below is exact at CK resolution, and every timing register is in
CK.

Commands
~~~~~~~~

A command in either slot of cycle c with phase p is on the CA bus at CK ``T = 8c + p``. Slot 0
carries only column commands (RD, RDA, WR, WRA). Slot 1 carries row commands (ACT, PREpb) and
every maintenance command. ACT, RD, RDA, WR, WRA, MRW and MRR occupy two CK (``T`` and
``T + 1``) and all other commands one. The two slots of one cycle never overlap on the CA bus.

A two-CK command at phase 7 spills its second CK into phase 0 of the next cycle, so no command
of that next cycle uses phase 0. For example, an ACT in slot 1 at phase 7 of cycle 40 occupies
CK 327 and 328. In cycle 41 both slots then use phases 1 to 7 only, and an RD at phase 1 there
is at CK 329.

The internal precharge of an RDA starts at ``T + tRTP`` and that of a WRA at
``T + CWL + 8 + tWR``. Each counts as a precharge of that bank at that CK for every timing rule.

No command ever violates a programmed timing at CK resolution. The constraints checked are
tRCD, tRP, tRAS, tRC, tRRD_S, tRRD_L, tFAW, tCCD_S, tCCD_L, tCCD_L_WR, tWTR_S, tWTR_L, tRTP,
tWR, tRFC, tRFCsb, tREFSBRD, tRFM, tMRW, tMRD, tMRR, tXP, tXS, tCPDED, tRDPDEN and tWRPDEN,
each with its value from the active timing set, and the data bus rules below. A burst holds the data bus for 8 CK,
so tCCD_S, tCCD_L and tCCD_L_WR are never taken below 8. The bus rules, in CK from the earlier
command to the later one, are:

======== ====================== ====================================
Earlier  Later                  Distance
======== ====================== ====================================
read     read to another rank   ``8 + tRTRS``
write    read to another rank   ``CWL + 8 + tRTRS - CL``
write    write to another rank  ``8 + tRTRS``
read     write to the same rank ``tRTW``
read     write to another rank  ``max(tRTW, CL + 8 + tRTRS - CWL)``
======== ====================== ====================================

A read is RD, RDA or MRR and a write is WR or WRA. tRTW is the whole read-to-write command
distance, read latency difference and turnaround included, as its register describes.

Write data
~~~~~~~~~~

For a WR or WRA at CK ``T``, UI k (0 to 15) of its burst is driven on ``o_phy_wdata`` at UI
time ``2 * (T + CWL + PHY_WR_OFF) + k`` with its bit of ``o_phy_wdata_en`` set, where
``PHY_WR_OFF`` is the programmed PHY write offset. A burst can straddle two cycles. Enables are
low on every UI that carries no write data. UI k carries beat k of the encoded burst, laid out
as in `ECC codeword`_.

Software must program ``CWL + PHY_WR_OFF`` between 24 and 81 CK. The lower limit is set by
the three cycles that the write data path needs from issue to placement, and the upper one by
the depth of the write data buffer.

Take a WR at phase 3 of cycle 100 (``T = 803``) with CWL 44 and a write offset of 4. Its UI 0
is at UI time 1702, so UIs 0 to 9 of the burst are on UIs 6 to 15 of cycle 106 and UIs 10 to 15
are on UIs 0 to 5 of cycle 107.

Read data
~~~~~~~~~

For an RD, RDA or MRR at CK ``T`` the PHY returns UI k of the burst at UI time
``2 * (T + CL + PHY_RD_LAT) + k`` in the normal case, with its bit of ``i_phy_rdata_valid``
set. The controller does not depend on that exact position. It takes valid UIs strictly in
order (lower UI first within a cycle), 16 to a burst, and matches bursts to reads in issue
order, so the PHY may deliver a burst early, late or with gaps. The PHY returns exactly one
burst for every read, in issue order. A lost burst shows only as a timeout of the last
outstanding read, and the reads before it take the bursts of the reads after them. For MRR the
mode register value is in bits 7:0 of UI 0.

A read is outstanding from the cycle in which its command is on the slots until its sixteenth
UI has been taken. Let E be the cycle that holds UI time ``2 * (T + CL + PHY_RD_LAT) + 15``. If
the last UI of the burst has not arrived by the end of cycle ``E + RD_WINDOW`` (the programmed
read window), the read has timed out. The subchannel also fences as for a timeout when 24 reads
are outstanding at once, to keep its in-flight queue from overflowing, so software keeps the
programmed latency (see `Latency and throughput`_) plus ``RD_WINDOW`` at 22 cycles or less.
Valid UIs that arrive while no read is outstanding are dropped and set
``IRQ_RAW.rdata_unexpected``, except under the fence, where every UI is dropped silently.

A read timeout fences the subchannel until the next reset:

* ``STATUS.fenced`` and ``IRQ_RAW.phy_timeout`` of the subchannel are set.
* Every outstanding and queued read completes with SLVERR, and returned data is dropped.
* No RD, RDA, WR or WRA is on the slots of that subchannel after cycle ``E + RD_WINDOW`` (row
  commands may still issue).
* Queued writes and partial-write reads are discarded, and ``IRQ_RAW.wq_discard`` is set if
  any write was lost.
* New reads to the subchannel complete with SLVERR, and new writes are accepted, answered with
  OKAY and discarded.

Late data can therefore never be delivered as the data of another read.

Alert and the ABO window
~~~~~~~~~~~~~~~~~~~~~~~~

``i_phy_alert`` is the device Alert pin as sampled by the PHY, one bit per cycle, high while
Alert is asserted. The controller registers it once and uses it with no filter. If the bit is
high in cycle A and was low in cycle A - 1, the reference cycle of that Alert is ``R = A + 2``,
and the window of each rank starts at CK ``S = 8R``. Any latency between the device and this
port belongs to the integrator, who subtracts it from the programmed window and covers it
with the device back-off threshold.

Only the rank-wide busy times postpone the window. If a rank is inside tRFC of a REFab, tRFM
of an RFMab or tXS of an SRX issued before cycle R, its window starts where that busy time
ends (``S = T + tRFC``, ``S = T + tRFM`` or ``S = T + tXS``, with ``T`` the CK of that
command). No command can reach the rank before then. For example, at DDR5-3200 (tXS 488 CK,
tABO 288 CK) an SRX at CK 8000 and an Alert with ``8R = 8024`` give ``S = 8488``, and the
first RFMab is due by CK 8776. An SRX in cycle R or later leaves the rank in self-refresh at
``8R``, so it is excluded as described below. A REFab in cycle R or later would not
postpone the window, so the controller puts none for an awake rank on the slots in cycles R
and R + 1, after which the RFMab of the obligation take precedence over it. A rank
inside tRFCsb of a same-bank refresh is not postponed: its window and ACT count start at
``8R`` like any other rank.

For every Alert and every rank that is awake at ``8R``, with ``L`` the programmed ACT limit
(0 to 3) and ``N`` the programmed RFM count (1, 2 or 4), as programmed in cycle A + 1 of that
Alert, and ``tABO`` the programmed window:

* At most ``L`` ACTs to the rank are on the slots at CK ``S`` or later before its first RFMab.
* Its first RFMab is on the slots at a CK no later than ``S + tABO``.
* It receives ``N`` RFMab with no ACT to the rank between them.

An Alert that arrives while an obligation is still open reloads the remaining count of every
awake rank to ``N``, and the window of the new Alert applies in full. The limits of an earlier
Alert still hold until the rank's first RFMab after it, so before that RFMab the ACTs are
counted from the earliest ``S`` and the RFMab is due by the earliest deadline. A rank that had
already received the first RFMab of its sequence gets no further ACT until the reloaded count
is served, however many more Alerts reload it meanwhile. Any RFMab counts toward an open
obligation, whatever caused it. An RFMab counts for the new Alert only from cycle R on, so one
in cycle A + 1 still belongs to the earlier obligation and postpones the new window by its
tRFM.

A rank in self-refresh at ``8R`` is excluded, because the quiet time below guarantees that it
did not alert. A rank in power-down receives PDX first and then its RFMab, within the same
window. An Alert while every rank is in self-refresh is counted and raises no obligation.
Self-refresh entry and the clock-change request wait until no obligation is open. They also
wait while the registered Alert is high, because the obligation of a new Alert opens only in
cycle R: an SRE on the slots of a subchannel in cycle c means that ``i_phy_alert`` was low in
cycle c - 2, and ``o_phy_clk_chg_req`` of the subchannel does not rise in a cycle that follows
a cycle with ``i_phy_alert`` high. Once it has risen, it stays high until
``i_phy_clk_chg_ack``, whatever Alert does, because every rank is then in self-refresh.

``PRAC_CTRL.prac_en``, ``act_limit`` and ``rfm_count`` are read in cycle A + 1, the cycle that
sees the edge, because the ACT gate of that cycle already decides an ACT that is on the pins
in cycle R. A write of ``act_limit`` or ``rfm_count`` applies to later Alerts, and an open
window keeps the values of its own Alert. A write in cycle w
(its access phase) applies from cycle w + 1, so with a write that sets ``prac_en`` an Alert opens
obligations only if its edge is in cycle w or later. An edge in cycle w - 1 has R = w + 1 and
still opens nothing. A write that clears ``prac_en`` stops new obligations from edges in cycle w
on, and the obligations already open are served as usual.

A device in DRAM reset loses its row counts, so the controller keeps no obligation for a
subchannel while its ``o_dram_reset_n`` is low, whether the DRAM_RESET register or a RESET
instruction holds it. In the first cycle with the pin low every open obligation of the
subchannel is dropped without RFMab, and ``o_obligation`` stays low for as long as the pin is
low. An Alert whose edge is in cycle A opens no obligation if the pin is low in cycle A + 1 or
in cycle R. It is still counted in ``ALERT_COUNTn`` and sets ``IRQ_RAW.alert_event``. The edge
detector keeps running through the reset, so an Alert that is still high when the pin rises
opens nothing, and only a new rising edge opens an obligation again. For example, with the pin
low in cycles 1000 to 1029, an edge in cycle 997 opens windows in cycle 999 that are dropped in
cycle 1000, edges in cycles 998 to 1028 open nothing, and an edge in cycle 1029 has R = 1031
and is answered as usual. The controller cannot tell an Alert of a device that is not yet
initialized from any other, so a PHY that sees Alert glitches when the reset is released must
mask them.

The deadline holds whenever the programmed window is at least the longest drain plus 48 CK,
that is ``tABO >= max(tRC, tRAS + tRP, tRTP + tRP, CWL + 8 + tWR + tRP) + 48``, and a rank in
power-down is given PDX and its tXP within that margin. At DDR5-7600 the longest drain is
319 CK against a window of 684, and at DDR5-3200 it is 138 against 288.

Alert quiet time
~~~~~~~~~~~~~~~~

Each rank has an alert quiet timer, loaded at every ACT, PREpb and PREab to the rank and at the
internal precharge start of every RDA and WRA to the rank (``T + tRTP`` and
``T + CWL + 8 + tWR``). It runs for the programmed tALERT_QUIET, which covers the device and
the PHY, plus the controller's own delay:

========================= ======= ============================================================
Constant                  Value   Covers
========================= ======= ============================================================
Controller Alert delay    16 CK   One cycle from the issue stage to the slots, one cycle from
                                  ``i_phy_alert`` to the issue stage, with the phases of the
                                  command and of the Alert anywhere in their cycles
========================= ======= ============================================================

REFab, REFsb, SRE, PDE and the clock-change request for a rank are issued only once the timer
has expired, that is at a CK no earlier than ``Q + tALERT_QUIET + 16`` for the latest load
point Q of that rank. Any Alert caused by a rank's own activity is therefore seen before that
rank goes busy or to sleep. For example, with tALERT_QUIET = 40 CK and a PREpb at CK 800, an
Alert raised by that PREpb reaches ``i_phy_alert`` by CK 840 at the latest, is seen by the
issue stage one cycle later, and an SRE to the rank is on the slots at CK 856 or later.


ECC codeword
------------

A burst is 16 beats (UIs) of 40 bits. Bits 31:0 are data lanes and bits 39:32 check lanes.
Codeword k (k = 0 to 7) is made of beats 2k and 2k+1 and holds ten 8-bit symbols: symbols 0
to 7 are data and 8 and 9 are check. Line byte ``8k + i`` (the byte at address offset
``8k + i`` within the 64-byte line) is data symbol i of codeword k.

============ ====================================================== ===========================
Device width Symbol s of codeword k                                 Devices
============ ====================================================== ===========================
x4           ``{beat[2k+1][4s+3:4s], beat[2k][4s+3:4s]}``           Device d drives bits
                                                                    ``4d+3:4d`` and carries
                                                                    symbol d. Devices 8 and 9
                                                                    hold the check symbols
x8           ``beat[2k + (s & 1)][8*(s>>1)+7 : 8*(s>>1)]``          Device d drives bits
                                                                    ``8d+7:8d`` and carries
                                                                    symbols 2d and 2d+1.
                                                                    Device 4 holds the check
                                                                    symbols
============ ====================================================== ===========================

For example, in x4 mode line byte 0 is split over bits 3:0 of beats 0 (low nibble) and 1
(high nibble), and in x8 mode line byte 1 is bits 7:0 of beat 1.

The code is a systematic RS(10,8) over GF(2^8) with primitive polynomial x^8 + x^4 + x^3 + x^2
+ 1 (0x11D), alpha = 2 and generator roots alpha^1 and alpha^2. Symbol 0 is the coefficient of
x^9 and symbol 9 that of x^0, which is the layout of galois ``ReedSolomon(10, 8)`` and of
reedsolo ``RSCodec(2, nsize=10, fcr=1, prim=0x11d, generator=2)``. The syndromes are ``S_j =
c(alpha^j)`` for j = 1, 2. For example, line bytes 0x01 to 0x08 in codeword 0 give the check
symbols 0x6A (symbol 8) and 0x8C (symbol 9).

Each codeword decodes as follows:

* If both syndromes are zero, the codeword is clean.
* If both are nonzero and ``S2 / S1 = alpha^(9-i)`` for a symbol i in 0 to 9, symbol i holds a
  single error of magnitude ``S1^2 / S2``.
* Anything else is uncorrectable.

In x8 mode each codeword is corrected on its own. The burst is uncorrectable if any codeword
is, and correctable if any was corrected. In x4 mode the burst is corrected only if every
codeword with a nonzero syndrome locates to the same symbol index, which is the same device.
Otherwise the whole burst is uncorrectable, so x4 mode corrects exactly one failed device.

A poisoned line is written with the correct check symbols XORed with a fixed pair, 0xA5 on
symbol 8 and 0x5A on symbol 9, in every codeword. The pair gives ``S1 = 0x0D`` and
``S2 = 0xF4``, whose ratio alpha^126 names no symbol, so every codeword of a poisoned line is
uncorrectable in both modes. The decoder reports poison when all eight codewords show exactly
that syndrome pair, and uncorrectable otherwise. With ECC disabled the
check lanes are written as zero and read data is passed through unchecked.

A read whose line is uncorrectable or poisoned completes with SLVERR. A correctable line
returns the corrected data with OKAY.


AXI behaviour
-------------

Bursts
~~~~~~

INCR and WRAP bursts of any legal length are supported with beat sizes of 1 to 32 bytes, narrow
and unaligned. A WRAP burst must have a length of 2, 4, 8 or 16 beats and a start address
aligned to the beat size. Each burst is split into 64-byte line requests, one for every line it
touches, in the order its beats touch them. A burst that crosses a 4 KB boundary is the
master's error. It is split by address like any other if it touches at most 64 lines, and
answered as malformed otherwise. A line is out of range when its line address (``addr[39:6]``)
is at or above the programmed capacity. The address map and the capacity must only be changed
while every port is disabled.

Every line of a write burst is assembled from its W beats into a 512-bit line with a 64-bit
byte mask before it is inserted. A line whose mask is not complete is a partial line and is
written by read-modify-write. A line in which no byte is enabled is not written at all.

For a read beat narrower than 32 bytes only the byte lanes addressed by the beat are defined.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 36

   * - Case
     - Response
     - Memory access
     - Data and timing
   * - Write, INCR or legal WRAP, every line in range
     - OKAY
     - Every line written
     - B once every line is in a write queue
   * - Read, INCR or legal WRAP, every line in range, line clean or corrected
     - OKAY per line
     - Every line read
     - Beats carry their line's data
   * - Read line uncorrectable or poisoned
     - SLVERR on that line's beats
     - Line read
     - Data undefined
   * - Read line on a fenced subchannel
     - SLVERR on that line's beats
     - None
     - Data undefined
   * - Write to a fenced subchannel
     - OKAY
     - Line discarded
     - Loss reported by status and interrupt
   * - FIXED burst, read
     - SLVERR
     - None
     - ``len + 1`` beats with every byte lane zero
   * - FIXED burst, write
     - SLVERR
     - None
     - W beats taken and dropped, B after the last one
   * - Malformed: WRAP with illegal length or unaligned start, reserved burst type (3), beat
       size above 32 bytes, or INCR touching more than 64 lines
     - SLVERR
     - None
     - As for FIXED
   * - Read, any line of the burst out of range
     - DECERR
     - None
     - ``len + 1`` beats with every byte lane zero
   * - Write, any line of the burst out of range
     - DECERR
     - None
     - W beats taken and dropped, B after the last one
   * - Exclusive access (AxLOCK set)
     - OKAY
     - As a normal access
     - Tells the master that exclusivity failed

A burst that is both malformed and out of range is answered SLVERR. An error burst is answered
in its place among the bursts of its port and ID, like any other.

Handshakes
~~~~~~~~~~

* A port accepts no AW or AR while its enable bit is clear, and every ready of a disabled port
  is low except WREADY for the remaining beats of a write burst whose AW was already taken.
  Clearing the bit therefore stops a port at a burst boundary, and B and R are still returned
  for every burst already accepted.
* W beats are accepted only after their AW has been accepted (WREADY is low until then).
* B responses of one port leave in AW order, whatever their IDs.
* R bursts of one ID leave in AR order. Bursts of different IDs may be reordered. The beats of
  one burst are never interleaved with another burst of the same port, although RVALID may
  drop between them.
* The four ports share the reorder buffer, but each port may hold at most 32 of the 128 read
  line slots of each subchannel, so R backpressure on one port never blocks another.
* The reorder buffer keeps the read bursts of each port in a table of 64 entries. The burst
  at the head of the port's two-entry AR queue takes a free entry, and the entry is free
  again once its own last R beat has had its handshake, even if older bursts of the port are
  still waiting. A burst leaves the AR queue once it holds an entry and has been split into
  lines, and ARREADY is low while the AR queue is full. A port therefore holds at most 66
  accepted read bursts whose last R beat has not had its handshake (64 in the table and two
  in the AR queue), and one port's stalled R channel never holds up another port.
* Insert arbitration takes the highest QoS class first and is round-robin within a class.
  Class 3 requests are also picked first by the scheduler, after requests past the age cap.


Ordering
--------

The write queue of each subchannel is the point of visibility, and a line maps to exactly one
subchannel. These are the outcomes seen at the ports wherever two requests meet on one line,
bank or resource.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Write, then a read of the line whose AR handshake is in a later cycle than the write's B
       handshake
     - The read returns that write's data or newer. This holds for every port and every stage of
       the write (queued, merged, forwarded, in RMW or written to DRAM)
   * - Read and write of one line outstanding together
     - Either order. Each 64-byte line is read and written whole, so the read sees the line
       either before or after any one write, never part of it
   * - Two writes to one line from one port
     - Applied in AW order
   * - Two writes to one line, the second AW accepted after the first B handshake
     - Applied in that order
   * - Other writes to one line
     - Free. The line ends as the writes applied in one order, each whole, later bytes replacing
       earlier ones
   * - Write to a line with an unissued write queued
     - Merged into it by byte mask. The merged line is what later reads and the DRAM see
   * - Read of a line with an unissued write queued
     - Forwarded from the write data buffer, including every merge made before the forward. If
       the write issues first, the read goes to DRAM behind it with the same result
   * - Read of a line with a partial write queued
     - Waits until that write's byte mask is complete, by its read-modify-write fill or by
       later merges, and returns the merged line
   * - Partial write whose fill read is uncorrectable or poisoned
     - The line is written as poisoned. Every later read of it, forwarded or from DRAM, returns
       SLVERR until a full-line write
   * - Multi-line bursts, any mix
     - Not atomic. Each line is ordered on its own
   * - Reads of one ID on one port
     - R in AR order
   * - Requests of several ports for a full read or write queue, or for reorder slots
     - Each request waits at its port and later requests of the same channel of that port wait
       behind it. Grants go by QoS class, then round-robin. A port at its reorder quota waits
       without blocking the others
   * - Requests to different lines of one bank
     - Free. Row hits go first, bounded by the age cap
   * - Scrub write-back and a host write to the line
     - The host write wins. The write-back is dropped if a write to the line was inserted or
       issued since the scrub read, or if a queued write holds the line (see `RAS and
       scrubbing`_)
   * - Requests to a subchannel after a PHY read timeout
     - Reads complete with SLVERR. Writes are answered OKAY and discarded

The first rule depends on each port's write-queue lookup. The lookup is made against the
previous cycle's queue state and is repeated every cycle while a request waits, and the insert
stage accepts a match only if that entry is still valid, unissued and holds the same line. A
miss is checked again against the writes inserted in the previous and the current cycle.
A read therefore never forwards from an entry that has been reused for another line.


Reset
-----

There is one clock domain and one reset, so a reset always covers the whole block, and no
port accepts a transfer while any logic behind it is in reset. While ``rst_n`` is low:

* Every AXI ready and valid output, ``o_apb_pready``, every ``valid`` of ``o_phy_cmd`` and
  every bit of ``o_phy_wdata_en`` are low.
* ``o_phy_clk_chg_req`` and ``o_irq`` are low.
* ``o_dram_reset_n`` is low.

Reset clears every queue, the reorder buffer, the in-flight reads, the fence and every register
to its reset value. Transactions in progress at reset are lost, so the AXI masters and the
PHY must be reset with the block. Data that the PHY returns after reset for a read issued
before it counts as unexpected.

In the first cycle after reset (``rst_n`` high) the APB slave accepts and completes a transfer
normally. The AXI readies stay low until software sets the port enable bits, and the command
slots stay empty until a read or write arrives. ``o_dram_reset_n`` follows the DRAM_RESET
register until the first cold start, so the DRAM is brought out of reset by software (see
`DRAM reset`_).


Register access
---------------

Software sees the block as 32-bit registers behind the APB4 slave. They hold control and
status, the address map and QoS table, the scheduler and PHY settings, the refresh, PRAC and
RAS settings, two timing sets, the init program with its controls, the error logs, the Alert
counters and the interrupt registers. The tables in the next section are generated from the
same description as the register package and the C header.

Every timing field is in CK and holds at least twice its largest DDR5-7600 value for a 32 Gb
device with PRAC timings (tRP of 36 ns is 137 CK, tRC of 52 ns is 198 CK). The set includes
tREFI and the ABO window, so a speed-bin change also changes the window.

The active set drives the controller. It can be written only while every port is disabled,
and software must also wait until no read or write is outstanding, because a new value
applies at once to requests already queued. The shadow set can be written at any time and has
no effect until it is copied into the active set. The init sequencer makes that copy in one
cycle at the quiesce point of a speed-bin change (``SEQ_CMD.speed_change``) or of a shadow
apply (``SEQ_CMD.shadow_apply``), once every timer has run out (see Init and power), whatever
the port enables are.

Refresh, PRAC, RAA, throttling, timing-safe mode, power-down and the scrubber are off at
reset. A typical bring-up loads the init program and its entry points, sets
``DRAM_RESET.reset_n`` once the PHY reports ready, writes ``SEQ_CMD.cold_start``, waits for
``SEQ_STATUS.init_done``, turns on refresh and the maintenance features it needs and finally
sets ``CTRL.port_en``.

.. include:: registers.rst


Latency and throughput
----------------------

The idle page-hit latency is the number of cycles from the AR handshake (cycle a) to the first
cycle with RVALID high for that burst. It is measured on a single-line read whose row is open,
with every queue empty, no maintenance pending, the PHY returning data at its nominal position
and RREADY high. The programmed device and PHY latency is the time from a command to the last
UI of its burst, ``CL + PHY_RD_LAT + 8`` CK, rounded up to whole cycles:

``programmed latency = ceil((CL + PHY_RD_LAT + 8) / 8)``

The idle page-hit latency is at most the programmed latency plus 10 cycles. Of those 10, at
most 6 lie between the AR handshake and the RD on the command slots, and at most 4 between the
cycle of the last read UI and the first R beat.

The throughput targets are stated against the bound that the reference model computes from the
programmed timings. How that bound is computed is given in the Verification document, section
Reference model, Throughput bound.


Scheduling
----------

Requests to different lines may issue in any order. Within a batch the scheduler prefers row
hits, and it batches reads and writes by watermark. The rules that bound waiting are:

* A write batch starts when the write queue reaches its high watermark, when writes are queued
  and no reads are, or when a write passes the age cap. It ends when the writes queued and not
  yet issued fall to ``WQ_WM.low``, when a
  read passes the age cap, or after ``BATCH.max`` WR commands. After a batch has ended, the
  high watermark starts a new one only once ``BATCH.max`` reads have issued.
* A request is ready soon when its column command, or its ACT to a closed bank, could be on
  the slots within two cycles as far as the bank and rank timings, the row state, its port's
  ACT budget, the PRAC ACT block and cut-offs, the refresh ACT block and, for a partial write,
  its pending fill allow. The caps on rows opened ahead below do not count. Either kind of
  batch gives way to the other kind once none of its requests is ready soon while a request
  of the other kind is, provided the batch has issued at least one column command and none of
  its own requests is past the age cap. A batch that has issued no column command gives way
  after 16 consecutive cycles in which none of its requests was ready soon and a request of
  the other kind was, unless one of its own requests is past the age cap. A write batch that
  gave way starts again as soon as a write is ready soon and no read is, whatever the
  watermarks. The low watermark does not end a write batch that a rule of this item started.
* A row is opened ahead from its ACT until a column command reaches its bank. The rows opened
  ahead for the kind of the running batch are capped by ``AHEAD.current`` (0 is read as 1)
  and those for the other kind by ``AHEAD.next``. While the count of its kind is at the cap,
  a request gets no ACT or PRE unless it is past the age cap or is a partial write. The count
  that is compared with a cap is four cycles old, so up to three rows beyond a cap can be
  open ahead.
* A row is not closed by PREpb while a queued read or write hits it, whichever kind of batch is
  running, and a row opened by an ACT is never closed by PREpb before a column command has
  reached it. The only exception is the age cap rule below.
* An entry is past the age cap once ``AGE_CAP.cycles`` cycles have passed since its insertion.
  It then has priority over every other request. If it needs its bank's row closed, it may
  close it even though row hits to that row are waiting, unless one of those hits is past the
  age cap as well, in which case the aged hits issue first. From the cycle it becomes the
  oldest such entry of its bank, no new column command to the bank's open row is issued, so
  tRTP or tWR can run out and the PRE is issued. A stream of row hits therefore cannot hold off
  an old miss. Such a close over waiting hits happens at most once in ``AGE_CAP.cycles / 16``
  cycles per subchannel (integer division), so each aged miss ahead of another can add that
  interval to its wait.
* The page policy is open (a bank is closed after the programmed idle time with no column
  command to it, unless a queued request still hits its row, in which case its idle time
  starts again), closed (every column command is RDA or WRA) or adaptive (auto-precharge when
  no other queued request hits the row). Under the closed and adaptive policies a column command
  is RD or WR instead where the internal precharge would break a timing rule, which happens
  before ACT + tRAS and, for a read, inside the write recovery of the bank. For example, with
  tRCD 26, tRAS 52 and tRTP 12 a read is RDA no earlier than 40 CK after its ACT. Under these
  two policies a row that an RD or WR leaves open is closed by a PREpb once no queued request
  hits it. The PREpb is on the slots in the later of
  the first cycle in which the PRE is legal and the second cycle after the column command, or
  one cycle later when the column slot takes the PRE's phase. Every other command on the
  row slot in that time can delay it by up to two cycles. Where a queued request still hits
  the row, the close is tried again after the next column command to the bank or after the
  programmed idle time, whichever comes first.


Maintenance
-----------

Each subchannel has a refresh engine and a PRAC manager, and the init and power sequencer is
shared by both. Their commands use the second command slot, one maintenance request per
subchannel and cycle, in the order given under Refresh.

A maintenance command (any command in slot 1 other than ACT and PREpb) is never on the slots in
the cycle that follows a command of either slot to its rank, so at least one cycle without a
command to the rank lies between them. After it, no command to its rank is on the slots in the
next cycle. The same maintenance command to the same rank is never on the slots in two cycles
less than three apart.

Refresh
~~~~~~~

Each rank has a tREFI phase in CK and a refresh debt, and both change once per cycle. The
rank counts in cycle t when refresh is enabled, the rank is present and the rank is not in
self-refresh in that cycle. In a cycle in which it counts, its phase grows by the step ``s``, and
the rank ticks when the grown phase reaches the ``tREFI`` of the active set of that cycle:

.. code-block:: text

   sum        = phase + s               s = 16 while the temperature flag is set, else 8
   tick       = counts and sum >= tREFI
   next phase = start value             while refresh is disabled or the rank is absent
                0                       otherwise in self-refresh
                sum - tREFI             otherwise if tick
                sum                     otherwise
   next debt  = debt + tick - ref       0 while refresh is disabled or the rank is absent

``ref`` is 1 in a cycle in which a REFab to the rank is on the slots, or a REFsb that completes
the rank's round (see `Same-bank refresh`_), whichever unit issued it (refresh engine, PRAC
manager in timing-safe mode or init sequencer). A REF counts in the cycle in which it is on the
slots, whatever its CK phase, so a tick and a REF in the same cycle cancel. No other command
changes the phase or the debt. A tick at ``tREFI`` 14820 CK, for example, comes alternately
after 1853 and 1852 cycles, so the average rate is exact. ``tREFI`` must be at least 64 CK
while refresh is enabled.

The inputs of the rule take effect as follows:

========================= ===================================================================
Input                     Cycle in which the rule uses it
========================= ===================================================================
``REF_CTRL``              A write in cycle w (its access phase) applies from cycle w + 1
``i_temp_high``           The level on the pin in cycle t sets the step of cycle t + 2 (two
                          synchronizer flops)
``tREFI`` of a copy       The active set changes in cycle c + 1 after the copy in cycle c
                          (see `Timing set change`_)
SRE, SRX                  The rank is in self-refresh from the cycle after its SRE is on the
                          slots through the cycle in which its SRX is on the slots
========================= ===================================================================

While refresh is disabled the debt of both ranks is 0, their rounds are empty, the phase of
rank 0 is 0 and the phase of rank 1 is ``floor(tREFI / 2)``. Reset clears phases, debts and
rounds, and refresh is off after reset, so these start values hold from the first cycle after
reset. With the flag clear, a write in cycle w that enables refresh therefore puts the first
tick of rank 0 in cycle ``w + ceil(tREFI / 8)`` and that of rank 1 in cycle
``w + ceil((tREFI - floor(tREFI / 2)) / 8)``. At ``tREFI`` 6240 and w = 1000, rank 0 ticks in
cycles 1780, 2560 and so on, and rank 1 in cycles 1390, 2170 and so on, so the two ranks fall
due half a tREFI apart.

The refresh engine also holds a subchannel as with refresh disabled in every cycle in which
its ``o_dram_reset_n`` is low or the init sequencer is parked. The sequencer is parked from
reset until it takes the first ``cold_start``, and again from the end of the quiesce of a DRAM
reset through the register until it takes the next ``cold_start`` (see `DRAM reset`_). That
second park begins in the cycle in which the pin of every subchannel whose DRAM_RESET bit is 0
falls. It begins all the same, with no pin falling, if software has set both bits again by
then. In the cycle after every held cycle, the debts, rounds and phases hold their start
values, and no REF request, ACT block or wake request is presented. A request presented in the
first cycle of a hold is never granted, because no maintenance command is granted while the
pin is low and the sequencer owns the slots while it is parked. When a hold ends and cycle e is
the first cycle that is not held, the ticks follow as after an enable written in cycle e - 1,
so a pending REF and a debt at ``P`` or at ``-U`` are both gone after a hold. Refresh may
therefore be enabled before the first cold start and stay enabled across a DRAM reset, however
long software waits before the ``cold_start``.

A ``cold_start`` that the parked sequencer takes from a write whose access phase is in cycle w
ends the park after cycle w + 1. Both pins are high by then, because the pulse is taken only
while DRAM_RESET releases both subchannels, so the hold ends in cycle e = w + 2 and the ticks
follow as after an enable written in cycle w + 1. Refresh thus starts with the program. For
example, with refresh enabled, the flag clear, ``tREFI`` 6240 and the ``cold_start`` written
in cycle 5000, both ranks are held through cycle 5001 and count from cycle 5002. Rank 0 ticks
in cycles 5781, 6561 and so on, and rank 1 in cycles 5391, 6171 and so on. A RESET instruction
of that program holds the subchannels again while its pin is low, and the ticks then restart
from the cycle in which the pin rises.

The temperature flag changes only the step. A phase of 5000 CK at ``tREFI`` 6240, for example,
ticks in the 155th cycle from now with steps of 8 and in the 78th with steps of 16. Nothing
else happens at a change of the flag, so the phase and the debt carry over unchanged.

A copy of the shadow set keeps every phase and debt. From cycle c + 1 the phase is compared
with the new ``tREFI``, so a rank whose phase is already at or above it ticks in cycle c + 1,
and in every following cycle until the phase is below it, one tick per cycle. If a shadow
apply lowers ``tREFI`` from 6240 to 2000 while a phase stands at 5000, the rank ticks in cycles
c + 1 and c + 2 and goes on from a phase of 1016.

The debt stays between ``-U`` and ``P``:

============ =============================================================================
Limit        Value
============ =============================================================================
``P``        ``ref.postpone_max``, where 0 is read as 1 and values above 8 as 8
``U``        ``ref.pullin_max``, where values above 8 are read as 8
============ =============================================================================

Both limits apply from the cycle after their write, and a debt outside new limits is clamped
into them in that cycle, so software changes the limits only while refresh is disabled.
Outside timing-safe mode the controller keeps both limits exactly. The next debt never
exceeds ``P`` and never falls below ``-U``, so a REF on the slots while the debt is ``-U``
without a tick in the same cycle, or a tick at ``P`` without a REF in the same cycle, is a
failure. Every REF counts, including a REFab directly before SRE. There is no allowance for
self-refresh entry, for the temperature flag or for a timing set change.

The refresh engine asks for a REF according to the debt ``d`` of the rank. It asks only for an
awake rank, and only while ``d > -U``, so its own REFs never pull in more than ``U``:

====================== ================================ ========================== ==========
Debt                   Condition                        Request                    Class
====================== ================================ ========================== ==========
``d = P``              none                             REFab, drain, ACT block    urgent
``0 < d < P``          none                             REF, drain                 normal
``-U < d <= 0``        no queued request for the rank   REF, drain                 opportunistic
====================== ================================ ========================== ==========

The init sequencer issues REFab only in the refresh step of a speed-bin change, and it skips a
rank whose debt is ``-U`` in the cycle in which its request would reach the issue stage (see
`Speed-bin change`_).

A drain request makes the issue stage close the rank's open rows with PREab and hold its ACTs
and PREpb while the request is presented. Urgent goes further. No ACT to the rank is on the
slots in a cycle whose previous cycle had a debt of ``P``, even while another maintenance
request holds the slot. If a tick in cycle t brings the debt to ``P`` in cycle t + 1 and the REF is on the
slots in cycle u, no ACT to the rank is on the slots from cycle t + 2 through cycle u + 1. An
ACT in cycle t + 1 is allowed, because the issue stage chose it before the tick. The REF
therefore comes before every ACT chosen after the tick, and this also holds after an Alert
sequence on an urgent rank. An urgent REF is always REFab, in same-bank mode as well, because
the rank is closed to ACTs anyway and one REFab pays the whole tick back.

The urgent REFab must be on the slots within one tREFI (at the rate of that moment) of the
tick that made the rank urgent. It yields only to Alert obligations while a first RFMab is due
(see `Maintenance order`_) and to the init sequencer, which gives the slots up at the next
boundary of its program (see `Pre-emption by an obligation or an urgent REF`_). Unless another
Alert arrives meanwhile, a first RFMab is due for at most ``tABO`` plus one busy time after an
Alert. Back-to-back Alerts raised during RFMab sequences therefore still leave the slot to the
urgent REFab between two RFMab of a sequence. The bound can be broken only from outside, for
example if Alerts keep a first RFMab due for a whole tREFI or a rank in power-down is not woken
when asked, or by a single sequencer instruction that holds the slots for a whole tREFI. The
engine then keeps the debt at ``P`` and the device misses that refresh, which the testbench reports. In timing-safe mode the
engine keeps the debt within the limits the same way, a REF at ``-U`` is not counted and a tick
at ``P`` is lost, and neither is a failure, because the schedule is the software's.

Same-bank refresh
^^^^^^^^^^^^^^^^^

With ``ref.same_bank`` set, the normal and opportunistic requests are REFsb. A round is one
REFsb per bank address of the rank (BA 0 to 3 with 32 banks, BA 0 and 1 with 16 banks), each of
which refreshes that bank address in every bank group. The engine asks for the lowest bank
address not yet done in the current round. Every REFsb to the rank, from any unit, marks its
bank address, and the REFsb that marks the last one completes the round and subtracts one from
the debt. A REFab leaves the round as it is. For example, with 32 banks and a debt of 1 the
engine asks for REFsb BA 0, 1, 2 and 3 in turn, and the debt drops to 0 with BA 3. tREFSBRD
(REFsb to ACT or REFsb in another bank, 30 ns) and tRFCsb are kept by the timing engine.

With ``prac.prac_en`` set, same-bank refresh is used only if it cannot push an Alert response
past the ABO window, because a rank inside tRFCsb does not postpone the window. The drain time
is ``D = max(tRAS + tRP, CWL + 8 + tWR + tRP)``, from the active timing set. If
``tRFCsb + D <= tABO``, REFsb is used. Otherwise the engine issues REFab and sets
``refsb_fallback`` in the maintenance status. With the DDR5-7600 set of the testbench, for
example, ``D = 60 + 8 + 114 + 137 = 319`` CK and ``494 + 319 = 813`` exceeds 684, so REFab is
used. The decision follows a change of the active timing set three cycles later.

Power states and timing-safe mode
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

No REF is issued to a rank in power-down or self-refresh. The power state ``i_pwr`` of a rank
must change in the cycle after its PDE, PDX, SRE or SRX is on the slots. A rank in power-down
whose debt is above zero raises ``o_wake``, and the power sequencer must then issue PDX, after
which the REF is issued. The sequencer enters power-down only on a rank whose debt is at or
below zero: if a PDE is on the slots in cycle u, the debt of its rank is at most zero in cycles
u and u + 1, so a tick in the cycle of the PDE counts as well. PDE and PDX therefore cannot take
turns ahead of a due REF. This holds in timing-safe mode too, where no wake is raised for the
debt and the rank waits awake for the cadence's REFab. An opportunistic REF never wakes a rank.

The sequencer decides a PDE three cycles before it is on the slots, so the refresh engine looks
ahead for it. In cycle t it flags a rank whose phase, or the start value that the phase takes in
cycle t + 1, plus 80 CK (five steps at the doubled rate) reaches ``tREFI``, and the flag is seen
in cycle t + 1, and a rank counts as due while its debt is above zero or its flag is high. The
flag is high in every cycle from three cycles before a tick through the tick, whatever the
temperature flag does, and a tick follows a raised flag within 11 cycles unless the rank stops
counting. A ``tREFI`` that a copy lowers is the one case it cannot foresee, and the sequencer
decides no PDE before the fourth cycle after a copy, when the flag already uses the new value.

A rank in self-refresh refreshes itself. Postponed and pulled-in REFs count across a
self-refresh stay, so the debt at SRX is the debt after the cycle of the SRE. The SRE cycle
still counts and may tick, and from the next cycle through the SRX cycle the rank has no tick
and its phase is 0. With the flag clear, the first tick after an SRX in cycle x is therefore
in cycle ``x + ceil(tREFI / 8)``. Self-refresh may be entered at any debt, including ``P``.
For example, with ``U`` = 2 a speed-bin change gives a rank at debt -2 no REFab before its SRE,
and the rank leaves self-refresh at debt -2. A rank at debt 3 gets its REFab and leaves at
debt 2, or at debt 3 if it ticks between the REFab and the SRE. In timing-safe mode the
speed change gives no rank a REFab, and every rank enters self-refresh at the debt it has.

In timing-safe mode (``prac.ts_en``) the refresh engine issues no REF, sets no ACT block and
raises no wake request. The PRAC manager issues the fixed-schedule REFab instead, and the
debt still counts them. Software must program that schedule to give each rank at least one
REFab per tREFI (per half tREFI while the temperature flag can be set) and no more than the
pull-in limit allows.

Maintenance order
^^^^^^^^^^^^^^^^^

Each subchannel presents one maintenance request to the issue stage. The classes are served in
this order:

1. Alert obligations (RFMab) while a first RFMab is due
2. Urgent refresh
3. Alert obligations past their first RFMab, timing-safe cadence RFMab and REFab
4. RAA RFMab
5. Normal refresh
6. Opportunistic refresh

Between two ranks with refresh requests of the same class, the rank after the one that last
received a REF is served first. A PRAC request and a refresh request of the same class cannot
occur with the classes above, but if they did, the PRAC request would be served. The power
sequencer's request takes the slot whenever it is valid and for as long as the sequencer owns the
subchannel. While the sequencer yields the subchannel (see `Pre-emption by an obligation or an
urgent REF`_), only an RFMab request to a rank with an open obligation and the urgent REFab of
a rank at ``P`` are served, in the order above, and every other request waits. The refresh
request is registered,
and in the cycle after a REF to a rank is on the slots the engine presents no request for that
rank. Its next request for the rank follows one cycle later, from the updated debt.

PRAC and RFM
~~~~~~~~~~~~

The Alert obligation is given in `Alert and the ABO window`_. From cycle A + 1 until its
``N`` RFMab have issued, the obligation of a rank is shown to the power sequencer and a
maintenance request for RFMab to that rank is presented. The request is in the ABO class
while any rank still waits for the first RFMab of its window, and in the cadence class once
every open window has had its first RFMab, because the rest of a sequence has no deadline.
While two ranks have obligations the request names them in turn, one cycle each. The request drains the rank
(so the issue stage sends PREab first while banks are open) once the drain point below has
passed or the first RFMab has issued. Before that it only issues if every bank of the rank
is already closed.

From the drain point until its obligation is met, a rank gets no PREpb, also in the cycles in
which the request names the other rank. Every PREpb would keep the PREab waiting for another
cycle (see `Maintenance`_), so a rank with 32 open banks could otherwise take a PREpb in each
of 32 cycles before its PREab. A drain request of any other source (refresh, RAA or the power
sequencer) holds PREpb off its rank the same way while it is presented, and so does a
timing-safe window for every rank.

Commands to a rank with an open obligation are cut off before its deadline ``D = S + tABO``,
the earliest one while several Alerts wait for the first RFMab.
A command in cycle c may be at any phase, so each rule takes the last CK of the cycle,
``8c + 7``, and keeps a margin of 48 CK for the turn-taking of the two ranks and the CA bus.
With ``D`` known from cycle R on:

==================== ====================================================================
Command to the rank  Allowed in cycle c only while
==================== ====================================================================
ACT                  fewer than ``L`` ACTs counted, no RFMab of the sequence issued yet,
                     and ``8c + 7 + max(tRC, tRAS + tRP) + 48 <= D``
RD, RDA              no RFMab issued yet and ``8c + 7 + tRTP + tRP + 48 <= D``
WR, WRA              no RFMab issued yet and ``8c + 7 + CWL + 8 + tWR + tRP + 48 <= D``
drain                starts once ``8c + 7 + min(all three cut-offs) + 72 > D``
==================== ====================================================================

All values come from the active timing set. Take DDR5-7600 with ``tABO = 684`` and an Alert
whose window is not postponed. The last cycle that may carry a WR starts at most 310 CK
after ``S``, for an ACT 431 CK and for a read 463 CK. The drain starts in the first cycle
that begins more than 439 CK after ``S``. The last precharge point is then at ``S + 499``,
185 CK before the deadline.

For devices without PRAC, each bank keeps a rolling activation count of 11 bits that
saturates at 2047. An ACT adds one, an RFMab subtracts ``RAA_RFM_DEC`` from every bank of the
rank, a REFab subtracts ``RAA_REF_DEC`` from every bank of the rank and a REFsb subtracts it
from bank ``ba`` of every bank group. No count goes below zero. ACTs to a bank are blocked in
every cycle in which its count, after all commands of the previous cycles, is at or above
``RAA_MMT``. While a bank of an awake rank is at or above ``RAA_IMT``, an RFMab request with
drain is presented in the RAA class, for the lower such rank first. This request is not
raised in timing-safe mode. The RAA interrupt source pulses in the cycle after an RFMab to a
rank that had a bank at or above ``RAA_IMT``. In every cycle in which ``o_dram_reset_n`` of the
subchannel is low, the counts of all its banks are cleared, so from the second cycle of the
reset on no RAA request is presented and no ACT is blocked by a count.

Alert-rate throttling counts Alerts, one per rising edge of the Alert bit, in intervals of
``THR_INTERVAL`` cycles, which start in cycle w + 2 for a write of ``thr_en`` in cycle w. An interval with
more than ``THR_ALERTS`` Alerts throttles the next interval, and one with at most that many
ends throttling. An Alert counts in the interval that holds its reference cycle R, and an ACT
in the interval of the cycle in which it is on the slots. In a throttled interval each AXI port
may cause ``THR_BUDGET`` ACTs, counted by the port of the request each ACT opens a row for.
Each subchannel throttles on its own Alerts, and each port has ``THR_BUDGET`` ACTs on each
subchannel. Once a port has spent its budget, its requests cannot cause an ACT until the
interval ends, while row hits are not affected. The
scrubber's reads and write-backs belong to no port. Their ACTs are not counted against any
budget, and the throttle never holds them back. The
throttle interrupt source pulses in the first cycle of a throttled interval that follows an
unthrottled one. The Alert counter counts every Alert, whatever the PRAC settings, and the
Alert interrupt source pulses once per Alert, in cycle A + 2.

Timing-safe mode
~~~~~~~~~~~~~~~~

In timing-safe mode every rank receives ``N`` RFMab at a fixed period, and refresh is issued
at fixed points of the same schedule with no postponement and no pull-in. Let E be the first
cycle in which the mode is seen enabled, ``P_k = E + k * TS_PERIOD + 2`` for k = 1, 2, and so
on, and ``G = max(ceil(tRFM / 8), 3)`` cycles. Then:

* The j-th RFMab (j = 0 to N - 1) of cadence point k to rank r is at CK ``8 * (P_k + j*G + r)``.
* On every ``TS_REF_EVERY``-th point (k a multiple of it, 0 behaves as 1) rank r receives one
  REFab at CK ``8 * (P_k + N*G + r)``.
* From cycle ``P_k - TS_LEAD`` through cycle ``W_k`` no ACT, RD or WR is issued to any rank,
  and every rank receives one PREab, presented from cycle ``P_k - TS_LEAD - 1``. Unless an
  obligation delays the point, ``W_k = P_k + N*G + 2``.

For example, at DDR5-3200 with tRFM 472 CK, N = 2 and one rank, G is 59, so the RFMab of point
k are at ``8 * P_k`` and ``8 * (P_k + 59)``.

These times depend only on the registers and on E when the drain fits the lead and each REF
fits before the next drain:

* ``TS_LEAD >= ceil((max(tRC, tRAS + tRP, tRTP + tRP, CWL + 8 + tWR + tRP) + 8) / 8) + 3``
* ``TS_PERIOD >= TS_LEAD + N*G + 3 + ceil(tRFC / 8)``
* ``8 * (TS_LEAD + N*G) >= tALERT_QUIET + 16``, so the quiet time of the PREab, with the
  controller's own Alert delay, has run out by the REFab

A rank in power-down is woken from ``P_k - TS_LEAD`` on and its PDX and tXP must fit in the
lead. A rank that is in self-refresh in cycle ``P_k - 3`` keeps the slots of point k empty, also
if it leaves self-refresh later in the point. The refresh engine issues no REF of its own in
this mode. Alerts are still answered and counted.

The init and power sequencer issues nothing but that PDX from cycle ``P_k - TS_LEAD - 2``
through the last cycle of the point's window (``W_k - 1``, see `Obligations at a cadence
point`_), and it neither owns the subchannel nor presents another request from cycle
``P_k - TS_LEAD - 1``, unless every rank of the subchannel is in self-refresh or a RESET
instruction holds its DRAM reset (see `Pre-emption by an obligation or an urgent REF`_).

The one exception is SRX, because tXS runs longer than any gap that the minimum period leaves
between two windows. In this mode every SRX, whether the power sequencer or a sequence asks for
it, is on the slots in cycle ``P_k - 3`` or ``P_k - 2`` of some point, and never elsewhere. The
rank is still in self-refresh in cycle ``P_k - 3``, so it has no slot in the point, and the tXS
has run out before the next point's lead as long as ``ceil(tXS / 8) <= ceil(tRFC / 8) + N*G +
3``, which holds for DDR5, where tXS is tRFC plus 10 ns. An SRX that misses these two cycles waits for the
next point, so each subchannel takes at most one SRX per point. For example, with sr_req
cleared for both ranks, rank 0 of each subchannel leaves self-refresh before one point and
rank 1 before the next. The quiesce of a speed change issues no REFab in this mode, because
its tRFC could still run at the next point, and the cadence's REFab refresh the ranks instead.

Obligations at a cadence point
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An Alert obligation takes precedence over the cadence, and only an obligation can move a
cadence command. While a rank owes cadence RFMab, every RFMab it receives counts as one of
them, so the RFMab of an obligation served at a point stand in for the point's RFMab. The
commands that remain follow in their order as soon as the rank is free, never before their own
slot. The window then lasts until they have issued, so ``W_k = max(P_k + N*G + 2, L_k + 1)``,
where ``L_k`` is the cycle in which the last RFMab or REFab of the point is on the pins. Take
the DDR5-3200 example with REFab at every point and an Alert shortly before ``P_k``. If the
obligation's two RFMab are on the pins in cycles ``P_k + 2`` and ``P_k + 61``, they stand in
for the cadence RFMab, the REFab follows tRFM after the second one in ``P_k + 120`` instead of
``P_k + 118``, and the window ends in cycle ``P_k + 121``.

The next point keeps its fixed times as long as ``L_k <= P_(k+1) - TS_LEAD - ceil(tRFC / 8) -
2``. A later ``L_k``, which needs Alerts through most of a period, can move the next point's
commands as well, and a command still owed at the next lead makes the two windows one. No
command is lost this way. Once no obligation has been open on the subchannel for 2N + 2 slots
after the point's last slot, whatever the point still owes is dropped and the window ends.
That happens only if something outside the cadence holds the slots, such as a DRAM reset.

Changing the settings
^^^^^^^^^^^^^^^^^^^^^

Each point takes its settings in cycle ``P_k - 3``. N (``prac.rfm_count``), ``TS_REF_EVERY``
and tRFM of the active timing set apply to that point's own sequence, and ``TS_PERIOD`` and
``TS_LEAD`` to the next point, which is at ``P_(k+1) = P_k + TS_PERIOD``. The first point takes
``TS_PERIOD`` and ``TS_LEAD`` in cycle E. A write inside a sequence therefore changes nothing
before the next point. After a change of ``TS_REF_EVERY`` the next REFab point is the first
whose count of points since the last one reaches the new value.

Clearing ts_en ends the mode at once. In the first cycle D in which ts_en is seen clear, the
window stops holding commands back, so ACT, RD and WR may be on the pins from cycle D + 1.
Commands of the point that were not yet requested are dropped. A cadence command requested in
cycle D - 1 is still on the pins in cycle D + 1, and none follows.

RAS and scrubbing
~~~~~~~~~~~~~~~~~

Each subchannel logs every read that its decoder finds correctable (CE), uncorrectable (UE) or
poisoned, whether the read came from a host, an RMW fill or the patrol scrubber. Clean reads,
fenced reads, MRR and reads with ECC disabled are not logged. Poison is counted and signalled
as uncorrectable, and its record keeps the kind POISON. Reset and ``RAS_CLEAR`` clear the
counts and records.

============ ===============================================================================
Status       Meaning
============ ===============================================================================
ce_count     CE reads since the last clear or reset, 16 bits, saturating at 0xFFFF
ue_count     UE and POISON reads since the last clear or reset, 16 bits, saturating at
             0xFFFF
first        Record of the first logged read since the last clear or reset
last         Record of the latest logged read since the last clear or reset
ue_event     One-cycle event for every UE or POISON read
ce_over      One-cycle event for the CE read that brings ``ce_count`` to the programmed CE
             threshold, so it can fire again after a clear. It never fires with a
             threshold of 0
============ ===============================================================================

============ ===============================================================================
Record field Meaning
============ ===============================================================================
valid        The record holds a read
kind         CE, UE or POISON
scrub        The read was a scrub read
addr         Rank, bank group, bank, row and line column (``col[10:4]``) of the read
codeword     Lowest codeword (0 to 7) with a nonzero syndrome pair
syndrome     ``{S2, S1}`` of that codeword
device       Device that codeword locates (0 to 9 in x4, 0 to 4 in x8), or 0xF when it names
             no symbol
============ ===============================================================================

For example, an x4 line whose device 3 has failed in codewords 2 and 5 is corrected and logged
as CE with codeword 2, the syndrome pair of codeword 2 and device 3. A poisoned line is logged
as POISON with codeword 0, syndrome 0xF40D and device 0xF.

A write of one to ``RAS_CLEAR`` bit n clears the log of subchannel n at the end of the
write's access phase (cycle w). Both counts restart from zero, both records become invalid
(all zero), and the CE threshold then counts from the clear. The status registers show the
cleared log from cycle w + 2, so every read after the write sees it. A read that is logged
in cycle w is logged after the clear, so it is never lost. For example, with a threshold of
1, a CE in cycle w leaves ``ce_count`` at 1 and ``ue_count`` at 0, puts that CE in both
``first`` and ``last``, and fires ``ce_over``. A clear of a saturated count restarts it from
zero like any other. The events ``ue_event`` and ``ce_over`` are not affected by the clear
itself, and the interrupt bits they set are cleared through ``IRQ_RAW`` as usual.

The patrol scrubber walks line addresses from ``scrub_start`` up to ``scrub_end`` and then
starts again at ``scrub_start``. If ``scrub_start`` is above ``scrub_end``, the walk passes
the top line address to 0. Lines at or above the programmed capacity are skipped and take no
read. Each line is mapped by the address map of the host ports to its subchannel and DRAM
address and read through that subchannel's read queue at QoS class 0. One line is handled at a
time, and a scrub read is inserted at least ``scrub_interval`` cycles after the previous one.
One entry of each queue is kept for the patrol scrubber, so host requests use at most 63 read
and 31 write entries. A scrub read is taken in any cycle in which a read-queue entry is free
and no host read is inserted. Host requests that the throttle holds therefore never keep the
scrubber out.
Each time ``scrub_en`` is set the walk starts again at ``scrub_start``, and clearing
``scrub_en`` stops it once the current line is finished. The range must only be changed while
the scrubber is disabled.

A line is finished by its scrub result:

* OK moves on to the next line.
* CE writes the corrected line back as a full-line write, then moves on.
* UE or POISON is logged and not written back. The line stays uncorrectable, and every host
  read of it returns SLVERR until a host write replaces it. A host read of the line that is
  pending at the same time decodes the same data and also returns SLVERR.
* FENCED (the subchannel has timed out) moves on and logs nothing.

The write-back never merges with a queued write. It is dropped, and the line is left as it is
in DRAM, in either of these cases:

1. A host write to the line was inserted into the write queue, or a WR to the line was issued,
   in any cycle from the cycle the scrub read was inserted up to the cycle before the
   write-back is taken.
2. In the cycle the write-back is taken, a write-queue entry holds the line.

A write-back is taken or dropped in the cycle after it is first offered, and in that cycle the
write queue of its subchannel takes no host write. A host write to the line that waits then
merges into the write-back's entry a cycle later, so the host write always wins. For example, if port 2 writes line L while the scrub read of L is
in flight and returns CE, the write-back of L is dropped and the next read of L returns the
data of port 2, whether its WR was issued before or after the scrub read.

While the init and power sequencer holds the subchannels for a speed-bin change or a shadow
apply, no scrub read and no write-back is offered. A scrub read already inserted completes, a
write-back waits for the end of the hold, and the walk then goes on where it stopped.

Init and power
~~~~~~~~~~~~~~

One init and power sequencer serves both subchannels. It runs the software-loaded init program,
keeps the power state of every rank, puts idle ranks into precharge power-down, enters and
leaves self-refresh on request, and carries out speed-bin changes and shadow applies. Its
commands reach the slots through the maintenance request of each subchannel, where a valid
sequencer request always wins over the refresh and PRAC requests. While the sequencer owns a
subchannel (``o_seq_own``) no other maintenance command issues there, except the RFMab of an
open obligation and the REFab of a rank at its postponement limit while the subchannel is
yielded (``o_seq_yield``).

Program
^^^^^^^

The program table holds 64 instructions. Each instruction has these fields:

=========== ===== ===============================================================
Field       Width Meaning
=========== ===== ===============================================================
op          3     Operation, from the table below
sc_mask     2     Subchannels the instruction targets (bit 0 is A)
rank_mask   2     Ranks the instruction targets
mra         8     Mode register address of MRW and MRR
mrd         8     Mode register data of MRW, or the MPC opcode
wait_cycles 20    Length of WAIT and RESET, in controller cycles
=========== ===== ===============================================================

==== ===== ===========================================================================
op   Name  Operation
==== ===== ===========================================================================
0    END   The program ends
1    MRW   MRW (``mra``, ``mrd``) to every target rank
2    MRR   MRR (``mra``) to every target rank. The returned value is captured
3    MPC   MPC with opcode ``mrd`` to every target rank, for example ZQ calibration start
           and latch
4    WAIT  At least ``wait_cycles`` cycles pass between the last command of the
           instructions before it and the first command of the instructions after it.
           A WAIT with targets is a quiet wait (see below)
5    RESET ``o_dram_reset_n`` of every subchannel in ``sc_mask`` is held low for
           ``wait_cycles + 1`` cycles, and no command is issued meanwhile
6, 7       Reserved, the program ends as at END
==== ===== ===========================================================================

A target is a rank of ``rank_mask`` on a subchannel of ``sc_mask``. Rank 1 counts only when two
ranks are enabled, so a command instruction without targets does nothing. A WAIT with targets
is a quiet wait, meant for times in which its targets must receive no command, and a WAIT
without targets is a plain wait. The two subchannels work in
parallel and each takes its target ranks lowest first. An instruction starts only once every
command of the previous one is on the slots, and the program also ends after entry 63. Mode
register contents come only from the program, and unused fields of a command are sent as zero
(``mra`` of MPC and ``mrd`` of MRR).

We do not time the commands of a program ourselves. The timing engine spaces them as for any
other command, with these rules added for mode register commands:

=================== ================================ ==========
Earlier command     Later command to the same rank   Distance
=================== ================================ ==========
MRW                 any                              tMRW
MRW or MPC          MRW, MRR or MPC                  tMRD
MRR                 any                              tMRR
=================== ================================ ==========

Longer waits, such as tZQCAL between ZQ calibration start and latch, are WAIT instructions,
normally quiet waits on the ranks of the MPC.
``o_dram_reset_n`` is low while a RESET instruction holds it, and no command reaches the
subchannel in that time (see `DRAM reset`_).

Each subchannel has a capture register for MRR. It holds bits 7:0 of UI 0 of the last MRR burst
returned on that subchannel, and ``mrr_valid`` is cleared when a program MRR is issued and set
by every MRR return. An MRR to both ranks therefore leaves the value of rank 1, so software
reads one rank per MRR and collects the value after the program has ended.

A typical cold-start program holds DRAM reset for the device's reset time with RESET, waits
for its initialization time with WAIT, writes the mode registers with MRW, starts ZQ
calibration with MPC, waits tZQCAL, latches the result with a second MPC and ends. The
speed-change program writes the mode registers that depend on the speed bin.

Entry points and holds
^^^^^^^^^^^^^^^^^^^^^^

Software starts the sequencer with three one-cycle command pulses of the init control
register. A pulse that arrives while a sequence runs is not carried out, and of pulses in the
same cycle only the first in this list is taken:

* ``cold_start`` runs the program from ``cold_entry``. The first one may come in the first
  cycle after reset.
* ``speed_change`` performs a speed-bin change and runs the program from ``speed_entry``.
* ``shadow_apply`` copies the shadow timing set into the active set under traffic.

Before the first cold start only ``cold_start`` is taken, and only while DRAM_RESET releases
both subchannels. The same holds after a DRAM reset through the register (see `DRAM reset`_).
Every pulse that is not carried out
sets ``IRQ_RAW.seq_rejected``. The source of the bit is asserted two cycles after the access
phase of the write to ``SEQ_CMD``, so a read whose access phase is at least three cycles after
that of the write sees the bit. It stays set until software writes one to it, and it raises
``o_irq`` while ``IRQ_EN.seq_rejected`` is set. For example, a write of ``0x3`` in
normal operation runs the cold start and sets the bit for ``speed_change``, and a write of
``0x4`` while a speed change runs sets the bit and changes nothing else.

From reset until the first cold-start program has ended, both subchannels are owned by the
sequencer and the host arbiter grants nothing (``o_host_hold``), so only program commands are
issued. When that program ends, ``init_done`` is set. Every sequence raises ``busy`` from the
cycle after its pulse and ends with a one-cycle ``done_event``, after which host requests and
maintenance flow again.

================================= ========== ============================ =========================
Phase                             Host hold  Slots owned                  Refresh and PRAC
================================= ========== ============================ =========================
Reset to first ``cold_start``     yes        yes                          refresh held, no commands
DRAM reset quiesce (register)     yes        no, then yes                 as usual, then held
DRAM reset to next ``cold_start`` yes        yes                          refresh held, no commands
First cold-start program          yes        yes, yielded (pre-emption)   RFMab of obligations,
                                                                          urgent REFab
Normal operation                  no         no                           as usual
Drain, precharge, refresh, SRE    yes        no                           as usual
Timer wait and copy               yes        yes, see Timing set change   held
Cold restart timer wait           yes        yes, see Timing set change   held
Speed-change SRX and program      yes        yes, yielded (pre-emption)   RFMab of obligations,
                                                                          urgent REFab
Cold restart program              yes        yes, yielded (pre-emption)   RFMab of obligations,
                                                                          urgent REFab
================================= ========== ============================ =========================

Pre-emption by an obligation or an urgent REF
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An Alert must be answered within its window, and a REF at the postponement limit must be issued
within a tREFI, whatever the sequencer is doing. An open obligation therefore pre-empts the
sequencer at its next boundary, and so does an urgent REF, which is a REF due on an awake rank
whose refresh debt is at ``P`` (see `Refresh`_). The boundaries are the points before and
between program instructions and between two quiesce steps (PDX, SRX, PREab, REFab and SRE).
An instruction or step starts in cycle q only if no obligation and no timing-safe window (see
below) was open on either subchannel in cycle q - 1. A WAIT, RESET or END also needs no REF
urgent on either subchannel in cycle q - 1. The quiesce steps do not wait for an urgent REF,
because the refresh engine keeps the slot while the sequencer does not own it. The SRX step of a
speed change follows the copy directly, since no obligation can be open while every rank is in
self-refresh.

An MRW, MRR or MPC instruction starts on each subchannel of its ``sc_mask`` separately. Its
first request on subchannel s appears in cycle q only if in cycle q - 1 no obligation was open
on either subchannel, no REF was urgent on s, s showed ``o_settled`` and s was not paused for a
window. The instruction ends once both parts have issued all their commands, and the next
instruction starts only then. The parts start separately because with staggered refresh the
two subchannels may never be settled in the same cycle. Take two ranks with ``tREFI`` 1844 CK,
``tRFC`` 472 CK and every rank at ``P``, with the ticks of subchannel A 56 cycles behind those
of B. The REFab of B rank 1, A rank 1, B rank 0 and A rank 0 then come 56 to 59 cycles apart,
each followed by 59 cycles of tRFC, so one of the subchannels is always busy. An MRW to both
subchannels is issued on B in the gap after a REFab of B and on A in the next gap of A. An
instruction or step that has started issues all its commands, and it only pauses on a
subchannel for a timing-safe window.

A subchannel that the sequencer owns is yielded in cycle t + 1 when an obligation is open or a
REF is urgent on it in cycle t and the sequencer is at a boundary, inside a WAIT, or has no
command of the current instruction or SRX step left on that subchannel. This includes a
subchannel whose part of an MRW, MRR or MPC has not started yet. An urgent REF alone does
not yield a quiet wait, unless an obligation is open on either subchannel, and every yield lasts
while a REF is urgent on the subchannel (see below). While it is yielded,
``o_seq_own`` is low and ``o_seq_yield`` is high, and the RFMab of the obligation and the urgent
REFab take the maintenance slot in the maintenance order. The refresh engine drains the rank
first if it has open rows. The subchannel is owned again in the cycle after the last obligation
has closed and the last urgent REF has issued, and the program goes on with the instruction
after the boundary. For example, if an Alert on subchannel B is sampled while a speed-change
program waits between two MRW, the next MRW waits and subchannel B gets its RFMab, while
subchannel A stays owned and idle. If instead rank 0 of subchannel A reaches ``P`` during a
plain WAIT of 4,000 cycles, subchannel A is yielded in the next cycle, its REFab goes out once
the alert quiet time and the timing allow, and the wait goes on counting.

Within a quiesce step that has started, the PREab, REFab and SRE requests are withdrawn while
an obligation is open on their subchannel and come back once it has closed, while PDX and SRX
go on, because the RFMab need awake ranks. A PREab that the issue stage puts in front of an
RFMab does not count for the precharge step, so that step still gives every rank its own PREab.

The sequencer is not pre-empted during a RESET instruction, because no command may reach a
rank whose DRAM reset is held, nor while it is parked before a ``cold_start``. The reset drops every
obligation of its subchannels (see `Alert and the ABO window`_), so no RFMab of an Alert from
before or during the reset reaches the devices while the program has not yet initialized them,
and ``prac.prac_en`` may stay set across a cold restart. The reset also clears the refresh
debt, phases and pending REF of its subchannels (see `Refresh`_), so ``REF_CTRL.enable`` may stay
set across a cold restart too. The refresh phases start again when the hold ends, so the first
urgent REF of a rank comes no earlier than ``P`` tREFI later, and it pre-empts the program like
any urgent REF. The four owned cycles that start with the copy pulse are not pre-empted
either, so an obligation that opens in them waits for their end. No rank is in power-down once the PDX step of a drain has run, so a
pre-emption inside a program needs only RFMab and REFab. Before that step, a rank in power-down
with an open obligation gets PDX first, as in normal operation.

A plain WAIT keeps counting while a pre-emption runs, for RFMab and REFab alike. It spaces only
the program's own commands, and the timing engine already keeps tRFM or tRFC between a
pre-emption command and the next command to its rank. A plain wait therefore ends at its normal
time, and the next instruction starts then or once the pre-emption is over, whichever is later.
An MRW, MRR or MPC instruction waits in addition until the tRFM or tRFC of the pre-emption has
run out on its subchannels. Its first command would otherwise wait out that time on the
maintenance slot, and an Alert sampled meanwhile could not get its RFMab within the window. For
example, at DDR5-3200 an MRW to both ranks that started right after an RFMab to rank 0 would
hold the slot for the 59 cycles of tRFM, while an Alert on rank 1 allows 36 cycles.

A quiet wait is restarted by an RFMab instead. Every command to one of its targets, which can
only be a pre-emption command, starts the wait again with its full length, and a quiet wait does
not end while an obligation is open. The first command after a quiet wait is therefore at least
``wait_cycles`` cycles after the last command to any of its targets. We restart rather than let
the wait complete first, because tZQCAL (1 us) is far longer than any ABO window. For example,
with MPC ZQCal Start to both ranks followed by a quiet WAIT of 480 cycles, an RFMab to rank 0
in cycle 100 of the wait puts the ZQCal Latch at least 580 cycles after the wait began.

An urgent REF does not pre-empt a quiet wait. It is issued at the boundary after the wait,
before the next instruction. A REFab inside the wait would have to restart it like an RFMab,
and the two ranks of a subchannel fall due half a tREFI apart, so a quiet wait on both ranks
would see a REF every half tREFI, or every 0.98 us while the temperature flag is set, which is
less than tZQCAL. Such a wait would never end. Holding the REF back loses no refresh as long
as the quiet wait is shorter than one tREFI at the rate in force (half a tREFI while the
temperature flag can be set), because the instruction before the wait starts only when no REF
is urgent. Every target therefore enters the wait at least one tick below ``P`` and can take
one tick during it.

The RFMab of an Alert restart a quiet wait whose targets include its subchannel, also when the
REF is due on the other subchannel, so Alerts could keep a wait going for longer than a tREFI.
While an obligation is open on either subchannel, a subchannel with an urgent REF is
therefore yielded inside a quiet wait as well, and it stays yielded until no obligation is open
on it and no REF is urgent on an awake rank of it. The urgent REFab goes out in the same
pre-emption as the RFMab and restarts the wait like them. For example, take a quiet wait on both
ranks of both subchannels with PRAC-1. An Alert on subchannel A gives rank 0 of A its RFMab,
which closes the obligation. If rank 0 of A and rank 1 of B became urgent meanwhile, B is
yielded while the obligation is open, and A stays yielded after it has closed, until the REFab
of each rank is on the slots. The wait then starts again from the last of these commands. An
urgent REF is held back only by a part of the wait in which no obligation is open, and no
command restarts the wait then, so that part is shorter than one tREFI.

In timing-safe mode the PRAC manager shows the sequencer each cadence window of a subchannel
from ``TS_SEQ_AHEAD`` = 5 cycles before it presents the first request of the point until the
point's sequence ends. While a window is open on either subchannel, no instruction or quiesce
step starts, and neither does the ownership of a timer wait (a copy decided before the window
ends its owned cycles before the cadence's first request). The timer wait and copy of a speed
change are the exception, because every rank is then in self-refresh, where the cadence issues
nothing, so the copy stays at the cycle given in `Timing set change`_. A started instruction or
step pauses on a subchannel whose window is open, except for its SRX in the two cycles that
`Timing-safe mode`_ gives it. It presents no request there from the cycle
in which the window is seen until a cycle after the window in which the subchannel is ready as
for the start of an MRW (no obligation open, no REF urgent on it and ``o_settled``), so that no
command waits out the tRFM or tRFC of the cadence on the slot. A subchannel the sequencer
owns is yielded in the cycle after it is paused and until the pause ends, also inside a WAIT,
with commands of the instruction left, or during a RESET of the other subchannel. The final SRX
step of a speed change is not yielded while it presents its SRX, and while its SRX waits for a
point it is yielded for an obligation as if no SRX were left. While it is
yielded in timing-safe mode, every PRAC request takes the slot, so the cadence's PREab, RFMab
and REFab go out at their times during a program or a quiesce. A RESET holds its own
subchannels to the end, and the cadence's commands to a subchannel whose pin is low are not
issued, so software enables timing-safe mode after the cold-start program. The cadence's
commands restart a quiet wait like any command to its targets, so in timing-safe mode a quiet
wait must be shorter than the time between two windows, or it never ends. The power sequencer
decides no PDE or SRE while it sees the window, and an SRX only as given in `Timing-safe mode`_
(see `Power states`_).

Self-refresh entry and the clock-change request wait until no obligation is open. SRE and PDE
requests are withdrawn while an obligation is open on their subchannel, the SRE step starts
only as above, and ``o_phy_clk_chg_req`` rises only when no obligation is open and every
rank is quiet. Every rank is then in self-refresh, so no obligation can open before the copy.

Power states
^^^^^^^^^^^^

``o_pwr`` gives the state of every rank (awake, power-down or self-refresh), taken from the PDE,
PDX, SRE and SRX on the slots whoever asked for them, and the register status mirrors it. A
rank in power-down accepts only PDX and a rank in self-refresh only SRX, which the timing
engine enforces. After PDX no command reaches the rank for tXP, and after SRX for tXS.

With ``pd_en`` set, a rank is idle in a cycle when it is awake, has no queued request, has no
wake request from the refresh engine or the PRAC manager, has no open Alert obligation, has no
self-refresh request, its alert quiet time is over, it does not count as due for a REF (debt
above zero or a tick foreseen, see `Power states and timing-safe mode`_) and no timing-safe
window is shown to the sequencer on its subchannel. Once a rank has been idle for
``pd_idle`` consecutive cycles we ask for PDE, so the PDE is on the slots no earlier than
``pd_idle + 1`` cycles after the first idle cycle. The request drains the rank, so open rows
get a PREab first. Since PREab restarts the quiet time, the idle count then starts again. The
request is withdrawn as soon as a request is queued for the rank, a wake request arrives, a
self-refresh request is set or an obligation opens on the subchannel. PDE waits tRDPDEN after
RD, RDA or MRR to the rank, tWRPDEN after WR or WRA, and the alert quiet time.

A rank in power-down gets PDX as soon as a request for it is queued, the refresh engine or the
PRAC manager asks for it (``i_wake``, for a REF or an RFMab), or self-refresh is requested for
it.

Setting ``sr_req[r]`` puts rank r of both subchannels into self-refresh. SRE is requested while
no Alert obligation and no timing-safe window is open on the subchannel. In timing-safe mode an
SRX, also the one that wakes a rank with queued requests in a drain, is issued only in cycles
``P_k - 3`` and ``P_k - 2`` of a point, as `Timing-safe mode`_ gives it. A PDE or SRE is decided three cycles
before it is on the slots, so none is on the slots from cycle ``P_k - TS_LEAD - 2`` to the end
of the point's sequence, and the PDX that the window asks for and those SRX are the only
commands of the power sequencer there. It drains the rank first and waits for the alert
quiet time, tRDPDEN and tWRPDEN like PDE. Clearing the bit gives SRX. Host requests for a rank
in self-refresh wait in the queues until it leaves, so software stops traffic to the rank
first. The refresh engine issues no REF to a rank in self-refresh and counts no tREFI tick for
it, so its refresh debt at SRX is the debt it had at SRE (see Refresh).

Both PDE and SRE requests step aside while any rank of the subchannel has an open obligation,
because a waiting sequencer request would otherwise hold the slot that the RFMab need.

Speed-bin change
^^^^^^^^^^^^^^^^

A ``speed_change`` pulse walks through these steps:

1. The host hold is raised. After four cycles we wait until both subchannels are idle. Ranks in
   power-down or self-refresh that still have queued requests are woken so that the drain ends.
2. Every rank in power-down gets PDX.
3. Every awake rank gets PREab, then every awake rank whose debt is above ``-U`` gets REFab
   (none in timing-safe mode), then every awake rank gets SRE. REFab and SRE wait for the alert quiet time. PREab, REFab
   and SRE are withdrawn while an obligation is open on their subchannel, and no step starts
   while an obligation is open. A rank at the pull-in limit is skipped, because its REFab would
   pull refresh in by ``U + 1``. The skip is decided from the debt of every cycle, so a rank
   that the refresh engine brings to ``-U`` while the step waits is skipped as well.
4. We wait until every timer of both timing engines has run out, every rank is quiet and no
   obligation is open.
5. ``o_phy_clk_chg_req`` of both subchannels rises. Each stays high until its
   ``i_phy_clk_chg_ack`` is seen high and drops in the next cycle. The acknowledge is only
   looked at while its request is high.
6. With both acknowledges seen, we own the slots and pulse ``o_tim_copy``, which copies the
   shadow set into the active set (see Timing set change).
7. Every rank in self-refresh gets SRX, including ranks put there by ``sr_req``. In
   timing-safe mode the SRX go in the cycles given in `Timing-safe mode`_.
8. The program runs from ``speed_entry``. When it ends the hold is released, and ranks with
   ``sr_req`` set go back to self-refresh.

Shadow apply and cold restart
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A ``shadow_apply`` pulse uses the same quiesce point without self-refresh or a clock change.
The host hold is raised, the queues drain, ranks in power-down get PDX and every awake rank gets
PREab. Once every rank is quiet, no obligation is open and no REF is urgent, we own the slots,
wait for the timers, pulse ``o_tim_copy`` and release the hold. Ranks in self-refresh stay
there. The refresh phases and debts carry over the copy, and ticks follow the new ``tREFI``
from cycle c + 1 (see Refresh).

A ``cold_start`` pulse after the first cold start drains the same way, wakes every rank with
PDX or SRX and gives every rank PREab. It then waits until no obligation is open, no REF is
urgent and every rank is quiet, takes the slots, waits for the timers as in a timing set change
and runs the program from ``cold_entry``. A REFab that the refresh engine put on the slots just
before would otherwise keep the first program command to its rank waiting for tRFC, and that
command would hold the maintenance slot against the RFMab of a pre-emption.

DRAM reset
^^^^^^^^^^

Software resets the DRAM either with a RESET instruction of the cold-start program or with the
DRAM_RESET register. Either way no command reaches a subchannel while its ``o_dram_reset_n`` is
low, and the devices must then be initialized again by the program.

The register drives the pin directly only while the sequencer is parked, that is from reset
until the first ``cold_start`` and again after a DRAM reset through the register. There a
write in cycle w sets the pin from cycle w + 1. In normal operation a write that clears a
``reset_n`` bit takes the same route as a cold restart, so queued traffic is not lost:

1. The host hold is raised and the queues drain. Every request already in a queue completes
   normally. The lines of a burst that a port has accepted but not yet handed to the queues
   wait at the hold and are served after the next cold-start program.
2. Ranks in power-down get PDX, ranks in self-refresh get SRX, and every rank gets PREab.
3. Once every rank is quiet, no obligation is open and no REF is urgent, the sequencer takes
   the slots of both subchannels and waits for their timers.
4. The sequencer parks, and from then on the pin of each subchannel follows its register bit.
   ``SEQ_STATUS.busy`` and ``SEQ_STATUS.init_done`` are low while it is parked.

Both subchannels are quiesced and parked, even when only one bit is cleared. A write that
clears a bit while a sequence runs is taken once that sequence has ended, and the route runs
to its end even if software sets the bit again before the pin falls. Nothing is issued while
the sequencer is parked. Host requests are accepted into the queues only after the next
cold-start program has ended, so an AR or AW that is presented in the first cycle with the pin
high waits for that program. A ``cold_start`` pulse while either bit is 0 is rejected.

A read served after the DRAM reset returns what the re-initialized devices hold, which is
undefined until the line is written again, with OKAY unless the decode finds it uncorrectable.
Software that needs its reads before the reset to return the old data stops host traffic and
waits for its responses before writing the register.

A typical recovery writes 0 to ``DRAM_RESET``, waits until ``SEQ_STATUS.init_done`` reads 0,
holds the reset for the device's reset time, writes 0x3 to release it and then pulses
``cold_start``. The program itself then needs no RESET instruction. How long the pin takes to
fall depends on the traffic that is queued at the write, as for a cold restart.

While the pin is low no obligation is kept. The refresh engine holds both subchannels as with
refresh disabled from the park until the sequencer takes the next ``cold_start`` (see
`Refresh`_), so refresh starts with the program however long software waits before the pulse.
An Alert between the release and the end of the cold-start program still opens obligations,
and their RFMab wait for the first boundary of the program. With ``prac.prac_en`` set, software
therefore pulses ``cold_start`` soon after the release, as at bring-up.

Timing set change
^^^^^^^^^^^^^^^^^

No timer of the timing engine carries a value loaded under the old set past the copy. Each
timing engine reports ``o_settled`` when every one of its timers has run out, and the copy is
made only while both are set and the slots are ours.

We take the slots once every rank is quiet, no obligation is open and no awake rank is at its
refresh postponement limit. From then on no Alert can
be caused by our ranks, because no ACT or PRE issues, so holding back RFMab is safe, and refresh
waits. For a speed change this point comes after the clock-change acknowledge. The timers then
run out within the longest constraint in flight (tRFC, tRFM or tXS at most), and ``o_settled``
is read from the third owned cycle on, so nothing issues between the read and the copy. After the
copy pulse in cycle c the active set changes in cycle c + 1, the reload tables in cycle
c + 3 and the issue stage's registered block masks, which correct the commands of the
previous cycle, in cycle c + 4, so the slots stay owned through cycle c + 3. No command is on
the slots from two cycles before the copy to cycle c + 3. Should an obligation open or a REF
become urgent while we wait for the timers, the slots are released for its RFMab or REFab and
the wait starts over.

Every constraint that starts before the copy has therefore ended under the old set, and every
constraint that starts after it is measured with the new set. A device checker applies the new
set to commands from cycle c + 4 on and may drop its history at the copy.

The copy cycle can be told from the ports. In a shadow apply, ``done_event`` is in cycle c + 4,
so ``IRQ_RAW.init_done`` reads one from cycle c + 5 and, with ``IRQ_EN.init_done`` set and the
raw bit clear before, ``o_irq`` rises in cycle c + 5. In a speed-bin change, if the later of
the two acknowledges is first high on ``i_phy_clk_chg_ack`` in cycle k while its request is
high, the copy is in cycle k + 5.
