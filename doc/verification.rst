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
   ledger per SID with the REFpb rounds. It stores data, applies write DBIac and
   drives reads with DBIac and its state resets, and checks write DPAR. It can
   inject failed pins, SEV codes, DPAR and DBI errors on reads, WDQS skew seen
   on DERR, and a separate read and write eye per deskew group. The phase
   detector behind DERR can repeat every CK, with Late codes for half a CK
   above each edge and Early codes for the half below, and it can be made
   noisy near its transitions. A DBI pin can be given an eye of its own at
   its group's codes. Off-eye pins are inverted, or received low in either
   direction. The training tests with read DBI on take the low reads,
   because read DBI decode turns a byte whose DQ and DBI pins are all
   inverted back into the right data. Storage starts random or zero. Each
   violation is an ``$error``, so a test with a violation fails. Its header
   lists the decisions taken where the documents leave room.

Reference model (``dv/tb``)
   Keeps the reference memory of each port and the outstanding transactions.
   A read must return, byte by byte, a value that some write allowed by the
   ordering rules of :doc:`interface` could have left; a read after the BRESP
   of a write must see that write or newer. It also predicts exclusive
   outcomes, DECERR, SLVERR with RUSER, and per-ID order.

Ordering models (``dv/murphi``, ``make model``)
   ``ordering_messages.m`` models one PC at message level: two host writes with
   chosen strobes, an exclusive read and write, two write-queue entries with
   merging, the RMW read and fill, pick and issue, and B and R. It checks
   read-after-BRESP, atomicity of an exclusive pair, that poison is never
   stored, that writes take effect in order and that SLVERR writes are never
   stored, and it reports deadlock. It leaves out the address map, more than
   one line, more than two host writes, and timing. ``ordering_pipeline.m`` models the insert compare, the pick, the
   write-buffer write one cycle after the insert and the staging read cycle by
   cycle, and checks that the staged data holds every merged write. Both pass
   (11,553 and 170 states). Each finds its seeded fault: the RMW read without
   the RAW stall, the compare that does not see the same-cycle pick, and a
   write picked in its own insert cycle. These became the findings M1 and M2
   of :doc:`design_review` and the tests ``txq_merge_race_*`` and
   ``txq_rmw_*``.

Test levels
-----------

.. list-table::
   :header-rows: 1

   * - List
     - Level
     - What it covers
   * - ``model.list``
     - channel model alone
     - every rule broken once on purpose, expecting exactly that violation; legal sequences expecting none
   * - ``axi.list``
     - ``chw_axi_port``
     - burst types and sizes, W leading and lagging, ROB pressure, exclusive pairs and R4, DECERR, SLVERR after an uncorrectable fill, initialization fill, reset in traffic, random traffic
   * - ``txq.list``
     - ``chw_txq``
     - random traffic, RMW, hot spots, the merge race of R1, the interlock of R3, starvation of S2, merges into settled entries, the activate order of a batch, quiesce, latency, reset
   * - ``cmd.list``
     - ``chw_slot_pack`` with two ``chw_bank_timer``
     - the rounding corner cases, tFAW, every Table 32 pairing, tRREFD across PCs, REF beside a column command, MRS spacing, power commands, throughput, random sources; also run into the channel model
   * - ``dp.list``
     - RS codec, ``chw_wdp``, ``chw_rdp``
     - every single-pin error and 600 double errors against reedsolo, WL and RL placement at many values, DBIac and its resets, DPAR, completion-FIFO pressure, RMW routing
   * - ``refresh.list``
     - ``chw_refresh``, ``chw_recfg``
     - REFab interrupting a round, mode switches, debt limits, a busy SID, RAA and RFM, every Table 37 row, 1,500 short self-refresh stays on random halves against a count in CK, the power-down catch-up, initialization, updates, ARFM change, the training race, reset in an MRS sequence
   * - ``csr.list``
     - ``chw_csr``
     - every register against the C header, PSLVERR, write-one-to-clear, interrupt, error logs, illegal configuration, reset in an access
   * - ``top.list``
     - ``chw_hbmc`` with one channel model per channel
     - both builds: traffic, ordering, RMW, ECC, exclusive, DBI and DPAR, streaming at RL 16 to 18, reset, registers, latency, timing corner cases, acceptance runs, refresh and ARFM
   * - ``train_unit.list``
     - ``chw_train`` with the command and data paths and the channel model
     - the eye example with DBI off, read, write and both, single DBI pins slow on reads and on writes, per-group eyes with and without DBI, DPAR, ECC off, RAA at RAAMMT, the alignment with and without DERR noise and from start codes on either side of an edge against a phase detector that repeats every CK, window limits at RL 16, 40 and 63, zero steps, requests at initialization, interlocks with updates, reset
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

Every test runs on a fixed seed, with assertions on, and ends on its own
cycle watchdog. The runner counts a test as passed only when the simulator
exits 0 and the log has the pass line. Tests that are known to fail are marked
``xfail`` and listed in the README.

Assertions
----------

