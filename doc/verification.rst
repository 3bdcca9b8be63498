Verification
============

We check the controller against models written from the specification by
engineers who did not read the RTL. The HBM3 channel model takes the PHY frame
and checks every command and timing on its own. The transaction-level reference
model gives the expected data, responses and order at the AXI ports. The unit
testbenches of the hardest units use stand-ins of their own for their
neighbours. Expected values always come from a model or an independent
implementation, never from the design.

Models
------

HBM3 channel model (``dv/models``)
   One instance per channel. It decodes the row and column truth tables, keeps
   time in halves, and checks bank state, every timer of :doc:`interface`, the
   Table 32 pairings, CA parity (driving AERR), RAA per bank, and the refresh
   ledger per SID with the REFpb rounds. In the top-level testbench the ledger
   starts its tREFI count at the first STATUS read after a reset that shows
   INIT_DONE, because the pins do not show when refresh is enabled after
   initialization. Where refresh was enabled earlier, during training at
   initialization for example, the count starts late by that gap, which
   eases the postponement check by at most that much. It stores data, applies write DBIac and
   drives reads with DBIac and its state resets, and checks write DPAR. It
   checks the ECC pins of every write burst as driven against its own
   RS(34,32) encoder of the DQ message after DBI decode, or against zero while
   host ECC is off. The testbench passes each channel the ECC_EN of the CTRL
   write that starts initialization and the ECC_EN that each UPDATE request
   copies for it. The commit of an update is seen at the ports only as
   UPDATE_BUSY low in a STATUS read, and the documents leave the mode of a
   write that meets the commit free, so a write commanded between the
   request and that read may carry the old or the new mode. Once a burst
   shows the new mode, a later one in the old mode is a violation. With host
   ECC on, writes to the reserved training row carry the deskew pattern and
   are left out. It can
   inject failed pins, SEV codes, DPAR and DBI errors on reads, WDQS skew seen
   on DERR, and a separate read and write eye per deskew group. The phase
   detector behind DERR can repeat every CK, with Late codes for half a CK
   above each edge and Early codes for the half below, and it can be made
   noisy near its transitions. A DBI pin can be given an eye of its own at
   its group's codes. Off-eye pins are inverted, or received low in either
   direction. A host write with any UI sent on a write code off its group's
   eye (or, with write DBI on, off a DBI pin's own eye) is a violation, so a
   test that moves an eye while posted writes are on their way fails at the
   write. Writes to the reserved training row, which the testbench names to
   the model whenever it programs MAP_TRAIN, are left out, because a deskew
   sweep sends them on codes that may fail. The training tests with read DBI
   on take the low reads, because read DBI decode turns a byte whose DQ and
   DBI pins are all inverted back into the right data. Storage starts random or zero. Each
   violation is an ``$error``, so a test with a violation fails. Its header
   lists the decisions taken where the documents leave room.
   The testbench gives it the timing set. A test that commits a new set under
   traffic hands it over when it reads UPDATE_BUSY low after reading it high,
   at most one register read after the commit. Every bank is closed at the
   commit, and the first RD or WR needs an ACT and tRCD after it, which take
   longer than that read, so it is checked against the new set. RL and WL change at their MRS, as in
   the device. The grant tests hand the set over at the update's
   first PREab instead, because from there to the commit the channel is
   quiesced and refresh starts are held.

Reference model (``dv/tb``)
   Keeps the reference memory of each port and the outstanding transactions.
   A read must return, byte by byte, a value that some write allowed by the
   ordering rules of :doc:`interface` could have left; a read after the BRESP
   of a write must see that write or newer. Every read beat is a line request,
   so its bytes must also agree on one place in the line's write order, where
   each beat of a write is a step of its own. The beats of a port must take
   rising places in insertion order (AR order, then beat order), checked both
   ways as each beat is compared. Exclusive writes, writes cut by a reset and
   writes that may answer SLVERR can be seen but are never required. It also
   predicts exclusive outcomes, DECERR, SLVERR with RUSER, and per-ID order.
   Poison is kept per 32 B burst, and a read beat must be poisoned exactly
   when a burst that its bytes come from is uncorrectable, so a beat of 32 B
   or less answers by its own half alone. Its exclusive rules cover every
   burst shape. The tests ``top_exclusive_fixed_small``,
   ``top_exclusive_wrap_small``, ``top_exclusive_narrow_small``,
   ``top_exclusive_length_small``, ``top_exclusive_partial_small`` and
   ``top_exclusive_failed_small`` drive one shape or outcome each. An exclusive read accepted while an
   exclusive write of the same ID is in flight can be inserted before or
   after the write's check, so where the old and the new reservation give
   different outcomes the model accepts either.

Ordering models (``dv/murphi``, ``make model``)
   ``ordering_messages.m`` models one PC at message level: two host writes with
   chosen strobes, an exclusive read and write, two write-queue entries with
   merging, the RMW read and fill, pick and issue, and B and R. It checks
   read-after-BRESP, atomicity of an exclusive pair, that poison is never
   stored, that writes take effect in order and that SLVERR writes are never
   stored, and it reports deadlock. It leaves out the address map, more than
   one line, more than two host writes, and timing. ``ordering_pipeline.m``
   models the insert compare, the pick of the offer registered in the previous
   cycle, the write-buffer write one cycle after the insert and the staging
   read cycle by cycle. It checks that the staged data holds every merged
   write and that a taken offer is never offered again. Both pass (11,553 and
   85 states). Each finds its seeded fault: the RMW read without
   the RAW stall, the compare that does not see the same-cycle pick, and a
   write picked in its own insert cycle. These became the findings M1 and M2
   of :doc:`design_review` and the tests ``txq_merge_race_*`` and
   ``txq_rmw_*``. Neither model has a second read of the line, the read
   queue's pick or the column issue window, so the order of the reads of a
   line and a write between the two bursts of a read are checked only in
   simulation, by the queue's order checker and ``txq_line_order_*``.

Test levels
-----------

.. list-table::
   :header-rows: 1

   * - List
     - Level
     - What it covers
   * - ``model.list``
     - channel model alone
     - every rule broken once on purpose, expecting exactly that violation; legal sequences expecting none; the testbench's RS encoder and syndrome check against reedsolo
   * - ``axi.list``
     - ``chw_axi_port``
     - burst types and sizes, W leading and lagging, ROB pressure, exclusive pairs and R4, DECERR, SLVERR after an uncorrectable fill, beats poisoned only by their own halves, initialization fill, reset in traffic, random traffic
   * - ``txq.list``
     - ``chw_txq``
     - random traffic, RMW, hot spots, the merge race of R1, the interlock of R3, starvation of S2, an aged write against young read hits, merges into settled entries, the activate order of a batch, quiesce, latency, a page-hit read inserted as a refresh hold on its bank falls, reads and a write of one line behind a full window in both batches, column grants at a fixed period of 4 and 8 cycles behind a stream of younger row hits (``txq_offer_cadence_*``), grants of the first candidate register first (``txq_window_order_*``), reset
   * - ``cmd.list``
     - ``chw_slot_pack`` with two ``chw_bank_timer``
     - the rounding corner cases, tFAW, every Table 32 pairing, tRREFD across PCs, REF beside a column command, MRS spacing, power commands, throughput, random sources; also run into the channel model
   * - ``dp.list``
     - RS codec, ``chw_wdp``, ``chw_rdp``
     - every single-pin error and 600 double errors against reedsolo, WL and RL placement at many values, DBIac and its resets, DPAR, completion-FIFO pressure, RMW routing, event counts per class under merged reports
   * - ``refresh.list``
     - ``chw_refresh``, ``chw_recfg``
     - REFab interrupting a round, mode switches, debt limits, the REFpb fallback to REFab, tREFI cuts from the longest value to 600 CK and updates at the highest debt in each mode, a busy SID, RAA and RFM, every Table 37 row, 1,500 short self-refresh stays on random halves against a count in CK, the power-down catch-up and its end under traffic after a wake payment, RAA relief without RFM that holds no bank while no REFab can be paid, initialization, updates, update requests made while an update runs or waits, ARFM change, the training race, reset in an MRS sequence
   * - ``csr.list``
     - ``chw_csr``
     - every register against the C header, PSLVERR, write-one-to-clear, interrupt, error logs, illegal configuration, reset in an access
   * - ``top.list``
     - ``chw_hbmc`` with one channel model per channel
     - both builds: traffic, ordering, RMW, ECC on and off and switched by updates, exclusive, DBI and DPAR, streaming at RL 16 to 18, reset, registers, latency, timing corner cases, acceptance runs, refresh and ARFM, and commands that meet in the grant stage (a timing-set commit with an ACT and a REFab waiting, reopening after auto-precharge, turnarounds of one PC, RAAMMT while RFM cannot go, MRS against a REFab, power-down entry against a read, a spilled ACT against the other PC), tREFI cut and restored under traffic in both refresh modes, reset with every port in mid-transfer followed by accesses from the first cycle after it, auto-precharge while a later hit of the row is already in the issue window, an APB write on each of the first edges after the reset release, poison per 32 B burst with and without the fill, traffic at the least tREFI, and reads of one line behind a full issue window with writes racing them
   * - ``refpb_least.list``
     - ``chw_hbmc``
     - both builds: random traffic in REFpb mode at the least tREFI of timing sets whose REFpb round takes most of tREFI and of the standard set, at URGENT 1, 2 and 4 and 50 and 100 CK above the least tREFI
   * - ``train_unit.list``
     - ``chw_train`` with the command and data paths and the channel model
     - the eye example with DBI off, read, write and both, single DBI pins slow on reads and on writes, per-group eyes with and without DBI, DPAR, ECC off, RAA at RAAMMT, the alignment with and without DERR noise and from start codes on either side of an edge against a phase detector that repeats every CK, window limits at RL 16, 40 and 63, DESKEW_LENGTH and DESKEW_GAP written during a sweep, zero steps, requests at initialization, interlocks with updates and with power entries that training work reaches a cycle late, reset
   * - ``pwr_unit.list``
     - ``chw_pwr``
     - entry timing, a wake in the grant cycle, cancelled entries, minimum stays, the tRAASRF boundary, reset in every state, random runs
   * - ``train.list``
     - ``chw_hbmc``
     - both builds: alignment on every PC at several edges and from start codes on either side of the edge, with DERR noise, long sweeps across tREFI, missing edges, deskew eyes and failures, deskew with read and write DBI on and a skewed DBI pin, periodic windows under traffic with their length and gap, races with updates and ARFM changes, resets in a sweep and in a window, training at initialization, registers
   * - ``power.list``
     - ``chw_hbmc``
     - both builds: power-down and its exit with and without CA parity, refresh through long power-down, the share of an idle channel's time in power-down in REFab and REFpb mode, self-refresh around tRAASRF, many short self-refresh stays against the device's tREFI, entry races, updates and ARFM changes in self-refresh, resets in each state, registers
   * - ``sched.list``
     - ``chw_hbmc``
     - both builds: bank-conflict storms, read and write mixes with turnarounds, slow timing sets, urgent REFpb on every bank, page-hit latency after a storm, starvation, a conflicting read under urgent REFpb against a bound computed from the registers, resets in each
   * - ``aged.list``
     - ``chw_hbmc``
     - both builds: the wait of the oldest aged read and write under an even column cadence, seen from the frame, against the specification's bound W
   * - ``review.list``
     - ``chw_hbmc``
     - both builds: a second ARFM request swept across a running change, reads after SRX and after a deskew sweep with read and write DBI on, the power-up wait at a programmed T_POWER_UP, dense collisions on a few lines alone (also with FIXED write bursts kept) and across updates, power states and ARFM changes (also with updates that raise tRTW), MR1 and MR2 out of range at INIT_REQ and UPDATE, initialization at the edge latencies, shadow writes while an update runs, a second update request while the first waits for a running refresh, and CTRL after a refused INIT_REQ, and runs that the queue and training checkers once stopped (``checker_*``)

Every test runs on a fixed seed, with assertions on, and ends on its own
cycle watchdog. The runner counts a test as passed only when the simulator
exits 0 and the log has the pass line. Tests that are known to fail are marked
``xfail`` and listed in the README.

Before the pass line, ``tb_hbmc`` waits, within the watchdog, until every AXI
master has sent its bursts and received every response. It then fails the
test for any port with a burst still open in its master or in the reference
model, or with a valid high on any of its five channels, and names the port
and the open IDs. A test that ends with bursts open on purpose must say so
with ``allow_open_at_end`` and a reason, which the log prints.

The APB master returns from a write at the falling edge after the edge at
which the write takes effect, so the next AXI request of a test is accepted
after the write's PREADY cycle and sees the new value. The tests wait for an
update or an ARFM change by reading STATUS back to back until the busy bit
has been read high and then low, so the wait cannot end before the request
has started.

The tests ``top_review_*`` work two cases through the top level. In
``top_review_ap_hit_*`` two row hits of one bank are picked in consecutive
cycles while a read of another row of the bank waits behind them, so that the
decision on the first hit's last burst sees no queued hit although the second
is already in the window. The 54 phases move the queue depth, the number of
hits, the arrival of the hits against the ACT and the gap before the
conflicting read, and the test prints each phase's commands to the bank. It
fails on any read to the bank after an auto-precharge without an ACT between,
on a phase that does not drain within 20,000 cycles, and through the channel
model and the reference memory. In ``top_review_apb_release_*`` rst_n rises
half a cycle before rising edge 1, and a write to T_RRD starts its setup
phase at edge 0, 1, 2 or 3. Since the register block takes one wait state
for every transfer, ``make test TESTS=top_review_apb_release`` measured the
same in both builds on revision 96465b8:

.. list-table::
   :header-rows: 1

   * - Setup phase at edge
     - PREADY low at edges
     - Completed at edge
     - Wait states
   * - 0 (in reset)
     - 0 to 4
     - 5
     - 4
   * - 1
     - 1 to 4
     - 5
     - 3
   * - 2
     - 1 to 4
     - 5
     - 2
   * - 3
     - 1 to 4
     - 5
     - 1

Every write read back its value. PREADY is first high at edge 5, as the
register description states, and a transfer whose setup phase follows the
release takes its one wait state (the last row).

A few features used to be checked only in unit benches, and these top-level
tests carry them through the whole controller. Only ``top_map_hash_*`` runs
in both builds, because the SID fields of the map exist only in the large one.
To show that each check can fail, we broke one expectation in a copy of the
testbench and ran ``make test TESTS=<test>`` there. The error counts quoted
below come from those runs, and the copies are not kept.

In ``top_map_hash_*`` every port gets its own random permutation of the
line-address bits in MAP_SEL and random row masks in MAP_XOR, SID fields
included in the large build. The reference model maps each line by those
fields. Full-line writes of one to four lines go to random lines of the whole
capacity, and every line is then read back. Each RD and WR on the command bus,
with the row of the bank's last ACT, must land on a line that one of the
accesses maps to, and each written line must be found in the channel model's
storage at its mapped bank, row and column. A copy of the testbench whose model
XORed each mask into the next bank bit failed the small build with 488 command
and 244 storage errors.

``top_error_log_small`` reads one line at a time on each port with the channel
model driving SEV code 1, 2 or 3 on one of its bursts, and expects the SEV
count to rise by one per line and LAST to hold the port, the code and the DRAM
line address under the default map, unchanged by a clean read that follows.
With CA parity on and traffic running, the channel model then drives five
AERR patterns for one cycle each, and every one must add one to the AERR count
and leave the channel and the pattern in LAST. Both status bits must be set in
IRQ_STATUS. A copy that expected the line address before mapping and the AERR
bits in reverse order failed 22 checks.

``top_ecc_count_stream_*`` and ``top_ecc_count_uncorr_*`` write 64 random
lines on every port, fail one read pin of chosen ports for every burst, and on
the others of the uncorr runs two pins whose flips the RS check in the
testbench calls uncorrectable. Every port then reads its lines twice at full
rate, all ports at once, in bursts of 16 lines. The expected ECC_CORR and
ECC_UNCORR counts are the bursts that the channel models sent on those ports,
which must also be two per line read. The reference model checks the
corrected data and expects every beat of a two-pin port poisoned. On revision
731b291 the small build counted 366 of 512 corrected bursts and the large
build (a pin failed on every port) 1,512 of 2,048, where two reports of one
cycle are merged into one. ``top_ecc_count_saturate_small`` reads 17 rounds of
1,024 lines on both ports, 69,632 corrected bursts, and expects ECC_CORR to
stop at 0xFFFF. On 731b291 it read 49,355. The mixed runs add a write burst
of as many other lines behind every read burst.

``top_burst_poison_nofill_*`` run without the fill on random power-up
content, which the test reads from the channel models so that the reference
model knows which bursts are uncorrectable. On each of 64 lines per port in
the small build (24 in the large) one half is written by a single 32 B beat
with every strobe, which must answer OKAY, and read back at 32 B, 8 B, 1 B
and as a 16 B WRAP, all OKAY with the written data. The other half at 32 B and
the whole line at 64 B must be poisoned where that half is uncorrectable.
``top_burst_poison_fill_small`` writes 16 lines with the fill on, flips two
pins of one stored half of each line until the RS check calls the burst
uncorrectable, and reads the lines with 64 B, 32 B and narrower beats in INCR,
WRAP and FIXED bursts. Only beats whose bytes come from a failed half may be
poisoned. On f5fc6ad both fail, with SLVERR and RUSER 1 on beats of a good
half whose line holds an uncorrectable other half (the small nofill run at
cycle 330, on the first read of the first line).

``top_refi_least_*`` set tREFI to the least value that the specification
allows, the REFab latency *L* (536 CK with the standard set), in REFab mode
at URGENT 8, and send random 64 B reads and writes with six open per port to
four rows of every port. Each request must end within the specification's
wait at that tREFI, AGE_CAP + 2Q x ceil(2 x tREFI / 3) cycles from insert to
pick, plus the port's ceil(2 x tCCDL x L / 3) for L lines, ceil(RL / 3) and
12 cycles, counted from its AR or AW handshake to its last beat or BRESP. A
request past that bound or a violation reported by a channel model stops
the run as a failure. No refresh debt may pass 8, REFRESH_ALARM must stay 0,
no SID may have more than 9 payments in a rolling tREFI, and both PCs must
serve reads and writes in the second half of the run. The channel models
check every refresh obligation as in every other test.
``top_refi_least_refpb_small`` runs REFpb mode,
``top_refi_least_writes_small`` keeps twelve open per port and sends a
15-beat write on each port every 1,000 cycles, and the ``_u7`` runs repeat
the REFab runs at URGENT 7.

At 536 CK every run passes with a largest debt of 8 at URGENT 8 in REFab
mode and 7 otherwise, no REFRESH_ALARM and at most 2 payments in a rolling
tREFI. REFpb mode refreshes as REFab mode does at this tREFI, which is below
the round limit *F*. The worst read waits in the small build are 834 cycles
(REFab), 700 cycles (REFpb and URGENT 7) and 1,427 and 1,043 cycles with the
15-beat writes, against a bound of 22,997 cycles for one line.
In the large build they are 551 cycles (REFab) and 696 cycles (URGENT 7)
against 45,909.

On f5fc6ad, whose specification gave *L* as 457 CK, every run at 457 CK
failed. In the small build a read opened at cycle 1,467 passed its bound of
19,605 cycles at cycle 21,073 (REFab), and the last RD of PC1 was at CK
4,472. REFpb stalled likewise, a run at 465 CK with the 15-beat writes
stalled at cycle 21,622, and the large build passed 8 postponed refreshes on
every channel at CK 4,652. The same RTL at 486 CK passed the REFpb run with
the writes, twelve open per port, at a worst read wait of 20,769 cycles
against 20,821.

``top_refpb_least_*`` run REFpb mode at URGENT 2 at the least tREFI of
their timing set, which the test computes from the live set. Set 1 is the
standard set with tRREFD 24 CK, tRFCpb 165 CK, tRFCab 419 CK and tXS 424 CK,
so a SID's round of 16 REFpb takes 549 of the 583 CK of tREFI. Set 2 adds
RL 63, WL 10, tRCDRD and tRCDWR 48 and tRTW 56 to it. The set is installed
by an update after initialization. Each port keeps four random requests
waiting, 64 B lines and single narrow beats with 45% writes, on three rows of
three banks. The checks are those of ``top_refi_least_*`` without the
rolling-window count from the log, which the channel models make themselves.
The bound takes tCCDL and ceil(RL / 3) from the live set. A request past its bound
stops the run and prints the last ACT, RD and WR of every PC. The bound is
the one for tREFI at or below the round limit *F*, so the test also computes
*F* and stops with an error where tREFI is above it. The small runs send
traffic for 15,000 cycles and the large ones for 8,000.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Set
     - URGENT
     - tREFI
   * - ``top_refpb_least_small``
     - small
     - 1
     - 2
     - least
   * - ``top_refpb_least_u1_small``, ``_u4_small``
     - small
     - 1
     - 1, 4
     - least
   * - ``top_refpb_least_above50_small``, ``_above100_small``
     - small
     - 1
     - 2
     - least + 50 CK, + 100 CK
   * - ``top_refpb_least_set2_small``
     - small
     - 2
     - 2
     - least
   * - ``top_refpb_least_standard_small``
     - small
     - standard
     - 2
     - least
   * - ``top_refpb_least_large``
     - large
     - 1
     - 2
     - least
   * - ``top_refpb_least_standard_large``
     - large
     - standard
     - 2
     - least

Under ``make test`` on 5873388 every run passes with a largest debt of 2 (1
at URGENT 1, 4 at URGENT 4), no REFRESH_ALARM and worst waits of 384 to 863
cycles in the small build and 523 to 870 cycles in the large one, against bounds of 22,997 to 29,269 and 45,909
to 49,877 cycles for one line. On 1997245 every run of sets 1 and 2 stops
with a request past its bound, while the standard set passes (see `Runs
before and after the refresh and pick mends`_). In the small build the PC that
stalls, or both, sends no ACT after CK 3,411 to 11,548, and in the large build
every PC stops by CK 4,713.
``top_probe_*`` draw a whole configuration from their seed. The timing set
is the standard one or random within the register ranges, with the device's
own relations kept (tRC covers tRAS + tRP, tRFCab covers tRFCpb, tXS is
tRFCab + 10 CK, the auto-precharge fields match the row timings, and tRTW
is at least RL - WL + 4 for the data bus). tREFI is the set's *L* plus 0 to
20 CK or 0 to 300 CK, or 3,000 to 8,000 CK, which ``+LONG`` always takes,
and ``+NEAR_F`` takes the round limit *F* plus 0 to 300 CK. ``+CROSS_F``
commits a tREFI on the other side of *F* half way through the traffic, and
the bounds then take the larger tREFI. The set starts at the standard tREFI
and the drawn one is committed after initialization. The mode is REFab,
REFpb, or a switch every 1,500 to 4,000 cycles, at URGENT 1 to 7 (8 is drawn
in REFpb mode only). Every port sends
reads only, writes only or a mix to 1 to 3 banks and rows, or to 4 or more
banks and up to 64 rows, mostly 64 B lines with some narrow beats and short
INCR bursts, and keeps 2 to 8 or 16 to 48 bursts open, for 12,000 cycles
in the small build and 6,000 in the large one. Every burst must end within
the progress bound of the specification at its tREFI, AGE_CAP + 2Q x
ceil(2 x tREFI / 3) cycles plus the port's share as in ``top_refi_least_*``,
and with REFpb above the round limit *F* also within AGE_CAP + 2Q x W_REFI.
In REFab mode with reads alone, where tREFI is above 3R, a read must also
end within the line bound AGE_CAP + ceil(2 x tCCDL x Q / 3) + W widened by
the charges it can meet, (bound + R) x tREFI / (tREFI - 3R), plus the
port's share. The refresh limits are checked as in ``top_refi_least_*``,
and the channel models and the reference model check every command and
response. Writes are posted, so the testbench sees a write's wait only up
to its BRESP, and the wait of the oldest aged write in its queue is left to
the queue's checker. Each log prints the draw, so a failing seed can be
repeated with the plusargs that override it.

On 1997245 about 200 small and 11 large runs were made. Most failures were
a request past the progress bound in REFpb mode, or after a switch into it,
where the REFpb rounds of one charge take most of a tREFI. The seeds of the
first five list lines were kept from those runs, but the draw from a seed has
changed since, and they no longer draw a stalling configuration. They now
draw REFab at L + 1 CK (seed 11), switching at a long tREFI (seed 30), REFpb
at L + 16 CK with writes alone (seed 106), REFab at L + 17 CK (seed 121) and
REFab at a long tREFI in the large build (seed 2), and all five pass on
1997245. Writes alone to one row at tCCDS and tCCDL of 6 CK, in REFab mode at
a long tREFI, trip the write queue's starve bound in both PCs on 1997245
(``top_probe_one_s601_small``), while every BRESP comes within 157 cycles.

``top_probe_near_f_s202_small`` and ``top_probe_cross_f_s213_small`` run REFpb
mode just above the round limit *F*, where W_REFI is largest, and the second
commits 796 CK, below its *F* of 925 CK, half way through the traffic. On
8f03d8b (``make test TESTS='^top_probe_(near|cross)_f_'``) they pass with
worst waits of 580 and 5,026 cycles against progress bounds of 123,993 and
210,658 cycles for one line. They were picked from twelve such small runs and
two large ones outside the list, which all passed on ac52bd9 with worst waits
of 216 to 5,026 cycles. Near *F* the bound runs to a million cycles and more,
so these runs show that requests progress there but do not test the bound
closely.

``top_map_check_back_to_back_*`` makes the map of every port illegal, with
DRAM line-address bits 0 and 1 selecting the same bit, and then writes
INIT_REQ and UPDATE, one UPDATE, two UPDATEs and three UPDATEs on consecutive
APB accesses. A last case leaves only the highest port illegal and writes two
UPDATEs, so LAST must name that port. ERR_COUNT9 is read back to back after
the last write of each case. Every read formed late enough after that write's
access cycle must show one event per illegal port and request. That is 12
cycles for the check, one round of port visits (NUM_PORTS cycles) for each
earlier request of the run, and 2 cycles for the log, so 14 cycles for a
single request and 30 for three in the large build. The count must not change
in the next 300 cycles, and LAST must hold detail 2 and an illegal port. On revision 731b291
the small build passed and the large build counted 10 of 16, 8 of 8, 10 of
16, 12 of 24 and 1 of 2, the case of row R3-3 of the design review.

``top_bank_group_small`` commits T_BG_SEL with BA1 and BA0 as the bank-group
bits, then BA0 and BA3, and hands the same selection to the channel model,
which checks tCCDS, tCCDL, tWTRS and tWTRL on the groups it forms. Sequential
reads under the default map rotate through BA2 and BA3, so they stay in one
group and need tCCDL. Each write is followed by reads of the next two lines
and of the line 64 lines on. The test counts the pairs on the bus whose groups
the programmed and the reset selection disagree on, and fails if there are
fewer than 16 same-kind and 8 write-to-read pairs. With the channel model left
at the reset selection, the run reported 120 tCCDL and 92 tWTRL violations.

``top_batch_hold_small`` and ``top_batch_stop_small`` run the same traffic
with WR_HIGH 16, WR_LOW 4 and AGE_CAP 255. Every port streams 384 line reads
over the lower eight column pairs of row 0 in every bank, and its writes go to
the upper eight, so they are row hits too. A first group of 12 write lines
waits 200 cycles, and the hold test fails on any WR of the PC in that time.
A second group of 8 lines then takes the queue to 20, and the stop test
expects a batch of 32 WR (16 lines, give or take one) before the next RD.
With WR_HIGH 1 and WR_LOW 0 programmed, the hold test saw 24 WR in the hold
and failed. The stop test fails on the design (see the README's known
issues).

The ``top_line_order_*`` tests race writes against reads of one line. In
``same_id_small``, ``ids_small`` and ``fixed_read_large`` two reads of a line
(an INCR and a WRAP of one ID, INCRs of IDs 4 and 2, or the beats of one FIXED
read) wait behind an issue window that four reads fill while they wait
tRCDRD at 48 CK, and a narrow, FIXED or whole-line write of the line follows
with WR_HIGH at 1. ``split_small`` runs RL 8, WL 8, tRTW 3 and tRCDRD 36 or
48 with a whole-line write 0 to 23 cycles behind a 64 B read of a row not
open. ``random_small`` sends random reads of 16 IDs over four lines per port
with 30% writes and backpressure. On revision f5fc6ad all five failed at the
reference model's order or one-place check, and on 6a9e4bf all five passed.

``top_long_burst_small`` sends INCR writes and reads of 65 to 256 beats, both
ends included, with random sizes that keep each burst inside its 4 KB page and
with backpressure on every channel. Every page is then read back as one burst
of 256 beats of 16 bytes, and the reference model checks every beat. A copy
whose model wrapped the beat count at 64 failed with 2,810 errors.

The ``checker_*`` tests of ``review.list`` drive runs in which every command
and response was right but a checker stopped the run. In
``checker_starve_refpb_*`` every port streams single-line reads to the open
row of one bank under urgent REFpb (URGENT 1) at tREFI 1,500 CK, and every 300
cycles a 4-line read starts on another row of that bank. Each conflicting
read, from AR to its last beat, must finish within the age cap, a queue of
older row hits, the bound W_REFI on the oldest aged request with the tREFI
charges in its wait, the burst's other lines and the idle read latency. The
test computes W_REFI from the specification's formulas for the timing set and
fails where tREFI is not above 3R. W_REFI is not defined there, and the
specification bounds the wait only by its progress bound on a queued request,
which the test does not compute. ``checker_timing_*`` commit
a timing set drawn from each seed, with long tCCDS and tCCDL, RL 63 with
tRCD 48 and tRTW 57, a tRFCab up to 1,000 CK or a tRC well above tRAS plus
tRP, and a random refresh mode, URGENT and AGE_CAP. Random bursts over eight
rows of every bank follow, and after them single reads, which must finish
within the same bound. ``checker_power_*`` write DESKEW_REQ of port 1 zero
to eight cycles after PWR_IDLE.PD 6 or SR_ENTER, each delay from a new reset.
No window of the sweep, from its ACT to its closing PREpb, may meet a power
stay from PDE or SRE to the end of tXP or tXS after the exit, each window
must keep to DESKEW_LENGTH, the sweep must load the codes of our own sweep,
and after SR_ENTER exactly one SRE must follow, before or after the sweep.
``checker_window_length_small`` writes DESKEW_LENGTH from 256 to 10 after
the second RD of the fourth window of a sweep over LOW 0, HIGH 16 and STEP 8
on open eyes. That window must end normally, and every later one aborts
before its first command, so the sweep is abandoned after four aborts with
TRAIN_FAIL GROUPS 0x3F and KIND 3 and loads nothing.
``checker_window_gap_small`` sends the channel into self-refresh after the
second window and raises DESKEW_GAP from 64 to 1,500 during the gap. The
third window must open within 200 cycles of tXS after the SRX, because the
gap under way keeps 64, and the windows after it must be 1,500 cycles apart.

The ``aged_pick_*`` tests of ``aged.list`` judge the scheduler from the pins
alone. They match every RD and WR that the command decoder sees to the oldest
waiting line of its port with that bank, open row and column pair. A line
becomes the oldest aged one of its queue at its AR or W handshake plus
AGE_CAP, or when the last older line of its queue reaches the frame, if that
is later. From then to its first column command we count the cycles in which
no line of the other queue lies between its handshake and its first column
command. The count must stay within W, or W_REFI where the PC sent a REF or
RFM in the wait or in the tRFCab before it, plus 4 cycles for the insert and
for G to the frame, all computed from the live timing set. In these runs of
one kind alone each read must also finish within the line bound, from its AR
to its last beat. The failure names the younger lines of the same row that
were served while the line was the oldest aged one, and every run prints the
largest such number.

Each port keeps up to 30 single-line reads or writes in flight, so the queue
stays nearly full but never refuses an insert. ``aged_pick_read_row_*`` and
``aged_pick_write_row_*`` send them all to one row of one bank, with RL
63, WL 29, tRAS 2 CK, tRP 6 CK, tRTP 15.5 CK, tWR 5 CK, tRC 6 CK, tRCDRD 48
CK, tRCDWR 15 CK, tRRD 8 CK, tFAW 5 CK, tCCDS and tCCDL 6 CK, tCCDR 3 CK,
tWTRS 1 CK, tWTRL 20 CK, tRTW 57 CK, tRREFD 2 CK, tRFCab 1,000 CK, tRFCpb 83
CK and tREFI 7,089 CK, in REFab mode at URGENT 5. Every line then takes 4
cycles, so the window takes its picks at an even cadence. W is 143 cycles in
the small build and 318 in the large one. ``aged_pick_long_ccd_small`` starts
on the standard set, is updated to tCCDS 6 CK and tCCDL 11 CK under traffic,
and reads one row of each of two banks, where W is 277 cycles. Lines that
wait across the update are not checked. ``+CHECKERS_OFF`` switches the
design's assertions off, so that a run shows the test's own verdict.

Mixed reads and writes on 3 rows of 3 banks are not among these tests. The
specification states the line bound for reads only and W only while the
other queue is empty. Under such traffic a line of the other kind is nearly
always waiting between its handshake and its first column command, so the
pins show almost no cycle that W covers, and no stated bound applies to the
rest.

The ``top_aged_read_writes_*`` and ``top_aged_write_reads_*`` tests of
``aged.list`` put one aged request beside a steady stream of the other kind
on one port, with the standard set, reset values and REFpb mode. The port
takes a 64 B write in every cycle it can. In the small build the writes go to
random column pairs of one row in each of banks 8, 10 and 15, which stay
open, and they merge in the queue, so about 0.9 writes a cycle are answered.
In the large build they go to random rows of every bank but the reads'. From
cycle 932 of the stream one read of row 14987 follows, in a bank that no
write touches (bank 1, or 55 in the large build on ports 3 and 7). The
``conflict`` runs read that row of bank 15 instead, or in the large build of
bank 55, which the writes then share on other rows. ``rows_small`` reads
three rows of bank 1 20 cycles apart, and ``banks`` row 14987 of three banks
20 cycles apart (1 to 3, or 21 to 23 on port 5 of the large build). Each read
must end, from its AR to its last beat, within the specification's line bound
beside the other queue, AGE_CAP + ceil(2 x Q x (tCCDL + T) / 3) + W_REFI,
plus ceil(2 x tCCDL / 3) for its second burst, ceil(RL / 3) and 12 cycles of
the port. That is 1,289 cycles in the small build and 4,163 in the large one.
The ``top_aged_write_reads_*`` tests are the converse. The port reads random
column pairs of one row in each of banks 8, 10 and 15, and one write of row
14987 (bank 1, or 55 in the large build) must reach the frame with its first
WR within the same line bound plus 4 cycles from its W handshake. These row
hits are aged at the reset AGE_CAP only in the large build, whose queue holds
64 of them, so the small build runs at AGE_CAP 16 (1,224 cycles, and 4,146
in the large build). Each stream stops once its requests are served or
past their bound, so a run that fails still ends early, and prints the wait
and the requests of the other kind answered meanwhile.

The ``deskew_bank0_*`` tests of ``bank0.list`` check that requests to bank 0
get their turn between deskew windows. Port 0 of the small build trains on
row 6904 of bank 0, with eyes that pass at every code, while two single-line
reads of random other rows of bank 0 are always waiting, each on its own ID.
Each read must end, from its AR to its last beat, within the read bound
above plus one DESKEW_LENGTH and ceil((tRP + tRCD) / 3) for the reopen after
the window's PREpb. With the standard set and the reset DESKEW_LENGTH of 256
that is 1,175 cycles. The ``refab``, ``refpb`` and ``gap3`` lines run the
reset sweep for 8,000 cycles at DESKEW_GAP 4 and DESKEW_INTERVAL 30 (3 and 60
in ``gap3``), and every window must stay within DESKEW_LENGTH and DESKEW_GAP.
The ``sweeps`` and ``periodic`` lines run three sweeps of 51 windows (codes 0
to 96 in steps of 4), requested one after another at DESKEW_GAP 4 or
repeating at DESKEW_GAP 3 and DESKEW_INTERVAL 60. Each sweep must end with
DESKEW_BUSY low, no DESKEW_FAIL and the codes of the testbench's sweep model,
within its windows times DESKEW_LENGTH plus the larger of DESKEW_GAP and the
line bound plus the reopen and 3 cycles (59,007 cycles). ``gap0`` runs the
requested sweeps at DESKEW_GAP 0, the least value the register takes.

``deskew_bank0_scan_small`` runs the reset sweep at DESKEW_GAP 0 and sends one
read of bank 0 per window, at an offset from the window's ACT that grows by
one cycle per window from 0 to 47. Some reads are thus inserted in the last
cycles of a hold and some just after its release. At the closing PREpb of
every eighth window it requests an MRS-only update of the channel and sends a
read beside it. Each read must end within the bound above plus 60 cycles for
every update requested during its wait, the command-bus stall that an
MRS-only update may cause.

``deskew_bank0_stream_large`` streams single-line row hits to bank 0 of every
port, with at most four bursts open per port and a 4-line read of another row
of bank 0 every 300 cycles, in REFpb mode at URGENT 1 and tREFI 1,500 CK.
Every 1,000 cycles DESKEW_GAP is drawn from 4 to 64 and every port is asked
for a sweep with the reset values, and one time in three a random channel
gets an MRS-only update. W_REFI is not defined there, and the
specification's bound is the progress of one line in every two tREFI. We
count only the lines queued ahead of the read, the four hits and 4 for each
conflicting read still open on its port, and give each line one window and
reopen as well. A read with no other conflicting read open must then end
within 64 + 8 x (1,000 + 256 + 14) + 18 = 10,242 cycles of its AR.

The ``sched_live_*`` tests of ``bank0.list`` run random single-line reads and
writes on 3 rows of 3 banks per port of the small build from the reset
values, on seeds 1 to 4. Every 0 to 8 cycles one register that software may
write under traffic is written: SCHED0 in half of the writes, with BG_AWARE,
IDLE_CLOSE and AGE_CAP (16 or more) drawn each time, or else SCHED1, REFRESH,
DESKEW_LENGTH, DESKEW_GAP or IRQ_ENABLE. The queue checker and the reference
model judge the run, and BG_AWARE must change at least 10 times.

Runs before and after the refresh and pick mends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests that came with the two mends of this release were run on the RTL
before them (``rtl/`` of 1997245) and after them (5873388, whose ``rtl/`` is
that of 268a1f0), each time with the testbench of 5873388. The small and the
large tests went through ``make test TESTS='...' SIM_JOBS=1`` in two separate
runs, so that at most one large test ran at a time. The refresh unit tests do
not build on 1997245 with the file list of 5873388, which names the refresh
mode checker that came with the mend, so the copy before the mends takes
``dv/unit/refresh/tb_refresh.f`` of 1997245 as well. The cycles are those of
the whole run, up to the stop where a run was stopped, and W includes the 4
cycles of the insert.

.. list-table::
   :header-rows: 1

   * - Tests
     - 1997245
     - 5873388
     - Cycles on 1997245
     - Cycles on 5873388
   * - ``top_refpb_least_small``, ``_u1_small``, ``_u4_small``,
       ``_above50_small``, ``_above100_small``, ``_set2_small``
     - fail, a request past the wait bound
     - pass
     - 27,287 to 31,223
     - 15,515 to 15,725
   * - ``top_refpb_least_large``
     - fail, a request past the wait bound
     - pass
     - 50,447
     - 8,912
   * - ``top_refpb_least_standard_small``, ``_standard_large``
     - pass
     - pass
     - 15,638 and 14,512
     - 15,501 and 8,917
   * - ``top_probe_s11_small``, ``_s30_small``, ``_s106_small``,
       ``_s121_small``
     - pass
     - pass
     - 12,482 to 13,915
     - 12,481 to 13,938
   * - ``top_probe_s2_large``
     - pass
     - pass
     - 6,961
     - 7,065
   * - ``top_probe_one_s601_small``
     - fail, assertion ``a_write_starve_bound`` in both PCs (the
       testbench's own checks pass)
     - pass
     - 12,480
     - 12,485
   * - ``refresh_round_limit``, ``_small``
     - fail, no REFab at the round limit and no REFpb one CK above it
     - pass
     - 20 tREFI
     - 20 tREFI
   * - ``aged_pick_read_row_small``, ``_s2_small``
     - fail, the oldest aged read waits up to 420 and 566 cycles against
       W of 147
     - pass
     - 6,566 and 6,558
     - 6,579 and 6,579
   * - ``aged_pick_write_row_small``
     - fail, the oldest aged write waits up to 880 cycles against W of
       147, and assertion ``a_write_starve_bound``
     - pass
     - 6,512
     - 6,523
   * - ``aged_pick_long_ccd_small``
     - fail, a read past its line bound (1,084 cycles against 1,083), and
       assertion ``a_read_starve_bound``
     - pass
     - 4,787
     - 12,673
   * - ``aged_pick_read_row_large``
     - fail, the oldest aged read waits up to 768 cycles against W of 322
     - pass
     - 3,860
     - 3,878
   * - ``aged_pick_write_row_large``
     - fail, the oldest aged write waits up to 1,426 cycles against W of
       322, and assertion ``a_write_starve_bound``
     - pass
     - 2,703
     - 2,706
   * - ``txq_offer_cadence_q64``
     - fail, a read held off for 4,000 cycles at a grant period of 8
       while 442 younger reads passed it
     - pass
     - 7,979
     - 4,677
   * - ``txq_offer_cadence_q32``
     - pass, at most 2 younger reads passed
     - pass
     - 3,096
     - 3,263
   * - ``txq_window_order_q64``, ``_q32``
     - fail, a read overtaken by 209 and 117 younger row hits
     - pass
     - 3,271 and 3,143
     - 3,271 and 3,143

Every test passes after the mends. Eight of the 27 also pass before them, so
they do not show either fault. The two runs of the standard set are meant to
pass there, because its REFpb round leaves enough of tREFI. The five
``top_probe_*`` seeds no longer draw the configurations they were kept for,
and ``txq_offer_cadence_q32`` finds its read served within 244 cycles on
1997245 at both grant periods. The refresh fault is therefore shown at the top
level only by the seven ``top_refpb_least_*`` runs of sets 1 and 2.

Runs before and after the aged-request mends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``top_aged_read_writes_*`` and ``top_aged_write_reads_*`` tests were
run with the testbench of ee2eade on the RTL before the mends of the pick,
the ACT choice and the issue window (``rtl/`` of fd4e0c6, in a copy of the
tree) and after them (``rtl/`` of d88eb42), through ``make test`` with
``SIM_JOBS=2`` and a ``TESTS`` filter that selects them. The waits are from the AR to
the last beat of each read, or from the W handshake to the first WR of the
write, and the cycles are those of the whole run. Before the mends every
stream stopped at the bound, and the requests were served only after it.

.. list-table::
   :header-rows: 1

   * - Tests
     - fd4e0c6
     - d88eb42
     - Cycles on fd4e0c6
     - Cycles on d88eb42
   * - ``top_aged_read_writes_small``
     - fail, 1,386 cycles against 1,289, no RD while the writes ran
     - pass, 101 cycles
     - 2,759
     - 1,485
   * - ``top_aged_read_writes_conflict_small``
     - fail, 1,361 cycles, and assertion ``a_write_starve_bound``
     - pass, 116 cycles
     - 2,734
     - 1,500
   * - ``top_aged_read_writes_rows_small``
     - fail, 1,428 to 1,431 cycles
     - pass, 101 to 117 cycles
     - 2,844
     - 1,541
   * - ``top_aged_read_writes_banks_small``
     - fail, 1,445 to 1,480 cycles
     - pass, 98 to 101 cycles
     - 2,858
     - 1,524
   * - ``top_aged_write_reads_small``
     - fail, 1,283 cycles against 1,224
     - pass, 37 cycles
     - 2,689
     - 1,516
   * - ``top_aged_read_writes_large``, ``_p7_large``
     - fail, 4,244 and 4,251 cycles against 4,163, no ACT of the read's row
       while the writes ran
     - pass, 99 and 98 cycles
     - 5,725 and 5,732
     - 1,601 and 1,597
   * - ``top_aged_read_writes_conflict_large``
     - fail, 4,247 cycles
     - pass, 95 cycles
     - 5,728
     - 1,595
   * - ``top_aged_read_writes_banks_large``
     - fail, 4,260 to 4,295 cycles
     - pass, 101 to 105 cycles
     - 5,781
     - 1,638
   * - ``top_aged_write_reads_large``
     - fail, 4,277 cycles against 4,146
     - pass, 85 cycles
     - 5,791
     - 1,741

Every test fails before the mends and passes after them. A read beside a
stream of about 0.9 writes a cycle in the small build, or 0.5 in the large one,
is served about 100 cycles after its AR while the writes go on.

Runs before and after the bank 0 and BG_AWARE mends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``deskew_bank0_*`` and ``sched_live_*`` tests were run on the RTL before
the mends of the deskew windows and of the queue checker (``rtl/`` of
fd4e0c6) and after them (d88eb42), each time with the testbench of 6902172,
which 874e60c changes only by dropping the xfail marks, through ``make test TESTS='^(deskew_bank0|sched_live)' SIM_JOBS=2``. The
cycles are those of the whole run, up to the stop where a run was stopped.

.. list-table::
   :header-rows: 1

   * - Tests
     - fd4e0c6
     - d88eb42
     - Cycles on fd4e0c6
     - Cycles on d88eb42
   * - ``deskew_bank0_refab_small``, ``_refpb_small``, ``_gap3_small``
     - fail, the first read of bank 0 still open 1,176 cycles after its AR
       (bound 1,175), with 30 windows and no host ACT to bank 0
     - pass, reads at worst 171 to 231 cycles
     - 1,509
     - 8,397 to 8,407
   * - ``deskew_bank0_sweeps_small``, ``_periodic_small``
     - fail, a read of bank 0 still open 1,176 cycles after its AR in the
       first sweep, with 29 windows and one host ACT to bank 0
     - pass, reads at worst 168 and 208 cycles, sweeps in 4,360 to 4,725
       cycles
     - 1,508
     - 13,858 and 14,060
   * - ``deskew_bank0_gap0_small``
     - fail, as ``_sweeps_small``
     - pass, reads at worst 168 cycles, sweeps in 4,423 to 4,549 cycles
     - 1,508
     - 13,858
   * - ``deskew_bank0_scan_small``
     - fail, 37 of 188 reads past their limits, the worst still open 7,871
       cycles after its AR
     - pass, reads at worst 164 cycles beside 113 windows and 14 updates
     - 26,239
     - 8,328
   * - ``deskew_bank0_stream_large``
     - fail, a 4-line read of port 6 still open 10,342 cycles after its AR
       (limit 10,242), with 151 windows
     - pass, reads at worst 425 cycles
     - 15,724
     - 7,209
   * - ``sched_live_s1_small`` to ``_s4_small``
     - fail, assertion ``a_cand_loaded_partner`` alone, 7 to 24 times from
       cycles 355 to 986 on, with every read right
     - pass
     - 3,505 to 3,567
     - 3,476 to 3,541

Every test fails before the mends and passes after them. The ``gap0`` and
``scan`` lines were added after the mends, and their runs before them took
the test file of 6898869 into the same copy. Before them a
window of port 0 came about every 40 cycles, and the stopped reads of the
small build had seen at most one host ACT to bank 0 in all those windows.

Runs before and after the window's pass counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window's pass counts (d3616d7) were run against an exported copy of the
RTL before them (68d2780), with the testbench of d3616d7, through
``make test TESTS='...' SIM_JOBS=2``.

.. list-table::
   :header-rows: 1

   * - Tests
     - 68d2780
     - d3616d7
   * - ``txq_read_beside_writes_q64``, ``_q32``
     - fail, the read held off for the whole 2,700-cycle stream in each of
       three rounds
     - pass, the read done 33 to 35 cycles after its insert
   * - ``txq_window_partner_slow_q64``
     - fail, the read of SID 1 done 503, 3,311 and 2,612 cycles after its
       pick and held off for 4,000 cycles in one round
     - pass, 38 to 44 cycles after its pick

``txq_bg_aware_toggle_q64`` and ``_q32``, which write BG_AWARE every 1 to 12
cycles under random traffic, failed at ``a_cand_loaded_partner`` (12 and 21
times) with the queue checker of fd4e0c6 and pass with that of 68d2780.

To tell the window's part in the aged-request runs above from that of the
pick and the ACT choice, the ``top_aged_*`` tests of the small build and the
two large read tests were also run on a copy of d88eb42 whose
``rtl/txq/chw_txq_window.sv`` is that of fd4e0c6. There the small tests
still fail, the reads served only after the stream (1,063 to 1,188 cycles
from AR to the last beat, the write 1,001 cycles from W to its first WR),
and ``a_cand_passed`` fires 945 to 1,089 times in each, while
``top_aged_read_writes_large`` and ``_p7_large`` pass at 99 and 98 cycles.
The small build's case thus needs the window's pass counts, and the large
build's case the mend of the ACT choice.

The scheduler and performance tests (``sched_*`` and ``top_perf_*``, 54
runs) passed on both revisions but for the known failures, and
``top_perf_random_small`` passed after the change. Their run lengths moved
by at most 6.3% either way (``sched_mix_small`` 3,755 and 3,517 cycles,
``sched_mix_large`` 2,519 and 2,672).

.. list-table::
   :header-rows: 1

   * - Test
     - 68d2780
     - d3616d7
   * - ``top_perf_sequential_small``, % of peak per port
     - 94.8, 94.4
     - 93.1, 92.9
   * - ``top_perf_sequential_large``, % of peak
     - 96.1 to 96.2
     - 95.5 to 96.0
   * - ``top_perf_random_small``, % of the activate bound
     - 90.4, 89.9
     - 90.4, 90.2
   * - ``top_perf_random_s2_small``, % of the activate bound
     - 90.6, 91.1
     - 90.5, 91.0
   * - ``top_perf_random_large``, % of the activate bound
     - 92.4 to 94.3
     - 91.8 to 94.3
   * - ``top_perf_random_s2_large``, % of the activate bound
     - 93.2 to 94.5
     - 92.5 to 94.1

The register limit was then raised from two to three (659ab16). The CI
rehearsal of f5873d8, whose RTL is that of d88eb42 with the limit of two,
failed ``top_wake_stream_refpb_small`` and ``_large``, which passed before:
the data-bus use after a wake fell to 89.2% (small) and 89.0% (large, odd
ports) against 90%. With three, ``top_wake_stream_refpb_small`` passes at
92.3% and 92.0%, and the small build's sequential and random figures are
those of 68d2780 again, so ``top_perf_random_small`` (90.4% and 89.9%) is a
known failure again. On an exported copy of the limit of three,
``top_perf_sequential_large`` gave 95.7 to 96.3% of peak,
``top_perf_random_large`` 92.9 to 94.8% and ``top_perf_random_s2_large``
92.6 to 94.2% of the activate bound, and ``txq_read_beside_writes_*`` served
the read 35 to 38 cycles after its insert. Synthesis of ``chw_txq`` alone at the large build's
parameters (the settings of ``make synth-units``, one thread) met 2083 ps
with 44 ps to spare on d88eb42 and with 37 ps with the old window in its
place. The window's latest path, from the read insert port into a candidate
register, had 44.1 ps and 48.1 ps of slack.

Release soak
~~~~~~~~~~~~

Before the release we ran the top-level tests that draw random traffic again
on seeds that no list uses, looking for data corruption and hangs that the
fixed seeds miss. Each run kept the plusargs of its list line and changed only
the seed. The runs went through the runner of ``make test`` with a private list,
on revision 9b24cf7, two at a time.

.. list-table::
   :header-rows: 1

   * - Build
     - Tests (one run per seed)
     - Seeds
     - Runs
     - Cycles
     - Result
   * - small
     - ``top_random`` 6, ``top_random_s2`` 2, ``top_perf_random`` 3, ``top_reset`` 3, ``top_reset_edges`` 2, ``sched_storm`` 3, ``sched_mix`` 3, ``sched_storm_reset`` 2, ``sched_mix_reset`` 2, ``sched_refresh`` 2, ``sched_slow_set2``, ``top_refresh_modes`` 2, ``top_refi_change_refpb``, ``top_mrs_saturated`` 2, ``top_train_mix`` 2, ``top_train_deskew_periodic`` 2, ``top_pwr_self_refresh``, ``top_pwr_down_refresh``, ``top_grant_same_cycle``, ``top_rmw_fill`` 2, ``top_exclusive``, ``top_raa_rfm_rfm1_arfm1_l3``, ``top_pickq_deskew``
     - 1001 to 1046
     - 46
     - 376,779
     - 44 passed, 2 failed
   * - small
     - ``top_pwr_race_pde``, ``top_pwr_race_sre``, ``top_pwr_sr_update``, ``top_train_update_race``, ``top_refi_change_1500_refab``, ``sched_starve_refpb``, ``top_grant_spill``, ``top_relief_batch``, ``top_wake_stream_refpb``, ``top_arfm_retarget``, ``top_dbi_srx``, ``top_reset_first_edge``, ``top_pwr_reset_pd``, ``top_train_reset_deskew``, ``top_ordering``, ``top_random`` 3
     - 1101 to 1118
     - 18
     - 123,280
     - 18 passed
   * - large
     - ``top_random`` 6, ``top_random_s2`` 2, ``top_perf_random`` 2, ``top_reset`` 2, ``top_reset_edges`` 2, ``sched_storm`` 3, ``sched_mix`` 3, ``sched_storm_reset`` 2, ``sched_mix_reset``, ``sched_refresh`` 2, ``sched_slow_set3``, ``top_refresh_modes``, ``top_refi_change_1500_refpb``, ``top_mrs_saturated`` 2, ``top_train_mix`` 2, ``top_train_deskew_periodic``, ``top_pwr_self_refresh``, ``top_pwr_down_refresh_pb``, ``top_arfm_change``, ``top_grant_same_cycle``, ``top_rmw_fill``, ``top_exclusive``, ``top_pickq_deskew``
     - 2001 to 2040
     - 40
     - 276,200
     - 40 passed
   * - large
     - ``top_pwr_race_sre``, ``top_pwr_sr_update``, ``top_train_update_race``, ``top_refi_change_1500_refab``, ``sched_starve_refpb``, ``top_grant_spill``, ``top_relief_batch``, ``top_wake_stream_refpb``, ``top_arfm_retarget``, ``top_dbi_srx``, ``top_reset_first_edge``, ``top_ordering``
     - 2101 to 2112
     - 12
     - 78,023
     - 12 passed

The 116 runs took 854,282 cycles in all. No run returned wrong read data,
lost, duplicated or misordered a response, gave a wrong response code, hung or
broke a rule of the channel model, and no run ended with a burst still open. The two failures are ``top_perf_random`` on
seeds 1010 and 1011, where one port reached 89.7% and 89.4% of the activate
bound. They repeat when run alone and are the miss of the known issue of
``top_perf_random_s2_small``. The large build's runs of that test reached
92.3% to 94.6%. No soak seed was added to the lists.

We also checked that the data checks can fail. A copy of the channel model,
outside the project, returns the burst of the neighbouring column for the
first host read after a chosen event whose two bursts differ. We ran it in 23
tests of the small build, and the reference model flagged the wrong byte in
each of these:

.. list-table::
   :header-rows: 1

   * - Event before the read
     - Tests that failed on it
   * - any read
     - ``top_random``, ``top_rmw_fill``, ``top_ecc_pins`` (with one pin failed by injection)
   * - SRX
     - ``top_dbi_srx``, ``top_pwr_sr_idle``, ``top_pwr_sr_update``
   * - PDX
     - ``top_pwr_down``, ``top_pwr_down_share``, ``top_wake_stream_refpb``
   * - first MRS after initialization
     - ``top_mrs_saturated``, ``sched_slow_set2``
   * - deskew window or WDQS-to-CK alignment
     - ``top_train_deskew_periodic``, ``top_train_wdqs``, ``top_train_mix``

Every read and write response goes through the reference model. Nine power,
refresh and training tests (``top_pwr_self_refresh``,
``top_pwr_down_refresh``, ``top_pwr_race_sre``, ``top_pwr_raasrf_edge``,
``top_pwr_sr_stays``, ``top_pwr_residency_refab``,
``top_refresh_wake_refab``, ``top_refi_change_refpb`` and
``top_train_deskew_example``) used to read only never-written zero bursts
after the event, where the planted fault changed nothing. They and the other
runs of their test tasks now write random full lines before the event and
read them after it, so every 32 B burst they read differs from its
neighbours and from the same column of the next row.
``top_pwr_self_refresh`` and ``top_pwr_raasrf_edge`` write the two lines that
the hammer reads, and the self-refresh test then waits for refresh to take
the two ACT off the bank's RAA before it counts. ``top_pwr_race_*`` writes
its three lines, and ``top_pwr_down_refresh_*`` reads back the lines that
open its rows after the idle time. ``top_pwr_sr_stays`` and
``top_pwr_residency_*`` write the first 64 lines of every port (every column
of four banks) before the first stay and read them after the last. The stays
test writes them after its first refresh lag measurement, because written
right after initialization they left no REFab after a device accrual in the
three tREFI that follow. ``top_refresh_wake_*`` writes the 256 streamed lines
and its first read, and ``top_refi_change_*`` and
``top_train_deskew_example_*`` write the 4096 lines their traffic uses before
the first tREFI change or training window.

The acceptance runs (``top_perf_random``, ``top_perf_sequential``) write
random data to every line they will read before the warm-up starts, and wait
for the writes to finish. That is 10,000 sequential lines per port, one a
cycle over the warm-up and window and so above the data bus peak, or the
lines of the activate bound over the same time plus 1,000 random ones. The
random writes leave three REFab postponed, which a start right after
initialization does not have, so the test waits until the idle controller has
paid them (958 cycles in the large build, about 1,500 in the small one).
Without that wait the window paid them, and the large build reached only
85.7% to 88.3% of the activate bound. The test then checks that the
reference model knows every burst of those lines, and after the run that no
read beat came back SLVERR or poisoned, while the model compares the data of
each beat. The figures are taken over the same window of 8,000 cycles after
a warm-up of 2,000 as before, and the README gives them beside the earlier
ones.

We ran every list line of the changed test tasks once in both builds with
``make test``, two at a time, on revisions 0bad4ae and e278d43 (the second
moves the writes of the stays test). Of the 48 runs, 42 passed. The two
runs of ``top_pwr_race_pde_*`` failed on their calibration, as described
below. The other four,
``top_train_deskew_example_rdbi_*`` and
``top_train_deskew_example_wdbi_*``, read 00 after the deskew round over
lines that the device had received low. The write response comes before
the data reaches the device, and the test moved the write eyes away from
code 0 right after the last response, so the last posted writes of a port
were sampled off the eye. The test now waits until every PC has seen the
WR bursts of its 8192 line halves, and 64 cycles for their data, before it
moves the eyes. With that change the eight runs of the test pass, as does
the small read DBI run at revision 5cd5633 where the failure was first
seen. At eaa09be that run passed without the change only because its
writes happened to reach the device before the eyes moved. With the wait
taken out again, the channel model's off-eye write check failed
``top_train_deskew_example_small`` and ``top_train_deskew_example_rdbi_small``
at the write, on 56 host write bursts each. With the copy of
the channel model that swaps the two bursts of every line read, outside the
project, ``top_perf_sequential_small`` failed on all 13,986 read beats and
``top_pwr_sr_stays_small`` on all 128. We did not repeat that run for the
other changed tests.

The power-down race failed because its third write, the only one to row 2,
got its B response while still queued and went to the device after the
calibration read. Its tWR and the PREab then stretched the distance that
the test measured, and the sweep entered power-down at every offset. The
test now waits for power-down after the writes, so the calibration read
wakes the channel as the read of every sweep step does. With that change
``top_pwr_race_pde_small`` and ``top_pwr_race_pde_large`` passed once each
in ``make test``, and their xfail marks are removed. Both builds measured
41 cycles and cancelled the entry at four of the ten offsets, with zero
channel model violations. ``top_pwr_race_sre_small`` also passed after the
change, which leaves its self-refresh path as it was.

In other tests, the count of bytes compared that a test prints includes bytes
without an expected value. After a reset the model forgets memory, because
the DRAM is reset too, so a read of a line not written since is not compared.
A test passes with bursts still open unless it waits for
them itself. At the top level the ECC check symbols on the pins are checked
only through the read back, not against the code itself.
The ECC pin check can fail too. Copies of the channel model that swapped the
two check symbols of one write burst, or flipped one ECC0 bit of one burst,
only as the check sees them, failed ``top_random_small`` and
``top_ecc_off_small`` with one ``V_WR_ECC`` violation each, while their read
backs compared the same bytes as without the fault. A copy of the testbench
that hands a channel the ECC_EN standing at the commit, not the one copied at
the request, failed ``top_ecc_update_busy_small`` with 857 ``V_WR_ECC``
violations. In the four ``top_ecc_update_*`` tests no write in the new mode
was commanded between a commit and the STATUS read that showed it, so the
change of mode inside that window is exercised only by the channel model's
case ``model_data_wr_ecc_update``.

Assertions
----------

The checkers in ``rtl/sva`` are bound to the modules they check and are
disabled while that module is in reset. The top-level testbench reads all of
them and each unit testbench those of its unit, and a failed assertion fails
its test. A submodule without a checker of its own, such as a queue of
``chw_txq`` or a placement stage of ``chw_slot_pack``, is checked through the
checker of its parent. The FIFOs and data-path queues keep a reference copy
of what was pushed, so every pop is compared with the oldest push, and the
RAA checker recomputes each counter step from the refresh management rules.
The debt-limit refresh test loads the RAA counters by backdoor, so it
switches that checker off for the one edge of the load.

Lint of the shipped builds does not read the checkers. A separate Verilator
lint run of both builds with the checkers added reports no errors. It warns
of unused signals and widths in the checkers of ``chw_axi_rd_split``,
``chw_csr``, ``chw_excl_monitor``, ``chw_pwr``, ``chw_recfg_lane``,
``chw_refresh_pc`` and ``chw_txq``.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - What it asserts
   * - ``chw_fifo_checker``
     - ``chw_fifo``
     - no push while full and no pop while empty, count in range and equal to the pushes not popped, pops in push order with their data
   * - ``chw_skid_buffer_checker``
     - ``chw_skid_buffer``
     - registered ready, output held stable while stalled, skid entry drained before later arrivals
   * - ``chw_ram_1r1w_checker``
     - ``chw_ram_1r1w``
     - known enables and addresses
   * - ``chw_age_matrix_checker``
     - ``chw_age_matrix``
     - an inserted entry is the youngest, at most one grant per port, only to a requester of the highest rank, and a grant whenever an entry requests
   * - ``chw_axi_port_checker``
     - ``chw_axi_port``
     - AXI channels stable while waiting, legal AW and AR, no ready in reset, queue inserts stable, R bursts not interleaved
   * - ``chw_axi_rd_split_checker``
     - ``chw_axi_rd_split``
     - AR entry and beat register held until taken, ARREADY after reset, burst continuity
   * - ``chw_axi_burst_split_checker``
     - ``chw_axi_burst_split``
     - beat held stable while stalled, AxLEN + 1 beats per burst with first and last flags, burst popped with its last beat
   * - ``chw_addr_map_checker``
     - ``chw_addr_map``
     - output stage held stable while stalled, ready and load of the stage register
   * - ``chw_axi_id_chain_checker``
     - ``chw_axi_id_chain``
     - per-ID order (no slot starts ahead of an older slot of its ID), one chain tail per ID, allocation of free slots only, unblock of the own successor only
   * - ``chw_axi_rd_checker``
     - ``chw_axi_rd``
     - ROB rows allocated free and released once, ready ring bounds, R engine loads
   * - ``chw_axi_wr_checker``
     - ``chw_axi_wr``
     - registered ready, W paired with its AW, burst slots, B order and round robin
   * - ``chw_axi_wbuf_checker``
     - ``chw_axi_wbuf``
     - no queue overflow, the RAM port written whenever data waits, a lone arrival written directly, and every read returning the newest data of each written byte, also of writes still queued or arriving in the read's cycle
   * - ``chw_excl_monitor_checker``
     - ``chw_excl_monitor``
     - one reservation per ID, no reservation left over bytes a write line covers, also one set in the same cycle
   * - ``chw_txq_checker``
     - ``chw_txq``
     - queue counts and ready, single content match, no duplicate window entry, one-hot offers, ACT only to closed and PRE only to open banks, pick readiness, starvation bounds, a column offer that cannot be taken chosen again or outranked in the next choice, a candidate loaded beside a busy one able to follow it 2 CK later, quiesce
   * - ``chw_txq_order_checker``
     - ``chw_txq``
     - read-after-write and write-after-write waits name a queued write of the same line and hold the waiting entry back until it retires
   * - ``chw_txq_free_checker``
     - ``chw_txq_free``
     - the offered entry is free, its one-hot form matches, and a queue with two free entries is never reported full
   * - ``chw_bank_timer_checker``
     - ``chw_bank_timer``
     - every row and column grant legal for its bank, all-bank and per-bank refresh only to closed banks, ready masks held, tFAW order
   * - ``chw_chan_timer_checker``
     - ``chw_chan_timer``
     - tRREFD, tMRD, tMOD, tRDMRS and exit masks
   * - ``chw_slot_pack_checker``
     - ``chw_slot_pack``
     - one row grant per PC, grants only to candidates and carrying their command and tags, no overlap with an ACT, falling-edge PRE pairing, MRS and power commands alone, APAR
   * - ``chw_refresh_checker``
     - ``chw_refresh_pc``
     - postponement, pull-in and tREFI window limits per SID, REFpb once per round, holds and fallback, no ACT at RAAMMT
   * - ``chw_refresh_raa_checker``
     - ``chw_refresh_raa``
     - each RAA counter against a reference count (ACT adds one, REF subtracts RAA_CNT_DEC and RFM subtracts RAAIMT, with a floor of zero), threshold flags and the zero flag
   * - ``chw_recfg_checker``
     - ``chw_recfg_lane``
     - MRS and PRE only with idle queues and refresh, commit with the data paths idle, drain and mode order
   * - ``chw_recfg_arfm_checker``
     - ``chw_recfg``
     - target level held through a change and written on every channel, only after every RAA drained, no request dropped
   * - ``chw_dp_queue_checker``
     - ``chw_dp_queue``, ``chw_dp_shift_queue``
     - pushes and pops in port order, no overflow or underflow, count equal to the pushes not popped, each popped head valid and equal to the next push
   * - ``chw_dp_ram_queue_checker``
     - ``chw_dp_ram_queue``
     - pushes in port order, no overflow, no read of the row written, the oldest entry read every cycle and output a cycle later with its data
   * - ``chw_wdp_checker``
     - ``chw_wdp``
     - write latency, staging slots, bursts apart on the bus, whole CK lanes, idle pins, state cleared by a DRAM reset
   * - ``chw_rdp_checker``
     - ``chw_rdp``
     - read latency, every captured burst tagged, assembly lookup, queue overflow, DBI state reset after SRX, event counts pushed equal to the lanes' reports and every count pushed passed on once
   * - ``chw_train_checker``
     - ``chw_train``
     - MR8 handshake, alignment and deskew window start (never under a power entry), WDQS runs in whole cycles, windows only in the active state, window length and gap against the values that govern them, candidates held until granted, one report per run
   * - ``chw_pwr_checker``
     - ``chw_pwr``
     - entry from the active state with banks closed and the training entry flag up since the cycle before, exits from the matching state, minimum stay, holds and status
   * - ``chw_pwr_channel_checker``
     - ``chw_channel``
     - power commands on both PCs together and alone, quiet while powered down, exit times before the next command
   * - ``chw_csr_checker``
     - ``chw_csr``
     - APB setup and access phases, stable while waiting, wait-state bound, no write on error, request pulses, interrupt equal to status and enable
   * - ``chw_csr_errlog_checker``
     - ``chw_csr_errlog``
     - error counts add exactly the events presented two cycles before or saturate, never drop, and move only on an event
   * - ``chw_csr_map_check_checker``
     - ``chw_csr_map_check``
     - waiting requests per port equal to a reference count of 7 at most, each taken within one visit round, one report per taken request of an illegal map and none otherwise

Continuous integration
----------------------

``.ci/run`` installs what the flow needs and then starts six make targets
side by side: ``test``, ``coverage``, ``mutants``, ``formal``, ``lint`` and
``elab``. The steps share one job slot per core (``scripts/slot.sh``). Every
simulation, Verilator run, compile job and proof task takes a slot, so the
steps together keep to the core count, and a step that runs out of work
leaves its cores to the others. A compile of the top level for coverage
takes up to four slots at once, which it gathers one by one under a lock,
so that two such compiles never each hold part of what the other waits for.
Lint and elab are single processes and run outside the slots. Coverage
counts the cover points from the test step's logs, so that last part of it
waits until the test step has ended. Each step writes ``build/ci/STEP.log``,
and the run prints the wall and processor time of every step and, at the
end, the processor time of the whole run. A step fails on any failed,
crashed, timed-out or unparsed check, and the run fails when a step fails.

The test runner compiles each file list, top and parameter set once, with
its first test. The other tests of that build run in families, one family
per build and test name, one test after another on a copy of the build's
cache of the family's own, so that each run starts from the code its sibling
built. A run still compiles the code that the tests before it did not
reach, on one build thread beside the simulation, so a test pays for its own
run and for part of a compile.

CI aims at 30 minutes on eight cores and must end within 35. Its processor
time must stay under about 12,000 s, so that a machine with two cores still
ends within two hours. Two rehearsals were run for release 1.3, each on a
clean clone with an empty home, while the layouts of the release ran beside
them. The one on f5873d8, whose RTL had the issue window's register pass
limit at two, failed its test step: ``top_wake_stream_refpb_small`` and
``_large`` fell below 90% after a wake, and ``top_refresh_debt_small`` and
``_large`` stopped their traffic by deleting write data whose addresses had
gone out, so writes stayed open. Its coverage step failed on the training
window's exclusion, whose line had moved. The limit went to three, the two
refresh tests keep the data of sent addresses, and the exclusion follows its
line. The rehearsal on 0e42f12 then passed test (747 tests, 739 passed and 8
known failures, 12,151 s of processor time), mutants, lint and elab in 2,622
s, while coverage and formal failed because the disk had filled up with
layout files. Both were run again alone on the same clone with the disk
cleared (see the table of measured results in the README). The run on
a51d5ce, the RTL of release 1.2, passed
every step in 2,047 s, within the 35-minute limit, and took 15,753 s of
processor time, above the aim: 12,105 s in the test step (715 tests, 706
passed and 9 known failures), 1,659 s in coverage, 1,223 s in formal, 573 s
in mutants and 188 s in lint. The run on 8cce741, the RTL of
release 1.1, passed every step in 2,576 s and 16,972 s of processor time,
with unit layouts and the whole small build's layout running beside it. Its
test step ran 681 tests, 671 passed and 10 known failures. The run on
1f82f84, whose RTL is that of release 1.0 (c85accb), passed every step in
3,733 s and 29,319 s of processor time, on this machine with no other work
beside it. Its test step
ran 647 tests, 641 passed and 6 known failures, and 353 top-level tests took
22,216 s of its 23,429 s. The run on f12a642 took 3,489 s and 25,086 s, with
other work on the machine for part of the run, and the run on cd1ffba 5,528 s
and 31,193 s while layouts and equivalence checks ran beside it for most of
its time.

.. list-table::
   :header-rows: 1

   * - Step
     - 8cce741, wall (s)
     - 8cce741, processor (s)
     - 1f82f84, wall (s)
     - 1f82f84, processor (s)
     - f12a642, wall (s)
     - f12a642, processor (s)
     - cd1ffba, wall (s)
     - cd1ffba, processor (s)
     - Result on 8cce741
   * - test
     - 2,571
     - 13,162
     - 3,727
     - 23,429
     - 3,488
     - 18,934
     - 5,516
     - 23,940
     - passed, 681 tests, 671 passed and 10 known failures
   * - coverage
     - 2,576
     - 1,813
     - 3,733
     - 2,843
     - 3,489
     - 2,874
     - 5,526
     - 3,520
     - passed, 99.7% of lines and 99.2% of branches, 170 of 179 cover points hit and 9 listed
   * - mutants
     - 997
     - 742
     - 1,154
     - 1,366
     - 1,503
     - 1,329
     - 2,457
     - 1,675
     - passed, 43 killed, 4 proved equivalent, 2 waived
   * - formal
     - 536
     - 1,058
     - 427
     - 1,401
     - 620
     - 1,627
     - 1,274
     - 1,718
     - passed, 22 tasks
   * - lint
     - 369
     - 190
     - 353
     - 268
     - 587
     - 311
     - 1,226
     - 328
     - passed
   * - elab
     - 8
     - 4
     - 16
     - 10
     - 26
     - 10
     - 85
     - 12
     - passed

The test step is most of the time, and nearly all of it is the top-level
tests of the large build. In the ``make test`` results of the cd1ffba run, they
took 15,231 s for 1.15 million simulated cycles (13.3 ms per cycle), while
those of the small build took 2,312 s for about as many cycles (2.0 ms per
cycle). A large-build test cost about as much per cycle when the ports were
idle as under full traffic.

We looked for the time in the testbench with single runs outside ``make``,
on copies of the testbench with parts of its work switched off by a
plusarg. Skipping the channel models' timing checks, the deskew skew of the
data lanes, the command decoders and the cover counts left a random test of
the large build at 167 s against 152 s with everything on, and turning the
assertions off did not lower it either. Repeated identical runs of that test
took 86 s to 139 s on the loaded machine. Other self-check levels of the
simulator gave the same logs but no steady saving, and copying
a compiled build for each test costs well under a second. The time is spent
simulating the controller itself, so the testbench changes we could make
without weakening a test would not bring the step near its aim.

The runs above let the simulator use several threads for each test. The extra
threads gave the same logs but raised the processor time, most of all in
tests that spend their cycles idle, and this explains the even cost per
cycle above. Every test now runs on one simulation thread. The tests already
run side by side, one job slot each, so this does not lengthen the step.
We ran each test below twice from the same compiled build, both runs at the
same time on a machine at a load of 50 to 75, once with the simulator's
default thread count and once with one thread. The logs were the same, and
the processor times were:

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Several threads (s)
     - One thread (s)
   * - ``top_init_large``
     - 1,378
     - 69
     - 53
   * - ``top_random_large``
     - 5,677
     - 193
     - 165
   * - ``top_pwr_down_large``
     - 728
     - 45
     - 12
   * - ``top_train_wdqs_large``
     - 4,790
     - 148
     - 135
   * - ``top_refresh_modes_large``
     - 15,299
     - 498
     - 179
   * - ``top_random_small``
     - 5,842
     - 33
     - 29

All 177 top-level tests of the small build then ran through ``make test`` on
one thread: 172 passed and the five marked ``xfail`` failed, as in the lists.
Their processor time added up to about 3,200 s against 2,312 s in the CI run above,
because the machine ran at a load of 50 to 75 throughout, so only the paired
runs compare the two settings. Of the large build's 154 top-level tests,
the first 18 in list order ran on one thread, and 17 passed and the one
marked ``xfail`` failed, as in the lists. The other 136 were not run on one
thread.

Every test of both builds still runs in the simulator's four-state mode,
from X, so that an unknown value that reaches a check or an output is seen.
We also built the top-level testbench in the simulator's compiled two-state
mode. The large build compiles there in about 10 s of processor time and
runs every assertion (a bound assertion that we made to fail stopped the run
with exit 1). For both builds, though, the compile fell back to a slower
general form. In that form ``top_random_large`` took 267 s of processor time
for 5,588 cycles and ``top_pwr_down_large`` 13 s, against 165 s for 5,677
cycles and 12 s in four-state mode on one thread. The small build's ``random`` took 21 s for 5,089 cycles against
29 s for 5,842, about 15% less per cycle, which does not make up for losing
X detection in the small build's tests. So no test runs in two-state mode.
The compile reached its fast form for ``chw_slot_pack`` alone once the grant
stage's column-source decode was written as a compare per source instead of
a write at a variable index. The small controller reached it only when its
reset synchronizer was left out as well. We did not find what the
synchronizer trips, and the fast form's speed was not measured.

Proofs
------

``make formal`` runs every task of every ``.sby`` file under ``dv/formal``,
so a task that is added or renamed needs no change to the script. The tasks
cover the refresh limits, rounds, RAA bounds, Table 37 and urgency of
``chw_refresh``, and overlap, ACT occupancy, rising edges, grants, Table 32,
APAR, tRREFD, tRP and tFAW of ``chw_slot_pack``. The runner prints each
task's result with its kind, read from the task's own configuration: a
bounded check with its depth in cycles, or an unbounded proof (PDR). Each
folder's README says what the proof leaves out.

A task passes only when SymbiYosys reports PASS. A failed, undecided
(UNKNOWN) or erroring task fails the step. So does a task whose process
takes more than 12 minutes of processor time (``FORMAL_TIME_LIMIT``, 720 s),
or that runs past 30 minutes of wall time (``FORMAL_WALL_LIMIT``). The limit
is on processor time because a loaded machine otherwise times a proof out
that passes on an idle one.

Bounded tasks run on ABC's ``bmc3`` and unbounded ones on its ``pdr``. On
5873388 we ran four bounded tasks alone on ``smtbmc`` with Yices at the same
depths and compared them with ``bmc3`` in a CI run of the same revision,
where the tasks ran eight at a time. Every one was slower:
``refresh_debt_ab`` took 37 s of processor time against 33 s,
``refresh_window`` 81 s against 57 s and ``slot_pack_rows`` 115 s against
97 s, and ``refresh_fallback_ab`` was stopped after seven minutes against
112 s. So the engines stay as they are.

The table gives one run of ``make formal FORMAL_JOBS=2`` on the RTL of
revision f03c1fc, on an 8-core machine that other work kept at a load of 50
to 80. All 13 tasks passed in 23 minutes of wall time and 711 s of
processor time. The longest task takes under two minutes of processor time,
so on eight idle cores the step should end in about two minutes.

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Result
     - Processor time
   * - ``slot_pack_bmc``
     - bounded to depth 8
     - pass
     - 110s
   * - ``slot_pack_rows``
     - bounded to depth 10
     - pass
     - 95s
   * - ``refresh_round_clear``
     - unbounded proof
     - pass
     - 36s
   * - ``refresh_round_once``
     - bounded to depth 32
     - pass
     - 48s
   * - ``refresh_rfm``
     - unbounded proof
     - pass
     - 29s
   * - ``refresh_raa``
     - unbounded proof
     - pass
     - 26s
   * - ``refresh_round_clear_sid1``
     - unbounded proof
     - pass
     - 61s
   * - ``refresh_raa_sid1``
     - unbounded proof
     - pass
     - 54s
   * - ``refresh_debt_ab``
     - bounded to depth 60
     - pass
     - 47s
   * - ``refresh_debt_pb``
     - bounded to depth 50
     - pass
     - 56s
   * - ``refresh_window``
     - bounded to depth 40
     - pass
     - 77s
   * - ``refresh_progress_ab``
     - bounded to depth 40
     - pass
     - 25s
   * - ``refresh_progress_pb``
     - bounded to depth 40
     - pass
     - 47s

Five refresh tasks were added later, for the REFpb fallback and live tREFI
changes. All 18 refresh tasks were then run again with ``scripts/formal.sh``
on the refresh folder alone, two tasks in parallel, on a machine at a load
of about 55 on 8 cores. All passed within the limits, in 1,387 s of
processor time together, the longest 181 s. The slot-packing tasks were not
run again. The new tasks took:

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Result
     - Processor time
   * - ``refresh_fallback_pb``
     - bounded to depth 48
     - pass
     - 181s
   * - ``refresh_fallback_ab``
     - bounded to depth 48
     - pass
     - 164s
   * - ``refresh_refi_change_ab``
     - bounded to depth 36
     - pass
     - 79s
   * - ``refresh_refi_change_pb``
     - bounded to depth 36
     - pass
     - 91s
   * - ``refresh_fallback_reach``
     - cover, depth 24
     - all three covers reached (steps 16, 18, 18)
     - 35s

Two more tasks check the spare time of all-bank holds. All refresh and
slot-packing tasks were run with ``scripts/formal.sh``, four in parallel on
a machine at a load of about 11 on 8 cores, and passed except the first form
of ``refresh_spare_ab``. It started from reset, where the first hold comes
at step 13, and ran out of its processor limit at depth 14. It now starts
from the fallback preload, and the two tasks in their final form were run
alone with sby:

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Result
     - Processor time
   * - ``refresh_spare_ab``
     - bounded to depth 16
     - pass
     - 110s
   * - ``refresh_spare_reach``
     - cover, depth 16
     - spared bank reached at step 5
     - 3s

Each property is written twice in its ``*_props.sv`` module: once as a
one-expression assertion for the proof, and once as concurrent SVA under
the other branch of ``ifdef FORMAL``. The ``*_props_bind.sv`` files bind the
SVA form into ``chw_refresh`` and ``chw_slot_pack``, and the top-level
testbench's file list includes them, so the twenty SVA forms run in every
top-level test.

Mutants
-------

Thirty one-line faults were drawn once with shuf, half in control logic, and
kept in ``dv/mutants/mutants.tsv`` with the test that must catch each. Later
draws only add rows: four for the training engine, three for the power-state
unit, and one each for the AXI port and the read data path after their rows
7 and 13 left the table because the lines they named were rewritten. They
are deliberate test bugs, applied to a copy of the repository only.
``tools/run_mutants.sh`` runs every row of the units listed in
``dv/mutants/enabled.txt``, which now holds every unit. A row is killed only
when its test fails at run time, by a check, an assertion or the cycle
watchdog. The run stops at its first error, because that error decides the
verdict, and some faults would otherwise print a million more or keep the
simulator busy until the time-out. A copy that does not build, or that runs
out of wall time before any check fires, is not a kill.
A row that survives its test needs a new test, an eqy proof that the faulty
copy equals the RTL (``dv/mutants/equiv``), or one of at most two waivers
with a reason (``dv/mutants/waivers.tsv``). The eqy proof of row 8 takes
about 15 minutes, so its waiver line says that it runs outside CI with
``scripts/mutant_equiv.sh 8``.

A row names its line by number and by its old text. While the RTL changes,
``scripts/mutants.py apply`` takes the line that holds the old text nearest
to the recorded number, so a row survives lines moving above it. After a
merge, ``python3 scripts/mutants.py relocate`` writes the new numbers into
the table and exits 1 if a row's text is gone from its file. Such a row
leaves the table, with the reason in the commit message.

``make mutants SIM_JOBS=1`` ran all 37 rows on the RTL of revision f03c1fc
in 35 minutes of wall time and 1,054 s of processor time, one at a time on
the loaded machine. 31 rows were killed by their tests, rows 4, 15 and 28
survived and were proved equivalent by eqy, and rows 8 and 26 are waived.
Row 22 (``chw_slot_pack``, ``&&`` to ``||`` on the reconfiguration row
candidate) was caught by ``cmd_random_1``, whose check reported too few
column commands, but the fault then makes one simulation step take minutes,
and on the loaded machine the run passed the 900 s time-out. That run
counted row 22 as a time-out, which failed the step. The runner now counts
a row whose check fired before a time-out as killed, and marks it in its
result line. A second run of all rows with that runner, in 35 minutes of
wall time and 1,116 s of processor time, killed 32 rows, row 22 among them
without a time-out (its test ended with TEST FAILED after 11 minutes), proved
rows 4, 15 and 28 equivalent and waived rows 8 and 26, so the step passed.
Row 26 was tried again later. The invariant its waiver rests on, that every
power-state grant finds every bank of the queue closed and the queue quiesced,
is now asserted in the queue's checker (``a_power_grant_closed``). The mutant
passes ``txq_random_q64`` and ``top_pwr_down_small``, which runs that
assertion, and no eqy proof was made, because the proof would also need every
queued entry's page state to agree with its bank, so the row stays waived.

Rows 22 and 24 have since left the table. Both sat in ``chw_slot_pack``, and
the grant stage, now worked out once per channel mode in ``chw_grant_arb``,
no longer holds their lines. The table keeps 37 rows. After that change the
nine rows of ``cmd`` and ``axi`` were run again with ``tools/run_mutants.sh``
(``enabled.txt`` cut to those two units for the run): seven were killed, row
43 was proved equivalent by eqy and row 8 is waived.

Rows 46 and 49 left the table when the RFM lock line of ``chw_refresh_pc``
was rewritten. For the two-stage queue pick, the refresh relief marks, the
timer table's input register and the register block's setup decode, six
rows were then drawn with the script in one commit before any of them ran.
Rows 53 and 54 come from refresh in place of 46 and 49, rows 55 and 56 from
the queue, row 57 from the slot packer's bank timer and row 58 from the
register block. Three of the six are in control logic, and the table now
holds 45 rows.

The six rows were run alone with ``tools/run_mutants.sh`` and two jobs (the
table was cut to them for the run and restored after it). Rows 53, 54 and 58
were killed by the tests named when they were drawn. Rows 55, 56 and 57
survived those tests (``txq_starvation_q64``, ``txq_hotspot_q64`` and
``cmd_refpb_round``). Rows 56 and 57 are killed by other tests of their own
units' lists, which now stand in their rows. Row 55 needed a new directed
test, ``txq_aged_write``, in which a write ages while younger read hits wait
for column grants in read mode. The aged write must win the pick, and the
test fails when it is not granted within one and a half age caps of its
insert (it was granted after 44 cycles in the 64-entry build and 38 in the
32-entry build, with an age cap of 32). A second run of the six rows with
the final table took about a minute and killed all six. With the new test
in the queue bench, the nine queue rows were run again in the same way in
about three minutes: seven were killed, row 40 was proved equivalent by eqy
and row 26 is waived.

Row 55 left the table when the offer registers of both queues moved into
one module (``chw_txq_offer``), because its line is gone from
``chw_txq_rdq``. The eight remaining queue rows were run again on revision
641a044 with ``tools/run_mutants.sh`` and one job (the table cut to them for
the run and restored after it): six were killed, row 40 was proved
equivalent by eqy and row 26 is waived.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - Failure seen
   * - 53
     - ``&&`` to ``||`` in the reconfiguration hold release of
       ``chw_refresh_pc``
     - ``refresh_hold_self_refresh``
     - the refresh checker saw a hold pass without a SID at the fallback debt
   * - 54
     - ``==`` to ``!=`` in the REFab grant decode of ``chw_refresh_pc``
     - ``refresh_debt_limits``
     - the debt of every SID differed from the bench's reference
   * - 55
     - ``&`` to ``|`` in the aged class of the read queue's column offer
       (``chw_txq_rdq``)
     - ``txq_aged_write_q64``
     - aged write held off by young read hits for 1000 cycles
   * - 56
     - ``&`` to ``|`` in the idle PRE reason of ``chw_txq_page``
     - ``txq_latency_q64``
     - idle page-hit read not offered in the cycle after its insert, because
       its row was closed early
   * - 57
     - ``&&`` to ``||`` in the row reopen term of ``chw_bank_timer``
     - ``cmd_throughput``
     - the bank timer checker saw the all-bank masks fall behind the bank
       timers without a grant
   * - 58
     - ``&`` to ``|`` in the byte-masked write word of ``chw_csr``
     - ``csr_regs_large``
     - a read after a write returned the wrong value

Row 58 has since left the table. The register block now registers its read
word in a wait state, and the line the row named, the merge with the word read
in the setup phase, is gone. The table holds 44 rows.

Six rows, 59 to 64, were then drawn with the script from the control logic
that is new in this revision, and the table was committed before any of them
ran. Rows 59 and 60 come from the AXI port's read split
(``chw_axi_rd_split``), rows 61 and 62 from the queue's PRE search and aged
miss summary (``chw_txq_page``), row 63 from the ARFM change and row 64 from
the read capture. Three of the six are in control logic. The script now
keeps the ids of rows that left the table in ``dv/mutants/retired.txt`` and
never gives them out again, so these rows start at 59 and row 58 keeps its
meaning above. The table holds 50 rows.

Each row was run alone with ``tools/run_mutants.sh`` and one job, in a copy
of the repository whose table held only that row, two copies side by side.
Rows 59, 60, 63 and 64 were killed by the tests named when they were drawn.
Row 61 survived ``txq_random_q64`` and is killed by ``txq_latency_q64``, which
now stands in its row. Row 62 survived ``txq_starvation_q64`` and every other
queue test tried against it (``txq_aged_write_q64``, ``txq_latency_q64``,
``txq_hotspot_q64``, ``txq_act_order_q64``, ``txq_random_q64``,
``txq_starvation_q32`` and ``txq_back_to_back_q64``). The fault marks the bank
of the oldest aged read for a PRE even when that read hits the open row, so
the row its own hits need is closed under them. That costs time but loses no
data, and none of those tests bounds it. The new directed test
``txq_aged_hit`` keeps a bank's open row busy with read hits that wait for
slow column grants (30 percent) and age past an age cap of 24 cycles. By the
page policy of the specification no PRE may reach that bank in its 300
cycles, and the test fails on the first one. The RTL passes it in both
queue builds, and the mutant drew 5 PREs.

A final run of the six rows with the committed table killed all six. Their
processor time (user and system, copy of the repository included) is what
they add to ``make mutants``:

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - Failure seen
     - Processor time
   * - 59
     - ``1'b0`` to ``1'b1`` in the reset value of the pending AR flag of
       ``chw_axi_rd_split``
     - ``axi_random_large_s1``
     - the split checker saw a pending AR without a beat offered
       (``a_pending_needs_beat``)
     - 3.6 s
   * - 60
     - ``!`` dropped from the load enable of the pending AR register of
       ``chw_axi_rd_split``
     - ``axi_random_large_s1``
     - a read insert carried the line of another burst
     - 2.3 s
   * - 61
     - ``&`` to ``|`` in the conflict PRE mask of ``chw_txq_page``
     - ``txq_latency_q64``
     - idle page-hit read not offered in the cycle after its insert
     - 3.5 s
   * - 62
     - ``&&`` to ``||`` in the aged miss mark of the read queue in
       ``chw_txq_page``
     - ``txq_aged_hit_q64``
     - 5 PREs granted to a bank whose queued reads all hit its open row
     - 5.7 s
   * - 63
     - ``&&`` to ``||`` in the start of an ARFM change in
       ``chw_recfg_arfm``
     - ``recfg_arfm``
     - a channel wrote two MRs for one change, with the wrong MR8 value
     - 1.3 s
   * - 64
     - ``||`` to ``&&`` in the first burst valid of ``chw_rd_capture``
     - ``rdp_capture_route``
     - the read events differed from the bench's reference
     - 1.5 s

The six rows took 18 s of processor time together and 10 s of wall time with
two jobs. ``make mutants`` itself was not run with all 50 rows.

Synthesis
---------

``make synth-units`` synthesizes six units alone at the ASAP7 slow corner
with the constraints of ``syn/chw_hbmc.sdc``: a 2083 ps clock with 60 ps of
uncertainty, and 800 ps of each cycle spent outside the unit on every data
port. A path from an input of a unit to one of its outputs is left 423 ps, so
a unit's worst path often starts at a port that is a register in the whole
design (``cfg_dp`` and ``cfg_map``, for example, come from ``chw_csr``).

The crossing ports of ``chw_slot_pack`` are the exception. They take the
budgets of the specification's table of combinational crossings:

.. list-table::
   :header-rows: 1

   * - Ports
     - Delays
     - Reason
   * - candidates and urgency of the queue's columns, refresh,
       reconfiguration, training's columns and power, and the power exit flag
     - input 0 ps, minimum 0 ps, driven by a flip-flop
     - register outputs of their sources
   * - ``txq_pack_row_cand``, ``train_pack_row_cand``
     - input 80 ps, minimum 0 ps, driven by a flip-flop
     - one select of the channel glue after the register
   * - grants (``pack_*_grant``) other than the row grant of training
     - output 723 ps, so valid by 1300 ps
     - the source has the rest of the cycle to its registers
   * - ``pack_train_row_grant``
     - output 803 ps, so valid by 1220 ps
     - the glue's split between training and power takes 80 ps of the 1300 ps
   * - ``pack_chan_busy``, ``pack_train_rfc_busy``
     - output 1823 ps, so valid by 200 ps
     - register outputs that the receivers take early

The output delays are the period less the uncertainty less the time by which
the port must be valid, and the outputs keep the common 50 ps minimum. The
candidate inputs take a minimum of 0 instead, because they leave their
sources straight from registers, and 50 ps after the register would be
outside delay that the source does not have. The timer leaves out the
flip-flop's clock-to-Q (see Layout), which errs on the safe side at hold.
The specification gives the glue's select only its 80 ps at the slow corner
and no least delay, so the two glue inputs take 0 as well. The port names
are matched on the slot packer's side of each crossing only (candidates as
inputs, grants as outputs), so the sources keep the common budgets on their
own ports. No port of the whole build has one of these names, so its layout
takes the common budgets on every port.

Runs of this release
~~~~~~~~~~~~~~~~~~~~

Synthesis reads the platform's wire resistance and capacitance, the values
that the router times with (see ``tools/README.rst``). The unit lines below
were run with ``make synth-units`` on revision 963fe0f, whose synthesized
RTL (all of ``rtl/`` but the checkers in ``rtl/sva``) is that of 268a1f0,
but for ``chw_txq`` and ``chw_train``. Those two changed since, and their
lines are the synthesis step of their layouts at the large build's
parameters, which runs the same script with the same parameters as ``make
synth-units``: ``chw_txq`` on 1435abf, whose RTL is that of 659ab16, and
``chw_train`` on c006796, whose training files are those of 659ab16. The
small build was run by ``make gatelevel`` on 1435abf. The large build was
run by ``make synth SHIPPED_BUILDS=4,2,64`` on four threads on 1435abf, in
290 s of wall time at a peak of 11.1 GB, with no other run of ours beside
it.

Every unit meets 2083 ps alone but ``chw_slot_pack``, which misses by 27 ps
at ``clk_registers`` on the path from ``recfg_pack_row_cand`` to
``pack_train_row_grant``, a crossing input to a crossing output under the
budgets of the table above. Its layouts at both builds' parameters meet
every check (see Layout). The small build meets by 16 ps, on a path of the
write data path (36 ps on 5873388, before the queue and training changes,
on a path of the read data path). The large build misses by 24 ps. The
synthesis takes that figure from a timing of the whole design with longer
wires and less repair than its estimate, and names the latest path there,
from ``g_channel[1].g_pc[1].u_axi_port.u_wr.row_waiters_q[3838]`` into the
ID chain's ``u_wr.u_id_chain.tail_q[29]``. It calls a miss of 1.2% within
the 3% by which layouts part from the estimate. In the estimate's own list
the worst path runs through the queue's issue window, from
``u_window.cand_q[83]`` to ``u_window.cand_q[51]`` in PC0 of channel 1
(-1.4 ps), followed by a path from the reconfiguration unit's
``row_cand_q`` into a bank timer's ``bank_mask_q`` (4.3 ps) and one from the
page's ``row_cand_q`` into a bank timer's ``bank_q`` (6.9 ps). On 5873388,
before the queue and training changes, the build gave 3,901,397 cells and
missed by 74 ps, on the path from the page's row candidate into the write
queue's ACT offer (``u_page.row_cand_q`` to
``u_wrq.u_offer.act_offer_row_q``, -73.9 ps to -64.5 ps in four PCs). The
same target on 1113c68, whose refresh unit held a change that did not ship
(f54975f), gave 3,896,349 cells and missed by 135 ps. The refresh unit is on
none of the worst paths, but the logic of the unchanged path from the page's
row candidate to the ACT offer took 1,862 ps there against 1,777 ps.

