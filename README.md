# Chippewa-HBMC

Chippewa-HBMC is an HBM3 memory controller subsystem in SystemVerilog. It
serves up to four HBM3 channels of two 32-bit pseudo channels (PCs) through a
1:3 PHY interface at 480 MHz in ASAP7, with one 512-bit AXI4 port per PC and one
APB4 register port.

This is release 1.3, on revision 659ab16 of the RTL. Every feature of the
requirements is built. Against release 1.2, an aged read and an aged write
now take turns at the pick and at the ACT, the issue window bounds how often
a line can be passed, and a deskew window waits until the queue has served
the requests to bank 0 that the last hold kept back. The units whose files
changed and the whole small build were laid out again on this RTL, met both
corners and were proved equal to it, and the synthesized small build passes
the gate-level tests. The known issues below list the targets that are
missed, among them the large build's clock. None of them is a data
corruption, and none is a hang while the device and the PHY work within
their rules (row Z5 of the design review needs a PHY fault).

Each AXI burst is split into line requests, one per beat, queued per PC and
scheduled first-ready first-come onto the row and column slots that the two PCs
of a channel share, and read data returns through a reorder buffer. Refresh,
refresh management, reconfiguration, training and power states send their
commands through the same slot packer, so every command on the pins passes one
legality check. The data paths of each PC add and check host ECC, DBI and DPAR.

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

Every feature below works in both builds. The last column names a top-level
test of `tb_hbmc` that checks it, with the channel model judging every command
and the reference model every response in all of them. A test name ending in
`*` stands for its `_large` and `_small` runs.

