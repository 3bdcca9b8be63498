Chippewa-HBMC block specification
=================================

Chippewa-HBMC connects one 512-bit AXI4 port per HBM3 pseudo channel to up to
four HBM3 channels through a 1:3 PHY. A port owns the memory of exactly one PC.
Each request is split into line requests, one per beat, queued per PC,
scheduled first-ready first-come onto a row and column bus shared by the two
PCs of a channel, and its data returns through a reorder buffer. Refresh,
refresh management, reconfiguration, training and power states use the same
command path, so every command on the pins passes one legality check. The
ports, frame and timing rules are in :doc:`interface`, the registers in
:doc:`registers`.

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
   * - ``chw_train``
     - per channel
     - WDQS-to-CK alignment, deskew windows and sweeps, pattern compare, PHY code mux
   * - ``chw_pwr``
     - per channel
     - idle detection, power-down and self-refresh entry and exit, refresh freeze and RAA clear
   * - ``chw_csr``
     - one
     - APB4 registers, shadow timing set, error logs, interrupt

Request flow
------------

The port splits AR and AW bursts, in arrival order, into line requests, one per
cycle per direction. The address map builds each DRAM address bit (column pair,
bank, SID, row) from a register-selected bit of the line address and then XORs
each bank and SID bit with a register-masked set of row bits. The default map
puts the two bank-group bits lowest, then the column pair, then the other bank
bits and the SID, then the row. Consecutive lines therefore rotate through the
bank groups and come back to open rows.

A read line is split and mapped into a register, from which it is offered to
the queue, and it takes a reorder-buffer row when the queue accepts it. An AR
that finds that register free is split in the cycle it is accepted, so the
register costs no latency, and one that finds it busy waits in a single pending
entry. Rows are allocated in AR order one burst at a time, so a long burst
waits for rows freed by its own earlier beats and cannot deadlock. R returns
whole bursts without interleaving. R and B leave the port through two-entry
skid buffers, so ``s_axi_rready`` and ``s_axi_bready`` reach only a flop enable
and a multiplexer. ``s_axi_arready``, ``s_axi_awready`` and ``s_axi_wready``
each come from a flop of their own, loaded with the next cycle's value.

A write line is offered to the queue, together with its strobes, in the cycle
after its W beat is accepted at the earliest, because the insert valid leaves
the port from a flop. The queue names the write-buffer row (the row of an open entry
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

The requests of one line are performed in the order they were inserted. An
inserted read is compared with every queued read as well, and it waits until
the youngest older read of its line has been picked. A new write entry waits
in the same way for the youngest queued read of its line, and the reads of
that line are promoted past batching. The insert-to-pick bypass does not take
a read of a line that is still queued. Merging into an open write entry is the
only way a write reaches the memory ahead of a read inserted before it, and
only a read that already waits for that entry can see the merged bytes.

In the column issue window a request waits in its slot while an older slot
holds a request of its line, until that slot's last burst is granted. A pick
of such a line is not loaded straight into a candidate register either. Two
requests of one line are therefore never served by the two candidate registers
at once, so a write of a line never goes between the two bursts of a read of
it, and a later read never returns an older version of the line than an
earlier one. For example, a 64 B read of line X whose first burst is granted
at CK 1489 holds a whole-line write of X, inserted a few cycles later, until
its second burst has been granted.

Both orders are decided at insert and at pick and kept in registered bits: per
queued entry the index of the read it waits for, and per window slot the older
slots of its line. P1, P2 and the window refill only AND one registered bit
into eligibility, and the take or grant that clears a wait reaches only flops.

The exclusive monitor keeps eight reservations per port. Its order point is
insertion into the queue, which is also the memory order. The outcomes at the
ports are tabulated in :doc:`interface`. An exclusive read sets its
reservation when its first line is inserted. The reservation covers the beat
size times the number of beats from the read's address, for FIXED bursts too.
Every inserted write line clears the reservations whose bytes its strobes
touch. A failed exclusive write writes nothing and clears no reservation of
another ID.

A read and a write line are inserted on separate ports, so they can go in
together. The queue may then order them either way, and the read can return
the old or the new bytes. We therefore let the write line clear the
reservation that the read sets in that cycle. For example, if ID 11's
exclusive read of line X and ID 10's write of X are inserted in one cycle, ID
11 holds no reservation afterwards, and its exclusive write answers OKAY and
leaves ID 10's data in place.

A write is checked against the reservations as they stand in its insert cycle.
We make that check one cycle ahead, against the table of the next cycle, and
register it with the rest of the insert decision, so the write insert valid
leaves the port from a flop. The first beat of an exclusive write burst
therefore waits one cycle at the head of the insert stage, and is offered to
the queue two cycles after its W handshake at the earliest. The queue can
refuse an offered line while its write queue is full. The line then keeps its
insert valid and its outcome until it is taken, even if a newer read drops its
reservation meanwhile. This is safe because the insert stage is in order, so no
other write line of the port can be inserted ahead of it. The protocol is
model-checked in Murphi (``make model``); see :doc:`verification`.

Command pipeline
----------------

A command passes three stages. In P each source chooses its candidates for the
next cycle and registers them, and the bank timer registers the expiry masks
that its timers will have in the next cycle. In G the slot packer reads only
registers. It selects each candidate's masks by bank, chooses per PC among the
sources by priority, places both PCs' commands and grants. The grants go back
to the sources in the same cycle, and each source answers with a select
between next candidates it prepared before the grant. In E the commands are
encoded into the output register. The grant broadcast (``pc_grants_t``) is
visible in E and the command is on the frame in the cycle after E. The stage
boundaries and the combinational crossings are described under
`Grant stage`_ below.

The queue's part of P is itself split in two registered stages, P1 (offer)
and P2 (pick), so that no search over the queue's 64 entries or the PC's 64
banks shares a cycle with the select that feeds the window or the row
candidate.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Registers at its end
   * - P1
     - Each queue runs its age matrix over its eligible entries for a column
       offer and an ACT offer. The page logic searches the PC's banks for a
       PRE of each class (refresh hold, aged request, known conflict, idle
       time), starting after the bank precharged last.
     - per queue the column offer (one-hot entry) and the ACT offer (one-hot
       entry, bank, row), and per PRE class a found bit and a bank
   * - P2
     - The pick chooses between the read offer, the write offer and the
       bypass, by classes taken from the offered entries' own bits, and the
       window refills from the pick. The row candidate is selected among the
       kept candidate, the two ACT offers and the four PRE choices by class.
     - the window's slots and candidates, the row candidate

P1 leaves out the entry in its own column-offer register, the bank of its own
ACT-offer register and the row candidate's bank from its offers, and the bank
of a PRE in the row candidate from its PRE choices. P1 cannot see in its own
cycle whether the held offer is taken, so while the window can take a pick its
fresh choice never repeats it.
The banks of ACT offers and of an ACT candidate are closed, so the PRE
searches skip them anyway. The PRE searches take the candidate's bank from a
one-hot register that is loaded with the row candidate, because the
candidate's bank field reaches every queued entry, and its decode in front of
the searches missed the clock in the large build. A sequential stream of row
hits therefore refills the window in every cycle, because the line taken in
cycle n is not offered again in n, and an ACT or PRE in flight is not offered
a second time while its grant is on the way.

The column-offer register loads the fresh choice in every cycle. While the
window is full or the queue is quiesced, no pick can be taken, and the fresh
choice keeps the held entry among its candidates, so the offer stays unless an
entry that outranks it comes up. Both conditions come from registers. If the
held entry were left out there too, an untaken offer would alternate with the
next best entry. A window that frees a slot every fourth cycle (two RD of a
line at tCCDS 6 CK) would then always take the worse of the two, and the
oldest aged request could wait for as long as other ready entries kept coming.
The column offer is not simply held in its register, as an ACT offer is,
because an offer held while the window was full would go in later with a stale
bank-group preference, which costs sequential reads about five points of
data-bus use in the small build. An offer that the window could take but that
lost to the other queue's offer is left out of the next choice, as a taken one
is, and the tie rules below decide how long it can lose in this way. An
ACT offer that is neither taken nor dropped stays in its register, also while
its bank is not ready yet, unless a ready or an aged one comes up, because ACT
offers wait for the bank timers rather than for the window.

An offer can be a cycle old when P2 sees it. P2 drops it by a select on
registered per-entry or per-bank bits, never by a new search:

.. list-table::
   :header-rows: 1

   * - Offer
     - Dropped when
   * - column
     - the entry's own eligibility, evaluated again from its registered bits,
       is gone (taken, merged into and closed, made to wait, no longer a row
       hit, stopped, or out of its batch), or its bank has a PRE or
       auto-precharge at G in this cycle, or a grant of the previous cycle
       changed the bank
   * - ACT
     - the entry's eligibility is gone, the bank is the row candidate's,
       refresh holds or blocks the bank, the channel is quiesced, or a grant
       of the previous cycle changed the bank
   * - PRE choice
     - the bank no longer needs or allows a PRE (closed, a window request,
       no reason left, tRAS or tWR pending), the bank is the row
       candidate's, a grant of the previous cycle changed it, or a column
       offer of this cycle names it

The checks on the previous cycle's grants cover the grants of other sources
(refresh, training, power), which the entries' readiness copies do not know
yet. A PRE or auto-precharge granted since the choice is one of these grants,
so a conflict PRE chosen in the cycle an auto-precharge to its bank is
granted does not go out as a second PRE.

The precharge interlock is decided from registers on both sides. The row
candidate is a register, and so are the column offers. P2 drops every column
offer, and refuses the bypass, whose bank has a PRE or auto-precharge at G in
this cycle, whether or not G grants it, so only P2 reacts to a PRE and the
grant never waits for a pick. In the other direction, a PRE that reaches G
never names a bank with a request in the window or one picked in the cycle
before. P2 drops a PRE choice whose bank has a column offer in its own cycle,
the bypass yields to every registered PRE choice of its bank, whether or not
P2 selects that choice, and the kept candidate is dropped when its bank has a
window request. The row candidate therefore never waits for the insert port,
which comes late from the AXI port. The slot packer needs no gate on the
queue's offers for this, and its compare of a PRE's bank with the PC's column
candidates stays as a second guard. The rule holds for every source of PRE in
the queue (conflict, aged request, idle close and refresh hold). Refresh sends
no PRE of its own. It holds a bank, and the queue closes it with a PRE of the
hold class under the same rules.

Before a training window or a reconfiguration the hold input stops P2, the
bypass and the ACT offers in the same cycle. The offers in flight stay in
their registers untaken, the column window drains, and only then does the
training window close bank 0. A window request to the training row's bank
therefore always issues before the training PRE.

The insert-to-pick bypass skips P1. A read that hits an open row while both
offer registers are empty or dropped, and that no registered PRE choice names,
is picked in its insert cycle straight from the insert port, so the idle
page-hit latency is that of the one-stage pick. Every other request is picked
at the earliest in the second cycle after its insert (P1 in the first). Under
load the offer registers are refilled in every cycle, so the extra cycle costs
latency but not pick rate. In the small build the 32 reorder-buffer rows of a
port bound the reads in flight, and there the longer latency costs random
reads one to two points of the activate bound. On seed 2 the ports reach 89.2%
and 91.0% against 90.5% and 93.0% with the one-stage pick
(``make test TESTS=top_perf_random_s2_small`` on revision 0330036, the last
before the two-stage pick). The held ACT offer goes to G at tRP, but an entry
whose bank turns ready while another entry is held is offered a cycle later
than with the one-stage pick, because P1 ranks by a readiness copy that is a
cycle old.

The queue offers only commands that will be legal when they reach G. Each
request keeps a copy of its bank's readiness for its next command (RD or WR on
an open bank, ACT on a closed one). The bank timer's readiness in cycle c says
what is legal at G in c + 2, and the copy is taken at the end of c, so in
c + 1 it matches the G of an offer picked in that cycle. P1 in c + 1 needs
the readiness for c + 3, which nobody has yet. P1 therefore ranks the
requests whose copy shows their bank ready above the others, and P2 takes an
offer only when the copy of its own cycle shows the bank ready. An ACT
offered while its bank still waits out tRP stays in its register and goes to
the row candidate in the cycle the copy turns, so the ACT still reaches G at
tRP, and a read reaches G at tRCD in the same way. The copy is cleared for the
banks of our own candidates that are granted, and the grant only selects the
cleared copy. Grants of other sources are caught by the drop rules above. The
PC's tRRD, tFAW and tRFC readiness is applied in P2, where the row candidate
also keeps a second choice for the case that this cycle's ACT is granted.
Before the offers ranked by readiness, no ACT of a bank-conflict storm went
out at tRP (``sched_storm_small``), because every ACT reached G one cycle
after it was legal.