In the estimate a register that drives readers spread over a large die
starts late by the wire between them (``starts at`` in
``report_estimate``), and that delay grows with the wire resistance. Once
one path misses, synthesis aims at the period that it can reach and builds
every other path only as fast as that, so paths whose logic has not changed
miss by about as much. The depth counts
the cells of the estimate's worst path.

.. list-table::
   :header-rows: 1

   * - Run
     - Parameters
     - Cells
     - Slack (ps)
     - Depth
     - Worst path
     - Target
   * - ``chw_axi_port``
     - ``QUEUE_DEPTH=64 SID_BITS=2``
     - 91,764
     - 52
     - 45
     - ``u_wr.row_waiters_q`` to ``u_wr.u_id_chain.succ_q``
     - ``make synth-units``
   * - ``chw_txq``
     - ``QUEUE_DEPTH=64 SID_BITS=2``
     - 255,908
     - 59
     - 29
     - ``axi_txq_rd_line[0]`` to ``u_window.cand_q``
     - synthesis of ``make pnr-large-chw_txq``
   * - ``chw_slot_pack``
     - ``SID_BITS=2``
     - 97,731
     - -27 (missed)
     - not reported
     - ``recfg_pack_row_cand`` to ``pack_train_row_grant``
     - ``make synth-units``
   * - ``chw_refresh``
     - ``SID_BITS=2``
     - 28,656
     - 52
     - 25
     - ``pack_pc_grants`` to ``g_pc[1].u_pc.g_sid[3].u_ledger.debt_q``
     - ``make synth-units``
   * - ``chw_csr``
     - ``NUM_CHANNELS=4 SID_BITS=2 QUEUE_DEPTH=64``
     - 22,217
     - 198
     - 15
     - ``word_offset_q`` to ``read_word_q``
     - ``make synth-units``
   * - ``chw_recfg``
     - ``NUM_CHANNELS=4``
     - 17,199
     - 52
     - 9
     - ``csr_init_req`` to ``g_lane[2].u_lane.current_set_q``
     - ``make synth-units``
   * - ``chw_train``
     - ``SID_BITS=2``
     - 10,322
     - 93
     - 13
     - ``csr_train_deskew_req[0]`` to ``g_pc[0].u_sweep.code_q``
     - synthesis of ``make pnr-large-chw_train``
   * - ``chw_rdp``
     - ``SID_BITS=2``
     - 39,639
     - 10
     - 15
     - ``cfg_dp[5]`` to ``g_decode[1].u_rs_decode.syndrome_q``
     - ``make synth-units``
   * - ``chw_wdp``
     - defaults
     - 34,371
     - 25
     - 11
     - ``axi_wdp_wbuf_rd_data`` to ``hold_q``
     - ``make synth-units``
   * - small build (``make gatelevel``)
     - ``NUM_CHANNELS=1 SID_BITS=0 QUEUE_DEPTH=32``
     - 495,264
     - 16
     - 22
     - ``g_pc[0].u_wdp.wr_push_q`` to ``g_pc[0].u_wdp.phy_wr``
     - ``make gatelevel``
   * - large build
     - ``NUM_CHANNELS=4 SID_BITS=2 QUEUE_DEPTH=64``
     - 3,940,792
     - -24 (missed)
     - 33
     - ``g_channel[1].u_channel.g_pc[0].u_txq.u_window.cand_q[83]`` to ``g_channel[1].u_channel.g_pc[0].u_txq.u_window.cand_q[51]``
     - ``make synth``