| feature | unit | top-level test |
| --- | --- | --- |
| AXI4 slave per PC: INCR, WRAP and FIXED bursts, narrow sizes and strobes, W ahead of or behind AW, one line request per beat, so a burst of whole 64 B beats is one request per line and each beat of a narrow or FIXED burst is a request of its own | `chw_axi_port` (`chw_axi_wr`, `chw_axi_rd_split`, `chw_axi_burst_split`) | `top_random_*`, `top_ordering_*` |
| Whole read bursts in order per ID through a reorder buffer of one row per queue entry | `chw_axi_rd`, `chw_axi_id_chain` | `top_random_*`, `top_stream_rl16_*` |
| Read-after-write to one address and merged write-after-write, and the requests of one line performed in insertion order | `chw_txq` (`chw_txq_wrq`, `chw_txq_rdq`, `chw_txq_window`), `chw_axi_wbuf` | `top_ordering_*`, `top_line_order_*` |
| Partial writes by read-modify-write that never store poison, and an optional fill of the configured capacity at initialization | `chw_txq`, `chw_axi_wbuf`, `chw_recfg_lane` | `top_rmw_fill_*`, `top_rmw_nofill_*`, `top_poison_partial_*` |
| Exclusive monitor of eight reservations, ordered at insertion into the queue | `chw_excl_monitor` | `top_exclusive_*` |
| DECERR beyond the configured capacity and on the reserved training row | `chw_addr_map`, `chw_axi_port` | `top_random_*`, `top_apb_*`, `top_train_reserved_row_*` |
| FR-FCFS pick in two registered stages with an age cap, bank-group-aware row hits, open page with auto-precharge on a known conflict, the oldest aged request of a queue picked within the specification's bound whatever the window's cadence, and aged reads and aged writes taking turns beside a steady stream of the other kind | `chw_txq` (`chw_txq_offer`, `chw_txq_page`, `chw_txq_window`, `chw_txq_pick`) | `sched_storm_*`, `sched_mix_*`, `sched_starve_*`, `top_pickq_hits_*`, `top_review_ap_hit_*`, `aged_pick_*`, `top_aged_*` |
| Legal commands: truth-table pin encoding, ACT over 1.5 CK with nothing inside it, row commands other than PRE on rising edges, Table 32 pairings, APAR on every half-slot | `chw_slot_pack` (`chw_row_place`, `chw_col_place`, `chw_cmd_encode`) | every top-level test; `top_grant_spill_*`, `top_points_rfm_pairs_small` |
| Timers in half-CK units with the rounding of tRAS, tRTP, tWR and tRP, a rolling tFAW window, tRREFD across PCs | `chw_bank_timer`, `chw_chan_timer`, `chw_cmd_timer_table` | `top_timing_tras_trp_*`, `top_timing_twr_trp_*`, `top_timing_tfaw_*` |
| Auto-precharge starting RTP after RD, or WL+2+WR after WR | `chw_bank_timer` | `top_grant_ap_reopen_*` |
| Programmable timing sets | `chw_csr`, `chw_cmd_timer_table` | `sched_slow_set1_*` to `sched_slow_set4_*` |
| REFab and REFpb per SID, switchable mid-round, at most 8 postponed and 9 in a rolling tREFI, every bank once per REFpb round, a round reset by REFab, live tREFI changes, REFpb rounds only above the round limit of the live timing set and REFab refresh below it, requests served at every tREFI from the least one up in both modes | `chw_refresh` (`chw_refresh_pc`, `chw_refresh_mode`, `chw_refresh_ledger`) | `top_refresh_modes_*`, `top_refresh_debt_*`, `sched_refresh_*`, `top_refi_change_*`, `top_refi_least_*`, `top_refpb_least_*`, `top_probe_*` |
| RAA counter per bank, ACT held at RAAMMT, RFM only where Table 37 says the device recognizes it, all four ARFM levels | `chw_refresh_raa`, `chw_refresh_pc` | `top_raa_rfm_*`, `top_grant_raammt_*`, `top_arfm_change_large` |
| RAA relief by REFab on a device that ignores RFM, closing no row before its first column command | `chw_refresh_pc`, `chw_txq` | `top_relief_norfm_*`, `top_grant_raammt_norfm_rows_*`, `top_relief_batch_*` |
| Initialization after the programmed power-up wait | `chw_recfg_lane` | `top_init_*`, `top_pwr_up_wait_*` |
| Live timing and MR updates: quiesce, tRDMRS, tMRD and tMOD, one-cycle commit of the shadow set copied at the request, RL and WL switched at the commit and checked against the data paths' range, APAR kept valid through tMOD of a parity-enable MRS | `chw_recfg_lane`, `chw_csr` | `top_mrs_saturated_*`, `top_grant_commit_*`, `top_points_mrs_small`, `top_pwr_down_parity_*` |
| ARFM level change once RAA is zero everywhere, the same level on every channel, and a request during a change kept for the next | `chw_recfg_arfm` | `top_arfm_change_large`, `top_arfm_retarget_*` |
| Host ECC RS(34,32) over the 32 DQ and 2 ECC pins, correcting any single failed pin and returning uncorrectable data poisoned per 32 B burst, switched on or off per channel by an update | `chw_wdp`, `chw_rdp` (`chw_rs_encode`, `chw_rs_decode`), `chw_axi_rd` | `top_ecc_pins_*`, `top_ecc_off_*`, `top_poison_partial_*`, `top_burst_poison_*`, `top_ecc_update_*`, `top_ecc_count_*` |
| Write DBIac with its own state, and read DBI decode that follows the device's state resets (MRS, write-to-read turnaround, SRX, RESET_n) | `chw_wdp`, `chw_rdp` | `top_turnaround_*`, `top_dbi_srx_*`, `top_points_dbi_reset_small`, `top_dbi_train_*` |
| DPAR generated on writes and checked on reads, DERR logged | `chw_wdp`, `chw_rdp`, `chw_csr` | `top_dpar_dbi_*`, `top_points_dpar_write_small` |
| APB4 registers with one wait state, shadow timing set, MR shadows, error counters and logs, sticky status with enables and one interrupt, C header `sw/chw_hbmc_regs.h` | `chw_csr` | `top_apb_*`, `top_dpar_dbi_*`, `top_review_apb_release_*` |
| WDQS-to-CK alignment per PC from start codes on either side of the edge, only REF, RFM, NOPs and MRS in the mode, an even WDQS pulse count | `chw_train` (`chw_train_wdqs`) | `top_train_wdqs_*`, `top_train_wdqs_start_*`, `top_train_wdqs_fail_*` |
| Deskew of groups T0 to T5 on a reserved row, with read and write DBI on or off, on request, at initialization and periodically in bounded windows under traffic, each window and gap keeping the setting it started with | `chw_train` (`chw_train_sweep`, `chw_train_window`, `chw_train_compare`) | `top_train_deskew_groups_*`, `top_train_deskew_example_*`, `top_train_deskew_periodic_*`, `top_train_at_init_*`, `checker_window_length_small`, `checker_window_gap_small`, `deskew_bank0_*` |
| Power-down and self-refresh, with parity-valid NOPs through tXP and tXS, and no training started during an entry | `chw_pwr`, `chw_train` | `top_pwr_down_*`, `top_pwr_sr_idle_parity_*`, `top_pwr_self_refresh_*`, `checker_power_pd_small`, `checker_power_sr_small` |
| Refresh debt carried across self-refresh, RAA cleared after a stay of tRAASRF, refresh owed in power-down paid in one wake | `chw_refresh_pc`, `chw_pwr` | `top_pwr_self_refresh_*`, `top_pwr_raasrf_edge_*`, `top_refresh_wake_*` |
| No port accepts a transfer in reset, and every port accepts from the first cycle the interface allows after it | every unit, `chw_reset_sync` | `top_reset_*`, `top_reset_edges_*`, `top_reset_first_edge_*` |
| Address map by register-selected bits with an XOR bank hash | `chw_addr_map`, `chw_csr_map_check` | `top_map_hash_*`, `top_map_check_back_to_back_*` |
| Read/write batches switched on the watermarks (the stop at WR_LOW overshoots, see the known issues) | `chw_txq` | `top_batch_hold_small` |
| INCR bursts of 65 to 256 beats | `chw_axi_burst_split`, `chw_axi_rd_split` | `top_long_burst_small` |
| SEV codes and CA parity errors (AERR) logged with counts, last entry and interrupt status | `chw_rdp`, `chw_csr` | `top_error_log_small` |
| Programmable bank-group bits, with tCCDL and tWTRL on the selected groups | `chw_bank_timer`, `chw_csr` | `top_bank_group_small` |