Every unit has a bound checker in ``rtl/sva``: handshake stability, FIFO
overflow and underflow, the interlock of R3, no duplicate window entries,
one-hot grants, no overlap with an ACT, APAR, the refresh limits per SID, no
MRS while a queue is busy, and commit only with the data paths idle.

Mutants
-------

Thirty one-line faults were drawn once with shuf, half in control logic, and
kept in ``dv/mutants/mutants.tsv`` with the test that must catch each. Later
draws only add rows: four for the training engine, three for the power-state
unit, and one each for the AXI port and the read data path after their rows
7 and 13 left the table because the lines they named were rewritten. They
are deliberate test bugs, applied to a copy of the repository only.
``tools/run_mutants.sh`` runs the rows of the units listed in
``dv/mutants/enabled.txt``, which are the units whose own tests pass. A row
that survives its test needs a new test, an eqy proof that the faulty copy
equals the RTL (``dv/mutants/equiv``), or one of at most two waivers with a
reason.

Proofs
------

``make formal`` runs the SymbiYosys tasks in ``dv/formal`` at small sizes:
the refresh limits, rounds, RAA bounds, Table 37 and urgency for
``chw_refresh``, and overlap, ACT occupancy, rising edges, grants, Table 32,
APAR, tRREFD, tRP and tFAW for ``chw_slot_pack``. Each folder's README states
the engine, the depth or induction result and what the proof leaves out.
A task passes only when SymbiYosys reports PASS. A failed, undecided
(UNKNOWN) or erroring task fails the target, and so does a task that runs
past six minutes (``FORMAL_TIME_LIMIT``, in seconds). All 13 tasks took
14.5 minutes with two running in parallel (``FORMAL_JOBS``, 4 by default)
on a heavily loaded machine, and 28 minutes of task time in all.

Each property is written twice in its ``*_props.sv`` module: once as a
one-expression assertion for the proof, and once as concurrent SVA under
the other branch of ``ifdef FORMAL``. The ``*_props_bind.sv`` files bind the
SVA form into ``chw_refresh`` and ``chw_slot_pack``, and the top-level
testbench's file list includes them, so the twenty SVA forms run in every
top-level test.

Synthesis
---------

``make synth-units`` synthesizes six units alone at the ASAP7 slow corner
with the constraints of ``syn/chw_hbmc.sdc``: a 2083 ps clock with 60 ps of
uncertainty, and 800 ps of each cycle spent outside the unit on every data
port. A path from an input of a unit to one of its outputs is left 423 ps, so
a unit's worst path often starts at a port that is a register in the whole
design (``cfg_dp`` and ``cfg_map``, for example, come from ``chw_csr``).

The slack is the synthesis estimate of the layout (wires, clock tree and port
buffers) for the default goal, which trades spare time for area, so a small
positive slack does not mean a tight path. ``SYNTH_GOAL=speed make
synth-units`` builds for the shortest period instead, which shows the real
margin. The depth counts the cells of the worst path after its start point.
The data-path units and the AXI port were measured on the RTL of commit
448de02, and the other three on that of commit 7823f76, which is the same for
them. The speed build of ``chw_refresh`` was not run.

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
     - 21,223
     - 38
     - 23
     - ``paddr[2]`` to ``u_pwr.sr_count_q``
     - 588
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

Coverage
--------

``make coverage`` builds every testbench of the lists with Verilator, with
line and branch coverage and assertions on, runs each test with its own
seed and plusargs, merges the counts and reports every unit of ``rtl/`` and
the total. It fails when a testbench does not build, a test fails, crashes
or runs past 30 minutes (``COVERAGE_TIME_LIMIT``), the coverage data or a
report line cannot be read, or the total of lines or of branches is below
90%. A test marked ``xfail`` that fails as expected still counts.

A line is a line that Verilator instruments, which leaves out declarations
and unconditional continuous assignments. A branch is one arm of an ``if``,
``case`` or ``?:``, counted once per source line and kind over every
instance. Verilator counts only the code that a build elaborates, so a
generate branch that a build leaves out is missing from its count rather
than uncovered. The SID logic, for example, exists only in the large sizes.

Coverage runs the small top-level build and every unit testbench in the
sizes that its list names. The unit testbenches default to the large sizes
(two SID bits, 64-entry queues, four channels for the register block and
the reconfiguration unit), so the SID logic of every unit is counted, and
the small top level adds the single-channel and 32-entry cases. The large
top-level build is left out. It generates about 190 MB of C++ against 37 MB
for the small one, and it adds only the four-channel wiring of
``chw_hbmc``.

Each testbench is built once per top and parameter set, with ``-O1`` for
the top level and without optimization for the units, which then build
about four times faster. The build folder is removed once its tests have
run.

Registers start at zero under Verilator. With random start values the first
clock edge trips the AXI master's reset check and the channel model, because
a reset that is low from time zero gives the reset synchronizer no falling
edge, so its output is random until the first clock.

``dv/coverage/skipped_tests.txt`` names the tests that are left out and
``dv/coverage/exclusions.txt`` the code that is left out of the figure, each
with its reason. The script refuses an entry without a reason and one that
matches nothing.

