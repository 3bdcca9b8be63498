Registers
=========

chw_csr is an APB4 slave in the controller clock. Every register is 32 bits wide and word aligned, and byte offsets are given from the start of the block. The C header ``sw/chw_hbmc_regs.h`` carries the same offsets, fields and reset values for software.

The block holds one global group, one group of mode-register shadows per channel at a stride of 0x40, and one group per port at a stride of 0x100, where port p is channel p/2, pseudo channel p%2. Reset values form a legal configuration for the standard timing set at tCK 0.7 ns, so after reset software only has to set INIT_REQ.

Access
------

Every transfer takes one wait state: PREADY is low in the first access cycle and high in the second. The setup phase registers only the block selects and the word offset of PADDR, because PADDR arrives late and the read word is a wide multiplexer. A block select is registered low when PADDR[1:0] is not zero, so a misaligned offset selects no register. The wait state forms the read data, PSLVERR and the write selects from those flops and registers them, and they are driven from flops in the cycle in which PREADY is high. PADDR, PWRITE and PSTRB must therefore hold until the transfer completes, as APB4 requires. PWDATA is taken in the access cycle in which PREADY is high, at whose end a write takes effect. PSTRB selects the bytes a write changes, and a byte that PSTRB leaves out keeps its value, also for the write-one fields.

After a reset, PREADY stays low until the fifth rising edge of ``clk`` after ``rst_n`` rises, one edge after the AXI ports first accept an address (the sixth when ``rst_n`` rises inside the synchronizer's recovery window, as the interface's reset section describes). A transfer whose setup phase lies at or before the third edge therefore completes at the fifth edge. In the late case, one whose setup phase lies at or before the fourth edge completes at the sixth.

PSLVERR is returned for an offset that names no register, an offset that is not word aligned, and the groups of channels and ports that the build does not have (channels 1 to 3 and ports 2 to 7 in the one-channel build). A write that answers PSLVERR changes nothing.

The access column uses these codes:

======  ==========================================================
code    behaviour
======  ==========================================================
RO      read only, writes are ignored
RW      read and write
W1S     write 1 sets the bit, which then stays set until reset
W1P     write 1 gives a one-cycle request, reads return 0
W1C     write 1 clears the bit
WC      a write clears the bytes of the field that PSTRB selects, whatever the data
======  ==========================================================

Fields that the build does not have (the SID selects and SID XOR masks with no SID bits, bits of channels or ports above the build) read 0 and ignore writes.

Identification and control
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 14 16 6 12 44

   * - offset
     - register
     - field
     - access
     - reset
     - meaning
   * - 0x000
     - ID
     - IDENT [31:8], VERSION [7:0]
     - RO
     - 0x43485701
     - block identifier and register map version
   * - 0x004
     - BUILD
     - QUEUE_DEPTH [15:8], SID_BITS [7:4], CHANNELS [3:0]
     - RO
     - build
     - 0x4024 in the large build, 0x2001 in the small one
   * - 0x010
     - CTRL
     - INIT_REQ [0]
     - W1S
     - 0
     - starts initialization of every channel
   * -
     -
     - FILL_EN [1]
     - RW
     - 0
     - write every line of each port's capacity with zeros after initialization
   * -
     -
     - ECC_EN [4]
     - RW
     - 1
     - host ECC on the ECC pins, copied by INIT_REQ and by each UPDATE request
   * - 0x014
     - STATUS
     - INIT_DONE [0], FILL_DONE [1], ARFM_BUSY [2], UPDATE_BUSY [11:8]
     - RO
     - 0
     - FILL_DONE is set once every port has opened after initialization, after its fill when FILL_EN is set and without one when it is not. UPDATE_BUSY has one bit per channel
   * - 0x018
     - UPDATE
     - REQ [3:0]
     - W1P
     - 0
     - copy the shadow timing set, ECC_EN and the channel's MR shadows for channel n and commit them
   * - 0x01C
     - ARFM
     - LEVEL [1:0]
     - RW
     - 0
     - ARFM level, 0 default, 1 to 3 levels A to C
   * -
     -
     - REQ [8]
     - W1P
     - 0
     - change every channel to LEVEL. RAA_EN must have held the bit of the current level since that level took effect (at initialization or by the ARFM change to it), because without it no RAA is counted and the device's counters can still hold earlier ACTs when MR8 is written
   * - 0x020
     - IRQ_STATUS
     - one bit per event class [11:0]
     - W1C
     - 0
     - sticky, set by every event of the class
   * - 0x024
     - IRQ_ENABLE
     - one bit per event class [11:0]
     - RW
     - 0
     - the interrupt output is the OR of IRQ_STATUS and IRQ_ENABLE bit by bit
   * - 0x028
     - MAP_STATUS
     - INVALID [7:0]
     - RO
     - 0
     - one bit per port whose address map is not a permutation

