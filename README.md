# Chippewa-HBMC

Chippewa-HBMC is an HBM3 memory controller subsystem in SystemVerilog. It
serves up to four HBM3 channels of two 32-bit pseudo channels (PCs) through a
1:3 PHY interface at 480 MHz in ASAP7, with one 512-bit AXI4 port per PC and one
APB4 register port.

```
 AXI port (per PC)                           per channel
 +--------------+   +---------+   +---------------------+   PHY frame
 | chw_axi_port |-->| chw_txq |-->| chw_slot_pack       |--> 6 row half-slots,
 | map, ROB,    |   | queues, |<--|  2 x chw_bank_timer |    3 column slots, APAR
 | write buffer,|<--| pick,   |   |  arbitrate, place,  |<-- chw_refresh
 | excl monitor |   | window  |   |  encode             |<-- chw_recfg lane
 +--------------+   +---------+   +---------------------+
     ^     |                              |
     |     +--> chw_wdp (RS encode, DBIac, DPAR, WL) --> write lanes
     +--------- chw_rdp (RL, DBI check, RS decode)  <--- read lanes
 chw_csr (APB4, one) ---- chw_recfg (one, a lane per channel)
 chw_train, chw_pwr (one each per channel) --> chw_slot_pack, phy_delay
```

The design is described in `doc/specification.rst`, its ports, frame, timing
rules and ordering outcomes in `doc/interface.rst`, the registers in
`doc/registers.rst` and the C header `sw/chw_hbmc_regs.h`, the review of the
plan in `doc/design_review.rst`, and the testbench and models in
`doc/verification.rst`.

## Builds

| build | channels | SID bits | queues per PC |
| --- | --- | --- | --- |
| large | 4 | 2 | 64 reads, 64 writes |
| small | 1 | 0 | 32 reads, 32 writes |

Both are the top `chw_hbmc` with the parameters `NUM_CHANNELS`, `SID_BITS` and
`QUEUE_DEPTH`; `rtl/chw_hbmc.f` lists the RTL.

## Features

What is built and runs at the top level in both builds:

- AXI4 slave per PC: INCR up to 256 beats, WRAP, FIXED, narrow sizes and
  strobes; bursts split into 64 B lines; a register-programmed address map
  with XOR bank hashing; a reorder buffer that returns whole bursts in order
  per ID; a masked write buffer; an exclusive monitor of eight reservations
  whose order point is insertion into the queue; DECERR beyond the configured
  capacity and on the reserved training row.
- Transaction queues of 64 or 32 reads and writes per PC with a content
  compare on every insert: read-after-write waits, write merging, dependent
  entries, and read-modify-write for partial bursts that never stores poison.
- FR-FCFS scheduling with an age cap, bank-group-aware row-hit choice,
  read/write batching on watermarks, a four-request issue window offering two
  bursts per cycle, open-page policy with auto-precharge on known conflicts,
  and the precharge interlock.
- A command path that keeps every timer in half-CK units (tRAS, tRTP, tWR and
  tRP rounded as the HBM3 operations chapter requires) and its expiry masks in
  registers one cycle ahead, so the grant stage reads only registers; a
  rolling tFAW window,
  programmable bank-group bits, tRREFD across PCs, static column slots, shared
  row half-slots with ACT spill, Table 32 pairings, pin encoding from the truth
  tables and APAR on every half-slot.
- Refresh per SID with REFab and REFpb (switchable at any time), at most 8
  postponed and 9 per rolling tREFI, REFab for a SID that REFpb leaves 7
  tREFI behind, RAA counters per bank, RFM and all four ARFM levels, sent only
  where Table 37 says the device recognizes RFM. A tREFI commit charges at
  most once, and an update waits while a SID is 7 tREFI behind, so the limits
  hold across live tREFI changes for every tREFI of at least the REFab
  latency (457 CK with the standard set).
