Chippewa-HBMC block specification
=================================

Chippewa-HBMC connects one 512-bit AXI4 port per HBM3 pseudo channel to up to
four HBM3 channels through a 1:3 PHY. A port owns the memory of exactly one PC.
Each request is split into 64 B lines, queued per PC, scheduled first-ready
first-come onto a row and column bus shared by the two PCs of a channel, and
its data returns through a reorder buffer. Refresh, refresh management,
reconfiguration, training and power states use the same command path, so every
command on the pins passes one legality check. The ports, frame and timing rules
are in :doc:`interface`, the registers in :doc:`registers`.

.. code-block:: text

    AXI port (per PC)                            per channel
    +--------------+   +--------+   +-------------------+   PHY frame
    | chw_axi_port |-->| chw_txq|-->| chw_slot_pack     |--> row and column slots
    | map, ROB,    |   | queues,|<--|  two chw_bank_timer|
    | write buffer,|<--| pick,  |   |  arbitration,     |<-- chw_refresh
    | excl monitor |   | window |   |  encode, APAR     |<-- chw_recfg lane
    +--------------+   +--------+   +-------------------+
        ^     |                          |
        |     +--> chw_wdp  -------------+--> write lanes
        +--------- chw_rdp  <----------------- read lanes
    chw_csr (APB4) --- chw_recfg (one, a lane per channel)

Clock and reset
---------------

There is one clock at 480 MHz (2.083 ns). APB uses the same clock. The one
asynchronous reset is released through ``chw_reset_sync``. Register reset
values form a complete legal configuration for the standard timing set at tCK
0.7 ns, so bringing a channel up is one register write.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``chw_axi_port``
     - per PC
     - AXI4 slave, burst split into lines, address map, reorder buffer, write buffer, exclusive monitor, responses, initialization fill
   * - ``chw_txq``
     - per PC
     - read and write queues with hazard compare and merging, FR-FCFS pick with an age cap, read/write batching, the column issue window, page policy
   * - ``chw_bank_timer``
     - per PC
     - bank state and every timer in halves, tFAW window, bank groups
   * - ``chw_slot_pack``
     - per channel
     - source arbitration, row half-slot and column slot placement, channel timers, pin encoding and APAR
   * - ``chw_refresh``
     - per channel
     - refresh ledger per SID, REFpb rounds, RAA counters, RFM and ARFM
   * - ``chw_recfg``
     - one
     - initialization, the only MRS issuer, quiesce and shadow commit, ARFM level change
   * - ``chw_wdp``
     - per PC
     - write data staging, RS encode, WL placement, DBIac, DPAR
   * - ``chw_rdp``
     - per PC
     - read enables at RL, capture, DBI decode and check, DPAR check, RS decode, poison, routing
   * - ``chw_csr``
     - one
     - APB4 registers, shadow timing set, error logs, interrupt

Training (``chw_train``) and power states (``chw_pwr``) are specified below but
not built yet; see the known-issues list in the README.

Request flow
------------

The port splits AR and AW bursts, in arrival order, into line requests, one per
cycle per direction. The address map builds each DRAM address bit (column pair,
bank, SID, row) from a register-selected bit of the line address and then XORs
each bank and SID bit with a register-masked set of row bits. The default map
puts the two bank-group bits lowest, then the column pair, then the other bank
bits and the SID, then the row. Consecutive lines therefore rotate through the
bank groups and come back to open rows.

A read line takes a reorder-buffer row when it is split. Rows are allocated in
AR order one burst at a time, so a long burst waits for rows freed by its own
earlier beats and cannot deadlock. R returns whole bursts without interleaving.

A write line is inserted into the queue when its W beat is accepted, together
with its strobes. The queue names the write-buffer row (the row of an open entry
for the same line, or a free row) in the next cycle, and the beat is written at
the end of that cycle with its strobes as the bit mask. The write buffer's index
space is the write queue's. B is sent when every line of the burst is in an
entry that is settled, which means every 32 B burst it touches is either fully
written by the host or filled from a correctable read of the old data.

Ordering
--------

Every inserted line is compared with every queued write:

* A read that matches a write waits until that write's column commands have
  been granted, and the write is promoted past batching. The DRAM then returns
  the new data, because one bank sees the commands in order.
* A write that matches an open entry merges into it. An entry closes to merging
  in the cycle it is picked, and the insert compare sees that same cycle's pick.
  A write that matches a closed entry gets a new entry that waits for the older
  one. So does a write that would leave a half of a settled entry partly
  written, because the writes of a settled entry may already have their B and
  a new RMW fill could still turn out uncorrectable.
* A write whose strobes cover a 32 B burst only partly reads the old burst first
  (RMW). The fill writes only bytes not written yet, at fill time, so later
  merges survive. A burst that becomes fully written needs no fill.
