Design review
=============

The plan was reviewed before design work with only the requirements and the plan at hand.
Concrete cases were worked through it, and each fault that could be shown became a row below.
A second review of the plan added cases R15 to R19, a review of the activation cadence and the
batch budget added R20 to R23, and a review of the change to line entries added R24 to R29.
Each row gives the failing case, its severity, the fix in the design and the test or run that
covers it, with its state (pass, or known to fail). A row whose test is known to fail is also
listed in "Pontarlier-DMC", section "Known issues".

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - An older burst of one port holds every read-buffer slot of channel 0. A younger burst of
       another ID gets its first granule back from channel 1, the R arbiter starts it, and its
       channel-0 granule never gets a slot. The port hangs.
     - High
     - A burst starts on R only when every granule holds a slot, or when it is the port's oldest
       unfinished burst.
     - port_lock, top_rr_lock (both pass)
   * - R2
     - A full write W1 and a younger partial write W2 to one address are queued. A read issued
       after W2's B forwards from W1 and misses W2's bytes.
     - High
     - The youngest matching unissued write decides. Forward only from a full write, otherwise
       wait for it and flag it for flush.
     - queues_full_partial, ch_hazard, Murphi message model (all pass)
   * - R3
     - A write's lookup sees read entry 5 unissued while entry 5 issues in the same cycle. The
       write then waits on entry 5's next occupant, or forever while the scheduler is stopped.
       The mirror case hangs a read.
     - High
     - Dependencies found by the lookup are cleared by the issue vectors of every cycle between
       lookup and queue write.
     - Murphi pipeline model, queues_same_cycle, ch_hazard, formal ordering proof, unbounded
       (all pass)
   * - R4
     - Open page, bank 3 has row 7 open. An older conflict picks PRE for bank 3 while the column
       pick takes a hit on row 7 in the same cycle, so the RD reaches a precharging bank.
     - High
     - Never a row and a column command to one bank in one cycle. A bank with a column-ready
       entry is a PRE candidate only when refresh, a promoted entry or a display-critical entry
       forces the close, and then its column commands are masked.
     - ch_openpage with the device model (passes)
   * - R5
     - With row commands fixed in phase 0 and column commands in phase 1, a column-to-row
       distance of N cycles is 2N-1 nCK, so tRTP of 4 cycles gives 7 nCK against 7.5 ns.
     - High
     - Timing is kept in nCK and every command goes in its earliest legal phase.
     - ch_phase with the device model (passes)
   * - R6
     - The map changed bank group every 32 bytes, so a random 64-byte access needed two
       activations and tRRD rounded to 3 cycles capped random traffic at 50 to 67%.
     - High
     - Every aligned 64-byte line stays in one bank and row, and activations are placed at
       command-clock granularity (80% activation ceiling).
     - top_perf_random (known at seeds 1 to 3, 48.0 to 48.9% against 65%)
   * - R7
     - A PHY update or maintenance sequence granted with refresh debt at its limit outlasts the
       margin and a deadline is missed. A pending switch let one channel idle while the other
       finished its sequence.
     - High
     - A sequence is granted only while the debt leaves room for its programmed length. A
       pending global request stops new per-channel grants, then takes both channels at once.
       Debt overflow interrupts, and a timed-out handshake leaves the device in self-refresh.
     - ch_refresh_pair pushes the debt to its limit with a long PHY update, ch_phyupd,
       top_lp_switch_postponed (all pass)
   * - R8
     - An AR accepted in the first cycle after reset is scheduled to an uninitialized device,
       and its orphan read tag later takes the init list's MRR data.
     - High
     - Channels stay uninitialized after reset. Ports accept and hold requests, and admission
       and refresh wait for the END entry of the init list.
     - top_reset_first_cycle (passes)
   * - R9
     - With bank-pair refresh a round is 8 REFpb, but REFab subtracted 16 from the debt and hid
       a tREFI of debt.
     - Medium
     - REFab subtracts the programmed number of per-bank refreshes in a round.
     - ch_refresh_pair with the device model (passes)
   * - R10
     - Serving every queued request before a switch made its time depend on the queues (80
       requests to one bank take about 2,700 cycles).
     - Medium
     - Only issued commands are drained. Queued entries stay and resume at the new set point,
       and the age-cap lead covers the switch.
     - top_perf_switch (passes, 48 to 66 cycles at seed 1)
   * - R11
     - The age cap only raised priority. Two aged requests to one bank behind a stream of hits
       issued 38 cycles past the cap.
     - Medium
     - Entries are promoted at the cap less a lead that the specification derives from the
       timing set. Display-critical ranks above promoted.
     - age-cap monitor in every channel and top test, ch_agecap (pass)
   * - R12
     - The one-cycle pick loop was about 16 logic levels against about 13 that fit at the slow
       corner.
     - Medium
     - The pick registers a one-hot grant, the field mux and timer loads follow a stage later,
       and the last grant is masked conservatively in the next pick.
     - make synth and make sta. The pick is pipelined behind registered candidacy, and the
       whole design meets 2.133 ns at WC before placement (figures in "Pontarlier-DMC",
       section "Measured results").
   * - R13
     - An error write burst admits no granule, so its DECERR B could pass an older good burst's
       B on the same ID.
     - Medium
     - A port sends B responses in AW order, error bursts included.
     - port_errors, top_errors (both pass)
   * - R14
     - Four of the 48 read entries are kept for the display class, so ordinary traffic has 76
       entries.
     - Low
     - No change. The 80 requests in flight are the 48 read and 32 write entries, and display
       traffic is traffic too.
     - None needed
   * - R15
     - One port sends two full writes to one address, the first at urgency 0 and the second at
       urgency 3. The second is looked up before the first reaches its queue, finds nothing,
       and issues first on urgency, so the device keeps the older data.
     - High
     - Each new granule is also compared with the granules admitted in earlier cycles that are
       still in the admission pipeline, and a match becomes a dependency on the queue index
       already allocated.
     - queues_rising_urgency, Murphi pipeline model, formal ordering proof (all pass)
   * - R16
     - Channel 1 is in power-down when firmware starts a frequency switch. The switch waits for
       the channel to wake, but the wake is a per-channel sequence that is not granted while a
       global request is pending, so the switch hangs.
     - High
     - Power exits are still granted while a global request is pending, and the global sequence
       takes a channel only when it is awake, or in self-refresh for a frequency change.
     - top_freq_powerdown, top_lp_switch_lowpower (both pass)
   * - R17
     - Three ports saturate a channel at high urgency and a fourth sends one read at urgency 0.
       Each free entry goes to the higher class, so the read is never admitted, and an age cap
       that counts only queue entries never sees it.
     - High
     - The age starts when the granule is presented to admission. Past ``QOS_ADMIT_AGE`` it is
       admitted ahead of every class but display, and the wait counts in the cap and its lead.
     - queues_random checks the class order, top_starve_admit (both pass)
   * - R18
     - A port streams through one row of four banks with hits always pending. A display read
       to another row of one of those banks becomes critical, but a bank with a column-ready
       entry may only be closed for refresh or an aged entry, so the read waits for the
       stream and misses its 400-cycle budget.
     - High
     - A display-critical entry may force its bank closed and masks that bank's other column
       commands, as refresh and promoted entries do.
     - top_display_stream, top_perf_display (both pass, latencies in "Pontarlier-DMC", section
       "Measured results")
   * - R19
     - presetn falls while an APB write is crossing. The controller side has already seen the
       request and writes a cleared or half-changed address and data into a live register.
     - High
     - The crossing's request and payload on the APB side are reset from the controller reset
       synchronized to pclk, not from presetn, so an interrupted access finishes whole, its
       response is dropped, and the next access waits for it.
     - regs_apb_reset, top_apb_reset (both pass)
   * - R20
     - ACT2 went in the next free phase. At a change of direction one ACT2 came 2 nCK after its
       ACT1 and the next one 1 nCK after its own, so the two ACT2s were 4 nCK apart while their
       ACT1s kept tRRD of 5. Reads streaming in phase 0 also won every phase conflict, so each
       ACT1 slipped to phase 1 and a spacing of 5 nCK became 6.
     - High
     - ACT2 goes exactly one cycle after its ACT1, in the same phase, so the spacing between
       ACT1s equals the spacing between ACT2s. An ACT1 takes the phase in which its spacing
       expires and the column command moves to the other phase. The device model checks tRRD
       and tFAW between ACT1s and, separately, between ACT2s.
     - Device model in every channel and top test, with the exact placement of ACT2 (passes).
       ch_act_cadence checks every ACT1 against the tRRD and tFAW limits (passes)
   * - R21
     - The pick counted tRRD from its own grant but could not know the phase the issue stage
       would choose, so a released ACT1 could break tRRD or find no legal phase.
     - High
     - The pick assigns the phase of every grant and keeps the channel-wide spacings (tCCD_S,
       tRRD, tFAW and the second-part slot) as counters loaded from the phases it assigned. The
       issue stage never moves a command, and every drop is counted.
     - Device model under random traffic (passes). The cycle account of the performance tests
       counts the drops of the scheduler's per-cycle drop count (none in the random window of
       top_perf_random at seeds 1 to 3)
   * - R22
     - The budget for random traffic took a change of direction as about 30 nCK. It is 36 nCK
       (32 write to read and 4 read to write), so a round of 20 write and 40 read granules has a
       ceiling of 77%, not 80%.
     - Low
     - The budget uses the 77% ceiling. The specification recommends ``WR_HI`` 30 and ``WR_LO``
       16 ("Pontarlier-DMC interface specification", section "Read and write batches"),
       because a write batch keeps its activations going only while about 16 writes are
       queued.
     - ch_wr_watermark checks where write batches start and end (passes). The performance
       tests program the recommended values and print the mean batch length in each direction
   * - R23
     - With tRRD of 5 nCK an activation every 2.5 cycles takes 0.8 row slots per cycle for ACT1
       and ACT2, so a PREPB per row miss does not fit and the activations slip to one every
       3 cycles. Column commands to one bank group are tCCD_L (4 nCK) apart, so a column stream
       that stays in one bank group reaches only half the data rate.
     - High
     - A column command to a row that no queued entry hits carries auto-precharge, which needs
       no row slot. The pick alternates bank groups between consecutive column commands.
     - ch_act_cadence prints PREPB and auto-precharge counts next to the ACT1 spacing, and the
       performance tests print ACT, PREPB and auto-precharge counts and the tCCD share of the
       cycle account (ch_act_cadence passes with no PREPB under the closed policy)
   * - R24
     - A queue entry holds a whole 64-byte line. A write entry sends the WR of its first
       granule, and the write batch then ends for a display-critical read. A read of the
       line's second granule, whose dependency the first WR has cleared, hits the open row and
       returns the old data, and the bank stays open for the unsent WR through the read batch.
     - High
     - The second column command of an entry is granted as soon as the device timing allows
       (tCCD_L after the first, and tCCDMW after the last masked write to the bank), ahead of
       every other column command of either direction, and no change of direction, sequence
       or stop comes between the two. Hazards, forwards, promotion and the age cap count an
       entry as issued only at its last column command.
     - top_line_second_col, ch_line_second_col (both pass)
   * - R25
     - The write queue holds 30 to 32 entries. The last WR of a write frees its index while a
       read still forwards from that line of the write buffer, and a new write to another
       address takes the index and overwrites the line before the forward has read it.
     - High
     - A write-queue index is freed only when its entry has sent its last column command, its
       line has been fetched and every forward from it is done.
     - ch_line_free_index, top_line_free_index (both pass)
   * - R26
     - A four-beat WRAP read at 0x60 returns its beats from 0x60, 0x00, 0x20 and 0x40. Split
       by lines, the line at 0x40 holds the first and the last beat, so no order of the two
       accesses returns the beats in burst order.
     - High
     - An access holds granules that are consecutive in beat order and ascending within one
       line, so a WRAP burst is also split at its wrap point, and the slots return in that
       order.
     - top_line_wrap and port_wrap, with WRAP splits of two and four beats at every start
       beat (both pass)
   * - R27
     - The switch sequence named REFab before the precharge of all banks, so with rows open the
       REFab would go to open banks or never become legal.
     - Low
     - A switch closes every bank with PREAB before its REFab, which is the order of the
       sequence in "Pontarlier-DMC interface specification", section "Frequency change". The
       RTL needed no change.
     - top_lp_switch_postponed, top_weak_switch_preab (both pass)
   * - R28
     - The random test configures no display port, but four read entries were always kept for
       display-critical reads, so the random traffic could use only 44 of the 48 read entries.
       A tolerance of two points on the random figure would also have accepted 64.9%.
     - High
     - The four entries are kept only while a display port is configured. The random figure is
       judged against 65%, and the performance tests print the mean occupancy of each queue.
     - top_perf_random prints the queue occupancy (known at seeds 1 to 3 for its utilization,
       see R6)
   * - R29
     - An urgent refresh blocked ACTs to every bank still due in its round. With per-bank
       refresh in any order that can be all sixteen banks at the start of a round.
     - Medium
     - An urgent refresh chooses one target, a closed bank first, blocks ACTs to that bank
       alone, closes it and refreshes it.
     - top_ref_urgent_open, ch_ref_urgent_open (both pass)