The UPDATE and ARFM requests are passed to reconfiguration as single-cycle pulses. A write to ARFM with REQ set uses the LEVEL value of the same write. An ARFM request written while ARFM_BUSY is set is kept with its level and starts a new change as soon as the running one has committed, so every change writes one level on all channels. A later request replaces the level of one still kept, and ARFM_BUSY stays set until the kept change has committed.

Initialization and updates work from copies of the shadows. INIT_REQ copies the shadow timing set with T_POWER_UP, ECC_EN, every channel's MR shadows and the ARFM level that LEVEL and DEV_ARFM give, as they stand when the write that sets it completes. An UPDATE request copies the shadow timing set, ECC_EN and the MR shadows of each channel it starts, as they stand when its write completes, and that channel's MRS commands, commit and reopen wait use the copy. Shadow writes made after a request therefore wait for the next request. For example, an update of channel 0 requested with T_RCDRD at 20 commits 20 even if T_RCDRD is written to 10 while UPDATE_BUSY is still set. A request for a channel whose UPDATE_BUSY bit is set keeps its own copy and runs as a second update after the first has committed. If the first has not yet started to quiesce the channel, the two are merged and only the later copy is used. UPDATE_BUSY stays set until the last kept request has committed. An update that turns ECC_EN on leaves every line written while it was off without check symbols, and a later read of such a line can come back OKAY with one symbol wrongly corrected, so software must rewrite every line in use after that update and before reading it. An update that turns ECC_EN off needs no rewrite.

A write of LEVEL without REQ changes no channel, and neither does a write of DEV_ARFM. This also holds while initialization runs, because initialization took its level with INIT_REQ, so a new level reaches the channels only through an ARFM request, which waits until INIT_DONE.

Scheduler and refresh
---------------------

.. list-table::
   :header-rows: 1
   :widths: 8 14 22 6 10 40

   * - offset
     - register
     - field
     - access
     - reset
     - meaning
   * - 0x040
     - SCHED0
     - AGE_CAP [7:0]
     - RW
     - 64
     - cycles a request may wait before it is served first
   * -
     -
     - IDLE_CLOSE [15:8]
     - RW
     - 0
     - cycles an open row may stay unused, 0 keeps it open
   * -
     -
     - BG_AWARE [16]
     - RW
     - 1
     - prefer row hits in bank groups that have no request in the column window
   * - 0x044
     - SCHED1
     - WR_HIGH [6:0], WR_LOW [22:16]
     - RW
     - 3/4 and 1/4 of the queue depth
     - write-queue watermarks that start and stop a write batch
   * - 0x050
     - REFRESH
     - PER_BANK [0]
     - RW
     - 0
     - REFpb mode, which refreshes as REFab mode does where T_REFI is at or below the round limit *F* (see T_REFI)
   * -
     -
     - URGENT [7:4]
     - RW
     - 4
     - postponed REFab equivalents at which refresh turns urgent and a channel in power-down wakes to refresh; values above 8 act as 8, and in REFpb mode at or below the round limit values above 7 act as 7
   * -
     -
     - DEV_RFM [8], DEV_ARFM [9]
     - RW
     - 0
     - RFM and ARFM bits of the device's DEVICE_ID
   * -
     -
     - RAA_EN [19:16]
     - RW
     - 0
     - bit n enables RAA counting and RFM scheduling at ARFM level n
   * - 0x054
     - RAASRF
     - [11:0]
     - RW
     - 0xFFF
     - tRAASRF in units of 1024 CK
   * - 0x060 + 4n
     - RAA_LEVELn
     - IMT [7:0], MMT [15:8], DEC [23:16]
     - RW
     - see below
     - RAAIMT, RAAMMT and RAADEC of ARFM level n