The PRE searches have the same problem with the bank timer's PRE readiness,
which reaches one cycle less far than a registered choice needs. A PRE class
therefore searches only its ready banks when it found one in the previous
cycle, and all of its banks otherwise, and the select checks the readiness.
A bank whose tRAS ends while no other bank of its class is ready is then
chosen a cycle early and precharged at tRAS. Without this the PRE of
``sched_slow_set1_small`` went out one half after tRAS.

The grants of G come late in the cycle, so the queue's next state depends on
them only through a final select. The column window works out its next
candidate registers for each of the four combinations of the two column
grants. The ACT-offer registers take the row candidate's load only as an
enable. The free entry of each queue is chosen one cycle ahead from the
registered valid bits, so an entry freed in one cycle takes an insert from the
cycle after the next. RMW fill results and the scheduling register fields are
registered at the queue's inputs, which delays a settle report by one cycle
and a register change by one cycle. The fill's entry is registered as a
one-hot, so that the write queue's fill eligibility, and with it the offers,
starts from a register. Without readiness a single ACT or PRE waiting out a
timer used to block the PC's only row candidate, and requests waiting for tRCD
filled the window.

The pick is FR-FCFS: requests past the age cap, then row hits, then the oldest,
by an age matrix. Among row hits, and also among aged ones, a request is
preferred whose bank group has no request in the window and whose SID is that
of the request being issued. A request that has waited 255 cycles, the most the
age counter holds, goes first in its queue regardless. Writes start when the
write queue reaches its high watermark or no read is eligible, and stop at the
low watermark. A request past the age cap stays eligible outside its batch, and
so does a write that a read waits for. An aged read also ends a write batch
below the high watermark.

Between the column offers of the two queues the higher class wins. A tie
between an aged read and an aged write goes to the queue that did not take
the last aged request, so aged reads and aged writes take turns whatever the
batch and the watermarks. A tie between two young offers goes to the current
batch. The turn is kept in a flag register that is updated from the takes,
so the select adds nothing after the class compare. The ACT offers of the
two queues are chosen in the same way, with a flag of their own: an aged
offer goes ahead of a young one, two aged offers take turns, and two young
ones follow the batch. For example, a read that ages beside a steady stream
of aged writes at the high watermark waits for at most one write's ACT and
then for at most one write's pick.

The window holds four requests and offers up to two bursts per cycle from two
candidate registers, so the two bursts of a line can be interleaved with
another line. When both registers are free they take the oldest waiting line
and the oldest line that can follow it, or the next oldest if none can. Two
bursts of one PC can go 2 CK apart only if they are in one SID and in two bank
groups, because tCCDL is 4 CK and tCCDR is 3 CK. A register that frees up
beside a busy one therefore loads only such a partner, from a slot or straight
from the pick, and otherwise stays empty. Any other request would mostly wait
as long and would block the register for a better partner. In the large build
random reads spread over four SIDs, and without this rule most pairs were in
two SIDs and the window was full of bursts 4 CK apart.

Partners can keep coming, so two pass counts bound what the rule can hold
back:

* A waiting line counts the lines loaded while it is the oldest waiting line.
  Once a waiting line has been passed WINDOW_DEPTH - 1 (3) times, every
  register that frees up loads the oldest waiting line, partner or not. The
  oldest waiting line is therefore passed at most WINDOW_DEPTH - 1 times.
* A candidate register counts the requests that the other register finishes
  while its own request gets no grant in that cycle. The packer grants any
  burst that is legal, so a read beside a stream of writes would otherwise
  wait out tWTR behind every one of them. At the third such pass the other
  register stays empty until the waiting request has had its last burst, so
  a request in a candidate register is passed at most three times and then
  waits only for its own timing.

For example, a read in register 0 beside a write stream in register 1 sees
three writes finish. Register 1 then stays empty, the read goes out once tWTR
has passed after the last write, and the writes resume. In the large build a
read of SID 1 among row hits of SID 0 that keep both registers busy is loaded
after at most three lines of SID 0.

The row command is chosen by class, highest first: PRE of a bank that refresh
holds, PRE for an aged request of another row, ACT for an aged request, ACT for
the oldest request, PRE on a known conflict, and PRE after the idle time. The
choice between the two queues' ACT offers is described above. Among several
banks of one PRE class the search starts after the bank that was precharged
last, so the banks are served in rotation.

The page policy is open page. A row is closed when a queued request needs
another row of that bank and none hits the open one, when refresh or
maintenance needs the bank, or after a programmable idle time. Auto-precharge
goes on a request's last burst on such a known conflict, and also whenever the
queues hold at least a quarter of their depth and no queued request hits the
row. The second rule exists because random reads need one ACT per line, and a
separate PRE for every line would take a second row command of the PC in most
cycles. We considered placing a PRE beside the same PC's ACT in one cycle
instead, but that needs a second row candidate per PC and a second placement in
G, while auto-precharge costs nothing on the row bus. With a light queue the
row stays open, so the idle page-hit latency is unchanged. The hit summary used
for this decision is that of the current cycle, because a request picked in the
previous cycle is usually granted in this one and must not count as a hit of
its own row. In the cycle of its own pick a request still counts, so a write of
one 32 B burst is never offered in the cycle it is picked. It waits one cycle
in its window slot, and a write with a write to another row of its bank queued
behind it then carries auto-precharge. A read always issues both bursts, and
the decision is made for the second one. Auto-precharge is kept off a burst
while another request of its bank waits in the window or is picked in the
same cycle, so a hit picked just behind it still finds the row open. An RMW fill of one burst is offered at
once, because the write of its own entry follows on the same row.

No precharge is sent to a bank with a request in the window or picked in this
cycle, and no request is picked for a bank whose precharge was granted in this
or the previous cycle. New column picks to a bank stop as soon as urgent
refresh needs it or an aged request needs another row there, so a stream of row
hits cannot hold off either. Every pick, the insert-to-pick bypass included,
sees these stops one cycle late. A refresh hold that rises in cycle c and falls
in cycle f (low again in f) stops the picks to its bank in cycles c + 1 to f. A
pick in cycle c does no harm, because a PRE is dropped in a cycle with a pick
to its bank. A bank opened for a queued request is protected from the aged
request's PRE until its first column command, because the opening request now
waits in the queue through tRCD. Without the protection an aged read and an
aged write to two rows of one bank closed each other's rows forever
(``top_random_small`` found it).

A read that needs another row of a bank that a stream of row hits keeps open
waits for the age cap, for the older requests queued ahead of it and then for
the bank to be closed and opened for it. Under urgent REFpb the last part is
dominated by refresh. An urgent refresh candidate holds back every other row
command of its PC. Because tRREFD spans the channel, the read's ACT is also
legal only in the cycles in which the other PC's next urgent REFpb is legal,
and the slot packer gives those half-slots to the urgent PC. The ACT therefore
waits through the urgent rounds of both PCs, whose REFpb commands follow each
other tRREFD apart on the channel. With S SIDs per PC (1 in the small build, 4 in the
large one) and one round of 16 REFpb per SID, that is at most 2 x 16 x S
REFpb. Between two rounds of one PC the urgent candidate waits out tRFCpb
after the round's last REFpb, and only the other PC's two REFpb of that time
overlap it, so each of the S - 1 gaps adds tRFCpb - 2 x tRREFD (or nothing,
where tRFCpb is shorter). The read's own bank can also be refreshed once on
the way, which adds tRFCpb. We bound the wait of the oldest aged request of a
queue, from the cycle it becomes the oldest to its pick, in cycles of 3 CK::

   W = 2 x 16 x S x ceil(tRREFD / 3) + ceil((S - 1) x max(0, tRFCpb - 2 x tRREFD) / 3)
       + ceil(tRFCpb / 3) + ceil((max(C + tRP, tRC) + tRCD) / 3) + ceil(tFAW / 3)
       + ceil((2 x WINDOW_DEPTH x tCCD + T) / 3) + 16

   C = max(tRAS, tRTP, WL + 2 + tWR), tRCD = max(tRCDRD, tRCDWR),
   tCCD = max(tCCDS, tCCDL), T = max(tRTW, WL + 2 + tWTRL)

The fourth term closes the bank and opens it again. The close waits tRAS from
the last ACT, tRTP after a read or the write recovery WL + 2 + tWR after a
write, whichever is longest, and then tRP, and the ACT also waits out tRC
from the bank's last ACT. The fifth lets the ACT wait out one
tFAW. The sixth drains the window of WINDOW_DEPTH (4) lines, two bursts each
at most tCCD apart, with one turnaround between reads and writes, because
the window can hold requests of the other kind picked before the wait began.
The last 16 cycles cover the pipeline from the pick to G. A read line then
waits at most AGE_CAP + ceil(2 x tCCDL x Q / 3) + W cycles from its insert to
its pick,
where Q is the queue depth, because up to Q older row hits go first, and when
they share one bank group each line's two bursts are tCCDL apart.

For example, at the standard timing set (tCK 0.7 ns, tRREFD 12 CK, tRFCpb
172 CK, tRAS 47.5 CK, tRP 21.5 CK, tRTP 7.5 CK, WL 8 CK, tWR 23 CK, tRCD 20 CK,
tFAW 25 CK, tCCDS 2 CK, tCCDL 4 CK, tRTW 12 CK, tWTRL 8 CK) and AGE_CAP 64:

.. list-table::
   :header-rows: 1

   * - Build
     - S
     - Q
     - W (cycles)
     - Insert to pick (cycles)
   * - large
     - 4
     - 64
     - 512 + 148 + 58 + 30 + 9 + 17 + 16 = 790
     - 64 + 171 + 790 = 1,025
   * - small
     - 1
     - 32
     - 128 + 0 + 58 + 30 + 9 + 17 + 16 = 258
     - 64 + 86 + 258 = 408

The bound holds in REFpb mode while refresh keeps up, which means that no SID
owes more than the urgency level when the request becomes the oldest aged and
no tREFI charge falls in the wait, the other queue is empty, no
bank of the PC is at RAAMMT, no REFab or RFMab of the PC is in its tRFCab and
the channel is neither quiesced nor in a power state. A write batch, REFab
urgency, a refresh backlog (after self-refresh, for example) and ARFM add
their own waits and are not covered by W.

A tREFI charge that falls in the wait adds at most one more round per SID,
with its own bank refreshed again, or one REFab of the PC, which closes the
banks and waits out tRFCab. In cycles that is::

   R = 2 x 16 x S x ceil(tRREFD / 3) + ceil((S - 1) x max(0, tRFCpb - 2 x tRREFD) / 3)
       + ceil(tRFCpb / 3) + ceil((max(tRAS, WL + 2 + tWR) + tRP + tRFCab) / 3) + 8