## Running

| command | what it does |
| --- | --- |
| `make test` | every unit and top-level test in `dv/lists/*.list`; `make test TESTS=regex` runs a subset by name |
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | the synthesis tool's lint of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` for the units in `dv/mutants/enabled.txt`, each against its test |
| `make formal` | every SymbiYosys task of `dv/formal`, with its depth or unbounded proof; a task that fails, stays undecided or runs past its limit fails the target |
| `make coverage` | line and branch coverage of `rtl/` under Verilator over the coverage list `dv/coverage/tests.txt`, against 90%, and the test plan's cover points counted from the logs of `make test`; see `doc/verification.rst` |
| `make model` | the Murphi ordering models (needs the Debian package rumur), outside CI |
| `make synth` | synthesis of both builds at the ASAP7 slow corner; `make synth-units` per unit |
| `make pnr` | layout of each unit at the small build's parameters and, for the units whose parameters differ, at the large build's, at both corners, equivalence of each routed netlist, and the gate-level tests (`make pnr-UNIT`, `make pnr-large-UNIT`, `make gatelevel`); `make pnr-small-build` lays out the whole small build; outside CI, see `doc/verification.rst` |

CI runs `.ci/run`, which installs what it needs and runs lint, test,
coverage, elab, formal and mutants side by side in one job slot per core,
printing each step's wall and processor time and the processor time of the
whole run. The tools behind these targets and their versions are in
`tools/README.rst`.

## Measured results

The final RTL revision is 659ab16. Each row gives the revision its figure
was taken on and the make target that measured it, and the top-level tests
print their figures in their logs under `build/test/`. The RTL of 659ab16
differs from a51d5ce (release 1.2) only in the queue (the turns between aged
reads and aged writes, the window's pass counts and the marks of requests to
bank 0) and in the training unit (a window waits for those marks), so the
figures of other units taken on a51d5ce, 5873388 and 963fe0f, whose
synthesized files are those of a51d5ce, still stand for them. The RTL of
a51d5ce differs from 8cce741 in refresh, in the queue's column offer and in
the AXI read side's address map, and that of 8cce741 from c85accb in the
queue's line order, the refresh spare time, per-burst poison and the training
and power entry rules.