The RAA thresholds reset to placeholders (IMT, MMT, DEC of 64, 192, 64 for the default level, then 48, 144, 48, then 32, 96, 32, then 16, 48, 16). RAA counting is off at reset, and the device's own values from its DEVICE_ID must be loaded before RAA_EN is set.

Power states
------------

Each channel's power unit enters power-down after an idle time and self-refresh after a longer one or on request. These registers hold the settings shared by every channel, the requests, the state of each channel and a count of its entries.

.. list-table::
   :header-rows: 1
   :widths: 8 14 22 6 10 40

   * - offset
     - register
     - field
     - access
     - reset
     - meaning
   * - 0x080
     - PWR_IDLE
     - PD [15:0]
     - RW
     - 0
     - idle cycles before power-down, 0 disables it
   * -
     -
     - SR [31:16]
     - RW
     - 0
     - idle time before self-refresh in units of 1024 cycles, 0 disables it
   * - 0x084
     - PWR_CTRL
     - SR_ENTER [3:0]
     - W1P
     - 0
     - one bit per channel, enter self-refresh as soon as the channel is idle
   * -
     -
     - SR_EXIT [11:8]
     - W1P
     - 0
     - one bit per channel, leave self-refresh
   * - 0x088
     - PWR_MIN
     - PD_MIN [7:0]
     - RW
     - 4
     - shortest stay in power-down in cycles
   * -
     -
     - SR_MIN [31:16]
     - RW
     - 16
     - shortest stay in self-refresh in cycles
   * - 0x08C
     - PWR_STATUS
     - STATE of channel n in [2n+1:2n]
     - RO
     - 0
     - 0 active, 1 power-down, 2 self-refresh, 3 leaving power-down or self-refresh
   * - 0x0C0 + 4ch
     - PWR_COUNTch
     - PD_ENTRIES [15:0], SR_ENTRIES [31:16]
     - WC
     - 0
     - PDE and SRE commands granted on channel ch, 16-bit saturating

A write to PWR_CTRL that sets both SR_ENTER and SR_EXIT of one channel passes on only the exit, so that a channel is never asked to enter and leave self-refresh in the same cycle. Like the other W1P fields, the requests reach the channels as single-cycle pulses.

An entry is counted in the cycle after the power unit reports it. A clear in the same cycle as an entry still counts that entry, so a write with PSTRB 0x3 to PWR_COUNT0 in the cycle in which channel 0 enters power-down leaves PD_ENTRIES at 1 and SR_ENTRIES unchanged. PWR_COUNTch of a channel that the build does not have answers PSLVERR.

Training
--------

Training has two parts, WDQS-to-CK alignment per channel and per-group deskew per port. Both run once after initialization when their AT_INIT bit is set, and whenever software requests them. Deskew also repeats every DESKEW_INTERVAL cycles under traffic, in windows of at most DESKEW_LENGTH cycles.

