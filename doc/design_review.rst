=============
Design review
=============

The architecture was reviewed before design work by working concrete cases
through it. Every finding below was shown with a failing case and was fixed in
the architecture before the RTL was written. The R rows and the two notes come
from the review of the plan, the S rows from a second review of the revised
plan, rows R13 to R17 from a review of the revision that followed the
first synthesis, rows R18 to R22 from a review of the revision that
followed the full-size synthesis, and rows R23 to R27 from a review of
the revision of the stage-1 bank policy. Rows T1 to T3 come from a reading of the
RTL, and T1 and T2 and the switch half of T3 were shown with failing
top-level tests before they were fixed. Rows T4 to T11 come from tests at the
top-level ports of the RTL, and each was shown with a failing top-level test. The last column names the test or run that covers each case. Top-level
tests are named as in the test list, unit tests by their unit.

.. list-table::
   :header-rows: 1
   :widths: 5 33 11 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A partial write merges into an open entry whose word read is still
       waiting, the scheduler issues the entry without the new bytes, and the
       write is lost.
     - Data corruption
     - An entry closes to merging in the cycle it is selected, and an entry
       with a merge or fill pending is not a candidate. Two read-modify-writes
       of one word are serialized or bypassed.
     - ``ordering_partial_merge_at_issue``, queue unit test (back-to-back
       merges into one word), ordering models
   * - R2
     - A fill read of a newer partial write issues before an older full write
       to the same line and writes stale bytes back over it.
     - Data corruption
     - A fill read is ordered like a read enqueued at that moment. It takes its
       bytes from an older complete entry or waits for that entry's write
       command.
     - ``ordering_pinned_fill``, queue unit test, ordering models
   * - R3
     - A read that matches a write entry with unstrobed words waits for a full
       line that never comes and blocks its ID for good.
     - Hang
     - An entry that lacks bytes fills them before it forwards, and keeps its
       own word mask for DRAM.
     - ``ordering_narrow_write_read``, ``ordering_forward_unstrobed``,
       queue unit test
   * - R4
     - Readiness two cycles old and a mask of only the previous cycle's
       commands let two activates to one layer break tRRD, or hit one bank.
     - Illegal command
     - Candidates are compared against the commands of every cycle between
       the readiness snapshot and the pick.
     - scheduler unit test (back-to-back candidates to one layer and one
       bank), stack-model checks in every top-level test
   * - R5
     - Fill data returns while write issue owns the only read port of the
       write buffer and has nowhere to go.
     - Hang or data corruption
     - Two copies of the write buffer give write issue its own read port, and
       a fill read issues only with a holding-buffer line reserved.
     - ``ordering_fill_during_drain``, queue unit test, pipeline model
   * - R6
     - A double-bit error inside a partial-write read-modify-write is
       forwarded with OKAY and copied to a spare row as a valid codeword.
     - Silent data corruption
     - A poison flag per word travels with forwards (SLVERR), copies and
       write-backs, and is cleared by a write that strobes the whole word.
     - ``ecc_dbe_in_rmw``, queue unit test
   * - R7
     - Self-refresh cleared the refresh debt, so repeated timing switches let
       a layer postpone refresh without end.
     - Data loss
     - The timers stop and the debt is held through self-refresh. A refresh
       forced at entry is issued first after exit. Software and idle entries
       wait until no refresh is forced, so only a switch enters with one.
     - refresh and power unit test (debt held through self-refresh, no SRE
       while a refresh is forced), ``power_down_self_refresh``,
       ``switch_refresh_owed`` (six switches with refresh owed and writes
       above the high watermark, listed as a known failure)
   * - R8
     - A turnaround check on absolute slot numbers locks out reads after a
       write in a layer's last slot, or breaks the gap at counter wrap.
     - Hang or bus conflict
     - Signed distances from the current cycle to each direction's latest
       beat, saturating in the past.
     - ``slot_turnaround_last_slot`` (2, 4, 8 layers, both rates), slot
       engine unit test (long run past counter wrap)
   * - R9
     - A saturating write stream always has a ready write above the low
       watermark, so a queued read never issues.
     - Hang, target missed
     - An entry of the other direction past the age cap forces a switch after
       at most ``SWITCH_AFTER`` more column commands or cycles without a
       column candidate.
     - ``sched_write_stream_age_cap``, scheduler unit test
   * - R10
     - With eight independent layers the burst spread plus a seven-cycle path
       gives an idle read latency of 14 to 15 cycles.
     - Target missed
     - Map and sparing in one stage, an idle fast path into select, decode
       straight into the R register. Eight independent layers at half rate is
       reported as a miss.
     - ``perf_read_latency`` (each configuration)
   * - R11
     - With power-down enabled the idle read first waits for PDX and tXP after
       it reaches the queue.
     - Target missed
     - PDX starts as soon as ARVALID or AWVALID is seen.
     - ``perf_read_latency`` (every round starts from power-down)
   * - R12
     - One-hot bank vectors and their candidacy logic put the queue near
       100,000 cells.
     - Area
     - A 7-bit bank index per entry and a lookup of the one command it needs.
       Unit-by-unit pnr at 16 plus 16 entries, full-size synthesis.
     - Cell counts of the queue alone (Yosys) and the full-size ``make synth``
       of ``lmc_top``
   * - R13
     - Stage 2 masks only the bank of the command in the issue register. Two
       reads to different banks of one layer, picked in consecutive cycles,
       share that layer's slots. ACTs to one layer break tRRD the same way,
       merged reads break tCCD_L, and a read follows a write inside tWTR.
     - Illegal command
     - Stage 2 masks every scope in which the issued command starts a rule:
       its bank, its layer for ACT, REFPB and an independent column command,
       its bank group in the merged rank, and the whole channel for
       channel-wide commands. A column command also masks every column
       candidate of the other direction.
     - Stack-model checks in ``random_indep4``, ``random_indep8``,
       ``random_merged4``, ``random_merged8``, ``random_indep2_half`` and
       ``random_merged4_half``, checker assertion ``a_col_back_to_back``,
       scheduler unit test (phases with back-to-back candidates to one layer,
       one bank and the merged rank, against a cycle-exact reference)
   * - R14
     - A write entry is a scheduler candidate while a host write to another
       word of its line merges into it in the cycle it is selected. The write
       command reads the line before the new word lands, the entry frees, and
       the new bytes are lost after their B response.
     - Data corruption
     - An entry closes to merging for good from the first cycle the scheduler
       may select it (``sched_queue_wr_closed``), for its write or its fill
       read.
     - queue unit test (partial writes to a line in every cycle around its
       selection under write drain), checker assertion that no merge meets a
       selectable entry, ``ordering_partial_at_selection`` (partial writes to
       hot lines in every cycle around their selection under write drain)
   * - R15
     - With the write queue full, a host write to a row under copy is held and
       a copy read of the same line passes it into the read queue. The read
       misses the write, and the spare row gets the old line.
     - Data corruption
     - A request passes a held request of the other direction only when their
       lines differ, a mirrored write counting both its rows.
     - address map unit test (one direction full, same-line requests behind a
       held one, every handover checked against the rule) and the map
       checker's assertions that a request passes only on another line and
       that the oldest goes by the second cycle its direction is ready,
       ``queue_held_direction`` (a write held behind a full write queue, reads
       to other lines passing it and a read of its line waiting),
       ``sparing_live`` (a row copied live while the write queue is full and
       host writes go to columns not yet copied, no stale read)
   * - R16
     - Occupancy counters that move by one miss a cycle with two frees, drift
       upwards, and stall the port at 64 over an empty queue.
     - Hang
     - Counts add the allocations and subtract every free of the cycle.
     - queue checker assertion that each count equals the allocated entries,
       in every test that contains the queue. Queue unit test of a pinned
       forward freeing beside an issue in one cycle. ``queue_outstanding_64_64``
       holds 64 reads and 64 writes at once
   * - R17
     - From power-down with eight independent layers, a fast path that offers
       an idle read once on stage-1 readiness either breaks tXP or falls back
       to the queue, 13 to 14 cycles beyond RL.
     - Target missed or illegal command
     - The fast path uses the readiness registered for the current pick and
       offers the read again until stage 1 holds it.
     - ``perf_read_latency`` (from power-down, every full-rate
       configuration), scheduler unit test (idle phases in four
       organizations)
   * - R18
     - A hold applied after the pick. In the merged rank a forced refresh of
       one bank blocks its activates while a high-QoS read to that bank,
       queued after the refresh snapshot, wins the row pick every cycle and is
       dropped at the final enable, so the snapshot requests never get their
       ACT and the refresh debt passes 8.
     - Hang, refresh debt
     - Holds narrower than a port are ANDed into the registered stage-1
       candidacy, and the final enable keeps only holds that stop a whole
       port or the channel.
     - ``sched_forced_refresh_late_qos``, stack-model debt check in every
       test
   * - R19
     - A bank's idle close and an idle fast-path read to that bank are granted
       in one cycle, so a PRE and a RD reach one bank together. A refresh
       precharge can meet the fast path the same way.
     - Illegal command
     - No idle close and no refresh precharge go to the bank of a valid
       fast-path read, by one compare of registered bank indices.
     - ``sched_idle_close_fast_path``, scheduler unit test
   * - R20
     - The precharge veto and the column hold are read through the grant. The
       oldest row candidate is vetoed by a hit stream to its bank, port 0
       grants it every cycle and drops it, and activates for other banks
       never issue.
     - Throughput loss, starvation
     - The veto and the hold are ANDed into stage-1 candidacy. Only the
       auto-precharge choice is read through the grant.
     - ``sched_hot_row_merged``, scheduler unit test
   * - R21
     - PDX taken from a flop adds a cycle, which puts an idle read with eight
       independent layers 12 to 13 cycles beyond RL.
     - Target missed
     - PDX loads the port-0 command register from the AXI address valids and
       the power-down flag, with its reason in the constraint file.
     - ``perf_read_latency`` (from power-down, every full-rate
       configuration)
   * - R22
     - Misses to one bank wait behind a hit stream until the oldest is past
       the cap, then are served one per tRC, so the last waits about the age
       cap plus 78 cycles for every value of the cap.
     - Target missed
     - ``HIT_LIMIT`` bounds the hits and high-QoS column commands a bank
       serves while an older request needs another row. The defaults of
       ``AGE_CAP`` and ``HIT_LIMIT`` are derived in the specification.
     - ``sched_hot_row_bank_misses``, ``sparing_live``,
       ``refresh_all_bank_mode``
   * - R23
     - A bank is open on row A with a column served. A hit and then a
       conflict of the same class are queued. No entry counts itself, so the
       hit sees a conflict and no hit and is held, while the conflict sees a
       hit of its class and its precharge is vetoed. With refresh off the
       bank never moves again.
     - Hang
     - The same-bank matrices set the diagonal at allocation, so every entry
       counts in its own class, hold, veto and limit terms. Only the
       auto-precharge hit term leaves the entry out.
     - ``sched_hit_conflict_classes``, the ``sched_progress`` proof at two
       layers of two banks, and ``a_bank_progress`` of the scheduler checker
       in every simulation
   * - R24
     - In read mode a fill read from the write queue hits the open row while a
       host read needs another row of that bank. Reductions over one queue
       leave the host read a precharge candidate and the fill read unheld,
       and a PRE and a RD reach the bank together and break tRTP.
     - Illegal command
     - The read-with-write matrix is kept, and every policy bit names its
       peers. The class, hold, veto and limit terms take the current
       direction's requests of both queues, auto-precharge takes every
       request, and the hit-limit jump takes the entry's own queue.
     - ``sched_fill_conflict_sweep``
   * - R25
     - A per-bank flag passed through the issued entry's matrix row misses an
       entry allocated in the same cycle. A hit allocated in the cycle of the
       row's first RD is not held while a high-QoS conflict is a precharge
       candidate, and a hit allocated as the bank reaches ``HIT_LIMIT``
       escapes the limit.
     - Illegal command, wait bound
     - The used-row, limit-full and limit-closed flags stay per bank and are
       read through one lookup of the entry's registered bank index.
     - ``sched_hit_limit_arrival``
   * - R26
     - A cell budget of one third of the per-bank policy cannot follow, because
       each policy quantity spans every entry against every entry whether it
       is summed per bank or per entry, about eleven quantities of 128 by 128
       terms either way.
     - Budget
     - The budget is stated from the term count, both generic cell counts are
       reported, and the gate is the full-size ``lmc_top`` at 3.0 ns.
     - Generic cells of ``lmc_sched_policy`` alone at 64+64 entries
       (Yosys ``synth -flatten -noabc``): 557,219 per bank, 474,659 per
       entry. Full-size ``lmc_top`` in ``make synth`` (see the README)
   * - R27
     - The share of traffic on one row above which no scheduler keeps the
       wait bound was taken at the reset ``HIT_LIMIT`` of 2, about 8 % with
       four layers, while the DRAM itself allows about twice that.
       ``sparing_live`` at 10 % lies between the two and would have been
       reported as infeasible instead of fixed.
     - Target eased
     - The specification gives two capacities of a bank that serves two rows
       in turn, the DRAM's and the design's at ``HIT_LIMIT``, each as a share
       of traffic with and without the write mirror. The hot-row tests run at
       the reset values and at the organization's values. Below the DRAM's
       share, a miss at the organization's values is a design fault.
     - ``sparing_random_indep4``, ``sparing_random_merged4`` (the
       requirement's traffic), ``sparing_live``, ``sparing_live_org_indep4``,
       ``sparing_live_org_merged4``, ``sched_hot_row_bank_misses``,
       ``sched_hot_row_bank_misses_org``, and sweeps of the hot-row share in
       ``sparing_live`` and ``sched_hot_row_bank_misses`` in both
       organizations at both settings (see the README). The bound is missed
       below the DRAM's share at the organization's values, and with four
       merged layers under the requirement's traffic (all listed as known
       failures)
   * - N1
     - Host writes that keep hitting a column whose copy is in flight restart
       its copy without end.
     - Hang
     - After four restarts, writes to the column are held until its copy
       completes.
     - address map unit test (hold after four restarts), sequencer unit
       test, ``sparing_restart_limit``
   * - N2
     - The APB side sees a core reset late, so a transfer near it may complete
       either way with no stated bound.
     - Specification gap
     - The specification states the window in ``pclk`` cycles. A core reset of
       one to two ``pclk`` periods is tested.
     - register unit test (core resets shorter than one ``pclk`` period),
       ``reset_each_domain_first_cycle`` (core resets of one and four ``clk``
       cycles, APB completions classified by ``pclk`` edge around both edges
       of a core reset)
   * - S1
     - A write held at the sparing stage after four restarts blocks the copy
       write that would release it, because copy requests enter the pipeline
       behind it.
     - Hang
     - Copy-engine requests bypass a stalled sparing stage, and host requests
       keep their order.
     - address map unit test (copy request past a held write), both
       ordering models, ``sparing_restart_limit``
   * - S2
     - A spurious read-valid beat shifts later bursts in a layer's
       expected-burst FIFO, so wrong data returns with OKAY.
     - Silent data corruption
     - Each beat's owner and index come from its command's slot and RL (a
       calendar). A valid beat outside an expected slot, or a missing one, is
       a PHY data error and shifts nothing.
     - ``phy_spurious_valid``, ``phy_missing_beat``, slot engine unit
       test
   * - S3
     - An entry past the age cap whose bank starts a refresh waits tRFC more
       and exceeds the cap plus 64 cycles.
     - Target missed
     - Before a refresh starts, requests to its banks that would pass the cap
       before it ends are served first. Refresh is forced at a debt of 5 so
       this stays within the limit of 8. Still open: polite refreshes that
       follow a forced one two to three cycles apart strand the requests
       that are still in the request pipeline (136 cycles against 128).
     - ``sched_refresh_age_cap``, ``refresh_all_bank_mode`` (both listed as
       known failures)
   * - S4
     - An APB reset during a write changes the address and data while the core
       samples them, and corrupts a register.
     - Data corruption
     - The payload sits in ``pclk`` flops without reset and stays unchanged
       until the core has seen the request fall, so an interrupted write takes
       effect completely or not at all.
     - register unit test (APB reset in mid-write)
   * - T1
     - A timing-set switch is committed a few cycles after PDE. The refresh
       and power unit takes the stack out of power-down when it sees the
       quiesce, while the sequencer, from its own copy of the power state,
       still presents a PDX, which can never be legal again. Every entry and
       every refresh stays held. In software self-refresh the switch ran
       while ``CTRL.SR_REQ`` was still set.
     - Hang
     - The bank engine alone keeps the power state. The sequencer never
       presents PDX, presents SRE only on an awake stack with the refresh and
       power unit idle, and starts a switch only with ``CTRL.SR_REQ`` clear.
       A presented sequencer command must be accepted within a bound.
     - ``switch_pde_indep_3`` to ``_7``, ``switch_pde_merged_3`` to ``_8``,
       ``switch_sr_indep``, ``switch_sr_merged``, sequencer unit test, switch
       model (fault 4)
   * - T2
     - Power-down and idle self-refresh entry judge idleness from the
       scheduler's view of the queues alone. A request in the host port or
       the address-map output register, or a write whose W beats are still
       arriving, does not keep the channel awake, so with a short
       ``POWER.PD_IDLE`` a PDE is issued while a request waits for its column
       command.
     - Latency, specification
     - The host port and the address map each give the refresh and power
       unit a registered idle flag, and entry needs both. An entry decided
       in the cycle before an AXI address valid is withheld by the scheduler
       at row port 0 (``pwr_sched_yield``).
     - ``pd_entry_read_indep``, ``pd_entry_read_merged``,
       ``pd_entry_write_indep``, ``pd_entry_write_merged``, refresh and power
       unit test
   * - T3
     - A timing-set switch committed during training does not wait for it,
       and a retrain can be granted while the stack is in power-down, because
       the retrain quiesce waits for closed banks only.
     - Protocol
     - The PHY interface grants a retrain only on an awake stack with the
       power unit idle and tXP or tXS passed, and it and the sequencer
       exchange registered training and switch flags, so whichever starts
       first finishes before the other begins.
     - ``train_switch_indep_20``, ``_30``, ``_40``, ``train_pd_indep``,
       ``train_pd_merged``, ``train_pd_entry_indep``, ``train_pd_entry_merged``,
       ``train_sr_soft_indep``, ``train_sr_idle_indep``, sequencer unit test
       (training races), stack model check of tXP and tXS before the retrain
       acknowledge
   * - T4
     - A write held on a full write queue stops every later read. The flag
       that the held request has seen room in its queue is set from the ready
       that the request leaving the head takes in the same cycle, so no read
       is offered past the held write until a write entry frees.
     - Latency, specification
     - A ready counts as room for the next head only in a cycle whose offer
       had the other direction or none. Checker assertion ``a_pass_offered``
       states the passing rule.
     - ``queue_held_write_reads_pass``, ``queue_held_read_writes_pass``,
       ``queue_held_write_same_line`` and their ``reduced_`` runs,
       address-map unit test
   * - T5
     - With ``WR_LOW_MARK`` at or above ``WR_HIGH_MARK`` the scheduler enters
       write mode at the high mark and leaves it at the low mark in the next
       cycle, and so on every cycle, so no column command issues and the
       channel hangs.
     - Hang
     - Write mode is left at the low mark only while the occupancy is also
       below the high mark.
     - ``sched_marks_equal_1``, ``_9``, ``_40``, ``sched_marks_low_above_high``,
       ``reduced_sched_marks_equal_9``,
       ``reduced_sched_marks_low_above_high``, scheduler unit test
       (``marks-equal``, ``marks-inverted``)
   * - T6
     - In the 16+16 build the reset ``WR_HIGH_MARK`` (48) lies above the
       write-queue depth, so a full write queue never turns the scheduler to
       writes, and once reads pass a held write that write can wait far past
       the bound.
     - Latency
     - Both marks are lowered by the excess of ``WR_HIGH_MARK`` over the
       depth, so a full write queue always reaches the high mark.
     - ``reduced_sched_held_write_wait`` over ten seeds (four miss the bound
       by up to 20 cycles, listed as known failures),
       ``sched_held_write_wait``, scheduler unit test (``marks-above-depth``)
   * - T7
     - ``TSn_LAT`` accepts any 6-bit ``WL`` and ``RL``. With ``WL`` 3 the
       write path sends words with the check bits of other data, and with
       ``WL`` 1 or 2 write beats miss their slots.
     - Data corruption
     - A write of ``TSn_LAT`` with ``RL`` below 2 or ``WL`` below 4 ends with
       ``PSLVERR`` and has no effect. Checker assertion ``a_latency_served``.
     - ``dram_latency_refused``, ``dram_latency_wl4_rl2``, ``_wl4_rl3``,
       ``_wl6_rl6``, ``_wl8_rl4``, stack model check of the check bits of
       every written word, register unit test
   * - T8
     - A bank closed by a column command with auto-precharge counts as
       closed for PREA at once, so the PREA of a training, switch,
       self-refresh or reset quiesce can come before ``tp`` and cut the
       write recovery short.
     - Data corruption
     - A bank with a pending auto-precharge holds PREA until its precharge
       timer ends, as it holds a PRE.
     - ``dram_prea_retrain_indep4``, ``dram_prea_switch_indep4``,
       ``dram_prea_self_refresh_indep4``, ``dram_prea_reset_indep4``,
       ``dram_prea_long_twr_indep4``, ``switch_refresh_owed_drain``, stack
       model check of PREA against ``tp``, bank-timing unit test
   * - T9
     - REFAB carries the layer's per-bank refresh pointer in
       ``phy_row_bank`` after a commit from per-bank to all-bank refresh.
     - Protocol
     - REFAB carries bank 0.
     - ``dram_refab_bank_indep4``, ``dram_refab_bank_merged4``,
       ``commit_sched_fields`` and its seeds, stack model check of unused
       command fields, scheduler unit test (``all-bank-refresh``)
   * - T10
     - ``ERR_DECERR`` loses counts when reads and writes beyond the capacity
       end in the same cycles, because two events a cycle pass through a
       saturating carry into a count of one a cycle.
     - Counter
     - The host port passes a count of 0, 1 or 2 each cycle and the counter
       adds it.
     - ``decerr_count_mixed``, ``decerr_count_writes``, ``decerr_count_reads``
   * - T11
     - Under uniformly random traffic with 64 reads and 64 writes open and
       four independent layers, a request in the snapshot of a forced refresh
       misses its column command within the serve window, because the window
       counts from the forcing whatever the scheduler issues and nothing
       keeps the request's direction or bank. The refresh then adds tRFCpb
       and tRCD to a request already past the cap.
     - Latency target
     - Not fixed. Two attempts held the direction for the snapshot's
       requests while the window runs. Both met the bound without a copy but
       made waits with a live row copy and the merged all-bank case worse, so
       neither is in the design. The specification states the window as the
       design keeps it.
     - ``wait_bound_random_indep4``, ``wait_bound_copy_indep4`` and their
       balanced forms over listed seeds (known failures with their figures)