| figure | target | measured | by | revision |
| --- | --- | --- | --- | --- |
| sequential 64 B reads, both PCs, REFpb on | at least 90% of peak data-bus use | 95.7% to 96.3% per port (large build), 94.8% and 94.4% (small), every read compared | `make test TESTS=top_perf_sequential` | 0e42f12 (`.ci/run`, RTL of 659ab16) |
| random 64 B reads to random rows | at least 90% of the activate-limited bound, 0.16 lines per CK per PC with the standard set | 92.9% to 94.8% per port (large, seed 1), 92.6% to 94.2% (large, seed 2), 90.4% and 89.9% (small, seed 1, a known failure), 90.6% and 91.1% (small, seed 2), every read compared | `make test TESTS=top_perf_random` | 0e42f12 (`.ci/run`, RTL of 659ab16) |
| idle page-hit read, AR handshake to first R beat | at most ceil(RL/3)+12 cycles | 17 of 18 at RL 16, 13 of 14 at RL 4, 32 of 33 at RL 63 (both builds) | `make test TESTS=sched_latency` | 8cce741 (`.ci/run`), 05ebae8 |
| MRS-only change, every port saturated, RL 16, tCK 0.7 ns set | command-bus stall at most 60 cycles, nothing lost | 25 cycles (large), 18 cycles (small), no transaction lost | `make test TESTS=top_mrs_saturated` | 8cce741 (`.ci/run`) |
| clock, whole builds | 480 MHz (2083 ps) at the ASAP7 slow corner | small build (495,264 cells) met with 16 ps to spare by the synthesis estimate of the layout; large build (3,940,792 cells) missed by 24 ps (74 ps on release 1.2, 72 ps on release 1.0, see the known issues) | synthesis of `make gatelevel` (small), `make synth` (large) | 1435abf (RTL of 659ab16) for both; f5fc6ad for release 1.0 |
| clock, units alone | as above | every unit meets at the large build's parameters where those differ but `chw_slot_pack`, which misses by 27 ps alone (see the known issues); see the synthesis table of `doc/verification.rst` | `make synth-units` | 963fe0f |
| layout of every unit, both corners | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC at 2083 ps, minimum and maximum delays on all ports | all 10 units at the small build's parameters and the 8 whose parameters differ at the large build's met; least WC setup slack 37.3 ps (`chw_slot_pack`, large), least BC hold slack 7.7 ps (`chw_train`); see the layout table of `doc/verification.rst` | `make pnr-units`, `make pnr-large` | `chw_txq` 1435abf, `chw_train` c006796, `chw_slot_pack` (small) f54975f, the others 5873388, each with the files of its unit in 659ab16 |
| layout of the whole small build, both corners | as above | met: 495,264 cells after synthesis, 602,565 after layout, WC setup 27.4 ps, BC hold 1.7 ps, no DRC violation, every net routed | `make pnr-small-build` | 1435abf |
| equivalence of each routed netlist with its RTL | proved | all 18 unit netlists and the whole small build proved (where a reference holds an x, as in `chw_recfg`, the netlist may hold any value there); the whole small build with the checker's glitch check off (see the known issues) | `make pnr-units`, `make pnr-large`, `make pnr-small-build` | as the layouts; whole small build 1435abf |
| gate level, synthesized small build | one top-level test passes with the macro models, and every control output is known after reset from X | `random` and `tb_xstart` pass | `make gatelevel` | 1435abf |
| back-to-back row hits on one PC | the specification's RD in every column slot the PC owns outside refresh, checked at 90% | 96.5% (large), 94.1% (small) | `make test TESTS=top_pickq_hits` | 8cce741 (`.ci/run`), 05ebae8 |
| read wait behind a row-hit stream under urgent REFpb | the specification's bound (1,070 cycles large, 453 small, AR to last beat, standard set, AGE_CAP 64) | 530 and 375 cycles (large, seeds 1 and 2), 115 and 114 (small, seeds 1 and 2); the test checks the tighter 813 and 386 | `make test TESTS=sched_starve_refpb` | 8cce741 (`.ci/run`) |
| RAA relief without RFM, RAADEC 1 | the specification's rule that every row opened for a request is read before a relief closes it | RAAMMT 4: 27 of 27 rows read, 0.78 REFab per used ACT (both builds); RAAMMT 255: every row opened after the first relief read (15 of 15, and 12 of 12 in REFpb mode in the large build), 1.0 REFab per used ACT, worst read wait 3,349 cycles in REFab mode (both builds), 3,035 (small) and 3,714 (large) in REFpb mode; a read held by a write batch during a relief served in 83 cycles | `make test TESTS='top_grant_raammt_norfm_rows\|top_relief'` | 05ebae8 |
| power-down share of an idle channel, standard set | the specification's aim of 80% or more in REFab and REFpb mode | 95% in both modes and both builds | `make test TESTS=top_pwr_down_share` | 8cce741 (`.ci/run`), 05ebae8 |
| read latency from power-down and self-refresh, AR handshake to first R beat, RL 16 | bounded, with the bound stated in the specification | 30 cycles from power-down, 146 for a read that arrives with a refresh wake at URGENT 8 (both modes), 154 from self-refresh (tXS 382 CK), both builds | `make test TESTS='top_pwr_down_\|top_pwr_self_refresh\|top_refresh_wake'` | 05ebae8 |
| ordering and grant-stage models | no error | 11,553, 85 and 146 states, no error | `make model` | 05ebae8 |
| proofs at small sizes | refresh and slot-packing invariants, each bounded proof at its stated depth | 22 tasks pass, each bounded at its stated depth, unbounded by PDR or a cover task (`dv/formal/*/README.rst`) | `make formal` | 0e42f12 (run alone after `.ci/run`) |
| one-line faults of `dv/mutants/mutants.tsv` | each killed, proved equivalent or one of at most two waivers | 48 rows run: 42 killed, 4 proved equivalent by eqy, 2 waived (rows 8, 26); row 27 left the table with its line | `make mutants` | 0e42f12 (`.ci/run`) |
| line and branch coverage of `rtl/` | at least 90% each | 99.7% of lines (5,017 of 5,030) and 99.2% of branches (3,951 of 3,982) over the 38 runs of the coverage list, all passed under Verilator | `make coverage` | 0e42f12 (run alone after `.ci/run`) |
| test plan's cover points | each hit at least once, or listed with a reason | 170 of 179 hit in the logs of a whole test step, 9 listed with reasons | `make coverage` | 0e42f12 (`.ci/run` test logs) |
| CI run on 8 cores | aimed at 30 minutes, at most 35, and about 12,000 s of processor time | test, mutants, lint and elab passed in 44 minutes (2,622 s), with layouts beside the run for most of it; the test step took 12,151 s of processor time (747 tests: 739 passed, 8 known failures); coverage and formal failed for want of disk space and passed when run again alone (see the known issues) | `.ci/run`, `make coverage`, `make formal` | 0e42f12 |