.. list-table::
   :header-rows: 1
   :widths: 8 14 22 6 10 40

   * - offset
     - register
     - field
     - access
     - reset
     - meaning
   * - 0x090
     - DESKEW_INTERVAL
     - [23:0]
     - RW
     - 0
     - cycles from the end of a periodic deskew sweep of a port to the start of its next, 0 disables periodic deskew
   * - 0x094
     - DESKEW_LENGTH
     - [11:0]
     - RW
     - 0x100
     - longest deskew window in cycles. A write takes effect from the next window, and a window under way keeps the value it started with
   * - 0x098
     - DESKEW_GAP
     - [15:0]
     - RW
     - 0x400
     - shortest gap between two deskew windows of one port in cycles. The next window also waits until the port's queue has picked its requests to bank 0 queued before the release. A write takes effect from the next gap, and a gap under way keeps the value of the window before it
   * - 0x09C
     - TRAIN_CTRL
     - WDQS_REQ [3:0]
     - W1P
     - 0
     - one bit per channel, start a WDQS-to-CK alignment
   * -
     -
     - DESKEW_REQ [15:8]
     - W1P
     - 0
     - one bit per port, start a deskew sweep
   * -
     -
     - WDQS_AT_INIT [16], DESKEW_AT_INIT [17]
     - RW
     - 0
     - run the alignment, the deskew sweep or both after initialization
   * - 0x0A0
     - TRAIN_STATUS
     - WDQS_BUSY [3:0]
     - RO
     - 0
     - one bit per channel, alignment running
   * -
     -
     - DESKEW_BUSY [15:8]
     - RO
     - 0
     - one bit per port, deskew sweep running
   * -
     -
     - WDQS_FAIL [23:16]
     - RO
     - 0
     - one bit per port, the last alignment found no Early-to-Late edge
   * -
     -
     - DESKEW_FAIL [31:24]
     - RO
     - 0
     - one bit per port, the last deskew sweep left a group without a code
   * - 0x0A4
     - WDQS_SWEEP
     - LOW [7:0], HIGH [15:8], STEP [23:16]
     - RW
     - 0, 0xFF, 1
     - WDQS delay codes of the alignment sweep
   * - 0x0A8
     - WDQS_FILTER
     - SETTLE [7:0], SAMPLES [15:8]
     - RW
     - 8, 4
     - cycles to wait after each code change, and cycles of DERR counted per code
   * - 0x0AC
     - DESKEW_SWEEP
     - LOW [7:0], HIGH [15:8], STEP [23:16], COARSE [31:24]
     - RW
     - 0, 0xFF, 1, 16
     - group delay codes of the deskew sweep, with the step of its coarse search

The sweeps themselves are described in the specification. The registers only hold their settings and show their state.

PHY delay codes
---------------

The PHY_WDQS, PHY_RD_CODE and PHY_WR_CODE registers of a port drive the port's delay codes on ``phy_delay`` whenever training is not sweeping them. Software can write them at any time, and a training run that succeeds loads them in hardware: an alignment loads PHY_WDQS.CODE of each PC that found its edge, and a deskew sweep loads all six read codes, all six write codes, or both. RUN is never loaded. A group that failed its sweep is loaded with its old code, so it keeps its value.

Between the two, the last writer wins. When a load and a software write of the same port's codes complete in the same cycle (the access cycle of the APB write), the load wins for the codes it loads and the write still changes the other bytes it selects. We chose this order because the trained codes are the newer measurement, and software can always repeat a write. For example, a write of 0x11223344 to PHY_RD_CODE0 with PSTRB 0xF in the same cycle as a read-code load leaves every read code at its trained value. The same write beside a WDQS load changes read codes T0 to T3 as written. A load in the setup cycle or the wait state of the write comes first, and the write then changes only the bytes it selects.

Shadow timing set
-----------------

The timing set is a single shadow that an UPDATE request copies into the chosen channels. Row timings in halves hold RU(2t/tCK), the others are in CK. Each register holds one field at bit 0, and all of them are RW.