Charges come every tREFI / 3 cycles, so a wait of w cycles meets at most
3w / tREFI + 1 of them, and a wait that begins with the bound W (or W_RAA
below) is then at most::

   W_REFI = ceil((W + R) x tREFI / (tREFI - 3 x R))

where tREFI is larger than 3 x R, as it is wherever REFpb rounds run (see the
round limit *F* under `Refresh and refresh management`_). Where tREFI is not
larger than 3 x R, the refresh work of one charge can fill a tREFI, and a
queued request's wait has the bound given there under the progress of
requests, in REFab mode and in REFpb mode, which refreshes as REFab mode does
at such a tREFI. The large build at tREFI 1,500 CK is such a case (3 x R is
2,619 CK there). W_REFI also covers REFab urgency in REFab mode and the REFab
of the REFpb fallback, which take the place of a round in R.

W and W_REFI hold while the other queue is empty. Beside requests of the other
queue, aged reads and aged writes take turns at the pick and at the ACT, so
once a line is aged at most Q lines of its own queue and Q lines of the other
queue go before it, and the bus may turn around between every two of them. A
read or write line then waits at most::

   AGE_CAP + ceil(2 x Q x (tCCDL + T) / 3) + W_REFI

cycles from its insert to its pick, at any level of the write queue and
however long requests of the other kind keep coming, under the conditions of
W otherwise. With the standard set and AGE_CAP 64 that is
64 + ceil(64 x 22 / 3) + 734 = 1,268 cycles in the small build and
64 + ceil(128 x 22 / 3) + 3,139 = 4,142 cycles in the large one. The queue's
checker asserts the turns: a queue that loses a tie between two aged offers
does not lose the next one before it has taken an aged request.

RAA relief, described under `Refresh and refresh management`_, adds one
relief to the wait. A relief lets the last row opened take its column
command, closes the banks and sends either one REFab or, where the device
recognizes RFM, one RFMpb per bank at RAAMMT. Its time in CK is at most::

   A = tRCD + max(tRAS, WL + 2 + tWR) + tRP + max(tRFCab, 2 x tRFCpb + 2 x 16 x S x tRREFD)

The first three terms serve and close the last row opened. Without RFM the
REFab then takes tRFCab. With RFM the first RFMpb may wait tRFCpb after a
completed round, the RFMpb of the request's bank comes after at most one
RFMpb of every other bank of the PC, tRREFD apart, and the bank opens again
tRFCpb after its own RFMpb. Because tRREFD spans the channel, the other PC's
RFMpb rotation can take every second tRREFD slot, which doubles that term. Without RFM a relief REFab may also have to wait
for a tREFI charge (8 pulled in) or for a payment to leave the rolling window
(9 in one tREFI), and both take at most one tREFI. The oldest aged request
then waits at most::

   W_RAA = W + ceil(tREFI / 3) + ceil(A / 3) + 8

cycles, where the 8 cycles cover the hold reaching the queue and the grants of
the relief. One relief is enough. A REFab lowers every counter of the PC at
once, and when it ends the aged request's ACT goes ahead of every other ACT,
so no other bank can reach RAAMMT first. With RFM the other banks are relieved
beside it and are counted in A. RAAMMT does not enter the bound, because the
ACT block stops a counter at RAAMMT and one REF or RFM then lets the blocked
ACT go. RAADEC 1 is the worst case, in which every relief REFab buys one ACT
per bank. W_RAA therefore holds at RAADEC 1 and the largest RAAMMT (255),
with and without RFM, for RAAIMT and RAADEC of at least 1, under the
conditions of W otherwise and with no tREFI charge in the wait that makes a
SID urgent. With the standard set and AGE_CAP 64:

.. list-table::
   :header-rows: 1

   * - Build
     - tREFI (CK)
     - A (CK)
     - W_RAA (cycles)
   * - large
     - 5,571
     - 20 + 48 + 22 + 1,880 = 1,970
     - 790 + 1,857 + 657 + 8 = 3,312
   * - small
     - 5,571
     - 20 + 48 + 22 + 728 = 818
     - 258 + 1,857 + 273 + 8 = 2,396
   * - large
     - 1,500
     - 1,970
     - 790 + 500 + 657 + 8 = 1,955
   * - small
     - 1,500
     - 818
     - 258 + 500 + 273 + 8 = 1,039

The queue's checker counts the cycles for which the same request stays the
oldest aged one of its queue while the queue may pick and the other queue is
empty. It cannot see tREFI charges or the refresh mode, so it asserts W_REFI
computed from the live timing set, with W_RAA in place of W once a bank of
the PC has been at RAAMMT (``refresh_txq_act_block`` not zero) or a REFab or
RFMab of the PC has been in the grant broadcast during the wait or in the
ceil(tRFCab / 3) cycles before it. Where tREFI is not larger than 3 x R the
checker is silent, because the bound there is the one on a queued request,
which the top-level tests check. With the standard set W_REFI is 3,139 cycles
in the large build and 734 in the small one (7,898 and 3,353 with W_RAA), and
at tREFI 1,500 CK it is 1,884 cycles in the small build (4,340 with W_RAA),
while the large build refreshes with REFab there in either mode and has the
queued-request bound only. A backlog after self-refresh is paid by catch-up
REFab in idle moments and by the wake payment, which the checker sees as
REFab, and the write batches are outside the count because the other queue
is then not empty. The tests
``sched_starve_refpb_*`` run a row-hit stream on one bank per port with a
10-line conflicting read every 300 cycles and REFpb urgent from a debt of one
round, and print the worst wait from the AR handshake to the last beat. The
line bound plus ceil(2 x tCCDL x L / 3) for the L lines of the burst,
ceil(RL / 3) and 12 cycles of the port gives 1,070 cycles in the large build
and 453 in the small one. The tests ``sched_conflict_refpb_*`` check the wait against a limit that
the test derives from these rules and that also counts a tREFI charge falling
in the wait (1,102 cycles in the large build, 459 in the small one).

The tests below check the scheduling targets. Their measured figures, with
the revisions they were taken on, are in the Measured results section of the
README. The random-read runs also print a row-bus monitor of channel 0 with
the ACT, PRE and auto-precharge counts of each PC.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Build
     - Requirement
   * - ``top_perf_random_small``
     - 1
     - small
     - at least 90% of the activate bound on every port
   * - ``top_perf_random_s2_small``
     - 2
     - small
     - at least 90% of the activate bound on every port
   * - ``top_perf_random_large``
     - 1
     - large
     - at least 90% of the activate bound on every port
   * - ``top_perf_random_s2_large``
     - 2
     - large
     - at least 90% of the activate bound on every port
   * - ``top_perf_sequential_small``
     - 1
     - small
     - at least 90% of peak data-bus use on every port, REFpb on
   * - ``top_perf_sequential_large``
     - 1
     - large
     - at least 90% of peak data-bus use on every port, REFpb on
   * - ``top_latency_rl16_small``, ``top_latency_rl16_large``
     - 1
     - both
     - at most ceil(RL/3)+12 = 18 cycles at RL 16
   * - ``top_mrs_saturated_small``, ``top_mrs_saturated_large``
     - 1
     - both
     - command-bus stall of at most 60 cycles, nothing lost
   * - ``sched_starve_refpb_large``, ``sched_starve_refpb_s2_large``
     - 1, 2
     - large
     - at most 1,070 cycles from AR to the last beat of a conflicting read, the bound above
   * - ``sched_starve_refpb_small``, ``sched_starve_refpb_s2_small``
     - 1, 2
     - small
     - at most 453 cycles

Column slots are owned statically (PC0 on even CK, PC1 on odd CK), which equals
one BL8 burst per PC every 2 CK. Row half-slots are shared: each PC places at
most one row command per cycle, an ACT takes three half-slots and may spill into
half-slot 0 of the next cycle, and a channel sustains 1.5 ACT per cycle. Source
priority, highest first: power exit, urgent refresh, reconfiguration and
training, normal refresh and RFM, queue. The channel mode limits what may
issue: quiesced (no queue commands), WDQS-to-CK training (only REF, RFM, NOP and
MRS), power-down (only PDX), self-refresh (only SRX).

Grant stage
-----------

G is the loop that sets the clock, because a grant changes both the next
candidates and the timers that judge them. We therefore keep every compare and
adder out of G. A timer is turned into an expiry mask one cycle ahead and kept
in a register, and a value that a grant can write has its mask prepared for
every half or slot the grant can take. G then consists of a select by bank,
an AND of masks, source priority, placement and the grants, and what follows a
grant is a select. P of a command runs in the same cycle as G of the command
granted before it, which is why P reads that cycle's grants.

.. list-table::
   :header-rows: 1

   * - Stage
     - Reads
     - Registers at its end
   * - P
     - the sources' own state, this cycle's grants
     - candidates of every source (row, column, MRS, power), refresh urgency,
       the bank timer's and channel timer's masks for the next cycle
   * - G
     - only the registers of P, the timer table and the mode
     - the timers' values, the grant broadcast, the priority bit
   * - E
     - the grant broadcast
     - the PHY command frame

The G path in a cycle runs as follows:

#. Each candidate's bank index (a register of its source) selects that bank's
   masks for the candidate's command (a 64-to-1 select in the large build).
#. The bank masks are ANDed with the PC and channel masks, the mode, column
   slot ownership and the same-PC column conflict, which gives a half-slot mask
   per row source and a column-slot mask per column source.
#. Source priority picks one row source per PC, row placement finds both PCs'
   halves, and column placement fills the PC's own slots.
#. The grants go to the sources, which select their next candidates, and to
   the bank and channel timers, which select their next masks and values by the
   granted position.

The only compares left in G are equalities between fields of two registered
candidates: the bank group and SID of two bursts placed in one cycle, and the
bank of a PRE against the column candidates of its PC. They run beside the bank
select in step 1. Row placement works on every row source of both PCs and on
every half the leading PC can take, and the source priority and the leader's
half select the result, so no priority encoder waits for another or for the
priority.

The channel mode is decoded from the reconfiguration lane's registers and
reaches the slot packer late in the cycle. Steps 2 and 3 are therefore worked
out once for each mode that lets a different set of sources take part
(normal, quiesced, WDQS-to-CK training, and none), and the mode selects one of
the four results just before the grants leave. The mode never waits for the
arbitration, and the grants are the same as if it had gated the candidates.
The power unit takes part in all four, so the case "none", which the
power-down and self-refresh modes select, still grants PDX and SRX. Only in
the reset mode does no power command go. In a power state the queue,
reconfiguration, training and refresh take part in no case.

Masks
~~~~~

A mask bit h is set when the command may start at half h of the cycle (halves
0 to 5), or for column commands in slot s (half 2s). The masks of cycle c+1 are
computed in cycle c from the values the timers will hold in c+1.

.. list-table::
   :header-rows: 1

   * - Mask
     - Scope
     - Bit h set when
   * - ``act``
     - bank
     - h is rising, the bank is closed, and tRC, tRP, tRFCpb and the
       auto-precharge close have run out by h+2
   * - ``pre``
     - bank
     - tRAS, tRTP and tWR have run out by h
   * - ``idle``
     - bank
     - h is rising, the bank is closed, and tRC, tRP, tRFCpb and the
       auto-precharge close have run out by h
   * - ``rd``, ``wr``
     - bank
     - the bank is open and tRCDRD (tRCDWR) has run out by 2s
   * - ``act``
     - PC
     - tRRD, the fourth-last ACT plus tFAW and tRFCab have run out by h+2
   * - ``pb``
     - PC
     - tRRD, tRFCab and the tRFCpb that ends a REFpb round have run out by h
   * - ``ab``
     - PC
     - tRFCab has run out by h
   * - ``round``
     - PC
     - the tRFCpb that ends a REFpb round has run out by h
   * - ``rd``, ``wr``
     - PC, bank group, SID
     - tCCDS, tWTRS, tRTW (PC), tCCDL, tWTRL (group) and tCCDR (other SID)
       have run out by 2s
   * - ``rrefd``, ``mrd``, ``mod``, ``rdmrs``, ``exit``
     - channel
     - the channel timer has run out by h (tRREFD at h+2 for an ACT)