* The RMW read obeys the same rule as a host read: it waits for the column
  commands of an older entry of the same line. The ordering model found the
  failure without this stall (a stale fill overwriting bytes of the older
  write).
* If the old burst is uncorrectable and the burst is still not fully written,
  the entry is dropped, every write merged into it answers SLVERR and later
  reads return the old data poisoned. Poison is never stored inside a codeword,
  because one failed pin could turn such a word into a correctable one.
* A write entry is picked no earlier than the cycle in which its write-buffer
  row is written, and the write data path reads the row in a later cycle. The
  insert-to-pick bypass that serves the idle read latency is for reads only.

The exclusive monitor keeps eight reservations per port. Its order point is
insertion into the queue, which is also the memory order. The outcomes at the
ports are tabulated in :doc:`interface`. The protocol is model-checked in
Murphi (``make model``); see :doc:`verification`.

Command pipeline
----------------

A command passes three stages. In P the queue picks one column request into
its issue window and chooses one row command, both from bank readiness that
the bank timer registered in the previous cycle. In G the slot packer chooses,
per PC, among the sources by priority, finds each candidate's earliest legal
half-slot from the bank timers, places both PCs' commands and grants.
Candidates are registered outputs of the sources and grants are combinational,
so a source sees its grant in the same cycle. In E the commands are encoded
into the output register. The grant broadcast (``pc_grants_t``) is visible in E
and the command is on the frame in the cycle after E.

The queue offers only commands that will be legal when they reach G. Each
request keeps a copy of its bank's readiness for its next command (RD or WR on
an open bank, ACT on a closed one), taken one cycle before the pick. A grant of
the previous cycle that changed the bank is seen in the broadcast, and the
bank's requests sit out that cycle. A request therefore enters the issue window
only once tRCD lets its first burst go, and an ACT is offered only to a bank
whose tRP, tRC and auto-precharge timers have run out and only while tRRD,
tFAW and tRFC allow an ACT on the PC. A row command that was offered but not
granted stays while it is still ready and nothing of a higher class came up;
otherwise the row command is chosen afresh every cycle. Without readiness a
single ACT or PRE waiting out a timer used to block the PC's only row candidate,
and requests waiting for tRCD filled the window.

The pick is FR-FCFS: requests past the age cap, then row hits, then the oldest,
by an age matrix. Among row hits, and also among aged ones, a request is
preferred whose bank group has no request in the window and whose SID is that
of the request being issued. A request that has waited 255 cycles, the most the
age counter holds, goes first regardless. Writes start when the write queue
reaches its high watermark or no read is eligible, and stop at the low
watermark.

The window holds four requests and offers up to two bursts per cycle from two
candidate registers, so the two bursts of a line can be interleaved with
another line. Two bursts of one PC can go 2 CK apart only if they are in one SID
and in two bank groups, because tCCDL is 4 CK and tCCDR is 3 CK. A register that
frees up beside a busy one therefore loads only such a partner and otherwise
stays empty, which costs nothing, since any other request would wait as long.
In the large build random reads spread over four SIDs, and without this rule
most pairs were in two SIDs and the window was full of bursts 4 CK apart.

The row command is chosen by class, highest first: PRE of a bank that refresh
holds, PRE for an aged request of another row, ACT for an aged request, ACT for
the oldest request, PRE on a known conflict, and PRE after the idle time. Among
several banks of one PRE class the search starts after the bank that was
precharged last, so the banks are served in rotation.

The page policy is open page. A row is closed when a queued request needs
another row of that bank and none hits the open one, when refresh or
maintenance needs the bank, or after a programmable idle time. Auto-precharge
goes on a request's last burst on such a known conflict, and also whenever the
queues hold at least a quarter of their depth and no queued request hits the
row. The second rule exists because random reads need one ACT per line, and a
separate PRE for every line would take a second row command of the PC in most
cycles. We considered placing a PRE beside the same PC's ACT in one cycle
instead, but that needs a second row candidate per PC and a second placement
in G, while auto-precharge costs nothing on the row bus. With a light queue the
row stays open, so the idle page-hit latency is unchanged. The hit summary used
for this decision is that of the current cycle, because a request picked in
the previous cycle is usually granted in this one and must not count as a hit
of its own row.

No precharge is sent to a bank with a request in the window or picked in this
cycle, and no request is picked for a bank whose precharge was granted in this
or the previous cycle. New column picks to a bank stop as soon as urgent
refresh needs it or an aged request needs another row there, so a stream of row
hits cannot hold off either. A bank opened for a queued request is protected
from the aged request's PRE until its first column command, because the opening
request now waits in the queue through tRCD. Without the protection an aged
read and an aged write to two rows of one bank closed each other's rows
forever (``top_random_small`` found it).

