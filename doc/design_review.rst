Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
had only the requirements and the plan. They worked concrete cases through it
and reported faults they could show. A second set of cases came from a later
reading of the plan, and two more from the ordering model. Each row gives the
failing case, its severity, what the design does about it, and the test or run
that covers it. A test named here is in ``dv/lists``, and a ``.m`` file is a
Murphi model run by ``make model``. Where the covering test does not pass yet,
the row says so, and the case is also in the known-issues list of the README.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - W0 to line L is picked and its buffer row read; W1 to L merges into the same row and gets its B before W0's WR goes out, so W1 is lost. The same happens with an insert compare and a pick in one cycle, or a W beat that lags its AW.
     - high
     - Write lines are inserted with their W data. An entry closes to merging in the cycle it is picked, and the insert compare sees that pick; a later write gets a new dependent entry.
     - ``txq_merge_race_q64``, ``txq_merge_race_q32``; ``ordering_pipeline.m``; ``top_ordering_*``
   * - R2
     - PC0 REFpb at CK 30 and PC1 ACT at CK 31 pass a per-PC tRREFD; reads to two SIDs 2 CK apart break tCCDR.
     - high
     - tRREFD is a channel timer in the slot packer, checked across both PCs and for two candidates in one cycle; tCCDR is a per-PC timer.
     - ``cmd_rrefd``, ``cmd_model_rrefd``; the channel model checks both on every test
   * - R3
     - A row hit is picked for bank 3 in the same cycle as a PRE to bank 3 is granted; the read is then illegal, or waits forever and locks the bank. The same race exists with refresh precharge and auto-precharge.
     - high
     - No PRE, auto-precharge or refresh precharge to a bank with a window entry or a same-cycle pick; no pick for a bank whose precharge was granted in this or the previous cycle.
     - ``txq_interlock_q64``, ``txq_interlock_q32``
   * - R4
     - A write burst over 0x1000-0x13FF is accepted, then an exclusive read of 0x13C0 is inserted before the write's last line; the exclusive write then succeeds and overwrites bytes that were answered OKAY.
     - high
     - The exclusive monitor's order point is insertion into the queue, which is the memory order.
     - ``axi_r4_large``, ``axi_r4_small``; ``ordering_messages.m``; ``top_exclusive_*``
   * - R5
     - Two lines complete in one cycle and need two writes of the one-port ROB RAM; an RMW fill and a W beat need the write buffer in one cycle.
     - high
     - Lines are assembled in flops and pass a two-entry completion FIFO; fills take the write-buffer port ahead of W beats, with a queue for the beat. Overflow assertions on both.
     - ``rdp_capture_route*``; ``axi_random_*``; ``top_stream_rl16_*``, ``top_stream_rl17_*``, ``top_stream_rl18_*``
   * - R6
     - During an RL change a deskew window opens the reserved row at the MRS or inside tMOD; during an ARFM change a training ACT leaves RAA at 1 after the drain.
     - high
     - Reconfiguration and training exclude each other per channel, and an ARFM change on every channel; tMRD and tMOD are checked for every source.
     - ``recfg_train_race``; ``top_train_update_race_*``, ``top_train_arfm_race_*``
   * - R7
     - REFpb to banks 0 to 14 pays 15, a REFab pays 16 and resets the round, and after 10 tREFI the debt reads 8 while the device is 9 refreshes behind.
     - high
     - A REFpb pays only when it completes its SID's round; a REFab discards partial rounds.
     - ``refresh_refab_interrupt``, ``refresh_mode_switch``; the channel model's own ledger in every test
   * - R8
     - An RMW burst stored with a poison signature in its check symbols is miscorrected to OKAY by one failed pin in 33 of 255 error values.
     - high
     - Poison is never stored. An entry whose old data is uncorrectable and whose strobes are incomplete is not written, and its writes answer SLVERR.
     - ``axi_slverr_*``; ``ordering_messages.m``; ``top_poison_partial_*``
   * - R9
     - A line is never written; W1 writes bytes 0 to 15, W2 bytes 16 to 31 and merges; the RMW read is uncorrectable and the fully written burst is poisoned.
     - high
     - The outcome is taken from the final strobes: a fully written burst needs no fill. B waits until the entry is settled.
     - ``txq_rmw_q64``, ``txq_rmw_q32``; ``top_rmw_fill_*``, ``top_rmw_nofill_*``
   * - R10
     - Device bits RFM 0 and ARFM 1 at level 0: RFM is an RNOP, so an ARFM change that drains RAA with RFMab never ends, every channel stays quiesced and refresh debt passes 8.
     - high
     - The drain uses RFMab where the device recognizes RFM, and REF paying RAADEC otherwise; refresh keeps running; RAA is never reduced for an ignored RFM.
     - ``refresh_table37``, ``recfg_arfm``; ``top_raa_rfm_*``, ``top_arfm_change_large``
   * - R11
     - Closing the row after its last hit leaves nothing open when idle, so an idle page-hit read needs ACT and tRCD and misses the latency budget.
     - high
     - Open page: a row closes on a known conflict, a refresh or maintenance need, or an idle time-out; auto-precharge only on a known conflict.
     - ``txq_latency_*``, ``axi_latency_*``; ``top_latency_rl16_*``, ``top_latency_rl4_*``, ``top_latency_rl63_*``
   * - R12
     - With a bank-interleaved map every line needs its own ACT and tFAW caps use at 64%; with a column-low map the window fills with one bank group and tCCDL caps it at 50%.
     - high
     - Open page, a bank-group-aware pick, and a default map with the bank-group bits lowest.
     - ``cmd_throughput``; ``top_perf_sequential_*``
   * - R13
     - The plan claimed two ACT per cycle per channel; the falling edge after an ACT carries only RNOP or PRE, so 1.5 per cycle is the sustained figure.
     - medium
     - Figure corrected; no target needs more.
     - ``top_perf_random_*``, ``top_perf_random_s2_*``: 90.6% to 94.6% of the bound in both builds (specification, command pipeline)
   * - R14
     - With an adder in series after placement the grant loop is about 2.3 ns.
     - medium
     - The values a grant would set are summed ahead for every half-slot.
     - ``make synth``: the small build misses 480 MHz by 109 ps by the layout estimate, on a read data path. Before buffering, the column grant into the bank timers (-326 ps, mostly fan-out) and the queue's row pick (-95 ps) still fail (README, known issues)
   * - R15
     - An MRS-only change with four same-group writes just before the quiesce reaches the first ACT in about 47 cycles and the first RD in about 54, close to the 60-cycle limit.
     - medium
     - Every step goes out at its earliest legal half; refresh is held before the quiesce starts.
     - ``recfg_update``; ``top_mrs_saturated_*``

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Large build, REFpb mode: traffic keeps SID 3 busy while SIDs 0 to 2 are idle. Opportunistic rounds on the idle SIDs pay the whole PC's debt, refresh never turns urgent, and SID 3 is never refreshed. A device model with the same per-PC ledger sees nothing.
     - high
     - The debt is kept per SID, with the limits and the urgency threshold per SID; the channel model keeps its ledger per SID too.
     - ``refresh_busy_sid``; ``model_refresh_postponed``
   * - S2
     - Masters keep reading one open row, so the window always holds a hit for bank B. Urgent refresh of B blocks ACT, which B does not need, and the forced precharge is forbidden while the window holds B. The debt passes 8. An aged request to another row of B also waits.
     - high
     - New column picks to a bank stop as soon as urgent refresh needs it or an aged request needs another row there; the window drains and the bank is precharged.
     - ``txq_starvation_q64``, ``txq_starvation_q32``
   * - S3
     - WDQS-to-CK training is sweeping on channel 2 and an update is requested there. The update waits for training, and training waits for the update's sequencer to clear WDQS2CK. Channel 2 stays in the training mode and its traffic hangs.
     - high
     - MR8 writes of a running alignment are served ahead of a waiting update and are exempt from the exclusion; the update starts after WDQS2CK is cleared and tMOD has passed.
     - ``recfg_train_race``
   * - S4
     - The write eye of a group passes at codes 10 to 30 and the read eye at 24 to 50. Sweeping both codes together passes only at 24 to 30 and puts both codes at 27, three steps from an edge of each eye. Eyes that do not overlap fail training on a good link.
     - high
     - The read and write codes are swept one direction at a time, the other held at a passing code found first. The channel model has separate read and write eyes per group.
     - ``model_deskew``; ``train_eye_example``, ``top_train_deskew_example_*``
   * - S5
     - After power-up the DRAM holds random bits. About 87% of random 34-symbol words are uncorrectable, so most partial writes to never-written lines answer SLVERR and drop their data.
     - high
     - Initialization can fill the configured capacity with zero lines, which are valid codewords, before host requests are inserted, with a done status bit. The channel model starts from random storage.
     - ``axi_fill_*``, ``recfg_init``; ``top_rmw_fill_*``, ``top_rmw_nofill_*``

Review of the training and power plan
-------------------------------------