## Known issues

Each line is a check that is unmet, a test that fails, or a weakness found by
a test, a probe, or a review of the design or of its tests.

- The large build misses 480 MHz at the slow corner by 24 ps by the synthesis
  estimate of the layout on 1435abf, whose synthesized RTL is that of the
  final revision (3,940,792 cells, 11.1 GB, `make synth`), against 74 ps on
  release 1.2 and 72 ps on release 1.0 (f5fc6ad). By the timing of the whole
  design the latest path runs in the AXI write side, from
  `u_axi_port.u_wr.row_waiters_q` into its ID chain's `tail_q`. The worst
  path of the estimate's own list runs through the queue's issue window
  (`u_window.cand_q` to `u_window.cand_q`, -1.4 ps), and the next ones meet.
  The synthesis calls a miss of 1.2% within the 3% by which layouts part from
  its estimate. The estimate is fragile: a change of the refresh unit alone,
  which was on none of the latest paths, once moved it from 74 ps to 135 ps,
  and why was not traced (see Synthesis in `doc/verification.rst`). Each unit
  alone meets at the large build's parameters in its layout.
- `chw_slot_pack` alone misses 480 MHz by 27 ps in its own synthesis
  (`make synth-units`, on 963fe0f, path `recfg_pack_row_cand` to
  `pack_train_row_grant`) with the wire figures of this release, while its
  layouts meet at both builds' parameters.
- The proof that the whole small build's routed netlist equals its RTL
  runs with the checker's glitch check off, because the checker relates the
  reset synchronizer's register, which drives every clear at the top, only
  without it. So it does not show that no pulse reaches a clear. The reset
  tree is built of buffers and inverters behind that register, and its
  recovery and removal are timed at both corners. Every unit is proved with
  the check on.
- The unit layouts of the grant sources (`chw_txq`, `chw_refresh`,
  `chw_recfg`, `chw_train`, `chw_pwr`) take the grant inputs at the common
  800 ps input budget, while the specification's table of combinational
  crossings has the grants arrive by 1300 ps, so their paths from a grant to
  a register are not timed at the specification's budget.
- The slot packer's register-fed candidate inputs take a maximum input delay
  of 0 ps, and the glue inputs 80 ps, with a flop as driving cell, but the
  router's timer counts only the load-dependent part of the driving cell's
  delay, so the clock-to-Q of that flop (about 61 to 69 ps at WC) is left
  out of their setup checks. The layouts of `chw_slot_pack` have 78.6 ps
  (register-fed) and 72.9 ps (glue) of WC setup slack on paths from these
  inputs at the large build's parameters, and 143.9 and 124.7 ps at the
  small build's, so counting the clock-to-Q would leave about 10 and 4 ps
  in the large one. The constraints were not changed.
- During the layout steps the port clock has one latency over both corners,
  from the fast tree's earliest arrival to the slow tree's latest, so the
  repairs see the outputs worse than they are. Only the sign-off times each
  corner at its own tree.
- CI misses its processor-time aim. The rehearsal of `.ci/run` on 0e42f12
  ran beside the layouts of this release and took 44 minutes on eight cores.
  Its test step passed in 12,151 s of processor time for 747 tests, mutants
  in 592 s, lint in 201 s and elab in 6 s. Coverage and formal failed there
  because the layouts had filled the disk (no space left for the compiler's
  files), and both were run again alone on the same clone afterwards. With
  the coverage and formal figures of the earlier rehearsal on f5873d8 (2,226
  s and 1,560 s) the whole run comes to about 16,700 s against about 12,000
  s, so a machine with two cores would need over two hours. The CI service's
  own run of fd4e0c6 took 2,553 s, above the 35-minute limit. Most of a
  large-build test's time goes to the controller and its bound checkers (an
  idle large build took 8.6 ms of processor time per cycle with the checkers
  and 3.4 ms without) and to the simulator's compile of the code a run
  reaches. Tests of one build and test name run in families on one cache,
  which cut the follow-up runs of the large build by a quarter to a half in
  paired runs. The simulator's batch mode needs a testbench built on its own
  library, and its compiled two-state mode fell back to a slow form for this
  testbench, so neither is used.
