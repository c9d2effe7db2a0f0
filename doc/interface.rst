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
tWR, tRFC, tRFCsb, tREFSBRD, tRFM, tMRW, tMRD, tMRR, tXP, tXS and tCPDED, each with its value
from the active timing set, and the data bus rules below. A burst holds the data bus for 8 CK,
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
order, so the PHY may deliver a burst early, late or with gaps. For MRR the mode register
value is in bits 7:0 of UI 0.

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
* No further RD, RDA, WR or WRA is issued on that subchannel (row commands may still issue).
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

Only the all-bank busy times postpone the window. If a rank is inside tRFC of a REFab or
inside tRFM of an RFMab at CK ``8R``, its window starts where that busy time ends
(``S = T_REF + tRFC`` or ``S = T_RFM + tRFM``, with ``T_REF`` and ``T_RFM`` the CK of that
command). No command can reach the rank before then. A rank inside tRFCsb of a same-bank refresh
is not postponed: its window and ACT count start at ``8R`` like any other rank.

For every Alert and every rank that is awake at ``8R``, with ``L`` the programmed ACT limit
(0 to 3), ``N`` the programmed RFM count (1, 2 or 4) and ``tABO`` the programmed window:

* At most ``L`` ACTs to the rank are on the slots at CK ``S`` or later before its first RFMab.
* Its first RFMab is on the slots at a CK no later than ``S + tABO``.
* It receives ``N`` RFMab with no ACT to the rank between them.

An Alert that arrives while an obligation is still open reloads the remaining count of every
awake rank to ``N``, and the window of the new Alert applies in full. Any RFMab counts toward an
open obligation, whatever caused it. A rank in self-refresh at ``8R`` is excluded, because the
quiet time below guarantees that it did not alert. A rank in power-down receives PDX first and
then its RFMab, within the same window. An Alert while every rank is in self-refresh is counted
and raises no obligation. Self-refresh entry and the clock-change request wait until no
obligation is open.

The PRAC manager that enforces these rules is not built yet. Until it is, Alerts are
registered but nothing acts on them: no RFMab is issued and ACTs are never held back.

Alert quiet time
~~~~~~~~~~~~~~~~

Each rank has an alert quiet timer, loaded with the programmed tALERT_QUIET at every ACT, PREpb
and PREab to the rank and at the internal precharge start of every RDA and WRA to the rank
(``T + tRTP`` and ``T + CWL + 8 + tWR``). REFab, REFsb, SRE, PDE and the clock-change request
for a rank are issued only once the timer has expired, that is at a CK no earlier than
``Q + tALERT_QUIET`` for the latest load point Q of that rank. Any Alert caused by a rank's own
activity is therefore seen before that rank goes busy or to sleep.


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
     - ``len + 1`` beats of zero data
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
     - ``len + 1`` beats of zero data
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
     - The host write wins. The write-back is dropped if any write to the line was inserted or
       issued since the scrub read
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
slots stay empty until a read or write arrives. ``o_dram_reset_n`` follows its register, and the
DRAM is brought out of reset by software.


Register access
---------------

Software sees the block as 32-bit registers behind the APB4 slave. They hold control and
status, the address map and QoS table, the scheduler and PHY settings, two timing sets and the
interrupt registers, and ranges are reserved for the refresh, PRAC, RAS and init units that
are not built yet. The tables in the next section are generated from the same description as
the register package and the C header.

Every timing field is in CK and holds at least twice its largest DDR5-7600 value for a 32 Gb
device with PRAC timings (tRP of 36 ns is 137 CK, tRC of 52 ns is 198 CK). The set includes
tREFI and the ABO window, so a speed-bin change also changes the window.

The active set drives the controller. It can be written only while every port is disabled,
and software must also wait until no read or write is outstanding, because a new value
applies at once to requests already queued. The shadow set can be written at any time and has
no effect until it is copied into the active set. That copy is made by the power sequencer at
the quiesce point of a speed-bin change, or of a software request to apply the shadow set, so
it is not available until the sequencer is built.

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
most 5 lie between the AR handshake and the RD on the command slots, and at most 4 between the
cycle of the last read UI and the first R beat.

The throughput targets are stated against the bound that the reference model computes from the
programmed timings. How that bound is computed is given in the Verification document, section
Reference model, Throughput bound.


Scheduling
----------

Requests to different lines may issue in any order. Within a batch the scheduler prefers row
hits, and it batches reads and writes by watermark. The rules that bound waiting are:

