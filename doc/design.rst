Pontarlier-DMC microarchitecture
================================

Four AXI4 ports of 256 bits feed two channel engines, and each channel engine drives one x16
LPDDR5X channel through the command-level PHY interface of the interface specification. All of
it runs on ``clk`` (468.75 MHz, one cycle is two command clocks). Only the APB slave has its own
clock. Below the ports everything moves in granules of 32 bytes, which is one BL16 burst, one
controller cycle on the channel data bus and one full AXI beat.

.. code-block:: text

    AXI p0..p3
       |
    pdc_port_rd / pdc_port_wr x4 --> pdc_addr_map x8 --> pdc_channel x2
    (split, merge, slots, B)                               pdc_admit (arbitration, lookup)
       ^                                                   pdc_rd_queue 48, pdc_wr_queue 32
    pdc_rd_return x4 <----------- read and forward data -- pdc_sched, pdc_bank_timing
    (reorder, narrow beats, R)                             pdc_refresh, pdc_power, pdc_chan_arb
                                                           pdc_wr_buf, pdc_dfi_if --> PHY
    pdc_apb_cdc, pdc_regs, pdc_maint, pdc_freq_chg (shared by both channels)

Units
-----

==================  ==============================================  =========
Module              Job                                             Instances
==================  ==============================================  =========
pdc_port_rd         AR, outstanding limit, burst split, slot            4
                    reservation, DECERR and SLVERR bursts
pdc_port_wr         AW, W merge into granules, B in AW order            4
pdc_addr_map        channel, bank, row and column of a granule          8
pdc_rd_return       read data buffers, burst tracker, R channel         4
pdc_admit           per-port holding registers, class and               2
                    round-robin arbitration, admission age
pdc_rd_queue        48 read entries, row-hit CAM, hazard lookup         2
pdc_wr_queue        32 write entries, row-hit CAM, hazard lookup        2
pdc_sched           scheduler wiring, candidacy masks                   2
pdc_sched_summary   per-bank queue summaries and hit counts             2
pdc_sched_mode      read/write mode and batches                         2
pdc_sched_page      refresh candidates, idle close, page timers         2
pdc_sched_grant     grant choice, grant registers                       2
pdc_bank_timing     bank machines, timers in nCK, phase readiness       2
pdc_refresh         debt counter, per-bank and all-bank requests        2
pdc_power           idle-timer power states and deep sleep              2
pdc_chan_arb        channel ownership among traffic and sequences       2
pdc_wr_buf          write data RAMs (fetch and forward), forwards       2
pdc_dfi_if          PHY command slots, data alignment, read tags        2
pdc_channel         channel wiring                                      2
pdc_apb_cdc         APB slave and four-phase crossing                   1
pdc_regs            register file, timing banks and active copy         1
pdc_maint           command-list engine, interval timers                1
pdc_maint_periodic  ZQ, MR4 and oscillator readouts of one channel      2
pdc_freq_chg        set-point switch                                    1
pdc_top             top wiring                                          1
==================  ==============================================  =========

Shared buses
------------

Configuration reaches the units as two flat buses from pdc_regs. ``cfg`` (``PDC_CFG_W`` bits)
holds register words 0x020 to 0x0BC in order, and ``tim`` (``PDC_TV_W`` bits) holds the active
timing set. Units pick their fields with the ``PDC_CFG_*`` and ``PDC_TV_*`` positions of
``pdc_regmap.vh``. Every configuration field is quasi-static, and firmware changes scheduler and
map fields only while the controller is idle.

A granule address inside a channel is bank (4 bits, bank group in the upper two), row (18 bits)
and column (6 bits, in granules). A read tag is ``{seq, port[1:0], slot[4:0]}``. For a port read,
``seq`` is 0. For an MRR issued by a sequence, ``seq`` is 1 and the low bits are free for the
sequence.

Port side to channel
--------------------

Each port drives one read and one write request stream. pdc_top routes a request to the channel
named by its ``ch`` field, and returns that channel's ready. A port never changes a request while
it waits for ready (valid/ready rules of AXI). Each channel takes a request into a holding
register per port and direction, so ``ready`` is a registered signal and never depends on
``valid`` in the same cycle.

========================  =====  ===========================================================
Signal (port side)        Width  Meaning
========================  =====  ===========================================================
prt_rd_valid              1      read granule request
prt_rd_ready              1      from the target channel
prt_rd_ch                 1      channel
prt_rd_bank               4
prt_rd_row                18
prt_rd_col                6
prt_rd_slot               5      reserved read-buffer slot in the target channel's RAM
prt_rd_urg                2      urgency from ARQOS and the QOS_URGENCY thresholds
prt_rd_disp               1      port is in the display class (QOS_DISPLAY.PORTS)
prt_wr_valid              1      write granule request, strictly in emission order
prt_wr_ready              1
prt_wr_ch                 1
prt_wr_bank               4
prt_wr_row                18
prt_wr_col                6
prt_wr_data               256
prt_wr_strb               32     byte enables, 1 writes the byte
prt_wr_urg                2
adm_wr_done               1      per port and channel, a write granule of this port was
                                 admitted (the order point)
========================  =====  ===========================================================

pdc_port_wr counts granules handed to the channels and granules admitted (``adm_wr_done`` of
both channels, up to two a cycle). When a burst's last granule has been handed over it records
the handed count, and its B response may go once the admitted count reaches that mark. Error
bursts record the mark at their turn in AW order and hand over nothing. This gives B in AW order,
after admission of every granule of the burst.

Data back to the ports, per channel:

=================  =====  ======================================================
Signal             Width  Meaning
=================  =====  ======================================================
ch_rdata_valid     1      device read data for a port read, at most one a cycle
ch_rdata_port      2
ch_rdata_slot      5
ch_rdata_data      256
ch_fwd_valid       1      forwarded data from the write buffer
ch_fwd_ready       1      per port, the port's skid buffer for this channel is empty
ch_fwd_port/slot   2/5
ch_fwd_data        256
=================  =====  ======================================================

Device data is never stalled. Each port's pdc_rd_return writes device data of channel c into its
RAM for channel c first, and keeps forwarded data in a two-entry skid buffer per channel, written
into the RAM when the port is free.

Slot reservation is inside the port side: pdc_port_rd takes a free slot of the target channel's
RAM from its pdc_rd_return before the granule request is sent, and tells the tracker which burst
and which position the slot belongs to.

Inside a channel
----------------

Admission and queues
~~~~~~~~~~~~~~~~~~~~

pdc_admit picks at most one read and one write granule a cycle from the holding registers
(stage ``_s0``). The class order is display, then ports waiting at admission longer than
``QOS_ADMIT_AGE``, then urgency, with ports over their regulator budget demoted to urgency 0, and
round-robin within a class. The picked read and write enter the lookup stage (``_s1``) together,
and the queue write follows (``_s2``). A read and a write admitted in one cycle are ordered read
first.

The queues export registered state to the scheduler, one bit or field per entry:

================  ========  =======================================================
Signal            Width     Meaning
================  ========  =======================================================
rdq_vld           N         entry waits to issue
rdq_dep_clr       N         no dependency outstanding
rdq_bank          N x 4
rdq_row           N x 18
rdq_col           N x 6
rdq_tag           N x 7     port and slot
rdq_hit           N         row-hit bit
rdq_crit          N         display-critical
rdq_prom          N         promoted (age at or past CAP minus LEAD)
rdq_urg           N x 2
rdq_older         N x N     bit i*N+j set when entry j is older than entry i
rdq_count         6         occupied entries
wrq_*             M         the same for writes (no tag, the entry index is the write-buffer
                            index), plus wrq_full (mask full, WR rather than MWR) and
                            wrq_flush (flagged by a waiting partial-hit read)
================  ========  =======================================================

The scheduler returns what it issued, in the cycle the command reaches pdc_dfi_if:

================  =====  ============================================================
Signal            Width  Meaning
================  =====  ============================================================
sch_rd_issue      N      one-hot, RD issued for the read entry
sch_wr_issue      M      one-hot, WR or MWR issued for the write entry
sch_act_valid     1      ACT-2 issued (row opens)
sch_act_bank/row  4/18
sch_pre_valid     1      bank closed (PRE, auto-precharge, or all banks with sch_pre_all)
sch_pre_bank      4
sch_pre_all       1      all banks closed (PREAB, or held while the reset pin is low)
================  =====  ============================================================

The decisions behind the lookup pipeline (the order point at ``_s1``, the window clear over
two cycles, the compare with the read of the same cycle and with granules still in ``_s2``,
and the write-buffer hold) come from the models in "Same-address ordering models".

Row-hit bits clear on a close and set one cycle after the ACT. The issue vectors free read
entries and clear dependencies, including the dependencies found by a lookup still in flight.

