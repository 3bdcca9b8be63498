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
  where Table 37 says the device recognizes RFM.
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
step's wall time. It skips coverage, with the reason in the known issues. The
tools behind these targets and their versions are in `tools/README.rst`.

## Measured results

Figures from the runs of this revision. Each names the make target that
measured it; the top-level tests print the figure in their log under
`build/test/`.

| target | requirement | measured | by |
| --- | --- | --- | --- |
| sequential 64 B reads, both PCs, REFpb on | at least 90% of peak data-bus use | 96.8% to 97.0% per port (large build), 94.5% to 94.7% (small) | `make test TESTS=top_perf_sequential` |
| random 64 B reads to random rows | at least 90% of the activate-limited bound | 93.3% to 94.6% per port (large build, seed 1), 92.3% to 92.6% (small, seed 1), 92.6% to 93.8% (small, seed 2), 93.3% to 94.1% (large, seed 2) of 0.16 lines per CK per PC | `make test TESTS=top_perf_random` |
| idle page-hit read, AR handshake to first R beat | at most ceil(RL/3)+12 cycles | 17 of 18 at RL 16, 13 of 14 at RL 4, 32 of 33 at RL 63 (both builds) | `make test TESTS=top_latency` |
| MRS-only change, every port saturated, RL 16, tCK 0.7 ns set | command-bus stall at most 60 cycles, nothing lost | 25 cycles (large), 20 cycles (small), no transaction lost | `make test TESTS=top_mrs_saturated` |
| clock | 480 MHz (2083 ps) at the ASAP7 slow corner | missed by 97 ps (small build, 441k cells) and 363 ps (large build, 3.47M cells) by the synthesis estimate, before the last merges (see the known issues) | `make synth` |
| read latency from power-down and self-refresh, AR handshake to first R beat, RL 16 | bounded and stated | 28 cycles from power-down, 152 from self-refresh (tXS 382 CK), both builds | `make test TESTS=top_pwr` |
| layout of the small build's units, WC and BC corners at 2083 ps | every net routed, no router DRC violation, no negative setup or hold slack | met by 7 units (`chw_refresh`, `chw_recfg`, `chw_csr`, `chw_pwr`, `chw_train`, `chw_wdp`, `chw_rdp`), worst WC setup slack 58.3 ps, worst BC hold slack 3.4 ps; `chw_slot_pack` misses setup by 456.8 ps at WC and 9.6 ps at BC, `chw_axi_port` by 41.1 ps at WC; `chw_txq` not laid out (see `doc/verification.rst`) | `make pnr-UNIT` |
| routed netlists against the RTL | proved equal | all 9 proved | `make pnr-UNIT` |
| gate level, small build (448,549 cells) | one top-level test passes; reset from x leaves every control output known | `random` and the reset-from-x test pass | `make gatelevel` |
| ordering models | no error | 11,553 and 170 states, no error | `make model` |
| proofs at small sizes | refresh and slot-packing invariants | 13 tasks pass: 5 unbounded proofs by PDR, 8 bounded at depths 8 to 60 cycles; 711 s of processor time in all | `make formal` |
| one-line faults of `dv/mutants/mutants.tsv` | each killed, proved equivalent or one of at most two waivers | 37 rows: 32 killed, 3 proved equivalent (rows 4, 15, 28), 2 waived (rows 8, 26), none failed | `make mutants` |
| line and branch coverage of `rtl/` | at least 90% each | not measured on this revision: the full run did not complete (see the known issues) | `make coverage` |
| test plan's cover points | each hit at least once | counted, but not measured over the lists on this revision | `make coverage` |

## Known issues

Each line is a check that is unmet, a test that fails, or a weakness found by
a test or a review.

- The whole design misses 480 MHz at the slow corner in synthesis, after two
  rounds of path fixes in the RTL. The best figures are a miss of 97 ps in the
  small build (441k cells) and 363 ps in the large build (3.47M cells) by the
  synthesis estimate (`make synth`), measured with the training engine merged
  but before the power-state unit, the readiness scheduler and the last read
  path fixes were merged; the final design has not been synthesized. The
  failing paths are the refresh candidate into the slot packer, queue,
  reconfiguration and training (over 40 logic levels, which makes synthesis
  relax the whole clock in the large build), the queue's window and write
  settle logic, the write data path's read pointer to `phy_wr`, the read
  route's half queue, the register block's address decode into the error
  counters, and the AXI read side's ID chain into the ring count (-319 ps
  before buffering in the large build).