- Initialization, the only MRS issuer, live timing and MR updates with one-cycle
  commit (delayed by the new tRC or tFAW when an update raises either), and an
  ARFM level change across all channels; an optional fill of the configured
  capacity with valid codewords.
- Host ECC RS(34,32) over the 32 DQ and 2 ECC pins, correcting any single
  failed pin and returning uncorrectable data poisoned; write DBIac, read DBI
  decode with a mirror of the device state, DPAR, SEV logging.
- APB4 registers with shadow timing set, MR shadows, error counters and logs,
  sticky status with enables and one interrupt, and the C header
  `sw/chw_hbmc_regs.h`.

- WDQS-to-CK alignment per channel (register request or at initialization):
  MR8 WDQS2CK through the reconfiguration sequencer, only REF, RFM, NOPs and
  MRS in the mode, free-running WDQS in whole cycles, a DERR majority filter
  per step and the Early-to-Late edge per PC, found from any start code.
- Per-group deskew of T0 to T5 per PC, one direction at a time (coarse grid,
  write sweep, read sweep, eye centres), with read and write DBI on or off
  (a pattern that toggles every DQ and DBI pin under DBIac, and two passes per
  direction with DBI on), in bounded windows on a reserved row
  that hold only that PC's traffic, on request, at initialization and
  periodically under traffic. Failures keep the old codes, log the event and
  raise the interrupt.
- Power-down after an idle time and self-refresh by request or a longer idle
  time, with banks closed first, minimum stays, parity-valid NOPs through tXP
  and tXS, refresh allowed to fall behind in power-down and paid in one wake,
  self-refresh stays counted to the CK, and the RAA counters cleared after a
  stay of at least tRAASRF.

## Running

| command | what it does |
| --- | --- |
| `make test` | every unit and top-level test in `dv/lists/*.list`; `make test TESTS=regex` runs a subset by name |
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | the synthesis tool's lint of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` for the units in `dv/mutants/enabled.txt`, each against its test |
| `make formal` | every SymbiYosys task of `dv/formal`, with its depth or unbounded proof; a task that fails, stays undecided or runs past its limit fails the target |
| `make coverage` | line and branch coverage of `rtl/` under Verilator over the tests of `dv/lists/*.list`, against 90%, and the test plan's cover points; see `doc/verification.rst` |
| `make model` | the Murphi ordering models (needs the Debian package rumur), outside CI |
| `make synth` | synthesis of both builds at the ASAP7 slow corner; `make synth-units` per unit |
| `make pnr` | layout of each unit of the small build at both corners, equivalence of each routed netlist, and the gate-level tests (`make pnr-UNIT`, `make gatelevel`); outside CI, see `doc/verification.rst` |

CI runs `.ci/run`, which installs what it needs and runs lint, test, elab,
formal and mutants side by side in one job slot per core, printing each
step's wall time. It skips coverage and says so: `make coverage` runs every
test a second time under Verilator, and one run of all six steps together
took over 95 minutes on eight cores (see the known issues). The tools behind
these targets and their versions are in `tools/README.rst`.

## Measured results

Figures from the runs of this revision unless the row says otherwise. Each
names the make target that measured it; the top-level tests print their
figure in their log under `build/test/`.