The commands combine them in G as follows. ACT takes the bank and PC ``act``
masks. PREpb takes the bank ``pre`` mask and PREab the AND of every bank's.
REFpb and RFMpb take the bank's ``idle`` mask, the PC ``pb`` mask and, for
REFpb, a bank not yet refreshed in this round. REFab and RFMab take no open
bank, the AND of every bank's ``idle`` mask (without the rising and closed
terms) and the PC ``ab`` mask, and RFMab also the PC ``round`` mask. MRS and
the power entries use the same AND and the same open test. These ANDs over
all banks and the open test are registers of their own, made one cycle ahead
as described below, so G only selects them.

Preparing the next mask
~~~~~~~~~~~~~~~~~~~~~~~

A timer that no grant writes counts down by six halves, so bit k of its next
mask is set when its current value is at most k+6. That is a compare with a
constant on a register and runs beside G. A grant writes one of the values that
the timer table summed ahead for each half or slot the grant can take, and the
table also registers the mask of each of those values. The next mask of a
written timer is therefore the table's mask at the granted position, and that
of a timer that keeps the larger of its own and the written value is the AND
of its count-down mask and the table's mask, because a maximum has run out
exactly when both values have.

For example, with the reset timing set (tRC 69 CK, tRP 43 halves) an ACT
granted at half 2 writes ``act_rc[1]``, which is 2 + 2 + 138 - 6 = 136 halves
in the next cycle's time base. The table holds the mask of that value (all
zero) beside it, and the bank's next ``act`` mask is that register, selected by
rise index 1. A PRE granted at half 3 selects ``pre_rp[3]``, which is 3 + 43
rounded up to the rising half 46, less 6, so 40 halves, and its mask is again
all zero.

The per-bank reopen and precharge timers are written by several commands and
keep the larger value. A grant writes its value into a second register of the
bank, and the next cycle folds the larger of the two into the timer, where both
are registers. The timer's value is the larger of the two registers and its
mask is the AND of their masks. The bank-group and PC column timers compare
the counted-down value with every value a grant could write before the grant
arrives, and the grant selects the result. All other timers gate the command
that writes them, so their old value has run out and the grant overwrites it.

A grant finds its bank's row of registers through a decode of each candidate's
bank made from the candidate registers, ANDed with the grant of that source.
The same holds for the bank group and SID of a column grant and for the REFpb
that completes a round, which is computed per candidate ahead.

The masks over every bank (``pre`` and ``idle`` for PREab, REFab, RFMab, MRS,
PDE and SRE) and the test that no bank is open are registered one cycle ahead
too. Taken from the bank mask registers in G, the AND over 64 banks put four
gate levels in front of the arbitration and was the latest path into the
grants of the large build, and taken from the next masks it would lengthen
the loop. We therefore take it over the masks each bank would have without a
grant, which come from registers alone, and then AND in the table mask of
whatever value a grant of this cycle writes (``act_ras`` for an ACT, ``rd_rtp`` or
``wr_wr`` for a column command, the reopen value for a row command). A column
command with auto-precharge clears the next ``idle`` AND instead, because the
close time it waits for is its bank's own and not in the table. The open test
is taken from the open bits as they stand, so a PREpb or auto-precharge that
closes the last open bank shows the PC closed one cycle late. Only a PREab
closes the PC at once. The result is never ahead of the banks, and it equals
the AND of the bank masks whenever the previous cycle had no grant, so at most
one cycle is lost. With the standard timing set even that never happens,
because tRP, tRAS and tRTP each keep the masks clear for more than a cycle
after such a grant. For example, a PREab granted at half 1 writes ``pre_rp[1]``,
which is 1 + 43 rounded up to 44, less 6, so 38 halves, and the next ``idle``
AND is zero as the banks' own masks would be.

Timer table
~~~~~~~~~~~

The timer table (``chw_cmd_timer_table``) sums every value a grant can write
from the channel's timing set (``cfg_timing``). The set is registered at the
table's input, and the sums and their masks are registered behind it, so the
adders have a whole cycle and the table follows a new set two cycles late.
``table_valid`` is a register that compares the set with its input copy. It
is low in the cycle after the set changes and after reset until the table
holds the set, and while it is low the slot packer grants nothing at all (no
row, column, MRS or power command).

The cycle in which the new set first reaches the slot packer is covered by the
reconfiguration sequencer. It commits in a cycle k in which the queue's ACT
offers and picks, refresh and training are still held and the channel is
quiesced, so no source has a candidate registered for cycle k+1, the first
cycle with the new set and the normal mode. In k+1 the queue and refresh may
choose candidates, which reach G in k+2, where ``table_valid`` holds them.
From k+3 every grant reads the new values. No command is therefore granted
in k+1 and k+2, and both cycles count towards the MRS stall. The slot
packer's checker asserts that no grant is made in the cycle in which
``cfg_timing`` changes or in the cycle after it.

Sources
~~~~~~~

Every source offers its candidates from registers. Its next candidate depends
on a grant of this cycle only through a select between two choices made before
the grant arrives: the one for a granted candidate and the one for a candidate
that stays.

.. list-table::
   :header-rows: 1

   * - Source
     - Registered outputs
     - Next candidate when granted
   * - ``chw_txq``
     - row candidate, two column candidates, readiness copies
     - the row command chosen without the granted bank, and for each column
       register the window's next burst for both outcomes
   * - ``chw_refresh``
     - candidate and urgency per PC
     - the next bank of the round, or the next obligation, chosen beforehand
   * - ``chw_recfg``
     - row and MRS candidates
     - the next step of the sequence
   * - ``chw_train``
     - row and column candidates
     - the next command of the pattern or sweep
   * - ``chw_pwr``
     - candidate, exit flag and PREab candidate
     - the next power state

Checks
~~~~~~

The bank timer's checker asserts every registered mask against a direct compare
of the timers it stands for, with the reopen and precharge timers taken as the
larger of the timer and its written register, and the channel timer's checker
does the same for the channel masks. The masks over every bank and the open
test are asserted never to be ahead of that compare, and to equal it in every
cycle after a cycle without a grant. The Murphi model ``grant_pipeline`` runs
one PC with two banks and two timing sets through the grant stage cycle by
cycle (ACT, PRE, RD and RD with auto-precharge, tRRD), with the next masks made
by select as in the bank timer. It checks every grant and every mask against a
direct compare of the timers, and ``make model`` finds no error in 146 states.
With the written register left out of the reopen mask, or the precharge timer
not folding its written value, it fails the mask invariant, and with an ACT
allowed one half early it fails the grant invariant.

Combinational crossings
~~~~~~~~~~~~~~~~~~~~~~~

Every other signal between the command path and another unit leaves its unit
from a register. The budgets below hold at the slow corner with the 60 ps
clock uncertainty, and are counted from the clock edge at the registers,
which the units share because they hang on one clock tree.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Budget
   * - row, column, MRS and power grants (``pack_*_grant``)
     - ``chw_slot_pack`` to ``chw_txq``, ``chw_refresh``, ``chw_recfg``,
       ``chw_train``, ``chw_pwr``
     - valid at the slot packer's port by 1300 ps; the source has 600 ps to
       its register inputs
   * - held queue row candidate, maintenance row candidate and its grant split
     - ``chw_channel`` glue between ``chw_txq``, ``chw_train``, ``chw_pwr``
       and ``chw_slot_pack``
     - 80 ps (one select), taken from the slot packer's 1300 ps
   * - ``pack_chan_busy``, ``pack_train_rfc_busy``
     - ``chw_slot_pack`` to ``chw_recfg`` and ``chw_train``
     - 200 ps (each flag leaves from a register of its own)
   * - channel mode (``cfg_mode``)
     - ``chw_recfg`` to ``chw_slot_pack``
     - decoded from the lane's registers and valid by 800 ps, the common
       input budget; it only selects among the four precomputed results

Bank timing
-----------

The bank timer keeps, per bank, its state, its open row and the earliest half
at which each command may go; per bank group the tCCD and tWTR timers; per PC
tRRD, tRFC, tRTW, tCCDR and the last four ACT times. The slot packer keeps the
timers that span the channel (tRREFD across PCs, tMRD, tMOD, tRDMRS, tXP, tXS)
and checks two candidates placed in one cycle against each other. All of them
are read in G only through their registered masks.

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
resolved per cycle. Whether a byte flips its inversion against the UI before
it does not depend on that UI's inversion, so every UI's flip is found at once,
and its inversion is the state left by the previous cycle XORed with the
running parity of the flips up to it, which a prefix tree of four XOR levels
forms.

The read data path raises read enables at RL, captures bursts with their valids
and pops the tag pushed at the RD grant; the DRAM returns bursts in command
order. DBI is decoded from the pin and checked against a mirror of the device's
DBIac state. DPAR is checked. The DBI, DPAR and SEV checks run one cycle behind
the data and rejoin it at the decoder output, which costs no latency. The RS decoder computes two syndromes and compares
S1 with S0 times alpha^p for all 34 positions in parallel. Two bursts can
complete in one cycle, so there are two decode lanes, and completed lines pass a
two-entry FIFO in front of the reorder buffer's single write port. Tags route
data to the reorder buffer, to the write buffer as an RMW fill, or to training.
A line keeps the uncorrectable flag of each of its two bursts in the reorder
buffer, and each row notes which halves its beat's bytes come from when it is
allocated. An R beat is poisoned (SLVERR with RUSER 1) when one of those halves
is uncorrectable, so a 32 B read of a clean half returns OKAY even though the
other half of its line is poisoned.

The DBI mirror follows the state-reset events that the HBM3 operations chapter
lists in its section on the internal DBIac state for reads. The first read
after a write on the PC, after an MRS or after the SRX grant is checked from a
cleared state, and a controller reset clears the mirror along with RESET_n.
Power-down exit is not among these events, so a read after PDX is checked
against the state left by the read before PDE. A training read may be sampled
off its eye, and then the mirror no longer matches what the device drove. We
therefore mark the mirror unknown after a training read and skip the check of
the first UI of the next host read, unless that read starts from a cleared
state.
Its other UI are checked as usual, and it loads the mirror again. For example,
after a deskew sweep that ends on codes outside the read eye, the first host
read has UI 1 to 7 checked and UI 0 not checked.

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

REFpb alone cannot always keep up. Each REFpb takes its own tRREFD slot and
each completed round waits tRFCpb, so the rounds of the S SIDs of a PC need
S x (16 x tRREFD + tRFCpb) CK of every tREFI even on an idle PC. That is
1,456 CK in the large build and 364 CK in the small one with the standard set.
Because tRREFD spans the channel, the two PCs also share the REFpb slots, and
an urgent REFpb candidate keeps every ACT of its PC out. REFpb mode therefore
sends REFpb rounds only where tREFI is above the round limit *F*, in CK of the
live timing set::

   F = 32 x S x tRREFD + (S - 1) x max(0, tRFCpb - 2 x tRREFD) + tRFCpb
       + max(tRAS, WL + 2 + tWR) + tRP + tRFCab + 64 x S + 31