Earlier runs
~~~~~~~~~~~~

The runs below were made on earlier revisions and are kept for comparison.

The slack is the synthesis estimate of the layout (wires, clock tree and port
buffers) for the default goal, which trades spare time for area, so a small
positive slack does not mean a tight path. ``SYNTH_GOAL=speed make
synth-units`` builds for the shortest period instead, which shows the real
margin. The depth counts the cells of the worst path after its start point.
The data-path units and the AXI port were measured on the RTL of commit
448de02, ``chw_refresh`` and ``chw_recfg`` on that of commit 7823f76, which is
the same for them, and ``chw_csr`` on that of commit 4d6bbe9. In the
synthesized ``chw_csr`` the fanout of ``paddr`` ends at the 54 register bits
of the setup phase alone (the read word, PSLVERR, the write selects and the
word index), so no register enable or counter is reached from it, and the
worst path is the read multiplexer. The speed build of ``chw_refresh`` was not run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Slack (ps)
     - Depth
     - Worst path
     - Period for speed (ps)
     - Target
   * - ``chw_axi_port``
     - ``QUEUE_DEPTH=64 SID_BITS=2``
     - 90,142
     - 57
     - 15
     - ``u_rd.u_split.active_q`` to ``axi_txq_rd_valid``
     - 1650
     - ``make synth-units``
   * - ``chw_rdp``
     - ``SID_BITS=2``
     - 40,237
     - 2
     - 15
     - ``cfg_dp[5]`` to ``g_decode[1].u_rs_decode.syndrome_q``
     - 1429
     - ``make synth-units``
   * - ``chw_wdp``
     - defaults
     - 34,800
     - 2
     - 25
     - ``wr_push_q`` to ``phy_wr``
     - 1045
     - ``make synth-units``
   * - ``chw_refresh``
     - ``SID_BITS=2``
     - 26,957
     - 9
     - 20
     - ``pack_pc_grants`` to ``g_pc[1].u_pc.u_raa.above_imt_q``
     - not run
     - ``make synth-units``
   * - ``chw_csr``
     - ``NUM_CHANNELS=4 SID_BITS=2 QUEUE_DEPTH=64``
     - 21,784
     - 17
     - 14
     - ``paddr[4]`` to ``setup_word_q``
     - 626
     - ``make synth-units``
   * - ``chw_recfg``
     - ``NUM_CHANNELS=4``
     - 8,326
     - 264
     - 6
     - ``csr_init_req`` to ``g_lane[2].u_lane.dp_q``
     - 727
     - ``make synth-units``