| target | requirement | measured | by |
| --- | --- | --- | --- |
| sequential 64 B reads, both PCs, REFpb on | at least 90% of peak data-bus use | 96.8% to 97.0% per port (large build), 94.4% to 94.7% (small) | `make test TESTS=top_perf_sequential` |
| random 64 B reads to random rows | at least 90% of the activate-limited bound | 93.3% to 94.6% per port (large build, seed 1), 92.2% to 92.4% (small, seed 1), 92.3% to 93.5% (small, seed 2), 93.3% to 94.1% (large, seed 2) of 0.16 lines per CK per PC | `make test TESTS=top_perf_random` |
| idle page-hit read, AR handshake to first R beat | at most ceil(RL/3)+12 cycles | 17 of 18 at RL 16, 13 of 14 at RL 4, 32 of 33 at RL 63 (both builds) | `make test TESTS=top_latency` |
| MRS-only change, every port saturated, RL 16, tCK 0.7 ns set | command-bus stall at most 60 cycles, nothing lost | 25 cycles (large), 20 cycles (small), no transaction lost | `make test TESTS=top_mrs_saturated` |
| read wait behind a row-hit stream under urgent REFpb | within the bound the specification states (1,053 cycles large, 436 small, AR to last beat, standard set, AGE_CAP 64) | 592 and 598 cycles (large, seeds 1 and 2), 190 and 184 (small, seeds 1 and 2) | `make test TESTS=sched_starve_refpb` |
| clock, whole builds | 480 MHz (2083 ps) at the ASAP7 slow corner | on an earlier revision of this release (before the reconfiguration commit wait, the REFpb fallback and the later queue, refresh and grant-stage changes): small build (456k cells) met with 1 ps to spare by the synthesis estimate of the layout; large build (3.64M cells) missed by 286 ps. Not run again on this revision | `make synth` |
| clock, units alone | as above | see the synthesis table of `doc/verification.rst`; `chw_txq` (64 entries, two SID bits) meets it by 4 ps and `chw_refresh` by 17 ps; `chw_slot_pack` misses by 165 ps with the specification's crossing budgets on its crossing ports, and by 41 ps at the small build's parameters, there on its busy flags only | `make synth-units` |
| power-down share of an idle channel, standard set | aimed at 80% or more in REFab and REFpb mode | 93% in both modes and both builds | `make test TESTS=top_pwr_down_share` |
| read latency from power-down and self-refresh, AR handshake to first R beat, RL 16 | bounded and stated | 29 cycles from power-down, 153 to 154 from self-refresh (tXS 382 CK), both builds | `make test TESTS=top_pwr` |
| layout of the small build's units, WC and BC corners at 2083 ps | every net routed, no router DRC violation, no negative setup or hold slack | met by 8 units on revision 269cdaf (`chw_refresh`, `chw_recfg`, `chw_csr`, `chw_pwr`, `chw_train`, `chw_wdp`, `chw_rdp`, `chw_txq`), each on its first layout, worst WC setup slack 44.5 ps (`chw_txq`), worst BC hold slack 3.4 ps (`chw_rdp`). On revision a46073f `chw_slot_pack` misses setup at WC by 103.1 ps on its three busy flags only (every grant path meets) and `chw_axi_port` misses hold at BC by 2.1 ps on one path (setup met, 53.8 ps at WC). Every net routed and no router DRC violation in all ten. The queue, refresh, training and power units changed after their layouts (see the known issues) | `make pnr-UNIT` |
| routed netlists against the RTL | proved equal | all ten routed units above proved, each against the RTL it was laid out from, `chw_train` with the x of its RTL left free | `make pnr-UNIT` |
| gate level, small build (457,012 cells, revision 269cdaf) | one top-level test passes; reset from x leaves every control output known | `random` (11,887 cycles, 442,564 bytes compared, no channel model violation), `init` and the reset-from-x test pass | `make gatelevel` |
| ordering and grant-stage models | no error | 11,553, 170 and 146 states, no error | `make model` |
| proofs at small sizes | refresh and slot-packing invariants | 20 tasks pass: 5 unbounded proofs by PDR, 14 bounded at depths 8 to 60 cycles, and one cover task that reaches the REFpb fallback (`dv/formal/*/README.rst`), 1,878 s of processor time | `make formal` |
| one-line faults of `dv/mutants/mutants.tsv` | each killed, proved equivalent or one of at most two waivers | 41 rows: 35 killed, 4 proved equivalent by eqy (rows 4, 15, 40, 43), 2 waived (rows 8, 26) | `make mutants` |
| line and branch coverage of `rtl/` | at least 90% each | 99.7% of lines (4,514 of 4,529) and 99.2% of branches (3,589 of 3,619) over the 419 runs that passed, in the run described in the known issues; lowest unit the training engine, 97.1% and 95.6% | `make coverage` |
| test plan's cover points | each hit at least once, or listed with a reason | 139 of 169 hit and 28 listed with reasons; `pair_CMD_ACT+PREPB_same_pc` and `pair_CMD_PREAB+PREPB_other_pc`, which the simulator runs hit, were not hit under Verilator, and `pair_CMD_PREPB+PREAB_other_pc`, listed as unreached, was hit there | `make coverage` |
| CI run on 8 cores | aimed at 30 minutes, at most 60 | 2,232 s (37 minutes) without coverage on a fresh clone of this revision, every step passed; with coverage over 95 minutes (revision badf047, stopped with one coverage test left) | `.ci/run` |

