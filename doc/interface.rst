Chippewa-HBMC interface
=======================

This page is what a user of the block sees: its ports, the PHY frame it drives,
the command and timing rules that every command on the pins obeys, what a reset
does, and what happens when requests meet on one address or resource. The
register map is on its own page (:doc:`registers`). Every number a testbench
needs is given here once.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
     - Meaning
   * - ``NUM_CHANNELS``
     - 4
     - 1
     - HBM3 channels, each with two pseudo channels (PCs)
   * - ``SID_BITS``
     - 2
     - 0
     - stack ID bits, banks per PC = 16 << ``SID_BITS``
   * - ``QUEUE_DEPTH``
     - 64
     - 32
     - read queue, write queue, reorder buffer rows and write buffer rows per PC

There are ``2 * NUM_CHANNELS`` AXI ports. Port *p* serves channel *p/2*, PC *p%2*,
and owns that PC's memory only, so there is no ordering between ports.

Ports
-----

The types are in ``rtl/pkg/chw_pkg.sv``. Per-port signals are unpacked arrays
indexed by port, per-channel signals by channel.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width or type
     - Meaning
   * - ``clk``
     - in
     - 1
     - controller clock, 480 MHz, also the APB clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released through a synchronizer
   * - ``s_axi_aw``, ``s_axi_awvalid``, ``s_axi_awready``
     - in, in, out
     - ``axi_ax_t`` per port
     - AXI4 write address
   * - ``s_axi_w``, ``s_axi_wvalid``, ``s_axi_wready``
     - in, in, out
     - ``axi_w_t`` per port (512 data bits, 64 strobes, last)
     - AXI4 write data
   * - ``s_axi_b``, ``s_axi_bvalid``, ``s_axi_bready``
     - out, out, in
     - ``axi_b_t`` per port
     - AXI4 write response
   * - ``s_axi_ar``, ``s_axi_arvalid``, ``s_axi_arready``
     - in, in, out
     - ``axi_ax_t`` per port
     - AXI4 read address
   * - ``s_axi_r``, ``s_axi_rvalid``, ``s_axi_rready``
     - out, out, in
     - ``axi_r_t`` per port, ``user`` = poison
     - AXI4 read data
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 16, 32, 4, 3
     - APB4 request
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of enabled sticky status bits
   * - ``phy_cmd``
     - out
     - ``phy_cmd_t`` per channel
     - six row half-slots with ARFU and APAR, three column slots
   * - ``phy_wr``
     - out
     - ``phy_wr_t`` per port
     - 12 UI of DQ, DBI, ECC and DPAR with a valid per UI
   * - ``phy_rd_en``
     - out
     - 12 per port
     - read enable per UI
   * - ``phy_rd``
     - in
     - ``phy_rd_t`` per port
     - 12 UI of DQ, DBI, ECC, SEV and DPAR with a valid per UI
   * - ``phy_aerr``
     - in
     - 3 per channel
     - AERR sampled per CK
   * - ``phy_derr``
     - in
     - 3 per port
     - DERR of the PC per CK
   * - ``phy_delay``
     - out
     - ``phy_delay_t`` per port
     - WDQS code, read and write codes of groups T0 to T5, WDQS free-run per CK
   * - ``phy_reset_n``
     - out
     - 1 per channel
     - DRAM RESET_n

AXI4 ports accept every burst type (INCR up to 256 beats, WRAP, FIXED), every
size up to 64 bytes and any strobes. AxCACHE, AxPROT and AxQOS are accepted and
ignored. AxLOCK selects an exclusive access.

PHY frame
---------

Controller cycle *n* carries CK 3\ *n*, 3\ *n*\ +1 and 3\ *n*\ +2. Time inside the
controller is counted in halves of a CK, six per cycle. Row half-slot *h*
(0 to 5) is the edge at CK 3\ *n* + *h*/2, a rising edge for even *h*. Column slot
*c* (0 to 2) is CK 3\ *n* + *c* and carries ``C[7:0]`` on its rising edge
(``col[c][0]``) and falling edge (``col[c][1]``). Data UI *u* (0 to 11) lies in
CK 3\ *n* + *u*/4.