The unit runs time every path of a unit but none that crosses into another
unit. Those paths are timed only by ``make synth``, which synthesizes both
builds whole. Its small build (``NUM_CHANNELS=1 SID_BITS=0 QUEUE_DEPTH=32``)
was run alone on the RTL of commit 448de02, and its large build was not run.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Slack (ps)
     - Depth
     - Worst path
     - Target
   * - small
     - 448,697
     - 93
     - 37
     - ``g_pc[0].u_txq.u_wrq.valid_q[0]`` to ``g_pc[0].u_txq.u_page.row_cand_q[9]``
     - ``make synth``

Before repair, with ideal clocks and wires by fan-out alone, the small build
still has two short misses: from ``paddr[4]`` into an error counter of
``chw_csr`` (-36 ps), and from the read split of ``chw_axi_port`` into the
read queue count of ``chw_txq`` (-33 ps). The report's estimate per module is
tightest in ``chw_txq``, from its write queue into the row candidate of
``u_page`` (-0.1 ps), and at its ``txq_pack_row_cand`` outputs (-4.5 ps).

Both builds were synthesized again after the queue, the grant stage, the
refresh and power-state units and the training engine were merged (commit
5f1cec5), before the reconfiguration commit wait and the REFpb fallback were
merged. The units that other work changed were also synthesized alone, with
the same constraints, by their lines of ``make synth-units``.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Slack (ps)
     - Worst path by the layout estimate
     - Target
   * - small build
     - 456,033
     - 1
     - ``g_pc[0].u_txq.u_window.cand_q[86]`` to ``cand_q[77]``
     - ``make synth``
   * - large build
     - 3,638,502
     - -286
     - ``g_pc[1].u_txq.sched_q[0]`` to ``u_window.cand_q[77]`` (-234 ps); before repair the read queue's entries into ``u_page.row_cand_q`` (-706 ps)
     - ``make synth``
   * - ``chw_txq`` (``QUEUE_DEPTH=64 SID_BITS=2``)
     - 219,153
     - 10
     - ``u_window.cand_q[41]`` to ``u_window.cand_q[77]``
     - ``make synth-units``
   * - ``chw_slot_pack`` (``SID_BITS=2``)
     - 28,285 before the change
     - -603
     - candidate inputs to the grant outputs, 36 cells, 423 ps between the port budgets
     - ``make synth-units``
   * - ``chw_train`` (``SID_BITS=2``)
     - 10,254
     - 30
     - ``cfg_train`` to ``train_pwr_pending``
     - ``make synth-units``
   * - ``chw_refresh`` (``SID_BITS=2``)
     - not recorded
     - 14
     - not recorded
     - ``make synth-units``

