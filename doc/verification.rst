Pontarlier-DMC verification
===========================

Every test is a self-checking SystemVerilog testbench run in Verilator, with the design's
bound checkers compiled in and every flop started from a random value. At the channel and top
level the checks come from four models. An AXI reference model gives each read its data and
order from the AXI rules, and a scoreboard holds a byte-exact image of the memory and checks
per-ID order. A device model of each channel checks every programmed timing constraint in nCK
and the refresh debt of every bank. A PHY model applies the read and write latencies of the
set point and answers the update, lp and frequency handshakes. Together they check the three
invariants of the design: no device timing or refresh deadline is broken, every write reaches
the device exactly once and before any later read of its address, and no request waits past
the age cap.

A test passes when it exits 0 and its log has a ``TEST PASSED`` line and no ``TEST FAILED``,
``%Error`` or failed assertion. The test list (``dv/tests.tsv``) gives each test its bench, its
seed and whether it is expected to pass or is known to fail, with the reason of every known
failure in a comment above it. ``make test`` builds every bench and runs every test from one
pool of jobs, longest first.

A known test also names the failure it is known for, as a regular expression in the last
column. The runner matches it against the first failing line of the log, which is the first
line with ``ERROR``, ``mismatch:``, ``%Error``, ``%Fatal``, a failed assertion or ``TEST
FAILED``. When it matches, the run is reported as KNOWN with that line. Any other failure of a
known test fails the run, and so do a time-out and a simulator stopped by a signal. For
example, ``top_perf_random`` is known for the line
``ERROR perf: random_64b_utilization: 0.472 against 0.650``, and a data mismatch or an
assertion ahead of that line would fail it. A known test that passes is reported as XPASS.

Testbenches
-----------

==============  ==========================================  ===============================================
Bench           Units                                       What it checks
==============  ==========================================  ===============================================
lib             pdc_ram_1r1w (model and macro build),       random RAM traffic, the synchronizers and the
                pdc_sync_2ff, pdc_rst_sync                  reset synchronizer
regs            pdc_apb_cdc, pdc_regs, unrelated clocks     random register access, W1C bits, an APB or
                                                            controller reset in mid-access
port            pdc_port_rd, pdc_port_wr, pdc_rd_return,    random and directed bursts: narrow beats,
                both pdc_addr_map                           errors, outstanding limits, slot lock, reset
queues          pdc_admit, pdc_rd_queue, pdc_wr_queue       admission order, hazard lookup, forwards and
                (also with small queues)                    flushes, issue in the cycle of a lookup
qos             pdc_qos                                     token regulators
sched           pdc_sched with a queue model                every command against the device timing rules,
                                                            refresh and its rate, the reset pin, sequencer
                                                            commands, ACT cadence, rows opened at a turn
dfi             pdc_dfi_if, pdc_wr_buf                      random traffic through the command slots, data
                                                            alignment and read tags
power           pdc_power, pdc_chan_arb, pdc_dfi_if         power states, entry abort, exit spacing, phases
                                                            of PDX and DSE, PHY update timeout
maint           pdc_maint, pdc_freq_chg, channel and PHY    command lists, periodic ZQ, MR4 and oscillator
                stand-ins                                   reads, MRR timeouts, switch requests
channel         one pdc_channel, device and PHY models      traffic of one channel end to end, page
                                                            policies, batches, refresh, age cap, cadence
top             pdc_top, four AXI masters, firmware,        the whole controller with both channels,
                device and PHY models of both channels      switches, power, maintenance, resets, soaks
==============  ==========================================  ===============================================

The top-level tests fall into groups by prefix. ``top_lp_`` covers power, maintenance and the
set-point switch, ``top_switch_`` the spacings that a switch leaves running, ``top_verify_`` the
refresh count against a reference built from the PHY commands, ``top_limits_`` timing and
refresh settings at the edge of their range, ``top_probe_`` random refresh settings and random
timing sets loaded under traffic, ``top_weak_`` cases found by reasoning, ``top_cov_`` the cover
points that random traffic does not reach, ``top_reset_`` the resets under traffic, ``top_perf_`` the throughput and latency figures, ``top_line_`` the
accesses of one line (half lines, WRAP splits, narrow merges, unaligned ends, the second
column) and ``top_soak_`` the long mixed runs. A top test ends by waiting until every write
granule that the scoreboard holds has reached the device, for at most the age cap, so a write
still queued at the end is checked like every other.

``top_cap_few`` checks the age cap where *Q* of the LEAD rule is taken small. Port 0 keeps at
most two reads and two writes in flight to rows 0 and 1 of banks 0 and 1 in channel 1, the reads
and writes on different lines, for 40,000 cycles. The timing set is the short one of the LEAD
example (C = 20), with LEAD 92 and CAP 97 for Q = 4, one-column batches and ``WR_HI`` 3. The
seed modulo 3 picks refresh off (0), or per-bank refresh at a ``TREFIPB`` of 16 nCK (1) or
229 nCK (2).

The age monitor of the top bench cannot see when a port presents a granule, so it starts the
age at the earliest cycle the specification allows. For a read this is five cycles after the
AR handshake, and not before a read slot of its port and channel is free. We take the slot as
freed at the R handshake of the granule 36 places ahead, not 32, because a slot can be freed
while its data sits in the three-entry R output queue. A write starts one cycle after the W
beat that ends its granule, which can be earlier than the beat that ends its line. Both rules
can only start the age early, so the monitor may report a granule the design served in time
but never misses one that waited too long. The age is checked at the last column command and,
every 1,024 cycles, for every granule still waiting. For example, with 32 reads of 4 KB
outstanding on a port, a granule of the last burst waits for about 4,000 granules to return
before it can be presented, and none of that wait counts.