At or below *F* a PC in REFpb mode refreshes exactly as in REFab mode, at the
urgency level but from 7 tREFI at the latest, where the fallback below would
pay, and its rounds start again once a commit raises tREFI above *F*. The limit
is summed over three registered stages, so for three cycles after a commit
that changes tREFI or a term of *F* the choice compares the new tREFI with
the *F* of the previous set, and it can offer a REFpb there where neither set
allows rounds. Such a REFpb costs at most one tRFCpb, which *L* covers. *F* is at least
three times the charge term *R* of the wait bound in `Command pipeline`_,
because 64 x S + 31 covers the rounding of *R*'s terms to cycles, so rounds run
only where the refresh work of one charge is shorter than a tREFI. Below *F*
the rounds of one charge, together with a REFab of the fallback described next,
can take a whole tREFI. A REFab restarts the rounds that it interrupts, so
their REFpb pay nothing while they still keep the ACTs out. For example, the
standard set with tRREFD 24 CK, tRFCpb 165 CK and tRFCab 419 CK has a least
tREFI *L* (below) of 583 CK, and a round of the small build takes 549 CK of
it. *F* is 1,516 CK in the small build and 4,363 CK in the large one for that
set, and 1,092 CK and 2,880 CK with the standard set.

Above *F* a SID under steady row-hit traffic can still fall behind, so we fall
back to REFab in REFpb mode. When the debt of any SID of a PC reaches 7 tREFI,
every bank of the PC is held, the open banks are precharged and a REFab is
offered as soon as they are closed. No REFpb is offered while the banks are
held for it, as for every all-bank hold of an obligation, so a PC that enters
REFpb mode at 8 postponed still pays within the tREFI. The REFab pays every SID
of the PC and restarts their rounds, and REFpb resumes with the next REFpb
pick. Note that at URGENT 8 in REFpb mode every obligation is paid by this
fallback, because the urgent rounds would start only above it.

An all-bank hold (REFab urgency, the fallback, the wake payment and the
reconfiguration hold) spares a row that was opened and not yet used for its
first *E* CK, where

*E* = max(tRCDRD, tRCDWR) + 24

Refresh marks a bank when an ACT to it is in the grant broadcast and clears
the mark with the first RD or WR to the bank, or with any command that closes
it. During the first ceil(*E* / 3) cycles of the hold the marked banks stay
out of it, and a bank joins the hold in the cycle after its mark is cleared.
After that the hold takes every bank. The 24 CK cover the pick of the
opening request, its grant and an ACT granted as the hold rose. Without the
spare time, at a tREFI close to the REFab latency every row opened after a
REFab was closed unused by the next hold and no request was ever served. The
time limit matters when the opening request waits for a write batch, for
example, and keeps the REFab latency bounded.

The limits hold for any tREFI of at least the REFab latency *L*, the time from
the charge that makes a SID urgent (or brings it to 7 in REFpb mode) to the
REFab on the pins. In CK it is

*L* = 6 + max(tRAS, *E* + *D* + WL + 2 + tWR) + tRP + max(tRFCab, tRFCpb) + 9

*D* = 2 x WINDOW_DEPTH x max(tCCDS, tCCDL) + max(tRTW, WL + 2 + tWTRL)

which covers two cycles for the hold to reach the queues, closing the last
bank opened, the tRFC of a refresh already issued and the grant-to-pin delay.
A bank closes tRAS after its ACT at the earliest. A row spared by the hold has
its request picked within *E*, the window of WINDOW_DEPTH (4) lines then drains
within *D*, two bursts a line with one turnaround between reads and writes, and
the last write's recovery follows. With the standard set *E* is 44 CK, *D* is
50 CK and *L* is 6 + 127 + 21.5 + 372 + 9 = 535.5 CK, so the shortest tREFI
that keeps the limits is 536 CK. In steady state a SID then gains one tREFI and
loses one REFab per tREFI and never passes 8. The fallback at 7 leaves a second
tREFI in REFpb mode, and URGENT below 8 leaves 8 - URGENT more in REFab mode,
for a training window or a power-down exit that delays the REFab. At URGENT 8
in REFab mode such a delay must fit in tREFI - *L*. The REFab also waits while
some SID of the PC has nine payments in its rolling window. That wait ends
within one tREFI, and it needs a SID that has paid ahead, which REFpb does by
no more than the rest of one round.

Requests also progress at every tREFI of at least *L*, in both modes. In
REFab mode, and in REFpb mode at or below *F*, the worst case is a PC
whose debt stays at 8 (URGENT 8), which is held from each charge until its
REFab, at most *L* later, and then waits out tRFCab. A row opened before the
hold reaches the queue serves its request, because the request is picked within
the spare time. If the REFab ends too late for any ACT before the next hold,
that next REFab finds every bank closed and goes about 21 CK after the charge,
so the following tREFI leaves at least tREFI - tRFCab - 21 CK (143 CK with the
standard set at tREFI 536 CK) for ACTs. Each PC therefore serves at least one
line in every two tREFI. Lines are served oldest first once they are aged, so a
queued request is picked within

   AGE_CAP + 2 x Q x ceil(2 x tREFI / 3)

cycles of its insert, where 2 x Q counts the read and the write queue of its
PC. With the standard set at tREFI 536 CK and AGE_CAP 64 that is
64 + 64 x 358 = 22,976 cycles in the small build and 64 + 128 x 358 =
45,888 cycles in the large one. The bound is loose, because it allows one
line per two tREFI where the free time usually takes several ACTs.

In REFpb mode above *F*, tREFI is larger than 3 x *R*, so the oldest aged
request of a queue is picked within W_REFI of becoming the oldest
(`Command pipeline`_, with W_RAA in place of W once a bank of the PC has been
at RAAMMT). Each PC then serves at least one line in every W_REFI cycles, and
a queued request is picked within

   AGE_CAP + 2 x Q x W_REFI

cycles of its insert. With the standard set at tREFI 5,571 CK that is
64 + 64 x 734 = 47,040 cycles in the small build and 64 + 128 x 3,139 =
401,856 cycles in the large one. Every tREFI of at least *L* thus has a bound
in both modes.

Software must keep tREFI at or above *L*, and the registers do not check it.
Below *L* refresh runs by the same rules, but neither the limits nor the
progress of requests are guaranteed.
A charge that takes a SID past 8 postponed, or a payment that finds nine in
the window, sets REFRESH_ALARM for the PC. The debt is still counted, and an
update waits while a SID is at 7 postponed (`Reconfiguration`_). Below tRFCab
a REFab takes longer than a tREFI, so the debt never falls below 7 and no
update starts, also not one that raises tREFI. Only a reset recovers from such
a setting.

A new tREFI takes effect in the cycle of the commit. The timer keeps the CK
it has counted since the last charge, and the rule depends on that count *C*
and the new tREFI *N*:

* *C* below *N*: the next charge comes when the count reaches *N*, and the
  later ones every *N*.
* *C* at or above *N*: one charge is made in the cycle of the commit and the
  count restarts from zero.

A commit therefore charges at most once, however far tREFI is cut. A cut is
never charged later than a count scaled to the new tREFI would charge it,
because the part of the old tREFI already counted is counted whole against
the new one. A rise keeps the count unscaled and so charges later than a
scaled count by up to *C* x (*N* / old tREFI - 1) CK. A payment leaves the
rolling window once it is one tREFI old, with the tREFI in force at each
moment, so a cut shortens the window at once and a rise does not bring back
payments that had already left.
For example, 4,000 CK after a charge at tREFI 5,571 CK, a cut to 1,500 CK
charges once at the commit and then every 1,500 CK, a cut to 4,500 CK charges
500 CK after the commit, and a rise to 8,000 CK charges 4,000 CK after it. A
commit in self-refresh charges in the first cycle after SRX.

An update holds new refresh starts, so the limits also need the debt to be low
enough when the hold starts. A PC with a SID at 7 tREFI or more, whose REFab
the window allows, keeps refreshing under a new hold in either mode. It holds
every bank and sends REFab as in the fallback, and it reports idle to the
sequencer only once every SID is below 7. The sequencer quiesces the channel
only after the idle report of both PCs, so every SID enters the rest of the
update at 6 or less. From then on refresh offers nothing until the commit.
We require the rest of the update to be shorter than both the old and the
new tREFI, which the standard set meets with room to spare. It then holds
either one charge from the timer, after which the count is too small for the
commit to charge, or the charge of the commit, so no SID leaves an update
above 7. For example, a SID at 8 in REFab mode at URGENT 8 when an update
starts is paid down to 6 before the sequencer quiesces, and leaves an update
that cuts tREFI below its count at 7.

The tREFI timer counts the CK that the device spends outside self-refresh.
Refresh cannot issue during a stay, and the device stops and restarts its own
count at the CK of SRE and SRX on the pins. The timer therefore counts the
whole cycle of the SRE grant, stands still from the next cycle up to and
including the SRX grant cycle, and adds 3 + *e* - *x* CK in the cycle after
the SRX grant, where *e* and *x* are the CK of SRE and SRX within their
cycles (half-slot / 2, taken from the grant broadcast). For example, SRE on
half-slot 4 and SRX on half-slot 0 add 5 CK in that cycle. The debt is then
the device's after any number of stays, and within a stay it may be ahead by
one tREFI.

In power-down refresh is postponed. While ``pwr_refresh_power_down`` is high
a PC offers no candidate until the debt of one of its SIDs reaches the urgency
level (REFRESH.URGENT tREFI, at least one), or 7 tREFI in REFpb mode, where the
fallback comes first at URGENT 8. That candidate wakes the channel.
From the first power-down or self-refresh cycle in which a SID owes a refresh
until no SID owes one, or until traffic ends it as described below, the PC
catches up: whenever every bank of the PC is idle
(closed, with no queued request) and every SID can pay, it offers REFab, in
REFpb mode too, ahead of urgent REFpb rounds. A REFab pays every SID in one
tRFCab and clears the rounds, where REFpb would need 16 commands per SID. Under
traffic a catch-up REFab waits for an idle moment.
For example, with the standard timing set (tREFI 5,571 CK, about 1,857
cycles), tRFCab 372 CK and URGENT 4, an idle channel sleeps about four tREFI,
wakes, sends four REFab per PC in about 500 cycles and enters power-down
again at once, because refresh does not restart the idle time.

The debt that wakes a channel is already urgent, and traffic can arrive before
the first catch-up REFab. During the catch-up a SID at the urgency level is
therefore paid as in REFab mode, also in REFpb mode: every bank of the PC is
held and a REFab goes as soon as the banks are closed (the wake payment). A
request that arrives during a refresh wake waits for that one REFab, never for
urgent REFpb rounds. REFab is the cheapest legal payment here, because one
tRFCab (372 CK with the standard set) pays a tREFI for every SID, while the
rounds of a PC take S x (16 x tRREFD + tRFCpb) CK (1,456 CK in the large build
and 364 CK in the small one). One REFab takes every SID below the urgency
level. The rest of the carried debt is paid by catch-up REFab in idle moments,
and a tREFI charge that makes a SID urgent again before the catch-up ends is
also met by a wake payment. Plain REFpb rounds wait until the catch-up ends.
A plain round takes the PC's row slots ahead of the queue, and tRREFD keeps
every ACT out between its REFpb, so a read queued after the wake's REFab
would wait for the whole round (about 60 cycles in the small build with the
standard set).

Traffic ends the catch-up early. Once the catch-up has paid a REFab (a wake
payment or an idle one), no SID is at the urgency level and a row of the PC
is open again, outside power-down and self-refresh, the catch-up ends with
the rest of the debt still owed. That debt is below the urgency level, and
REFpb rounds pay it as in any REFpb operation, under the usual limits and
the fallback at 7 tREFI. We wait for an open row rather than for a queued
request, so that the request that arrived with the wake takes its ACT before
a plain round can start. Without this end, a PC that is never idle would stay
in the catch-up and pay every urgent tREFI with a wake payment, which costs
about 7% of the bus against REFpb rounds. For example, in the small build at
URGENT 4 a read that arrives with a refresh wake at a debt of 4 waits for
one REFab, which leaves 3. Its ACT opens a row, the catch-up ends, and the
later tREFI are paid by REFpb rounds. The unit test ``refresh_wake_traffic_*``
checks that no REFab follows the wake payment over ten tREFI of traffic.