Faults found by tests after the review
--------------------------------------

These faults were not found by the review. Tests of the design, the formal progress proof or a
reading of the design showed them, and each was fixed in the design with the test kept.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - A port hands a granule of burst A to channel 0 and then a granule of burst B to channel 1.
       Channel 1 admits first, the single admitted count reaches A's mark, and A's B response
       leaves while its granule still waits in channel 0. A read sent after that B passes the
       write.
     - High
     - Handed and admitted granules are counted per channel, and a B leaves only when both
       channels have reached its marks.
     - top_fwd_isolation, top_partial_hit (pass)
   * - T2
     - A REFpb every tREFIpb restarts the power manager's idle counter, so an idle time longer
       than tREFIpb is never reached and the channel never enters power-down or self-refresh.
     - Medium
     - The idle time counts cycles without port traffic. Entry still waits for an idle
       scheduler.
     - top_lp_sr_idle, top_freq, top_freq_powerdown (pass)
   * - T3
     - Port 0 holds RREADY low. Its skid buffer fills, the shared forward queue stops at its
       head, and forwards to the other three ports wait for port 0.
     - High
     - One forward queue per port, and forwards read a second copy of the write data so a
       write-data fetch never blocks them.
     - ch_fwd_stall, top_fwd_isolation (pass)
   * - T4
     - A channel leaves self-refresh just before a switch to a set point with a longer TXSR. The
       switch's own SRX follows within the old TXSR of the previous one.
     - High
     - Sequencer commands wait TXSR of the set point in force after any SRX.
     - top_sr_switch, power_txsr_load (pass)
   * - T5
     - The PHY drops the data of a periodic MR4 read. Read data is paired with tags in issue
       order, so later port reads on that channel return the data of the read before them.
     - High
     - A periodic MR4 or oscillator read keeps its grant, so no port read issues behind it, until
       its data is back or the MRR timeout has fired and blocked the channel.
     - top_lp_mrr_timeout (passes)
   * - T6
     - A list leaves the DRAM reset pin low and a later list raises it. The bank machines still
       hold open rows and a running WCK, so traffic sends a column command to a closed bank.
     - High
     - While the pin is low the timing engine marks every bank closed and WCK stopped, and the
       queues drop their row hits, so the first access is an ACT and the first column command
       follows a CAS.
     - sched_reset_pin, top_lp_reset_pin, top_lp_mrr_timeout_list (pass)
   * - T7
     - A retraining list holds two REFABs. Each pays one refresh per bank, so the debt falls a
       round below the pull-in floor that the controller's own refresh keeps, and a list with
       nine or more REFABs would take every bank below the device's limit of -8.
     - High
     - A list REFAB waits on its channel until the debt left after it is at least seven rounds
       below zero. The missing round covers the spread of the round robin and the phase of the
       controller's interval against the device's.
     - top_cov_list_phases, top_cov_list_refabs (pass)
   * - T8
     - A read waits for a partial write, which is flagged for flush. The flush keeps the channel
       in write mode, against promoted reads too, until every flushed write has gone, so a run
       of reads to partly written granules holds an older read past ``SCHED_AGE.CAP``.
     - High
     - A promoted or critical read with clear dependencies ends a write batch after its minimum
       even while a flush is pending, and while such a read waits a flush starts a write batch
       only after the minimum read batch.
     - sched_early_wr and the age check of every sched and channel test (pass). The cap proof
       of the scheduler, run by hand, is not decided at depth 181 (see "Pontarlier-DMC
       verification", section "Scheduler progress").
   * - T9
     - A promoted miss waits for the row of its bank to close, but the forced close gives way to
       every promoted hit of the bank, so younger hits that keep arriving hold the miss for ever.
     - High
     - The forced close goes ahead after two column grants to the bank while it has a forced
       miss.
     - sched_agecap_stream, ch_prepb_protect and the age check of every sched and channel
       test (pass). The cap proof of the scheduler, run by hand, is not decided at depth 181.
   * - T10
     - ``MAINT_MR4`` is 700 and ``PWR_SR_IDLE`` 900. Every periodic MR4 read restarted the power
       manager's idle count, so an idle channel never reached self-refresh, and with power-down
       on it went in and out of power-down for each read.
     - Medium
     - The idle count looks only at the queues and admission. Maintenance and global sequences
       hold the entry back while they run but leave the count running.
     - top_soak_pd_to_sr (pass), top_soak_mixed seed 3 (pass)
   * - T11
     - A ZQ start goes out at set point 2 and a switch to set point 0 follows at once. The latch
       came 438 nCK after the start, timed with TZQCAL of set point 2, while set point 0 needs
       938 nCK.
     - High
     - The periodic engine counts the time since the ZQ start and compares it with TZQCAL of
       the set in force, also while it waits for the grant. The timing engine still keeps
       TZQCAL of the start, so the latch waits for the longer of the two.
     - top_soak_zq_switch, top_soak_power seed 2 (pass)
   * - T12
     - Both channels are in deep sleep at set point 2 when a switch to set point 0 is requested.
       The power manager waited TXDSM of set point 2 after the DSX and handed the channel over,
       and the switch's SRX came 716 nCK after the DSX against 2812 nCK at set point 0.
     - High
     - Sequencer commands, traffic and refresh wait TXDSM of the set point in force after a DSX,
       as they wait TXSR after an SRX.
     - top_soak_deep_switch, top_soak_power seed 1 (pass)
   * - T13
     - ``REF_CTRL2.SEQ_DEBT`` is 24 with ``POSTPONE`` 64 and ``URGENT`` 48, a setting the register
       rules take with ``PB_EN`` set. Under traffic the debt rests between 40 and 48, because
       refresh pulls in only on idle banks and turns urgent only at 48. A PHY update waited for
       room for more than 3000 cycles and oscillator readouts stopped.
     - High
     - While a PHY update, maintenance or power request waits only for room, the arbiter flags
       it to the refresh engine, which treats its target bank as urgent until the debt plus
       ``SEQ_DEBT`` is at most ``POSTPONE``.
     - top_soak_seq_room, top_soak_mixed seeds 1 and 2, top_soak_refresh seed 3 (pass)
   * - T14
     - A REFAB goes out at set point 2 just before the SRE of a switch to set point 0. The SRE
       waited TRFCAB of set point 2 (56 nCK), and the final SRX came 230 nCK after the REFAB,
       inside the 263 nCK that set point 0 needs. TSR, TMRD and the short spacings that block
       every command could end early the same way.
     - High
     - A spacing that a switch leaves running waits for the larger of its two values. The timing
       engine keeps the old one, and the arbiter holds the final SRX until TRFCAB, TSR, TMRD and
       the largest of TMRR, TMPC, TZQLAT and TXP of the new set have passed, as it already did
       for TXSR and TXDSM.
     - top_switch_refab, top_switch_refab_2to0, top_switch_refpb, top_switch_zq,
       top_switch_srx, top_switch_deep (all pass)
   * - T15
     - ``top_soak_refresh`` seed 1, pair mode. MR4 codes moved 3 then 1 between two periodic
       reads and the device's debt fell below -8 on channel 0. The device model changed its rate
       with the code at once, which no margin of the debt can follow, and the refresh engine kept
       the nCK left of its interval across a code change, so it ran up to the ratio of the two
       intervals in ticks off the device.
     - High
     - The device takes a new rate at the MRR of MR4 that returns it. The refresh engine takes
       the code of every MRR of MR4 (list reads too), keeps the share of the interval at a new
       code, and at a new TREFIPB after a switch's frequency handshake starts a new interval and
       takes back the ticks of the round under way, as the device drops that part of its round.
       Any other new TREFIPB keeps the share of the round, and each channel reads MR4 as soon as
       it starts to run.
     - sched_ref_rate, maint_list_mr4, maint_mr4_first, top_switch_mr4, top_switch_mr4_init,
       top_switch_refipb_load, top_verify_trefipb_load, top_soak_refresh seeds 1 to 3 (pass)
   * - T16
     - ``presetn`` falls inside the setup window of the ``pclk`` edge that starts an APB access.
       The start came from the pending and up flags, which ``presetn`` clears asynchronously,
       and it loaded the request, write flag, address and write data (46 flops), which
       ``presetn`` does not clear. Each flop could keep the old access or take the new one, so
       0x30 to ``CTRL`` followed by 0x1 to ``INT_STATUS`` could reach the registers as 0x31 or
       0x01 to ``CTRL``.
     - High
     - The payload is loaded in every cycle where the crossing is idle and holds from the edge
       that raises the request, so the request flop alone decides and the access starts whole
       or not at all. A controller reset at the edge of a response can split the APB side, so
       its pending flag is dropped outside an access phase and PSLVERR is driven only with
       PREADY, which leaves exactly one response.
     - No test can show it, because a zero-delay simulation never samples inside the window.
       The checker of pdc_apb_cdc asserts the structure (payload held while busy, and equal to
       the APB access at the request edge) in regs_apb_reset, regs_ctrl_reset and
       top_apb_reset (pass)
   * - T17
     - TCCDL of 7 nCK, mixed traffic. The second RD of an access is granted in phase 0 every
       third cycle and dropped, because the timers were loaded from every grant and the load of
       the dropped grant still blocked phase 0 when the pick placed it again. The entry stays
       pending and the direction never changes.
     - High
     - The engine's timers and the pick's tRRD, four-activate and tCCD_S counters load only the
       commands that went. The pick keeps a column's bank group out of phase 0, and out of phase
       1 when tCCD_L + q is above 5, two cycles after it, and candidacy three cycles after it.
     - sched_tccdl_5 to sched_tccdl_8, top_limits_tccdl seeds 1 to 3 (pass)
   * - T18
     - Set point 0 with four times the refresh rate in pair mode, so per-bank refresh loses
       ground and REFAB at ``AB_THRESH`` never brings the debt to ``POSTPONE - SEQ_DEBT``. No
       MR4 read in 8,000 cycles, and a PHY update never acknowledged.
     - High
     - The REFAB catch-up runs for every request that waits for refresh room (PHY update,
       periodic maintenance, power transition and global sequence). The REFAB starts at the
       lower of ``AB_THRESH`` and ``POSTPONE`` less its longest wait in refresh ticks, and
       refresh urgency no longer clears the scheduler's idle report, so a channel whose debt
       stays urgent can still ask for self-refresh. A periodic MR4 read is granted without
       refresh room, because it holds the channel only for the read.
     - ch_refresh_room, ch_refresh_room_sr, top_limits_mr4_starved, top_limits_phyupd_starved,
       power_mr4_room, top_probe_refresh seeds 1 to 10 (pass)
   * - T19
     - A request reaches admission one cycle before the PDE is sent. In the cycle it moves into
       its queue neither the admission flag nor the scheduler's idle flag shows it, so PDX goes
       10 nCK after the PDE instead of ``TCKE`` (8).
     - Medium
     - The wake term reads the queue counts as well, for every exit it decides.
     - power_pdx_queue, power_wake_queue, top_limits_pdx_wake (pass)
   * - T20
     - A ``TIMING_LOAD`` back to a shorter set while a PREPB waits on a spacing of the longer
       set. The engine checker took its bounds from the new set one cycle before its settled
       flag fell, and reported a PREPB held beyond its bound.
     - Low
     - Every check of the engine checker gated by the settled flag also requires the set to be
       unchanged from the cycle before.
     - sched_timing_load, top_limits_timing_load (pass)
   * - T21
     - A handshake times out in a set point's MR list during a switch. ``LIST_ERR`` with code 3
       was set but ``PHY_TIMEOUT`` was not, against the rule that every handshake timeout sets
       it.
     - Medium
     - Every list handshake timeout sets ``PHY_TIMEOUT``.
     - top_list_sp_timeout seeds 1 to 3 (pass)
   * - T22
     - The LEAD rule had no term for the lateness of an entry's second column, up to two cycles
       after its spacings. At the 7500 MT/s testbench set it gives 9,459 cycles, above the reset
       LEAD of 9,300.
     - Medium
     - The entry cost *C* counts two cycles for the second column, and ``SCHED_AGE`` resets to
       LEAD 9,500 and CAP 10,500, which still promote an entry at an age of 1,000 cycles.
     - top_reset_full checks the reset values, and the age monitor of every top-level test
       checks the cap (pass)