========  ===========  ========  =======  =====================================
offset    register     bits      reset    meaning
========  ===========  ========  =======  =====================================
0x100     T_RL         [7:0]     16       read latency
0x104     T_WL         [7:0]     8        write latency
0x108     T_RAS        [8:0]     95       tRAS in halves
0x10C     T_RP         [8:0]     43       tRP in halves
0x110     T_RTP        [8:0]     15       tRTP in halves
0x114     T_WR         [8:0]     46       tWR in halves
0x118     T_RC         [7:0]     69       tRC
0x11C     T_RCDRD      [7:0]     20       tRCDRD
0x120     T_RCDWR      [7:0]     15       tRCDWR
0x124     T_RRD        [7:0]     3        tRRD
0x128     T_FAW        [7:0]     25       tFAW
0x12C     T_CCDS       [7:0]     2        tCCDS
0x130     T_CCDL       [7:0]     4        tCCDL
0x134     T_CCDR       [7:0]     3        tCCDR
0x138     T_WTRS       [7:0]     4        tWTRS
0x13C     T_WTRL       [7:0]     8        tWTRL
0x140     T_RTW        [7:0]     12       tRTW
0x144     T_RREFD      [7:0]     12       tRREFD
0x148     T_RFCAB      [11:0]    372      tRFCab
0x14C     T_RFCPB      [11:0]    172      tRFCpb
0x150     T_MRD        [7:0]     8        tMRD
0x154     T_MOD        [7:0]     16       tMOD
0x158     T_RDMRS      [7:0]     12       tRDMRS
0x15C     T_XP         [7:0]     10       tXP
0x160     T_XS         [11:0]    382      tXS
0x164     T_REFI       [13:0]    5571     tREFI, at least *L* (see below)
0x168     T_AP_RTP     [7:0]     8        RTP for auto-precharge (MR6)
0x16C     T_AP_WR      [7:0]     23       WR for auto-precharge (MR3)
0x170     T_AP_RAS     [7:0]     48       RAS for auto-precharge (MR4)
0x174     T_BG_SEL     [3:0]     0xE      BA bit of bank-group bit 0 in [1:0], of bit 1 in [3:2]
0x178     T_POWER_UP   [19:0]    200      cycles from the RESET_n release to the first MRS
========  ===========  ========  =======  =====================================

T_REFI must be at least the REFab latency *L*, and in REFpb mode REFpb rounds are sent only where it is above the round limit *F*. The specification gives both under Refresh and refresh management, as sums over the live timing set and with their values for the reset set. The registers accept a T_REFI below *L*, but the refresh limits and the progress of queued requests are then not guaranteed.

T_POWER_UP is not part of the set that an UPDATE commits. Initialization takes it when software sets INIT_REQ, so it must be written before that. The first MRS of each channel then goes out no earlier than T_POWER_UP cycles after ``phy_reset_n`` rises.

At a commit, RL, WL and the three auto-precharge values are taken from MR2, MR1, MR3, MR4 and MR6 of the channel in place of T_RL, T_WL and T_AP_*, so that the controller and the device always use the same latencies. The T_RL, T_WL and T_AP_* registers are kept as plain storage.

Mode-register shadows
---------------------

Channel ch has MR0 to MR15 at 0x400 + 0x40 ch + 4n, each RW in bits [7:0]. They reset to MR1 = 8, MR2 = 16, MR3 = 23, MR4 = 48, MR6 = 8 and zero elsewhere. Initialization writes all of them. An update writes, with MRS, only the copied values of its channel that differ from the values last written, so an update that changes no MR issues no MRS and only commits the timing set. RL in MR2 and WL in MR1 must lie in the range given under `Illegal configuration`_. The ARFM level (OP[5:4]) and WDQS2CK (OP3) bits of MR8 are set by reconfiguration and training, so the shadow's copy of them is ignored. WDQS2CK is MR8 OP3 as the HBM3 operations chapter gives it in the section on WDQS-to-CK alignment training.

Address map, per port
---------------------

A write to a port's map registers applies to the requests that the port accepts after the cycle in which the write's PREADY is high. A request accepted in that cycle or earlier keeps the old mapping, so software changes a map only while its port is idle.