``top_lp_arrival`` sweeps one request on an otherwise idle port of channel 0 across the PDE,
with ``PWR_PD_IDLE`` 40, refresh off and ``TCKE`` 8 and 21. The request is a one-beat read, a
line write whose AW goes before its W beats, or a line write offered with its W beats ahead of
its AW. A read on another port wakes the channel and empties it again, and a round without a
request gives the PDE cycle p that every round is measured against. The test takes the arrival
from the specification (five cycles after the AR handshake, one cycle after the last W
handshake) and expects the entry to be aborted for an arrival at p - 4 or earlier. Otherwise
the PDE must go in cycle p and the PDX at the later of ``TCKE`` nCK after the PDE and phase 0 of
the fourth cycle after the arrival. A handshake counts in the cycle in which VALID and READY are
both high. The port holds WREADY until the AW handshake, so the third kind reaches the channel
as a write whose AW came first.

The device model checks a spacing that runs across a set-point switch in time, against the
larger of its values at the two set points. It takes a new refresh rate at the MRR of MR4 that
returns the code, as a device does. The limits of the debt at ``POSTPONE`` and ``PULLIN`` are
checked only in the ``top_verify_`` tests and ``top_probe_refresh``, because tests that disable
refresh or run list REFABs pass them by design.

The regs bench resets either side of the APB crossing in the middle of an access, but a
zero-delay simulation never lands a reset inside the setup window of a flop, so it cannot show
a start that is half taken. We check the structure instead. The bound checker of pdc_apb_cdc
asserts that the payload holds while the request or the acknowledge is up, and that at the edge
that raises the request it equals the APB access of that edge.

Performance tests
-----------------

Utilization is the share of command clocks with read or write data on the bus, both channels,
over 20,000 cycles after 3,000 cycles of warm-up, with refresh enabled. The performance tests
program the recommended watermarks of the specification (30 and 16) and print six accounts,
five per channel and one per port, beside the mean and peak occupancy of each queue.

``top_perf_linear`` and ``top_perf_linear_qos`` draw the start of each port's stream from the
seed. ``top_perf_linear_qos_set1`` and ``top_perf_linear_qos_set2`` start the four ports at the
fixed addresses below instead, keep the random AxQOS of every burst and make one burst in twenty
exclusive, so the seed draws only the IDs, the AxQOS and the locks.

=========================  ============  ============  ============  ============
Test                       Port 0        Port 1        Port 2        Port 3
=========================  ============  ============  ============  ============
top_perf_linear_qos_set1   0x0008_B000   0x4037_8000   0x8015_E000   0xC03C_E000
top_perf_linear_qos_set2   0x0027_C000   0x4015_0000   0x8031_D000   0xC029_B000
=========================  ============  ============  ============  ============

The worst latency of ``top_perf_display`` depends on where the random display reads fall, so
``make perf`` runs it at seeds 1 to 24, and the test list holds fifteen of them, among them
every seed at which a release before the critical-read batch rules missed the target.

The cycle account gives, for every command clock without data, the reason that the device
model sees, with the command counts and the mean batch lengths. The activation account
(``PERF act_account``) and the column account (``PERF col_account``) come from a monitor bound
into pdc_sched and name the scheduler rule that held back an ACT1 or a column command. Their
buckets are described in "Pontarlier-DMC microarchitecture", section "Activation account".

Two more accounts are rebuilt by the testbench from the commands on the PHY bus, clock by
clock, independently of the design. The turnaround account takes every change of direction in
the column stream. The device-side activation account (``PERF activation``) takes every clock
in which tRRD and the four-activate window allow an ACT1 and none goes, and gives it the first
reason that applies, in the order of the table. A granule needs an activation while its row is
neither open nor being activated. Admission cannot be seen from the ports, so the granules are
those of the reference model that reached the channel, oldest first, up to the queue depths.

==========  ===============================  ==============================================================
Line        Field                            Meaning
==========  ===============================  ==============================================================
turnaround  changes                          changes from writes to reads (``wr_to_rd``) or from reads to
                                             writes (``rd_to_wr``)
turnaround  gap                              clocks from the last column command of one direction to the
                                             first of the other
turnaround  protocol                         the least of that gap that the timing set allows, over the
                                             four bank groups
turnaround  row_wait                         clocks beyond it that the first column command waited for its
                                             bank to open or pass tRCD
turnaround  other                            the rest of the gap
turnaround  batch_end                        idle clocks among the last four column commands of the batch
                                             before the change
activation  act1, spaced                     clocks with an ACT1, and clocks that tRRD or tFAW rule out
activation  without_act                      clocks in which an ACT1 was allowed and none went, the sum of
                                             the reasons below
activation  device                           the device or the PHY takes no command (power state,
                                             handshake, PHY update)
activation  no_request                       no granule needs an activation
activation  row_slot                         another row command (ACT2, PREPB, REFPB, REFAB, MRW) has the
                                             slot
activation  bank_blocked                     every such granule's bank is open or inside tRP, tRC or a
                                             refresh
activation  not_sent_current, not_sent_next  a ready bank has such a granule of the current direction, or
                                             only of the next
==========  ===============================  ==============================================================

For example, ``make test TESTS=top_perf_random`` prints at seed 1 for channel 0 (clocks are nCK
over the 20,000 cycles):