Commands, write data and read enables leave the controller in this one frame,
and the PHY delays them all by the same amount. A RD or WR in column slot *c* of
frame cycle *m* has its burst at CK 3\ *m* + *c* + RL (or WL), which is UI
4((*c* + RL) mod 3) of cycle *m* + (*c* + RL)/3. A burst is 8 UI long and may cross
into the next cycle. Read data returns on ``phy_rd`` with per-UI valids two cycles
after the read enables of the same UI (the PHY's fixed read latency, which the
testbench's PHY model also uses).

APAR is even parity, one bit per half-slot, over ``R[9:0]``, ARFU and the C edge of
that half (rising edge of column slot *h*/2 for even *h*, falling edge for odd
*h*). It is driven on every half-slot, NOPs included, whether or not CA parity
is enabled in MR0. ARFU is driven 0.

Command encodings
-----------------

The encodings follow the row and column truth tables of the HBM3 operations
chapter (Tables 30 and 31); where a translated pin table disagrees with a truth
table, the truth table is followed. Pins shown as valid (V) are driven 0.

Table 30 gives RNOP and PDX/SRX the same pins (H H H H on R0 to R3), and the
device tells them apart by its power state. While the device is in power-down
or self-refresh, the controller therefore drives H H H L on every row
half-slot, so that the first H H H H the device sees is the exit.

.. list-table:: Row commands (``R0`` first)
   :header-rows: 1

   * - Command
     - Edge
     - R0 R1 R2
     - R3
     - R4 R5
     - R6 to R9
   * - RNOP
     - any
     - H H H
     - H
     - V
     - V
   * - ACT, first part
     - rising
     - L H H
     - PC
     - SID0 SID1
     - BA0 to BA3
   * - ACT, second part
     - falling
     - H H RA8
     - RA9
     - RA10 RA11
     - RA12 RA13 RA14 V
   * - ACT, third part
     - rising
     - H H RA0
     - RA1
     - RA2 RA3
     - RA4 to RA7
   * - PREpb
     - either
     - H L L
     - PC
     - SID0 SID1
     - BA0 to BA3
   * - PREab
     - either
     - H L H
     - PC
     - V
     - V
   * - REFpb
     - rising
     - L L L
     - PC
     - SID0 SID1
     - BA0 to BA3
   * - REFab
     - rising
     - H H L
     - PC
     - V
     - V V L V (R8 = L)
   * - RFMpb
     - rising
     - L L H
     - PC
     - SID0 SID1
     - BA0 to BA3
   * - RFMab
     - rising
     - H H L
     - PC
     - V
     - V V H V (R8 = H)
   * - PDE, SRE
     - both edges of one CK
     - L H L
     - H (PDE), L (SRE)
     - V
     - V
   * - PDX, SRX
     - rising
     - H H H
     - H
     - V
     - V

.. list-table:: Column commands (``C0`` first)
   :header-rows: 1

   * - Command
     - Rising edge C0 to C7
     - Falling edge C0 to C7
   * - CNOP
     - H H H V V V V V
     - V
   * - RD, RDA
     - H L H AP PC SID0 SID1 BA0 (AP = C3, H for RDA)
     - BA1 BA2 BA3 CA0 CA1 CA2 CA3 CA4
   * - WR, WRA
     - H L L AP PC SID0 SID1 BA0
     - BA1 BA2 BA3 CA0 CA1 CA2 CA3 CA4
   * - MRS
     - L L L MA4 OP5 OP6 OP7 MA0
     - MA1 MA2 MA3 OP0 OP1 OP2 OP3 OP4

Command timing
--------------

An ACT takes three half-slots: its first part on a rising edge, its second part
on the following falling edge and its third part on the next rising edge. "ACT
at T" names the CK of that last rising edge, where the device starts the
activation, and every timing into or out of an ACT counts from it. Nothing else
overlaps an ACT. The falling edge T + 0.5 after an ACT carries RNOP or a
precharge that Table 32 allows.

Row commands other than PREpb and PREab start on rising edges. A falling-edge
precharge beside a rising-edge command of the same CK follows Table 32 of the
HBM3 operations chapter:

.. list-table::
   :header-rows: 1

   * - Rising-edge command
     - Same PC, other bank
     - Other PC, any bank
   * - RNOP
     - PREpb, PREab
     - PREpb, PREab
   * - ACT, PREpb, REFpb, RFMpb
     - PREpb
     - PREpb, PREab
   * - PREab, REFab, RFMab
     - none
     - PREpb, PREab
   * - PDE, SRE, PDX, SRX
     - none
     - none

The chapter lets two precharges go in one CK, one on each edge, subject to
tPPD, and gives no value for tPPD. The controller has no tPPD timer: it takes
the pairings above as the rule, so one precharge may follow another by half a
CK. A device whose tPPD is longer than half a CK is not supported.

The registers hold tRAS, tRTP, tWR and tRP in halves, rounded as RU(2t/tCK),
which is the rounding rule of the HBM3 operations chapter for these four
parameters. All other timings are in CK. A command that may only start on a
rising edge and whose timer ends on a falling edge waits for the next rising
edge. For example, with tRP 15 ns at tCK 0.7 ns (43 halves, 21.5 CK) an ACT after a
PRE at T0 or at T0.5 is at T22, and with tRAS 33 ns (95 halves) an ACT at T0
allows a PRE at T47.5.

.. list-table::
   :header-rows: 1

   * - Parameter
     - From
     - To
     - Scope
   * - tRAS (halves)
     - ACT
     - PRE
     - same bank
   * - tRTP (halves)
     - RD
     - PRE
     - same bank
   * - tWR (halves)
     - WR + (WL + 2) CK
     - PRE
     - same bank
   * - tRP (halves)
     - PRE
     - ACT, REF, RFM, MRS
     - the precharged bank (all banks for PREab)
   * - tRC
     - ACT
     - ACT
     - same bank
   * - tRCDRD, tRCDWR
     - ACT
     - RD, WR
     - same bank
   * - tRRD
     - ACT
     - ACT or REFpb
     - same PC, any bank
   * - tFAW
     - at most four ACT in any tFAW window
     - a fifth ACT at first + tFAW or later
     - same PC
   * - tCCDS, tCCDL
     - RD or WR
     - RD or WR of the same kind
     - same PC, other or same bank group
   * - tCCDR
     - RD
     - RD
     - same PC, other SID
   * - tWTRS, tWTRL
     - WR + (WL + 2) CK
     - RD
     - same PC, other or same bank group
   * - tRTW
     - RD
     - WR
     - same PC
   * - tRREFD
     - REFpb or RFMpb
     - ACT, REFpb or RFMpb
     - either PC of the channel (Table 35)
   * - tRFCab
     - REFab or RFMab
     - ACT, REF or RFM
     - same PC
   * - tRFCpb
     - REFpb or RFMpb
     - ACT, REFpb or RFMpb
     - same bank; after the REFpb that completes a SID round, any REFpb or RFM of the PC
   * - tMRD
     - MRS
     - MRS
     - channel
   * - tMOD
     - MRS
     - any other command
     - channel
   * - tRDMRS
     - RD
     - MRS
     - channel
   * - tXP, tXS
     - PDX, SRX
     - any command other than NOP
     - channel

The bank group of a bank is formed by the two BA bits that ``BANK_GROUP`` selects
(default BA3 and BA2). MRS has no PC bit and needs every bank of both PCs
precharged. A REF or RFM needs CNOP in the column slot of its CK unless that
slot belongs to the other PC. Column slots are owned statically: PC0 uses
column slots on even CK and PC1 on odd CK.

Auto-precharge closes the bank at max(RD + RTP, ACT + RAS) after RDA, or at
max(WR + WL + 2 + WR, ACT + RAS) after WRA, in CK from the MR6, MR3 and MR4 fields,
always on a rising edge, and is followed by tRP.

The standard timing set for tCK 0.7 ns is the reset value of the registers:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Parameter
     - Value
   * - RL, WL
     - 16, 8 CK
     - tRAS, tRP
     - 95, 43 halves (33 ns, 15 ns)
   * - tRTP, tWR
     - 15, 46 halves (5 ns, 16 ns)
     - tRC
     - 69 CK
   * - tRCDRD, tRCDWR
     - 20, 15 CK
     - tRRD, tFAW
     - 3, 25 CK
   * - tCCDS, tCCDL, tCCDR
     - 2, 4, 3 CK
     - tWTRS, tWTRL
     - 4, 8 CK
   * - tRTW
     - 12 CK
     - tRREFD
     - 12 CK
   * - tRFCab, tRFCpb
     - 372, 172 CK
     - tMRD, tMOD, tRDMRS
     - 8, 16, 12 CK
   * - tXP, tXS
     - 10, 382 CK
     - tREFI
     - 5571 CK (3.9 us)
   * - MR6 RTP, MR3 WR, MR4 RAS
     - 8, 23, 48 CK
     - bank group
     - BA3, BA2

Refresh obligations
-------------------

Every SID of a PC owes one REFab equivalent per tREFI, counted in the CK that
the device spends outside self-refresh and starting when refresh is enabled
after initialization. Refresh is enabled when the initialization commits its
timing set, which is the cycle after tMOD has passed from the grant of the last
MRS of the initialization. It counts from cycle g + 2 + ceil((tMOD - 4) / 3),
where g is the cycle in which that MRS is granted (g + 6 with the standard
set), provided the data path is idle by then, as it is at initialization. A
REFab pays one for every SID of its PC, and a REFpb pays for its SID only with
the REFpb that completes the round of 16 banks. No SID ever has more than 8
postponed or 8 pulled in, and at most 9 are paid for a SID in any rolling
tREFI. REFpb mode sends REFpb rounds only where tREFI is above the round limit
*F* that the specification gives under Refresh and refresh management, and at
or below it every tREFI is paid with a REFab, as in REFab mode but urgent from
7 postponed at the latest. Above the limit a REFab also appears on the pins
whenever a SID falls 7 tREFI behind, and in the catch-up after power-down or
self-refresh. On a device that ignores RFM
at the current ARFM level, a bank at RAAMMT is relieved by REF alone. While
every SID of its PC can pay for a REFab, pulled in if need be, every bank of
the PC is closed and the REFab appears on the pins. While some SID cannot pay
(8 pulled in, or 9 in its rolling tREFI), only ACT to the bank at RAAMMT waits,
and the other banks serve requests as usual. A row that an ACT opened gets its
first RD or WR before such a relief, or an RFMpb of its bank, closes it, unless
a refresh obligation needs the bank first (REFab urgency, the REFpb fallback or
urgent rounds, a wake payment or the hold before a reconfiguration). A REFab
that such an obligation brings then also relieves the bank.

A committed tREFI takes effect in the cycle of the commit and keeps the CK
counted since the last charge. If that count is below the new tREFI, the next
charge comes when it reaches the new value and the later ones every new tREFI.
If it is at or above the new tREFI, one charge is made in the cycle of the
commit and the count restarts from zero, so a commit never charges twice. In
self-refresh that charge comes in the first cycle after SRX. A payment
leaves the rolling window once it is one tREFI old, with the tREFI in force
at each moment, and a rise does not bring it back. The following examples
start 4,000 CK after a charge at tREFI 5,571 CK:

.. list-table::
   :header-rows: 1

   * - Change
     - Charges
   * - tREFI to 1,500 CK
     - one in the cycle of the commit, then every 1,500 CK
   * - tREFI to 4,500 CK
     - 500 CK after the commit, then every 4,500 CK
   * - tREFI to 8,000 CK
     - 4,000 CK after the commit, then every 8,000 CK

The limits above hold for every tREFI of at least the REFab latency *L* that
the specification gives in the same section, in both modes and across
any change between such values, and at every such tREFI a queued request is
picked within the wait that the specification gives. An update that starts
while a SID of a PC is at 7 postponed waits until a REFab, sent in either mode,
brings that SID to 6, and no SID leaves an update above 7. A tREFI below that
latency is accepted, but the limits are not guaranteed. A charge past 8
postponed or a tenth payment in one tREFI then sets REFRESH_ALARM for the PC.
Below tRFCab a REFab takes longer than a tREFI, so the debt never falls below 7
and an update of the channel, also one that would raise tREFI, never starts.
Only a reset recovers from such a setting.

Data on the pins
----------------

A 32 B burst is 8 UI of 32 DQ. Byte *b* of the burst is in UI *b*/4 on
``DQ[8(b mod 4)+7 : 8(b mod 4)]``. A 64 B line is two bursts: half 0 (bytes 0 to 31,
CA0 = 0) and half 1 (bytes 32 to 63, CA0 = 1).

Host ECC is RS(34,32) over GF(2^8) with the primitive polynomial 0x11d,
generator 2 and first consecutive root 0. Each pin carries one symbol per burst:
bit *u* of the symbol of pin *j* is that pin in UI *u*. Pins 0 to 31 are DQ and form
the message in order, ECC0 and ECC1 are the two check symbols. A single failed
pin is corrected, anything else that gives a nonzero syndrome is uncorrectable
and is returned poisoned. With ECC disabled the ECC pins are driven 0 and not
checked.

DBIac applies per byte lane and direction when enabled in MR0. The lane is
inverted when more than four of its bits change against the previous UI on the
bus, or exactly four change and the previous DBI was 1. The state is the last
UI driven in that direction. It is cleared by RESET_n, and for reads also by an
MRS, by the first read after a write and by self-refresh exit. The ECC pins and
DPAR are not DBI-coded. DPAR, when enabled in MR0, is even parity per UI over
DQ, DBI and ECC as driven.

Mode register fields used by the controller: MR0 OP0 read DBIac, OP1 write
DBIac, OP4 read DPAR, OP5 write DPAR, OP6 CA parity; MR1 OP[4:0] WL; MR2 OP[7:0]
RL; MR3 OP[7:0] WR; MR4 OP[7:0] RAS; MR6 OP[3:0] RTP; MR8 OP3 WDQS2CK and
OP[5:4] ARFM level.

Reset
-----

There is one clock domain. While ``rst_n`` is low, every ready and valid output
is low, ``phy_reset_n`` is low, the command bus carries RNOP and CNOP with valid
parity, and every register returns to its reset value. A reset drops every
queued and in-flight transaction; a master must not expect a response to a
request that was outstanding when reset was asserted. The release passes a
two-stage synchronizer and the AXI readies come from registers, so the first
rising edge of ``clk`` at which an AXI port can accept an address is the fourth
after ``rst_n`` rises, or the fifth when ``rst_n`` rises inside the
synchronizer's recovery window before the first. At the second edge the logic
behind the ports is still in reset. Write data is taken only after its
address.

From that edge on the AXI ports accept requests. Requests wait in the port or
the queues until initialization (one write of the control register) has brought
the channel up, and, when the initialization fill is enabled, until the fill
has written every line of the configured capacity. APB transfers can start in
the first cycle after the release, and each takes one wait state, so the first
PREADY comes one edge after the first edge at which an AXI port can accept an
address. Initialization raises ``phy_reset_n`` and sends the first MRS of each
channel no earlier than T_POWER_UP cycles later.

Training at the ports
---------------------

Outside training, ``phy_delay`` carries the code registers of each port
(PHY_WDQS, PHY_RD_CODE0 and 1, PHY_WR_CODE0 and 1) one cycle after they change,
with ``wdqs_run`` from PHY_WDQS.RUN. A WDQS-to-CK alignment drives
``wdqs_run`` 3'b111 and its sweep codes on both ports of the channel, and a
deskew window drives the sweep's read and write codes of its port only. A
successful sweep loads the new codes into the registers, so software reads
back what the PHY gets.

A deskew window uses bank 0 (SID 0, BA 0) of its PC at row MAP_TRAIN.ROW and
overwrites columns 0 and 1 of that row. Host accesses to row MAP_TRAIN.ROW of
every bank and SID of the port answer DECERR and never reach the DRAM, so no
host data is lost.

Training changes the latency that traffic sees, never its data or order:

* During a deskew window its port picks no request and issues no command of
  its own, while AXI keeps accepting requests until the queues fill. The other
  PC of the channel is not affected. A window holds the port for at most
  DESKEW_LENGTH cycles (about 40 cycles on average at RL 16 and WL 8 in the
  training unit test, up to about 164 when a refresh falls inside it), and two
  windows of one port are at least DESKEW_GAP cycles apart. A window also
  waits until the port's requests to bank 0 (SID 0, BA 0) that were queued
  under the last hold have been picked, so each such request waits for at
  most one window. Both waits are bounded in the specification (Deskew
  windows). A sweep runs with read and write DBI in any setting, and each
  direction with DBI on takes twice the windows of its sweep.
* A WDQS-to-CK alignment stalls the whole channel like an update, for about
  steps x (SETTLE + SAMPLES + 2) cycles plus two MR8 sequences, which is up to
  about 3,600 cycles with the reset values.
* With training at initialization enabled, each channel opens its ports once
  its own training has reported, and INIT_DONE rises when every channel has
  opened.

Power states at the ports
-------------------------

A channel in power-down or self-refresh keeps accepting AXI requests. The first
valid on AR, AW or W of either of its ports wakes it, and the request is served
once the exit time has passed. While the device is in either state the command
bus carries RNOP and CNOP with valid parity, and after PDX or SRX it carries the
same NOPs through tXP or tXS. The table gives the latency of a single read from
its AR handshake to its first R beat at RL 16 with the standard timing set.
The power-state rows were measured in both builds by the top-level tests
``top_pwr_down_*``, ``top_pwr_self_refresh_*`` and ``top_pwr_sr_idle_*``
(``make test TESTS=top_pwr``), and the page-hit row by ``top_latency_*``. No
test of this revision prints the bank-closed figure. The refresh-wake rows
were measured in both builds and both refresh modes by ``top_refresh_wake_*``
(``make test TESTS=top_refresh_wake``), at URGENT 8 and tREFI 1,500 CK with the
largest debt that the batching allows (7 tREFI in REFab mode and 6 in REFpb
mode, where the fallback at 7 wakes the channel first). One read arrives 40
cycles before the charge that would wake the channel, and the other in the
cycle in which the channel leaves power-down for that charge.

.. list-table::
   :header-rows: 1

   * - Channel state when AR arrives
     - Cycles
   * - active, page hit
     - 17
   * - active, bank closed
     - 25
   * - power-down
     - 30
   * - power-down, 40 cycles before a refresh wake
     - 30
   * - power-down, arriving with a refresh wake
     - 146
   * - self-refresh (tXS 382 CK)
     - 154

The exit latency is bounded by the minimum stay (PWR_MIN) plus tXP or tXS plus
the activate and read latency of a closed bank. A request that arrives in the
cycle of the PDE or SRE grant is served after a legal exit.

An idle channel in power-down wakes for refresh only when the debt of a SID
reaches REFRESH.URGENT tREFI (7 tREFI in REFpb mode at URGENT 8, where the
REFpb fallback comes first). It then pays the whole debt with REFab, in REFpb
mode too, and enters power-down again as soon as the last REFab allows, so
with URGENT 4 it wakes once every four tREFI. Each wake sends URGENT REFab per
PC (7 in REFpb mode at URGENT 8), or one more if a tREFI ends during the wake. A request that arrives while
the channel catches up waits for the REFab in progress. While a SID is at
the urgency level during the catch-up, the request also waits for one REFab
with every bank of the PC held, in REFpb mode too. Otherwise no further
catch-up REFab starts once the request is queued, and no plain REFpb round
starts until the catch-up has ended. Traffic ends it once a REFab of the
catch-up has gone, no SID is at the urgency level and a row of the PC has
been opened, and REFpb rounds then pay the rest of the debt. A read that
arrives with a refresh wake therefore waits for PDX, tXP and one REFab
(tRFCab), and then for its own ACT, tRCD and RL, which is the 146 cycles of
the table above in either mode.

The table gives the share of cycles that an idle channel spends in
power-down with the standard timing set, PWR_IDLE.PD 32 and URGENT 4, over
four whole wake periods (16 tREFI), as printed by the tests
``top_pwr_residency_*`` (``make test TESTS=top_pwr_residency``). The aim is
80% or more in both modes.

.. list-table::
   :header-rows: 1

   * - Refresh mode
     - Large build (each channel)
     - Small build
   * - REFab
     - 93.2%
     - 93.2%
   * - REFpb
     - 93.2%
     - 93.2%

Where requests meet
-------------------

The memory order of a port is the order in which its line requests are inserted
into the transaction queue. The port inserts one line request per AR beat and
one per W beat, in the order the bursts were accepted and in beat order within
a burst, one per cycle per direction. A burst of whole 64 B beats is therefore
one request per line, and each beat of a narrow or FIXED burst, read or write,
is a request of its own to its line. A write line is inserted one cycle after
its W beat is accepted at the earliest, and the first line of an exclusive
write burst two cycles after. A read line and a write line can be inserted in
the same cycle. The requests of one line are performed in that order, so a read
never returns an older version of a line than an earlier read of it, nor a line
that a write has reached only in part. A write that merges into a queued write
of its line is the one exception, because a read inserted between the two
returns the bytes of both.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Read accepted after the BRESP of a write to an overlapping address
     - returns that write's data or newer data
   * - Read and write to overlapping addresses with no BRESP between them
     - the order is free: each line request of the read returns the old or the new bytes of its line
   * - Two writes to one address
     - take effect in the order the port accepts their AW, which is also the order of their W data; a write that merges into a queued line keeps the newer bytes. BRESPs of different IDs can return in another order, so a master that needs an order between IDs waits for the first BRESP
   * - Reads with one ID
     - return in AR order, whole bursts, without interleaving
   * - Reads with different IDs
     - bursts return in the order their first beat completes
   * - Writes with one ID
     - B in AW order
   * - Exclusive read, then exclusive write with the same ID, address and number of bytes
     - EXOKAY and data written if no other write line with a strobe on a reserved byte was inserted between the two insertions; otherwise OKAY and the data is dropped. The reservation stands from the insertion of the read's first line
   * - Exclusive write whose address or number of bytes differs from the reservation of its ID
     - OKAY and the data is dropped
   * - Exclusive write that fails, over bytes that another ID has reserved
     - nothing is written, and the other reservation stays
   * - Exclusive read whose first line is inserted in the same cycle as a write line with a strobe on its reserved bytes
     - the read returns the old or the new bytes, and it leaves no reservation, so the exclusive write that follows answers OKAY
   * - Exclusive write that the queue refuses after its check has passed
     - it waits and answers EXOKAY, even if a newer exclusive read drops its reservation meanwhile
   * - Exclusive access whose number of bytes is not a power of two or is over 128 B, or whose address is not a multiple of it
     - done as a normal access, answered OKAY
   * - More than eight exclusive reservations on a port
     - the oldest reservation is dropped
   * - Address at or beyond the configured capacity, or mapped to the reserved training row
     - DECERR without a DRAM access; read beats carry zero data; a write burst answers DECERR and its other lines are still written
   * - Read of a line with one failed pin
     - corrected data, OKAY, the event is counted
   * - Read of a line with an uncorrectable burst
     - RRESP SLVERR with RUSER 1 on each beat that has bytes of that burst. An aligned 64 B beat has bytes of both bursts of its line, and a beat of 32 B or less only of its own
   * - Read burst that fails the DPAR check
     - only logged (class 3), and the response follows the ECC outcome
   * - Partial write whose old burst is uncorrectable
     - if the burst is not fully written by merged writes when the old data arrives, nothing is written, every write merged into that line answers SLVERR, and later reads return the old data poisoned
   * - Partial write to never-written memory without the initialization fill
     - as above, so software must either enable the fill or write whole 32 B bursts first

Each beat of a narrow or FIXED write burst is a write of its own to its line,
and the table above applies to each of them. A read that meets such a burst
can therefore see the line as it stood before the burst or after any one of
its beats. For example, a read ordered between beats 0 and 1 of a four-beat
FIXED burst returns the bytes that beat 0 wrote, not those of beat 3. In the
same way each beat of a narrow or FIXED read reads its line on its own, so a
write can fall between two beats of one read, while a later beat never
returns an older version of the line than the beat before.

The exclusive monitor counts the bytes of an access as the beat size times the
number of beats, for every burst type. An exclusive access is monitored when
that number is a power of two up to 128 and its address (AxADDR) is a multiple
of it. A WRAP burst that starts at its wrap boundary is therefore monitored
like an INCR burst of the same size and length, while one that starts inside
its span is a normal access.

An exclusive read reserves its number of bytes from its address. A FIXED burst
of N beats thus reserves N times its beat size, although it reads only the
bytes of one beat. The AMBA AXI protocol specification (section Exclusive
access restrictions) sets the bytes to monitor from the burst size and length
and lets a monitor watch more bytes than an access touches, so we keep one
rule for all burst types. Such a burst can fail on a write to
bytes that it never read, but it never succeeds over a changed byte. For
example, an exclusive FIXED read of four 1 B beats at 0x3B4 reserves 0x3B4 to
0x3B7, and a write of byte 0x3B6 by another ID before the exclusive write
makes that write answer OKAY.

The beat size and burst type of an exclusive write need not match those of
its read. For example, an INCR write of one 4 B beat at 0x3B4 can pass after
the FIXED read above, while a write of one 16 B beat after an exclusive read of
two 16 B beats answers OKAY and writes nothing.

A write line clears a reservation when one of its asserted strobes falls on a
reserved byte, and strobes that are low never count. A write that meets only
some of the reserved bytes therefore clears the whole reservation, and a write
beside it in the same line leaves it. For example, after an exclusive read of
8 B at 0x308, a write of 0x300 to 0x307 leaves the reservation, while a write
of 0x30C to 0x313 clears it.