The small build's worst path before repair runs from the AXI read side's
``eng_row_q`` into ``ring_head_q`` (-290 ps), and the large build's from the
read queue's entries through the age matrix into the queue's row candidate
(-706 ps). ``chw_slot_pack`` could not meet the clock under the common
budgets, because its grants are a combinational crossing that leaves only
423 ps between the 800 ps input and output budgets; with a register on every
port it missed by 30 ps.

``chw_slot_pack`` was then synthesized alone with the crossing budgets above,
on the RTL of commit a46073f, in which the grant stage is worked out per
channel mode and the busy flags leave from registers. The first row is the
line of ``make synth-units``, and the second has the parameters of the layout.

.. list-table::
   :header-rows: 1

   * - Parameters
     - Cells
     - Slack by the layout estimate (ps)
     - Latest paths
     - Target
   * - ``SID_BITS=2``
     - 94,248
     - -165
     - ``pack_train_rfc_busy`` and ``pack_chan_busy`` from their registers
       (-55 ps), a bank mask register to ``pack_train_row_grant`` through the
       64-to-1 bank select (-41 ps); the -165 ps come from the tool's timing
       of the whole unit, whose worst path runs from ``cfg_timing`` into the
       timer table's mask registers
     - ``make synth-units``
   * - ``SID_BITS=0``
     - 42,760
     - -41
     - ``pack_train_rfc_busy`` and ``pack_chan_busy`` from their registers;
       the grants meet by 23 ps and more, the bank timer's state by 79 ps
     - ``tools/synth.sh`` as ``make pnr-chw_slot_pack`` runs it