.. code-block:: text

    PERF turnaround random ch0 wr_to_rd changes 95 gap 2118 protocol 1805 row_wait 145 other 168 batch_end 862
    PERF turnaround random ch0 wr_to_rd per_change gap 22.3 protocol 19.0 row_wait 1.5 other 1.8 batch_end 9.1
    PERF turnaround random ch0 rd_to_wr changes 94 gap 2231 protocol 1410 row_wait 781 other 40 batch_end 644
    PERF turnaround random ch0 rd_to_wr per_change gap 23.7 protocol 15.0 row_wait 8.3 other 0.4 batch_end 6.9
    PERF activation random ch0 clocks 40000 act1 5290 spaced 21156 without_act 13554 device 0 no_request 0 row_slot 481 bank_blocked 2295 not_sent_current 5548 not_sent_next 5230

So the first read after a write batch comes 22.3 clocks after the last write, against a
protocol gap of 19.0. The first write after a read batch comes 23.7 clocks after the last read,
against 15.0, mostly because its row is not yet open (8.3 clocks). The rest of the time goes
into the end of each batch and into ACT1s that were allowed and not sent. The idle clocks among
the last four writes of a batch are 9.1 per change, where a batch that ends at one write per
cycle would have none.

The read-credit account (``PERF credit``) follows every read burst of a port from its AR to
its last R beat and gives the mean number of bursts in each state: waiting in the port to be
split or for a slot of the read data buffer, at admission, queued in a channel, issued and
waiting for data, with all its data back but behind an older burst of its ID, waiting for R,
and on R. ``PERF credit_time`` divides each figure by the bursts per cycle, which by Little's
law gives the cycles a burst spends in each state. The states add up to the bursts
outstanding, which the account prints beside them as a check. In ``top_perf_random`` every
port uses ID 0 and keeps its 32 reads outstanding, and a burst holds its credit for about 400
cycles. Of these, about 125 are spent queued in a channel and about 170 behind an older burst
of the same ID, so the queues hold only 17 to 21 of their 48 read entries on average.

Coverage
--------

``make coverage`` builds every testbench again with Verilator line and branch coverage and the
covergroups of the top testbench, runs the whole test list and merges the databases. It prints
the verdict of every test as ``make test`` does, the lines and branches per unit and for the
design, and the hits of every cover point. The hits are read from the database, because
``get_coverage()`` returns 0 in Verilator. The target is 90% of lines and branches for the
design and for each unit.

The cover points are every command kind in each phase, every power-state entry and exit, the
six set-point transitions, every interrupt source, refresh debt at the pull-in and postpone
limits, each queue full, a read hitting a partial write in each of its three states, a PHY
update in each channel state, each AXI error response and the five corner cases. The target
fails when a test fails, a figure is below target, an exclusion matches nothing, or a cover
point has no hit and is not listed as known.

Two files hold the exceptions, each line with its reason:

- ``dv/coverage_exclusions.tsv`` lists unreachable lines and branches by file and line range,
  for example the default arm of a state register that only takes its named states, or the
  constant functions that build a register mask during elaboration.
- ``dv/coverage_known.tsv`` lists the figures and cover points that may stay below target. A
  listed point is still printed as a miss, with its reason.

In the CI run of this release the design reached 1,752 of 1,759 lines (99.6%) and 1,520 of
1,533 branches (99.2%). The lowest units are pdc_dfi_if with 95.0% of lines and pdc_power with
95.5% of lines and 95.6% of branches. 88 of 89 cover points were hit. The point missed is DSX in phase 1, which a
controller that sends each command at its first legal clock cannot reach, because no timing
rule ends at DSX. It is the one point in ``dv/coverage_known.tsv``.

A few top tests exist only to reach cover points:

- ``top_cov_ref_overflow_update`` holds a PHY update on both channels with ``PHY_TIMEOUT`` at 0
  and ``POSTPONE`` at 32, so refresh stops while the debt grows. ``REF_OVERFLOW`` of each
  channel is set after about 3,800 cycles with the device's debt at 3 rounds.
- PDX and DSE in phase 1 need a wait that ends on an odd clock, so ``top_cov_pdx_phase``
  lengthens ``TCKE`` to 101 nCK and ``top_cov_deep_sleep_phase`` lengthens ``TXDSM`` to
  2813 nCK, which any device takes. After a PDE or DSX in phase 0 both commands then go in
  phase 1. In ``top_cov_pdx_phase`` 48 of 120 PDX go in phase 1, and each of the 53 rounds whose
  read was accepted at least 15 cycles before PDE + TCKE has its PDX exactly there. In
  ``top_cov_deep_sleep_phase`` the 8 DSEs that wait for TXDSM after a DSX all go at exactly
  DSX + 2813 nCK, in phase 1.
- SRX in phase 1 comes from the SRE and SRX at the end of the retraining list of
  ``top_cov_list_phases`` and ``top_cov_list_one_refab``. TSR is 15 nCK at set point 0, so after
  an SRE in phase 0 the first legal clock of the SRX is in phase 1. With the device model's
  trace (``+trace_from=0``) both tests show the SRX exactly 15 nCK after the SRE, in phase 1, on
  both channels. The point was hit twice in the coverage run.

Formal
------

``make formal`` runs eleven SymbiYosys tasks, two at a time with the longest first. Every queue
wrapper has four read and four write entries and drives the rest of the channel only as the
specification allows, and the timing-engine wrapper drives pdc_bank_timing alone with commands
only where its readiness allows them. An error, a time-out, an undecided proof or an unexpected
counterexample fails the target. Each property is computed once as a flag in a checker of its
own, which the wrapper asserts and which is also bound as a concurrent assertion into the queue
benches, every channel and the top. The scheduler's cap task is not in the default list and runs by hand with
``make formal FORMAL_PROOFS=pdc_sched:cap:abc-bmc3:184:pass FORMAL_TIMEOUT=6000``. It has not
been run at its present depth of 184, and its smaller form ``cap_small`` ends in a
counterexample (see below), so the cap is not proved for the LEAD and CAP below.