Each bank has a RAA counter. ACT adds one, RFM subtracts RAAIMT and REF
subtracts RAADEC, both floored at zero. ACT to a bank is blocked at RAAMMT, and
RFMpb or RFMab is scheduled from RAAIMT upward. The thresholds come from a
register table of four ARFM levels. An RFM is sent only where Table 37 of the
HBM3 operations chapter says the device recognizes it, and RAA is never reduced
for an RFM the device would ignore. Self-refresh of at least tRAASRF clears
RAA.

A bank at RAAMMT is relieved by refresh. Where the device recognizes RFM at the
current level, every bank at RAAMMT is held, and once such a bank is closed it
gets an urgent RFMpb, ahead of any REFpb round that is not urgent. When
several of them are closed, the RFMpb goes to the first one after the bank of
the previous RFMpb, so each waits for at most one RFMpb of every other bank.
Where the device ignores RFM, only REF lowers RAA. A bank at RAAMMT then makes
refresh hold every bank of the PC while every SID of the PC can pay for a
REFab, pulled in if need be, and the REFab is sent as soon as the banks are
closed. While some SID cannot pay, because 8 are pulled in or 9 are in its
rolling tREFI, no bank is held. Only the ACT block stops the bank at RAAMMT,
and the other banks keep serving requests until a tREFI charge or the window
lets the REFab go. Holding every bank through that wait would cost the PC up
to a tREFI of traffic for each REFab, so a hammered bank at RAADEC 1 would
limit the whole PC to about one line per tREFI.

A relief never closes a row that was opened for a request before that request
has used it. Refresh marks a bank when an ACT to it is in the grant broadcast,
and clears the mark with the first RD or WR to the bank, or with any PRE, REF
or RFM that closes it. A relief holds every bank but the marked ones, and a
marked bank joins the hold in the cycle after its mark is cleared. The ACT
that takes a bank to RAAMMT is therefore followed by its own request's column
command, tRCD later, and only then is the bank closed (after tRAS or the write
recovery, and tRP). A marked bank needs no other guard, because the queue
offers the request's column command as soon as tRCD allows. The all-bank
holds of the refresh obligations (REFab urgency, the REFpb fallback, the wake
payment and the reconfiguration hold) spare marked banks only for their spare
time *E*, which is counted in *L*. An urgent REFpb round does not wait for
marks. It holds idle banks first, and a row it closes unused is opened again
once its bank has had its REFpb.

For example, take RAAMMT 4 and RAADEC 1 on a device that ignores RFM, and
reads to random rows of one bank. The ACT that takes the bank to 4 is served,
the bank is closed, and a REFab takes every counter of the PC down by one. The
next ACT takes the bank back to 4, so each relief REFab buys at least one
used ACT of the bank, and at RAADEC d at least d of them. Once 8 REFab are
pulled in or 9 are in the rolling tREFI, no relief REFab can go until a tREFI
charge or the window allows one. The bank stays blocked meanwhile, and the
other banks are not held. The bound of `Command pipeline`_ covers this wait.

Reconfiguration
---------------

``chw_recfg`` is the only MRS issuer and owns the active mode register values,
so MR8 is never written from two places. An update holds new refresh starts,
lets a running tRFC end while traffic continues, and then quiesces the channel:
the queue stops picking, the window drains, PREab goes out as soon as the bank
timers allow, and the MRS commands follow, spaced by tMRD, after tRP and
tRDMRS. After tMOD, with no read or write data in flight, the timing set,
RL, WL and the data-path options are committed for the whole channel in one
cycle and traffic resumes. Queued requests stay queued. APAR is generated on
every half-slot, so parity is valid through the tMOD window of a parity-enable
MRS.

Each lane works from copies of the shadows, so a register write never joins
a sequence that has started. The UPDATE request loads the lane's pending set
(the timing set without RL, WL, the auto-precharge values and T_POWER_UP,
ECC_EN and the channel's MR shadows without the MR8 bits that the lane owns).
The update copies it into the current set when it leaves LANE_HOLD to
quiesce the channel, and the MR targets, the reopen wait and the commit read
only the current set. A second request made while the update still waits in
LANE_BLOCK or LANE_HOLD, for refresh to go idle for example, replaces the
pending set before that copy, so the two requests are merged into one
update. INIT_REQ
loads the current set directly, and the ARFM level of initialization is taken
in the same cycle. A request that arrives while an update runs waits in the
pending set, and a later request replaces it, as for the ARFM level below.
The two sets hold 688 flops per lane once synthesis has dropped the fields
that are loaded with zero.

The update's own PREab, its MRS commands and the waits up to its commit (tRP,
tRDMRS, tMRD and tMOD) follow the timing set in force before the commit, and
the new set applies from the commit. The bank timers keep the values written by
commands granted before the commit. An update that raises tRC or tFAW therefore
commits no earlier than the larger of the two new values after the last PREab
of the update, which comes after every earlier ACT, so the first ACT after the
commit meets the new values. For example, raising tRC from 69 to 72 CK delays
the commit until 72 CK after the second PREab. An update that raises neither,
which includes every MRS-only update, commits as soon as tMOD allows.

An ARFM level change quiesces every channel, drains RAA to zero (RFMab where
the device recognizes RFM at the current level, otherwise REF paying RAADEC),
writes MR8 with the same level on every channel, switches the thresholds and
resumes. Refresh keeps running within its limits during the drain.

The level of a change is taken when the change starts and holds until its
commit. An ARFM request that arrives while a change runs is kept with its level
and starts a new change right after the commit of the running one. A further
request while one is kept replaces the kept level. For example, a request for
level 2 followed by one for level 3 while the first change writes MR8 gives two
changes, the first writing level 2 and the second level 3 on every channel.
ARFM_BUSY stays high until the last kept request has committed.

Reconfiguration and training exclude each other per channel, with one
exception: MR8 writes requested by a running WDQS-to-CK alignment are served
ahead of any waiting update. Without it, an update waiting for training and the
training waiting for its WDQS2CK clear would wait for each other forever.

Initialization releases RESET_n, waits T_POWER_UP cycles, writes every MR,
runs the training set to run at initialization, optionally fills the configured capacity with
zero lines through the normal write path, and opens the channel. The fill exists because a DRAM holds arbitrary bits after
power-up: about 87% of random 34-symbol words are uncorrectable, so a partial
write to a never-written line would otherwise answer SLVERR most of the time.

Training
--------

``chw_train``, one per channel, runs the WDQS-to-CK alignment of the channel
and the deskew sweep of each PC. The two exclude each other. An alignment waits
until no deskew window is open and holds new windows off until it has reported.
While an alignment or a window runs, its codes replace the register codes on
``phy_delay`` of the PCs it trains. At every other time the PHY_WDQS,
PHY_RD_CODE and PHY_WR_CODE registers drive ``phy_delay``, one cycle after
they change. A successful run loads its codes into those registers, as
:doc:`registers` describes, so software must not write the code registers of
a port while a run of that port is in progress.

WDQS-to-CK alignment
~~~~~~~~~~~~~~~~~~~~

An alignment starts on TRAIN_CTRL.WDQS_REQ of its channel, or once after
initialization when WDQS_AT_INIT is set. A request while the channel's
WDQS_BUSY is set is dropped. WDQS_BUSY rises in the cycle after the request and
stays set until the cycle of the report. Before it asks for MR8 the alignment
waits until the channel is initialized, its power state is active with no
power entry in progress and no deskew window of either PC is open. A request in
power-down or self-refresh therefore waits for the exit.

The alignment then asks ``chw_recfg`` to set WDQS2CK, which is MR8 OP3 (HBM3
operations chapter, WDQS-to-CK alignment training). ``chw_recfg`` treats the
request like an update: it holds new refresh starts, lets a running tRFC end,
quiesces both queues, sends PREab to both PCs and writes MR8 with OP3 set and
the ARFM level unchanged in OP[5:4]. From the grant of that MRS to the grant of
the MRS that clears WDQS2CK the channel mode is WDQS-to-CK training, in which
the slot packer issues only REF, RFM, NOPs and MRS. Refresh keeps running.
Once tMOD has passed, ``chw_recfg`` acknowledges and the sweep starts.

Both PCs sweep together, each with its own code. The code starts at
WDQS_SWEEP.LOW and rises by STEP while it is at most HIGH. A STEP of 0 counts
as 1, and the sum is formed with a carry, so a sweep that reaches 255 ends
there. A step takes SETTLE + 1 cycles to settle, SAMPLES cycles (0 counts as 1)
in which the DERR bits of the PC are counted, three per cycle, and one decision
cycle. Its code is on ``phy_delay`` from the second settle cycle, and DERR is
registered on entry, so the first counted bits belong to the frame SETTLE - 3
cycles after the first frame with the new code. SETTLE must therefore be at
least 3 plus the PHY's own delay between a code and its DERR (the reset value
is 8). A step reads Early when more than half of the counted bits are high (2 x
count > 3 x SAMPLES), and Late otherwise.

The phase detector compares WDQS/2 with CK, so its output repeats with every
CK of delay. Each Early-to-Late edge has half a CK of codes below it that read
Early and half a CK above it that read Late, and the Late codes end at a
Late-to-Early transition half a CK above the edge. A PC therefore steps on
through codes that read Late until a step reads Early, and finds its edge at
the first step after that which reads Late. The trained code is that Late code,
so it lies less than one STEP above an Early-to-Late edge of the device. LOW
can lie anywhere. A sweep that starts on Late codes crosses the Late-to-Early
transition first and stops at the next edge, up to one CK of codes above LOW.
A PC stops at its edge and keeps its code on the PHY while the other PC goes
on. A PC fails only when it has not found an edge and its next code would pass
HIGH. A range of one CK of codes plus one STEP thus finds an edge from any LOW.

For example, take a PHY on which one CK is 64 codes and a device whose edges
lie between codes 77 and 78 and between 141 and 142, so codes 46 to 77 and 110
to 141 read Early and codes 78 to 109 read Late. With LOW 50 and STEP 3 the PC
reads Early up to code 77 and stops at 80. With LOW 90 it reads Late up to
code 108, Early from 111 to 141, and stops at 144. With LOW 90 and HIGH 130 it
fails after the step at 129.

WDQS runs on both PCs (``wdqs_run`` 3'b111) from the first cycle of the first
step to the decision cycle of the last, in whole cycles of six pulses, so the
pulse count is even and at least 18. Then WDQS stops and the alignment asks
``chw_recfg`` to clear WDQS2CK. Every bank has been closed since the set, and
the device would not take a PREab in this mode, so ``chw_recfg`` only holds
refresh starts, lets tRFC end and writes MR8 with OP3 clear. After tMOD it
acknowledges, the channel returns to the normal mode with every queued request
intact, and after SETTLE more cycles the alignment reports. PHY_WDQS.CODE of
each PC that found its edge is loaded with its trained code. A PC that failed
keeps its code, its WDQS_FAIL bit is set and TRAIN_FAIL is logged with KIND 1
and GROUPS 0. The WDQS_FAIL bits hold the outcome of the last alignment.

Deskew windows
~~~~~~~~~~~~~~

A deskew sweep of a PC is a series of steps, each measured in one window on the
reserved row. A window opens when the sweep has a step to run and every one of
these holds:

* the PC's last window was released at least DESKEW_GAP cycles ago (release to
  the next hold),
* every request to bank 0 that was in the PC's queue while the queue was held
  has been picked (``txq_train_bank_wait`` low),
* the power state is active and no power entry is in progress
  (``pwr_train_entry`` low), the channel mode is normal and no reconfiguration
  (initialization, update or ARFM change) is running (``recfg_train_block``
  low),
* refresh has no urgent work on the PC, which means no urgent candidate and no
  bank held for refresh,