The training and power-state rules were reviewed in the same way before their
RTL was merged.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The alignment starts on the Late side of the false Late-to-Early transition. A noisy step there reads Early and the next Late, and the code locks about half a CK from the real edge with success reported.
     - high
     - A PC steps through Late codes until one reads Early and stops only at the first Late code after it, so it never stops on a Late-to-Early transition. A lone noisy step is outvoted by the DERR majority of the step.
     - ``train_wdqs_start``, ``train_wdqs_edge_noise``, ``train_wdqs_noise``; ``top_train_wdqs_fail_*``
   * - T2
     - STEP or COARSE of 0, or HIGH at 0xFF with an 8-bit code, never ends a sweep, so the channel stays quiesced.
     - high
     - A step of 0 counts as 1, and code sums carry past 255, so every sweep ends.
     - ``train_steps_zero``; ``top_train_zero_steps_*``
   * - T3
     - Training at initialization starts after the ports open, so queued host writes go out on untrained codes.
     - high
     - Reconfiguration keeps the ports closed and INIT_DONE low until the training at initialization has reported.
     - ``recfg_train_race``, ``train_requests``; ``top_train_at_init_*``
   * - T4
     - With DBIac on, patterns A and B put constant levels on the DQ pins and only the DBI pins toggle, so groups are centred on other groups' eyes.
     - high
     - The patterns change four or eight bits of each byte per UI, so under DBIac every DQ pin and every DBI pin toggles in every burst. A DBI direction that is on is swept in two passes (rows TR3 and TR4).
     - ``train_eye_example_rdbi``, ``train_eye_example_wdbi``, ``train_eye_example_dbi`` (the testbench checks the toggles of every training burst)
   * - T5
     - Sweep codes reach the PHY while the PC's last host write and read bursts are still on the pins, so the write is stored wrong and the read is poisoned.
     - high
     - Sweep codes are applied only when the PC's queue is empty and its write and read data paths are idle; the register codes return after the window's own bursts.
     - ``a_codes_after_idle`` in the training checker; ``top_train_deskew_periodic_*``
   * - T6
     - Every deskew sweep logs DERR events from off-eye writes and raises the interrupt.
     - medium
     - DERR of frames sent on sweep codes and during an alignment is masked before the register block.
     - ``train_dpar``; ``top_train_deskew_dpar_*``
   * - T7
     - The alignment rule read both as taking and as failing a first step that reads Late.
     - low
     - A first step that reads Late is passed over. A PC fails only when its next code would pass HIGH before it found an edge.
     - ``train_wdqs_start``; ``top_train_wdqs_fail_*``
   * - T8
     - One code with SETTLE and SAMPLES 0 stops WDQS after 6 pulses, below the chapter's 8.
     - low
     - WDQS runs at least three cycles (18 pulses).
     - ``train_wdqs``; ``top_train_wdqs_*``
   * - T9
     - WDQS_BUSY falls while late DERR samples are still in the PHY path, so they are logged.
     - low
     - WDQS_BUSY stays high for SETTLE cycles after the MR8 clear is acknowledged.
     - ``train_wdqs``
   * - T10
     - A window that reaches DESKEW_LENGTH with reads in flight runs past the limit.
     - low
     - The window stops issuing while its close-out still fits, so DESKEW_LENGTH is a strict bound; the checker asserts it.
     - ``train_limits``, ``train_limits_rl40``, ``train_limits_rl63``
   * - T11
     - ECC pins are compared while host ECC is off.
     - low
     - ECC pins are driven with the pattern and compared only with ECC on.
     - ``train_ecc_off``
   * - T12
     - The old code loaded for a failed group can undo a software write made during the sweep.
     - low
     - The registers document says the training load wins and software must not write the codes of a port while its sweep runs.
     - none (rule only)
   * - P1
     - A refresh candidate restarts the idle count, so a self-refresh idle time longer than tREFI is never reached.
     - medium
     - Refresh work delays an entry but does not restart the idle time.
     - ``pwr_entry_timing``; ``top_pwr_sr_idle_*``
   * - P2
     - SRE a few CK after a PREab or REFab breaks tRP or tRFC.
     - high
     - Already covered: the slot packer places PDE and SRE only with every bank idle and tRP and tRFC over; a channel checker asserts it.
     - ``a_entry_after_close`` in the power channel checker; the channel model
   * - P3
     - PDE shares its cycle with another source's command, which reaches a device already in power-down.
     - high
     - Already covered: power commands go alone and nothing else issues until the exit.
     - ``a_pwr_alone``, ``a_power_alone``, ``a_quiet_in_power``
   * - P4
     - tRAASRF counted in cycles from grant to grant can exceed the stay on the pins, so RAA is cleared while the device keeps its counts.
     - high
     - RAA is cleared only when 3 x (SRX grant cycle - SRE grant cycle) >= RAASRF x 1024 + 2 CK.
     - ``pwr_raa_boundary``; ``top_pwr_raasrf_edge_*``
   * - P5
     - An SR_EXIT during the entry or before SR_MIN is lost and the channel stays in self-refresh.
     - medium
     - SR_EXIT is kept pending until the SRX grant, and SR_ENTER until the SRE grant or a later SR_EXIT.
     - ``pwr_same_cycle``, ``pwr_random``
   * - X1
     - The deskew ACT to bank 0 is not blocked at RAAMMT.
     - high
     - The window's ACT waits while refresh blocks or holds bank 0.
     - ``train_raa``
   * - X2
     - The MRS that ends an alignment lands inside a running tRFCab.
     - high
     - Already covered: reconfiguration waits for refresh to be idle before an MR8 write, and the slot packer's MRS rule needs tRFC over.
     - the reconfiguration checker; ``top_train_wdqs_long_*``
   * - X3
     - An update and a deskew window start in one cycle, and training commands run between the MRS and the commit.
     - medium
     - Already covered: reconfiguration waits one settle cycle before leaving its blocked state.
     - ``a_quiesce_without_training``, ``a_window_start``; ``train_interlocks``; ``top_train_update_race_*``
   * - X4
     - A deskew window starts while its ACT is held off by RAAMMT or an all-bank tRFC, is aborted, and meets the same refresh in the next windows until the sweep is abandoned.
     - high
     - A window starts only when its ACT could issue, so bank 0 is below RAAMMT and the PC's all-bank tRFC is over.
     - ``a_window_start_act_ready``; ``train_refresh_block``; ``top_train_mix_*``

Later training changes
----------------------

Later changes to training were reviewed in the same way. The rows give the
cases found then and while the changes were tested.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR1
     - The window's next row and column candidates were decoded from its next state, which depends on both grants, so a grant from the slot packer ran through the state logic into the candidate registers.
     - medium
     - Both outcomes of each candidate are formed from registered state ahead of the grant, and the grant only selects between them.
     - every ``train_*`` test; ``a_row_held``, ``a_col_held``, ``a_row_withdrawn`` and ``a_col_withdrawn`` in the training checker
   * - TR2
     - LOW exactly on an Early-to-Late edge, or on the Late side of it: the first step reads Late and the alignment fails, although the range holds an edge.
     - high
     - The PC walks through half a CK of Late codes and half a CK of Early ones and stops at the next edge, one CK of codes above the one it started on. A range narrower than one CK of codes plus one STEP can still fail, which the specification states.
     - ``train_wdqs_start``, ``train_wdqs_start_small``
   * - TR3
     - Read DBI on, DBI0 samples late while the DQ pins of T0 to T2 are on their eyes. DBI0 inverts byte 0 after decode, so in one sweep over all groups T0 and T1 fail wherever T2's DBI pin fails and centre on the overlap of their eye with DBI0's.
     - high
     - With DBI on in a direction, T0, T1, T3 and T4 are swept first with T2 and T5 held at their pairs, then T2 and T5 alone.
     - ``train_dbi_pin``, ``train_dbi_pin_rdbi_small``
   * - TR4
     - Write DBI on and T2's write code off its eye: DBI0 received wrong stores byte 0 uninverted, and T0 and T1 fail with it. The same coupling in the coarse grid could make T2 wait for T0 and T1.
     - medium
     - T2 and T5 are judged on their own DQ pins only, which a wrong DBI sample of their bytes always reaches; the write sweep is split as in TR3.
     - ``train_eye_example_wdbi``, ``train_groups_dbi``, ``train_dbi_pin`` (DBI2 with a write eye of its own)
   * - TR5
     - Read DBI on, every group of a byte off its read eye: the channel model inverts DQ and DBI of the byte together, the decode undoes both, and the grid takes a pair off the read eye. A real late or early sample cannot cancel in this way.
     - medium
     - Verification only. The unit testbench receives every pin of an off-eye group low on reads, as the model already does for writes. Top-level tests with read DBI on need the same from the channel model.
     - ``train_eye_example_rdbi``, ``train_dbi_pin``

Ordering model
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - W1 fully writes line L and is picked; W2 partly writes L and gets a dependent entry. Its RMW read goes out before W1's WR and returns the old data, and W2's fill then overwrites bytes of W1 that W2 did not write.
     - high
     - An RMW read waits for the column commands of an older entry of the same line, like a host read.
     - ``ordering_messages.m``; ``txq_rmw_q64``, ``txq_rmw_q32``
   * - M2
     - A write entry is picked in its insert cycle (the read bypass applied to writes); the staging read of the write data path runs before the write buffer holds the beat.
     - high
     - A write entry is picked no earlier than the cycle its write-buffer row is written; the bypass serves reads only.
     - ``ordering_pipeline.m``

Scheduling on bank readiness
----------------------------