Each bit of the DRAM line address takes the line-address bit that its select names. DRAM line-address bits are numbered from the column pair up: CP0 to CP3 are bits 0 to 3, BA0 to BA3 bits 4 to 7, SID0 and SID1 bits 8 and 9, RA0 to RA14 bits 10 to 24. These positions are the same in every build. A SID bit that the build lacks has no select and reads 0 wherever a DRAM line address is reported, as in ERR_LAST. The port's own line address, from which the selects take their bits, has 23 + SID_BITS bits.

.. list-table::
   :header-rows: 1
   :widths: 10 14 22 6 14 34

   * - offset
     - register
     - field
     - access
     - reset
     - meaning
   * - 0x00 + 4n
     - MAP_SELn (n = 0 to 6)
     - selects of DRAM bits 4n to 4n+3 in bytes 0 to 3, each [4:0]
     - RW
     - default map
     - line-address bit feeding each DRAM line-address bit
   * - 0x20 + 4b
     - MAP_XORb (b = 0 to 5)
     - [14:0]
     - RW
     - 0
     - row bits whose parity is XORed into bank bit b (BA0 to BA3, then SID0, SID1)
   * - 0x38
     - MAP_CAPACITY
     - [25:0]
     - RW
     - 2^(23 + SID_BITS)
     - lines the port owns, higher line addresses answer DECERR
   * - 0x3C
     - MAP_TRAIN
     - ROW [14:0], EN [31]
     - RW
     - 0
     - row reserved for deskew patterns. Host accesses to this row of every bank and SID of the port answer DECERR
   * - 0x40
     - PHY_WDQS
     - CODE [7:0], RUN [10:8]
     - RW
     - 0
     - WDQS delay code and WDQS free-run enable per CK of the frame, CODE loaded by training
   * - 0x44, 0x48
     - PHY_RD_CODE0, 1
     - group g in byte g%4
     - RW
     - 0
     - read delay codes of groups T0 to T5, loaded by training
   * - 0x4C, 0x50
     - PHY_WR_CODE0, 1
     - group g in byte g%4
     - RW
     - 0
     - write delay codes of groups T0 to T5, loaded by training

Each port registers its map, so a map written over APB applies to the bursts that the port splits from the second cycle after the access phase of the write.

The default map puts the line address in this order, lowest bit first: BA2, BA3, CP0 to CP3, BA0, BA1, the SID bits, RA0 to RA14. In the large build MAP_SEL0 to MAP_SEL6 therefore reset to 0x05040302, 0x01000706, 0x0B0A0908, 0x0F0E0D0C, 0x13121110, 0x17161514 and 0x18.

Error logs and interrupts
-------------------------

Every event class has a 16-bit saturating counter and a LAST register that records the source and detail of the most recent event. When several sources report the same class in one cycle, the counter adds all of them and LAST keeps the lowest-numbered source. Classes 0 to 5 are counted in read bursts. Each 32-byte burst that shows the condition is one event, so a 64-byte line read with one failed pin adds 2 to ERR_COUNT0 under any traffic. A narrow read reads its line once per beat, so each beat counts the bursts it reads. Class 10 counts one event per AXI burst, read or write, that has a DECERR line. Each event also sets the class's bit in IRQ_STATUS. An event reported in cycle t is seen in the counter, LAST and IRQ_STATUS from cycle t+2. The interrupt output is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE, and it changes in the same cycle as the status or enable bit that causes the change. An event in the same cycle as a write that clears its status bit or its counter is not lost.

=====  =================  ===================  ==========================================
class  name               LAST source [30:28]  LAST detail [27:0]
=====  =================  ===================  ==========================================
0      ECC_CORR           port                 DRAM line address [24:0]
1      ECC_UNCORR         port                 DRAM line address
2      RMW_UNCORR         port                 DRAM line address
3      DPAR               port                 DRAM line address
4      DBI                port                 DRAM line address
5      SEV                port                 SEV code [26:25], DRAM line address
6      AERR               channel              AERR per CK [2:0]
7      DERR               port                 DERR per CK [2:0]
8      TRAIN_FAIL         channel              GROUPS [13:8], KIND [2:1], PC [0]
9      ILLEGAL_CFG        0, port or channel   1 ARFM level, 2 address map, 3 latency
10     DECERR             port                 0
11     REFRESH_ALARM      channel              PC [1:0]
=====  =================  ===================  ==========================================