* the window's ACT could issue now, so bank 0 is not at RAAMMT and the tRFC of
  an all-bank REF or RFM of the PC has passed,
* no alignment of the channel is pending or running.

The power condition keeps a window out of an entry that is about to be
granted. PWR_STATUS still reads ACTIVE while ``chw_pwr`` closes the banks and
offers PDE or SRE, and the unit sees training work a cycle late, so an entry
can be granted in the cycle after a window would have opened. ``chw_pwr``
therefore raises ``pwr_train_entry`` from a register while an entry is in
progress, from the cycle in which its queue hold rises through the grant
cycle, or until the hold falls on a cancel. The waiting step keeps
``train_pwr_pending`` high, which cancels the entry unless it is granted in
that cycle or the next. A window that waited for a granted entry opens after
the exit. Training wakes power-down but not self-refresh, so after SRE the
step waits until SR_EXIT or host traffic ends the stay. A window is thus never
open while the channel is in power-down or self-refresh, and no PDE or SRE is
granted while a window is open.

The ACT condition matters with a short DESKEW_LENGTH. Without RFM, bank 0 at
RAAMMT waits for the next REF, and in a quiet PC a REFab is often granted just
as the gap ends. Either wait can be longer than the window may last, so a
window started then would be aborted. The next window would meet the same
refresh, and after four aborts the sweep would be abandoned.

A window first raises ``train_txq_hold`` for the PC. The hold stops the PC's
queue from picking, like a reconfiguration quiesce, and also keeps the queue's
row commands off the command bus, so the queue can neither close nor reopen
bank 0 during the window. The other PC's traffic continues. Two cycles later
the window waits until the queue's issue window is empty and the PC's write and
read data paths are idle, so the last host burst of the PC has left the pins.
Only then are the sweep codes of the step put on the PHY. The window sends
PREpb to bank 0 (SID 0, BA 0) if it is open, ACT to bank 0 with MAP_TRAIN.ROW,
WR to column 0 with pattern A, WR to column 1 with pattern B, RD of column 0 and
RD of column 1, all at the earliest cycles the slot packer allows. The ACT waits
while refresh blocks ACT to bank 0 (RAAMMT) or holds the bank. The window
offers each command from its candidate registers. Its row offer is registered
with the block and hold of the cycle before, as the queue's row candidate is,
so an ACT offered in the cycle that a block or hold rises can still be
granted. An ACT granted in that cycle is the one the hold then waits for, and
RAAMMT of bank 0 is only reached through an ACT to bank 0, which cannot repeat
within tRC. Both possible next
candidates, the one for a grant and the one without, are formed from
registered state beforehand, and the grant only selects between them, so no
decision follows the grant within the cycle. When the compare results of both
reads are in, the window sends PREpb to bank 0 and releases the hold, and the
register codes return to the PHY in the next cycle.
``train_recfg_active`` is high while a window is open, so an update or ARFM
change waits for it. ``train_pwr_pending`` is high while an alignment is
requested or running, while a window is open and while a sweep has a step
whose gap has passed. Power-down can therefore be entered in the gap between
two windows, and the next window wakes the channel. Refresh that is not urgent
may still issue during a window, and a REF granted before the window's ACT
delays it by tRFC. The longest windows of the testbench (about 160 cycles at
RL 16) are of this kind. With a shorter DESKEW_LENGTH such a window is aborted
and its step repeated.

The queue condition gives the queue its turn at bank 0 between windows. A
window closes bank 0 whatever the queue has opened there, so without it the
windows of a sweep at a short DESKEW_GAP follow each other faster than a
request to bank 0 can be served, and such a request waits out the whole sweep.
``chw_txq`` marks every read and write to bank 0 that is queued in a cycle in
which the queue is held (by a window, a reconfiguration or a power entry) and
clears the mark at the request's pick. ``txq_train_bank_wait`` is the
registered OR of the marks, and the reset clears them. A window starts two
cycles after a release at the earliest, at any DESKEW_GAP including 0, and by
then the wait covers every request to bank 0 that was in the queue in the last
cycle of the hold. A request whose insert completes in that cycle counts as
one that arrives in the gap. A request picked before a window starts issues
before the window's PREpb, because the window first waits for the queue's
issue window to drain.

A request to bank 0 is therefore held by at most one window. A request that
arrives in a gap is marked by the next window's hold, and no later window
starts before its pick. Its wait from insert to pick is at most::

    B + DESKEW_LENGTH + ceil((tRP + tRCD) / 3)   (cycles)

where B is the queue's bound for the request without training, from
`Command pipeline`_ or from the progress of requests under
`Refresh and refresh management`_. The window adds its hold, and the last
term opens the bank again after the window's PREpb. With the standard set
(tRP 21.5 CK, tRCD 20 CK) and the reset DESKEW_LENGTH of 256 that is B + 270
cycles.

A window waits only for marked requests, which were all queued before the
release, so the next window starts at most::

    max(DESKEW_GAP, B + ceil((tRP + tRCD) / 3) + 3)   (cycles)

after the release, once its other conditions hold. The 3 cycles carry the
last pick through the marks and ``txq_train_bank_wait``. For example, in
REFpb mode with the standard set and AGE_CAP 64, B is the line bound of
`Command pipeline`_, 1,268 cycles in the small build and 4,142 in the large
one. A request to bank 0 is then picked within 1,538 and 4,412 cycles of its
insert, and the next window starts within 1,285 and 4,159 cycles of the
release, or DESKEW_GAP if that is longer. A reconfiguration
or a power entry marks the requests queued during its hold in the same way,
so the first window after an update can wait for them within the same
bound. Both bounds hold at every DESKEW_GAP and DESKEW_INTERVAL, and sweeps
that follow each other are no different, because every window waits for the
marks whichever sweep it belongs to.

A window never lasts longer than DESKEW_LENGTH cycles from the first cycle of
the hold to the first cycle without it. Until its last RD is granted, a window
compares, in CK, the time since the hold rose (three per cycle) plus a close-out
reserve with DESKEW_LENGTH x 3. The reserve covers the longest way out of a
window that stops at that moment::

    reserve = max(RL + 54, WL + ceil(tWR) + 12, ceil(tRAS) + 12) + 30   (CK)

with tWR and tRAS rounded up from halves to whole CK. When the sum reaches the
limit, the window is aborted. It issues no further command, waits for the
reads it has already issued, sends PREpb if it opened the row and releases the
hold. The step is repeated in the next window. Four aborted windows in a row
abandon the sweep. At RL 16 and WL 8 the reserve is 100 CK and a whole window
with an idle queue takes about 40 cycles, so DESKEW_LENGTH should be at least
about 60 cycles there. The reset value of 256 leaves ample room.

DESKEW_LENGTH and DESKEW_GAP may be written while a sweep runs, and a write
takes effect from the next window or gap. A window keeps the DESKEW_LENGTH it
started with, which is the value two cycles before its hold rises. The gap
after a window is set by the DESKEW_GAP of the window's last hold cycle. For
example, if DESKEW_LENGTH goes from 256 to 10 while a window is open, that
window still ends with its two reads, and the windows after it abort at once
because the reserve alone is more than 30 CK, so the sweep is abandoned after
four of them. If DESKEW_GAP is lowered during a gap, that gap still lasts the
old value, and if it is raised during a window, the gap after that window
already lasts the new one.

Pattern A is the same in every DQ byte. In UI u, bits 0 to 3 of each byte are
high when u % 3 is not 0 and bits 4 to 7 when u % 3 is 2, so the bytes run 00,
0F, FF, 00, 0F, FF, 00, 0F. ECC pin e carries (u + 32 + e) & 1. Pattern B is
the inverse of A. We chose it for DBIac, which inverts a byte when more than
four of its bits change, or exactly four with DBI high before. From one UI to
the next a byte of the pattern changes either four bits, which leaves DBI at
its level, or all eight, which moves only DBI. Whatever state the bus was
left in, every DQ pin toggles at least once within each burst in both
directions, and with DBI on so does the DBI pin of every byte. The first eight
UI of the read of pattern A from a cleared DBIac state, for example, are 00,
0F, FF, FF, F0, 00, 00, 0F with DBI 0, 0, 0, 1, 1, 1, 0, 0.

A training write carries the pattern's ECC bits on the ECC pins when host ECC
is on and drives them low otherwise. DBIac and DPAR follow MR0 as for host
writes. Training reads are decoded without ECC correction, and ``chw_rdp``
returns their DBI-decoded data and ECC bits on ``rdp_train_data`` and
``rdp_train_ecc``. No read event (ECC, DPAR, DBI, SEV) of a training read is
logged, and no DERR of a frame sent on sweep codes is logged either (the mask
runs from three cycles after the codes are applied to three cycles after the
release).

A group passes a window when every bit of its DQ pins, and with host ECC on
every bit of its ECC pins, matches the pattern in both bursts after DBI
decode. The groups follow Tables 38 and 39 of the HBM3 operations chapter,
which give the same pins for reads and writes.

.. list-table::
   :header-rows: 1

   * - Group
     - DQ pins of the PC
     - ECC pins
     - DBI pins
   * - T0
     - DQ0-2, DQ8-10
     - ECC0, ECC1
     -
   * - T1
     - DQ3-4, DQ11-12
     -
     -
   * - T2
     - DQ5-7, DQ13-15
     -
     - DBI0, DBI1
   * - T3
     - DQ16-18, DQ24-26
     -
     -
   * - T4
     - DQ19-20, DQ27-28
     -
     -
   * - T5
     - DQ21-23, DQ29-31
     -
     - DBI2, DBI3

DPAR, SEV, RD and RDQS pins are not compared. They share their group's clock
path and take its codes. The DBI pins are not compared on their own either,
but with DBI on they still fail their group. A DBI pin sampled wrong inverts
its whole byte in that UI after decode, and that byte holds DQ pins of the DBI
pin's own group (DQ5-7 for DBI0), whose bits then mismatch. Because every pin
toggles within the burst, a sample a UI early or late on any single pin of a
group, the DBI pin included, fails that group. The same wrong DBI sample also
fails the other groups of the byte (T0 and T1 for DBI0 and DBI1, T3 and T4 for
DBI2 and DBI3), which the sweep below allows for.

Deskew sweep
~~~~~~~~~~~~

A sweep starts on TRAIN_CTRL.DESKEW_REQ of its port, once after initialization
when DESKEW_AT_INIT is set (after the alignment when WDQS_AT_INIT is set too),
and periodically DESKEW_INTERVAL cycles after the end of the PC's previous
sweep, or after reset if no sweep has run. Between a sweep and the periodic
sweep that follows it DESKEW_BUSY is low for exactly DESKEW_INTERVAL + 1
cycles. The interval counts only while DESKEW_INTERVAL is not zero and the
sweep could run. A request while the PC's
DESKEW_BUSY is set is dropped. DESKEW_BUSY is set from the request until the
cycle of the last report, and from initialization while a sweep at
initialization waits for the alignment.

A sweep needs MAP_TRAIN.EN of its port. Without it a request fails at once:
no window opens, TRAIN_FAIL is logged with KIND 2 and GROUPS 0, no code is
loaded and DESKEW_FAIL is set. Periodic sweeps do not start then. Read and
write DBI (MR0 OP0 and OP1) may be on or off, and a sweep takes them as they
are when it starts. An update that changes them while a sweep runs takes
effect on the pins at once but changes the sweep's passes only from its next
start.

The sweep uses DESKEW_SWEEP.LOW, HIGH, STEP and COARSE, where a STEP or COARSE
of 0 counts as 1 and sums carry past 255 as for the alignment.

1. The codes in the registers at the start are tried in one window. If every
   group passes, each group's passing pair is its current write and read code.