The queue first chose its row command and admitted requests to the issue window
without the bank timers, and random reads reached 44% of the activate-limited
bound. The change to readiness-driven scheduling was reviewed with the same
method. The rows give the cases found then and while the change was tested.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - An ACT to a bank in tRP, or a conflict PRE inside tRAS, is the PC's only row candidate and is kept until granted, so ACTs to ready banks wait and the row bus idles 75% of the cycles under random reads.
     - high
     - The bank timer registers per-bank ACT, PRE, RD and WR readiness and the PC's tRRD, tFAW and tRFC state; the queue offers only commands that will be legal in G and chooses again every cycle.
     - ``top_perf_random_*``, ``top_perf_random_s2_*``; ``a_pre_was_ready``, ``a_act_was_ready``
   * - D2
     - A request enters the four-slot window at its bank's ACT and holds a slot through tRCD, so the window is full of requests that cannot issue.
     - high
     - A request is picked only when its bank's column command will be legal by the time its burst is offered.
     - ``a_read_pick_ready``, ``a_write_pick_ready``; ``top_perf_random_*``
   * - D3
     - A request's copy of its bank's readiness is one cycle older than the bank timer's; a bank precharged in that cycle still reads ACT-ready.
     - high
     - A request's copy is cleared for the banks of our own granted commands, and a queue's best offer whose bank the broadcast shows changing sits out that cycle; every readiness bit is cleared in the cycle a grant changes its bank.
     - ``a_act_ready_holds``, ``a_pre_ready_holds``, ``a_rd_ready_holds``, ``a_wr_ready_holds``; every top-level test
   * - D4
     - The auto-precharge decision counts the request being issued as a hit of its own row, because the hit summary is a cycle old and the request is now granted in the cycle after its pick. Most rows then close by PRE, two row commands per line.
     - medium
     - The decision uses the summary of the current cycle. Under load a row that no queued request hits is closed by auto-precharge.
     - ``top_perf_random_*`` (PRE per cycle in the log)
   * - D5
     - An aged read and an aged write to two rows of one bank: each ACT is followed by the other's aged PRE before its request passes tRCD, and the two close each other's rows forever.
     - high
     - A bank opened for a queued request keeps its row until the first column command; the aged request's PRE and column stop wait for it.
     - ``top_random_small``
   * - D6
     - Large build, random reads over four SIDs: the two candidate registers hold lines of two SIDs most of the time, so bursts go 4 CK apart (tCCDR, tCCDL), the window stays full and reads reach 88% of the bound. Under load every request is aged, so the bank-group preference of the pick never applied.
     - medium
     - The pick prefers, also among aged requests, the SID being issued and a free bank group; a register beside a busy one loads only a partner of the same SID in another bank group.
     - ``top_perf_random_large``, ``top_perf_random_s2_large``
   * - D7
     - Urgent REFpb holds one bank at a time, so each bank's drain, PRE and tRP run one after another.
     - low
     - Up to four due banks of the SID are held together and the first to close is refreshed.
     - ``refresh_*``, ``top_refresh_*``
   * - D8
     - A read conflicts with a row-hit stream on its bank while REFpb is urgent on both PCs of the channel. Each urgent REFpb holds back the other row commands of its PC, tRREFD spans the channel and the urgent PC gets the row half-slots, so the read's ACT finds no slot through the rounds of both PCs. The read waited up to 592 cycles (large build) and the specification gave no bound.
     - medium
     - The specification bounds the wait of the oldest aged request by the urgent rounds of both PCs, one tRFCpb, closing and opening the bank, one tFAW and the pipeline (625 cycles at the standard set in the large build, 241 in the small one). The queue's checker asserts it; the line and burst limits follow from it.
     - ``a_read_starve_bound``, ``a_write_starve_bound``; ``sched_starve_refpb_*``
   * - D9
     - At 480 MHz the queue missed the clock by 225 ps in synthesis of the unit alone: the grant broadcast reached the age matrices through the eligibility of every entry, the RMW fill result reached most of the write queue's state, and the free-entry search fanned out into every insert path. This cycle's column and row grants reached the window's refill choice and the row candidate's class search.
     - medium
     - Grants of other sources are checked on the best offers only, and our own grants clear the readiness copies; the window and the row candidate work out their next state ahead and the grants select it; the free entry is chosen a cycle ahead; fill results and the scheduling fields are registered at the inputs.
     - ``make synth-units`` (chw_txq), which now meets the clock with 10 ps to spare by its layout estimate; ``txq_*``

Refresh in power-down and self-refresh
--------------------------------------

Postponing refresh in power-down, counting self-refresh in CK and taking the
grant out of the refresh and power-state picks were reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - REFpb mode, large build, idle channel: every tREFI each of the four SIDs of a PC owes a round, each owed SID wakes power-down, and the 128 REFpb of the channel spaced by tRREFD keep it awake (59.3% of the time in power-down, by ``top_pwr_residency_refpb_large`` run on the earlier design).
     - medium
     - In power-down refresh waits until a SID is urgent, and the debt carried out of power-down or self-refresh is paid with REFab whenever every bank of the PC is idle, in either mode.
     - ``refresh_power_down_catch_up*``; ``top_pwr_residency_*``
   * - Q2
     - SRE granted on half-slot 4 and SRX on half-slot 0, stays of a few cycles back to back: the controller's tREFI timer stops for whole cycles, the device runs 2 CK longer per stay, and after about 2,800 stays at the standard tREFI the device owes one more REFab than the controller counts.
     - high
     - The timer counts the CK outside self-refresh, adding 3 + e - x CK in the cycle after the SRX grant from the SRE and SRX halves of the grant broadcast.
     - ``refresh_self_refresh_stays*`` (fails with the correction removed); ``top_pwr_self_refresh_*``
   * - Q3
     - A read arrives in power-down while some debt is owed. The PDX is granted, and the catch-up picks a REFab before the read reaches its queue, so the read waits a whole tRFCab.
     - medium
     - The power-down level given to refresh stays up until the queue hold is released after tXP, when the read's request is queued and the PC is no longer idle.
     - ``top_pwr_down_*`` (read latency), ``pwr_*`` (``a_power_down_level``)
   * - Q4
     - The refresh candidate and the power command were chosen with this cycle's grant inside their priority logic, so the path from a candidate flop through the slot packer's grant ran on through the whole pick.
     - medium
     - Both units pick without the grant, and the grant only selects between that pick and no candidate (the refresh unit) or between the two possible next steps (the power unit).
     - every ``pwr_*``, ``refresh_*`` and ``top_pwr_*`` test; synthesis not rerun


Grant stage on registered masks
-------------------------------

The grant stage with registered expiry masks was reviewed from the
requirements and the specification alone, before its RTL was merged. Each
case was then driven at the top level by a directed test written from the
documents, with the channel model's timing checker as the judge. Where a row
says the case holds, the test found the RTL already doing what the plan's
text left out, and the text of the specification was not amended for it in
this revision.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - An update raises tRC from 69 to 72 CK. A queued ACT to a bank activated just before the update is granted in the first cycles after the commit, 69 CK after that bank's last ACT, because the bank's running timer was written with the old tRC.
     - high
     - An update that raises tRC or tFAW commits no earlier than the larger new value after its last PREab, which follows every earlier ACT (``chw_recfg_lane``). An update that raises neither commits as before, so the MRS-only stall is unchanged. A raised tRFCab is already kept by the next REFab.
     - ``top_grant_commit_*`` (failed before the fix)
   * - G2
     - ACT at T0 and a read with auto-precharge at T20 under the reset set: the device closes the bank at max(ACT + tRAS, RD + tRTP), so the next ACT is legal at T70. A reopen timer built only from RD + tRTP + tRP would allow T69.
     - high
     - Holds: the next ACT went at T70 after a read and at the earliest legal half after a write. A 32 B write with a conflicting write queued first got a separate PREpb instead of auto-precharge, because its own entry still counted as a hit in its pick cycle. Such a write now waits one cycle in its window slot before it is offered, and carries auto-precharge.
     - ``top_grant_ap_reopen_*``
   * - G3
     - A write and a read of one PC to two bank groups of one SID in one cycle's two column slots: the pair check names bank group and SID only, so tWTRS or tRTW between them could be missed, and also tCCDS programmed above 2 CK and a PREab beside a column burst of its PC.
     - high
     - Holds: the shortest WR to RD gap was exactly WL + 2 + tWTRS, RD to WR exactly tRTW, two reads with tCCDS of 3 CK were 8 halves apart, and the PREab of an update came tRTP after the last read.
     - ``top_grant_same_cycle_*``
   * - G4
     - A bank at RAAMMT while RFM cannot go (inside the tRFCpb that ends a round, or at an ARFM level where the device ignores RFM): the ACT masks named in the plan do not include the RAA block.
     - medium
     - Holds: no ACT went to a bank at RAAMMT in either setting; the channel model gained a check for a device that ignores RFM.
     - ``top_grant_raammt_*``, ``top_grant_raammt_norfm_*``; ``model_refresh_raa_mmt_always``, ``model_refresh_raa_mmt_ignored``. The starvation bound does not cover the relief of a bank at RAAMMT, and the queue's checker stops its count there and in the tRFCab of an all-bank refresh. On a device that ignores RFM the relief closes the row opened for a waiting read before its column command (known issue).
   * - G5
     - The plan does not list the masks of MRS, PDE and SRE: an update's MRS and a REFab candidate become legal in the same cycle, and a PDE could be granted with a bank left open by a queue ACT in flight.
     - medium
     - Holds: no MRS landed inside tRFCab and no power-down entry went with a bank open over 33 entries, 5 of them within 60 CK of an ACT.
     - ``top_grant_mrs_refresh_*``, ``top_grant_pde_act_*``
   * - G6
     - An ACT of PC0 on the last half of a cycle spills into half 0 of the next, and no registered input of G names that half as busy for PC1's row command.
     - low
     - Holds: about 220 spilled ACTs per run, up to 7 of them beside a REFpb of the other PC in the next cycle, with no overlap and every pairing from Table 32.
     - ``top_grant_spill_*``
   * - G7
     - Read literally, the quiesced mode allows no queue command, so the window that the update waits to drain could never empty.
     - low
     - Holds: the queues stop picking and offering ACTs first, the mode stays normal until the window is empty, and only then is it quiesced.
     - ``top_mrs_saturated_*``, ``recfg_*``
   * - G8
     - The mask rule "bit k is set when the value is at most k + 6" fits masks counted by half only: ACT masks need the ACT's second half and column masks the slot's half, and written values can go below zero.
     - low
     - None in the text yet. The bank timer's checker asserts every cycle that each registered mask equals a direct compare of the timers, in every command and top-level test.
     - ``a_bank_mask`` in ``chw_bank_timer_checker``; ``cmd_*``
   * - G9
     - The plan says timers that are overwritten gate the command that writes them, which is false for tRDMRS and tMOD; overwriting is right there only because each has one writer with a fixed offset, and two reads of the two PCs in one cycle must leave the later slot's value.
     - low
     - None in the text yet.
     - ``cmd_rdmrs``, ``cmd_model_rdmrs``

Refresh at a short tREFI
------------------------

A top-level run at a short tREFI showed that REFpb rounds alone can fall
behind for good. Row F1 gives that case and the fallback to REFab that fixes
it. Rows F2 and F3 came from working live tREFI changes through the ledger
and the update sequence.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Large build, REFpb mode, tREFI 1,500 CK, URGENT 1, a row-hit stream on one bank per port: REFpb spacing and round gaps take about 1,460 CK of every tREFI on a PC, and the debt of SID 3 reaches 9 and 10 on every channel.
     - high
     - A SID whose debt reaches 7 tREFI in REFpb mode holds every bank of its PC for one REFab, which pays every SID and restarts the rounds. The margin of two tREFI covers closing the banks, a tRFCab in flight and a reconfiguration hold.
     - ``refresh_refpb_fallback*`` (fails without the fallback); ``sched_conflict_refpb_refi_large`` (no refresh violation, but still marked xfail for its read-wait bound and a queue check at the release of a hold)
   * - F2
     - tREFI cut from 16,383 to 600 CK by an update when 16,000 CK have been counted since the last charge: the count holds 26 new tREFI, and charging each of them at the commit takes every SID far past 8 in 26 cycles.
     - high
     - A commit that finds the count at or past the new tREFI charges once and restarts the count. The specification states the rule and the REFab latency that bounds the legal tREFI.
     - ``refresh_refi_cut_*`` (the old rule fails on the debt compare); formal ``refi_change_ab``, ``refi_change_pb``
   * - F3
     - REFab mode, URGENT 8, tREFI 600 CK: an update starts at the charge that brings a SID to 8 and runs nearly a tREFI after the idle report. The hold keeps the REFab back until the commit, and the next charge makes 9.
     - high
     - A PC with a SID at 7 or more keeps sending REFab under a new hold and reports idle only below 7, so every SID enters the rest of an update at 6 or less.
     - ``refresh_refi_cut_refab`` (fails without the wait); formal ``refi_change_ab``