The scheduling figures below come from ``make test TESTS=<test>``; each
test prints its figure in its log. The random-read runs also print a row-bus
monitor of channel 0, which shows about 0.44 (small) and 0.45 (large) ACT per
cycle per PC, almost no PRE, and auto-precharge on every line's last burst.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Build
     - Measured
     - Requirement
   * - ``top_perf_random_small``
     - 1
     - small
     - 91.8% and 93.1% of the activate bound (0.16 lines per CK per PC)
     - at least 90%
   * - ``top_perf_random_s2_small``
     - 2
     - small
     - 92.7% and 90.6%
     - at least 90%
   * - ``top_perf_random_large``
     - 1
     - large
     - 93.3% to 94.6% over the eight ports
     - at least 90%
   * - ``top_perf_random_s2_large``
     - 2
     - large
     - 93.3% to 94.0%
     - at least 90%
   * - ``top_perf_sequential_small``
     - 1
     - small
     - 94.5% and 94.8% of peak data-bus use, REFpb on
     - at least 90%
   * - ``top_perf_sequential_large``
     - 1
     - large
     - 96.8% to 97.0%
     - at least 90%
   * - ``top_latency_rl16_small``, ``top_latency_rl16_large``
     - 1
     - both
     - 17 cycles at RL 16
     - at most ceil(RL/3)+12 = 18
   * - ``top_mrs_saturated_small``, ``top_mrs_saturated_large``
     - 1
     - both
     - 17 (small) and 25 (large) cycles of command-bus stall, nothing lost
     - at most 60 cycles

Column slots are owned statically (PC0 on even CK, PC1 on odd CK), which equals
one BL8 burst per PC every 2 CK. Row half-slots are shared: each PC places at
most one row command per cycle, an ACT takes three half-slots and may spill into
half-slot 0 of the next cycle, and a channel sustains 1.5 ACT per cycle. Source
priority, highest first: power exit, urgent refresh, reconfiguration and
training, normal refresh and RFM, queue. The channel mode limits what may
issue: quiesced (no queue commands), WDQS-to-CK training (only REF, RFM, NOP and
MRS), power-down (only PDX), self-refresh (only SRX).

Bank timing
-----------

The bank timer keeps, per bank, its state, its open row and the earliest half
at which each command may go; per bank group the tCCD and tWTR timers; per PC
tRRD, tRFC, tRTW, tCCDR and the last four ACT times. The slot packer keeps the
timers that span the channel (tRREFD across PCs, tMRD, tMOD, tRDMRS, tXP, tXS)
and checks two candidates placed in one cycle against each other. The G stage
is the critical loop: each candidate's timers are read out ahead and corrected
for the previous cycle's grants, and the values a grant would set are summed
ahead for every half-slot, so G only compares, places and selects. Timers that
keep the larger of their own and a granted value (the bank-group and PC column
timers) compare against every value a grant could write before the grant
arrives.