- `sched_conflict_refpb_refi_large` fails (marked xfail). It runs a read
  that conflicts with a row-hit stream in REFpb mode at tREFI 1,500 CK in the
  large build, looks for W_REFI and for a REFpb to every bank of the stream.
  That tREFI is below the large build's round limit F (2,880 CK with the
  standard set), where REFpb mode refreshes by REFab, so no REFpb goes out,
  and the specification's bound is the progress bound
  AGE_CAP + 2Q x ceil(2 x tREFI / 3) (128,064 cycles), because W_REFI is not
  defined where 3R reaches tREFI. The test was not brought to the new rule.
  Its worst wait on the final RTL is 190 cycles.
  W_REFI also leaves out a SID that owes more than the urgency level when a
  wait begins, which a training window or an update that delays refresh can
  cause, and the queue checker still counts such waits.
- The channel models start their tREFI count at the first STATUS read that
  shows INIT_DONE after a reset, because the testbench cannot see the cycle in
  which refresh is enabled (the interface gives it from the grant of the last
  MRS of the initialization). The models therefore lag the controller by up
  to that gap, and their postponement check is lenient by as much.
- Requests progress at every tREFI of at least the REFab latency (536 CK
  with the standard set), in REFab mode and in REFpb mode at or below the
  round limit F, only because an all-bank hold spares an unused row for
  max(tRCDRD, tRCDWR) + 24 CK. The 24 CK margin is reasoned, not
  derived: a request that is not picked within it (behind a full window at a
  long tCCDL, or waiting for a write batch) loses its row unused. The stated
  longest wait at that tREFI assumes the queue serves aged lines oldest
  first, and is loose (22,976 cycles in the small build). The refresh proofs
  check the spare rule only in REFab mode, with no column commands and a
  margin scaled to 3 CK.
- `checker_starve_refpb_large` fails (marked xfail) for the same reason. It
  runs a row-hit stream with a 4-line conflicting read every 300 cycles in
  REFpb mode at tREFI 1,500 CK in the large build and checks W_REFI, which is
  not defined there (R = 873 cycles, 3R above tREFI). The queue checker is
  silent there, and on the final RTL the reads wait up to 338 cycles from AR
  to the last beat. `checker_starve_refpb_small` checks the same stimulus against
  W_REFI.
- The `checker_timing_*` runs check their random traffic only through the
  queue checker, the channel model and the reference model. The testbench
  compares single reads after the traffic with the wait bound, because write
  batches and the other queue's work are outside it. The timing sets keep
  tRRD at 8 CK or less and, but for the `rc` shape, tRC within 10 CK of
  tRAS plus tRP.
- `top_pickq_pre_train_*` fail (marked xfail). When a read of another row of
  bank 0 waits out a deskew window, a queue PRE to bank 0 follows the
  window's own closing PREpb by 3 CK. It is legal but costs a row half-slot.
- In the large build, a run of more than 10 map check requests as close as
  APB allows can leave a request without a report of its own on a port,
  because each port counts at most 7 waiting requests, as the register
  document states. At the top level `top_map_check_back_to_back_*` sends runs
  of up to three, and the register bench runs of 2, 10 and 16.
- `top_perf_random_small` fails (marked xfail). On the final RTL port 1
  reaches 89.9% of the activate bound against the 90% target on seed 1 (port
  0 90.4%), while seed 2 (`top_perf_random_s2_small`) passes at 90.6% and
  91.1%. On 8cce741 seed 1 gave just under 90% (printed 90.0%) and 91.9%,
  and seed 2 88.0% and 89.9%. On 1f82f84 (RTL of c85accb)
  they gave 89.5% and 91.7%, and 87.6% and 89.6%, and on revision 0bad4ae,
  with the RTL of 05ebae8 and an earlier testbench, 91.9% and 90.3%, and
  90.1% and 90.9%. What
  moved the figure was not traced, and the small build has no margin on
  this target. With the
  two-stage pick a request waits a cycle longer from insert to pick and P1
  ranks the ACT offers by a readiness copy a cycle old, while 32
  reorder-buffer rows per port bound the reads in flight. The one-stage pick
  gave 90.5% and 93.0% on this seed. Three rebalancings were tried: an ACT
  offer straight from the insert cost sequential reads, P1 ranking by the
  current readiness puts a 64-to-1 bank select per entry in front of the age
  matrix, and an ACT readiness a cycle longer in the bank timer reached
  exactly 90.0% but broke a bank-timer assertion. The large build keeps
  92.1% to 94.8% on both seeds. With the issue window's register pass limit
  at two this test passed (90.4% and 90.2%), but the data-bus use after a
  wake in `top_wake_stream_refpb_small` fell to 89.2% against 90%, so the
  limit is three.