Review of the later changes
---------------------------

The queue's auto-precharge and starvation changes, the tREFI change rules,
the grant stage's crossing budgets and the reset timing were reviewed again
against the requirements by a reviewer who had no part in them. Rows R1 to R4
concern the bound on a read that conflicts with a row-hit stream under urgent
REFpb, which a top-level test had also derived independently as larger than
the specification's.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Large build, URGENT 1, every SID of both PCs one round behind when the read becomes the oldest aged. After each round a PC waits out tRFCpb (172 CK), and only the other PC's two REFpb overlap it, so each of the three gaps adds 148 CK to the 1,536 CK of REFpb spacing. W is 660 cycles of refresh, not 512.
     - medium
     - W adds ceil((S - 1) x (tRFCpb - 2 x tRREFD) / 3), in the specification and in the queue checker's bound.
     - ``sched_starve_refpb_*``, ``sched_conflict_refpb_*``, ``a_read_starve_bound``
   * - R2
     - The test's older row hits are all in one bank, so each line's two bursts are tCCDL apart: 8 CK per line, not 4.
     - medium
     - The line bound counts ceil(2 x tCCDL x Q / 3) and the test limit ceil(2 x tCCDL x L / 3) for the L lines of the read.
     - ``sched_starve_refpb_*``
   * - R3
     - With R1 and R2 the table's figures are wrong: 773, 1,008 and 1,053 cycles in the large build and 241, 391 and 436 in the small one, against 625, 775 and 813, and 241, 348 and 386.
     - low
     - Table and README corrected. The measured waits (592 and 598 large, 190 and 184 small) meet either figure.
     - ``sched_starve_refpb_*``
   * - R4
     - The condition "no SID owes more than one round beyond the urgency level" lets a SID at URGENT + 1 owe two rounds, and a tREFI charge inside a wait of nearly a whole tREFI adds a third, so W has no fixed value.
     - medium
     - The bound is stated from a debt at the urgency level with no tREFI charge in the wait, and each charge in the wait adds one round per SID. The conflict tests derive their own limit with one charge in the wait.
     - ``sched_conflict_refpb_*``; ``sched_conflict_refpb_refi_large`` stays a known failure, because at tREFI 1,500 CK, below the large build's round limit, REFpb mode refreshes by REFab, and the test still looks for W_REFI and for REFpb to the hit bank
   * - R5
     - An APB write with its setup phase at edge 1 and its access phase at edge 2 after the release: the register text promised PREADY high at edge 2, while the register block is still in reset there.
     - high (lost write), if the design followed the text
     - The design holds PREADY low until the fourth edge after the release, and the register text now says so. The write completes with its value kept.
     - ``top_review_apb_release_*`` (setup phases at edges 0 to 3)
   * - R6
     - The fourth edge holds only when the release meets the synchronizer's recovery time before edge 1, and the text gave no edge for W.
     - low
     - The interface gives the fifth edge for a release inside the recovery window and says write data follows its address.
     - ``top_reset_first_edge_*``, ``top_reset_edges_*``
   * - R7
     - REFpb, large build, tREFI cut from 8,000 to 1,500 CK and raised back: fallback REFabs and rounds pay one SID ten times within the last 8,000 CK before the rise, while the specification's window drops a payment once it is one tREFI old at the tREFI then in force.
     - medium
     - None in the design. We keep the rule that a payment which has left the window at the tREFI in force stays out after a rise, because those payments followed the refresh rate that the shorter tREFI asked for. The channel model and the test count the same rule, and the requirement's limit is read per tREFI in force.
     - ``top_refi_change_*`` (the return from 1,500 to 8,000 CK in REFpb mode, large build, finds at most 6 payments in a window)
   * - R8
     - L1 and L2 are the last queued hits of a bank and a conflicting read Z is queued. L1 is picked in cycle c and L2 in c + 1. L1's second burst is decided in c + 2, when L2 no longer counts as a queued hit, so it could go as RDA with L2 still in the window.
     - high, if reachable
     - No fault found. Auto-precharge is kept off a burst while another request of its bank waits in the window or is picked in the same cycle, which the specification now states. A sweep of 54 timings found no read after an auto-precharge, no violation and no hang.
     - ``top_review_ap_hit_*``
   * - R9
     - The channel mode is decoded from the reconfiguration lane's registers and reaches the slot packer late, but the table of combinational crossings had no row for it, and the four precomputed results named no set for the power states, so a literal reading of "none" would never grant PDX or SRX.
     - low
     - The table gives the mode the common input budget, which it meets because it only selects among the precomputed results, and the specification names the sources of each case: the power unit takes part in all four.
     - ``top_pwr_*``, ``pwr_*``, ``cmd_model_power``

Review of the two-stage pick
----------------------------