Each cycle the bank timer registers the readiness bits of ``timer_ready_t`` for
its queue. A bit compares a timer of this cycle with a fixed horizon in halves,
and a bank bit is cleared when a grant of this cycle changes that bank. The
horizon is the distance from the timer value to the latest half at which the
command could be placed in G.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
     - G stage, cycles after the timer value
     - Horizon (halves)
   * - ``act[b]``
     - tRC, tRP, tRFCpb and auto-precharge of bank b run out
     - 3 (through the request's copy)
     - 24
   * - ``pre[b]``
     - tRAS, tRTP and tWR of bank b run out
     - 2
     - 17
   * - ``rd[b]``, ``wr[b]``
     - tRCDRD or tRCDWR of bank b runs out
     - 3 (through the request's copy)
     - 22
   * - ``pc_act``
     - tRRD, the fourth-last ACT plus tFAW, and tRFC run out
     - 2
     - 18
   * - ``pc_act_next``
     - as ``pc_act``, with one more ACT granted in the cycle that reads it
     - 2
     - 18

For example, a PRE bit computed in cycle c from a tRAS timer at half 17 is
read in cycle c+1, and its PRE can go at half 5 of cycle c+2. An ACT is counted
at its second rising edge, so its horizon has two halves more than the latest
starting half.

The bank timer's checker asserts that every bit set and not cleared by a later
grant is met in the cycle it promises, and the queue's checker asserts that
every row candidate and every pick followed the bits.

Data path
---------

Write data is read from the write buffer once, when its request enters the
issue window, and RS-encoded there. At WL the write data path places each burst
on its two CK lanes, applies DBIac in bus order and adds DPAR. Twelve UI are
resolved per cycle by computing each UI's inversion for both possible
predecessors and selecting along the chain.

The read data path raises read enables at RL, captures bursts with their valids
and pops the tag pushed at the RD grant; the DRAM returns bursts in command
order. DBI is decoded from the pin and checked against a mirror of the device's
DBIac state. DPAR is checked. The RS decoder computes two syndromes and compares
S1 with S0 times alpha^p for all 34 positions in parallel. Two bursts can
complete in one cycle, so there are two decode lanes, and completed lines pass a
two-entry FIFO in front of the reorder buffer's single write port. Tags route
data to the reorder buffer, to the write buffer as an RMW fill, or to training.

Refresh and refresh management
------------------------------

Refresh debt is kept per SID in units of one tREFI. Each tREFI adds one to every
SID. A REFab pays one for every SID of the PC and clears every REFpb round. A
REFpb pays only when it completes its SID's round of 16 banks, because a REFab
resets the device's bank counter and the banks of a partial round gain
nothing. A debt kept per PC would let opportunistic REFpb to idle SIDs pay for a
busy SID that is never refreshed. The debt of a SID never exceeds 8, and at most
9 REFab-equivalents issue in any rolling tREFI. Below the urgency threshold
refresh is opportunistic and prefers idle banks; above it, the banks it needs
are held from new picks and precharged. An urgent REFpb round holds up to four
due banks of the SID at once, idle ones first, and refreshes whichever of them
closes first, so their precharges and tRP overlap. Holding every due bank would
stop all traffic to the SID, which is the whole PC in the small build. The REFab/REFpb mode may change at any
command boundary and the debt carries over. A completed round waits tRFCpb
before the next REFpb or RFM.

Each bank has a RAA counter. ACT adds one, RFM subtracts RAAIMT and REF
subtracts RAADEC, both floored at zero. ACT to a bank is blocked at RAAMMT, and
RFMpb or RFMab is scheduled from RAAIMT upward. The thresholds come from a
register table of four ARFM levels. An RFM is sent only where Table 37 of the
HBM3 operations chapter says the device recognizes it, and RAA is never reduced
for an RFM the device would ignore. Self-refresh of at least tRAASRF clears
RAA.

Reconfiguration
---------------

``chw_recfg`` is the only MRS issuer and owns the active mode register values,
so MR8 is never written from two places. An update holds new refresh starts,
lets a running tRFC end while traffic continues, and then quiesces the channel:
the queue stops picking, the window drains, PREab goes out as soon as the bank
timers allow, and the MRS commands follow, spaced by tMRD, after tRP and
tRDMRS. After tMOD, with no read or write data in flight, the shadow timing set,
RL, WL and the data-path options are committed for the whole channel in one
cycle and traffic resumes. Queued requests stay queued. APAR is generated on
every half-slot, so parity is valid through the tMOD window of a parity-enable
MRS.

An ARFM level change quiesces every channel, drains RAA to zero (RFMab where
the device recognizes RFM at the current level, otherwise REF paying RAADEC),
writes MR8 with the same level on every channel, switches the thresholds and
resumes. Refresh keeps running within its limits during the drain.

Reconfiguration and training exclude each other per channel, with one
exception: MR8 writes requested by a running WDQS-to-CK alignment are served
ahead of any waiting update. Without it, an update waiting for training and the
training waiting for its WDQS2CK clear would wait for each other forever.

Initialization releases RESET_n, waits, writes every MR, optionally fills the
configured capacity with zero lines through the normal write path, and opens
the channel. The fill exists because a DRAM holds arbitrary bits after
power-up: about 87% of random 34-symbol words are uncorrectable, so a partial
write to a never-written line would otherwise answer SLVERR most of the time.

Training (not built yet)
------------------------

WDQS-to-CK alignment, per channel, asks ``chw_recfg`` to set WDQS2CK in MR8,
runs WDQS free on both PCs, sweeps each PC's WDQS code upward, filters DERR over
several samples per step and keeps the code at the Early-to-Late edge. WDQS runs
in whole CK, so the pulse count is even. Only REF, RFM, NOP and MRS may issue
meanwhile.

Deskew, per PC, finds the eye of each of the groups T0 to T5 for reads and for
writes separately. Sweeping both codes together would find only the overlap of
the two eyes, and the centre of the overlap can lie close to an edge of each eye.
The sweep therefore first finds a passing pair, then sweeps the write code with
the read code held at its passing value, and then the read code with the write
code held at its new centre. Each step is one bounded window on the reserved row
with normal column traffic of that PC held. Eye centres are (first pass + last
pass) >> 1. A failed sweep keeps the old codes and raises an error.

Power states (not built yet)
----------------------------

Power-down is entered after an idle time with all banks precharged and left for
traffic, refresh or maintenance. Self-refresh is entered by request or a longer
idle time. After PDX and SRX the buses carry parity-valid RNOP and CNOP through
tXP and tXS, and refresh debt is carried across self-refresh.

Errors and interrupts
---------------------

Each logged event class has a saturating counter, a last-address or
last-channel register, and a sticky status bit with an enable; the interrupt is
the OR of enabled status bits. The classes are listed in :doc:`registers`.