=================================  ==============================  ====================================  ==================  ======================  ============
Task                               Units                           Property                              Engine              Result                  Time
=================================  ==============================  ====================================  ==================  ======================  ============
``pdc_queues`` ``order``           admission, read and write       same-granule order, forwards, the     smtbmc bitwuzla     unbounded               118 s
                                   queues                          oldest entry free to go
``pdc_sched`` ``count``            admission, queues, scheduler    no entry is queued before step 3,     smtbmc bitwuzla     unbounded               23 s
                                                                   and no wait count passes the steps
                                                                   since then
``pdc_rd_return`` ``slots``        pdc_rd_return of one port       every reserved slot is read out       abc bmc3            depth 11                145 s
                                                                   once, in split order, and R carries
                                                                   it
``pdc_rd_return`` ``reach``        the same                        cover run                             smtbmc yices        depth 16                222 s
``pdc_bank_timing`` ``sp0``,       pdc_bank_timing                 once every spacing that applies has   smtbmc bitwuzla     unbounded               359 s
``sp1``, ``sp2``, ``small``                                        run out, the command is ready in                          (sp0)
                                                                   that phase, and a held command is
                                                                   ready within its bound
``pdc_bank_timing`` ``reach``      the same                        cover run, every wait lasts until     smtbmc yices        depth 12                28 s
                                                                   the cycle before its bound
``pdc_progress`` ``promote``       read and write queues           every entry is promoted exactly at    smtbmc bitwuzla     unbounded               10 s
                                                                   ``CAP - LEAD``
``pdc_progress`` ``reach``         the same                        cover run of both promotions          smtbmc yices        depth 8                 10 s
``pdc_sched`` ``cap``, by hand     admission, queues, scheduler    every entry queued at step 5 sends    abc bmc3 (CaDiCaL)  not run, depth 184      --
                                                                   its RD or WR within
                                                                   ``SCHED_AGE.CAP``
=================================  ==============================  ====================================  ==================  ======================  ============

The times of the default tasks are those of the CI run of this release, where the proofs ran
beside the tests. The longest timing-engine task is ``small`` (511 s), and ``sp1`` and ``sp2``
took 171 s and 329 s. The timing-engine tasks use the three test timing sets and, in ``small``,
any fields up to 7 nCK. They leave out MRW, MRR, MPC, the power commands, clock stop and the
reset pin, which only simulation exercises, and they do not model a grant dropped at issue.

Ordering
~~~~~~~~

The ordering wrapper has two ports and an address set of one bit each in bank, row and line,
with both granules of a line and any granule mask, so every field of the compare and the mask
overlap decide a collision somewhere. Its checker keeps a ghost
copy of the admission order. Each entry records its granule and the entries admitted before it
from the lookup stage (``_s1``) until its issue, and the checker asks that every read waits for
exactly the youngest older write of its granule, every write for its older reads and its
youngest older write, and that forwards come only from that write. On its own the property is
not inductive, so the checker also ties the queues to the ghost: index allocation, queued
fields, the youngest-write bits, the registered ready bits and the lookup results of the
pipeline. With them the proof closes by induction at depth 1 and holds for runs of any length.
The protocol behind it is modelled in "Same-address ordering models".

Scheduler progress
~~~~~~~~~~~~~~~~~~

The progress wrapper drives admission, both queues and the scheduler (pick, issue, bank timing
and refresh) with a timing set of its own, in which the scheduler's own latencies outweigh the
DRAM timings:

==================================  ============================================================
Setting                             Value
==================================  ============================================================
tRC, tRCD, tRPpb, tRTW, tWTR_L      4, 2, 1, 2 and 2 nCK
tRFCpb, tREFIpb                     4 and 16 nCK, per-bank refresh with pull-in and postponing
tWCKS                               1 nCK, so the first column command waits for the WCK start
page policy, batches                open page, ``WR_HI`` 3, ``WR_LO`` 1, batch minimum 1
``SCHED_AGE``                       LEAD 172 and CAP 177
write buffer                        frees a written entry within four cycles of its WR
==================================  ============================================================

For this set the LEAD rule of the specification gives C = 20, W = 9 and R = 3, so LEAD is 172
for eight entries. Only 5 cycles of C are DRAM time, and the other 15 are the scheduler's own
latencies. CAP is set 5 cycles above LEAD, so an entry is promoted at an age of 5. No sequence
runs, the PHY always owns the traffic, and each wait is counted from the cycle its entry is
written into its queue, so the admission wait is not part of it. Refresh and the WCK start are
not tied off.

The wrapper's init list ends in step 1 (``ch_init_done``), so the refresh unit starts with its
copy of TREFIPB loaded, as it does after the init list of a channel. Started in step 0, it would
take the reset value 0 of that copy for a ``TIMING_LOAD``, the rescale would divide by zero, and
from step 42 on a refresh would fall due in every cycle. The results of ``lead``, ``cap``,
``cap_glucose``, ``cap_smt`` and ``cap_pdr`` below come from runs in which refresh started in
step 0.

The ``cap`` and ``count`` tasks set ``PORTS=1`` and ``ADDR_W=3``. One port requests reads and
writes to banks 0 and 1, with one row bit and one column bit, and the second port and banks 8
and 9 are tied off in the wrapper. Refresh still goes to every bank in turn. The model then has
4,682 registers, and abc ``scorr`` takes it to 2,541 registers and 27,600 gates. Most of the
state is in the bank timers, which every bank keeps, so tying more address bits gains little.