The queue's pick is split into two registered stages: P1 registers the
offers and P2 picks among them. A reviewer who had no part in the change
worked the cases below through it with only the requirements and the plan,
and found that the idle page-hit budget still holds through the
insert-to-pick bypass. The ids start with K because Q1 to Q4 name the cases
of the refresh review above. The top-level tests were written from the
specification before the stages were built and ran on the one-stage pick
first, where all passed but ``top_pickq_pre_train_*``. The unit tests were
written with the stages.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Sequential row hits with the queue never empty. P1 registers line L0 in cycle n and P2 takes it in n + 1, but the taken bit of L0 is written only at the end of n + 1, so P1 offers L0 again and P2 drops the repeat in n + 2. The window then refills every other cycle, which gives 0.5 lines per cycle where 0.75 are needed (67% of peak).
     - high
     - P1 leaves out the entry held in its own column-offer register, a registered one-hot. The column offer is chosen afresh in every cycle rather than kept when not taken, because a kept offer entered the window with a stale bank-group preference and cost sequential reads about five points in the small build.
     - ``top_pickq_hits_*`` (RD in at least 90% of the PC's column slots outside refresh); ``top_perf_sequential_*``; ``txq_back_to_back_*``, which fails with the exclusion removed (12 picks in 23 cycles); the ordering pipeline model
   * - K2
     - Random reads. P1 offers an ACT for entry E in idle bank B in cycle n, and P2 makes E the row candidate in n + 1 while P1 offers E again. G grants the ACT in n + 2, before the bank bits of P2 show B open, so E is offered a third time and dropped only in n + 3. That is one ACT every three cycles per PC, or 69% of the tFAW bound. Also, a conflict PRE chosen in the cycle in which an auto-precharge or another PRE to its bank is granted goes out as a second PRE.
     - high
     - P1 leaves out the banks held in the ACT-offer and row-candidate registers, for ACT offers and PRE choices alike. A grant of the previous cycle to the bank, a PRE or auto-precharge among them, is one of the drop bits. P1 also ranks ready banks first, because the readiness copy is a cycle short for the new stage, so an ACT still reaches G at tRP.
     - ``top_perf_random_*``, ``top_perf_random_s2_*``; ``sched_storm_*``; ``txq_pre_beside_auto_pre_*``; ``top_pickq_pre_ap_*`` (no PREpb to a bank that is precharged or has an auto-precharge pending); ``top_pickq_pre_train_*``, which does not pass yet: on the one-stage pick a queue PRE to bank 0 follows the closing PREpb of a deskew window a few CK later when a read of another row of bank 0 waited out the window
   * - K3
     - The row candidate PRE(B) is at G in the same cycle as a registered column offer H to bank B. G may grant the PRE only if H is not picked, and P2 may pick H only if the PRE is not granted, which is a loop within one cycle. Cutting it with the pick of the previous cycle lets both happen, and H then reads whatever row the next ACT to B opens.
     - medium
     - Both sides decide from registers. P2 drops a PRE choice whose bank has a registered column offer in its cycle, and drops every offer or bypass whose bank has a PRE or auto-precharge at G, so only P2 reacts to a grant. The bypass request used to drop a PRE choice of its bank as well. It now yields to every registered PRE choice of its bank instead, whether or not P2 selects that choice, so the row candidate no longer waits for the insert port (row W1 gives the cost). The gate sits in the queue, so the slot packer is unchanged, and its compare of a PRE's bank with the PC's column candidates stays as a second guard.
     - ``txq_interlock_*``, ``txq_hold_release_*``; ``top_pickq_collide_*`` (a hit sent at every cycle around the PRE of a known conflict, an idle close, a refresh hold and a deskew window, with the channel model, a row check of every read of the hit and the reference memory, and for the first three no PRE to a precharged bank)
   * - K4
     - A window entry H to the bank of the reserved training row still has bursts to issue when a deskew window starts. Column traffic is held, so H stays, and the interlock forbids the training PRE. The window runs to its limit and the sweep fails at every interval. Exempting the training PRE instead strands H as in K3. A one-stage pick that holds column traffic as the window starts has the same fault.
     - medium
     - Before a training window the hold stops P2, the bypass and the ACT offers in the same cycle. The offers in flight stay untaken and the column window drains. Only then is bank 0 precharged.
     - ``top_train_deskew_periodic_*``; ``top_pickq_deskew_*`` (periodic deskew with three quarters of the traffic on bank 0: no TRAIN_FAIL, no interrupt, every window complete and within DESKEW_LENGTH)

Review of RAA relief and the refresh wake
-----------------------------------------

A reviewer who had no part in the changes read the requirements and the
specification's text on RAA relief (the row marks, the RFMpb rotation and
the bound W_RAA), the wake payment in REFpb mode and the two-stage pick, and
worked the cases below through them. The review also recomputed W, A, W_RAA
and *L* from the standard set, and found the pick's drop rules and interlock,
a mark meeting an obligation hold, the rotation with banks closing out of
order, a mode switch during a catch-up and full queues under a relief sound.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - No RFM. A read's ACT takes bank X to RAAMMT and X is marked, so the relief holds every other bank. A write batch starts while the read waits out tRCD, and every queued write goes to a held bank or to another row of X. No write can be picked, the batch never reaches its low watermark, and the relief waits for the read's mark.
     - high
     - No change. A read past the age cap is eligible in a write batch, so the read is picked at most AGE_CAP cycles later and the mark clears. The specification now says so in the pick's rules.
     - ``top_relief_batch_*`` (the read held by a write batch whose writes all go to held banks or another row of its bank is served in 83 cycles from AR handshake to first beat, within AGE_CAP plus the pick and the page-hit path, and the relief completes); ``top_relief_batch_barred_*`` (the same with 8 REFab pulled in, where the other banks keep serving while the REFab cannot be paid)
   * - V2
     - No RFM, RAADEC 1, reads to random rows of one bank. Once 8 relief REFab are pulled in, one REFab can go per tREFI charge, and the hold on every bank of the PC stays up while the REFab is barred. Each relief then buys one ACT of the hot bank, and the PC delivers about RAADEC lines per tREFI while W_RAA still holds.
     - medium
     - The RTL already raises the relief's all-bank hold only while every SID of the PC can pay for the REFab (the same ledger and window test as the REFab itself), so while the REFab waits for a charge or the window only the ACT block stops the bank at RAAMMT. The specification's text implied a hold that stays up and now states the rule. The wait in ``top_relief_norfm_*`` is the hammered bank's own rate of one used ACT per relief REFab and does not change.
     - ``a_hold_only_payable`` in the refresh checker; ``refresh_raa_relief`` and ``refresh_raa_relief_small`` (no bank held in the cycles with a bank at RAAMMT and no REFab payable); ``top_relief_norfm_*`` measures the wait (3,363 cycles AR to first beat in both builds)
   * - V3
     - REFpb mode. A tREFI charge falls during a power-down stay, traffic arrives, and the catch-up lasts as long as some PC is never idle. Plain REFpb rounds wait for its end, and every urgent tREFI is paid with a REFab, which costs about 7% of the bus against REFpb.
     - medium
     - The catch-up ends once it has paid a REFab, no SID is at the urgency level and a row of the PC is open, outside power-down and self-refresh. REFpb rounds then pay the rest of the debt. The open row rather than a queued request ends it, so the request that arrived with the wake takes its ACT before a plain round.
     - ``refresh_wake_traffic_large`` and ``refresh_wake_traffic_small`` (no REFab over ten tREFI of traffic after the wake payment, against 9 per PC before the change); ``a_catch_up_ends`` in the refresh checker; ``top_refresh_wake_*`` (a read that arrives with the wake still takes 146 cycles to its first beat, and in REFpb mode PC0 now sends REFpb after the wake payment); ``top_wake_stream_refpb_*`` (sequential reads over three tREFI from the wake's REFab: 91.0% and 91.3% of peak in the small build, 93.2% to 93.8% in the large)
   * - V4
     - An ARFM level change on a device that ignores RFM, with a bank at RAA 255 and RAADEC 1. The drain pays RAA with REF within the refresh limits, one per tREFI once 8 are pulled in, so every channel stays quiesced for about 239 tREFI (0.93 ms).
     - medium
     - Not changed in this revision. The drain could run under traffic with ACT blocked only where the REF budget cannot clear RAA, quiescing only for the last REFs and the MR8 write.
     - known issues
   * - V5
     - With RFM, the other PC's RFMpb rotation takes every second tRREFD slot of the channel, so A undercounted the rotation by 16 x S x tRREFD (1,202 CK where 1,970 is right in the large build).
     - low
     - A and the W_RAA table are corrected, and so is the queue checker's relief bound.
     - ``a_read_starve_bound``, ``a_write_starve_bound``
   * - V6
     - The interface document promised that a relief never closes a row before its first RD or WR, and that a wake sends URGENT REFab. An urgency hold that arrives the cycle after the ACT closes the row unused, and at URGENT 8 in REFpb mode the fallback wakes the channel at 7.
     - low
     - Both exceptions are stated in the interface document.
     - ``top_relief_norfm_*``, ``top_refresh_wake_*``
   * - V7
     - No RFM. The queue ACT granted in the cycle a training window's hold rises takes a bank to RAAMMT. The relief holds bank 0 as well, waits for the marked bank's read while picks are stopped, and the window runs to DESKEW_LENGTH and aborts.
     - low
     - Not changed in this revision. The window could give up its hold at once when a refresh hold reaches bank 0 before its ACT.
     - known issues

Review of the pipelined pick and the registered AXI and APB paths
-----------------------------------------------------------------

Two later changes were reviewed by a reviewer who had no part in them, from
the requirements and the documents alone, without reading the RTL. The first
is the queue's command pipeline, in which the PRE searches leave out the row
candidate's PRE bank from a one-hot register, the insert-to-pick bypass yields
to the registered PRE choices and the fill entry is registered as a one-hot.
The second is the AXI port's read beat register, its ready flops and the
exclusive check made one cycle ahead of the write insert, together with the
wait state of every APB transfer. We read the specification's request flow,
ordering and command pipeline, the interface's reset section and its table of
requests that meet, the registers' access rules and the rows above.

Rows K1 to K4 were worked again against the new text and still hold. So do a
bypass request and a registered PRE choice for one bank in one cycle, a PRE
choice that has gone stale while the bypass yields to it, reads that meet a
new PRE choice at every insert, the second row choice kept for a granted ACT,
duplicate PRE choices while the candidate's mask is loaded, and a refresh or
training hold that rises beside a yielded bypass. After a yield the read is an
ordinary queued request under the age cap, and its hit takes the idle and
conflict reasons off its bank, so no read waits forever. On the AXI side the
cases held for an AR that meets a full beat register and a taken pending
entry, a reset in mid-transfer, an exclusive read and write of one ID around
the check, a normal write of another ID inserted in the check cycle, an APB
write and read of one register back to back, and PSLVERR on absent offsets.
The faults found are in the table. On revision c6b3e4b ``make test`` ran
``top_latency_rl16_small`` (17 cycles, limit 18), ``top_latency_rl4_small``
(13 cycles, limit 14), ``top_exclusive_small``, ``axi_exclusive_small``,
``csr_regs_small``, ``top_review_apb_release_small`` and
``top_pickq_collide_idle_small``, and all passed. The last one was run again
with the queue and its checker taken from the parent of revision 641a044 and
passed. No large-build test was run for this review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Idle queue, bank B open and its idle time running out. P1 registers the idle-class PRE choice for B at the end of cycle t, and a read R of B's open row reaches the insert port in t + 1. The bypass yields to the choice, P2 makes PRE(B) the row candidate in t + 1 and G grants it in t + 2, so R is served as a closed-bank read and misses ceil(RL/3)+12. Before the change P2 dropped the PRE choice for the bypass request and R was a page hit. In ``top_pickq_collide_idle_small`` the hit sent 5 cycles after the trigger had its first RD at T76 of the phase's command trace with the old queue, and at T120 with the new one, after a PRE at T75 and an ACT. A read inserted while the PRE is at G was refused before the change too, so the window in which an idle page-hit read misses the bound grew from one insert cycle to two.
     - medium
     - Open. The read insert now leaves the port's beat register, so its bank can be registered there as a one-hot, and P2 can drop an idle-class PRE choice of that bank from registers as before, while the bypass keeps yielding to the other three classes. Otherwise the specification must state that the idle page-hit bound leaves out a read inserted within two cycles of an idle close of its bank.
     - ``top_pickq_collide_idle_*`` drives the case, but it checks rows and data, not latency, so it passes
   * - W2
     - ID A holds a reservation on line X, and its exclusive write to X passes the check in cycle c. An exclusive read of X by ID B leaves the beat register into the queue in c + 1, the cycle of A's insert. A's line clears the reservations that stand in c + 1, which do not yet hold B's, and B's read, compared with the queued writes, can issue ahead of A's WR and return the old data. B's reservation then survives, B's exclusive write answers EXOKAY and overwrites A's data with a value computed from the data before it. Neither the specification nor the interface says how a read and a write of one line inserted in one cycle are ordered for the monitor.
     - high, if reachable
     - Not reachable. The monitor already lets a write line clear the reservation that a read line sets in the same cycle when its strobes touch the read's bytes, so B holds no reservation and its exclusive write answers OKAY. The specification and the interface now state this rule, that a reservation starts with the insertion of the exclusive read's first line, and that a write line is inserted one cycle after its W handshake at the earliest (two for the first line of an exclusive burst). The monitor's new bound checker asserts that no reservation survives a write line over its bytes, including one set in the same cycle.
     - ``axi_excl_same_cycle_*`` holds both inserts back and lets them go in one cycle, with a normal write, with A's exclusive pair and with a 128 B read whose first line meets a write of its second line. It expects OKAY for B and A's data afterwards, and it fails with the same-cycle clear removed from a copy of the monitor
   * - W3
     - The check made in cycle c is right only for an insert in c + 1. Write queue nearly full, AW order C then A, where C is a normal write of another ID over A's reserved bytes and A's exclusive line waits behind it. If the queue can refuse C in c and take it in c + 1, the table of c + 1 still holds A's reservation, A's check passes, and A's line goes in at c + 2 with EXOKAY after C. The text says that the write insert valid leaves the port from a flop, but not that the queue always takes an insert it finds valid.
     - low (text), high if the queue can refuse a valid insert
     - The W3 case is not reachable, because the check starts only when A's line is at the head of the in-order insert stage, after C is inserted. The queue does refuse a valid insert while its write queue is full. The port made the check again in every cycle of that wait, and a newer read that replaced or evicted A's reservation then withdrew the raised insert valid, which the port checker forbids. Fixed. A raised insert valid now keeps its decision until the queue takes the line, which is safe because no other write line can be inserted ahead of it. The write checker asserts that the valid is held, and the specification and interface state the rule.
     - ``axi_excl_wait_*`` (the reservation replaced by the same ID's read and evicted by eight other IDs while the queue refuses the write). Both fail on the previous write side
   * - W4
     - An APB read of offset 0x0001. The register text has the setup phase register only the block and word offset of PADDR and the wait state form PSLVERR and the write selects from those flops, which do not hold PADDR[1:0]. A block built from the text would answer the ID register without PSLVERR, and a write there would change the register it aliases.
     - low
     - Fixed in the text. The setup phase registers each block select low when PADDR[1:0] is not zero, so a misaligned offset selects no register and answers PSLVERR.
     - ``csr_regs_large``, ``csr_regs_small`` (offsets 0x0001, 0x0102 and 0x1003 answer PSLVERR and writes there change nothing)
   * - W5
     - rst_n rises half a cycle before edge 1, and a write has its setup phase at edge 0, 1, 2 or 3. The register text says that a transfer whose setup phase lies before the release completes one cycle later than a transfer started after it, but all four complete at edge 5, with 4, 3, 2 and 1 wait states. That is what the fifth-edge rule of the same paragraph gives.
     - low
     - Fixed in the text, which keeps the fifth-edge rule alone. A transfer with its setup phase at edge 3 or earlier completes at edge 5, and one at edge 4 or earlier at edge 6 when rst_n rises inside the synchronizer's recovery window.
     - ``top_review_apb_release_*``

Reading of the reconfiguration and data-path RTL
------------------------------------------------

The RTL of reconfiguration and the read data path was read against the
requirements, and each fault was shown with a probe, a short top-level run.
Each probe is now a test in both builds that fails on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Four channels, an ARFM change to level 2, and a request for level 3 at the first MR8 grant (channel 0). The coordinator took the new level at once and every lane rebuilt MR8 from it, so channel 0 wrote level 2 and channels 1 to 3 level 3, and the change committed level 3. Channel 0 ran at a level different from the others until a later change rewrote it.
     - medium
     - The level is latched when a change starts, and a request that arrives during a change waits with its level and starts the next change after the commit. A bound checker asserts a stable level during a change, the committed level in every channel's last MR8, and no MR8 with a new level before every RAA is zero.
     - ``top_arfm_retarget_*``
   * - D2
     - Read and write DBI on, four lines written and read, self-refresh through SR_IDLE, the same lines read again. The device clears its DBIac state at SRX, the mirror did not, and the first read after SRX logged a DBI event.
     - medium
     - The SRX grant marks the next read of each PC to start from a cleared state, with an assertion on the first read after SRX. PDX is not a reset event in the HBM3 operations chapter and is left out.
     - ``top_dbi_srx_*``
   * - D3
     - Read and write DBI on, a deskew sweep over codes 0 to 63 with read eyes at 24 to 50, codes 20 and 37 loaded, then four host reads with no write between. The mirror held the last UI of an off-eye training read, and the first host read logged one DBI event.
     - medium
     - The mirror is marked unknown after a training read, and the first UI of the next host read is not checked unless that read starts from a cleared state.
     - ``top_dbi_train_*``
   * - D4
     - The wait from the RESET_n release to the first MRS was a constant of 200 cycles, while vendor timing values must stay programmable.
     - low
     - The wait is the T_POWER_UP register (reset value 200), taken when INIT_REQ is set.
     - ``top_pwr_up_wait_*``, ``recfg_init_power_up``

Review of the final RTL for hangs and corruption
------------------------------------------------

The RTL of revision 9b24cf7 was read for two kinds of fault only: a hang (a
handshake, credit, FIFO flag or state that can stick) and corruption (a
response with the wrong data, lost or duplicated, or an ordering rule
broken). The reading started with the changes of the last revisions (the
read beat register, the insert and ready flops, the exclusive monitor, the
queue's PRE mask and bypass, the refresh catch-up, the ARFM latch and the
read DBI mirror) and went on to the places where units meet. Beside it we
ran random traffic on a few lines, far denser than in the earlier tests: with
16 lines per port nearly every write merges, waits behind an older entry of
its line or needs an RMW fill.

No fault of the RTL was shown. The rows below are the suspected faults that
we worked through and found safe, and three cases where the testbench rejects
a legal outcome. These runs passed:

.. list-table::
   :header-rows: 1

   * - Test
     - Options
     - Seeds
   * - ``top_review_collide_small``
     - as listed (400 bursts over 16 lines)
     - 1 to 6
   * - ``top_review_collide_small``
     - ``+BURSTS=600``
     - 1, 3, 5, 7, 9
   * - ``top_review_collide_small``
     - ``+LINES=2 +READY_PCT=20``
     - 31 to 33
   * - ``top_review_collide_small``
     - ``+LINES=64 +MAX_LEN=64 +BURSTS=150``
     - 21 to 23
   * - ``top_review_collide_small``
     - ``+BURSTS=600 +REFI=1500 +PER_BANK=1``
     - 41, 42
   * - ``top_review_collide_small``
     - ``+BURSTS=600 +REFI=1500 +LINES=64``
     - 43, 44
   * - ``top_review_collide_small``
     - ``+BURSTS=600 +DESKEW=1``
     - 51, 52
   * - ``top_review_collide_fixed_small``
     - as listed (600 bursts, FIXED bursts kept)
     - 1, 3
   * - ``top_review_collide_large``
     - as listed (200 bursts)
     - 1 to 3
   * - ``top_review_collide_large``
     - ``+DESKEW=1 +PER_BANK=1``
     - 53
   * - ``top_review_collide_events_small``
     - as listed; ``+WL_GAP=4``
     - 1 to 3; 3 to 6
   * - ``top_review_collide_events_gap_small``
     - as listed (``+WL_GAP=10``)
     - 3
   * - ``top_review_collide_events_large``
     - as listed
     - 3
   * - ``top_random_small``
     - ``+LOCK_PCT=30``
     - 11 to 15

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - Port 0, a FIXED write of four 8 B beats at 0xCD. Beat 0 writes 0x7B to byte 0xCE and merges into an open entry of line 0xC0, which is picked before beat 1 arrives, so beats 1 to 3 go to a new entry that waits for it. Beat 2 writes 0xCB to byte 0xCE. Two reads of the line, accepted 10 and 13 cycles before the burst's AW and still queued, issue between the two WRs and return 0x7B. The reference model takes only the last beat of a FIXED write as its data, expects 0x14 or 0xCB and fails the test.
     - none in the RTL, low in the testbench
     - No RTL change. Each beat is a line insert of its own, and the interface's table lets a read that meets a write return the old or the new bytes of each line, so a read ordered between two beats may return the earlier beat. The reference model now accepts, byte by byte, the old value or the value of any beat of an overlapping write that is newer than its snapshot, and the interface document states the rule for FIXED bursts below its ordering table. With the read data changed to 7C at byte 0xCE the model still fails the test.
     - ``top_review_collide_fixed_small`` (seed 1, 600 bursts), which now passes. Seeds 2 and 4 pass since row Y8 was closed.
   * - Y2
     - Write beats in every cycle and an RMW fill in every cycle on one port. Fills take the write-buffer port first, so W writes queue behind them, and the port queue holds four entries.
     - high, if reachable
     - Safe. The queue first holds an entry in cycle k, and WREADY is low from k on because it is loaded from ``wbuf_stall_next``. At most two more beats reach the buffer after k, because the skid entry fills only while the head is not consumed: either the response stage and the head, or the head and the skid entry. With a fill in every cycle the count goes 1, 2, 3 and then stays at 3, one below the depth.
     - ``a_queue_no_overflow``; ``top_review_collide_*``
   * - Y3
     - Small build (32 reorder rows), a 64-beat read. The R engine sends beat k from row X before beat k+1 is split, X is offered again two cycles later, and beat k+1 takes X, so the split links X to itself.
     - high, if reachable
     - Safe. The allocation clears the row's successor flag after the link sets it in the same edge, and the engine, waiting with X as its previous row, takes the link and then waits for X's new data. The burst head's start reaches the ID chain one cycle late, but a row freed in cycle t is allocated in t + 2 at the earliest, after the start in t + 1 cleared its pending bit.
     - ``top_random_small`` (64-beat read-back over 32 rows); ``a_rob_alloc_free``
   * - Y4
     - The read queue refuses a raised read insert for several cycles while a lower reorder row is freed. If the offer moved, the line would go in with one row while another is marked busy.
     - high, if reachable
     - Safe. The offer register and its copy for the insert are held while a raised insert valid waits, and the insert valid flop is loaded with exactly the next values of the beat's insert flag, the offer's valid and the fill flag, so a line is inserted in the cycle its row is allocated and with that row.
     - ``a_insert_valid_registered``, ``a_offer_row_held``; ``top_review_collide_*``
   * - Y5
     - A partial write W1 waits for the RMW fill of half 0 of its entry. In the cycle the fill returns, W2 merges into the same entry and writes half 1 partly.
     - high, if reachable
     - Safe. The queue sends no settle report for that fill, and W2's insert answer says unsettled, so W1 stays waiting with W2 until half 1 is filled. If that fill is uncorrectable the entry is dropped and both answer SLVERR, which is right for W1 too, because its bytes are not written.
     - ``a_settle_after_fill``; ``top_rmw_fill_*``, ``top_review_collide_*``
   * - Y6
     - ID 3 holds a reservation on line X, and its exclusive write to X passes the check in cycle c. In c + 1, the insert cycle, an exclusive read of ID 3 to line Y is inserted and replaces the reservation.
     - high, if reachable
     - Safe. The write is checked against the table as it stands at the start of its insert cycle, which still holds X, so EXOKAY is right. The new reservation on Y survives because the write line does not touch Y. A read of X in c + 1 is the same-cycle case of row W2 and leaves no reservation.
     - ``axi_excl_same_cycle_*``, ``axi_excl_wait_*``; ``top_review_collide_*`` (about 40% of bursts exclusive over six IDs)
   * - Y7
     - Small build, seed 3 of ``top_review_collide_events_small`` with ``+WL_GAP=10``: an update of channel 0 to RL 17 and WL 7 while traffic runs, which raises tRTW from 12 to 14 CK. The channel model reports two WRs 2 CK early after a RD, at T3561 and T3578, while the update's MR1 and MR2 follow at T3637 and T3645.
     - none in the RTL, low in the testbench
     - No RTL change. The controller keeps the old tRTW until its commit, and the device keeps the old RL and WL until the MRS, so both WRs are legal. The testbench helper gave the channel model the new timing set before it requested the update. It now hands the set over when it reads UPDATE_BUSY low, at most one register read after the commit, where every bank is closed, and the model takes RL and WL from the MRS as before. With the controller given a tRTW 2 CK below the model's, the same run still reports WRs 2 CK early after the commit.
     - ``top_review_collide_events_gap_small`` (seed 3, ``+WL_GAP=10``), ``top_review_collide_events_*`` and every other test that commits a set through the helper
   * - Y8
     - Small build, seed 2 of ``top_review_collide_fixed_small``. Port 0 sends an exclusive FIXED read of four 1 B beats at 0x3B4 and gets EXOKAY, and an exclusive FIXED write of four 1 B beats at 0xFC answers OKAY, after which a read returns the older 0x32 at 0xFC. The reference model treats an exclusive FIXED burst of more than one beat as a normal access, so it wants OKAY on the read and the write's 0x00 at 0xFC. Seed 4 fails on an exclusive FIXED read at 0x380 in the same way.
     - none in the RTL, low in the testbench
     - No RTL change. The interface document now counts the bytes of every exclusive access as the beat size times the beats, so a FIXED burst of N beats is monitored under the same rule as an INCR burst and reserves that many bytes from its address. The AXI protocol allows this because a monitor may watch more bytes than an access touches. The reference model follows the rule, and it now clears a reservation only where a write's strobes are high, as the specification already said. With its old rule, or with a FIXED burst reserving one beat, the model fails ``top_exclusive_fixed_small``.
     - ``top_review_collide_fixed_excl_small`` (seed 2), which now passes; ``top_exclusive_fixed_small``, ``top_exclusive_wrap_small``, ``top_exclusive_narrow_small``, ``top_exclusive_length_small``, ``top_exclusive_partial_small``

Reading of the power, configuration, training, data-path and top RTL
--------------------------------------------------------------------

The RTL of revision 72bed9b was read whole in the power-state unit, the
register block and reconfiguration, training, the read and write data paths
with their queues, and the two top modules. We looked for hangs, data faults,
races between units, reset values, counters that can wrap and long
combinational paths, and did not repeat the cases of rows Y1 to Y8 or earlier.
The RTL was not changed at the time, because the release layout and its
equivalence proofs were made on it, so the fixes were written as proposals. A
case that software can drive through the ports within the device's rules has a
top-level test of the small build, which failed on that RTL and was marked
xfail. The rows say why the others have none. Rows Z1, Z2, Z4 and Z6 were
fixed in the RTL later, and their Fix column says how.

Every counter in these units saturates or is bounded by its use (idle time,
minimum stay, tXP and tXS, tRAASRF, a window's elapsed time, DERR samples, the
error and entry counters), and no wrap was found. Every control flop is reset.
The flops without reset hold data only (open rows for error addresses,
captured lanes, staged bursts), each behind a reset valid. No combinational
path was found that is longer than the ones the synthesis table of the
verification document already reports for these units. The deepest logic we
saw is the syndrome stage behind the read capture and the read DBI check, a
chain of 12 UI selects ahead of an 8-bit count.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - ``chw_recfg_arfm`` line 51. The active ARFM level follows the LEVEL register in every cycle from INIT_REQ until INIT_DONE, while each lane writes MR8 from it early in its MRS sequence. Small build, device RFM and ARFM bits set, level 0 lax (IMT 32, MMT 96) and levels 1 to 3 strict (IMT 4, MMT 12). Software writes LEVEL 3, sets INIT_REQ with the fill on, and writes LEVEL 0 without REQ after MR8 has gone out with level 3 and before INIT_DONE. The device stays on level 3 and the controller runs on the level-0 thresholds. 64 reads that alternate two rows of bank 5 then get no RFM, RAA of bank 5 reaches 28, and the channel model reports 140 ACT at or above RAAMMT. With the LEVEL write left out the same run sends 64 RFM on PC0 and passes. The window is about 25 cycles without the fill or training at initialization, and the whole fill or training with them. A write of DEV_ARFM in the window does the same.
     - medium
     - Fixed. ``chw_recfg`` passes INIT_REQ to the ARFM coordinator for its first cycle only, so the level used by initialization is taken in the cycle INIT_REQ is accepted. A later LEVEL or DEV_ARFM write changes no channel and takes effect only through an ARFM request, as after initialization. The register document says so.
     - ``top_review2_init_level_small``, ``recfg_init``, ``top_arfm_retarget_small``, ``top_raa_rfm_*_small``
   * - Z2
     - ``chw_recfg_lane`` lines 155 to 169, 391 to 392 and 454 to 458. A commit takes the shadow timing set and ECC_EN as they stand at the commit, and the reopen wait compares the shadow at the end of the PREab step, so any shadow write between the UPDATE request and the commit joins the running update. The register document says that the request copies the set. Small build, an UPDATE of channel 0 that rewrites MR15, then T_RCDRD = 10 written while UPDATE_BUSY is set, as software does when it prepares the next set. The commit takes 10 against the device's 20, and the channel model reports five RD 1 to 9 CK early (the first at T993, earliest legal T1002). In the large build a set prepared for another channel leaks into the running update the same way.
     - medium
     - Fixed. Each lane keeps a pending set, loaded from the shadow timing set, ECC_EN and its MR shadows in the cycle an UPDATE request reaches it, and a current set, loaded from the pending set when the update leaves LANE_HOLD to quiesce the channel (row R3-1) and from the shadows at INIT_REQ. The MR targets, the reopen wait and the commit read only the current set, so a request made while an update runs keeps its own copy for the next update. RL, WL, the auto-precharge values, T_POWER_UP and the MR8 bits of the lane are not copied. The register and specification documents give the rule.
     - ``top_review2_shadow_race_small``, ``recfg_update_copy``, ``recfg_update``, ``top_train_update_race_small``, ``top_pwr_sr_update_small``; ``a_pending_copy``, ``a_init_copy``, ``a_current_copy_held``, ``a_commit_from_copy`` in the lane checker
   * - Z3
     - ``chw_wdp`` line 218 with ECC_EN. Lines written with host ECC off carry zero check symbols. An update that turns ECC_EN on makes every later read of such a line decode a word that is not a codeword. About 13% of them (34 x 255 of the 65,535 nonzero syndromes) look like a single failed pin, so they are returned OKAY with one symbol changed, and the rest are returned poisoned. Only lines whose data encode to zero check symbols, such as the zero line of the fill, read back right.
     - low
     - A rule of the register document: an update that turns ECC_EN on must be followed by a rewrite of every line in use before it is read. The RTL is unchanged.
     - ``top_ecc_update_on_small`` follows the rule and reads every line back with no ECC event
   * - Z4
     - ``chw_rdp`` lines 45 and 180 to 194, ``chw_wdp`` lines 34 and 182 to 193. The read enables follow RL only from 2 to 65 (64 and 65 only for some column slots), and the write lanes follow WL only from 3 to 33. MR2 and MR1 take any value and a commit takes it unchecked. With RL 0, 1 or above 65 no read enable rises, the tag queue never pops and ``rdp_busy`` stays high, so the read never answers and the next update waits in LANE_MOD for ever. With WL below 3 write data never reaches the pins. Only the data-path checkers' assertions catch it, in simulation.
     - low
     - Fixed. The register document gives the range (RL 4 to 63 in MR2, WL 4 to 31 in MR1). A write that sets INIT_REQ while a channel's MR1 or MR2 shadow is outside it is dropped whole (row R3-2), and a write of UPDATE starts no channel whose shadows are outside it. Both are logged in class 9 with detail 3 and the channel as source. The shadows are compared as they stand in the cycle of the write.
     - ``a_init_req_latency`` and ``a_update_req_latency`` in the register checker, ``a_mrs_read_latency``, ``a_mrs_write_latency`` and ``a_busy_from_request`` in the lane checker, and ``a_read_latency_range`` and ``a_write_latency_range`` in the data-path checkers. A probe run on the small build, not kept, saw both refusals and their events. The top-level tests are written separately from the register document
   * - Z5
     - ``chw_rd_capture`` lines 86 to 109. Bursts are framed by counting valid CK lanes in pairs, and nothing ties a burst start to the read enable that asked for it. One valid lane dropped or added by the PHY shifts the pairing for good, and with ECC on about 13% of the misframed bursts then pass as correctable and are returned OKAY. A whole burst dropped or added shifts the tags instead, so every later burst decodes cleanly and goes to the ROB row, fill or training read of its neighbour, and the last tag is never popped, which holds ``rdp_busy`` high and stops the next update.
     - low (it needs a PHY fault)
     - Open. Proposed: compare each burst start with the read enables delayed by the PHY's fixed read latency, log a mismatch and drop the burst, so that framing recovers at the next enable.
     - none (the channel model has no lane-drop injection)
   * - Z6
     - ``chw_rd_route`` lines 287 to 298. Each burst with an error gives one report, and when the four-entry event queue cannot take two in a cycle the two are merged into one. Under a failed pin and streaming reads the reports arrive at 1.5 per cycle and leave at one, so the counters fall behind. A probe on port 0 (a 64-line read with pin 5 failed on all 128 bursts) counted 98 in ECC_CORR. The interface document says only that a corrected read is counted, and ``top_ecc_pins_*`` expects at least one count per read.
     - low
     - Fixed. An event queue entry carries a count of 0 to 2 per class, thermometer coded, so two reports of one cycle that find no room for both share an entry and are both counted. The entry keeps the line of the first lane, as before. Each error log counts the second events of its sources beside the first ones and adds the two counts in its counter stage, which starts at its own registers, so the paths from the read data paths are no longer and the latency is unchanged. The register document gives the unit (one event per 32-byte burst). The probe of the failing case, run again on the small build and not kept, counts 128. The change adds 6 bits to each of the four queue entries of a PC and a 4-bit register to each error log of classes 0 to 5. Unit synthesis for speed gave a shortest period of 1237 ps for ``chw_rdp`` (1242 ps before) and 622 ps for ``chw_csr`` (627 ps before).
     - ``rdp_capture_route*``, whose bench checks the counts of every report and the total of each class; ``a_event_push_exact``, ``a_event_no_duplicate``, ``a_event_no_loss``, ``a_lane_one_report``, ``a_event_entry_code`` and ``a_event_output_code`` in the read path checker; ``a_count_adds_presented``, ``a_count_saturates_on_events`` and ``a_double_has_valid`` in the error log checker; ``top_ecc_pins_*``. The top-level test of the exact count is written separately from the register document
   * - Z7
     - A deskew sweep of a PC ends in the same cycle as a WDQS-to-CK alignment of its channel, and both report to the same port's result, where the alignment's report wins.
     - high, if reachable
     - Safe. The sweep holds its report while the alignment is in its report step, and the alignment's result leaves one cycle after that step, so the two results are never valid in one cycle.
     - by construction, and ``top_train_wdqs_deskew_race_*`` runs the two one after the other
   * - Z8
     - FILL_EN is cleared while the fill runs. The lane leaves LANE_FILL at once and INIT_DONE rises with fill lines still queued, so a host write could be overtaken by a zero line.
     - high, if reachable
     - Safe. A port that has started its fill finishes it whatever FILL_EN does. Its host write beats are taken only after the last fill line has left the line queue, and its host reads wait for the same, so no host access can meet a fill line. FILL_DONE still rises at the end.
     - ``axi_fill_*``
   * - Z9
     - WL 31 with writes streamed on one PC. A write burst waits in the burst queue of ``chw_wdp`` from the cycle after its grant until the frame of its first CK, up to ten cycles, while grants come at 1.5 per cycle and the queue holds 16.
     - high, if reachable
     - Safe. At the start of a cycle the queue holds at most the grants of the ten cycles before, two and one in turn, so 15. The cycle pops the oldest before it adds at most two, so the queue peaks at 16. A probe that streamed 512 write bursts on PC0 at WL 31 and RL 40 peaked at 14.
     - ``a_no_overflow`` of the queue checker; probe run, not kept

Review of the request copies and the latency check
--------------------------------------------------

The change to reconfiguration and the register block was reviewed in the same
way on revision cfbf01e: initialization takes its ARFM level in the INIT_REQ
cycle only, each lane works from a pending and a current copy of the shadows,
and INIT_REQ and UPDATE are refused with RL or WL out of range. We read the
requirements, the register document, the specification's reconfiguration
section and the RTL of ``chw_recfg``, ``chw_recfg_lane``, ``chw_recfg_arfm``,
``chw_csr`` and their checkers, and worked the cases below cycle by cycle. A
fault that software can reach in the small build has a top-level test there,
which failed on the RTL we read. Rows R3-1 and R3-2 were then fixed in the
RTL as their rows say, and their tests pass.

We ran ``top_review3_merge_hold_small`` and ``top_review3_refused_ctrl_small``
(both fail as rows R3-1 and R3-2 say), ``top_review2_shadow_race_small``
(passed), two probes on the register unit's bench in both builds (not kept)
and the unit synthesis of ``chw_recfg`` and ``chw_csr``. No large-build
top-level test and no synthesis of a whole build were run. Note that the lane
checker does not assert that an update start loads the pending set
(``a_current_copy_held`` only ties a change of the current set to a load).
``recfg_update_copy`` changes the shadows in the cycle after each request, so
by our reading a start that loaded the shadows instead would fail it, but that
fault was not run.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - Small build. Software requests an update of channel 0 with MR15 at 0x11 just after a REFab, writes MR15 0x22 and requests again 9 cycles later. The first update waits in LANE_HOLD for the running tRFCab, and its first PREab goes out 396 CK after the REFab, so it had not started to quiesce the channel when the second request came. The register document merges the two and uses only the later copy. The lane took the first copy when it left LANE_BLOCK, two cycles after the request, so it runs two updates (MR15=17, then MR15=34, and four PREab instead of two). A request in the cycle the lane leaves LANE_BLOCK is kept the same way.
     - low
     - Fixed. The lane now takes the current set and clears its kept request when it leaves LANE_HOLD for LANE_QUIESCE, as the register document says, and ``a_update_copy`` and ``a_update_start_quiesces`` in its checker tie the copy to that step.
     - ``top_review3_merge_hold_small``
   * - R3-2
     - Small build, after reset. MR2 of channel 0 holds 64, and software writes CTRL with INIT_REQ and FILL_EN set and ECC_EN clear. The register document says that the write is dropped, so CTRL should keep its reset value 0x10. It reads 0x02, because ``chw_csr`` gates only the INIT_REQ bit with the range check. Software that corrects MR2 and then sets INIT_REQ by a read-modify-write of CTRL initializes with the fill on and host ECC off.
     - low
     - Fixed. The range check now gates the whole CTRL write.
     - ``top_review3_refused_ctrl_small``
   * - R3-3
     - Large build, the map of every port illegal, and two UPDATE writes back to back. The second request re-arms the ports that the check has not yet visited for the first, so each of them is reported once for both requests. A probe on the register bench counted 10 events in class 9, where one report per illegal port and request gives 16, and then 8 for a third write alone. The small build visits both ports within two cycles of a write, before the next write can complete, and counted 4 of 4. The map check is older than this change.
     - low
     - Fixed. Each port counts its waiting requests (up to 7, as the register document states) and every visit takes one, so each request gets its own report. A run of more than 10 requests as close as APB allows can find 7 waiting and share a report, as the register document states, because the check reports at most one port per cycle. ``a_waiting_count``, ``a_waiting_taken``, ``a_report_per_request`` and ``a_report_needs_request`` in ``chw_csr_map_check_checker`` tie each report to one taken request.
     - ``csr_regs_large`` (runs of 2, 10 and 16 back-to-back requests with every map illegal)
   * - R3-4
     - An UPDATE of channel 0 in the cycle its running update commits, and one in the cycle after.
     - high, if reachable
     - Safe. In the commit cycle the request sets the kept flag and loads the pending set while UPDATE_BUSY is still high, so the lane leaves LANE_NORMAL again in the next cycle and runs a second update from the new copy. A request one cycle later finds LANE_NORMAL and starts a new update. Its write completed one cycle before, and a STATUS read forms its word two cycles after the write at the earliest, so no read sees UPDATE_BUSY low in between.
     - ``recfg_update_copy``; ``a_pending_copy``, ``a_busy_from_request``
   * - R3-5
     - An UPDATE in the same cycle as INIT_REQ, and one before INIT_DONE.
     - medium, if reachable
     - Safe. CTRL and UPDATE are different words, and APB writes complete at most every third cycle, so the lanes never see both requests in one cycle. A request after INIT_REQ loads the pending set and waits, because a lane whose ports are not yet open goes to LANE_FILL first, and the update runs after the fill from its own copy. A request before INIT_REQ waits the same way and then commits the shadows of its own write, older than those INIT_REQ took, as the copy rule gives. While INIT_REQ is refused it waits with UPDATE_BUSY set.
     - by construction
   * - R3-6
     - An ARFM request during initialization, and one during an update.
     - medium, if reachable
     - Safe. The coordinator keeps the request until INIT_DONE, and initialization took its level in the first INIT_REQ cycle, so nothing reaches MR8 before INIT_DONE. A lane in an update finishes it, and the change starts in its next LANE_NORMAL cycle, ahead of a kept update. ARFM and training MR8 writes build MR8 from the current set, so the shadows of a kept update do not leak into them.
     - ``top_review2_init_level_small``, ``top_arfm_retarget_*``, ``recfg_arfm_busy``
   * - R3-7
     - An INIT_REQ refused for latency, and repeated after MR2 is corrected.
     - medium, if reachable
     - Safe apart from row R3-2. The refused write leaves INIT_REQ low, so ``init_seen_q`` in ``chw_recfg`` stays low and the repeated write gives the first INIT_REQ cycle. That cycle copies the shadows and takes the ARFM level as they then stand. Each write arms the map check and logs its own latency and ARFM level events.
     - ``top_latency_range_init_*`` (five refusals, then initialization)
   * - R3-8
     - A reset in mid-update, between the copy and the commit.
     - medium, if reachable
     - Safe. Both sets, the kept flag and the register block share the synchronized reset, so no copy outlives it, and the next INIT_REQ loads the current set. The checker's unreset flops sample the reset values during the reset, which spans at least two edges.
     - ``recfg_reset_mid_mrs``, ``top_reset_*``
   * - R3-9
     - ECC_EN and the MR8 bits in the copies.
     - medium, if reachable
     - Safe. ECC_EN reaches the data paths only through a commit, which takes it from the current set, or in the INIT_REQ cycle from the shadow that the same cycle copies. Both sets hold the MR8 ARFM and WDQS2CK bits at zero, and every MR8 target replaces them with the lane's level and WDQS2CK. The other MR8 bits of an ARFM or training write come from the current set, which matches the device.
     - ``recfg_update_copy`` (ECC_EN of each request), ``a_commit_from_copy``
   * - R3-10
     - INIT_REQ while DEV_ARFM is 0, LEVEL is 1 and MR2 of the last channel is 64, so an ARFM level refusal and a latency refusal meet, with a map report of an earlier write beside them.
     - low, if reachable
     - Safe. Both events of one write leave their flops in the cycle after its access cycle, in slots 0 and 2 plus the channel of the class 9 log, and a map report (slot 1) comes 3 to 12 cycles after its own write, so it can meet them only from an earlier one and still ranks between them. A probe on the register bench read 2 in ERR_COUNT9 and 0x00000001 in ERR_LAST9 in both builds, as the register document gives.
     - probe, not kept; ``top_latency_range_*``
   * - R3-11
     - UPDATE_BUSY against the copies: a STATUS read right after the UPDATE write, and a shadow write right after a read of 0.
     - medium, if reachable
     - Safe. The write completes at the end of access cycle A, the lane loads the pending set and the kept flag at the end of A + 1, and UPDATE_BUSY is high from A + 2, where the first read after the write forms its word. The bit falls in the cycle after the commit, together with the committed set, so a shadow write after a read of 0 waits for the next request.
     - ``a_busy_from_request``; ``recfg_update_copy``; ``top_review2_shadow_race_small``
   * - R3-12
     - The new compare and multiplexer paths against 2,083 ps.
     - medium, if reachable
     - Met in the unit runs at the slow corner. ``chw_recfg`` (four channels, 17,205 cells) meets with 26 ps by the layout estimate, against 70 ps in the verification document's earlier table. Its worst path is still ``pack_recfg_mrs_grant`` to ``timing_q``, 8 cells after the port buffer. The new enable of the current set runs 18 cells from the same grant through the next state to 344 flops per lane and has 191 ps before repair. ``chw_csr`` meets with 46 ps on its read multiplexer, and none of the flops behind the range compare is among its 20 worst endpoints, which start at 411 ps before repair. By our count the compare is 2 levels per field and the INIT_REQ gate and the lowest-channel pick add 3 to 4. The grant's real arrival from the slot packer was not timed, and the README's known issue on grant inputs at 800 ps applies to the new path as well.
     - ``make synth-units`` (the two units only)