Before this change the same run at ``SID_BITS=0`` missed by 169 ps, with the
channel mode (``cfg_mode``, under the common 800 ps budget) reaching the grants
and the bank state through the whole arbitration.

``chw_txq`` was synthesized alone again after a write of one burst started
waiting a cycle in its window slot and the insert-to-pick bypass started taking
the stop mask a cycle late (the ``chw_txq`` line of ``make synth-units``). It
gives 223,335 cells and 4 ps of slack by the layout estimate, on a path from
``u_wrq.strb_q`` into ``u_page.row_cand_q``, which those changes do not touch.
The same run on the revision before them gave 219,153 cells and 10 ps. Before
repair the worst slack is -354 ps, against -383 ps before.

Both builds were synthesized on revision 17cbbb1, whose RTL is that of the
two-stage pick and of every other unit change of this release
(``make synth``). The queue, the register block and the slot packer were
also synthesized alone on their final RTL by their lines of
``make synth-units``. The other units' rows above are older.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Slack by the layout estimate (ps)
     - Latest paths
     - Target
   * - small build
     - 481,944
     - 59
     - ``g_pc[0].u_txq.u_window.cand_q`` to ``u_slot_pack.busy_q``
     - ``make synth``
   * - large build
     - 3,780,368
     - -263
     - ``u_page.row_cand_q`` to ``u_page.aged_bank_q`` (-246); ``u_axi_port.u_rd.u_split.active_q`` to ``u_txq.u_page.row_cand_q`` and ``u_rdq.act_offer_q`` (-243); ``s_axi_arready`` from its skid register (-88); ``paddr`` to ``u_csr.setup_word_q`` (-78)
     - ``make synth``
   * - ``chw_txq`` (``QUEUE_DEPTH=64 SID_BITS=2``)
     - 237,180
     - 25
     - ``u_page.row_cand_q`` to ``u_page.aged_bank_q``, 42 cells
     - ``make synth-units``
   * - ``chw_csr`` (``NUM_CHANNELS=4 SID_BITS=2 QUEUE_DEPTH=64``)
     - 21,784
     - 17
     - ``paddr[4]`` to ``setup_word_q``, 14 cells
     - ``make synth-units``
   * - ``chw_slot_pack`` (``SID_BITS=2``)
     - 96,547
     - -52 on the busy flags, 5.5 on the grants
     - ``pc_mask_q`` to ``pack_train_rfc_busy`` (no logic); ``u_chan_timer.power_down_q`` to ``pack_train_row_grant``, 20 cells
     - ``make synth-units``
   * - ``chw_slot_pack`` (``SID_BITS=0``)
     - 41,371
     - -44 on the busy flags, 21 on the grants
     - as above
     - ``tools/synth.sh`` as ``make pnr-chw_slot_pack`` runs it

The unit runs count port budgets from the clock port, so the slot packer's
busy flags, which leave from registers, miss by the clock tree's delay that
the estimate adds. The layout, which counts them from the clock at the
registers, meets them by 48 ps. In the whole large build the queue's page
path misses where the queue alone meets, because the estimate of the whole
puts longer wires on it. Before the two-stage pick the large build missed by
219 ps.