ERR_COUNT of class c is at 0x200 + 8c (WC, bits [15:0]) and ERR_LAST at 0x204 + 8c (RO). Both reset to 0. A write clears only the counter bytes that PSTRB selects, so a write with PSTRB 0x1 to a count of 0x0123 leaves 0x0100. DERR is not logged during a WDQS-to-CK alignment, where it carries the phase detector, nor for frames sent on the sweep codes of a deskew window, where a write off its eye is expected to fail DPAR.

A training failure is reported per PC. KIND is 1 for a WDQS-to-CK alignment, 2 for the write sweep and 3 for the read sweep of a deskew, and GROUPS has bit g set for each group Tg that failed (0 for an alignment). The reports of the ports are taken in port order, so when both PCs of a channel fail in one cycle, the count rises by 2 and LAST holds PC 0. For example, a failed write sweep of groups T0, T2 and T5 on port 7 (channel 3, PC 1) reads 0x30002505 in LAST.

Illegal configuration
---------------------

Three settings are refused or reported in class 9. A device whose DEV_ARFM bit is 0 knows only ARFM level 0 (HBM3 operations chapter, Table 37). While DEV_ARFM is 0 the level passed to reconfiguration is 0, whatever LEVEL holds. An ARFM request for another level is then dropped and logged with detail 1. An INIT_REQ write while LEVEL holds another level is logged with detail 1 as well, and initialization runs at level 0. The address map of a port is checked when software sets INIT_REQ or sets a bit of UPDATE. A map is illegal when two DRAM line-address bits select the same line-address bit, or a select is at or above the build's line-address width. The check takes up to 12 cycles, reports each illegal port once per request, and does not stop the request. The ports are checked one per cycle in turn, so in the large build a request can come while an earlier one still waits for some ports. Each port keeps up to 7 waiting requests and checks them one per visit, 8 cycles apart, so a report comes within 12 cycles plus 8 for each earlier request still waiting on its port, and within 60 cycles at most. A run of up to 10 requests as close as APB allows is reported in full. A request that finds 7 requests already waiting on a port gets no report of its own for that port. The check reports one port per cycle while APB can bring a request every third cycle, so no count could keep up with an endless run. MAP_STATUS shows the result of the check at any time, so software can read it before starting initialization.

The data paths follow a read latency (MR2 OP[7:0]) of 4 to 63 and a write latency (MR1 OP[4:0]) of 4 to 31. The MR1 and MR2 shadows are checked as they stand in the access cycle of each write that sets INIT_REQ or a bit of UPDATE.

* A write that sets INIT_REQ while the MR1 or MR2 shadow of any channel is out of range is dropped and leaves INIT_REQ as it was, so before initialization INIT_REQ stays 0, initialization does not start and INIT_DONE stays low. One event is logged with detail 3 and the lowest such channel as source.
* A write of UPDATE does not start the update of a chosen channel whose MR1 or MR2 shadow is out of range, so an idle channel's UPDATE_BUSY bit stays low, and a busy channel keeps no copy of the refused request. The other channels of the same write start as usual. Each refused channel is logged with detail 3 and the channel as source, so a write that refuses channels 1 and 3 adds 2 to the count and leaves source 1 in LAST.

The ARFM level and address map checks of the same write are made as usual. Events of the three checks that meet in one cycle are all counted, and LAST then keeps the ARFM level first, then the address map, then the latency of the lowest channel. For example, a write of 0x41 to MR2 of channel 0 (RL 65) followed by a write that sets INIT_REQ reads 1 in ERR_COUNT9 and 0x00000003 in ERR_LAST9.