- On a device that ignores RFM at RAADEC 1, a hammered bank gets one used
  ACT per relief REFab, and `top_relief_norfm_*` measure a worst read wait
  of up to 3,714 cycles from AR to first beat at RAAMMT 255 (design review,
  row V2). The specification's bound W_RAA holds.
- An ARFM level change on a device that ignores RFM drains RAA with REF
  within the refresh limits while every channel is quiesced, which takes up
  to about RAA / RAADEC tREFI (about 0.93 ms from RAA 255 at RAADEC 1;
  design review, row V4).
- A relief without RFM that starts in the first cycle of a deskew window can
  hold bank 0 until the window's limit, so that window aborts (design review,
  row V7). A write batch that holds back a marked read delays its relief up
  to the age cap (row V1), which `top_relief_batch_*` drives; the queue
  checker's wait counts do not cover that case.
- The relief rule (no row closed before its first column command) is checked
  in simulation only, by the refresh checker and `top_relief_norfm_*`,
  because the refresh proofs drive no column commands. With RFM in the large
  build a probe run outside the test lists saw one of 75 ACTs closed unused,
  whose cause was not looked into.
- The slot packer's training row grant takes its bank's masks through the
  64-to-1 bank select as before. Synthesis showed the late path in the AND of
  every bank's idle mask instead, which is now registered a cycle ahead, and
  the grant meets by 5.5 ps at two SID bits (2.7 ps for speed).
- The refresh limits are guaranteed only for a tREFI of at least the REFab
  latency that the specification gives (536 CK with the standard set) and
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
- An idle page-hit read inserted in the cycle after its bank's idle-close
  PRE choice is registered is served as a closed-bank read and misses
  ceil(RL/3)+12, because the insert-to-pick bypass now yields to registered
  PRE choices. The window in which this happens grew from one insert cycle
  to two (design review, row W1); `top_pickq_collide_idle_*` drives the case
  but checks rows and data, not latency.
- The controller has no tPPD timer. The HBM3 operations chapter lets two
  precharges go in one CK subject to tPPD and gives no value, so a device
  whose tPPD is longer than half a CK is not supported.
- The testbench sees the commit of an update only as UPDATE_BUSY low in a
  STATUS read, so the channel models accept either ECC mode on writes
  commanded between the UPDATE request and that read. A controller that
  changed the mode at the request instead of the commit would pass, and
  `top_ecc_update_*` commanded no write in the new mode inside that window.
- The read capture frames bursts by counting valid lanes, so a valid lane
  dropped or added by the PHY shifts the framing for good, and a dropped
  burst can hold reconfiguration (design review, row Z5). The channel model
  cannot inject such a fault.
- After a training read the DBI check of the first UI of the next host read
  is skipped, because the read DBI mirror is unknown there, so a real DBI
  fault on that one UI is not logged.
- The coverage list (34 runs) was chosen from the counts of an earlier list
  of 109 runs, so RTL added later can need the list revised if its figure
  falls.
- `top_batch_stop_small` fails (marked xfail). A write batch started at
  WR_HIGH runs 4 to 5 lines past WR_LOW while reads are eligible: with
  WR_HIGH 16, WR_LOW 4 and 20 write lines queued, 40 WR go before the next
  read where the specification's rule gives 32 (34 and 32 against 24 at
  WR_LOW 8). The overshoot is about the depth of the issue window.
  `top_batch_hold_small` shows that writes are held below WR_HIGH.
- Across channels, the ARFM change's wait for RAA to reach zero everywhere is
  checked only by an assertion on the refresh units' own zero flags
  (`chw_recfg_arfm_checker`). Each channel model checks its own RAA at its
  MR8 write, so `top_arfm_change_large` would not see an MR8 that goes out
  while another channel's RAA is wrongly flagged zero.
- A test that moves the eyes while posted writes are still on their way
  fails at the channel model's off-eye write check, but only in a run whose
  timing lets a write arrive after the move. The training tests of
  `test_train.svh` were read for that race only where they set eyes or
  codes, so a race that no run hits yet can remain in them.
- The testbench's `wait_status` counts 18 cycles for each STATUS poll,
  which takes 19, so the time limits of the waits that use it are about 5%
  longer than they read.
- Requests of one line go through the queue and the issue window one at a
  time: a read of a line is picked no earlier than the cycle after the
  older read of its line, and it is offered to the command packer only once
  that read's last burst is granted. By reasoning, not measured, the beats
  of a narrow or FIXED read of one line therefore issue at about one per
  three cycles. The sequential and random 64 B throughput runs did not move.