Steps here are those of sby, with step 0 the first cycle after reset. The ``count`` task proves
by k-induction (depth 6) that no entry is in a queue before step 3 and that every wait count is
at most the step minus 3. A wait count can therefore reach the cap of 177 at step 180 at the
earliest. The ``cap`` task runs bmc3 to depth 181 with ``-S 180``, so it unrolls all 181 steps
but asks the solver only about step 180, which is where the first entries can break the cap.
abc ends such a run with "No output asserted in 0 frames" although its log shows step 180
solved, and sby takes that line as a pass. The ``lead`` task with its bound lowered to 44
cycles (see below) and ``-S 47`` still finds its counterexample at step 49, which shows that
``-S`` does not hide a violation.

The task asks whether every entry written into its queue at step 3 sends its RD or WR within
177 cycles. It passes in 3,804 s (2,219 s of processor time, bmc3 3,586 s on step
180) on an 8-core machine shared with other jobs (load average about 14), but step 3 is not
the first step at which an entry can be queued. With ``-G ENTRY_FIRST=5`` on its ``read_slang``
line the ``count`` task still passes (189 s), so no entry is queued before step 5 and no wait
count can reach 177 before step 182. The ``reach_small`` cover task reaches a queued read and a
queued write at step 5, so a wait can reach CAP at step CAP + 5 at the earliest. The ``cap``
task therefore runs to depth 184 and ``cap_small`` to depth 105, each with ``-S`` at the step
before the first one that can break its cap, and each leaves two steps of margin.

Other engines and a smaller model take the same question, with at most two solver processes at
a time, as ``sby -f pdc_sched.sby <task>`` in
``formal/``. A time-out is undecided.

===============  ==================================  =====================  ============================  ==========
Task             Question                            Engine                 Result                        Time
===============  ==================================  =====================  ============================  ==========
``cap``          steps 181 to 183 of depth 184       abc bmc3 (CaDiCaL)     not run at this depth         --
``cap_glucose``  the same                            abc bmc3 (Glucose)     undecided, stopped            2,281 s
``cap_smt``      the same, without ``scorr``         smtbmc yices,          undecided, solver still on    1,200 s
                                                     ``skip 180``           the assumptions of step 180
``cap_pdr``      the cap at every step, unbounded    abc pdr                undecided, in frame 14        1,500 s
``count_small``  as ``count``, two entries a queue   smtbmc bitwuzla        unbounded (k-induction,       121 s
                                                                            depth 6)
``cap_small``    steps 101 to 104 of depth 105, two  abc bmc3 (CaDiCaL)     counterexample at step 103    6,229 s
                 entries a queue
``reach_small``  cover, first entries and a wait     smtbmc yices           entries at step 5, wait 96    undecided
                 count of 96, depth 105                                     not reached by step 83        (stopped),
                                                                                                          5,369 s
===============  ==================================  =====================  ============================  ==========

The ``count_small``, ``cap_small`` and ``reach_small`` times are those of runs beside other
jobs on the 8-core machine (load average 11 to 18).

In ``cap_smt`` the unrolling reached step 180 after 384 s, and yices then ran for the rest of
the time without answering whether the assumptions of that step can hold. The ``cap_pdr`` task
asks more than ``cap``, the cap for every entry at every step, and pdr was still refining
frame 14 when it was stopped.

The ``count_small`` and ``cap_small`` tasks give each queue two entries. The LEAD rule then has
Q = 4 and gives a LEAD of 92, and CAP is 97 so that an entry is still promoted at an age of 5.
``count_small`` proves the count lemma of step 3 for this model. ``cap_small`` is a weaker
task than ``cap``, with at most three entries ahead of a promoted one instead of seven, but at
depth 105 it can see the cap. Each of its earlier counterexamples was a promoted write that
waited past the cap while its bank was taken by other entries, and each was mended in the
scheduler with the rule named here (see "Pontarlier-DMC microarchitecture"):

- The row opened for the oldest promoted write was closed by the next read batch before its
  column. Mended by the claimed rows.
- Candidacy in the cycle of a change of direction chose a PREpb with the old direction's
  closes. Mended by taking no PREpb candidate in that cycle.
- A write batch ended at ``WR_LO`` between the write's forced PREpb and its ACT, and the reads
  opened their own row in the bank. Mended by the bank reservation from the forced PREpb to the
  ACT.
- Younger promoted writes hit the open row one per batch, each holding the forced close, and
  the streak restarted between them because the bank ran out of hits. Mended by closing the
  bank for the oldest promoted entry of a queue against promoted hits.
- A read batch that waited for its own claims kept making forced closes, and so reservations,
  for promoted reads that kept arriving, for 44 cycles. Mended by taking no PREpb of the closing
  direction outside its reserved banks.

On the RTL of this release ``cap_small`` has a counterexample at step 103, after 84 minutes for
frame 101 and 15 for frame 102 beside other jobs. Read 1 (bank 0, row 0) is queued at step 6
behind write 0 to the same line, so it is ordered after it:

=========  =====================================================================
Step       Event
=========  =====================================================================
21, 22     forced ACT of row 0 in bank 0 for write 0, to a closed bank, so no
           reservation is made
23         the write batch ends at ``WR_LO``, one cycle before the claim is set
24 to 37   read batch, read 1 waits for write 0
41         write 0 goes, read 1 is free and hits row 0
43 to 86   write batch held by the claims of newly promoted writes. Each time
           its claims run out, a pending second column delays the change and
           the closing flag drops, so one more forced PREpb reserves a bank