The queue was then changed against the two worst paths of that large build,
on revision 641a044. The PRE searches take the bank of a PRE in the row
candidate from a one-hot register instead of decoding the candidate's bank
field. The insert-to-pick bypass yields to the registered PRE choices, so
the row candidate and the ACT offers no longer depend on the insert port.
The RMW fill's entry is registered as a one-hot at the queue's input. The
``chw_txq`` line of ``make synth-units`` gives the row below, against -90 ps
for the same line on revision 94c1755, before the change (236,335 cells).
The large build was synthesized whole on the same revision, with the large
line of ``make synth`` alone, and misses by 190 ps instead of 263. Its
latest path now runs from the AXI port's read split through the
insert-to-pick bypass into the queue's window, and the paths from the row
candidate into the aged PRE choice and from the insert into the row
candidate are no longer among the latest. The small build was not run
again.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Slack by the layout estimate (ps)
     - Latest paths
     - Target
   * - ``chw_txq`` (``QUEUE_DEPTH=64 SID_BITS=2``)
     - 240,704
     - 55
     - ``axi_txq_rd_line`` to ``u_window.cand_q`` through the bypass (55),
       ``axi_txq_wr_strb`` to ``u_wrq.settled_q`` (56), ``u_page.row_cand_q``
       to ``u_rdq.u_offer.act_offer_row_q`` through P1 (58); before repair,
       ``pack_pc_grants`` to ``u_rdq.u_offer.act_offer_q`` (-364)
     - ``make synth-units``
   * - large build
     - 3,770,437
     - -190
     - ``u_axi_port.u_rd.u_split.active_q`` to ``u_txq.u_window.cand_q``
       through the bypass (-190 by the timing of the whole, -78 in the
       estimate's list); ``u_page.row_cand_q`` to
       ``u_rdq.u_offer.act_offer_row_q`` through P1 (-77); ``phy_rd`` to
       ``u_rdp``'s syndrome registers (-68); before repair, the queue's
       ``fill_row_q`` into ``u_wrq.settled_q`` (-496)
     - ``make synth``

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` under
Verilator over the coverage list, ``dv/coverage/tests.txt``, and then counts
the test plan's cover points in the logs of the last ``make test``. Each
test of the list runs in its Verilator build with assertions on and with its
own seed and plusargs, and the counts of all runs are merged and reported
per unit of ``rtl/`` and in total. The step fails when any of these holds:

* a build fails, or a run fails, crashes or runs past its limit of 15
  minutes of processor time (``COVERAGE_TIME_LIMIT``);
* the coverage data or a report line cannot be read;
* a module of ``rtl/`` outside the checkers was in no build;
* a bench or a test list of ``dv/lists`` has no test on the coverage list,
  or an entry of the coverage list or of the exclusions matches nothing;
* the total of lines or of branches is below 90%;
* a cover point was never hit and has no reason, or the test step's logs
  are incomplete (see `Cover points`_).

When a run fails, no figure is given. Counts are never merged from the
runs that passed alone, because such a figure would describe a different
list. A test that its list marks ``xfail`` gets no allowance here, so the
coverage list holds only tests that pass under Verilator.

A line is a line that Verilator instruments, which leaves out declarations
and unconditional continuous assignments. A branch is one arm of an ``if``,
``case`` or ``?:``, counted once per source line and kind over every
instance. Verilator counts only the code that a build elaborates, so a
generate branch that a build leaves out is missing from its count rather
than uncovered. ``dv/coverage/coverage.vlt`` turns coverage off in ``dv/``
and in the bound checkers of ``rtl/sva``, which are verification code that
is never taped out. Their assertions still run in every test.

Coverage list
~~~~~~~~~~~~~

The test step runs every test of the lists in the simulator. Coverage runs
a selection of them again under Verilator, because running all of them
there took longer than CI may take. An earlier run of every test under
Verilator (revision ``badf047``, over the 419 runs that passed) reached
99.7% of lines and 99.2% of branches, far above the 90% that is required.
A later list of 109 runs, with every unit bench in its large parameter set
and one to seven top-level tests of every feature group, reached the same
figures. We then chose runs greedily from that list's counts, each time the
run that added the most lines and branch arms not yet hit, until nothing
was left that the 109 runs hit. That gave 29 runs. They left out the RS
codec bench, the slot packer's channel model bench, the queue bench and
``pickq.list``, so one run of each was added back. The script fails when a
bench or a test list of ``dv/lists`` (other than the channel model's own)
has no test on the coverage list.

The unit benches run in their large parameter set (two SID bits, 64-entry
queues, four channels for the register block and the reconfiguration
unit). Their small parameter sets are left out, because the same source
lines are built in the large set and the small top level runs the
single-channel, SID-less and 32-entry cases.

.. list-table:: Coverage list (``dv/coverage/tests.txt``)
   :header-rows: 1

   * - Group
     - Runs
     - Tests
   * - AXI port benches
     - 3
     - ``axi_exclusive_large``, ``axi_rob_pressure_large``, and
       ``axi_random_macros_large``, the only build of the macro shape of
       ``chw_ram_1r1w``
   * - slot packer benches
     - 2
     - ``cmd_reset``, and ``cmd_model_pairing`` for the channel model bench
   * - register and data path benches
     - 4
     - ``csr_regs_large``, ``wdp_placement_dbi``, ``rdp_capture_route``,
       and ``rs_codec`` for the RS codec bench
   * - power unit bench
     - 3
     - ``pwr_cancel``, ``pwr_long_idle``, ``pwr_long_self_refresh``
   * - refresh and reconfiguration benches
     - 5
     - ``refresh_table37``, ``refresh_power_down_catch_up``,
       ``refresh_refi_cut_refab``, ``refresh_urgent_cap``,
       ``recfg_train_race``
   * - training bench
     - 4
     - ``train_eye_example_dbi``, ``train_requests``, ``train_limits``,
       ``train_interlocks``
   * - queue bench
     - 1
     - ``txq_random_q64``, for the bench
   * - top level (``top.list``)
     - 6
     - RMW fill, partial poison, RAA with RFM and ARFM, a grant stage
       commit, and the ``top_points_wake`` and ``top_points_mrs`` tests
   * - two-stage pick (``pickq.list``)
     - 1
     - ``top_pickq_collide_refresh_small``, for the list
   * - power states (``power.list``)
     - 1
     - ``top_pwr_sr_update_small``
   * - review cases (``review.list``)
     - 1
     - ``top_arfm_retarget_small``, for the list
   * - training (``train.list``)
     - 2
     - ``top_train_update_race_small``, ``top_train_mix_small``
   * - scheduler (``sched.list``), reduced large build
     - 1
     - ``sched_refresh_large``, the only run of the large build

The list has 34 runs in 15 builds: the 33 of the run measured below and
``top_arfm_retarget_small``, added afterwards so that the review cases' list
takes part. Every build stays, because each holds a
bench that must take part. The channel model's own tests (``model.list``)
contain no RTL and are not listed. A test that is dropped from the list
still runs in the test step, and a new RTL line that only it reaches shows
as uncovered here, so the list must be revised when the figure falls.

Builds
~~~~~~

The large top-level tests of the list run in one reduced large build, with
two channels, two SID bits and 64-entry queues (``COVERAGE_LARGE``). It
contains every line of the four-channel build, because no generate
condition of ``rtl/`` depends on the number of channels or on the queue
depth beyond loop bounds and widths. The one generate condition on a depth,
the macro shape in ``chw_ram_1r1w``, is built only under ``CHW_RAM_MACROS``,
which the AXI port's macro bench (``dv/unit/axi/tb_macros.f``) defines. The
second channel makes the per-channel loops and the channel select take more
than one value, and the two SID bits build every SID-indexed block, such as
the 64 bank entries of ``chw_txq_bank`` and ``chw_txq_page`` and the
per-SID refresh state. We keep 64 entries rather than 32 so that the large
tests, whose pass thresholds were set on the large build, run on the queues
they were written for. The four-channel build generates about 190 MB of
C++, which takes too long to compile for CI. The register block and the
reconfiguration unit run in four channels in their own benches, which
covers the register decode of channels 2 and 3. The small top level adds
the single-channel, SID-less and 32-entry cases.

Every bench, top and parameter set is built once, and its tests then run
side by side, one job slot each. Verilator only generates the C++, in one
job slot, and make then compiles it at ``-O1`` with one job for a unit
bench and up to four for the top level. Verilator's own runtime objects are
the same in every build, so the first build compiles them and the others
copy them. The one exception to ``-O1`` is a generated file over 2 MB,
which is compiled without optimization. Such a file holds a testbench's
test sequences, because Verilator inlines every task of them into one
coroutine that gcc cannot split. At the top level it has about 250,000
lines (19 MB of C++), and in an earlier run at ``-O1`` that file alone took
16 minutes of processor time. The AXI port bench's is 4.5 MB. Those
sequences run very little, and the RTL is split into smaller files. All builds
start together and wait for their slots, the top-level ones first. A build
folder is removed once its tests have run.

Two build options only save time and leave the model as it was. Verilator
runs with ``-fno-dedup``, which turns off its search for duplicate logic.
That search took most of the top level's generation time and merged
nothing, so the generated C++ is the same with or without it. The generated files are also compiled in
groups rather than one by one. The script writes, for each job of the
build, one source file that includes its share of the fast files and one
that includes its share of the slow ones, as Verilator's own single-file
build does, and hands those to Verilator's makefile in place of the file
lists. Every compile loads the 110 MB precompiled header first, which took
about 0.9 s, so fewer and larger compiles save that time. A test
sequence file over 2 MB is still compiled alone, in a job slot of its own
beside the groups, so that the slots of the groups are freed as soon as
they are done rather than held until the longest file ends.

The builds pass ``-Wno-IMPURE``. Verilator keeps the training bench's
toggle count, a function with a ``ref`` argument, as a call and then
refuses the call's read of a bench variable as unsupported. The waiver
lets it through, and the bench's own checks judge the result.

Registers start at zero under Verilator. With random start values the first
clock edge trips the AXI master's reset check and the channel model, because
a reset that is low from time zero gives the reset synchronizer no falling
edge, so its output is random until the first clock.

``dv/coverage/dropped_files.txt`` names the files that the Verilator builds
leave out (none at present), and ``dv/coverage/exclusions.txt`` the code that
is left out of the figure, each with its reason. The script refuses an entry
without a reason and one that matches nothing.

Results
~~~~~~~

An earlier coverage run failed ten runs of ``top_refresh_modes_*`` and
``top_refi_change_*`` on their REFpb round check, which pass in the
simulator. The cause was in the testbench. Its reset is low from time
zero. The four-state simulator takes the reset synchronizer's step from X
to 0 as a falling edge and resets the controller at once. Verilator starts
every register at zero, so the synchronizer's output never falls and the
controller takes its reset only at the first rising edge, with an all-zero
command frame before it. The command decoders sampled that frame at the
first edge as six REFpb to bank 0 of PC0 and three MRS, and the round
checks counted the repeats of bank 0. The channel model ignores every frame
while ``phy_reset_n`` is low, so it saw nothing wrong. The decoders of
``tb_hbmc`` now start at the edge after the controller's first rising edge
in reset. In the simulator that frame was a NOP frame, so its logs are
unchanged. With ``+CMD_TRACE``, which prints each decoded command, the two
simulators' command streams match up to the first random request, whose
address comes from each simulator's own random sequence. The ten tests pass
in both, under Verilator in builds with the coverage run's options less
coverage, and the large ones in its two-channel build.

The coverage script of revision ``adf2baf`` ran the coverage list of that
revision (103 runs) with three job slots (``scripts/coverage.sh
build/coverage 3``), on a machine that other work kept at a load of 25 to
60. All 103 runs passed. The run took 92 minutes of wall time and 5,952 s
of processor time, of which 5,042 s were builds and 817 s were runs. Two
exclusions named the lines above the default arms they describe, which had
moved down one line, and failed the run as unused. With the lines
corrected, the report of the same merged counts gives these figures:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``axi``
     - 100.0% (543 of 543)
     - 99.8% (507 of 508)
   * - ``cmd``
     - 100.0% (982 of 982)
     - 99.6% (541 of 543)
   * - ``csr``
     - 100.0% (554 of 554)
     - 100.0% (512 of 512)
   * - ``dp``
     - 100.0% (466 of 466)
     - 99.7% (320 of 321)
   * - ``lib``
     - 100.0% (111 of 111)
     - 100.0% (67 of 67)
   * - ``pwr``
     - 100.0% (137 of 137)
     - 100.0% (147 of 147)
   * - ``recfg``
     - 100.0% (246 of 246)
     - 100.0% (250 of 250)
   * - ``refresh``
     - 100.0% (210 of 210)
     - 99.5% (190 of 191)
   * - ``top``
     - 100.0% (8 of 8)
     - 100.0% (7 of 7)
   * - ``train``
     - 97.3% (475 of 488)
     - 95.0% (517 of 544)
   * - ``txq``
     - 100.0% (782 of 782)
     - 100.0% (525 of 525)
   * - total
     - 99.7% (4,514 of 4,527)
     - 99.1% (3,583 of 3,615)

Processor time
~~~~~~~~~~~~~~

The step may take about 3,500 s of processor time, and that first run took
5,952 s, mostly in builds. We timed each stage of a build on its own:
Verilator's generation with its ``--stats`` report, and every compile of
the small top level with GNU ``time``. The small top level at
``-O1`` then took 210 s to generate and 585 s to compile. Of the compile,
201 s went to the test-sequence file at ``-O0``, about 25 s to Verilator's
runtime objects, 17 s to the two precompiled headers, and the rest to some
160 generated files of a second or more each. Verilator's report put 183 s
of the 225 s of elapsed generation time in one pass (gate optimization).
With its search for duplicate logic turned off, that pass took 1.5 s.
These changes were tried:

.. list-table::
   :header-rows: 1

   * - Change
     - Measured on
     - Result
     - Kept
   * - test-sequence files over 2 MB at ``-O0``
     - reconfiguration bench alone (``scripts/coverage.sh build/coverage 3
       '^recfg_'``)
     - build 873 s before, 71 s after
     - yes
   * - whole top level at ``-O0``
     - small top level and ``top_random_small``
     - build 391 s before, 335 s after, but the run 5 s before and 24 s
       after
     - no
   * - ``-fno-dedup``
     - generation of the small and the reduced large top level
     - small 210 s before, 44 s after, with the same generated C++; reduced
       large 114 s after, against 408 s in the first run
     - yes
   * - ``-fno-gate``
     - generation of the small top level
     - 42 s, but without gate optimization the model changes
     - no
   * - generated files compiled in groups
     - compile of the small top level, less the test-sequence file
     - 378 s before, about 210 s after in four fast and two slow groups,
       both with the runtime objects
     - yes
   * - ``-fno-inline-funcs``, so that tasks and functions stay calls
     - whole list on 5873388, beside a run without it
     - builds 675 s against 1,398 s, and the refresh bench's test-sequence
       file 0.5 MB against 26 MB, but 16 of the 34 runs failed, most on
       ``a_phy_latency`` of the read data path checker
     - no
   * - clang 14 in place of gcc
     - refresh bench
     - the compiler ran out of memory on the test-sequence file (5.6 GB)
     - no

Most of these were measured at a load of 30 to 70 on eight cores, which
makes processor time longer than on a quiet machine. The small top level,
for example, took 391 s to build at a load of 6 to 27 and 694 s in the
first run of the whole list. Figures taken at different loads compare
only roughly. Several ideas were not measured: keeping the test tasks as
separate functions (Verilator's ``no_inline``), because the tasks read
bench variables, which Verilator then schedules differently (its IMPURE
warning), hierarchical Verilation of the channel, one build for the slot
packer's two benches or for the AXI port's two, and shorter top-level
runs.

With ``-fno-dedup`` and the grouped compile, ``make coverage
COVERAGE_JOBS=4`` ran the 109 runs of the previous list in 15 builds,
at a load of 33 to 70. All 109 runs passed, with 99.7% of lines (4,690 of
4,703) and 99.2% of branches (3,694 of 3,724). The step took 94 minutes of
wall time and 4,937 s of processor time (GNU ``time`` around
``make coverage``), so it was over its 3,500 s. The script counted
3,334 s in builds and 1,479 s in runs. In that run the test-sequence file
was still compiled within the four slots of its build's groups. The
separate slot was added afterwards and checked with
``scripts/coverage.sh build/val_cov 2 '^(rs_codec|axi_latency_large)$'``
only. The cover points were not counted, because no test step had run in
that build folder.

.. list-table::
   :header-rows: 1

   * - Build
     - First run
     - This run
   * - top level, reduced large build
     - 1,173 s
     - 1,006 s
   * - top level, small build
     - 694 s
     - 522 s
   * - training bench
     - 317 s
     - 290 s
   * - queue bench
     - 230 s
     - 290 s
   * - slot packer model bench
     - 240 s
     - 212 s
   * - slot packer bench
     - 193 s
     - 192 s
   * - refresh bench
     - 205 s
     - 166 s
   * - register, data path and power benches
     - 488 s
     - 355 s
   * - AXI port bench and macro bench
     - 629 s
     - 201 s
   * - reconfiguration bench
     - 873 s
     - 100 s

Much of what remained was waiting rather than work. Every build and run
starts at once and waits in ``scripts/slot.sh`` for a job slot. In that run
every waiter tried the slots and slept for a second in turn, which used
1.8% of a core per waiter (0.40 s in 22 s, with four slots), and we
estimated that about 2,000 s of the 4,937 s went to it. The power unit's
runs, for example, took 8 or 9 s of processor time each after waiting about
500 s. Waiters now sleep on a lock, and only the one that holds it looks
for a free slot.

The list was then cut to the 33 runs above (see `Coverage list`_). ``make
coverage COVERAGE_JOBS=4`` on that list and the blocking wait, at a load
(one-minute average) of 11 to 36, gave these figures:

.. list-table::
   :header-rows: 1

   * - Measure
     - 109 runs, polling wait
     - 33 runs, blocking wait
   * - processor time (GNU ``time`` around ``make coverage``)
     - 4,937 s
     - 3,287 s
   * - builds, as the script counts them
     - 3,334 s
     - 2,924 s
   * - runs, as the script counts them
     - 1,479 s
     - 317 s
   * - wall time
     - 94 minutes
     - 23 minutes
   * - lines
     - 99.7% (4,690 of 4,703)
     - 99.7% (4,813 of 4,826)
   * - branches
     - 99.2% (3,694 of 3,724)
     - 99.2% (3,792 of 3,822)

All 33 runs passed, and the step is now under its 3,500 s. The line and
branch counts grew because the RTL grew between the two revisions. The
shorter list misses 13 lines and 30 branch arms, in the same files and the
same number per file as the longer one, and misses nothing else. Both measurements are
one run each on a shared machine, so the share of the saving that is due to
the wait and the share due to the shorter list were not separated. The
15 builds are now almost all of the time, with the two top-level builds at
962 s and 570 s. The cover points were not counted in this run, because no
test step had run in its build folder, so the step ended in failure there
as it should.

Cover points
------------

The test plan's cover points are counted by the testbench, not by the
design. The channel model, the refresh ledger and the data lanes count what
they see on the PHY frame, the AXI master counts bursts, stalls, exclusive
outcomes and ordering hazards, and the training wait counts outcomes. Each
count goes into ``tb_cover_pkg`` under a fixed name, and the channel model
prints every count as a ``COVER`` line when the run ends. ``make coverage``
sums these lines over the logs of the last ``make test``
(``build/test``), where every test of the lists runs in the simulator,
against ``dv/coverage/cover_points.txt``, which lists each planned point
with what it counts. A point that no test hits fails the step, unless
``dv/coverage/uncovered_points.txt`` lists it with a reason, and an entry
there that is hit fails it too. The step also fails when a test of the
lists has no result in ``build/test/results.txt``, so a partial
``make test`` cannot pass, and when the log of a test whose bench holds the
channel model (the top level, the channel model's own bench, the slot
packer's model bench and the training bench) has no ``COVER`` line. The
Verilator runs of the coverage list are not used for this, because they
hold only part of the tests and Verilator's random sequences differ from
the simulator's.

The testbench names a wake by the first command after PDX or SRX that is not
a precharge: traffic, an MRS, a refresh or RFM, training, or a self-refresh
entry after a power-down exit. Precharges are passed over because an update
closes the banks before its first MRS. Training is an MR8 write that sets
WDQS2CK, or an ACT to bank 0 on the reserved row, which the testbench passes
to the channel model whenever it programs MAP_TRAIN. An update shows as an
MRS, and an SR_EXIT shows as the refresh that pays the debt of the stay, or
as traffic when the stay was too short to owe one. "RFM blocked" is a bank at
RAAIMT on a device that Table 37 says ignores RFM, where the controller must
not send one. An MRS counts as under traffic within 200 cycles of a column
command of its channel. A write DPAR error is a write UI whose parity the
channel model finds wrong at its pins, which it answers with DERR. A REFab
inside a round can also be the fallback or a catch-up REFab, so the switch
in mid-round is counted apart, at the APB write that clears REFRESH.PER_BANK
while the refresh ledger of some PC holds a partly done round.

.. list-table:: Planned cover points (``dv/coverage/cover_points.txt``)
   :header-rows: 1

   * - Group
     - Points
     - Counted by
   * - row commands on each half-slot, ACT spill
     - ``row_half0`` to ``row_half5``, ``act_spill``
     - channel model
   * - Table 32 pairings
     - ``pair_*``, one per rising-edge command, falling PRE and PC that
       Table 32 allows (18)
     - channel model
   * - column slots of both PCs
     - ``column_slot0_pc0`` to ``column_slot2_pc1``
     - channel model
   * - refresh modes and a switch in mid-round
     - ``row_CMD_REFAB``, ``row_CMD_REFPB``, ``refab_inside_round``,
       ``refresh_switch_in_round``
     - channel model and refresh ledger, with the APB writes to REFRESH
   * - REFab postponement up to 8
     - ``refresh_owed1`` to ``refresh_owed8``
     - refresh ledger
   * - ARFM levels and a change, RAA at RAAMMT, RFM blocked and sent
     - ``arfm_level0`` to ``arfm_level3``, ``arfm_change``, ``raa_at_mmt``,
       ``rfm_blocked_by_table37``, ``row_CMD_RFMAB``, ``row_CMD_RFMPB``
     - channel model
   * - MRS of each kind under traffic
     - ``mrs_mrN_under_traffic`` for MR0 to MR4, MR6 and MR8
     - channel model
   * - ECC clean, corrected on each pin, uncorrectable
     - ``ecc_clean``, ``ecc_pin0`` to ``ecc_pin33``, ``ecc_uncorrectable``
     - data lanes, from the injected faults
   * - DBI state resets, DPAR errors
     - ``dbi_reset_write_to_read``, ``dbi_reset_mrs``, ``dbi_reset_srx``,
       ``dbi_reset_reset_n``, ``dpar_read_error``, ``dpar_write_error``
     - data lanes and channel model
   * - power-down and self-refresh entries and wakes
     - ``row_CMD_PDE``, ``row_CMD_SRE``, ``row_CMD_PDX``, ``row_CMD_SRX``,
       ``wake_CMD_PDX_*`` (traffic, MRS, refresh, training, entry),
       ``wake_CMD_SRX_*`` (traffic, MRS, refresh)
     - channel model
   * - training outcomes
     - ``train_done_clean``, ``train_wdqs_fail``, ``train_deskew_fail``
     - the training tests' wait on TRAIN_STATUS
   * - AXI burst kinds
     - ``axi_read_*`` and ``axi_write_*`` for INCR, WRAP, FIXED and narrow
     - AXI master
   * - backpressure on every channel
     - ``stall_aw_portN`` and the same for W, AR, R and B, ports 0 to 7
     - AXI master
   * - exclusive pass and fail
     - ``exclusive_pass``, ``exclusive_fail``
     - AXI master
   * - ordering hazards
     - ``hazard_read_after_write``, ``hazard_write_after_write`` (merge),
       ``hazard_partial_write`` (RMW)
     - AXI master with the reference model
   * - latency range and update copy
     - ``latency_refused_init``, ``latency_refused_update``,
       ``latency_refused_update_mixed``, ``latency_init_rl4_wl4``,
       ``latency_init_rl63_wl31``, ``update_shadow_write_busy``
     - the register writes of the tests ``top_latency_range_*`` and
       ``top_update_copy_small``
   * - host ECC switched by updates
     - ``ecc_update_off_traffic``, ``ecc_update_on_rewrite``,
       ``ecc_write_update_busy``, ``ecc_update_one_channel``
     - the tests ``top_ecc_update_*``

The tests ``top_points_*`` (``dv/tb/tests/test_points.svh``) reach the
points that the other tests left unhit. They run in the small build, with
the reference model and the channel models checking as in every other test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
     - Points it adds
   * - ``top_points_mrs_small``
     - two updates of MR0 to MR4 and MR6 with both ports busy, the first
       raising RL, WL and the auto-precharge values and turning DBI and DPAR
       on
     - ``mrs_mr4_under_traffic``, ``mrs_mr6_under_traffic``
   * - ``top_points_wake_small``
     - an update in power-down, an SR_EXIT with read DBI on, and an update in
       self-refresh
     - ``wake_CMD_PDX_mrs``, ``wake_CMD_SRX_mrs``, ``dbi_reset_srx``
   * - ``top_points_rfm_pairs_small``
     - reads that each need an ACT on both PCs of a device that recognizes
       RFM, with rows closed after 3 idle cycles
     - ``pair_CMD_RFMPB+PREPB_other_pc``
   * - ``top_points_dpar_write_small``
     - host writes with group T1 off its write eye, so that the device sees
       a DPAR error in every UI, and a check that the controller logs one
       DERR event per cycle with DERR on the port
     - ``dpar_write_error``
   * - ``top_points_deskew_wake_small``
     - a deskew sweep of port 0 whose 200-cycle gaps are longer than a
       20-cycle power-down idle time, so that each window wakes the channel
     - ``wake_CMD_PDX_training`` from a deskew window
   * - ``top_points_dbi_reset_small``
     - a controller reset with read and write DBI on, then reads of the lines
       written before it and new writes with DBI on again
     - ``dbi_reset_reset_n``
   * - ``top_points_deskew_dpar_small``
     - a deskew sweep with write DPAR on in which T1 has a write eye of its
       own, and a check that the DERR that the device raises in the windows
       is not logged
     - ``dpar_write_error`` inside deskew windows

The last test exists because ``top_train_deskew_dpar_*`` never makes the
device raise DERR. All its groups share one eye, so an off-eye write has all
its pins received low and even parity, and its check that no DERR is logged
during the windows cannot fail.

Summed by the coverage report's cover-point code over the logs of a full
``make test`` of revision 27b248a, without the ``model_*`` tests, together
with ``top_points_*``, ``top_refresh_modes_*`` and the small-build power and
training tests run again on a later revision, 160 of the 169 points are
hit. The other 9 are the pairings in the table below, which
``dv/coverage/uncovered_points.txt`` lists. The count has not yet been
made by ``make coverage`` over the logs of one full ``make test`` of this
revision. Some points are hit by one test only:
``pair_CMD_ACT+PREAB_other_pc`` and ``pair_CMD_PREAB+PREPB_other_pc`` by
the slot packer's random test ``cmd_model_small_random``, and most points
of the table above by their own test.

The Table 32 pairings that no test reaches follow from how the controller
places row commands:

.. list-table::
   :header-rows: 1

   * - Points
     - Reason
   * - ``pair_CMD_PREPB+PREPB_same_pc``, ``pair_CMD_REFPB+PREPB_same_pc``,
       ``pair_CMD_RFMPB+PREPB_same_pc``
     - Not reachable. A PC places at most one row command per cycle, and only
       an ACT reaches into the next cycle, so a falling half beside the PC's
       own PREpb, REFpb or RFMpb never holds a second command of that PC.
   * - ``pair_CMD_RFMAB+PREPB_other_pc``, ``pair_CMD_RFMAB+PREAB_other_pc``
     - Not reached. In every top-level log RFMab comes only from the drain
       of an ARFM change, and the refresh unit sends RFMpb for a bank at
       RAAIMT. The drain follows the PREab of both PCs in one CK with both
       queues quiesced, also when one PC has every bank closed, as the
       frames of 96 ARFM changes at a sweep of delays showed (a run not
       kept as a test).
   * - ``pair_CMD_PREPB+PREAB_other_pc``, ``pair_CMD_REFPB+PREAB_other_pc``,
       ``pair_CMD_RFMPB+PREAB_other_pc``, ``pair_CMD_REFAB+PREAB_other_pc``
     - Not reached. The reconfiguration sequencer sends the PREab of both PCs
       in one CK, so a PREab of one PC alone comes only from a power-down
       entry of an idle channel. A PC with an open bank gets its own PREab
       ahead of its PREpb, and a refresh or RFM candidate cancels the entry,
       so the pair needs a candidate in the one cycle that the power unit
       sees late. Sweeps of 48 entries against an idle-close PREpb of the
       other PC and of 60 against the tREFI boundary did not reach it, and
       they were not kept as tests.

Implementation
--------------

``make pnr`` takes the units from synthesis through layout at both builds'
parameters, proves each routed netlist equal to its RTL and runs the
synthesized top at gate level.
It runs outside CI. The programs behind each step are listed in
``tools/README.rst``.

Layout
~~~~~~

Both builds are far past the 40,000 cells above which a block is laid out
unit by unit or at reduced sizes (see Synthesis for their sizes). We lay out
the units of the small build one at a time, each with the parameters that
the small build gives it (one channel, no SID bits, 32-entry queues),
because that is both the smallest size the design is built at and the build
that the gate-level tests run. Every unit is synthesized at
the slow corner, placed and routed with the ASAP7 RVT cells and the
fakeregfile macros, and timed at the slow (WC) and fast (BC) corners at
2083 ps. All units share ``syn/layout/config.mk`` and ``syn/chw_hbmc.sdc``,
whose ports have separate minimum and maximum delays. ``make pnr-UNIT`` runs
one unit and ``make pnr-units`` all of ``PNR_UNITS``.

A unit passes when every net is routed, the router reports no DRC
violation, and no setup or hold slack is negative at either corner.
``scripts/layout_report.py`` prints these figures as one table per run from
the flow's reports and a report of our own (``syn/layout/corner_report.tcl``,
written at the end of the flow), together with the verdict of the
equivalence check and the wall time and peak memory of each layout stage. A
missing report, a missing figure, a line that it cannot read, a stage log
without its time line or an equivalence check that did not pass fails the
table, and so does any unmet check.

Port delays count from the clock at the registers. A unit's registers get
the clock some 40 ps to 410 ps after its clock port, depending on the corner
and the unit's size, and the units on the other side of each port hang on
the same tree. So every port delay is taken against a virtual clock,
``clk_registers``, of the same period, whose source latency runs from the
earliest to the latest arrival of ``clk`` at a register of the unit being
laid out. Before the clock tree is built both clocks are ideal. From the
clock tree step on, the router keeps that latency in step with the tree. A
virtual clock has one latency for all corners, so during the layout steps it
spans the BC tree's earliest arrival and the WC tree's latest. That reads an
output worse than it is at either corner, by the difference between the two
trees, and the repairs work against this safe bound. Sign-off then times
each corner with the latency of that corner's own tree. The common 800 ps
budget and the crossing budgets keep their values.

For example, the register behind ``pack_train_rfc_busy[1]`` in
``chw_slot_pack`` gets the clock 211 ps after the port at WC, and the flag
reaches the port at 345 ps. It must be valid 200 ps after the edge at the
receiving registers, and the earliest register of the WC tree sees the edge
at 196 ps, so the flag is due at 396 ps and meets by 51 ps. Against the span
of both corners it would be due at 304 ps, because the BC tree starts at
104 ps, and it would miss by 42 ps. The flow's own reports of this unit show
that miss, since they time against the span.

The sign-off report (``6_signoff.rpt``) writes each corner's earliest and
latest arrival, the latency that the timer held for that corner, read back
from the constraints it writes, and the worst paths of each corner
(``6_signoff_paths_WC.rpt`` and ``_BC``). The sign-off table fails a run in
which the latency of a corner differs from its tree by more than 0.2 ps, so
a run without the latency fails as well.

Setup keeps the 60 ps clock uncertainty. Hold takes 20 ps of its own,
because the jitter part of the 60 ps does not apply between a launch and a
capture on the same edge. Units with many short paths into registers can
still need more hold buffers at the fast corner than the flow's own repair
adds, so ``syn/layout/hold_repair.tcl`` runs a second hold repair after the
clock tree with a higher buffer limit. Note that the fast library has one
timing group of the XOR and XNOR cells that the slow library lacks, and the
timer passes over it at BC.

The timer adds only the load-dependent part of a driving cell's delay, so
the flip-flop that drives the slot packer's candidate inputs in the
constraints leaves out its clock-to-Q of about 69 ps at WC. At hold that
errs on the safe side. In the large build's layout of ``chw_slot_pack`` on
revision 5b869c3 (``make pnr-large-chw_slot_pack``), a timing report from
those ports on the routed layout gives 78.6 ps of WC setup slack on the
register-fed candidates and 72.9 ps on the glue inputs, so about 10 ps and
4 ps would be left with the clock-to-Q counted.

``make pnr-large-UNIT`` lays out a unit at the large build's parameters
wherever they differ from the small build's, in ``build/pnr/UNIT_large``,
and ``make pnr-large`` runs all eight such units. ``chw_train`` takes
``SID_BITS`` but none of its logic depends on it, so its layout at the large
build's parameters is the same as at the small build's. At four channels
``chw_csr`` has 5,478 ports, more than the edge of a core at the common 45%
utilization can take, so its die is drawn at 20%, 137 um on a side
(``pnr_large_settings_chw_csr`` in the ``Makefile``).

``make pnr-small-build`` lays out the whole small build in one run, so that
the crossings between units are timed in one layout. For a design of this
size ``pnr_small_build_settings`` in the ``Makefile`` turns timing-driven
global placement off, because it took 16 of the first 38 minutes of layout
on revision badf047. The placer then works on wire length and routability
alone, and timing is left to the repairs after placement and after the clock
tree. The intermediate stage reports, the last-gasp repair and the repair
after global routing are skipped as well, because each of them times the
whole design again. The clock tree stage is then by far the longest, since
its repair starts from a placement that was not driven by timing.

Equivalence
~~~~~~~~~~~

Each routed netlist is proved equal to a reference written from the unit's RTL
with the same parameters. Registers may be merged or moved, and every power-up
state of the netlist must act as some power-up state of the RTL. Where the
reference holds an x, the netlist may hold any value. ``chw_train`` has
one, from a selection that has no value for the case where none of its
conditions holds, and ``chw_recfg`` has a constant x whose source has not
been traced. The x that ``chw_refresh`` had on revision ``f03c1fc`` came
from a FIFO read that could pass the end of its storage, and went away when
the FIFO's read became an AND-OR over its entries. A proof that ends with no
answer within its budget fails. The budget is 30 minutes, 60 minutes for
the whole small build, and 90 minutes on four threads for ``chw_slot_pack``
at the large build's parameters, the slowest unit to prove, which has taken from 8 minutes to nearly an hour
depending on the layout.

The whole small build has a job of its own (``pnr_small_build_equiv`` in
the ``Makefile``), which differs from the units' in two ways. At the top the
register of the reset synchronizer drives the clears of every other register,
which happens in no unit. The checker relates such a register only with its
check for pulses on clocks and clears turned off, so this proof does not
show that the layout keeps glitches away from the clears. The reset tree of
the layout is built of buffers and inverters behind that one register, and
the timer checks its recovery and removal at both corners. The hints of the
check are the stages of synthesis, and for 490,000 cells the checker cannot
hold them all in memory, so the job keeps three of them (the design as read,
after merging and after mapping) and the checker proves each step between
them. With both changes the check takes about 13 minutes on two threads and
under 4 GB, without naming the reset (see the table). Neither change is
needed by any unit, so the units keep the plain job.

In ``chw_slot_pack`` at the large build's parameters synthesis removes about 6,800 of the 20,700
register bits of the reference, 5,764 of them as constants and about 1,050 as
twins of other registers, and the checker reports that it found no relation
between the registers of the two sides. This already happens on the
synthesized netlist, so the router is not the cause. A synthesis that keeps
every register by its name would let the checker pair them, but that build of
the same unit missed the clock by 530 ps, so synthesis was left as it is. A
trial of ABC's inductive sequential check (``dsec``) on the same routed
netlist, from reset and outside the project's scripts, was stopped without an
answer after 25 minutes. The checker itself then proved the routed netlist
with a 60-minute budget on four threads, in 56.5 minutes.

The table lists the checks of the large netlists. They ran on a machine
shared with layouts and simulations, so the wall times are long for their
processor times. The checks of the whole small build on fd4e0c6 were run by
hand, with the job of ``tools/equiv.sh`` changed one key at a time, before
the script took these settings, and their peak memory is the checker's own
figure but for the first, which is that of its largest process.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Revision
     - Check
     - Result
     - Wall time
     - Peak memory
   * - ``chw_slot_pack`` (``SID_BITS=2``), synthesized
     - c416e81
     - four threads, ``EQUIV_NETLIST=synth/chw_slot_pack.v``
     - no answer, 12,269 compare points undecided
     - 1,499 s
     - 3.5 GB
   * - ``chw_slot_pack`` (``SID_BITS=2``), routed
     - 05ebae8
     - two threads (``make pnr-large-chw_slot_pack``)
     - no answer, 539 compare points undecided
     - 1,800 s
     - 3.7 GB
   * - ``chw_slot_pack`` (``SID_BITS=2``), routed
     - 05ebae8
     - four threads, ``EQUIV_BUDGET_S=3600``
     - pass
     - 3,392 s
     - 3.4 GB
   * - ``chw_slot_pack`` (``SID_BITS=2``), routed
     - 5b869c3
     - four threads, 90-minute budget (``make pnr-large-chw_slot_pack``)
     - pass
     - 472 s (1,092 s of processor time)
     - 3.7 GB
   * - ``chw_slot_pack`` (``SID_BITS=2``), routed
     - 5873388
     - four threads, 90-minute budget (``make pnr-large-chw_slot_pack``)
     - pass
     - 867 s (1,320 s of processor time)
     - 3.7 GB
   * - ``chw_txq`` (``QUEUE_DEPTH=64``, ``SID_BITS=2``), routed
     - 05ebae8
     - two threads (``make pnr-large-chw_txq``)
     - pass
     - 965 s
     - 3.9 GB
   * - ``chw_txq`` (``QUEUE_DEPTH=64``, ``SID_BITS=2``), routed, again
     - 05ebae8
     - two threads (``make equiv-large-chw_txq``)
     - pass
     - 615 s
     - 4.2 GB
   * - ``chw_txq`` (``QUEUE_DEPTH=64``, ``SID_BITS=2``), routed
     - 7665a71
     - two threads (``make pnr-large-chw_txq``)
     - pass
     - 251 s (423 s of processor time)
     - 4.1 GB
   * - ``chw_txq`` (``QUEUE_DEPTH=64``, ``SID_BITS=2``), routed
     - 5873388
     - two threads (``make pnr-large-chw_txq``)
     - pass
     - 284 s (447 s of processor time)
     - 4.1 GB
   * - ``chw_hbmc``, whole small build, routed
     - 05ebae8
     - two threads (``make pnr-small-build``)
     - stopped twice with no answer yet, when the machine ran short of memory for the other runs
     - about 660 s and 530 s
     - 8.7 GB
   * - ``chw_hbmc``, whole small build, routed
     - 05ebae8
     - six threads, ``EQUIV_BUDGET_S=7200`` (``make pnr-small-build``)
     - no answer, no relation found between the registers of the two sides
     - 6,981 s (11,126 s of processor time)
     - 12.9 GB
   * - ``chw_hbmc``, whole small build, synthesized
     - fd4e0c6
     - two threads, 120 s, the units' job
     - no answer, the hints of every stage dropped after a minute
     - 120 s
     - 9.1 GB
   * - ``chw_hbmc``, whole small build, synthesized
     - fd4e0c6
     - two threads, reset named, 4 GB cap
     - no answer, memory ran short while the hints were read
     - 600 s
     - 3.6 GB
   * - ``chw_hbmc``, whole small build, routed
     - fd4e0c6
     - two threads, reset named, three stages
     - no answer, stopped at the reset synchronizer's register
     - 1,800 s
     - 4.7 GB
   * - ``chw_hbmc``, whole small build, routed
     - fd4e0c6
     - as above, with plain clears and clocks required
     - no answer, the same
     - 1,800 s
     - 3.8 GB
   * - ``chw_hbmc``, whole small build, routed
     - fd4e0c6
     - two threads, reset named, three stages, no glitch check
     - pass
     - 794 s (1,282 s of processor time)
     - 3.7 GB
   * - ``chw_hbmc``, whole small build, routed
     - fd4e0c6
     - two threads, three stages, no glitch check
     - pass
     - 752 s (1,357 s of processor time)
     - 3.8 GB
   * - ``chw_hbmc``, whole small build, routed
     - c006796
     - two threads, three stages, no glitch check (``make pnr-small-build``)
     - pass
     - 731 s (1,390 s of processor time)
     - 4.4 GB
   * - ``chw_hbmc``, whole small build, routed
     - 1435abf
     - two threads, three stages, no glitch check (``make pnr-small-build``)
     - pass
     - 733 s (1,256 s of processor time)
     - 4.3 GB

Gate level
~~~~~~~~~~

``make gatelevel`` synthesizes the whole small build and runs two tests on
its netlist with the ASAP7 cell models and the fakeregfile models of
``dv/models``, without delays. ``dv/gatelevel/chw_hbmc.sv`` stands in for the
RTL top and slices the netlist's flat port vectors back into the RTL's
arrays. The first test is a top-level test of ``tb_hbmc`` (``random`` by
default, ``GATELEVEL_TEST``). The second, ``tb_xstart``, starts every
register and memory bit at x, holds reset from time zero for 16 cycles with
the inputs idle, and checks from the last reset cycle through 200 cycles
after it that every control output is known: the AXI valids and readies,
``pready``, ``irq``, ``phy_reset_n``, the whole PHY command, and the write
valids, read enables and WDQS run bits of every PC. The queue probe of the
performance tests reads signals inside the RTL, so it is left out under
``CHW_GATE_LEVEL`` and its figures read zero there. Setting
``GATELEVEL_NETLIST`` to a netlist that synthesis has already written, such
as the one in the synthesis folder of ``make pnr-small-build``, skips the
synthesis step.

On revision 9b24cf7 we took the netlist of ``make pnr-small-build``, with
472,773 cells (84,160 of them registers) and 68 fakeregfile_32x46 macros.
``make gatelevel GATELEVEL_NETLIST=...`` ran on it three times, with
``GATELEVEL_TEST`` set to ``random``, ``refresh_modes`` and
``pwr_self_refresh``, and every run also ran ``tb_xstart``.

.. list-table::
   :header-rows: 1

   * - Test
     - Verdict
     - Simulated cycles
     - Wall time
     - Peak memory
   * - ``random``
     - pass, 411,978 bytes compared, no channel model violation
     - 12,476
     - 88 s
     - 2.4 GB
   * - ``refresh_modes``
     - pass, 261,184 bytes compared, no channel model violation
     - 15,281
     - 89 s
     - 2.3 GB
   * - ``pwr_self_refresh``
     - pass, 1,856 bytes compared, no channel model violation
     - 4,696
     - 34 s
     - 1.8 GB
   * - ``tb_xstart``, in each of the three runs
     - pass
     - 216
     - 13 s to 15 s
     - 1.7 GB

The wall time runs from the start of the simulator, compile included, to
its exit, on a machine whose load average was 44 to 55 on 8 cores at the
time. A first run of ``random`` on the same netlist under less load took
47 s. The peak memory is the sum over the simulator's processes of each
test, sampled every half second. Each of the three ``tb_hbmc`` tests
printed the same cycle count, command counts, bytes compared and cover
counts as its RTL run (``make test
TESTS='top_(random|refresh_modes|pwr_self_refresh)_small'``).

On revision 1435abf, whose synthesized RTL is that of 659ab16, ``make
gatelevel`` ran once with its own synthesis, which reads the platform's wire
figures. It gave 495,264 cells (86,447 of them registers) and met the clock
by 16 ps by its estimate of the layout. ``random`` passed with 14,055
cycles, 7,746 read beats, 439,397 bytes compared, the ECC pins of 5,382
write bursts checked against the code and no channel model violation, and
``tb_xstart`` passed. The whole target took 2 minutes 54 s at a load
average of about 15, and its largest process peaked at 1.6 GB. On c006796,
whose window passed a candidate register at most twice, both tests passed
as well (494,606 cells, ``random`` in 14,676 cycles), and on 5873388, before
the queue and training changes, the target gave 486,752 cells, met the
clock by 36 ps and ran ``random`` in 12,309 cycles with the same bytes
compared.

To make sure that the netlist is what runs, a copy of it in which the
inverter driving bit 100 of ``s_axi_r`` was replaced by a buffer was run
once. ``random`` failed on the first reads of port 1, with a DECERR beat
carrying nonzero data and then wrong bytes, and ``tb_xstart`` passed.

Results
~~~~~~~

Every unit was synthesized for these runs with the platform's wire figures
(see Synthesis). ``chw_txq`` at both builds' parameters and the whole small
build ran on 1435abf, whose RTL is that of 659ab16, in which the queue, the
training window and the channel changed. ``chw_train`` ran on c006796, whose
training files are the same. ``chw_slot_pack`` at the small build's
parameters ran on f54975f, and every other unit on 5873388, and the files
that these layouts read have not changed since. The constraints and
layout settings are the same in all of these revisions. Slacks are the
worst, in picoseconds, each corner timed with its own tree, and the total
negative slack follows where there is any. The clock tree column gives
the earliest and latest arrival of ``clk`` at a register, which is also the
port clock's latency at that corner. The layout cell count includes the clock
tree, taps, ties and the buffers of timing repair. The wall time, in minutes
and seconds, is the sum of the layout stages as ``scripts/layout_report.py``
prints it, without synthesis or the equivalence check.

The runs were made two at a time, each with two router threads and two
synthesis threads (``NUM_CORES=2 SYNTH_THREADS=2``, one each for the two
runs of ``chw_train`` on c006796), while other simulations and checks kept
the load average at 8 to 35 on 8 cores, so the wall times are only a rough
guide. Every equivalence check had two threads, and ``chw_slot_pack`` at the
large build's parameters four.

.. list-table::
   :header-rows: 1

   * - Unit
     - Revision
     - Cells, synthesis and layout
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Clock tree at WC, BC
     - DRC, unrouted
     - Equivalence
     - Layout wall time
     - Target
   * - ``chw_refresh`` (``SID_BITS=0``)
     - 5873388
     - 8,901, 10,421
     - 140.8
     - 42.5
     - 318.7
     - 9.4
     - 122 to 135, 64 to 73
     - 0, 0
     - pass
     - 0:30
     - ``pnr-chw_refresh``
   * - ``chw_recfg`` (``NUM_CHANNELS=1``)
     - 5873388
     - 4,361, 6,211
     - 326.4
     - 63.3
     - 375.4
     - 18.4
     - 120 to 133, 64 to 71
     - 0, 0
     - pass, x free
     - 0:26
     - ``pnr-chw_recfg``
   * - ``chw_csr`` (``NUM_CHANNELS=1``, ``SID_BITS=0``, ``QUEUE_DEPTH=32``)
     - 5873388
     - 9,711, 13,310
     - 728.5
     - 63.5
     - 977.9
     - 19.2
     - 130 to 146, 72 to 83
     - 0, 0
     - pass
     - 0:49
     - ``pnr-chw_csr``
   * - ``chw_pwr``
     - 5873388
     - 774, 1,187
     - 533.4
     - 60.5
     - 893.1
     - 19.3
     - 84 to 93, 44 to 48
     - 0, 0
     - pass
     - 0:13
     - ``pnr-chw_pwr``
   * - ``chw_wdp``
     - 5873388
     - 34,371, 41,011
     - 271.8
     - 61.0
     - 367.1
     - 16.8
     - 182 to 203, 102 to 116
     - 0, 0
     - pass
     - 2:37
     - ``pnr-chw_wdp``
   * - ``chw_rdp`` (``SID_BITS=0``)
     - 5873388
     - 36,738, 46,183
     - 206.7
     - 61.0
     - 726.0
     - 14.5
     - 188 to 211, 108 to 124
     - 0, 0
     - pass
     - 2:31
     - ``pnr-chw_rdp``
   * - ``chw_slot_pack`` (``SID_BITS=0``)
     - f54975f
     - 41,997, 50,411
     - 48.4
     - 57.6
     - 128.5
     - 15.6
     - 199 to 220, 117 to 130
     - 0, 0
     - pass
     - 4:59
     - ``pnr-chw_slot_pack``
   * - ``chw_train`` (``SID_BITS=0``)
     - c006796
     - 10,322, 14,789
     - 244.3
     - 41.5
     - 334.9
     - 7.7
     - 141 to 157, 74 to 85
     - 0, 0
     - pass, x free
     - 1:09
     - ``pnr-chw_train``
   * - ``chw_txq`` (``QUEUE_DEPTH=32``, ``SID_BITS=0``)
     - 1435abf
     - 109,319, 123,740
     - 129.4
     - 55.1
     - 679.7
     - 13.9
     - 210 to 238, 122 to 140
     - 0, 0
     - pass
     - 5:29
     - ``pnr-chw_txq``
   * - ``chw_axi_port`` (``QUEUE_DEPTH=32``, ``SID_BITS=0``)
     - 5873388
     - 60,912, 85,705
     - 141.4
     - 51.8
     - 276.2
     - 10.0
     - 181 to 252, 104 to 150
     - 0, 0
     - pass
     - 3:05
     - ``pnr-chw_axi_port``
   * - ``chw_txq`` (``QUEUE_DEPTH=64``, ``SID_BITS=2``)
     - 1435abf
     - 255,908, 305,168
     - 39.0
     - 61.1
     - 600.4
     - 17.3
     - 292 to 341, 172 to 201
     - 0, 0
     - pass
     - 11:54
     - ``pnr-large-chw_txq``
   * - ``chw_slot_pack`` (``SID_BITS=2``)
     - 5873388
     - 97,731, 118,312
     - 37.3
     - 51.1
     - 118.8
     - 12.4
     - 246 to 276, 138 to 157
     - 0, 0
     - pass
     - 11:21
     - ``pnr-large-chw_slot_pack``
   * - ``chw_refresh`` (``SID_BITS=2``)
     - 5873388
     - 28,656, 32,511
     - 123.8
     - 59.8
     - 311.2
     - 16.6
     - 170 to 187, 101 to 112
     - 0, 0
     - pass
     - 1:27
     - ``pnr-large-chw_refresh``
   * - ``chw_axi_port`` (``QUEUE_DEPTH=64``, ``SID_BITS=2``)
     - 5873388
     - 91,764, 128,662
     - 114.4
     - 56.2
     - 263.4
     - 12.5
     - 211 to 290, 121 to 169
     - 0, 0
     - pass
     - 4:47
     - ``pnr-large-chw_axi_port``
   * - ``chw_rdp`` (``SID_BITS=2``)
     - 5873388
     - 39,639, 48,481
     - 198.2
     - 55.9
     - 709.9
     - 12.0
     - 176 to 208, 104 to 129
     - 0, 0
     - pass
     - 2:33
     - ``pnr-large-chw_rdp``
   * - ``chw_train`` (``SID_BITS=2``)
     - c006796
     - 10,322, 14,789
     - 244.3
     - 41.5
     - 334.9
     - 7.7
     - 141 to 157, 74 to 85
     - 0, 0
     - pass, x free
     - 0:45
     - ``pnr-large-chw_train``
   * - ``chw_csr`` (``NUM_CHANNELS=4``, ``SID_BITS=2``, ``QUEUE_DEPTH=64``)
     - 5873388
     - 22,217, 40,090
     - 560.1
     - 63.2
     - 898.6
     - 18.2
     - 198 to 219, 108 to 123
     - 0, 0
     - pass
     - 1:58
     - ``pnr-large-chw_csr``
   * - ``chw_recfg`` (``NUM_CHANNELS=4``)
     - 5873388
     - 17,199, 24,684
     - 280.8
     - 58.8
     - 362.8
     - 14.8
     - 165 to 182, 88 to 100
     - 0, 0
     - pass, x free
     - 1:33
     - ``pnr-large-chw_recfg``
   * - ``chw_hbmc``, whole small build
     - 1435abf
     - 495,264, 602,565
     - 27.4
     - 43.8
     - 640.7
     - 1.7
     - 437 to 494, 252 to 296
     - 0, 0
     - pass, x free, no glitch check
     - 13:20
     - ``pnr-small-build``

Every run meets every layout check, and every routed netlist was proved
equal to its RTL. The smallest margins are those of the whole small build,
27.4 ps of setup at WC and 1.7 ps of hold at BC. Among the units the
smallest setup margin at WC is 37.3 ps, in ``chw_slot_pack`` at the large
build's parameters, followed by 39.0 ps in ``chw_txq`` at the large build's
and 48.4 ps in ``chw_slot_pack`` at the small build's. The smallest hold
margin at BC is 7.7 ps, in ``chw_train``, and 9.4 ps in ``chw_refresh`` at
the small build's parameters. The references of
``chw_train`` and ``chw_recfg`` name an x (for ``chw_recfg`` a constant x,
``x Const in chw_recfg``, whose source was not traced), so their checks
leave the x of the RTL free to take any value in the netlist.

``chw_txq`` at the large build's parameters gave 255,908 cells in
synthesis, 19,434 of them registers, and 305,168 after layout. Synthesis
met the clock by 59 ps by its estimate, on the path from the read insert
port ``axi_txq_rd_line[0]`` into the window's ``u_window.cand_q[31]``. At
sign-off the worst path at WC runs from the slot packer's ready input
``pack_txq_ready[192]``, with its 800 ps port budget, into the page's
``u_page.aged_bank_q[0]`` and meets by 39.0 ps, followed by
``u_window.cand_q[89]`` (53.8 ps) and ``u_page.cand_pre_mask_q[15]``
(54.7 ps). The layout peaked at 4,443 MB and took 11 minutes 54 s, and its
routed netlist was proved equal to the RTL in 244 s. On d88eb42, whose
window passed a candidate register at most twice, the same layout met by
49.7 ps (308,252 cells, 16.0 ps of hold at BC), and on 5873388, before the
queue's changes, by 33.5 ps. The two layouts of ``chw_train`` gave the same
routed netlist again.

The layout of ``chw_slot_pack`` on revision 05ebae8 at the large build's
parameters gave a routed netlist that its first check did not decide within
30 minutes (exit 2), with 539 compare points undecided. The same netlist was
then proved in 56.5 minutes on four threads, so this unit's check now has 90
minutes and four threads (``pnr_large_equiv_chw_slot_pack`` in the
``Makefile``). The router's timing repair had rebuilt 1,140 cones of logic in
that layout. The layout of revision 5b869c3 was proved in 8 minutes.

The whole small build was laid out and checked on 1435abf by ``make
pnr-small-build``, with two router threads and two synthesis threads,
beside the other runs, in 29 minutes. Synthesis gave 495,264 cells, 86,447
of them registers, and met the clock by 16 ps by its estimate of the layout,
on the path from ``g_pc[0].u_wdp.wr_push_q[11]`` to
``g_pc[0].u_wdp.phy_wr[10]``. The layout meets every check. Its worst setup
path at WC runs from the PHY read input ``phy_rd[84]``, with its 800 ps port
budget, into ``g_pc[1].u_rdp.g_decode[0].u_rs_decode.syndrome_q[318]`` and
meets by 27.4 ps. Its worst hold path at BC ends at a data input of a
fakeregfile macro of the read reorder buffer
(``g_pc[1].u_axi_port.u_rd.u_rob``, tile 4, ``wdata_in[3]``) and meets by
1.7 ps. Neither path passes through the queue, the training unit or the
channel, which are the parts whose RTL changed. The layout took 13 minutes,
most of them in the clock tree stage (4:05) and detailed routing (2:49, at
the peak of 7,376 MB). Its routed netlist was proved equal to the RTL in
733 s (1,256 s of processor time, 4.3 GB), with the glitch check off (see
Equivalence).

The same target on c006796, whose window passed a candidate register at most
twice, gave 494,606 cells in synthesis (1 ps of slack by the estimate) and
606,470 after layout, 7.9 ps of setup slack at WC and 4.0 ps of hold slack
at BC, and its netlist was proved in 731 s. The layout line on fd4e0c6,
whose synthesized RTL is that of release 1.2, gave 592,451 cells, 32.6 ps
and 11.0 ps, in 20 minutes at a peak of 7,326 MB. Its routed netlist is the
one on which the equivalence job of the whole small build was worked out
(see the table of Equivalence). These three are the first layouts of the
whole small build with the synthesis that reads the platform's wire
figures. The one before them, on 7665a71, met with 63.7 ps and 10.5 ps.

No layout was killed by the machine's out-of-memory handler, and none was
continued with ``PNR_RESUME=1``.

Not run yet
-----------

The SVA forms of the proof properties run in every top-level test, because
``dv/tb/files.f`` binds them to the refresh and slot-packing units, but not
in the unit testbenches of other units.

The large build has not been laid out whole, so the crossings between its
units are timed only in the unit layouts. The proof of the whole small
build's routed netlist does not look for glitches on the clears (see
Equivalence). None of
the routed netlists has been simulated, and no simulation used delays from
the layout.
The gate-level tests have not run on the large build. Design rule checks other
than the router's own, and LVS, have not been run, because the flow has no
sign-off rule deck for ASAP7.