Admission to the write buffer: ``adm_wb_we``, ``adm_wb_idx`` (5), ``adm_wb_data`` (256) and
``adm_wb_strb`` (32) write a granule at the write-queue index. ``adm_fwd_valid``, ``adm_fwd_idx``
and ``adm_fwd_tag`` (7) ask for a forward copy. The write buffer returns ``wbf_free`` (M bits, a
pulse when an entry's data has been fetched and every forward from it is done), and the write
queue does not reuse an index before that pulse. It also returns ``wbf_fwd_afull`` (one bit per
port), and admission picks no read of a port whose bit is set.

Scheduler to PHY interface
~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler issues at most one row-class and one column-class command a cycle, each in its own
phase, on ``sch_cmd_*_ph0`` and ``sch_cmd_*_ph1``: valid, op (5), bank (4), row (18, for MRW, MRR
and MPC ``[15:8]`` is the mode register and ``[7:0]`` the operand), col (6), ap (auto-precharge,
or the pair flag on REFpb), tag (8, for RD and MRR) and widx (5, for WR and MWR). pdc_dfi_if
registers these onto the PHY, reads write data from pdc_wr_buf so that it leaves ``WLPH`` phases
after the WR phase, raises the read enables ``RLPH`` phases after the RD phase and pushes the
tag. It returns ``dfi_inflight`` (read or write data still to move) to the scheduler and to the
arbiter.

Sequencer port
~~~~~~~~~~~~~~

Every command that does not come from a queue enters the scheduler through one port, so the
bank and timing engine checks it like traffic: ``seq_cmd_valid``, ``seq_cmd_op``,
``seq_cmd_bank``, ``seq_cmd_arg`` (18, same use as the row field), ``seq_cmd_ap``,
``seq_cmd_tag`` (8) and ``seq_cmd_ready`` (a pulse when the command has been issued). The
scheduler gives these commands the highest priority and places them at their earliest legal
phase. pdc_chan_arb drives the port from the owner of the channel. On a PDE the argument can
ask the issue stage to send the PDX itself (see the power manager below).

Channel ownership
~~~~~~~~~~~~~~~~~

pdc_chan_arb grants the channel to traffic or to one sequence. Per-channel requesters are the
PHY update (pdc_dfi_if), power transitions (pdc_power) and periodic maintenance (pdc_maint). A
global sequence (init list, retraining, frequency change) raises ``gseq_req`` on both channels.
While it is pending no new per-channel sequence is granted, except a power exit, and each
arbiter raises ``arb_gfree`` when it runs no sequence and its device is awake, or in
self-refresh for a frequency change. The global owner asserts ``gseq_own`` to both channels in the
same cycle once both show ``arb_gfree``. A sequence is granted only while the refresh debt plus
``REF_CTRL2.SEQ_DEBT`` stays within the postpone credit (``ref_seq_ok``), otherwise refresh goes
first.

Global sequences
~~~~~~~~~~~~~~~~

pdc_maint runs the init and retraining lists and pdc_freq_chg runs a switch. They never own the
channels at the same time and share the channel ports through an OR in pdc_top. The owner raises
``gseq_req`` and ``gseq_stop`` together (and ``gseq_freq`` for a switch) and raises ``gseq_own``
on both channels in the cycle after it sees ``arb_gfree`` and ``ch_drained`` high on both. With
``gseq_stop`` high the scheduler stops traffic but refresh goes on, and ``arb_gfree`` stays low
while the refresh debt leaves no room for the sequence, so the refreshes before a switch come
from the refresh engine rather than from the switch itself.

Catching up needs closed banks. A non-urgent REFpb waits for its bank to close, and with traffic
stopped no PREpb comes, so under the open policy the debt would only fall by one per tREFIpb as
urgent refreshes close one bank at a time. To avoid this, pdc_chan_arb takes the channel for one
cycle (owner ``OWN_CLOSE``) when a global request finds no room and the channel is drained, and
sends a PREAB on the sequencer port. This happens once per request. Once the channel shows
``arb_gfree`` again, ``own_refresh`` is held low while ``gseq_req`` stays high, so a channel that
is ready first does not keep refreshing while the other one catches up. If its debt outgrows the
room again, ``arb_gfree`` falls and refresh resumes. For example, with ``POSTPONE`` 96,
``URGENT`` 88 and ``SEQ_DEBT`` 16, a channel at the urgent level owes eight refreshes, plus one
for every tREFIpb that passes meanwhile, before the switch takes it. It pays them with one REFab
and up to two REFpb (see Refresh).

A list MRW1 is sent once on the global port, and the scheduler sends MRW1 and MRW2 and pulses
``gseq_cmd_ready`` after MRW2. The next command is presented the cycle after a ready pulse. TXSR
and the CAS after a switch are left to the timing engine, which inserts CAS before the first
column command after any WCK stop. The periodic engine takes two separate grants for ZQ start
and latch, and for oscillator start and readout, so traffic runs during TZQCAL and TOSCRUN. An
MR4 read or an oscillator readout keeps its grant (``pseq_req`` high) until its MRR data has come
back or ``MAINT_MRR.CYCLES`` has passed, because a port read issued behind a lost MRR would take
the next burst. After a timeout the engine drops the grant and stays in ``PER_STUCK``, which
takes ``ch_run`` low, so the channel gets neither traffic nor refresh until reset.

Memories
--------

=====================  ================================  =====  ===========================
Memory                 Size                              Ports  Where
=====================  ================================  =====  ===========================
Write data buffer      32 x 288 bits per channel         1R1W   pdc_wr_buf, index = write
                                                                queue index, read by fetch
Forward copy           32 x 256 bits per channel         1R1W   pdc_wr_buf, same index, read
                                                                by forwards
Read data buffer       32 x 256 bits per port and        1R1W   pdc_rd_return, each channel
                       channel (8 in all)                       writes only its own RAM
Command list           64 x 32 bits                      flops  pdc_regs
Timing banks           4 x 11 x 32 bits                  flops  pdc_regs
=====================  ================================  =====  ===========================

Every RAM is reached through pdc_ram_1r1w. In simulation it holds a behavioural model, and for
ASAP7 synthesis (``PDC_ASAP7_MACROS``) it tiles the platform's 32 x 46 register-file macros, so
no array above 4,096 bits reaches synthesis. The wrapper keeps its own output register, because
the macro's read data is not specified to hold while its read enable is low.

Port side
---------

Each AXI port has a read side (``pdc_port_rd``), a write side (``pdc_port_wr``), a read return
(``pdc_rd_return``) and one ``pdc_addr_map`` per direction. The port sides cut bursts into
32-byte granules in address order, map each granule to a channel, bank, row and column, and
hand it to the admission of that channel. A port hands over at most one read and one write
granule per cycle, and a port waits when the holding register of the target channel is full,
even if its next granule goes to the other channel.

=====  ======================================================================================
Stage  Read side
=====  ======================================================================================
AR     The request is registered and checked (SLVERR, DECERR). Good bursts enter a split
       queue of 32 entries, and every burst takes a tracker entry in ``pdc_rd_return``.
Split  One granule a cycle. Consecutive beats that fall into one granule are merged, and the
       granule length is kept in a register, so no shift and subtract sits on this path.
_s1    The granule address goes through ``pdc_addr_map``. The granule reserves a slot of its
       channel's read-data RAM before it may move on.
_s2    The request waits on ``prt_rd_*`` until the channel takes it.
=====  ======================================================================================

The write side merges W beats the same way, so a FIXED write burst is one granule write, and
a WRAP burst that comes back into its first granule writes that granule a second time. The B
response of a burst leaves in AW order once every one of its granules has been admitted.

Address map
~~~~~~~~~~~

The map is combinational. The channel bit is removed first, then the bank bits are taken
from above the column bits, so a linear stream reads 512 bytes from each of four banks (one
per bank group) in a channel before it moves on, and one activation can serve 16 granules.

=========  ==============================
Field      Channel-local address bits
=========  ==============================
column     ``{L[12:8], L[5]}``
bank       ``L[14:13]`` with the row hash
group      ``L[7:6]`` with the row hash
row        ``L[32:15]``
=========  ==============================

Read return
~~~~~~~~~~~

Each port has 32 slots per channel, held in one ``pdc_ram_1r1w`` per channel. Device data and
forwards are written at the slot the read side reserved, and the slots of a burst are linked
in split order. The R arbiter takes the oldest eligible burst and stays on it until RLAST, and
a burst only becomes eligible when it cannot wait on a slot that only R could free. Forwards
go through a two-entry skid buffer per channel, and ``ch_fwd_ready`` is registered and high
only while both entries are free, because a forward arrives the cycle after ready was seen.
The R output queue has three entries, so RVALID never depends on RREADY in the same cycle.

Admission and command queues
----------------------------

Each channel takes a port's read and write requests into a holding register of two entries
per port and direction. The second entry keeps ``ready`` registered while a port sends a
granule every cycle. Every entry carries its age from the first cycle its request was
presented, and the queue entry later starts from that age. The admission pipeline has three
stages:

=====  ===========================================================================
Stage  Work
=====  ===========================================================================
_s0    Pick one read and one write by class and round-robin, take the index that
       each queue offers (registered), pop the holding register.
_s1    Compare the read and the write with every queue entry on bank, row and
       column (the results are registered in the queues), and with the granules in
       _s2. Write data goes to the write buffer. ``ch_rd_done``/``ch_wr_done``.
_s2    Turn the results into dependencies, a forward or a flush, and write the
       entries. Issue vectors of _s1 and _s2 are masked out of every result.
=====  ===========================================================================

A read follows the youngest unissued write of its granule. Each write entry keeps a youngest
bit, cleared when a newer write to the same granule is written, so the lookup finds at most
one write. When that write has a full mask the read is forwarded and its reserved index is
released, otherwise the read waits for the write's WR and the write is flagged for flush. A
write waits for every older unissued read of its granule (one bit per read entry) and for the
youngest older write (one index). A granule picked in the previous cycle is still in _s2 and
not in the queue, so we compare with it directly and carry a match on its reserved index. For
example, a port that sends W1 and then W2 to one granule in consecutive cycles gets W2 chained
behind W1, whatever their urgencies. The read picked in the same cycle as a write is older
and gets a bit in the write's vector unless it forwards.

Read entries are freed at issue, write entries when the write buffer pulses ``wbf_free``. An
index freed in cycle *t* is offered again from *t* + 2. Four read entries are kept for
display reads. Row-hit bits fall in the cycle after ``sch_pre_*`` and rise two cycles after
``sch_act_*``, from a 16-entry open-row table in each queue. Promotion and the display-critical
flag are compared with the threshold minus one, because they are registered together with the
incremented age.

The paths that need a full cycle are the _s1 compare (80 entries of 28 bits, registered on
both sides), the _s0 pick (4-bit class keys of four ports and round-robin, with every input
registered) and the _s2 assembly. At _s2 the issue test is done on the one-hot match vectors
rather than on encoded indices, and the free-entry count compares both outcomes of the late
``adm_rd_take_s0`` in advance. The token regulators of ``pdc_qos`` are shared by both channels
and count up to four admitted granules of a port per cycle. A regulator starts from ``LIMIT``
tokens in its first enabled cycle.

Scheduler, timing engine and refresh
------------------------------------

Each channel has one scheduler (``pdc_sched``) with the bank and timing engine
(``pdc_bank_timing``) and the refresh controller (``pdc_refresh``) inside it. Every cycle the
scheduler grants at most one column command and one row command from the two queues, the
refresh controller and the sequencer port. A command takes three cycles from the queue state
to the command slots:

=========  ==================================================================================
Stage      Work
=========  ==================================================================================
candidacy  Every entry is compared with registered per-bank readiness and becomes a column
           candidate (row hit), an ACT candidate or a PRE candidate (row miss). We register
           the candidates and a "beats" matrix per queue, in which entry *j* beats entry *m*
           when its class is higher, or the same and *j* is older (age matrix).
pick       The registered candidates lose what the grant in the issue stage makes stale. The
           winner of each queue is the candidate that no other live candidate beats, and its
           bank and phase-0 readiness are muxed out. Refresh, idle closes, auto-CAS and the
           sequencer are ranked against the queue winners. Each grant gets its phase
           (``pdc_sched_phase``) and is registered with kind, bank and phase.
issue      The grants mux the entry fields (AND-OR over the one-hot grants), check the
           engine's readiness of this cycle in their own phase and drive the command slots,
           the issue vectors and the ACT and PRE reports. A grant that is not ready is
           dropped, counted and picked again. It is never moved to the other phase.
engine     One down-counter per constraint and bank, loaded one cycle after the issue stage
           from its registered granted commands. Readiness is registered per phase for the
           issue stage, for the next cycle for the pick and for two cycles ahead for
           candidacy.
=========  ==================================================================================

Candidacy and pick cannot see the commands in the issue stage through the registered
readiness, so both mask them with the registered grant. Candidacy drops the granted entries,
every bank the issue stage touches for row candidates, the banks of row commands and of a
column command that will likely auto-precharge for column candidates, MWR candidates in the
bank of an MWR (tCCDMW), and all ACT candidates while a REFpb is sent (tPBR2ACT). Without the
MWR term the second MWR of a pair was granted two cycles after the first and dropped, and
``make test TESTS=ch_mwr_rate`` reached 0.958 column commands per cycle instead of 1.000.
The pick drops the granted entries, column candidates in the bank group of the column grant
(tCCD_L) or in the bank of the row grant, row candidates in the bank of either grant, ACT
candidates while a REFpb is sent or tRRD and the four-activate window allow no ACT1 in the
next cycle, and every row candidate while a command that spaces
all others (REFab, PREab, MRW2, a sequencer command) is sent. Conflicts that are left over (for example a column
candidate in a bank that a PREpb of the issue stage closes) are caught by the exact readiness
in the issue stage, so a stale view only costs a slot and one drop. The issue stage gives the
drops of each cycle (``iss_drop_count`` in pdc_sched, 0 to 2) and a saturating 16-bit total
(``iss_drop_total_q`` in pdc_sched_issue), which software reads in ``SCHED_DROP``.

Candidacy also shapes the traffic in two ways. Under an auto-precharge policy the last
queued hit of a bank waits until its auto-precharge meets tRAS (``bt_rdap_cnd``,
``bt_wrap_cnd``). Random reads reach their row at tRCD, about 12 nCK before tRAS allows the
close, and a read sent that early leaves the row open for a PREpb that takes a row slot. The
bank could not be activated again earlier anyway. The pick may then place the hit in either
phase, and in phase 0 the issue stage would find the auto-precharge 1 nCK short and send the
hit without it. Under the closed policy the hit therefore waits until the auto-precharge is
legal in phase 0 too (``bt_rdap_cnd_ph0``, ``bt_wrap_cnd_ph0``), so every row closes by
auto-precharge and no later ACT to the bank waits behind a PREpb. Under the adaptive policy the
phase-1 view is kept, and a hit placed in phase 0 leaves its row open for the hits of a stream
that are still to come. Holding those hits to phase-0 readiness as well closed the rows of
linear streams too early, and ``make test TESTS=top_perf_linear`` fell from 90.4% to 87.5% at
seed 1.

Second, while fewer than two bank groups hold open hits of the current direction, ACT candidates in those groups are held back if another group has one, so
column commands can alternate groups and tCCD_L does not set the pace. Promoted and critical
entries and the last part of a batch lift this rule.

The per-bank queue summaries (``pdc_sched_summary``) are registered one cycle old. The hit
counts per bank (two or more, three or more) leave out the column grant of the issue stage,
whose entry is still valid while it goes out. Candidacy then knows that a bank's next column
command is its last hit, and the issue stage sets auto-precharge on it.

A newly opened row reaches the summaries only in the third cycle after its ACT-2, because the
queues mark its hits two cycles after the ACT goes. For those two cycles the bank takes no
idle close and no PREpb from a queue, except for an urgent refresh (``page_fresh_s1`` in
pdc_sched_page). Without the hold, two promoted reads to different rows of one bank closed
each other's row over and over, since the older one won every ACT and the other's forced close
came before its column command.

A promoted or critical miss closes the row of its bank (a forced close), unless a promoted or
critical entry of the current direction still hits that row. Younger hits that keep arriving
would then hold the miss back for ever, so ``pdc_sched_summary`` counts the column grants of
the current direction to a bank that has a forced miss. After two of them the miss closes the
row all the same. The count restarts once the bank has no hits of the current direction left,
which is the case after the close.

These rules are applied for the mode of the cycle in which candidacy runs, and the forced
closes come from the summary, which is registered with the mode of the cycle before. Around a
change of direction the pick can therefore grant a PREpb that the rules of its own direction
forbid, and that is a fault of the scheduler, not a rule. In the counterexample of the lead run
(see "Formal") the channel turned to writes, and in the first cycle of the write batch
candidacy still used the read direction's forced closes, for which no write protects a row. A
younger promoted write to row 1 of bank 9 then closed row 0, which the oldest promoted write
hit, with no write sent to that bank since its ACT. ``make test TESTS=ch_prepb_protect``
replays those requests at the 1600 MT/s set and checks every queue PREpb against the promoted
hits of its own direction. It fails (cycle 56, bank 9) and is listed as known.

We tried three fixes, and each passed ch_prepb_protect but moved a perf figure the wrong way,
so all were backed out:

=============================================================  ========  ==================
Fix                                                            random    display, seeds 1/3
=============================================================  ========  ==================
none                                                           45.7 %    267 / 416
forced closes of both directions registered, current mode      45.7 %    361 / not run
forced closes and plain PREpb by the mode of the pick          44.5 %    265 / 336
forced closes only by the mode of the pick                     45.7 %    361 / 497
=============================================================  ========  ==================

The mode of the pick is ``mode_wr_s2`` with ``mode_switch_s1`` of pdc_sched_mode. The third
row also gave 44.5 % when the plain PREpb kept the hits of both directions in the cycle of the
change. Linear reads stayed at 90.4 % (seed 1) in every row. A later attempt should look at why the write batch's
first PREpbs move the display latency so much before it changes the rule again.

The row grant goes to the queue of the current direction when it has a candidate, unless an
urgent refresh is pending or a due refresh meets no promoted or critical entry. Next comes the
other queue while no refresh is due, then refresh, and the idle close comes last. In the last
part of a batch the other queue's ACT goes first, unless the current direction has a forced
close. A PREpb is held for a cycle when the column grant of the same cycle is expected to
auto-precharge, because only one close can be reported per cycle. The column grant goes to the
auto-CAS or to the queue of the current direction. Sequencer commands go alone.

ACT and MRW take two row slots. The second part goes exactly one cycle after its first part,
in the same phase, so ACT1 to ACT2 is always 2 nCK. A column and a row command to one bank are
never placed in one cycle, and the column wins.

The pick places every command at command-clock granularity, because tRRD of 5 nCK is 2.5
cycles. ``pdc_sched_phase`` keeps tRRD, the window of the last four ACT1s and tCCD_S (per
direction) as counters, loaded from the registered grants of the issue stage as if they all
went. Early in the cycle they tell the pick in which phases of the next cycle an ACT1 or a
column command may go, and the picks add whether the winner's bank is ready in phase 0. Then:

- A second part keeps the phase of its first part, and the column takes the other phase.
- An ACT1 takes the first phase that its spacing and its bank allow, even when the column
  wants it, and the column takes the other phase.
- Any other row command takes the phase that the column leaves.

A command that cannot have the phase left to it waits for the next pick. The one exception
is an ACT1 that can only take phase 1 while the column cannot move to phase 0 (because the
column before it went in phase 1 and tCCD_S is 2 nCK). Then the ACT1 waits for the next
cycle, whose phase 0 is only 1 nCK later, and the column keeps its slot. With this rule the
linear read utilization of ``make test TESTS=top_perf_linear`` went from 85.2% to 91.5%, and
the random one of ``make test TESTS=top_perf_random`` from 45.4% to 45.5%.

The oldest ACT candidate is not always the best one, because its bank may be ready only in
phase 1 while a younger candidate's bank is ready in phase 0. Its ACT1 then goes 1 nCK late and
pushes every later ACT1 back. Under the closed policy we therefore let an ACT candidate that is
ready in phase 0 beat the other row candidates of its class, which candidacy folds into the
beats matrix, so the pick itself is unchanged. This removed the 11 late ACT1s of 1,736 in
``make test TESTS=ch_act_cadence`` at seeds 1 and 2. Under the adaptive policy the same order
raised ``top_perf_random`` to 46.3% but lowered ``top_perf_linear`` at seed 1 from 90.4% to
88.9%, so there the oldest candidate still goes first.

For example, with tRRD of 5 nCK and no column command, ACT1s go in cycles 0 (phase 0), 2
(phase 1), 5 (phase 0) and so on. While reads stream, an ACT1 in phase 0 moves them to phase 1,
where they stay, so the following ACT1s go in phase 0, three cycles apart. The pick also keeps
the bank group of the column issued two cycles earlier out of phase 0 when tCCD_L needs it,
because candidacy cannot see that column yet.

The engine keeps its counters in nCK left from phase 0 of the current cycle. The commands of
the issue stage are decoded and registered first, and a command in phase q with a spacing of t
loads t + q - 4 one cycle later, because the counter is first seen two cycles after the
command. For example, tRCD of 18 nCK after an ACT2 in phase 1 loads 15. The register takes
the slot decode and the drop decision out of the paths into the counters. It also means that
the readiness of a cycle does not yet know the commands of the cycle before. The pick covers
them, since it masks the banks and bank group of the grants in the issue stage and keeps
tRRD, the four-activate window and tCCD_S itself, so the issue stage only drops what an
older command forbids. The readiness for the pick and for candidacy is used one and two
cycles later still, when the pick masks no longer cover that command, so the engine holds
back for one cycle what it could forbid. The banks of a row command or a column lose their
row readiness, the banks of a row command their column readiness, a read or a write holds
back the other direction, an MWR the MWR of its bank and a REFpb every ACT, and a command that
goes alone holds back everything. In the scheduler unit tests (``make test TESTS=sched_``)
these terms took the drops of a random or sequencer run from 2,800 to 5,400 down to 50 to 270. tRRD and the
four-activate window count from ACT1 to ACT1, and since every ACT2 follows its ACT1 by 2 nCK
the ACT2s are spaced the same. tRCD, tRAS, tRC and the other row timings start at ACT2.

The counters load the granted commands, not the sent ones, so a dropped command only holds
later commands back. The bank, power and WCK state follow the commands that went. They are
updated at once, and the readiness reads them one cycle later, together with the loads of the
same commands. Each counter is
two registers, the count for commands up to two cycles back and the load of the last cycle,
which are merged with a maximum one cycle later. A count is within a limit when each of its
parts is, so readiness compares the parts and the loads of this cycle separately and needs no
maximum. The load values per phase (t - 2 and t - 1) are registered, because the timing fields
are quasi-static. A read or write also loads the close of tRTP or tWRPRE plus tRPpb into the
bank's ACT counter, whether or not it carries auto-precharge, which is safe because a later
PREpb can only allow an ACT later still.

Reads and writes are served in batches (``pdc_sched_mode``). A write batch starts when the
write queue reaches the high watermark after at least ``RD_BATCH`` reads, and runs until the
write count falls to the low watermark after at least ``WR_BATCH`` writes. Write mode also
starts when no read can issue and writes are pending, and on a flush. A critical or promoted
read ends a write batch, and a promoted write a read batch, once the minimum batch is done.
This holds for a write batch that a flush keeps too. While such a read waits, a flush starts
a write batch only after the minimum read batch, because otherwise a run of reads to partly
written granules kept the channel writing while an older read waited past the cap. Only
entries whose dependencies are clear count as promoted or critical here. The minimum batch
counts every column command that leaves after the change, those of the previous batch still in
the pipeline included, but a batch ends only after one command of its own. Otherwise, with a
small minimum, two directions with promoted entries could hand the channel to each other
without either sending anything. Counting only the batch's own commands instead raised the
worst latency of ``make test TESTS=top_perf_display`` from 267 to 295 cycles.
With the recommended watermarks of 28 and 8 a write batch is 20 granules and the read batch
that refills the queue about 40.

Only the queue of the current direction sends column commands and PREpb. The other queue
may activate closed banks during a batch, but it never closes a row, because a promoted read
and a promoted write to two rows of one bank would otherwise close each other's row before
either column command could go. The last part of a batch is the last two write granules
before the high watermark in read mode and the last four above the low watermark in write
mode. In it the next direction's ACTs go first, until four of its rows are open, and a plain
PREpb may not close a row with hits of either direction. The first column commands after the
turnaround then find their rows open. For example, with the watermarks of 28 and 8 the reads
get the row slot once the write count is down to 12, and their rows open during the 32 nCK of
write-to-read gap. We stop at four rows because every further ACT of the next direction takes
a row slot from the current one, whose data bus is still busy. Without that bound the write
ACTs held the row slot for most of each read batch, and random throughput fell well below
that of no early ACTs at all. The batch count, the adaptive page timers and the refresh debt
see the issued commands one cycle late, from registers.

Activation account
~~~~~~~~~~~~~~~~~~

The channel and top benches bind a monitor into every pdc_sched (``dv/common/pdc_sched_acct.sv``),
and the perf tests print its two accounts beside the device's cycle account. The monitor keeps
its own tRRD and four-activate window from the ACT1s on the command slots. For every cycle in
which these allow an ACT1 in either phase and none goes, it names the one rule that held it
back, from the pick of the cycle before and the candidacy one cycle earlier still. The first
rule that applies is taken, in this order:

===============================  ==============================================================
Bucket                           Rule
===============================  ==============================================================
``slot_act2``                    the row slot belongs to the second part of an ACT or MRW
``slot_sequencer``               a sequencer command was granted
``phase_exception``              an ACT1 was granted and waits for phase 0 of the next cycle
``row_phase_kill``               another row command found no phase
``slot_prepb_queue``             a queue PREpb took the slot
``slot_prepb_idle``              an idle close took the slot
``slot_refresh``                 REFpb, REFab or the PREpb of an urgent refresh took the slot
``prepb_close_hold``             a PREpb waited behind an expected auto-precharge
``other_dir_refresh_due``        the other direction had an ACT winner and refresh was due
``other_dir_pre_winner``         the other direction's winner was a PREpb it may not send
``other_dir_rule``               any other grant rule kept an ACT winner out
``pick_mask_*``                  ACT candidates were all masked by the pick (``all``, ``refpb``,
                                 ``spacing``, ``bank`` for the grants in the issue stage)
``cand_*``                       a closed and ready bank with a queued miss had no candidate:
                                 REFpb hold, bank-group alternation, an entry mask, or the bank
                                 is the one in the issue stage (``cand_issue_bank``)
``no_bank_*``                    no closed and ready bank has a queued miss: the banks with
                                 misses are closed but within tRP or tRC (``closed_not_ready``),
                                 or open with a last hit held for tRAS, with other hits, or
                                 without hits
``no_queued_miss``               no queue holds a miss
``dropped``                      the ACT1 was granted and dropped at issue
===============================  ==============================================================

The column account does the same for every cycle without a read or write command. It separates
hits that the batch holds back (``held_by_batch``, only the other direction has hits) from
column candidates masked by the pick (``pick_mask``), the last hit held for tRAS
(``last_hit_tras``), banks blocked by a row command or an expected close (``bank_blocked``),
banks within tRCD or a turnaround (``bank_not_ready``), tCCD_S, a direction change in the issue
stage, a phase kill and the auto-CAS. Both accounts come from the design's own signals, so they
tell why the scheduler chose as it did, while the device account tells what the device would
have allowed.

Page policy
~~~~~~~~~~~

With the open policy a row is closed only by a conflicting entry (PREpb) or by refresh. The
closed policy sets auto-precharge on the last queued hit to a row, which needs a per-bank
count of hits up to three. We build that count from saturating counts of groups of eight
entries summed in a tree, because a running count over all 80 entries was 83 gate levels. The
adaptive policy closes a row with PREpb after a per-bank idle time that grows when a row closed
by the policy (idle PREpb or auto-precharge) is opened again and shrinks on conflicts, and at
its minimum it behaves as the closed policy. Under random traffic nearly every row is then
closed by auto-precharge. Note that streaming over many rows with the open policy spends three
row slots (PREpb, ACT1, ACT2) per activation, so the closed or adaptive policy is needed for the
linear and random throughput figures. Refresh candidates, the idle close and the adaptive
timers are in ``pdc_sched_page``, and the grant choice with the grant registers in
``pdc_sched_grant``.

Refresh
~~~~~~~

The refresh controller keeps a signed debt of per-bank refreshes, gaining one every tREFIpb
(scaled by the MR4 rate) and losing one per REFpb and a full round per REFab. A non-urgent
REFpb waits until its bank (or pair) is closed and idle, and an urgent one closes the bank
itself and blocks its activations. REFab is used when per-bank refresh is off, when the debt
passes the all-bank threshold, and for the catch-up of a waiting global sequence (below).

The device takes each bank once per round, in any order, so we keep a mask of the banks
refreshed in the round (``ref_done_q``). It is set from the REFpbs on the command bus, list ones
included, both banks of a pair at once, and cleared when no bank (or pair) is left. A REFab
leaves it as it is. When a REFab started a new round, the banks refreshed just before it could
be refreshed first again, two ahead of the others, and ``top_weak_switch_preab`` then found a
bank at a debt of 6 with the channel's debt at the gap and no room to pay. Every cycle ``ref_bank`` is chosen among the banks left, by four masks in turn: closed
with nothing queued, closed, open without a queued row hit, and any. The bank state comes
registered from pdc_sched (``bt_open`` and the queue summaries' hit and miss bits), and the
first bank of the winning mask is taken, so the choice is a few levels of masking and a 16-bit
priority encoder. For example, under a linear read stream that keeps bank 5 open with hits, the
other fifteen banks go first and bank 5 takes the last REFpb of the round. An urgent target is
held until its REFpb is on the bus, because pdc_sched_page blocks its activations and closes it,
and a target that moved with the bank state would leave the close half done.

A pull-in is judged on the debt less ``ref_phase_q``, the ticks counted since the last round
boundary, and a refresh that leaves the debt at or above zero on the debt alone
(``ref_pull_pb`` and ``ref_pull_ab``). A switch to another TREFIPB drops those ticks on both
sides (below). When we judged on the debt alone, an idle channel held at -40 in pair mode could
end a switch at -47, past the limit firmware had asked for. Each such switch could also give a
bank one refresh more than the intervals that passed, because a refresh pulled in for a dropped
tick is never matched by a whole interval (97 refreshes over 95 intervals after a few switches).
The price is a burst of pulled-in REFpbs after each round boundary instead of one per tick, the
same number over a round. With ``PULLIN`` of zero nothing changes.

A write that lowers ``PULLIN`` below the debt takes effect for the next choice, but a REFpb
granted in the cycle before it still reaches the debt up to four cycles later. We let it finish,
since the device is safe at the old limit, and the checker judges ``a_pb_low`` on the highest
``PULLIN`` of the last eight cycles (``top_ref_pullin_lower``).

The interval clock holds the time left to the next tick in eighths of an nCK, so every entry of
the table divides TREFIPB exactly, as the device divides its TREFI. Whole nCK are not enough.
With TREFIPB at 49 nCK and a code that halves the interval, a clock of 24 nCK ticks a round
every 192 nCK against the device's 196, and a debt held pulled in walks down one refresh per
bank about every 4,700 cycles.

When the MR4 code or the ``REF_RATE`` entry changes, we shift what is left by the change of the
power of two, rounding up when the interval gets shorter, so the share already run is kept as
the device keeps it. For example, with TREFIPB of 228 nCK and 1,500 nCK left at code 0 (eight
times the interval), a read that returns code 4 (half the interval) leaves 24 nCK. Keeping the
1,500 nCK would put the count 13 ticks behind the device.

When a switch changes TREFIPB, the device starts a new TREFI at the final SRX. The switch loads
the new set after its frequency handshake has begun, which the channel sees as
``gseq_clk_chg``, and ``ref_handshake_q`` holds that until the clock runs again. We then start a
new interval and subtract from the debt the ticks counted since the last round boundary
(``ref_phase_q``, up to 15, or 7 in pair mode), because the device had not added them to its
banks yet.

A ``TIMING_LOAD`` that changes TREFIPB is not a switch, and the device keeps the share of its
TREFI. We keep ``ref_phase_q`` and would have to multiply the remainder of the running tick by
the new TREFIPB and divide it by the old one, which no cycle has room for. So the clock runs on
from the old remainder with the new interval, and a small serial unit works out the product (16
cycles) and the quotient (23 cycles), rounded up. At cycle 41 we add the difference between the
two remainders to ``ref_remain_q``. A remainder that comes out below zero ticks once per cycle
until it is positive again, and one that comes out above the interval delays the next tick, so
the ticks that fell early or late in the 41 cycles are made up. The rate table entry is frozen
meanwhile, so the difference and the clock are in the same units. For example, with TREFIPB going
from 229 to 137 nCK at the nominal code and 100 nCK left of a tick, the device keeps 59.9 nCK
and ticks after 30 cycles. Our clock would tick after 50. At cycle 41 the difference of
-40.1 nCK takes its remainder below zero, so it ticks at cycle 42 and runs in step from there.

A new code counts from the cycle after the one in which ``ch_mr4_valid`` is high. pdc_maint
raises it for the periodic reads and for every list MRR of MR4, because the device takes the new
rate at any MRR of MR4. From the MRR to that cycle the read holds the channel, so no refresh goes
out on a stale count. The table entry of the code is registered before the rescale, which keeps
the MR4 input out of the interval clock's path (31 levels from the port in the scheduler's unit
synthesis before this register).

The device took the rate at the MRR, so those k cycles from the MRR on ran at the new rate
there and at the old one here. pdc_sched reports every MRR of MR4 that it sends
(``iss_mr4_s3``, a cycle late), and ``ref_mr4_age_q`` counts the cycles from the MRR until the
entry is loaded. In the cycle after, the scale of the change is known, and we add 16k eighths
shifted by it less 16k to ``ref_remain_q``, through the same adder as the TREFIPB correction. The
clock then stands where it would be had the rate changed at the MRR, and a tick that this
brings forward or pushes back is made up as above. A read whose data has not come back 127
cycles after its MRR is taken as lost and gets no correction. For example, at set point 2 a
move from code 0 (four times the interval) to code 3 (half) with k = 9 takes 15.75 nCK off the
remainder, 0.64 of a 24.5 nCK tick. Without it, our round boundary lay up to that far from the
device's, and a switch that fell between the two dropped a round more or less than the device.

The debt takes a tick one cycle after the clock (``ref_tick_q``), and ``ref_phase_q`` and the
dropped round follow the same registered tick, so the debt's adder no longer sits behind the
rescale and tick compare. The unit's deepest register path went from 29 levels to 22
(ref_exp_q to ref_remain_q), and 23 from the ``tim`` port.

A REFpb reaches the debt three cycles after its grant, so the request is withdrawn while one
is in the issue stage or being reported. Otherwise a pull-in could pass ``PULLIN`` by one, and
with a short tPBR2PBR the next REFpb would go to the same bank before its bit was set in
``ref_done_q``. The urgent level does not keep the scheduler busy in self-refresh or deep sleep, where
the debt is frozen. A debt that reached it during the entry (the interval clock still runs
until SRE) used to wake the channel right after SRE, and the channel then looped through SRX,
two REFpb and SRE without ever reaching deep sleep.

A REFab from a command list is held in the channel arbiter while ``ref_list_room`` is low, so the
list engine simply sees its command accepted later. The flag is registered from the debt and
drops while a refresh is between the issue stage and the debt, because the debt only shows a
REFab two cycles after it is sent and the list's next REFab can be granted before that. The
floor of seven rounds below zero leaves one round for the spread of the refreshes over the
banks, since within a round some banks have had one refresh more than others, and for our interval clock running up to one tick ahead of
the device's.

While a switch or a list waits for room, the scheduler stops traffic and still lets refresh run
(``own_refresh`` high, ``own_traffic`` low), which pdc_sched passes on as ``ref_seq_wait``. The
debt must then fall by ``debt + SEQ_DEBT - POSTPONE`` before the sequence can start. REFpbs pay
one per TPBR2PBR, and at MR4 code 3 in pair mode that barely outruns the interval (85 nCK
against 114.5 nCK at set point 0), so 16 refreshes took about 2,600 cycles. We therefore ask
for an urgent REFab while the sequence is more than two refreshes short of its room and the
REFab leaves the debt at or above minus ``PULLIN``. The scheduler closes any open bank with a
PREab and sends it. The last one or two refreshes go as REFpb, which end sooner than a REFab
(one REFpb and its TRFCPB is 132 nCK, two are 217 nCK, a REFab is 263 nCK). A REFpb that is
still between the issue stage and the debt holds the REFab back, so the debt it is judged on
is complete.

A PHY update, a periodic maintenance read or a power request waits in the channel arbiter until
the debt plus ``SEQ_DEBT`` is at most ``POSTPONE``. Under steady traffic a REFpb only pulls in
when its bank is idle, so with ``SEQ_DEBT`` above ``POSTPONE - URGENT`` the debt could rest in
the band where the request waits and refresh is not yet urgent. While such a request waits, the
arbiter therefore raises ``arb_ref_hurry`` (registered), and the refresh controller treats its
target as urgent until the debt leaves room. With the reset ``SEQ_DEBT`` of 8 the debt is
already urgent whenever there is no room, so traffic sees no change.

The due flag of a REFpb (``ref_positive``) is set for any debt other than zero, not only for a
positive one. A pulled-in REFpb therefore takes the row slot ahead of ordinary row commands once
its bank is closed, as an owed one does, and only a REFpb at a debt of exactly zero waits for a
slot the queues leave free. We keep it that way because the strictly positive flag measured
worse. Over seeds 1 to 8 top_perf_linear averaged 87.45% with it against 88.95%, and was lower
at six of the eight seeds. The display figure moved from 267 to 413 cycles at seed 1, but over six seeds its
worst read moved only from 416 to 413 cycles, so that part is the spread of one seed.

The number of refreshes does not change (about 210 REFpb per channel in a linear run at seed 1,
none urgent and no forced close). What changes is the resting debt, about -7 with the
current flag and about 0 with the strict one. At 0 a pull-in is wanted in 98% of the cycles
instead of 59%, and it goes in row slots that the queues leave empty. The adaptive page timers
learn only from idle closes made while no REFpb is wanted (``iss_pre_idle_s3`` in pdc_sched),
so with the strict flag they learn almost nothing, and linear reads made 21% more ACTs (3,528
against 2,911 on channel 0). Counting every idle close did not bring the loss back (88.7% at
seed 1 with the strict flag, 82.2% with the current one), so this is not the whole mechanism.

WCK and the reset pin
~~~~~~~~~~~~~~~~~~~~~

The engine keeps one bit for WCK. A CAS sets it, and PDE, SRE and DSE clear it. RD, WR, MWR
and MRR are ready only while the bit is set, so the first column command after a stop waits
for a CAS. For traffic the scheduler grants that CAS itself (auto-CAS) once a bank has a
column hit. For an MRR from the sequencer it sends the CAS in place of the MRR, and the MRR
follows when ``TWCKS`` has passed.

A device whose reset pin is low closes every bank and stops WCK. We register
``dfi_reset_n`` in ``pdc_sched`` and, while the registered pin is low, hold every bank idle,
the WCK bit clear and the power state active, because the device leaves any low-power state
when its pin goes low. The same register drives ``sch_pre_valid`` and ``sch_pre_all``, so the
queues and the open-row tables drop every row hit as if a PREab had gone out. For example,
after a list that pulses the pin, a read to the row that was open before the list needs an
ACT and a CAS again. The bank counters keep running, which is safe because no command may
be sent until the list has raised the pin and ended.

Known limits
~~~~~~~~~~~~

Logic depths are counted as levels of two-input AND, OR and XOR gates after Yosys synthesis of
the module alone (``abc -g AND,OR,XOR``, ``ltp -noff``). The budget per cycle is about 13 levels.

=========================================  =================================================
Limit                                      Effect
=========================================  =================================================
Pick of one 48-entry queue (mask, age      23 levels, of which 7 mux the winner's bank
reduction, bank of the winner)             out of the one-hot grant
Issue stage (readiness lookup,             27 levels to the command slots, through the
placement, command slots)                  phase placement and the auto-precharge decision
Timer load in pdc_bank_timing              57 levels, from the timing fields through the
                                           load arithmetic and the counter maximum
Interval clock in pdc_refresh              34 levels through the 19-bit reload adder
One close report per cycle                 A PREpb waits a cycle behind a column
                                           command that is expected to auto-precharge
Sequencer commands                         At most one every other cycle, except the
                                           PDX that the issue stage sends after a PDE
ACT cadence                                tRRD and the four-activate window count from
                                           ACT1 to ACT1 in the pick, so ACT1s can follow
                                           2 and 3 cycles apart at tRRD of 5 nCK (80 % of
                                           the data bus for 64-byte accesses). An ACT1 that
                                           only fits phase 1 waits 1 nCK when the column
                                           cannot leave phase 1. Under the adaptive policy
                                           the oldest ACT candidate goes first even when
                                           its bank is ready only in phase 1
Bank availability                          Scattered 64-byte traffic needs one ACT per
                                           6.1 nCK for 65 %, which keeps about ten of the
                                           sixteen banks inside tRC. The queued misses
                                           gather in those banks, so the ACT stream waits
                                           for a closed and ready bank (activation account)
=========================================  =================================================

PHY interface, write buffer, power and ownership
------------------------------------------------

pdc_dfi_if registers the scheduler's two command slots onto the PHY, so a command presented in
cycle *n* is on the PHY in cycle *n+1*. Each RD, MRR, WR and MWR is also written into one of two
lists in issue order, together with the controller cycle in which its data work is due. For a
read that is the cycle before its first enabled phase, for a write it is one cycle earlier
still, because the write data comes out of the buffer RAM a cycle after the fetch. A pointer
walks each list as a free-running cycle counter reaches its entries. The fire decision for the
next cycle is registered, so the comparison looks at whichever entry will be at the head then.
An odd start phase carries the second half of a granule into phase 0 of the next cycle (one
128-bit hold register for writes, one carry flag for read enables).

Returned read phases are paired into granules by a half register, whatever cycle boundary or
gap falls between the halves, and each granule pops the oldest tag. Tags with bit 7 set go to
``ch_mrr_*``, the others to ``ch_rdata_*``.

=======================  =========  ===================================================
Structure                Size       Notes
=======================  =========  ===================================================
Pending write list       32         index, MWR flag, start parity, due cycle
Read tag list            64         tag, start parity, due cycle, three pointers
Write data RAM           32 x 288   pdc_ram_1r1w, strobes in the upper 32 bits
Forward copy RAM         32 x 256   pdc_ram_1r1w, data only, read by forwards
Forward request FIFOs    4 x 8      one per port, write index and read slot
=======================  =========  ===================================================

The interface needs RLPH of at least 2 and WLPH of at least 4 phases, and at most 64 reads
waiting for data. The pending write list cannot overflow, because every entry holds a
write-queue index that is not reused before it is freed.

pdc_wr_buf writes every granule into two RAMs. The fetch RAM holds data and strobes and is read
only by the PHY interface, whose fetch cannot wait. The forward copy holds the data alone,
because only writes with every strobe set are forwarded, and is read only by forwards. With a
single read port the fetch would have to win, and a write batch that fetches every cycle kept
forwards waiting for over a thousand cycles in the channel testbench.

Forward requests wait in one FIFO per port, so a port whose R channel is held off keeps its own
requests and nobody else's. Every cycle we pick round-robin among the ports that have a request
and ``ch_fwd_ready`` high, and the data leaves in the next cycle. A port with a full skid buffer
is simply not a candidate, so the other ports see no delay from it. For example, when port 0 holds RREADY low
for thousands of cycles, its skid buffers fill, its FIFO fills to the stop level and admission
stops taking port 0 reads, while forwards to ports 1 to 3 go out as before.

``wbf_fwd_afull`` has one bit per port. It is registered and high while three or fewer entries
of that port's FIFO are free, which covers the reads of that port already past the admission
pick. pdc_admit then leaves that port's reads in their holding register and keeps admitting the
other ports. Every buffer entry keeps a fetched flag and a count of pending forwards over all
ports, and ``wbf_free`` pulses once the fetch is done and the count is zero.

pdc_chan_arb hands the channel to traffic or to one sequence, with PHY update before
maintenance before power entry. A grant needs ``ref_seq_ok`` and no pending global request, and
a granted owner keeps the channel until it drops its request. ``arb_gfree`` is registered.

The arbiter also keeps the exit spacing across a timing load. The timing engine loads its TXSR
counter from the set that is active at the SRX, so when a switch loads a set with a longer
TXSR shortly after a power exit, the switch's own SRX could leave too early. We count the
cycles since the last SRX on the sequencer port and hold every sequencer command until
``2 * age + 1`` reaches TXSR of the active set. The flag is registered and cleared in the cycle
of the SRX ready pulse. pdc_freq_chg pulses its timing load in the cycle in which the last PHY
handshake completes, two cycles before it shows SRX, so the flag has seen the new set by then
and the switch takes no longer than before. ``own_traffic`` and ``own_refresh`` wait for the
same flag, so a ``TIMING_LOAD`` that lands within TXSR of a power exit holds traffic and refresh
to the TXSR of the new set as well. A power entry is not granted before the spacing has passed
either. Otherwise the power manager could decide on an entry right after an exit, while the
queues are briefly empty, and send a PREAB some 100 cycles later into traffic that has arrived
meanwhile.

TXDSM after a DSX is kept with a second age in the same way, with one exception. The age rule
does not know the phase of the DSX, so it lets a command go 2 to 4 nCK after TXDSM at the
earliest, which would keep a DSE out of the phase-1 clock that follows a DSX in phase 0 with an
odd TXDSM. We therefore keep TXDSM as it was at the DSX (``arb_dsx_txdsm``) and hold a DSE by
age only when TXDSM has grown since. Otherwise the timing engine's own count is exact and
places the DSE. Every other command keeps the age rule.

The same counting covers every other spacing that a switch can leave running. The timing
engine counts each spacing with the set in force at its first command, so the SRE of a switch has
already waited out the old values. The final SRX must also meet the new ones, so we keep the
cycles since the last REFAB (from the scheduler's outputs, whoever sent it), the last SRE, the
last MRW and the last MRR, MPC or PDX, and hold an SRX on the sequencer port until TRFCAB, TSR,
TMRD and the largest of TMRR, TMPC, TZQLAT and TXP of the active set have passed. The flag
(``arb_exit_ok``) is registered like ``arb_xsr_ok`` and gates only the SRX of a switch
(``gseq_freq`` with the global owner), so traffic and the other sequencer commands are not
delayed. An SRX of a command list or of the power manager meets the set of its own SRE, which
the timing engine counts exactly, so it goes at its first legal clock. Held by the ages, which
round to whole cycles, a list SRX that follows its SRE by an odd TSR came 2 to 4 nCK late and
never in phase 1.

A spacing that has passed at the old clock must not hold the SRX, because it was met before the
clock changed. pdc_freq_chg sends a one-cycle ``gseq_clk_chg`` to each channel together with the
rise of ``dfi_init_start``. The target set is loaded only as the handshake completes, so ``tim``
still holds the old set in that cycle, and the arbiter saturates every age (SRX, DSX, REFAB,
SRE, MRW and the short group) that meets it. A saturated age counts as met against any set. Only
a spacing still running at the handshake then holds the SRX to the new value. A channel woken
from deep sleep at set point 2 just before a switch to set point 0 used to wait TXDSM of set
point 0 (2,812 nCK) from the DSX, which took the switch to 1,329 cycles. Its SRE had already
waited the 600 nCK of set point 2, so that DSX no longer holds the SRX.

pdc_dfi_if times an acknowledged PHY update against ``PHY_TIMEOUT.CYCLES``. Past the limit it
moves to a state that keeps ``dfi_phyupd_ack`` and its arbiter request high until reset and
raises ``upd_timeout``, which pdc_channel ORs with the power manager's lp timeout into
``ch_phy_timeout``.

pdc_power keeps its grant from PREAB through the stay to the end of the exit, so a wake needs
no new grant, and the global owner can take over a settled self-refresh for a frequency change.
The idle counter runs while both queue counts are zero and nothing waits at admission. We do not
use ``sched_idle`` for it, because that also falls for every refresh, and at set point 2 (TREFIPB
of 49 nCK) a REFpb every 25 cycles would keep a 40-cycle ``PWR_PD_IDLE`` from ever expiring. The
entry itself still waits for ``sched_idle``. After PREAB (or REFAB on the way into
self-refresh) we count ``ceil(TRPAB / 2)`` or ``ceil(TRFCAB / 2)`` cycles, and also
``ceil(TRFCPB / 2)`` from the last REFpb the channel sent, because the scheduler holds PDE and
SRE while a refresh runs. PDE or SRE is presented three cycles before that count ends, the time
from our state change through the pick to the issue, so it goes out at its earliest cycle. A
request seen before then turns the entry back to traffic. An offered command cannot be
withdrawn, because the scheduler may already have granted it, so once PDE or SRE is presented it
is sent, and the exit follows after the minimum stay.
We count the minimum stay ourselves (TSR after SRE, TCKE after PDE, TXDSM after DSX) as
``ceil(T / 2) + 1`` cycles from the cycle after the command, which keeps the channel resident
(and a PHY update acknowledged at once) while the device may not leave yet. SRX waits for the
whole count. PDX, and DSE after a DSX, must go at their first legal clock, so we decide on them
``pwr_lead`` cycles before the count ends (4, or 5 for an odd T). The command then reaches the
pick in the cycle before that clock, and the timing engine places it in phase 0 or 1. For
example, with TCKE of 101 nCK and the PDE in phase 0 of cycle n, the count starts at 52 in
cycle n+1, we decide in cycle n+48, the PDX is picked in cycle n+49 and sent in phase 1 of cycle
n+50, which is PDE + 101 nCK. A DSE that follows SRE has no rule of its own and still waits for
TSR and the settle.

A short TCKE can end during the two settle cycles after PDE, so a PDX may also be decided
there. In the cycle of the PDE and the one after it, ``sched_idle`` is still low from the PDE
itself, so we take the wake from the queue counts, admission, refresh and the display tolerance
instead. With TCKE of 5 nCK or less the PDX is decided in the PDE's own cycle, and the same
decision marks the PDE below, so a request that arrives in that cycle still gets its PDX at
PDE + TCKE. The mark lies above the operand byte, which the scheduler decodes for MPC early in
the cycle, so this late decision only meets registers there.

Such a PDX cannot take the usual way through the sequencer port. The pick holds every command
back for one cycle after a PDE, so a PDX shown in the next cycle could go no earlier than
phase 0 three cycles after the PDE's cycle, which is later than PDE + TCKE for TCKE of 5 nCK or
less (except after a PDE in phase 1 with TCKE of 5 nCK). We therefore mark the PDE in its
argument (bit 11 set, TCKE in bits 10 to 8) whenever the wake is already known when it is sent,
and the issue stage follows it with the PDX itself. In the cycle after the PDE it takes the PDX
off the port with ``seq_cmd_ready`` and sends it in the row slot at PDE + TCKE, in that cycle
or the next, like a second part. For example, with TCKE of 3 nCK and the PDE in phase 0 of
cycle n, the PDX goes in phase 1 of cycle n+1. With the PDE in phase 1 it goes in phase 0 of
cycle n+2. A clock more than two cycles after the PDE's cycle (TCKE of 5 nCK after a PDE in
phase 1) is left to the port, which then reaches it exactly. The argument never reaches the
PHY, because the issue stage clears the row field of a PDE. In the cycle after a marked PDE the
arbiter shows the PDX without its TXSR and TXDSM holds, which the PDE has already passed, so the
PDX is never taken while ``seq_cmd_valid`` is low. A bound assertion in the power manager's
checker compares every PDX taken this way with PDE + TCKE of the active set.

The wake latency of a stopped clock adds 4 cycles (clock restart plus an lp handshake of two
cycles). The latency sums are three register stages deep, since the timing fields are
quasi-static.

While a frequency change owns the channel (``gseq_own`` and ``gseq_freq``, registered),
``ch_pwr_state`` reads 2, because the switch keeps the device in self-refresh from its SRE to
its SRX. pdc_freq_chg samples the state before it takes the channel, so a channel that was
awake still gets its PREAB and SRE. The wake latency stays that of our own state.

Every lp handshake (clock stop, deep-sleep entry and the release of either) is timed against
``PHY_TIMEOUT.CYCLES``, and 0 turns the limit off. A PHY that neither raises nor drops
``dfi_lp_ack`` in time makes us drop ``dfi_lp_req`` and stop in a blocked state until
``rst_n``. The device stays where it is (power-down, self-refresh or deep sleep, with the
clock disabled if a stop was under way), the power manager keeps the arbiter's grant, so no
traffic or sequence reaches the channel, and the state is shown on one output.

==================  ===  ===================================================================
Signal              Dir  Meaning
==================  ===  ===================================================================
``ch_phy_timeout``  out  high from the lp handshake abort until reset, from a flop. The top
                         ORs it into ``STATUS.CH_BLOCKED`` and sets
                         ``INT_STATUS.PHY_TIMEOUT`` on its rise.
==================  ===  ===================================================================

Note that a read sent while ``dfi_reset_n`` is low is dropped by the PHY, so its tag never
leaves the tag list. Firmware that runs traffic before its init list has raised the reset pin
will fill the list after 64 such reads, and the checker reports the overflow.

Registers and global sequences
------------------------------

The APB slave lives in ``pclk`` and hands one access at a time to ``clk`` through a four-phase
request and acknowledge (pdc_apb_cdc). The request and its payload flops are reset by the
controller reset brought into ``pclk``, not by ``presetn``, so an access that has crossed always
finishes its handshake even if the APB side is reset under it. Only the request and acknowledge
pass through pdc_sync_2ff. The address, write data and read data are held still by the handshake
and are sampled directly in the other clock, so they need a max-delay constraint rather than a
synchronizer.

Resets
~~~~~~

Each reset pin goes through its own pdc_rst_sync, and the controller reset is brought into
``pclk`` a second time inside pdc_apb_cdc.

==================  ======  ==============  ====================================================
Reset               Clock   Source          Flops behind it
==================  ======  ==============  ====================================================
``ctrl_rst_n``      clk     ``rst_n``       ports, read return, channels, registers, sequencers
``apb_rst_n``       pclk    ``presetn``     APB side of pdc_apb_cdc (pending flag, PREADY,
                                            PSLVERR, PRDATA)
``ctrl_rst_p_n``    pclk    ``ctrl_rst_n``  crossing request and payload, acknowledge
                                            synchronizer, controller-up flag
==================  ======  ==============  ====================================================

Every AXI READY and VALID comes from a flop on ``ctrl_rst_n``, or from such a flop ANDed with
one, so it drops the moment ``rst_n`` falls. An APB access starts its crossing only when both
up flags are set. A controller reset under a pending access clears the request flop, and the APB
side then ends the access with PSLVERR. When the reset lands in the one cycle where PREADY is
already high with OKAY, we force PSLVERR from the controller-up flag, so no access completes
without an error while the controller side is in reset. The bound checker of pdc_top checks each
AXI handshake and PREADY against these resets.

Note that in simulation a synchronizer whose first stage starts at its reset value gives the
flops behind its output no edge. ``ctrl_rst_p_n`` and the crossing flops then hold their random
start values until the first ``pclk`` edge, so the checkers of a reset domain start only after
they have seen its reset low at a clock edge.

pdc_regs answers every access two cycles after the request. The first cycle reads one word per
region (status and interrupts, configuration, timing banks, command list) and the second picks
the region, which keeps the 64-word list multiplexer and the timing-bank multiplexer in cycles of
their own. ``cfg`` and ``tim`` come straight from flops. The active timing set is a copy, loaded
from bank 0 by INIT_START, from the target bank by a switch, or from LOAD_SEL by TIMING_LOAD once
both channels are idle.

============  ===================================================  ====================
Unit          Job                                                  Storage
============  ===================================================  ====================
pdc_apb_cdc   APB slave, crossing to ``clk``                       one access in flight
pdc_regs      registers, timing banks, active copy, interrupts     about 4,700 flops
pdc_maint     list engine, ZQ, MR4 and oscillator per channel      three state machines
pdc_freq_chg  set-point switch                                     one state machine
============  ===================================================  ====================

Most of the register flops are the command list (2,048) and the four timing sets (1,408). They
are plain flops with one write decoder, because a RAM macro would add a read cycle to the list
engine and the active copy must be readable as a whole.

The list engine fetches one entry, decodes it in the next cycle and then waits in a state of its
own for the command ready, the MRR data, the WAIT count or a PHY handshake. Entries therefore take
at least three cycles, which is far below the device spacings they carry. We run the init and
retraining lists as global sequences of the list engine itself. A set point's MR list is run on
behalf of pdc_freq_chg, which already owns both channels at that point, so the two never hold
``gseq_own`` at the same time and pdc_top merges their channel ports with an OR.

A switch takes both channels once ``arb_gfree`` and ``ch_drained`` are high on both in the same
cycle. It sends PREAB and SRE to every channel that is still awake, starts the MR list, runs the
init handshake with the target in ``dfi_frequency``, loads the target bank as the handshake
completes and sends SRX. We leave TXSR and the CAS to the scheduler's timing engine and the arbiter, so
the switch lets go as soon as SRX has been accepted. The refresh that may be needed first comes
from the refresh engine, because the arbiter keeps ``arb_gfree`` low until the debt leaves room
for the sequence.

pdc_freq_chg checks a request in the cycle it arrives and either takes it or pulses
``ev_freq_err``. It takes it only in its idle state, with no list running, a target below 3 and
both channels running (``ch_run`` of pdc_maint, which is ``CH_INIT_DONE`` without the channels
held by the reset pin or an MRR timeout). A list that starts in the same cycle still wins,
because the switch leaves its idle state only once ``list_busy`` is low.

The list engine times its MRR data against ``MAINT_MRR.CYCLES`` and each periodic engine does
the same for its MR4 and oscillator reads. A list that runs out of time stops in its blocked
state and keeps both channels. A periodic engine stops in a stuck state of its own, which clears
its bit of ``ch_run``, so pdc_top gives that channel no traffic, refresh or grants. In both
cases the tag list of pdc_dfi_if is out of step from that MRR on, which is why nothing more is
sent until reset.

``ch_run`` also falls from a ``RESET_PIN`` entry that drives the pin low until the END of a list
that leaves it high (``lst_pin_hold``), so a pulse inside a retraining list or a switch's MR list
holds traffic and refresh until that list has ended, and pdc_refresh restarts its debt from zero
at that END. pdc_freq_chg remembers which channels saw the pin low while it owned them and sends
its final SRX only to the others, because a reset device is not in self-refresh. pdc_power gets
the pin as well and leaves any low-power state without PDX or SRX while it is low.

Each periodic engine keeps the oscillator baseline of its channel. The END of an init or
retraining list clears it, and the next readout becomes the new baseline. A run whose start
went out before that END (the engine between its two grants, or waiting for the second) is marked
stale and is neither stored nor compared, so a baseline never mixes counts from before and after
the training.

pdc_regs checks every write to ``REF_CTRL`` and ``REF_CTRL2`` against the other word as it is
held, on the write path itself. A write that would leave a global sequence without refresh room
(see the specification, "Controller refresh") is dropped and raises an internal event one cycle
later, which sets ``INT_STATUS.CFG_ERR``.

The first MR4 read of a channel comes from ``mr4_first``, which pdc_maint raises for one cycle
when the channel's bit of ``ch_run`` rises and ``MAINT_MR4`` is not 0. That bit rises exactly
where pdc_refresh restarts its debt from zero, at the END of the init list and at the END of a
list that raised the pin again, and the periodic engine takes the pulse as an ordinary MR4 tick.
Before we had it, refresh counted at code 0 for a whole interval after the init list. With code
0 at four times the interval and the device at the nominal code, a switch to set point 2 before
the first read left the count five rounds behind the device, and with the debt held postponed
the device reached 9.

The list engine can raise ``dfi_ctrlupd_req`` or ``dfi_init_start`` three cycles after it has seen
``arb_gfree`` and ``ch_drained`` on both channels, and nothing in between checks the channels
again. It relies on pdc_chan_arb starting nothing of its own while it shows ``arb_gfree``. A
closing PREAB that started in that cycle, when the refresh room ran out just as the flag was
shown, used to reach the device under the list's ctrlupd handshake.

The periodic engine takes a separate grant for each half of ZQ calibration and of the oscillator
run, so traffic goes on during TZQCAL and TOSCRUN. Its MR4 and oscillator reads are told apart
from list reads by the order of issue, and they never reach ``MRR_DATAn``.

A handshake timeout in a list or a switch leaves both channels owned by the sequencer, so no
traffic or refresh is granted until the next controller reset. During retraining the device is
first put in self-refresh, because refresh stops with the channels held.

Formal
------

``make formal`` runs four SymbiYosys proofs and one cover run, two at a time. It fails on an
error, a time-out, an undecided proof or an unexpected counterexample. Each proof wraps a few
units with four read and four write entries and a small address set, and drives the rest of the
channel only as the specification allows. Every property is computed once, as a
flag in a checker of its own (the ``*_fv_chk`` modules among the bound checkers). The formal
wrapper asserts the flag as an immediate assertion, and the same checker is bound as a
concurrent assertion into every channel and the top in simulation, and for ordering into the
queue testbenches too.

===========  ===================================  =====================================  ===============  ============
Proof        Units                                Property                               Engine           Result
===========  ===================================  =====================================  ===============  ============
Ordering     admission, read and write queues     same-granule order, forwards, the      smtbmc bitwuzla  unbounded
                                                  oldest entry free to go
Progress     admission, queues, scheduler (pick,  every queued entry sends its RD or WR  abc bmc3         depth 149
             issue, bank timing, refresh)         within ``SCHED_AGE.CAP`` cycles
Count        the same                             no entry is queued before step 3, and  smtbmc bitwuzla  unbounded
                                                  no wait count passes the steps since
Read return  pdc_rd_return of one port, fed by    every reserved slot is read out once,  abc bmc3         depth 11
             both channels                        in split order, and R carries it
===========  ===================================  =====================================  ===============  ============

The ordering checker keeps a ghost copy of the admission order. Each entry records its granule
and the entries admitted before it from the lookup stage (``_s1``) until its issue, and the
checker asks that every read waits for exactly the youngest older write of its granule, every
write for its older reads and its youngest older write, and that forwards come only from that
write. The address set is three bits, one each in bank, row and column, so every field of the
compare decides a collision somewhere. On its own the property is not inductive, so the
checker also ties the queues to the ghost: index allocation, queued fields, the youngest-write
bits, the registered ready bits and the lookup results of the pipeline. With them the proof
closes by induction at depth 1, in about a minute, and holds for runs of any length.

The progress wrapper uses a small timing set (tRC 4 nCK, tRCD 2, tRFCpb 4, tREFIpb 16) with
per-bank refresh, pull-in and the open-page policy, so refreshes come every eight cycles. LEAD
is set by the rule of the specification to 140 (S = 0, R = 3, W = 9, Q = 8, C = 16) and CAP to
145. The write buffer frees a written entry within four cycles, no sequence runs and the PHY
always owns the traffic. The count starts when the entry is written into its queue, not when
the request is presented, so it misses the admission wait. Besides the cap, the checker bounds
the lead of the oldest promoted entry of each queue that is free to go by R + W + 2C = 44
cycles, its own cost and one entry of the other direction.

With the old rule LEAD was 27 and CAP 32, and the run to depth 40 reached the cap at cycle 38,
by an entry written at cycle 6, the earliest. On the first scheduler the counterexample there
was a promoted read and a promoted write to one bank and different rows that closed each
other's row, which is gone because the queue of the other direction may only activate. Three
more counterexamples at cycle 38 followed, each with an entry written at cycle 6:

- Read 0 (bank 8, row 1) hit its row from cycle 14. Read 3 waited for two partial writes, so
  they were flagged for flush and the channel turned to writes at cycle 14. A flush kept write
  mode against promoted reads, so the channel wrote until both flushed writes had gone at
  cycle 37, and a promoted write to row 0 closed the read's row on the way. This was a design
  fault, since a run of such flushes could hold a read for ever. It is fixed in pdc_sched_mode
  (see Scheduler, timing engine and refresh).
- Write 0 (bank 1, row 1) waited while row 0 of bank 1 served two reads and then two younger
  promoted writes that hit it. A forced close gave way to every promoted hit of its bank, so
  hits that kept arriving could hold the miss for ever. This was a design fault too, fixed by
  the streak count in pdc_sched_summary.
- Write 0 (bank 9, row 0) still waited with the two fixes in. A read opened row 1 of bank 9 at
  cycle 12, and no column command goes before cycle 22, because the first one after reset
  waits for the WCK start (CAS in cycle 18). The write turns the channel after one read, and
  its PREpb goes at 26, but the ACT of row 0 comes only at 32, behind two older ACTs of both
  queues. Promoted reads take the channel back at 30 and hold it until 36 (with a batch
  minimum of one, every promoted entry of the other direction ends a batch), so the write has
  no column slot before cycle 38.

No rule in the last trace can hold an entry for ever. The wait is the sum of the scheduler's
own latencies, which the old rule for LEAD did not count. In these traces the first read came
eight to ten cycles after its row hit because of the WCK start, the column command in a new row
came about nine cycles after the PREpb of the old one (cycles 26 to 35 in the first trace), and
a change of direction cost three to four cycles without a column command. The rule now has a
term W for the WCK start and adds 9 and 4 cycles to C for the row change and the turnaround.
The requests of the last trace are the channel test ch_agecap_start.

With the corrected rule the lead bound ends in a counterexample at step 50, found by abc bmc3
with CaDiCaL once ``scorr`` had merged the registers that are constant from reset. The bound
assumed one entry of the other direction at most, which no rule of the scheduler promises, so
its task runs only by hand. In one trace a promoted read miss closed, in a read batch, the row
that the oldest promoted write had just opened, because the forced close of a direction counts
only that direction's hits. In the earlier trace a PREpb at cycle 40 closed row 0 of bank 9,
which the oldest promoted write hit. Its candidacy was registered in the last cycle of a read
batch, when bank 9 had no read hits that were free to go, and the pick granted it in the first
cycle of the write batch. A replay in the channel bench shows the same fault with the forced
closes, which in the first cycle of a write batch still follow the read direction. Both are a
fault of the scheduler (see Scheduler, timing engine and refresh), which costs a row cycle and
does not break the cap.

For the cap, the wrapper ties off the second port and banks 8 and 9, so one port requests banks
0 and 1 with one row and one column bit, while refresh still goes to every bank. A count lemma,
proved by induction, shows that no entry is queued before step 3 and that no wait count passes
the steps since then. A wait can therefore reach the cap of 145 at step 148 at the earliest,
and bmc3 checks step 148 of a 149-step run. The proof covers the entries written at step 3,
the first that can be, for any requests that follow them. Entries written later are not
covered.

The read-return wrapper drives pdc_rd_return as pdc_port_rd and the channels may: up to 32
bursts of one to four granules, slots reserved in split order, and device data or a forward
arriving once per reserved slot on either channel, in any order. Each beat's data names its
slot and how often that slot was reserved, and R must return those tags in the order the
granules were read out. The cover run shows that the first R beat and a second reservation of
a slot can come in cycle 10 after reset, the first two-beat burst can end in cycle 11, and a
slot can be returned on R for the second time in cycle 15. The proof runs to depth 11, so it
covers the first three but not a slot's second return, and each further cycle costs minutes. The unit has 32 burst trackers and 64 slots, set by
project-wide widths, and cannot be made smaller for the proof without changing it.

Synthesis and timing
--------------------

We synthesize with the OpenROAD flow scripts on ASAP7. ``SYNTHESIS`` and
``PDC_ASAP7_MACROS`` are defined, so every RAM is built from the platform's 32 x 46
register-file macros, and ABC maps the logic to the RVT cells of the slow (SS) library with the
flow's speed script. A unit synthesized alone is read through the slang frontend and flattened.

The whole pdc_top keeps its channel and port modules (pdc_channel, pdc_port_wr and the four
pdc_port_rd), and everything below them is flattened into them. It is read through the Yosys
Verilog frontend instead of slang, because slang makes one module per instance while the Verilog
frontend makes one per parameter set. Both channels then share one pdc_channel, which Yosys
maps once and Verilator builds once. The modules are kept by name in ``SYNTH_KEEP_MODULES``
rather than with the flow's ``SYNTH_HIERARCHICAL``, whose first pass runs without our
``SYNTH_ARGS``. A pdc_port_rd is listed under the name Yosys derives from its ``PORT``
parameter. Yosys does not optimize logic across the kept boundaries.

The synthesized netlist is timed with OpenSTA inside openroad, before placement. Setup is checked with the WC (SS)
libraries and hold with the BC (FF) libraries. Clocks are ideal and nets carry no wire load,
so the figures are logic delay only and every path will lose slack once it is placed and
routed. At the slow corner a level costs about 45 ps here, which is why a passing path can
still be far above the 13 levels a cycle that we design for.

==================  ==========================================================================
Constraint          Value
==================  ==========================================================================
``clk``             2.133 ns (468.75 MHz)
``pclk``            10 ns, asynchronous to ``clk``
Input delay         30 % of the period (max), 5 % (min), 0 (min) on the write-data inputs
                    of pdc_wr_buf
Output delay        30 % of the period (max), 0 (min)
Resets              no timing from ``rst_n`` and ``presetn``
==================  ==========================================================================

The only crossing is pdc_apb_cdc, whose payload is held stable while the request and
acknowledge pass pdc_sync_2ff, so the two clocks are declared asynchronous. The resets are
asserted asynchronously and released through pdc_rst_sync. Recovery and removal are left out
before placement, because the reset nets are not buffered yet, so only data pins are timed.
A unit without a ``clk`` port (pdc_addr_map) is timed port to port against a virtual clock.

Two Yosys options in ``SYNTH_ARGS`` differ from the flow defaults. ``-noabc`` skips the generic ABC run inside
``synth``, because the flow maps with its own liberty-aware ABC afterwards. ``-noshare`` turns
off resource sharing. On the flattened scheduler the SHARE pass finds some 240 shift cells
(the bank and class decodes of pdc_sched_pick and pdc_sched) whose outputs feed conditional
logic, and it runs one SAT problem per pair of them, which takes hours for each channel.
Written as compares and AND-OR reductions, the same decodes leave SHARE nothing to pair, and
it finishes on pdc_sched in under a second. Sharing would also put a multiplexer in front of
the shared operator, which costs depth that we do not have. The platform's full-adder map is
not used (``ADDER_MAP_FILE`` is empty), so ABC maps the adders with the rest of the logic.

Running it
~~~~~~~~~~

==================================================  ============================================
Target                                              Result
==================================================  ============================================
``make synth``                                      netlist of pdc_top in ``build/syn``
``make sta``                                        WC setup and BC hold of that netlist
``make synth sta DESIGN_NAME=u FLOW_VARIANT=u``     one unit ``u`` alone
``make syn-units``                                  every unit alone, table in
                                                    ``build/syn/units.tsv``
``make pnr UNIT=u``                                 placement and routing of unit ``u``, checked
``make gate-reset GATE_UNIT=u``                     netlist of ``u`` from unknown state in Icarus
``make gate-smoke GATE_UNIT=u``                     top_smoke with the netlist of ``u`` in pdc_top
==================================================  ============================================

``make sta`` writes, for each corner, a summary, the worst paths, every failing endpoint, the
worst register-to-register paths and the worst path of every unit, and then checks them with
``syn/sta_check.py``. A missing report, a missing key or a line that does not parse fails the
target. Negative slack does not fail it. Units are named by their instance chain with the
generate scopes left out, so both channels share one row (for example
``u_channel.u_sched.u_bank_timing``).

A unit timed alone gets the port budgets above on every port, so a path from a port is
pessimistic and we also give its worst register-to-register path. In pdc_top the same unit
sees registered neighbours and the in-context figures are the ones to trust.

Results
~~~~~~~

The whole controller was synthesized with ``make synth`` and timed with ``make sta``. Slack
is in ps and area in um\ :sup:`2`, both before placement. The first three runs were flat, and
the fourth kept the channel and port modules.

=========================  =====================  ====================  ====================  ====================
Figure                     Before pipelined pick  After pipelined pick  Split scheduler       Channel kept
=========================  =====================  ====================  ====================  ====================
Cells                      621,806                706,238               750,766               756,862
Registers                  94,959                 105,079               109,476               110,109
Area                       91,423                 103,234               108,954               109,974
Setup WNS at WC            -102.2                 +107.2                +660.1                +753.7
Setup TNS at WC            -11,429                0                     0                     0
Failing setup endpoints    447 of 100,168         0 of 110,930          0 of 115,116          0 of 115,787
Hold WNS at BC             -1.9                   -1.7                  -1.7                  -1.7
Failing hold endpoints     576 of 100,168         64 of 110,930         64 of 115,116         64 of 115,787
Yosys run time             1 h 23 min (loaded)    44 min                2 h 11 min (loaded)   1 h 44 min (loaded)
=========================  =====================  ====================  ====================  ====================

The fourth run was made on the RTL of commit e1055ff, which holds the later changes listed
below for the third run but is not the final RTL of this release. pdc_channel has 220,753
cells and is instantiated twice. The Yosys time is wall time on a loaded machine, 49 minutes
of it CPU time, and for its first hour a second copy of the same run competed with it.
Its worst setup path runs inside pdc_rd_return of port 0, from ``rrt_cur_head`` to
``rrt_slot_busy`` after 20 levels, and the worst path of the channel is in the scheduler's
grant (+821.4 ps, 26 levels). The 64 hold endpoints are the write-data pins of the
write-buffer macros, as in the earlier runs.

The third run was made on the design with the split scheduler, the phase assignment in the
pick and the renamed periphery. It does not contain the later changes: the cuts in depth of
the grant, the phase choice and the bank engine (see "Scheduler units" below), the progress
fixes of the mode and summary units, the refresh room for list REFABs, the ``SCHED_DROP``
register, and the power, maintenance and arbiter fixes that the soak tests led to. Its worst path is
the grant loop of the scheduler at 29 levels with +660.1 ps, and every unit meets setup at WC
with at least that slack. The 64 hold endpoints are again the write-data pins of the
write-buffer macros, which hold repair fixes in layout.

The second run was made on the design as it stood once the pipelined pick, the per-port
forward path and the first low-power changes were in. Later changes to the channel arbiter,
the maintenance sequencer, the reset-pin handling and the port lists are not in it. Before the
pipelined pick every failing setup endpoint was in the scheduler: the paths started at a grant
register of pdc_sched or at a bank field of a queue entry and ended in pdc_bank_timing or in the
next grant, after 39 to 47 levels. With registered candidacy and a registered grant bank the
worst path is now the issue stage into the bank-timing load (36 levels, +107.2 ps), and the
pick units sit at about +1,000 ps. Every failing hold endpoint is a write-data pin of a write-buffer macro, driven
straight from the ``adm_wb_data`` flops of pdc_admit with no cell in between. The macro asks
for slightly more hold time than the flop's fastest clock-to-output, which is a case for hold
repair rather than for the RTL. The layout of pdc_wr_buf below checks that hold repair
removes it.

The worst path of each unit inside pdc_top in the second run (``make sta``,
``build/syn/reports/asap7/pdc/base/sta``)
is given below. Endpoints are counted over both channels and all four ports. The level counts
come from the flat mapping, where ABC recovers area on paths that meet the clock, so a unit
can show more levels here than when it is synthesized alone.

=================================  ===============  =========  =======  ======  ======  ========  ============
Instance                           Module           Endpoints  Failing  WNS     Levels  Hold WNS  Hold failing
=================================  ===============  =========  =======  ======  ======  ========  ============
u_channel.u_sched.u_bank_timing    pdc_bank_timing  3,704      0        107.2   36      28.3      0
u_channel.u_wr_queue               pdc_wr_queue     7,066      0        272.5   37      37.3      0
u_channel.u_dfi_if                 pdc_dfi_if       5,314      0        276.0   40      32.9      0
u_port_wr                          pdc_port_wr      10,472     0        474.2   31      36.2      0
u_qos                              pdc_qos          64         0        554.6   31      40.8      0
u_channel.u_rd_queue.u_age_matrix  pdc_age_matrix   4,608      0        581.7   30      48.1      0
u_channel.u_rd_queue               pdc_rd_queue     6,419      0        598.2   31      46.1      0
u_channel.u_wr_buf                 pdc_wr_buf       1,328      0        611.4   29      37.3      0
u_channel.u_admit                  pdc_admit        1,232      0        633.4   29      37.0      0
u_maint                            pdc_maint        440        0        642.0   32      34.8      0
u_port_rd                          pdc_port_rd      9,120      0        676.0   35      36.5      0
u_channel.u_admit.u_rd_hold        pdc_adm_hold     992        0        692.0   32      46.9      0
u_channel.u_admit.u_wr_hold        pdc_adm_hold     5,504      0        693.5   32      46.9      0
u_freq_chg                         pdc_freq_chg     54         0        699.5   31      38.9      0
u_channel.u_sched.u_refresh        pdc_refresh      137        0        714.2   32      38.2      0
u_rd_return                        pdc_rd_return    28,548     0        720.3   22      36.1      0
u_channel.u_sched                  pdc_sched        2,076      0        731.7   32      37.7      0
u_channel.u_power                  pdc_power        285        0        886.3   27      30.8      0
u_channel.u_rd_queue.u_open_rows   pdc_open_rows    80         0        905.6   27      38.2      0
u_channel.u_wr_queue.u_open_rows   pdc_open_rows    610        0        905.6   27      38.2      0
u_channel.u_wr_queue.u_age_matrix  pdc_age_matrix   2,048      0        987.1   22      39.1      0
u_channel.u_sched.u_pick_wr        pdc_sched_pick   2,304      0        1015.5  23      33.6      0
u_channel.u_sched.u_pick_rd        pdc_sched_pick   4,992      0        1024.6  22      33.6      0
(top)                              pdc_top          18         0        1088.9  21      44.7      0
u_rd_return.u_ram                  pdc_ram_1r1w     4,680      0        1093.7  17      27.4      0
u_channel.u_chan_arb               pdc_chan_arb     46         0        1113.7  21      40.0      0
(ports)                            output           1,911      0        1115.2  6       38.5      0
u_channel.u_wr_buf.u_ram           pdc_ram_1r1w     1,322      0        1282.1  11      -1.7      64
u_channel.u_wr_buf.u_fwd_ram       pdc_ram_1r1w     1,170      0        1305.9  10      1.4       0
u_regs                             pdc_regs         4,266      0        1369.1  14      33.8      0
u_apb_cdc                          pdc_apb_cdc      115        0        1828.8  4       37.5      0
u_apb_cdc.u_req_sync               pdc_sync_2ff     1          0        2003.8  1       30.8      0
u_ctrl_rst_sync                    pdc_rst_sync     1          0        2003.8  1       30.8      0
u_apb_cdc.u_ack_sync               pdc_sync_2ff     1          0        9870.8  1       30.8      0
u_apb_cdc.u_ctrl_rst_sync          pdc_rst_sync     1          0        9870.8  1       30.8      0
u_apb_rst_sync                     pdc_rst_sync     1          0        9870.8  1       30.8      0
=================================  ===============  =========  =======  ======  ======  ========  ============


Every unit alone (``make syn-units``) gives the cell count and area below. WNS includes the
port budgets, and the register columns give the worst register-to-register path. These units
were synthesized from the RTL just before the pipelined pick was merged, so the scheduler rows
show the earlier pick. The registered refill strobe of pdc_qos gained 40 ps on the unit alone.

===============  ======  =====  ======  =======  ======  ==================================================
Unit             Cells   Area   WNS     Reg WNS  Levels  Worst register path
===============  ======  =====  ======  =======  ======  ==================================================
pdc_addr_map     328     36     549.4   -        8       cfg[0] to map_bank[2] (ports)
pdc_adm_hold     622     94     1008.8  1471.3   11      wait_q[7] to hold_aged
pdc_admit        18,850  2,884  235.9   1160.7   18      g_port[1].u_wr_hold.hold_data[316] to wr_age_s1[2]
pdc_qos          1,662   192    568.4   1070.0   21      qos_refill_q to g_port[2].tokens_q[6]
pdc_age_matrix   10,439  1,511  1144.1  1904.5   4       age_older[1501] to age_older[1501]
pdc_open_rows    1,879   262    559.1   1663.2   8       open_row_q[6][15] to hit_s2_q
pdc_rd_queue     33,621  4,846  925.8   1446.3   14      rdq_crit_thr_m1_q[1] to rdq_crit[45]
pdc_wr_queue     26,689  4,029  911.1   1469.9   13      wrq_prom_thr_m1_q[0] to wrq_prom[2]
pdc_bank_timing  26,532  3,221  21.3    640.2    28      rtp_rp[1] to bt_op_ph1[17]
pdc_refresh      1,097   131    845.6   1388.9   14      remain[11] to ref_debt[0]
pdc_sched        65,084  7,509  -595.7  -27.2    43      g_col_wr[30] to u_bank_timing.bt_op_ph0[17]
pdc_port_rd      12,720  1,723  586.2   1359.5   15      rdp_alloc_size[1] to rdp_queue_addr[10][29]
pdc_port_wr      13,709  1,917  764.4   1304.9   17      wrp_b_rd[0] to s_bid[3]
pdc_rd_return    43,824  7,349  554.0   944.6    14      rrt_cur_head[1] to rrt_slot_filled[54]
pdc_wr_buf       5,346   2,156  860.1   1344.8   14      g_fwd[1].wbf_fifo_count[0] to wbf_fwd_pend[117]
pdc_apb_cdc      445     75     1308.8  1942.7   3       xfer_ack_c to xfer_busy_c
pdc_regs         30,201  3,917  449.5   1608.9   9       load_bank[0] to tim[280]
pdc_maint        3,799   491    662.8   1221.3   13      osc_timer[0] to osc_timer[23]
pdc_freq_chg     441     56     1124.4  1488.3   8       f_count[1] to f_count[22]
pdc_chan_arb     218     28     763.0   1668.5   5       arb_srx_age[2] to arb_srx_age[13]
pdc_power        1,545   218    679.8   1491.7   9       half_txdsm[3] to pwr_hold[16]
pdc_dfi_if       15,708  2,114  810.4   1315.3   10      upd_count[0] to upd_count[23]
===============  ======  =====  ======  =======  ======  ==================================================

Scheduler units
~~~~~~~~~~~~~~~

On the RTL of this release ``make synth sta DESIGN_NAME=pdc_sched FLOW_VARIANT=pdc_sched``
meets setup at WC with +83.1 ps and hold at BC with +31.8 ps. The worst path runs from ``cfg``
into ``sch_cmd_ap_ph0`` (19 levels), through the compare of each bank's adaptive limit with
``SCHED_PAGE.ADAPT_MIN``. In pdc_top ``cfg`` comes straight from the register file's flops
through pdc_channel, and pdc_dfi_if registers ``sch_cmd_ap_ph0`` at once, so the path is a
register-to-register path whose two port budgets the unit run charges. We now register the
auto-precharge policy of each bank together with the limit it compares (``page_ap_policy_s2``
in pdc_sched_page), which takes ``cfg`` off the path. A new value of the policy or of
``ADAPT_MIN`` takes effect one cycle later, as the clamped limit already did. With the
register ``make test TESTS="top_perf_|ch_act_cadence"`` gives the same figures and accounts as
before, line for line.

The sub-unit table of ``make sta`` lists the worst path by slack into each instance, and for
pdc_sched_grant and pdc_sched_phase these are port paths (``seq_cmd_valid`` to
``gnt_row_bank_hot_s2`` and ``rdq_bank`` to ``phs_row_phase_s2``, 27 levels each). The query
over the worst register path of every endpoint gives the deeper figures below. The RTL of both
units and of the pick stage is unchanged since the run before, whose sub-unit table gave 24
and 23 levels. On the deepest paths 6 to 8 of the levels are BUFx2 cells, which ABC builds as
chains behind high-fanout nets such as ``gnt_row_bank_s2`` (four in front of the picks, seven
in front of the issue stage's readiness muxes) and ``seq_cmd_valid``. We take the growth to be
in that buffering, but the run before was not repeated to count its buffers.

=============  =======  ========  =======  ========  =======  ========
Instance       Release  Above 25  Trial    Above 25  Last     Above 25
=============  =======  ========  =======  ========  =======  ========
u_bank_timing  33       199       30       238       29       233
u_grant        30       132       33       192       29       123
u_phase        29       2         30       2         27       1
u_refresh      29       15        30       21        31       25
u_pick_rd      28       1,725     29       2,081     28       1,609
u_pick_wr      27       723       29       914       27       569
u_issue        27       15        26       7         28       14
u_summary      26       4         26       2         25       0
(top)          25       0         28       1         21       0
=============  =======  ========  =======  ========  =======  ========

The trial run held two restructurings besides the policy register. The picks gave the grant
each winner's one-hot bank and expected auto-precharge from one AND-OR over the entries, and
took the issue-stage masks from registered one-hot banks instead of comparing every entry with
``gnt_row_bank_s2``. The perf figures and accounts of ``make test TESTS="top_perf_|ch_act_cadence"``
stayed the same, but the depths moved by up to three levels either way, WC slack rose to
+155.7 ps and the unit grew from 130,340 to 137,793 cells, so both were backed out. The pick
endpoints above 25 levels are ``beats_s1``, which candidacy now feeds through the closed-policy
phase-0 order. The last two columns are a run with the policy register and the first fix of
the forced closes in "Scheduler, timing engine and refresh" (130,907 cells, 9,490 registers).
That fix was backed out after the run, and the RTL with the policy register alone was not
synthesized. The run meets setup at WC with +219.2 ps, where the worst path is now the port path from
``wrq_full`` to ``sch_cmd_row_ph1`` (16 levels), and hold at BC with +31.8 ps. The grant and
phase units stay at 29 and 27 levels. Bringing the grant and phase loop to 25 levels needs the
picks, grant choice and phase choice of one cycle to lose about five levels of logic, or ABC to
build trees instead of buffer chains, and we have not found an RTL change that does that
without a cycle.

The scheduler with its units was synthesized and timed as one unit with ``make synth sta
DESIGN_NAME=pdc_sched FLOW_VARIANT=pdc_sched``. This is a unit run before placement, so every
port carries the budgets of the constraint table. Every setup endpoint meets the clock at WC
(worst +138.1 ps, 0 of 9,321 failing, from ``cfg`` through the issue stage to
``sch_cmd_ap_ph0``) and hold is met at BC (+34.5 ps). The run has 121,889 cells, 9,318
registers and 14,911 um\ :sup:`2`, and Yosys took 31 min with three cores on a busy machine.

The worst register path by slack is now +891.2 ps at 24 levels, inside the grant, and only two
endpoints of u_pick_rd lie above 25 levels (26, from ``mode_wr_s2`` through candidacy to
``row_ph0_s1``). The loop that runs from the grant registers through the picks, the grant
choice and the phase choice back into the grant registers was 29 levels, and we shortened it in
four places without adding a cycle:

- The masks that the picks and candidacy apply for the grants in the issue stage are decoded
  from the new grants and registered with them in pdc_sched_grant (``gnt_row_bank_vld_s2``,
  ``gnt_row_bank_hot_s2``, ``gnt_col_bank_hot_s2``, ``gnt_all_s2`` and a few flags). Each mask
  in pdc_sched is then one gate after its flop, where it used to be a decode of the grant kind
  and bank.
- The grant choice is written as one-hot selects, with the picks' winners and ACT flags in the
  last levels. The phase unit takes those selects and the opcode and bank of the refresh or
  idle close, which are known early, so no path runs from a pick's winning bank into the phase
  choice.
- The queue entry vectors of the row grant are registered without the phase unit's answer,
  which comes last, and a registered keep flag masks them after the flop
  (``gnt_row_keep_s2``). The answer then drives a few flops instead of 80 and their buffers.
- Each pick ranks its row candidates with its own registered copy of the mode
  (``sch_rd_rank_s2`` and ``sch_wr_rank_s2`` in pdc_sched, from ``mode_switch_s1`` of
  pdc_sched_mode). That select reaches every pair of entries, and ABC had buffered
  ``mode_wr_s2`` as a chain of eleven buffers with candidacy at its end.

The engine's idle report ``bt_banks_idle`` is now formed from the registered open state and a
registered copy of the all-banks ACT readiness. It has the same value in the same cycle, and
the issue stage no longer lies in front of it. The throughput figures did not change
(``top_perf_linear`` 90.4 %, ``top_perf_random`` 45.7 %, ``top_perf_display`` 267 cycles,
``ch_linear_util`` 98.1 %).

The table gives, for each instance, the worst path into its registers and the worst of those
paths that starts at a register. Slack is in ps at WC and levels are mapped cells.

=============  ======  ======  ===============================  ======  ======  ====================================
Instance       Slack   Levels  Worst path                       Reg     Levels  Worst register path
=============  ======  ======  ===============================  ======  ======  ====================================
u_grant        373.0   25      rdq_bank (port) to               891.2   24      ``gnt_row_bank_s2`` to
                               ``gnt_col_bank_hot_s2``                          ``gnt_col_bank_hot_s2``
u_phase        431.3   22      rdq_bank (port) to               909.4   23      ``gnt_row_bank_vld_s2`` to
                               ``phs_row_phase_s2``                             ``phs_row_phase_s2``
u_summary      559.9   21      wrq_bank (port) to               1119.4  19      ``gnt_col_wr_s2`` to
                               ``sum_hit_three_s1``                             ``sum_hit_three_s1``
u_pick_wr      571.6   20      cfg (port) to ``col_cand_s1``    954.8   24      ``mode_wr_s2`` to ``row_ph0_s1``
(top)          571.9   18      rdq_bank (port) to               1092.4  18      ``gnt_row_bank_s2`` to
                               ``sched_idle``                                   ``sched_idle``
u_pick_rd      600.7   20      cfg (port) to ``col_cand_s1``    968.1   24      ``mode_wr_s2`` to ``row_ph0_s1``
u_bank_timing  603.0   20      cfg (port) to ``bt_open``        924.5   24      ``gnt_row_bank_s2`` to
                                                                                ``bt_act_cnd_ph0``
u_page         643.3   20      cfg (port) to ``page_limit_s2``  1269.6  19      ``page_limit_eff_s2`` to
                                                                                ``page_limit_s2``
u_refresh      731.3   17      cfg (port) to ``ref_debt``       1105.0  21      ``gnt_row_bank_s2`` to
                                                                                ``ref_pb_want``
u_mode         970.5   13      wrq_count (port) to              1146.5  19      ``mode_wr_s2`` to ``mode_prep_s2``
                               ``mode_batch_s2``
u_issue        138.1   17      cfg (port) to                    424.7   21      ``gnt_row_bank_s2`` to
                               ``sch_cmd_ap_ph0`` (output)                      ``sch_cmd_ap_ph0`` (output)
=============  ======  ======  ===============================  ======  ======  ====================================

In that run the drop total of the issue stage still had no load inside pdc_sched and was
removed, so the row of u_issue gives the worst path into the command outputs and the deepest
path from a register to them. ``make sta`` reports the register paths of the whole unit only,
so the register path of each instance was read from the same netlist with an OpenSTA query
limited to the registers of that instance. The same query counts, over the worst register
path of every endpoint, how deep the instance goes and how many endpoints lie above 25
levels. On the netlist of the earlier run, before these changes, it gives the left columns
below.

=============  ==============  =============  ===============  ==============
Instance       Deepest before  Deepest after  Above 25 before  Above 25 after
=============  ==============  =============  ===============  ==============
u_grant        29              25             164              0
u_phase        27              23             2                0
(top)          27              21             1                0
u_summary      22              21             0                0
u_pick_wr      28              25             38               0
u_pick_rd      29              26             69               2
u_page         22              20             0                0
u_bank_timing  29              25             220              0
u_refresh      20              22             0                0
u_mode         21              19             0                0
=============  ==============  =============  ===============  ==============

A first run of the same scheduler logic, made before the bank engine was brought to the house
conventions, gave +945.7 ps and 22 levels for the worst register path, at most 24 levels on
any endpoint and none above 25. ABC recovers area on paths that have slack, so the depth of a
path can move by one or two levels from one run to the next. The last candidacy path that
still starts at ``mode_wr_s2`` (the direction select of candidacy and the bank-group rule) is
the next one to take from a registered copy if the two endpoints at 26 levels stay.

pdc_sched_summary alone meets WC with +634.9 ps (18 levels, rdq_bank to
``sum_hit_three_s1``). Its registers feed only outputs, and in that run the report check of
``make sta`` took the missing register-to-register path for an error, as for pdc_sched_pick,
so BC was not timed for it. The check now accepts such a unit.
That run and the run of pdc_sched_grant alone (13 levels) were made on the RTL before these
changes, and the grant was not synthesized alone again.

In an earlier run, the scheduler units were synthesized alone once the phases moved
into the pick and the engine loaded from registered commands (``make synth sta
DESIGN_NAME=u FLOW_VARIANT=u``, WC).
A unit alone sees the port budgets on every port, so the port paths below are pessimistic.

===============  ======  ======  ======  =======  ======  =============================================
Unit             Cells   Regs    WNS     Reg WNS  Levels  Worst path
===============  ======  ======  ======  =======  ======  =============================================
pdc_bank_timing  35,499  3,763   871.2   1268.8   15      tim[305] to bt_load_val_q[581]
pdc_sched_phase  1,035   115     427.5   1557.7   10      seq_cmd_op[0] to phs_row_kill_s1 (ports)
pdc_sched_issue  3,503   16      247.9   1662.9   15      gnt_col_phase_s2 to sch_cmd_row_ph1[17] (ports)
pdc_sched_pick   43,102  2,592   129.7   -        14      pck_col_bank_s1[0] to pck_row_act_win_s1 (ports)
===============  ======  ======  ======  =======  ======  =============================================

The worst register path of pdc_bank_timing is now 14 levels, from the registered slot decode
to the readiness registers, and no path from the issue stage reaches the counters. In
pdc_sched the issue stage (15 levels from the grant registers to the slot outputs) now ends
in the slot decode registers of the engine after about 4 more levels, against 36 levels into
the counters before. The longest chain left is the pick, the grant choice of pdc_sched and
the phase choice, about 14 plus 10 levels. These in-context figures are estimates from the
units alone. ``make sta`` of pdc_sched_pick alone ended in an error of its report check,
because the unit has registers but no path from one register to another (its candidates are
registered from ports and feed only outputs), and the check took that for a disagreement. The
check now accepts a unit without such a path and prints that it has none; pdc_sched_pick was
not timed again with it.

Layout
~~~~~~

Each unit is placed and routed alone with ``make pnr UNIT=u``, in the flow variant of its
synthesis. The core is sized for 40 % utilization and global placement aims at 60 % density.
After clock-tree synthesis and again after global routing, setup and hold are repaired
against both corners. Hold is repaired to 5 ps over zero, because the repair sees
global-route parasitics and the figures below come from the extracted ones.

After routing, ``syn/pnr_report.tcl`` reads the extracted parasitics and times the unit at WC
and BC with propagated clocks, and ``syn/pnr_check.py`` checks the result. A unit passes when
every net with two or more pins is routed, the detailed router leaves no violation, no setup
or hold slack is negative at either corner, and every port but a clock has both a minimum and
a maximum delay in the routed constraints. A missing report, a missing key or a line that does
not parse fails the target. The reset of a unit alone comes from a port with no timing, so
recovery and removal are not checked here.

A unit alone has no neighbours, so its ports carry the budgets of the constraint table. The
port delays are measured from the clock pin of one of the unit's own registers rather than
from the clock port. A port path then starts and ends at the latency of the unit's clock
tree, as it does between two units of pdc_top. Measured from the clock port, every input would
arrive a whole insertion delay (about 150 ps at BC) ahead of the registers, and hold repair
would pad inputs for paths that the chip does not have.

The write data of pdc_admit goes into the write-buffer macros with no cell in between, and in
pdc_top those macro pins missed hold at BC by 1.7 ps before placement. With a 5 % minimum
input delay, pdc_wr_buf alone never shows that miss, so its write-data inputs (``adm_wb_we``,
``adm_wb_idx``, ``adm_wb_data`` and ``adm_wb_strb``) get a minimum delay of 0. This is tighter
than the chip, where the admission register's clock-to-output comes on top. Before placement
it gives -50 ps on 622 macro pins, which hold repair has to remove.

The units below were laid out with ``make pnr UNIT=u`` at 468.75 MHz. Cells are standard cells
without tap and fill cells, area includes the macros and is in um\ :sup:`2`, slack is in ps
after extraction, and the time is the wall-clock time of the flow on three threads (two for
pdc_wr_buf, pdc_apb_cdc and pdc_addr_map, whose latest runs are from this release's RTL).

============  ======  ======  =====  ===========  =========  ========  ===  =======  ======
Unit          Cells   Macros  Area   Utilization  Setup WNS  Hold WNS  DRC  Time     Result
                                                  at WC      at BC
============  ======  ======  =====  ===========  =========  ========  ===  =======  ======
pdc_wr_buf    8,575   13      2,404  44.8 %       +653.9     +12.7     0    174 min  pass
pdc_apb_cdc   738     0       92     49.8 %       +1,191.6   +28.5     0    4 min    pass
pdc_addr_map  442     0       44     2.4 %        +381.9     +106.7    0    3 min    pass
pdc_port_rd   12,617  0       1,770  41.3 %       +561.5     +38.4     0    43 min   pass
pdc_port_wr   14,273  0       2,021  42.3 %       +583.3     +36.7     0    38 min   pass
pdc_dfi_if    17,360  0       2,282  43.4 %       +512.6     +30.9     0    107 min  pass
pdc_admit     20,818  0       3,095  43.0 %       +43.7      +34.1     0    89 min   pass
============  ======  ======  =====  ===========  =========  ========  ===  =======  ======

Every signal net of these units is routed (9,374 of 9,374 in pdc_wr_buf, 812 of 812 in
pdc_apb_cdc, 17,909 of 17,909 in pdc_dfi_if, 22,279 of 22,279 in pdc_admit). pdc_dfi_if and
pdc_admit were laid out from the RTL of this release, on a machine loaded well beyond its eight
cores, which explains their times. pdc_wr_buf, pdc_apb_cdc and pdc_addr_map were laid out again from the RTL of this release,
and pdc_port_rd and pdc_port_wr stand from the RTL before the periphery was renamed. The worst setup path of pdc_admit (+43.7 ps, 17 levels) runs from
its ``wrq_lkp_rd_s2`` input, which carries the full input budget, into ``adm_wr_dep_rd_s2``. The core is sized for 40 % of the synthesized area, and the clock tree, tie
cells and repair buffers added during layout raise the utilization above it. pdc_addr_map has 1,378 pins and
about 330 cells, so its die is sized by the pins (45 um square) rather than by utilization. In the earlier layout of pdc_wr_buf, hold
repair after clock-tree synthesis found 518 endpoints below the 5 ps margin, all of them
write-data, strobe and address pins of the macros, with -47 ps the worst, and inserted 1,039
hold buffers (3.3 % more area). The worst hold paths left at BC were those macro pins, at
+5.4 ps, and the layout of this release leaves +12.7 ps. The worst setup path runs from the ``ch_fwd_ready`` port into the forward pending
flags (13 levels). An earlier run with the 5 % minimum on every input gave 7,290 cells, no hold
buffer and +37.7 ps of hold slack, which shows how far the zero minimum is from that budget.

pdc_rd_return, both queues, the scheduler units and pdc_top have not been laid out yet. The first layout of pdc_addr_map stopped at pin placement, before its die was sized by the
pins.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make gate-reset`` starts a netlist from unknown state in Icarus, with the platform's Verilog
cell models and our model of the register-file macro. Every data input is held at zero, the
resets are asserted for 16 cycles and released, and the control outputs must be 0 or 1 in
reset and for 200 cycles after it. For pdc_top the bench is ``dv/gate/gate_reset_tb.v``. For a
unit, ``dv/gate/gate_bench.py`` generates the bench from the netlist's port list, and the
control outputs (valid, ready, enable, request and count outputs) are listed in
``dv/gate/control_outputs.tsv``. Payload that is read only while its entry is valid is not a
control output, so the full-granule flags of the write queue (``wrq_full``, never reset) are
left out. ``make gate-reset-units`` runs every unit of that table.

``make gate-smoke`` runs top_smoke on a netlist in Verilator. The platform's cell models are
built on sequential UDPs that Verilator does not accept, so each cell is replaced by the
function of its Liberty view (``dv/gate/flatten.tcl``) and the macros keep our model. Only the
cells are flattened. The modules of the whole-top netlist stay, so Verilator builds the channel
once (it ran out of memory on the flat 750,766-cell netlist of an earlier run). With
``GATE_UNIT=u`` the netlist of ``u`` takes the place of its RTL inside pdc_top, behind a
wrapper with the RTL name and parameters, which stops the run if an instance asks for other
parameters than the netlist was built with. The rest of pdc_top keeps its RTL and its bound
checkers, except the checkers that read signals inside ``u``. ``GATE_STAGE=final`` takes the
routed netlist instead of the synthesized one. To make sure the check sees the netlist, we
swapped two read-data bits of one write-buffer macro in a copy of the pdc_wr_buf netlist, and
top_smoke failed on it with scoreboard errors.

The top bench reads a few signals inside pdc_top by name: the covergroups of
``dv/top/pdc_top_cov.sv`` and the issue-stage drop count in ``dv/top/tb_top.sv``. A netlist
keeps none of these names, so both sit behind ```ifndef PDC_GATE_NETLIST``, and every
gate-smoke build defines it. At gate level the cycle account prints no drop figure and no
cover point is sampled. Tests that need either (top_regs_drop and the top_cov tests) run on the
RTL only.

==============  ===========  ==========  ===========================================
Netlist         Stage        gate-reset  gate-smoke (top_smoke, seed 1)
==============  ===========  ==========  ===========================================
pdc_wr_buf      synthesized  pass        pass, 2,147 checks
pdc_wr_buf      routed       pass        pass, 2,147 checks
pdc_dfi_if      synthesized  pass        pass, 2,147 checks
pdc_admit       synthesized  pass        pass, 2,147 checks
pdc_wr_queue    synthesized  pass        pass, 2,147 checks
pdc_rd_queue    synthesized  pass        pass, 2,147 checks
pdc_apb_cdc     synthesized  pass        pass, 2,147 checks
pdc_addr_map    synthesized  pass        pass, 2,147 checks
pdc_port_rd     synthesized  pass        not run, the netlist holds port 0 only
pdc_port_wr     synthesized  pass        pass, 2,147 checks
pdc_rd_return   synthesized  pass        not run, the netlist holds port 0 only
pdc_top         synthesized  pass        not done
==============  ===========  ==========  ===========================================

The whole pdc_top netlist of commit e1055ff took 627 s to build in Icarus and 690 s to run
for ``make gate-reset``. The Verilator build of ``make gate-smoke`` on it had not finished when
this was written. The row for pdc_apb_cdc was run again on the same RTL, and both checks
passed (top_smoke with 2,394 checks).