- The line compare that keeps a pick of a line still in the issue window out
  of the candidate registers, and the read queue's compare for the bypass,
  sit on the path from the read insert port to the window's candidates. In
  synthesis of `chw_txq` alone that path went from 40 ps to 36 ps of slack,
  and in the large build's synthesis estimate the window's candidate paths
  are among the worst (see the first entry).
- The reference model checks the order of one line's reads against each
  other and that each read beat holds the line at one place in its write
  order, but not the place of a read against the writes inserted just before
  or after it. The testbench cannot see the insert cycles, so a read that
  races a write may return the old or the new line, also where the insert
  order would name one. Exclusive writes and writes that may answer SLVERR
  are never required of a read, and a byte value that two versions share
  widens the place a beat can have.
- Later work of the requirements is not started: the IEEE 1500 port master,
  CA-parity command replay, duty-cycle adjust, per-port QoS and drift
  tracking.
- The write-queue case of the oldest aged request passed over
  (`top_probe_one_s601_small`) is seen only by the queue checker's
  `a_write_starve_bound`, because writes are answered when queued and the
  testbench cannot see a write's wait at the ports.
- In the large build REFpb mode sends no REFpb below the round limit F of
  2,880 CK with the standard set, which takes in twice the refresh rate
  (about 2,786 CK), so there REFpb mode refreshes by REFab and holds every
  bank of the PC for each one. Above F the specification's wait bound,
  AGE_CAP + 2Q x W_REFI (401,856 cycles in the large build at 5,571 CK), is
  loose and rests on an argued step, one line per W_REFI while both queues
  hold requests.
- `sched_storm_age4_large` takes 2,118 cycles on the final RTL against 1,907
  before the column offer was kept while the window is full, and the cause
  was not traced. `sched_mix_s2_large` takes 9% fewer cycles.
- Of the tests added with the REFpb and pick mends, `top_refpb_least_standard_*`,
  the five kept `top_probe_s*` seeds and `txq_offer_cadence_q32` also pass on
  the RTL before the mends, so at the top level only the seven
  `top_refpb_least_*` runs of the two longer timing sets show the REFpb
  stall, and the probe seeds no longer draw the configurations they were kept
  for (see `doc/verification.rst`, Runs before and after the refresh and pick
  mends).
- The margin of the round limit F (`SPLIT_MARGIN_CK`, 64 x S + 31) is a
  parameter of three refresh modules with the same default, and the refresh
  proofs set it to 0, so they prove the REFpb and REFab choice at a limit
  below the specification's F.
- `refresh_round_limit_commit*` fail (marked xfail). For three cycles after a
  commit that changes tREFI or a term of the round limit F, the REFpb/REFab
  choice compares the new tREFI with the F still summed from the previous
  set, so a REFpb can be offered where neither set allows rounds (13 offers
  in 12 commits in the large build's unit test, 20 in the small one). The
  specification states this window, and one such REFpb costs at most
  tRFCpb, which the least tREFI covers. A mend that held REFab refresh for
  four cycles after such a commit passed these tests, but the large build's
  synthesis estimate then missed 480 MHz by 135 ps instead of 74 ps, on the
  queue's unchanged page-to-offer path, so it was not taken.
- The issue window lets a later line pass a waiting line up to three times,
  and a line in a candidate register three times, before it is served. The sixth
  term of the wait bound W (the drain of WINDOW_DEPTH lines) was not derived
  again for these passes. No run has failed the queue checker's
  `a_read_starve_bound`, which asserts W.
- `a_read_starve_bound` also leaves out the reopen of bank 0 after a deskew
  window's PREpb, which the specification adds to the wait of a request to
  bank 0 (ceil((tRP + tRCD) / 3), 14 cycles with the standard set). It has
  not fired in any run, but a run could fail it where the specification's
  bound holds.
- The periodic deskew tests (`top_train_deskew_periodic_*`) check each
  window against the specification's longest wait after a release, with one
  limit for the gaps inside a sweep and between sweeps, so inside a sweep
  the limit is DESKEW_INTERVAL looser than the specification's. With the
  large build's line bound of 4,142 cycles the specification guarantees only
  two windows in the tests' 12,000 cycles of traffic, so the count they check
  is weak. Under saturated traffic that includes bank 0 a DBI sweep of 65
  windows now takes all of that time, where it took half before windows
  waited for the queue's turn at bank 0.
- In the large build at tREFI 1,500 CK the specification's bound for a
  request to bank 0 beside deskew windows rests on the progress bound,
  128,064 cycles with the standard set, which would not have caught the
  43,040-cycle wait that `deskew_bank0_stream_large` was written for. The
  test checks a tighter limit derived from the same rule that counts only
  the lines queued ahead of the read.