## Known issues

Each line is a check that is unmet, a test that fails, or a weakness found by
a test or a review.

- The large build misses 480 MHz at the slow corner in synthesis by 286 ps
  (3.64M cells, on an earlier revision of this release), after three rounds
  of RTL work. The failing paths are the queue's ACT choice (the read
  queue's entries through the age matrix into the row candidate, -706 ps
  before repair with 64-entry queues), the issue window's refill from the
  scheduling registers (-234 ps by the layout estimate), and the APB address
  into the register block's setup word and error counters (-59 ps). The small
  build met the clock by 1 ps by the same estimate. Neither build has been
  synthesized on this revision.
- The layout of `chw_slot_pack` misses setup at WC by 103.1 ps on its three
  busy flags (`pack_chan_busy`, `pack_train_rfc_busy`) alone, after three
  layouts (two on the older RTL, one on this grant stage). Each flag leaves
  from a register, but the clock tree reaches it 168 ps after the clock
  port, so it cannot be at the port by the 200 ps of the specification's
  table of combinational crossings as the constraints count it, from the
  clock port. Counted from the clock at the registers, which the reading
  units share, it meets by about 65 ps. At the large build's parameters the
  unit misses by 165 ps in synthesis (`cfg_timing` into the timer table and
  the 64-to-1 bank select into the training row grant).
- The layout of `chw_axi_port` misses hold at BC by 2.1 ps on one path,
  because the second hold repair stopped at its buffer limit after the
  registered address map added a hold-critical path for every map bit. A run
  with a higher limit was not made. It met setup in its third layout.
- The unit layouts of the grant sources (`chw_txq`, `chw_refresh`,
  `chw_recfg`, `chw_train`, `chw_pwr`) take the grant inputs at the common
  800 ps input budget, while the specification's table of combinational
  crossings has the grants arrive by 1300 ps, so their paths from a grant to
  a register are not timed at the specification's budget. The layouts of
  `chw_txq`, `chw_refresh`, `chw_train` and `chw_pwr` were made on revision
  269cdaf, before this revision's changes to the queue's issue window and
  bypass hold, the tREFI commit rule and the registered training and power
  candidates; their proofs of equivalence hold for that revision.
- Layout runs only unit by unit on the small build's parameters, never on a
  whole build. The constraints' 60 ps clock uncertainty also applies to
  hold, so at the fast corner hold repair roughly doubles some units
  (`chw_csr` from 9,376 to 17,856 cells, `chw_train` from 10,254 to 23,140).
- CI does not run `make coverage`. With it, one run of `.ci/run` on a fresh
  clone took over 95 minutes on eight cores, past the hour that CI may take:
  the test step alone used 13,141 s of processor time in the simulator, and
  coverage runs every test again under Verilator, with 4,700 s of builds and
  over 13,000 s of tests, most of it in the training, queue and slot-packer
  unit benches, which that run compiled without optimization (they now
  compile at `-O1`, which no full run has timed yet). Without coverage the
  steps took 2,232 s (37 minutes) on eight cores in one run of this
  revision.
- Under Verilator, `top_refresh_modes_*` and every `top_refi_change_*` test
  fail their own REFpb round check, which passes in the simulator. The
  controller sends 6 REFpb and 3 MRS more early in the run than under the
  simulator, and the test counts those REFpb as repeated banks of a round;
  the channel model saw no violation. The cause is not known, so those
  runs add to the coverage failures below.