.. list-table::
   :header-rows: 1

   * - Left out
     - Reason
   * - tests ``model_*``
     - they run the HBM3 channel model alone, which contains no RTL
   * - tests ``top_*_large``
     - the large top-level build, left out as described above
   * - tests ``cmd_small_*``
     - with ``SID_BITS`` 0 the command testbench stops Verilator 5.052 with an
       internal fault after an ``ENUMVALUE`` error on ``u_monitor.D_REFPB``
   * - ``rtl/sva``
     - the bound checkers are verification code that is never taped out

Results
~~~~~~~

The figures below merge 119 tests: the 34 small top-level tests, all unit
tests of ``axi.list``, ``csr.list``, ``dp.list`` and ``refresh.list``, 19 of
the 27 command tests and 2 of the 22 queue tests. The random command tests
(``cmd_random_*``, ``cmd_model_random``, ``cmd_model_small_random``) and 20
queue tests were not run, because without optimization each takes two to
five minutes. The counts are the points that Verilator instruments, after
the exclusions above, so they are far below the number of source lines.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rtl/axi`` (``chw_axi_port``)
     - 100.0% (503 of 503)
     - 99.8% (481 of 482)
   * - ``rtl/txq`` (``chw_txq``)
     - 99.9% (679 of 680)
     - 100.0% (223 of 223)
   * - ``rtl/cmd`` (``chw_slot_pack``, ``chw_bank_timer``)
     - 99.7% (690 of 692)
     - 97.5% (231 of 237)
   * - ``rtl/refresh`` (``chw_refresh``)
     - 100.0% (180 of 180)
     - 98.8% (160 of 162)
   * - ``rtl/cfg`` (``chw_recfg``)
     - 99.0% (206 of 208)
     - 99.1% (221 of 223)
   * - ``rtl/cfg`` (``chw_csr``)
     - 100.0% (551 of 551)
     - 100.0% (511 of 511)
   * - ``rtl/dp`` (``chw_wdp``, ``chw_rdp``)
     - 100.0% (356 of 356)
     - 100.0% (158 of 158)
   * - ``rtl/lib``
     - 100.0% (85 of 85)
     - 100.0% (49 of 49)
   * - ``rtl/top``
     - 100.0% (4 of 4)
     - no branch
   * - total
     - 99.8% (3254 of 3259)
     - 99.5% (2034 of 2045)

Cover points
------------

This is a first list of the cover points of the test plan. Each is reached
on purpose by the test named beside it, which checks the outcome. None is
counted yet as a cover property in the coverage run, so the table says only
which test reaches it. Once the bound checkers carry ``cover property``
statements for them, ``make coverage`` counts them, because it builds with
``--coverage-user``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
     - Counted
   * - ACT at T0 with tRAS 33 ns at tCK 0.7 ns, PRE at T47.5
     - ``cmd_tras_trp``, ``top_timing_tras_trp_*``
     - no
   * - ACT at T22 after a PRE at T0 and at T0.5 with tRP 15 ns
     - ``cmd_tras_trp``, ``top_timing_twr_trp_*``
     - no
   * - a fifth ACT held until T25 under a 25-CK tFAW
     - ``cmd_faw``, ``top_timing_tfaw_*``
     - no
   * - every falling-edge PRE pairing of Table 32
     - ``cmd_pairing``
     - no
   * - an ACT that spills over the cycle boundary
     - ``cmd_random_*``
     - no
   * - a REFab interrupting a REFpb round
     - ``refresh_refab_interrupt*``, ``cmd_refpb_round``
     - no
   * - REFab and REFpb switched in the middle of a round
     - ``refresh_mode_switch*``, ``top_refresh_modes_*``
     - no
   * - eight REFab postponed, and a ninth in one tREFI refused
     - ``refresh_debt_limits*``, ``top_refresh_debt_*``
     - no
   * - ACT blocked at RAAMMT, and RFM sent at each ARFM level
     - ``refresh_raa*``, ``top_raa_rfm_*``
     - no
   * - an ARFM change while one bank of another channel has RAA above zero
     - ``recfg_arfm*``, ``top_arfm_change_large``
     - no
   * - the first read after a write-to-read turnaround
     - ``top_turnaround_*``
     - no
   * - a single failed pin on each of the 34 pins, and an uncorrectable read
     - ``rs_codec``, ``top_ecc_pins_*``, ``top_poison_partial_*``
     - no
   * - a write merged into a queued write in the cycle of its pick
     - ``txq_merge_race_*``
     - no
   * - a full read and write queue under backpressure
     - ``txq_random_*``, ``axi_rob_pressure_*``
     - no
   * - an exclusive pair that succeeds and one that fails
     - ``axi_exclusive_*``, ``top_exclusive_*``
     - no
   * - reset in mid-traffic, and an access in the first cycle after it
     - ``axi_reset_*``, ``top_reset_*``
     - no
   * - an MRS update with every port saturated
     - ``top_mrs_saturated_*``
     - no

Not run yet
-----------

The SVA forms of the proof properties do not run in simulation, and no
cover point is counted, as described above.