70         the oldest promoted write closes row 0 of bank 0
89 to 102  read batch opens row 0 again, read 1 waits 97 cycles at step 103
=========  =====================================================================

The next rules to try are a reservation from every forced row grant, an ACT as well as a
PREpb, and a closing flag held until the change of direction has happened. ``reach_small`` was not run on this RTL.

The scheduler bench replays the pattern of younger promoted hits in ``sched_cap_fault``, with
batches of one column, every entry promoted at an age of 5 and two younger reads and two
younger writes kept queued to another row of the victim's bank. Every entry must go within the
cap of the LEAD rule for five entries (439 cycles at seed 1, 337 at seed 2), and the victims go
within 76 cycles. The top bench's ``top_cap_few`` runs the traffic of this size through the
whole controller.

Entries written later, a second port, more banks and the other timing sets are left to
simulation, where the cap and ``LEAD`` are checked in every channel test, ``ch_agecap_lead``
and ``ch_agecap_reopen`` included.

The ``lead`` task (``sby -f pdc_sched.sby lead`` in ``formal/``) bounds the wait of the oldest
promoted entry of each queue that is free to go by R + W + 2C = 52 cycles. It is a lemma and
not a requirement, and it is not part of ``make formal``. It uses the wrapper's default of two
ports and banks 0, 1, 8 and 9 and runs to depth 64. Run by hand, it found no counterexample up
to step 57 and gave no answer for step 58 within 2,400 s, so the bound is neither shown nor
broken. With the bound lowered to 44 cycles (``-G ENTRY_LEAD=44`` on its ``read_slang`` line)
it ends in a counterexample at step 49 after 1,296 s. Write 0 (bank 1, row 1) is the oldest
promoted write from step 5:

=========  =====================================================================
Step       Event
=========  =====================================================================
10 to 15   ACT of row 1 of bank 9, row 1 of bank 0 and row 0 of bank 8 for three
           reads
19         CAS for the WCK start
23 to 25   RD of the three reads
26         the channel turns to writes
27, 28     ACT of row 1 of bank 1 for write 0
29, 31     two younger writes that hit row 1 of bank 9 take the write batch
32         the channel turns to reads before write 0 has sent its WR
38         a read miss to row 0 of bank 1 is promoted
39         PREpb of bank 1 for that read closes the row that write 0 hits, as the
           channel turns to writes again
42, 46     the two MWRs of a younger write that hits row 1 of bank 9
43, 44     ACT of row 1 of bank 1 again for write 0
48         the channel turns to reads before write 0 has sent its WR
49         write 0 has waited 44 cycles
=========  =====================================================================

The close at step 39 follows a rule of the scheduler. The forced close of the current
direction counts only the promoted hits of that direction, so a write hit does not keep its
row open in a read batch. This close was picked in step 38, the last cycle of the read batch,
and goes out as the channel turns to writes.

Scheduler progress by parts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bound of the LEAD rule is meant to be proved in three parts: the timing engine, promotion
and the scheduler with the engine's bounds assumed. The first two are in ``make formal``. The
third is in ``formal/pdc_sched_progress.sby`` and runs by hand, because it does not close.
Its wrapper has one port, four read and four write entries, banks 0 and 1 and the timing set
above. Yosys ``cutpoint`` frees every readiness output of the timing engine, and the engine's
proved bounds are assumed on them through the flags of ``pdc_bank_timing_chk``, together with
the state rules that the engine's checker asserts in simulation (a column needs an open bank
and a running WCK, an ACT a closed bank, phase-0 readiness implies phase 1). Refresh is cut as
well, with a request that holds its bank until it is granted and a quiet gap of 64 cycles after
each refresh, and the sequencer is tied off.

=========  ==========================================================  =======  =============  ===========================
Task       Property                                                    Bound    Engine         Result
=========  ==========================================================  =======  =============  ===========================
``col``    the oldest promoted entry of the current direction, with    24       abc bmc3       no counterexample to step
           its dependencies clear, sends its last column command                               31, step 32 undecided
``turn``   with such an entry in the other direction, the mode turns   16       abc bmc3       counterexample at step 22
``hit``    as ``col``, counted while the entry hits an open row and    16       abc bmc3       no counterexample to step
           the WCK runs                                                                        30
``hit``    the same                                                    16       smtbmc         base case passes, the
                                                                                k-induction    induction step fails at
                                                                                depth 20       depth 20
=========  ==========================================================  =======  =============  ===========================

The counterexample of ``turn`` is a bound that is too short and not a fault. A read batch must
first send its minimum column, which waits for the ACT, the WCK start and an entry of two
columns, so the bound of the turn has to contain the first-column time of the current
direction. The induction of ``hit`` keeps the pending second columns, the column grant, the age
matrices and the ghost spacings of the engine checker tied to the queues, and still fails on the
pending register against the first-column bits of each bank group. Further invariants over the
candidacy and pick registers, the batch state of the mode unit and the refresh gap counter are
missing, so no bound of this part is claimed.

Read return
~~~~~~~~~~~

The read-return wrapper drives pdc_rd_return at full size (32 burst trackers and 32 slots per
channel) with bursts of one to four full granules (SIZE 5, so one beat per slot), OKAY responses
and two ID bits, and with device data or a forward once per reserved slot on either channel.
Each beat's data names its slot and how often the slot was reserved. The properties are that
every reserved slot is read out exactly once and in split order, and that R returns each tag
exactly once and in read order. The bounded run covers the first R beat and the first two-beat
burst. The cover run reaches the second return of a slot at cycle 15, which depth 11 does not.
Narrow beats, several beats per slot and error responses are covered by simulation alone.