- `chw_slot_pack` misses setup after layout by 456.8 ps at the slow corner
  and 9.6 ps at the fast one, on paths from the candidate inputs to the
  grant outputs in one cycle and into the bank state of `chw_bank_timer`
  (about 270 ps); see `doc/verification.rst`.
- `chw_axi_port` misses setup after layout by 41.1 ps at the slow corner,
  from the address map inputs through the bank hash to the line outputs
  toward the queue in one cycle.
- Layout is run only unit by unit on the small build's parameters, never on
  a whole build, and `chw_txq` has not been laid out. The constraints' 60 ps clock uncertainty also applies to
  hold, so at the fast corner hold repair nearly doubles the cells of some
  units (`chw_csr` grows from 9,267 cells to 18,141).
- Deskew needs read and write DBI off: with either enabled a request fails at
  once and periodic sweeps do not run, because DBIac keeps the pattern from
  toggling the DQ pins.
- The WDQS-to-CK alignment takes the first Late step after an Early one, so
  WDQS_SWEEP.LOW must lie on the Early side within half a CK of the edge; a
  sweep that starts on the Late side of the opposite transition can lock half
  a CK off.
- The refresh timer stops for whole controller cycles in self-refresh, so the
  device can run 1 to 2 CK longer per stay than the controller counts. In
  REFpb mode every refresh candidate wakes power-down, so its residency is low.
- Small-build sequential reads fell from about 97% to about 95% of peak with
  the readiness scheduler, and the random-read runs of the small build have
  less margin than the large build's (about 92.3% on one port here, and 90.6%
  seen in an earlier run of the same test). A read that conflicts with a
  stream of row hits under urgent REFpb waits up to about 600 cycles; the
  specification gives no bound for it.
- CI runs all six steps, but the whole of `.ci/run` has not been run on
  this revision, and its time on eight idle cores is a prediction from the
  parts that were measured (`doc/verification.rst`). The coverage step has
  not run to its end: the C++ compile of the reduced large top level (two
  channels, two SID bits, 113 MB of C++) and the 184 top-level runs did not
  finish on the loaded machine where they were started, so no line, branch
  or cover-point figure of this revision exists, and the cover points that
  no test reaches are not yet listed with reasons. The step is likely the
  longest of CI and may take it past the half hour that CI aims at; the
  unoptimized Verilator run of a random command test alone needs over nine
  minutes of processor time, against 26 s in the simulator.
- `top_grant_commit_small` and `top_grant_commit_large` fail (marked xfail).
  After an update that raises tRC from 69 to 72 CK, an ACT granted in the
  first cycles after the commit is only 69 CK after the previous ACT of its
  bank, which was granted before the update. The new tRFCab is kept.
- `top_grant_ap_reopen_small` and `top_grant_ap_reopen_large` fail (marked
  xfail). A 32 B write whose bank has a write to another row queued is not
  given auto-precharge, and a separate PREpb closes the row at the half the
  auto-precharge would have used. The 64 B writes and the reads of the test
  take auto-precharge, and every next ACT follows at the earliest legal half.
- In the run at tREFI 1,500 CK (`sched_conflict_refpb_refi_large`) the queue
  checker's `a_pick_not_held` fires once, on a read picked in the first
  cycle after a refresh hold on its bank was released. The checker takes the
  hold one cycle longer than the queue does on release; which of the two is
  meant has not been settled.
- Mutant rows 8 and 26 are waived with their reasons in
  `dv/mutants/waivers.tsv`; rows 4, 15 and 28 survive their tests and are
  proved equivalent by eqy. Row 26 has not been tried again with an
  invariant or a new test since its waiver was written.
- The training unit's bound checker (`rtl/sva/chw_train_checker.sv`) stops
  Verilator 5.052 with an internal error, so the coverage builds leave it out
  (`dv/coverage/dropped_files.txt`) and its assertions run only in the
  simulator of `make test`.
- No top-level run has been shortened to save CI time.
- The synthesis lint warns that one read in the FIFO can index past its end;
  the index cannot reach that value, but the storage is not padded.
- A partial write to memory that was never written and not filled answers
  SLVERR when the old word is uncorrectable, which is most of the time for
  random power-up content; software must enable the initialization fill or
  write whole 32 B bursts first.
- The register block's read data on a write returns the old value of the
  register.
- Later work of the requirements is not started: the IEEE 1500 port master,
  CA-parity command replay, duty-cycle adjust, per-port QoS and drift
  tracking.