* A write batch starts when the write queue reaches its high watermark, when writes are queued
  and no reads are, or when a write passes the age cap. It ends at the low watermark, when a
  read passes the age cap, or after ``BATCH.max`` WR commands. After a batch has ended, the
  high watermark starts a new one only once ``BATCH.max`` reads have issued. Either kind of
  batch also gives way when its queue has offered no command for 16 cycles while the other
  queue holds requests.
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
  no other queued request hits the row).


Maintenance
-----------

The refresh engine, the PRAC manager, the RAS logger with its patrol scrubber and the init and
power sequencer are specified here but not built yet. Until they are, the PHY interface carries
only ACT, RD, RDA, WR, WRA and PREpb: no refresh, RFM, mode register, MPC, power-down or
self-refresh command is issued, ``o_phy_clk_chg_req`` is held low and ``i_phy_clk_chg_ack`` is
ignored. ``o_dram_reset_n`` is driven from its register. Alerts are registered and have no
effect. ``i_temp_high`` and ``i_phy_ready`` are only reported in ``STATUS``. ECC errors are
corrected or reported with SLVERR, but nothing is logged or counted.

Refresh
~~~~~~~

Each rank has a tREFI tick, which runs twice as fast while the subchannel temperature flag is
set, and a refresh debt. Each tick adds one to the debt and each REFab, or each complete round
of REFsb over every bank index, subtracts one. The debt ranges from minus the programmed
pull-in limit to the programmed postponement limit and never leaves that range. A REF is
issued opportunistically while the debt is at or below zero and the rank is idle, normally
above zero, and urgently at the limit, in which case the rank is drained and refreshed before
its next ACT.

All-bank or same-bank refresh is chosen by register. With PRAC enabled, same-bank refresh is
used only if tRFCsb plus the drain time fits within the ABO window. Otherwise all-bank refresh
is used and a status bit says so. After an Alert sequence on a rank whose refresh is urgent,
its REF is issued before its next ACT.

Maintenance requests are served in this order: Alert obligations, urgent refresh, then
timing-safe cadence RFMs, RAA RFMs and normal refresh, then opportunistic refresh.

PRAC and RFM
~~~~~~~~~~~~

The Alert obligation is given in `Alert and the ABO window`_. The drain behind it lets an ACT
issue only while the ACT count is below the limit and tRAS plus tRP still fits before the
deadline, and a column command only while its recovery (tRTP, or CWL plus 8 plus tWR) plus tRP
still fits. Every cut-off is taken from the active timing set.

For devices without PRAC, a rolling activation count per bank adds one at every ACT. An RFMab
subtracts the programmed RFM amount from every bank of the rank and a REF subtracts the
programmed refresh amount. A bank that reaches the initial threshold requests an RFMab, and a
bank at the maximum threshold has its ACTs blocked.

Alerts are counted over a programmed interval. When the count passes its threshold, each port
gets a budget of ACTs per interval, and requests of a port that has spent its budget cannot
cause an ACT. Row hits are not affected. The Alert count and the throttle state can raise
interrupts.

Timing-safe mode
~~~~~~~~~~~~~~~~

In timing-safe mode every rank receives ``N`` RFMab at a fixed period. Draining starts a fixed
lead before each cadence point, so the stall has the same start and length whatever the
traffic. Refresh is issued at fixed points of the same schedule, with no postponement and no
pull-in, and each point is placed so that its tRFC ends before the drain of the next cadence
point starts. The CK times of every cadence RFMab and every REF therefore depend only on the
registers and on the time the mode was entered. Alerts are still answered and counted, and
only an Alert obligation being served at a cadence point can move it.

RAS and scrubbing
~~~~~~~~~~~~~~~~~

Each subchannel counts correctable and uncorrectable errors and keeps the first and last error
records (address, syndrome, device and kind). Uncorrectable errors and a correctable-count
threshold raise interrupts. The patrol scrubber reads one line at a time through the read queue
at a programmed interval. A correctable result is written back unless any write to that line
was inserted or issued since the scrub read, and the write-back never merges with a queued
write. An uncorrectable scrub result is logged and not written back.

Init and power
~~~~~~~~~~~~~~

The init sequencer runs a program of up to 64 software-loaded instructions (MRW, MRR into a
capture register, MPC, wait, DRAM reset control and end) from a cold-start entry point and from
a speed-change entry point. It idles ranks into precharge power-down and enters and leaves
self-refresh on request.

A speed-bin change stops host insertion, drains the queues, precharges, refreshes and enters
self-refresh on every rank. It then raises the clock-change request, waits for the acknowledge,
copies the shadow timing set into the active set, leaves self-refresh and runs the
speed-change program. A software request to apply the shadow set under traffic uses the same
quiesce point without self-refresh.