For an unbounded proof the wrapper ties the unit's state to the checker's ghost scoreboard with
lemmas in nine parts: the properties, the burst trackers and their age order, the reservations
of a live burst with its head and tail slot, the held slots, the slot lists, the filled slots
with their RAM contents, the skid buffers, the current and next burst, and the R output queue.
Each part is a task of its own (``props`` to ``out``). It asserts its lemmas and assumes the
other parts as they held one cycle earlier, so the nine tasks together are one induction at
depth 1. Seven parts close (``props``, ``fill``, ``skid``, ``cur``, ``out``, ``track`` and
``burst``). ``slot`` and ``link`` give no answer within an hour, and none is disproved, so the
induction is not complete and no unbounded result is claimed. The nine tasks run by hand with
``sby -f pdc_rd_return.sby <part>`` in ``formal/``.

Mutants
-------

``dv/mutants.tsv`` holds 35 one-line faults, 20 of them in control logic, drawn across the
units. Five are in the logic of line entries: the granule-mask overlap of admission, the
priority of an entry's second column, the early end of a write batch, and the two conditions
that free a write-queue index (its last column, and every forward from its line). Each row gives the unit, the kind (control or data), the file and line, the old and new
text, the test that must catch the fault, whether CI runs it, and a note. ``make mutants``
applies each fault to a copy of the tree and runs the test of its row, and a fault that the test
still passes is a survivor. A survivor passes only with a note that starts with ``waived:`` and
gives the reason it is equivalent, and at most two may be waived.

In the CI run of this release 33 faults are killed and 2 are waived as equivalent (m013 and
m016), so none survives. For example, m004 (the write high watermark in pdc_sched_mode) is
killed by ``ch_wr_watermark`` and m015 (the masked-write pick mask in pdc_sched) by
``ch_mwr_rate``.

Soak runs
---------

``make soak`` runs every ``top_soak_*`` test at seeds 1 to 10 and prints one verdict line per
run. It is outside CI, which runs the seeds listed in the test list. Every device model check is
on in every soak test, including the checks in time across a switch. The results below are
those of the tree at commit 29798da, whose RTL last changed in commit 2701da6. All 100 runs of
the ten soak tests pass. They took 3,708 s with two jobs on a shared machine, in two parts
(seeds 4 to 10, then seeds 1 to 3), each with its own bench build.

=====================  ============  ============
Test                   Seeds passed  Seeds failed
=====================  ============  ============
top_soak_mixed         1 to 10       none
top_soak_power         1 to 10       none
top_soak_refresh       1 to 10       none
top_soak_ref_config    1 to 10       none
top_soak_zq_switch     1 to 10       none
top_soak_pd_to_sr      1 to 10       none
top_soak_deep_switch   1 to 10       none
top_soak_seq_debt      1 to 10       none
top_soak_seq_room      1 to 10       none
top_soak_phyupd_wake   1 to 10       none
=====================  ============  ============

The mixed runs take about 85,000 cycles each, with random traffic on every port, switches,
power states, refresh, maintenance, PHY updates, retraining lists, register writes, an APB reset
and a controller reset. The table below gives the worst switch of each run, in cycles from the
request to the first command without the PHY handshake. A run of ``top_soak_power`` may add the
deep-sleep exit to it. At seeds 7 and 9 the switch was requested in deep sleep, so the limit of
1,200 cycles was raised by 881 and 1,545 cycles. At seeds 2 and 6 the worst switch (791 and
1,126 cycles) also follows a deep-sleep step, but the device model had already left deep sleep
at the request, so the limit stayed at 1,200.

===================  ===  ===  ===  ===  ===  =====  =====  ===  =====  ===
Test                 1    2    3    4    5    6      7      8    9      10
===================  ===  ===  ===  ===  ===  =====  =====  ===  =====  ===
top_soak_mixed       72   86   73   91   102  82     92     84   89     81
top_soak_power       205  791  77   67   74   1,126  832    68   1,437  98
top_soak_refresh     388  65   83   215  78   81     203    71   95     299
top_soak_ref_config  83   90   80   56   93   64     66     66   176    79
===================  ===  ===  ===  ===  ===  =====  =====  ===  =====  ===

The other soak tests give the figures below, worst over the ten seeds. Every pass of
``top_soak_pd_to_sr`` reached self-refresh, and every retraining list of ``top_soak_seq_debt``
ended.

======================  ==========================  ==============
Test                    Figure                      Worst (cycles)
======================  ==========================  ==============
top_soak_zq_switch      switch                      96
top_soak_deep_switch    switch out of deep sleep    833
======================  ==========================  ==============

The switch of ``top_soak_deep_switch`` from set point 1 to set point 0 is limited to 2,081
cycles by its deep-sleep allowance.

``top_soak_seq_room`` and ``top_soak_seq_debt`` have changed since that run. They now keep
every bank busy with refresh pull-in off, so the debt climbs to ``URGENT``, and they raise each
sequence once the debt of the device model is above the room. ``top_soak_seq_room`` raises
eight PHY updates per channel at a room of 24, 32 or 16 by seed. ``top_soak_seq_debt`` runs
pair refresh with a room of 16 and raises ZQ, oscillator readouts, PHY updates, a retraining
list, a switch and a self-refresh entry at a high debt. A sequence that meets the wait must
start within ``SEQ_DEBT`` urgent REFpbs plus those due meanwhile, pay at most ``SEQ_DEBT`` + 1
refreshes, and take a REFab wherever one fits, and each channel must meet the wait at least six
times (five in ``top_soak_seq_debt``). At seeds 1 to 3 of the test list, 6 to 19 requests per
channel met the wait, the longest wait was 382 cycles, and a bound of 2,393 to 3,475 cycles was
never approached. At seeds 4 to 10 (``make soak`` list, run for these two tests only), all 14
runs passed, with 8 to 24 waits per channel and a longest wait of 710 cycles against a bound of
2,393 (``top_soak_seq_debt`` seed 8).