- `make coverage` fails on this revision, although its figures pass: in the
  one run (as a step of the CI run above), 11 of its 431 runs failed (the 10
  refresh-round runs above and `sched_conflict_refpb_refi_large`, a known
  failure that stops at Verilator's assertion limit without writing its
  counts), one command random test had not ended after 23 minutes of
  processor time when the figures were taken from the other runs' data, and
  the cover-point check fails on three pairings, because Verilator's random
  sequences differ from the simulator's (see the results table).
- `sched_conflict_refpb_refi_large` fails (marked xfail). At tREFI 1,500 CK
  in the large build the urgent REFpb rounds of one tREFI charge take about
  767 cycles, longer than tREFI itself (500 cycles), so the scheduling and
  refresh rules give no bound on a read that conflicts with a row-hit stream,
  and the test's check fails. The read waits about 740 cycles. The
  specification's bound covers only a debt at the urgency level with no
  tREFI charge in the wait, and not a write batch, REFab urgency, a refresh
  backlog or an ARFM change.
- On a device that ignores RFM, the ACT that takes a bank to RAAMMT makes
  refresh hold every bank of the PC for a REFab two cycles later, before
  tRCD lets the request of that ACT be picked. The row is closed unused, and
  at RAADEC 1 this repeats, one REFab and one tRFCab per ACT, until no REFab
  can be pulled in. A read to such a bank then waits about 1,600 cycles
  (seen with a probe, not measured by a make target), past the
  specification's bound for the oldest aged request, which does not cover
  RAA relief. The queue checker stops its count at RAAMMT and in tRFCab, so
  `top_grant_raammt_norfm_*` pass.
- The refresh limits are guaranteed only for a tREFI of at least the REFab
  latency that the specification gives (457 CK with the standard set) and
  for updates whose sequence after the idle report is shorter than one
  tREFI. The registers accept a shorter tREFI, and REFRESH_ALARM is then
  the only report of a limit passed. The fallback and tREFI-change proofs
  start from a preload at a 6 CK tREFI rather than from reset, cover about
  two tREFI after it and only changes between 36 and 60 CK. The channel
  model takes a new tREFI a few cycles after the controller's commit, and
  payments that leave its rolling window in that gap are dropped.
- After a rise of tREFI, the rolling window of "at most 9 in one tREFI"
  keeps out payments that had left it at the shorter tREFI (design review,
  row R7). A stricter reading that counts them against the new tREFI is
  not checked.
- In REFpb mode, traffic that arrives between a refresh wake and its first
  catch-up REFab meets a debt that is already urgent, so urgent REFpb rounds
  run under that traffic.
- During a power-down entry a PC's idle-close PREpb can follow the entry's
  PREab by 3 CK, to a bank that is already closed. This is legal and costs a
  row slot.
- The WDQS-to-CK alignment from a Late start code trains one CK of codes
  above LOW, so HIGH must lie at least one CK plus one STEP above LOW. With
  DBI on, T0 and T1 train only where T2 has a passing pair (T3 and T4 with
  T5), a held group without a pair stays at its start codes, and the DBI
  settings are taken at the start of a sweep.
- Mutant rows 8 and 26 are waived with their reasons in
  `dv/mutants/waivers.tsv`. Row 26 was tried again: the invariant its
  waiver rests on is now asserted in the queue checker and the mutant passes
  a power-down test, but no eqy proof was made, because the fault also
  changes the page state of every queued entry.
- A partial write to memory that was never written and not filled answers
  SLVERR when the old word is uncorrectable, which is most of the time for
  random power-up content; software must enable the initialization fill or
  write whole 32 B bursts first.
- The register block's read data on a write returns the old value of the
  register.
- Later work of the requirements is not started: the IEEE 1500 port master,
  CA-parity command replay, duty-cycle adjust, per-port QoS and drift
  tracking.