2. Otherwise a coarse grid gives every group the same codes: the write code w
   runs from LOW by COARSE while at most HIGH (outer loop), the read code r
   likewise (inner loop). Each group keeps the first (w, r) at which it passes.
   The grid stops as soon as every group has a pair.
3. The write sweep gives every group the write code c, from LOW by STEP while
   at most HIGH, with each group's read code held at its pair. A group's write
   centre is (first passing c + last passing c) >> 1.
4. The read sweep gives every group the read code c over the same range, with
   the write code of each group at its new centre. The read centre follows in
   the same way.

With write DBI on, the write sweep runs twice over the range. The first pass
sweeps T0, T1, T3 and T4 while T2 and T5 stay at the write and read codes of
their pairs, so the DBI pins are sampled right and only a group's own pins
decide its result. The second pass then sweeps T2 and T5 while the other groups
stay at their pairs. Each group's centre comes from its own pass. With read
DBI on, the read sweep runs twice in the same way, with the groups that are
not swept at their write centres and the read codes of their pairs. A held
group without a pair, or without a write centre, stays at the codes the
registers held at the start. One pass
over the range cannot serve, because every group is then swept together with
the DBI group of its bytes, and T0, T1, T3 and T4 would centre on the overlap
of their own eye with that of T2 or T5. The coarse grid has the same coupling,
so T0 and T1 find a pair only where T2 passes too (T3 and T4 likewise with
T5), which still makes it a passing pair for each of them.

If LOW is above HIGH, the sweep ends after step 1 with every group failed.
A group fails the write sweep when it has no pair or never passes step 3, and
it fails the read sweep when it never passes step 4. When the sweep ends, one
report loads every write code and every read code of the port. A group that
passed both sweeps gets its two centres. A failed group gets the codes the
registers hold in that cycle, so it keeps them. The same report logs TRAIN_FAIL
with KIND 2 and the groups that failed the write sweep, or, if there are none,
with KIND 3 and the groups that failed the read sweep. When both kinds failed,
a second report with KIND 3 follows in the next cycle. A sweep abandoned after
four aborted windows in a row loads nothing and logs TRAIN_FAIL with GROUPS
0x3F and KIND 3 if it was in the read sweep, KIND 2 otherwise. DESKEW_FAIL
holds the outcome of the last sweep and is set when any group failed.

For example, take write eyes of 10 to 30 and read eyes of 24 to 50 on every
group, codes 0/0 in the registers, LOW 0, HIGH 255, STEP 1 and COARSE 16. Step
1 fails. The grid tries (0, 0) to (0, 240) and (16, 0) and (16, 16) without a
pass and stops at (16, 32). The write sweep passes from 10 to 30, so the write
centre is 20, and the read sweep at write code 20 passes from 24 to 50, so the
read centre is 37. The sweep takes 1 + 19 + 256 + 256 = 532 windows, or
1 + 19 + 512 + 512 = 1044 windows with read and write DBI on. If the DBI0 pin
alone reads only from code 34 to 50 with read DBI on, the grid stops at
(16, 48), because T0, T1 and T2 fail at (16, 32). The read centres are then 37
for T0, T1, T3, T4 and T5, and 42 for T2.

Training at initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~

When WDQS_AT_INIT or DESKEW_AT_INIT is set, ``chw_recfg`` commits the timing
set after the initial MRS writes and then waits with the ports closed until the
alignment and the sweeps started at initialization have reported. Each
channel's lane waits for its own channel's training only, and then fills (when
enabled) and opens that channel's ports. INIT_DONE rises when every channel has
opened. No host burst therefore goes out on untrained codes. The channel is in
the normal mode and refresh runs during this time.

A reset of the controller ends every run at once. In the first cycle after it
no hold, candidate or MR8 request is raised and the PHY carries the register
codes, which reset to zero. A request in the first cycle after the reset is
accepted and waits for the initialization.

Power states
------------

``chw_pwr`` puts its channel into precharge power-down or self-refresh when the
channel has nothing to do, and brings it back when work arrives. Both PCs enter
and leave together, because PDE, SRE, PDX and SRX are channel commands. The unit
only makes requests. The slot packer decides when a power command is legal and
keeps tXP and tXS, so every command on the pins still passes one legality check.

Idle channel
~~~~~~~~~~~~

The channel is idle in a cycle when all of the following hold:

* no AR, AW or W valid on either port, and neither port busy (a burst being
  split, waiting for its data or holding a response)
* both PCs' queues and issue windows empty
* both write and read data paths idle
* no refresh or RFM candidate on either PC
* no reconfiguration work on the channel (an update requested or running, an
  ARFM change anywhere, the queues quiesced or refresh held by the sequencer)
* no training work
* channel mode normal and initialization done

The unit registers these inputs, so it sees the channel one cycle late. The
idle time counts consecutive cycles without traffic, reconfiguration or
training. A refresh candidate blocks an entry and wakes power-down, but it does
not restart the idle time. An active channel sees refresh at least once per
tREFI (about 1,860 cycles at tCK 0.7 ns), so an idle time longer than that
would otherwise never run out. In power-down refresh offers a candidate only
once it is urgent, as described under refresh, so an idle channel wakes for
refresh once every URGENT tREFI and goes back to sleep when the debt is paid.
An SR_EXIT write restarts the idle time.

Entry
~~~~~

An entry starts in any of these cases, with the channel idle:

* PWR_IDLE.PD is not 0 and the idle time has reached PD. The queue hold rises
  PD + 3 cycles after the first idle cycle.
* PWR_IDLE.SR is not 0 and the idle time has reached SR x 1024 cycles. Time
  in power-down counts. The hold rises SR x 1024 + 3 cycles after the first
  idle cycle.
* PWR_CTRL.SR_ENTER was written for the channel. The hold rises 2 cycles after
  the write's pulse if the channel is idle, otherwise as soon as it is.

The target is self-refresh when an SR_ENTER request is pending or the SR time
has run out, and power-down otherwise. The entry then runs these steps:

1. The queues of both PCs are held (``pwr_txq_hold``, ORed into the queue
   quiesce). Picks stop, but requests can still be inserted.
2. Two cycles later, when a pick that was in flight as the hold rose would show
   in the queue status, every PC with an open bank gets one PREab through the
   slot packer's training row source. Training has that source first, but it
   is idle here by definition.
3. Once every bank of both PCs is closed, the unit offers PDE or SRE. The slot
   packer grants it after tRP and tRFC, in a cycle of its own, and only when no
   other source has a candidate.

Any wake before the grant cancels the entry. The candidates are withdrawn and
the hold is released. Because the unit sees its inputs one cycle late, a wake in
the cycle before the grant or in the grant cycle itself does not stop the
entry. The unit then keeps that wake and leaves again as soon as the minimum
stay allows, so the request is served after a legal exit. Training must not
start anything that an entry would interrupt, so the unit raises
``pwr_train_entry`` while an entry is in progress and training starts no
window or alignment then, as described under deskew windows.

Wakes and exit
~~~~~~~~~~~~~~

.. list-table:: What each event does in each state
   :header-rows: 1

   * - Event
     - Power-down
     - Self-refresh
   * - AXI valid, a busy port, a queue or data path not empty
     - PDX
     - SRX
   * - reconfiguration work (an update of this channel or an ARFM change)
     - PDX
     - SRX
   * - refresh candidate (offered in power-down only once urgent)
     - PDX
     - stays, with refresh frozen
   * - training work
     - PDX
     - stays
   * - SR_ENTER, or the SR idle time reached
     - PDX, then SRE
     - ignored
   * - SR_EXIT
     - ignored
     - SRX

The exit is granted no earlier than PD_MIN + 1 cycles after the PDE grant, or
SR_MIN + 1 cycles after the SRE grant, and never earlier than 2 cycles. The extra
cycle is there because the entry may take half-slot 2 or 4 of its cycle while
the exit takes half-slot 0, so on the pins PDX follows PDE by at least PD_MIN
whole cycles (6 x PD_MIN half-slots), and SRX follows SRE by at least SR_MIN. A
wake that arrives during the minimum stay is kept, even if it lasts one cycle.
Once the unit offers PDX or SRX the candidate stays until it is granted, and
the slot packer grants it ahead of every other source.

After PDX and SRX the slot packer allows only RNOP and CNOP, with valid APAR,
until tXP or tXS has passed. This holds for every source, so an update's PREab
and MRS wait for tXS too. The unit releases the queue hold in the first cycle
*k* after the exit grant in cycle *g* with 3(*k* - *g*) >= tXP + 2, or
tXS + 2 after SRX, counted in CK. The 2 CK cover a power command placed on
half-slot 4 of its cycle. For example, with tXS = 382 CK the hold is released
128 cycles after the SRX grant.

.. list-table:: What may issue in each state
   :header-rows: 1

   * - State (PWR_STATUS)
     - Commands
   * - ACTIVE, hold low
     - everything the channel mode allows
   * - ACTIVE, entry in progress
     - PREab of the unit, refresh and reconfiguration commands, but no new queue picks
   * - POWER_DOWN
     - PDX only
   * - SELF_REFRESH
     - SRX only
   * - EXITING
     - RNOP and CNOP until tXP or tXS has passed, and no queue picks

PWR_STATUS reads POWER_DOWN or SELF_REFRESH from the cycle after the entry
grant up to the exit grant, and EXITING from the cycle after the exit grant
until the hold is released.

Refresh across self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pwr_refresh_self_refresh`` is high from the cycle after the SRE grant up to
and including the SRX grant cycle. ``pwr_refresh_power_down`` is high from the
cycle after the PDE grant and falls with the queue hold after PDX, in the
first cycle in which PWR_STATUS reads ACTIVE again. It stays high through tXP,
when nothing can issue anyway, so that a catch-up REFab is chosen only after
the request that woke the channel is in its queue. Over a self-refresh stay
no refresh starts and the tREFI timer counts only the CK before SRE and after
SRX on the pins, so the debt at entry is carried across self-refresh, as the
refresh section of the HBM3 operations chapter requires.
An entry waits until no refresh candidate is pending, so a channel never
enters self-refresh with refresh urgent. A self-refresh entered from
power-down first leaves it, pays the postponed debt with REFab, and then
sends SRE.

RAA is cleared after a long enough stay. ``pwr_refresh_raa_clear`` pulses in the
cycle after an SRX grant in cycle *x* when the SRE grant was in cycle *e* and
3(*x* - *e*) >= RAASRF x 1024 + 2 CK. The 2 CK again cover the SRE half-slot.
With RAASRF = 1, a stay of 342 cycles clears RAA and 341 cycles does not. A
shorter stay leaves RAA unchanged.

Registers
~~~~~~~~~

.. list-table:: Power-state registers as the unit uses them
   :header-rows: 1

   * - Register
     - Effect
   * - PWR_IDLE.PD, .SR
     - idle times that start an entry, 0 disables. Writing 0 does not wake a channel
   * - PWR_CTRL.SR_ENTER[n]
     - request self-refresh of channel n. Dropped while the channel is in self-refresh
   * - PWR_CTRL.SR_EXIT[n]
     - leave self-refresh. It also drops a pending SR_ENTER, cancels an entry not yet granted and restarts the idle time, and it wins over SR_ENTER in the same write
   * - PWR_MIN.PD_MIN, .SR_MIN
     - minimum stays in cycles on the pins, kept as described above
   * - PWR_STATUS.STATE[n]
     - ACTIVE, POWER_DOWN, SELF_REFRESH or EXITING as above
   * - PWR_COUNT_n
     - one count per PDE and per SRE grant, from the unit's one-cycle entry pulses

A reset returns the unit to ACTIVE with the hold released. The channel is then
initialized again, which resets the device as well.

Errors and interrupts
---------------------

Each logged event class has a saturating counter, a last-address or
last-channel register, and a sticky status bit with an enable; the interrupt is
the OR of enabled status bits. The classes are listed in :doc:`registers`.