``top_soak_phyupd_wake`` raises a PHY update at six wakes from power-down with refresh near its
urgent level at MR4 code 3 in pair mode, where refresh room for the update is slowest to come.
The update is acknowledged within 332 cycles at every seed, against the PHY model's limit of
3,000.

``top_soak_ref_config`` is the mixed soak with the refresh mode moved under traffic:
``REF_CTRL`` (``PB_EN``, ``POSTPONE``, ``PULLIN``, ``AB_THRESH``) and ``REF_CTRL2.URGENT``
among eleven modes, with ``PAIR`` kept from the seed. A lower ``URGENT`` is written first and
``REF_CTRL`` follows once the debt is more than a round below the new ``POSTPONE``, and every
write is read back. The register writes of the soak tests leave out what the specification does
not allow under traffic (map fields, display ports, ``TIMING_LOAD``).

Two checks of the PHY model are off for a short window. The fall of ``init_start`` before
``init_complete`` is not checked around a controller reset, which may cut a switch handshake
short. The 4-cycle update acknowledge in power-down or self-refresh is not checked for an update
raised while a switch owns the channel, which the specification lets the switch hold. The PHY
model raises no update request in the cycle in which the controller starts a low-power or update
handshake of its own, which the specification rules out.

Gate level
----------

``make gate-reset`` and ``make gate-reset-units`` start a netlist from unknown state in Icarus
and require every control output to be 0 or 1 in reset and for 200 cycles after it.
``make gate-smoke`` runs top_smoke with the whole netlist or with one unit's netlist in pdc_top.
At gate level the top bench leaves out its covergroups and its drop count, so ``top_regs_drop``
and the ``top_cov_`` tests run on the RTL only. The flow is described in
"Pontarlier-DMC microarchitecture", section "Gate-level checks".

The routed netlists of this release were run one unit at a time, with ``FLOW_HOME`` set to the
ORFS ``flow`` folder, for example:

.. code-block:: sh

   make gate-reset GATE_UNIT=pdc_refresh GATE_STAGE=final GATE_NETLIST=<routed netlist>
   make gate-smoke GATE_UNIT=pdc_refresh GATE_STAGE=final GATE_NETLIST=<routed netlist>

Every unit below passes both checks. The control outputs are those listed for the unit in
``dv/gate/control_outputs.tsv``, and top_smoke runs at seed 1. A gate-reset run builds and
runs in under 10 s. The smoke build covers the flattening, Verilator and the C++ compile at
two jobs, on a machine shared with other builds, so its time depends on the load.

=================  =============  ==============================  ===========  =========
Unit               Outputs known  top_smoke                       Smoke build  Smoke run
=================  =============  ==============================  ===========  =========
pdc_refresh        10 of 10       pass, 2,230 checks, 0 errors    424 s        42 s
pdc_sched_issue    18 of 18       pass, 2,230 checks, 0 errors    525 s        36 s
pdc_dfi_if         13 of 13       pass, 2,230 checks, 0 errors    439 s        38 s
pdc_chan_arb       12 of 12       pass, 2,270 checks, 0 errors    961 s        453 s
pdc_sched_phase    7 of 7         pass, 2,230 checks, 0 errors    380 s        56 s
pdc_qos            1 of 1         pass, 2,230 checks, 0 errors    737 s        85 s
pdc_freq_chg       17 of 17       pass, 2,230 checks, 0 errors    736 s        51 s
pdc_maint          27 of 27       pass, 2,270 checks, 0 errors    556 s        71 s
pdc_sched_mode     5 of 5         pass, 2,270 checks, 0 errors    205 s        27 s
pdc_sched_page     7 of 7         pass, 2,270 checks, 0 errors    160 s        29 s
pdc_sched_summary  9 of 9         pass, 2,270 checks, 0 errors    246 s        51 s
=================  =============  ==============================  ===========  =========

A checker that reads into the unit's instance is left out with the unit's own. For
pdc_sched_phase (``u_phase`` in pdc_sched) that is the scheduler checker, so its smoke run has
none of the scheduler's assertions in either channel.

top_smoke is short (7 us, one burst at a time per port and no switch), so three longer tests were
run on the same models (the built ``Vtb_top`` with ``+test=`` at seed 1) and pass as well:

================  ====================  ============================  ========
Netlist           Test                  Result                        Run time
================  ====================  ============================  ========
pdc_refresh       top_ref_urgent_open   1,556,170 checks, 0 errors    1,172 s
pdc_qos           top_perf_display      820,231 checks, 0 errors      725 s
pdc_freq_chg      top_freq              409,495 checks, 0 errors      267 s
================  ====================  ============================  ========

With the pdc_qos netlist the worst display read of top_perf_display is 363 cycles, the same as
on the RTL at that seed. top_smoke has 2,270 checks on the pdc_chan_arb and pdc_maint netlists,
because the device model checks more spacings before a refresh since the other runs.
pdc_bank_timing is listed in the control table but has no routed netlist of this release, so
neither check has run on it. pdc_apb_cdc and pdc_power pass both checks as well (3 and 9
control outputs).
