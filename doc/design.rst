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
and column (6 bits, in granules). Requests and queue entries are accesses: the granules of one
aligned 64-byte line that one burst touches. An access is addressed by bank, row and line (the
column without its granule bit, 5 bits, ``PDC_LINE_COL_W``) and carries a granule mask
(``PDC_GMASK_W``, bit *g* is granule *g* of the line, column ``{line, g}``). The mask is never
zero. A read tag is ``{seq, port[1:0], slot[4:0]}``. For a port read,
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
prt_rd_valid              1      read access request
prt_rd_ready              1      from the target channel
prt_rd_ch                 1      channel
prt_rd_bank               4
prt_rd_row                18
prt_rd_line               5      column of the line without its granule bit
prt_rd_gmask              2      granules of the line that the access reads
prt_rd_slot               2 x 5  reserved read-buffer slot of granule *g* in bits
                                 ``[g*5 +: 5]`` of the target channel's RAM, where
                                 ``gmask[g]`` is set
prt_rd_urg                2      urgency from ARQOS and the QOS_URGENCY thresholds
prt_rd_disp               1      port is in the display class (QOS_DISPLAY.PORTS)
prt_wr_valid              1      write access request, strictly in emission order
prt_wr_ready              1
prt_wr_ch                 1
prt_wr_bank               4
prt_wr_row                18
prt_wr_line               5
prt_wr_gmask              2
prt_wr_data               512    granule *g* in bits ``[g*256 +: 256]``
prt_wr_strb               64     byte enables of granule *g* in ``[g*32 +: 32]``, 1 writes
                                 the byte, zero where ``gmask[g]`` is clear
prt_wr_urg                2
adm_rd_done               1      per port and channel, a read access of this port was admitted
adm_wr_done               1      per port and channel, a write access of this port was
                                 admitted (the order point)
========================  =====  ===========================================================

The channel side of the same bundle has the ``ch_`` prefix and holds the four ports side by side,
port *p* in bits ``[p*W +: W]`` (``ch_rd_line``, ``ch_rd_gmask``, ``ch_rd_slot`` of 10 bits per
port, ``ch_wr_data`` of 512 bits per port, and so on).

How a burst is cut into accesses is described in "Port side" below.

pdc_port_wr counts accesses handed to the channels and accesses admitted (``adm_wr_done`` of
both channels, up to two a cycle). When a burst's last access has been handed over it records
the handed count, and its B response may go once the admitted count reaches that mark. Error
bursts record the mark at their turn in AW order and hand over nothing. This gives B in AW order,
after admission of every access of the burst.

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

Inside a channel
----------------

Admission and queues
~~~~~~~~~~~~~~~~~~~~

pdc_admit picks at most one read and one write access a cycle from the holding registers. The
class order is display, then ports waiting at admission longer than ``QOS_ADMIT_AGE``, then
urgency, with ports over their regulator budget demoted to urgency 0, and round-robin within a
class. The pipeline stages are given in "Admission and command queues".

The queues export registered state to the scheduler, one bit or field per entry:

================  =========  =======================================================
Signal            Width      Meaning
================  =========  =======================================================
rdq_vld           N          entry waits to issue its last column command
rdq_dep_clr       N          no dependency outstanding
rdq_bank          N x 4
rdq_row           N x 18
rdq_line          N x 5
rdq_gmask         N x 2      granules of the access
rdq_tag           N x 2 x 7  port and slot of granule *g* in ``[(i*2+g)*7 +: 7]``
rdq_hit           N          row-hit bit
rdq_crit          N          display-critical
rdq_prom          N          promoted (age at or past CAP minus LEAD)
rdq_urg           N x 2
rdq_older         N x N      bit i*N+j set when entry j is older than entry i
rdq_count         6          occupied entries
wrq_*             M          the same for writes (no tag, the entry index is the write-buffer
                             line), plus wrq_full (M x 2, granule *g* has a full mask, WR
                             rather than MWR) and wrq_flush (flagged by a waiting read)
================  =========  =======================================================

The scheduler returns what it issued, in the cycle the command reaches pdc_dfi_if:

================  =====  ============================================================
Signal            Width  Meaning
================  =====  ============================================================
sch_rd_issue      N      one-hot, the last RD of the read entry issued
sch_wr_issue      M      one-hot, the last WR or MWR of the write entry issued
sch_act_valid     1      ACT-2 issued (row opens)
sch_act_bank/row  4/18
sch_pre_valid     1      bank closed (PRE, auto-precharge, or all banks with sch_pre_all)
sch_pre_bank      4
sch_pre_all       1      all banks closed (PREAB, or held while the reset pin is low)
================  =====  ============================================================

The decisions behind the lookup pipeline (the order point at ``_s1``, the window clear over
two cycles, the compare with the read of the same cycle and with granules still in ``_s2``,
and the write-buffer hold) come from the models in "Same-address ordering models".

Admission to the write buffer: ``adm_wb_we``, ``adm_wb_idx`` (5), ``adm_wb_gmask`` (2),
``adm_wb_data`` (512) and ``adm_wb_strb`` (64) write the granules of the mask into the line at
the write-queue index. ``adm_fwd_valid``, ``adm_fwd_idx``, ``adm_fwd_gmask`` (2) and
``adm_fwd_tag`` (2 x 7, granule *g* in ``[g*7 +: 7]``) ask for a forward copy of each granule of
the mask. The write buffer returns ``wbf_free`` (M bits, one pulse when a line is free again)
and ``wbf_fwd_afull`` (one bit per port). The write-data fetch reads one granule:
``dfi_wb_rd_en``, ``dfi_wb_rd_idx`` (5) and ``dfi_wb_rd_gran`` (1, the granule bit of the WR's
column).

Scheduler to PHY interface
~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler issues at most one row-class and one column-class command a cycle, each in its own
phase, on ``sch_cmd_*_ph0`` and ``sch_cmd_*_ph1``: valid, op (5), bank (4), row (18, for MRW, MRR
and MPC ``[15:8]`` is the mode register and ``[7:0]`` the operand), col (6, ``{line, g}`` for a column command of an access), ap (auto-precharge,
or the pair flag on REFpb), tag (8, for RD and MRR, the slot of the granule) and widx (5, for
WR and MWR, the write-buffer line). pdc_dfi_if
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
self-refresh for a frequency change. A sequence is granted only while the refresh debt plus
``REF_CTRL2.SEQ_DEBT`` stays within the postpone credit (``ref_seq_ok``), otherwise refresh goes
first. A periodic MR4 read is the exception (see Registers and global sequences).

Global sequences
~~~~~~~~~~~~~~~~

pdc_maint runs the init and retraining lists and pdc_freq_chg runs a switch (see "Registers and
global sequences"). The owner raises ``gseq_req`` and ``gseq_stop`` together (and ``gseq_freq``
for a switch) and raises ``gseq_own`` on both channels in the cycle after it sees ``arb_gfree``
and ``ch_drained`` high on both. With ``gseq_stop`` high the scheduler stops traffic but refresh
goes on, and ``arb_gfree`` stays low while the refresh debt leaves no room for the sequence, so
the refreshes before a switch come from the refresh engine rather than from the switch itself.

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
``gseq_cmd_ready`` after MRW2. The next command is presented the cycle after a ready pulse.

Memories
--------

=====================  ================================  =====  ===========================
Memory                 Size                              Ports  Where
=====================  ================================  =====  ===========================
Write data buffer      32 x 288 bits per channel         1R1W   pdc_wr_buf, index = write
                       (strobes in the upper 32)                queue index, read by fetch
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
(``pdc_rd_return``) and one ``pdc_addr_map`` per direction. The port sides cut bursts into line
accesses in beat order, map each access to a channel, bank, row and line, and hand it to the
admission of that channel. An access holds the granules of one 64-byte line that follow each
other in the burst, so it has one or two granules. A port hands over at most one read and one
write access per cycle, and a port waits when the holding register of the target channel is
full, even if its next access goes to the other channel.

=====  ======================================================================================
Stage  Read side
=====  ======================================================================================
AR     The request is registered and checked (SLVERR, DECERR). Good bursts enter a split
       queue of 32 entries, and every burst takes a tracker entry in ``pdc_rd_return``.
Split  One access a cycle. The beats left in the first granule and in its line are kept in
       registers, so no shift and subtract sits on this path. An access takes granule 1 too
       when it starts in granule 0 and the burst has beats left beyond that granule.
_s1    The address of the first granule goes through ``pdc_addr_map``. The access reserves
       one slot of its channel's read-data RAM per granule, both in the same cycle, before it
       may move on.
_s2    The request waits on ``prt_rd_*`` until the channel takes it.
=====  ======================================================================================

The split follows from the beat addresses. An INCR burst splits at every line boundary, so
one that starts in granule 1 or ends in granule 0 of a line has a one-granule access there.
WRAP windows of 64 bytes or more are whole lines, so a WRAP burst splits at line boundaries
and at its wrap point. A window of 32 bytes or less stays inside one granule and makes one
access. A FIXED read reads its granule once per beat, with one access each. Some examples:

=======================  ===========================================================
Burst                    Accesses (line, granules)
=======================  ===========================================================
INCR 4 x 32 B at 0x020   0x000 {1}, 0x040 {0, 1}, 0x080 {0}
WRAP 4 x 32 B at 0x060   0x040 {1}, 0x000 {0, 1}, 0x040 {0}
WRAP 2 x 32 B at 0x020   0x000 {1}, 0x000 {0}
WRAP 4 x 16 B at 0x010   0x000 {0, 1}, 0x000 {0}
INCR 8 x 8 B at 0x040    0x040 {0, 1}
=======================  ===========================================================

The write side merges W beats the same way into a line register of 512 data bits and a
64-bit byte mask, one 32-bit half per granule. It sends the access when the burst leaves
granule 1, passes its wrap point or ends, with the granule mask of the granules its beats
touched, so a FIXED write burst is one access, and a WRAP burst that comes back into its
first line writes that line a second time. Narrow and partial beats set only the strobe bits
of their own bytes, and strobes outside the mask are zero.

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
forwards are written at the slot the read side reserved, and the slots of a burst are linked in
split order. The R arbiter takes the oldest eligible burst and stays on it until RLAST, and a
burst only becomes eligible when it cannot wait on a slot that only R could free.
``ch_fwd_ready`` is registered and high only while both entries of the forward skid buffer are
free, because a forward arrives the cycle after ready was seen. The R output queue has three
entries, so RVALID never depends on RREADY in the same cycle.

The read return offers two slots of each channel every cycle, registered from the free slots
of the cycle before:

===============  ======  =================================================================
Signal           Width   Meaning
===============  ======  =================================================================
rrt_slot_vld     2       per channel, at least one slot is free
rrt_slot_pair    2       per channel, at least two slots are free
rrt_slot_idx     2 x 10  per channel, the lowest free slot in the low five bits and the
                         highest in the high five, the same slot when only one is free
rdp_resv_valid   1       the access at ``_s1`` takes its slots
rdp_resv_pair    1       the access has two granules and takes both offered slots
rdp_resv_slot    10      first slot in split order in ``[4:0]``, second in ``[9:5]``
rdp_resv_beats   2 x 6   beats of the first and of the second slot
===============  ======  =================================================================

The lowest and the highest free slot are found by two priority encoders side by side, and
they differ whenever two or more slots are free, so a two-granule access never waits for a
second search. It gets the lowest slot for granule 0 and the highest for granule 1, and a one-granule
access gets the lowest. The reservation is linked one cycle later (``rrt_resv_*_s1``). The
first slot goes behind the burst's tail, and the second slot of a pair goes behind the first
and becomes the new tail. A two-granule access that waits for slots cannot block R, because
the oldest burst of a port may always start, drain and free its slots.

The read-return proof (see Formal) drives reservations of one and two slots, and its
scoreboard places the second slot of a pair right behind the first.

Admission and command queues
----------------------------

Each channel takes a port's read and write accesses into a holding register of two entries per
port and direction. The second entry keeps ``ready`` registered while a port sends an access
every cycle. Every entry carries its age from the first cycle its request was presented, and the
queue entry later starts from that age. The admission pipeline has three stages:

=====  ===========================================================================
Stage  Work
=====  ===========================================================================
_s0    Pick one read and one write by class and round-robin, take the index that
       each queue offers (registered), pop the holding register.
_s1    Compare the read and the write with every queue entry on bank, row and
       line (the results are registered in the queues), and with the accesses in
       _s2. Write data goes to the write buffer. ``ch_rd_done``/``ch_wr_done``.
_s2    Turn the results into dependencies, a forward or a flush, and write the
       entries. Issue vectors of _s1 and _s2 are masked out of every result.
=====  ===========================================================================

A read and a write meet only where their granule masks overlap, and two writes meet on any
shared line. A read follows the youngest unissued write that overlaps its mask. Each write
entry keeps a youngest bit per granule, cleared when a newer write to that granule is written,
so the lookup finds at most one write. When that write covers every byte of the read's
granules the read is forwarded and its reserved index is released. Otherwise the read waits
for the write's last column command and the write is flagged for flush. For example, a read
of a whole line behind a write of its second granule only waits, because the write does not
hold the first granule. A write waits for every older unissued read that overlaps its mask (one
bit per read entry) and for the youngest older write of its line (one index). An access picked
in the previous cycle is still in _s2 and not in the queue, so we compare with it directly and
carry a match on its reserved index. For example, a port that sends W1 and then W2 to one line
in consecutive cycles gets W2 chained behind W1, whatever their urgencies. The read picked in
the same cycle as a write is older and gets a bit in the write's vector unless it forwards.

Read entries are freed at their last column command. A write entry is freed when the write
buffer pulses ``wbf_free``, which it does only once the entry has sent its last column, its
line has been fetched and every forward from it has completed, so a new write cannot take the
buffer line while a forward still reads it. An index freed in cycle *t* is offered again from
*t* + 2. Four read entries are kept for display reads while a display port is configured, and
all 48 are open otherwise. Row-hit bits fall in the cycle after ``sch_pre_*`` and rise two
cycles after ``sch_act_*``, from a 16-entry open-row table in each queue. Promotion and the
display-critical flag are compared with the threshold minus one, because they are registered
together with the incremented age.

The paths that need a full cycle are the _s1 compare (80 entries on bank, row, line and mask,
registered on both sides), the _s0 pick (4-bit class keys of four ports and round-robin, with
every input registered) and the _s2 assembly. At _s2 the issue test is done on the one-hot
match vectors rather than on encoded indices, and the free-entry count compares both outcomes
of the late ``adm_rd_take_s0`` in advance. The token regulators of ``pdc_qos`` are shared by
both channels and count up to four admitted accesses of a port per cycle. A regulator starts
from ``LIMIT`` tokens in its first enabled cycle.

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
           the candidates and two "beats" matrices per queue, in which entry *j* beats entry
           *m* when its class is higher, or the same and *j* is older (age matrix). The row
           matrix ranks urgency, and the column matrix ranks only pending, critical and
           promoted entries above the rest.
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
           from the registered commands that went. Readiness is registered per phase for the
           issue stage, for the next cycle for the pick and for two cycles ahead for
           candidacy.
=========  ==================================================================================

Entries of two column commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry holds one line access, and an entry with both granules sends two column commands,
granule 0 first. The column is ``{line, g}``, a read carries the tag of granule *g* and a
write the entry index as its write-buffer line. The scheduler keeps one first-column bit per
entry (``sch_rd_first_q``, ``sch_wr_first_q`` in pdc_sched). It is set when the first column
goes and cleared with the last, and ``sch_rd_issue`` or ``sch_wr_issue`` pulses only with the
last, so the queues never see a first column. For hazards, forwarding, promotion and the age cap
an entry has issued at its last column. From the bits and the granule mask each entry
gets, from registers only, the granule it sends next, its tag and full flag, and whether two
columns are left.

Between its two columns an entry is pending. Candidacy drops a granted entry only when its
grant is its last column, so the entry whose first column is in the issue stage is already a
candidate for its second and reaches the pick one cycle later, which is tCCD_L of 4 nCK when
both go in the same phase. A pending entry ranks above every class (class 6 in the beats
matrix), so its second column goes as soon as its bank is ready. At most one entry per bank
group is pending. A small register per bank group holds it with its bank, and the first
columns of every other entry in that group are kept out of candidacy until the second has
gone, so tCCD_L of the group belongs to the second column. Columns of other bank groups fill
the cycles between. For example, with A (two granules, bank 0), E (bank 1) and B (bank 4)
queued in that order, the columns go A.0, B, A.1 at 4 nCK after A.0, then E
(``make test TESTS=sched_second_col``).

While an entry is pending (``pend_any_s1``, which includes the first column in the issue
stage):

- its bank is protected. It is left out of the plain and forced PREpb candidates, of the
  forced closes of pdc_sched_page, of the urgent refresh PREpb and of the idle close, and no
  PREab is granted while any entry is pending.
- the direction does not change, and in the cycle that changes direction no column is granted,
  so a first column never leaves into the new batch.
- no sequencer command is granted, and ``sch_pipe_busy`` stays high, so a PHY update, a power
  transition, a maintenance sequence or the drain of a global sequence waits for the second
  column.
- the second column goes without traffic ownership. The picks apply ownership per entry,
  and a pending entry is exempt, because the channel arbiter may hand the channel over in the
  middle of a pair.

Entries of different bank groups can be pending back to back, so a change of direction that
waits for a cycle without one could wait for as long as lines keep coming. While a change is
wanted and an entry is pending, the mode unit sets a drain flag (``mode_drain_s2``), and
candidacy holds the first column of every two-column entry on it. Entries of one granule still
go, because they never become pending and they keep the data bus busy while the pending
entries finish. A waiting sequencer command needs no such hold, since it takes traffic
ownership away (``page_traffic_en_s1``) and no first column goes without it.

A first column that is dropped at issue has already shown its entry as pending to the
candidacy of that cycle. We mask the entry in the next pick (``sch_rd_first_drop_q``,
``sch_wr_first_drop_q``), because a pending candidate goes without traffic ownership and
would otherwise be granted again as a first column after the channel was handed over. The
mask applies only while the channel has no traffic ownership (``page_traffic_en_s1`` low).
With ownership the entry may be granted again at once, and a mask in every cycle would drop
the same first column over and over, at tCCD_L of 5 nCK for thousands of cycles. The bound
checker (``pdc_sched_chk``) requires traffic ownership in the cycle before every first
column and fails when a change of direction waits 64 cycles for pending entries.

The hit counts of the summary count column commands, so an entry with two columns left
counts two. Auto-precharge therefore never goes on a first column, and it goes on the last
column of the last entry that hits the row. The issue stage also requires the last column for
it. Under an auto-precharge policy the last hit of a row waits until its
auto-precharge meets tRAS (see below). For an entry of two columns that is the last to hit its
row we hold the first column instead, until an auto-precharge tCCD_L later would be legal
(``bt_rdap_two_cnd``, ``bt_wrap_two_cnd`` of the engine, the candidacy points shifted by
tCCD_L), so the second is never the one that waits and the pair stays tCCD_L apart. With a
column of the same bank in the issue stage the saturated count cannot tell whether the entry is
the last, and the first column goes. In ``sched_act_stream`` the widest pair is 5 nCK at seeds
1 and 2. The streak count behind a forced miss counts entries as well.

Candidacy and pick cannot see the commands in the issue stage through the registered
readiness, so both mask them with the registered grant. Candidacy drops the granted entries,
every bank the issue stage touches for row candidates, the banks of row commands and of a
column command that will likely auto-precharge for column candidates, MWR candidates in the
bank of an MWR (tCCDMW), and all ACT candidates while a REFpb is sent (tPBR2ACT). Without the
MWR term the second MWR of a pair would be granted two cycles after the first and dropped.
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
that are still to come. Note that the adaptive policy at its minimum therefore closes some
rows by PREpb where the closed policy would use auto-precharge (29 at seed 1 of
``ch_turn_autopre``, which is known to fail on them). Holding its last hits to phase-0
readiness as well would remove them, but it pushes the worst display read past its limit of
400 cycles, so the adaptive policy keeps the phase-1 view.

Second, while fewer than two bank groups hold open hits of the current direction, ACT candidates
in those groups are held back if another group has one, so column commands can alternate groups
and tCCD_L does not set the pace. Promoted and critical entries and the last part of a batch
lift this rule.

The per-bank queue summaries (``pdc_sched_summary``) are registered one cycle old. The hit
counts per bank (two or more, three or more column commands) leave out the column grant of the
issue stage, whose entry is still valid while it goes out. Candidacy then knows that a bank's
next column command is its last hit, and the issue stage sets auto-precharge on it.

A newly opened row reaches the summaries only in the third cycle after its ACT-2, because the
queues mark its hits two cycles after the ACT goes. For those two cycles the bank takes no
idle close and no PREpb from a queue. A row that a queue opens for a promoted or critical
entry is then held for that queue (a claim, ``page_claim_rd_s2`` and ``page_claim_wr_s2`` in
pdc_sched_page) until two column commands of that queue have gone to the bank. Two, because an
older one-granule entry to the same row may take the first. The claim is set when the row
grant of the current direction went to such an entry, which its pick ranks first, and for a
row that the other queue opens ahead in the last part of a batch while it has such a
candidate. While the bank is new or claimed it takes no idle close and no PREpb from either
queue, only the closes of an urgent or parked refresh (``page_fresh_s1``). A claim also lapses
when the bank closes, or when its queue no longer hits the row once the summary shows it.

The forced close that comes before such an ACT holds the bank in the same way. When a queue's
row grant in the issue stage is a PREpb for a promoted or critical entry (``gnt_pre_rd_s2``,
``gnt_pre_wr_s2``), the bank is reserved for that queue (``page_resv_rd_s2``,
``page_resv_wr_s2``) from the next cycle until the ACT is seen, and that ACT then claims its row
whichever entry it was granted to. The other queue sends no ACT to a reserved bank. A
reservation lapses when its queue has no entry for the bank left, and a forced PREpb of the
other queue takes it over, which can only follow a PREpb that the issue stage dropped. Before
the reservation, a write batch could end at the low watermark between a promoted write's forced
PREpb and its ACT, and the reads opened their own row in the bank. This was the counterexample
of ``cap_small`` at step 102.

Without the claim, a row opened for a promoted write could be closed by a promoted read's
forced close after the write batch ended, the read's row then by the next write batch, and so
on, with the bank opened and closed for the two directions in turn while the write aged past
the cap. Two promoted reads to different rows of one bank would likewise close each other's
row over and over, since the older one wins every ACT and the other's forced close comes before
its column command. Rows opened for entries that are neither promoted nor critical are not
claimed, so ordinary traffic keeps the batch and page behaviour described above.

A claim changes how batches end, because the current direction can no longer close every row
it misses (pdc_sched_mode). A batch ends at once (the claim cut, ``mode_claim_cut_s2``) when
some of its entries miss a row claimed or a bank reserved by the other direction and none of
the others can go now: none hits an open row, none is queued for an unreserved closed bank
that is ready for an ACT, and every open row they miss is claimed or, against a write, held
by a critical read. A batch in which a forced miss waits for a claimed row ends once its
minimum is done (the claim yield), though not while a critical read hits an open row of a read
batch. A batch whose own queue holds a claim or a reservation, or sends a forced PREpb in the
current cycle, ends only once the claim is gone or its direction runs empty, and while that
end waits the batch neither opens nor closes rows outside its reserved banks
(``mode_closing_s2``), so the claims run out. A forced PREpb in that time would reserve one more
bank, and promoted entries that keep arriving could then hold the batch for good. A row
that a critical read hits is left out of that wait, because no write closes it, and so is the
end of a write batch by a critical read, because the display bound counts on it. Each claimed
row therefore serves its entry before it closes, except for refresh. The formal task
``cap_small`` found the case that needs the wait: a write batch ended after a younger write to
another bank while the row opened for the oldest promoted write was still unused.

A promoted or critical miss closes the row of its bank (a forced close), unless a promoted or
critical entry of the current direction still hits that row. A plain PREpb never closes a row
that a promoted entry of the current direction hits. Younger hits that keep arriving, promoted
ones included, would hold a forced miss back for ever, so ``pdc_sched_summary`` counts the
entries of either direction that send their last column to a bank with a forced miss of either
direction. After two of them the forced miss of the current direction closes the row all the
same unless a promoted entry hits it, and after four also against promoted hits. The longer
limit keeps a row open for a run of promoted hits when many entries are promoted at once, as
in a burst of traffic to a few banks, where closing after every second entry cost a row
change per two entries. The count spans both directions because with batches of one column
neither direction alone would reach a limit. It restarts once the bank has no forced miss or
no hits left, which is the case after the close.

The oldest promoted entry of each queue is not held by promoted hits at all. Younger promoted
hits to its bank can arrive one after another, each served in its own batch, and between them
the bank has no hits left, so the streak restarts and never reaches its limit. The scheduler
therefore marks the oldest promoted entry of each queue (``sch_rd_first_s1`` and
``sch_wr_first_s1``, from the queues' age matrices, one cycle old), and when that entry misses,
its bank is closed against promoted hits of its queue. Critical hits still hold the close of a
read until the streak reaches two.

A row that a critical read hits is closed neither by a plain PREpb nor by the forced close of a
promoted write, so it stays open through a write batch and the read goes early in the next
read batch. Were it closed by the writes, it would be opened again late in the next read batch,
which can reach its minimum and end before the read's column.

The hold can stop a write batch short of its end. When every write left misses a row that a
critical read hits, the mode unit ends the batch at once (``mode_crit_cut_s2``), even before a
write of its own, so the read goes and the writes find the bank free in the next batch. This
cannot hand the channel back and forth with nothing sent. While the critical read's row is
open, neither ``WR_HI`` nor a flush ends the read batch, and a promoted write ends it only
after a read of its own, even when ``RD_BATCH`` is 0. The cut also covers promoted writes, whose forced close never
takes a row that a critical read hits. When a row is held only for the last part of the batch,
no write could go, so the mode unit flags the batch (``mode_wr_stall_s2``) and while the flag
is set a write may close any row without write hits. The flag needs every write to miss a held
open row, so it never fires while a write waits for tRP or tRC only. It is kept low in the
cycle in which the cut condition is first seen, because the registered cut acts a cycle later
and a write would otherwise close the critical read's row in that cycle.

The summary registers the forced closes of both directions, and candidacy and the page unit
take those of the current mode. Registered with the mode of the cycle before, they would let
the first cycle of a write batch use the read direction's forced closes, for which no write
protects a row, and a younger promoted write could close the row that the oldest promoted
write hits. ``make test TESTS=ch_prepb_protect`` replays that case (bank 9 at the
1600 MT/s set) and checks every queue PREpb against the promoted hits of its own direction.
Candidacy, one stage before the pick, has the same hazard in the cycle of a change of
direction, so it offers no PREpb candidate in that cycle (``mode_switch_s1``). This costs at
most one row slot per change of direction.

The row grant goes to the queue of the current direction when it has a candidate, unless an
urgent refresh is pending or a due refresh meets no promoted or critical entry. Then comes
refresh, and the idle close comes last. The other queue sends an ACT only in the last part of
a batch, and only when the current direction has no ACT candidate left after the pick masks
(``pck_*_row_act_any_s1``), no forced close and no due refresh. A row that the next direction
opens earlier holds its bank idle for the rest of the batch. A PREpb is held for a cycle when the column grant of the same cycle is expected to
auto-precharge, because only one close can be reported per cycle. The column grant goes to the
auto-CAS or to the queue of the current direction. Sequencer commands go alone.

ACT and MRW take two row slots. The second part goes exactly one cycle after its first part,
in the same phase, so ACT1 to ACT2 is always 2 nCK. A column and a row command to one bank are
never placed in one cycle, and the column wins.

The pick places every command at command-clock granularity, because tRRD of 5 nCK is 2.5 cycles.
``pdc_sched_phase`` keeps tRRD, the window of the last four ACT1s and tCCD_S (per direction) as
counters, loaded from the registered grants of the issue stage that went, as the engine's
counters are. Early in the cycle they tell the pick in which phases of the next cycle an ACT1 or
a column command may go, and the picks add whether the winner's bank is ready in phase 0. Then:

- A second part keeps the phase of its first part, and the column takes the other phase.
- An ACT1 takes the first phase that its spacing and its bank allow, even when the column
  wants it, and the column takes the other phase.
- Any other row command takes the phase that the column leaves.

A command that cannot have the phase left to it waits for the next pick. A legal ACT1 always
goes before a column command that wants its phase. When the ACT1 can only take phase 1 and the
column cannot move to phase 0, the column waits for the next cycle. Random 64-byte traffic is
paced by activations, and each ACT1 that waits 1 nCK costs the next activations as well.

The oldest ACT candidate is not always the best one, because its bank may be ready only in phase
1 while a younger candidate's bank is ready in phase 0. Its ACT1 then goes 1 nCK late and pushes
every later ACT1 back. Under the closed policy we therefore let an ACT candidate that is ready
in phase 0 beat the other row candidates of its class, which candidacy folds into the beats
matrix, so the pick needs no logic of its own for it. With it every ACT1 of ``ch_act_cadence``
goes at the tRRD and tFAW limit. Under the adaptive policy the oldest candidate still goes
first, because the same order costs linear reads more than it gains random ones.

For example, with tRRD of 5 nCK and no column command, ACT1s go in cycles 0 (phase 0), 2
(phase 1), 5 (phase 0) and so on. While reads stream, an ACT1 in phase 0 moves them to phase 1,
where they stay, so the following ACT1s go in phase 0, three cycles apart. The pick also keeps
the bank group of the column issued two cycles earlier out of phase 0 when tCCD_L needs it,
because candidacy cannot see that column yet, and out of phase 1 as well when tCCD_L + q is
above 5, where q is the phase of that column. Without the second mask a column placed in
phase 1 there would be dropped at issue, at tCCD_L of 6 nCK in about one cycle of eight.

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
goes alone holds back everything. tRRD and the
four-activate window count from ACT1 to ACT1, and since every ACT2 follows its ACT1 by 2 nCK
the ACT2s are spaced the same. tRCD, tRAS, tRC and the other row timings start at ACT2.

A column also holds back the columns of its own bank group at the candidacy points when
tCCD_L + q is above 6 (phase 0) or 7 (phase 1), where q is its phase. Candidacy is for the
cycle three cycles after the column, and neither the counters nor the pick know that column
yet. For example, at tCCD_L of 7 nCK a read in phase 0 of cycle 10 keeps its group out of
phase 0 of cycle 13, and its second column goes in phase 1 there, 7 nCK after the first.

The counters and these holds follow only the commands that went. A dropped grant loads nothing,
because its load would hold back the same command when the pick grants it again in the same
phase, and from tCCD_L of 5 nCK on that repeats for good. The bank, power and WCK state follow
the commands that went as well. They are updated at once, and the readiness reads them one cycle
later, together with the loads of the same commands. Each counter is two registers, the count
for commands up to two cycles back and the load of the last cycle, which are merged with a
maximum one cycle later. A count is within a limit when each of its parts is, so readiness
compares the parts and the loads of this cycle separately and needs no maximum. The load values
per phase (t - 2 and t - 1) are registered, because the timing fields are quasi-static. A read
or write also loads the close of tRTP or tWRPRE plus tRPpb into the bank's ACT counter, whether
or not it carries auto-precharge, which is safe because a later PREpb can only allow an ACT
later still.

Reads and writes are served in batches (``pdc_sched_mode``). A write batch starts when the
write queue reaches the high watermark after at least ``RD_BATCH`` reads, and runs until the
write count falls to the low watermark after at least ``WR_BATCH`` writes. Write mode also
starts when no read can issue and writes are pending, and on a flush. A critical or promoted
read ends a write batch, and a promoted write a read batch, once the minimum batch is done.
This holds for a write batch that a flush keeps too. A critical read also ends a write batch
that has run 4 × ``WR_BATCH`` cycles (``mode_wr_long_s2``), since a batch of row misses to
one bank sends about one write every 40 cycles, and then its minimum alone would keep the
display read waiting past its 400-cycle bound. In a read batch, a critical read that hits an
open row keeps the batch going against the high watermark and a flush until its column goes
(``mode_crit_hold_s1``). Without that, the write batch could close the row the read batch had
just opened for it. While such a read waits, a flush starts
a write batch only after the minimum read batch, because otherwise a run of reads to partly
written granules would keep the channel writing while an older read waits past the cap. Only
entries whose dependencies are clear count as promoted or critical here. The minimum batch
counts every column command that leaves after the change, those of the previous batch still in
the pipeline included, but a batch ends only after one command of its own. Otherwise, with a
small minimum, two directions with promoted entries could hand the channel to each other
without either sending anything.

A write batch also ends early when none of its writes can go on: no write hits an open row and
none is queued for a closed bank that is ready for an ACT, no flush waits, the minimum batch is
done and at least ``SCHED_WM2.EARLY_READS`` reads are queued. The flag is registered, so the
change follows one cycle after the queues show the condition. The high watermark is then
disarmed until ``SCHED_WM2.REARM_READS`` reads have sent their last column, so the channel does
not turn back to writes at once. Reads running empty, a flush or a promoted write still start
a write batch while it is disarmed. A write batch that is about to end early counts as its last part, so
the reads may activate their rows while no write can. ``EARLY_READS`` of 0 turns the early end off. The
watermarks count entries. With the recommended 30 and 16 a write batch is 14 entries, and it
stops where fewer than about 16 queued writes no longer find ready banks
(``make test TESTS=sched_early_wr`` checks the early end against a flush, a critical read and
the minimum batch).

Only the queue of the current direction sends column commands and PREpb. The other queue may
activate closed banks in the last part of a batch, but it never closes a row, because a promoted
read and a promoted write to two rows of one bank would otherwise close each other's row before
either column command could go. The last part of a batch is the last two write entries before the
high watermark in read mode and the last four above the low watermark in write mode. A write batch
that a waiting critical or promoted read will end at its minimum is in its last part from eight
column commands before that minimum. In it the next direction's ACTs may take the row slot when
the current direction has no ACT to send, until four of its rows are open, and a plain PREpb may
not close a row with hits of either direction. The first column commands after the turnaround then
find their rows open. For example, with the watermarks of 30 and 16 the reads may activate once
the write count is down to 20, and their rows open during the write-to-read gap. We stop at four
rows because every further ACT of the next direction holds a bank that the current one may need.
The count comes from the queue summaries and acts two cycles before the ACT1 goes, so it leaves
out the rows activated in the five cycles before. More than four rows can therefore be open when
the next direction's ACTs go back to back, as in a batch that waits for its own claimed rows.
The batch count, the adaptive page timers and the refresh debt see the issued commands one cycle
late, from registers.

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
``phase_exception``              a queue ACT1 won the pick and found no phase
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

For the slowest critical read of each channel the monitor also prints where its queue time
went (``PERF crit_path``): cycles in write batches, in a drain, as a miss to an open row or to a
closed bank, and as a hit. In ``top_perf_display`` seed 3 the slowest read spent 188 of its 272
cycles in write batches.

Page policy
~~~~~~~~~~~

With the open policy a row is closed only by a conflicting entry (PREpb) or by refresh. The
closed policy sets auto-precharge on the last queued hit to a row, which needs a per-bank
count of column hits up to three. We build that count from saturating counts of groups of
four entries (two bits each, one per column left) summed in a tree, because a running count
over all 80 entries is 83 gate levels deep. The
adaptive policy closes a row with PREpb after a per-bank idle time that grows when a row closed
by the policy (idle PREpb or auto-precharge) is opened again and shrinks on conflicts, and at
its minimum it sets auto-precharge on the last queued hit as the closed policy does, without the
phase-0 hold of candidacy. Under random traffic nearly every row is then
closed by auto-precharge. Refresh candidates, the idle close and the adaptive timers are in
``pdc_sched_page``, and the grant choice with the grant registers in ``pdc_sched_grant``.

The open policy spends three row slots (PREpb, ACT1, ACT2) per activation, so random traffic
needs the closed or adaptive policy. Linear reads reach the column rate with open pages,
because one activation can serve 64 column commands. When the streams of two or more ports
read different rows in the banks of one bank number, they take those banks from each other
whenever one stream has no hit queued there. In ``top_perf_linear`` a channel makes 410 to 520
ACTs in the 20,000-cycle window at most starts, with a utilization near 99%, and 930 to 1,330
where the ports meet in this way, with 91 to 96%. The column cycles lost there are mostly phase
kills and pick masks around the extra activations. We do not hold a conflict back for the next
access of the stream that owns the row, because with every port at its outstanding limit the
held streams lose more than the owning stream gains.

Refresh
~~~~~~~

The refresh controller keeps a signed debt of per-bank refreshes, gaining one every tREFIpb
(scaled by the MR4 rate) and losing one per REFpb and a full round per REFab. A non-urgent
REFpb waits until its bank (or pair) is closed and idle, and an urgent one closes the bank
itself and blocks its activations. REFab is used when per-bank refresh is off, when the debt
passes the all-bank threshold, and for the catch-up of any sequence waiting for room (below).

The device takes each bank once per round, in any order, so we keep a mask of the banks
refreshed in the round (``ref_done_q``). It is set from the REFpbs on the command bus, list ones
included, both banks of a pair at once, and cleared when no bank (or pair) is left. A REFab
leaves it as it is, because a new round started there would let the banks refreshed just before
the REFab go first again, two refreshes ahead of the others (``top_weak_switch_preab``).

Every cycle ``ref_bank`` is chosen among the banks left, by five masks in turn: closed with
nothing queued and not refreshed last (``ref_last_q``), closed with nothing queued, closed, open
without a queued row hit, and any. The bank state comes registered from pdc_sched (``bt_open``
and the queue summaries' hit and miss bits), and the first bank of the winning mask is taken, so
the choice is a few levels of masking and a 16-bit priority encoder. For example, under a linear
read stream that keeps bank 5 open with hits, the other fifteen banks go first and bank 5 takes
the last REFpb of the round. An urgent target is held until its REFpb is on the bus, because
pdc_sched_page blocks its activations and closes it, and a target that moved with the bank state
would leave the close half done.

The REFpb that ends a round clears ``ref_done_q`` in the cycle its report arrives, so its bank
still shows as left for one more cycle. We release the hold in that cycle (``ref_last_new_q``)
and take the bank refreshed last after the other idle banks. Held as the first target of the
next round, that bank would wait for its own TRFCPB (66 cycles at set point 0) instead of
TPBR2PBR (43 cycles). This matters most on an idle channel in pair mode at MR4 code 3, where a
REFpb gains only a quarter of a refresh on the interval and a PHY update raised at a wake from
power-down at a debt of ``URGENT`` (40) needs 16 refreshes for its room (24 with ``SEQ_DEBT``
24), which ``top_soak_phyupd_wake`` covers.

A pull-in is judged on the debt less ``ref_phase_q``, the ticks counted since the last round
boundary, and a refresh that leaves the debt at or above zero on the debt alone (``ref_pull_pb``
and ``ref_pull_ab``). A switch to another TREFIPB drops those ticks on both sides (below).
Judged on the debt alone, an idle channel held at -40 in pair mode could end a switch at -47,
past the limit firmware asked for, and each such switch could give a bank one refresh more than
the intervals that passed, because a refresh pulled in for a dropped tick is never matched by a
whole interval. The price is a burst of pulled-in REFpbs after each round boundary instead of
one per tick, the same number over a round. With ``PULLIN`` of zero nothing changes.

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
the MR4 input out of the interval clock's path.

The device took the rate at the MRR, so those k cycles from the MRR on ran at the new rate
there and at the old one here. pdc_sched reports every MRR of MR4 that it sends
(``iss_mr4_s3``, a cycle late), and ``ref_mr4_age_q`` counts the cycles from the MRR until the
entry is loaded. In the cycle after, the scale of the change is known, and we add 16k eighths
shifted by it less 16k to ``ref_remain_q``, through the same adder as the TREFIPB correction. The
clock then stands where it would be had the rate changed at the MRR, and a tick that this
brings forward or pushes back is made up as above. A read whose data has not come back 127
cycles after its MRR is taken as lost and gets no correction. For example, at set point 2 a
move from code 0 (four times the interval) to code 3 (half) with k = 9 takes 15.75 nCK off the
remainder, 0.64 of a 24.5 nCK tick. Without it, our round boundary would lie up to that far
from the device's, and a switch falling between the two would drop a round more or less than
the device.

The debt takes a tick one cycle after the clock (``ref_tick_q``), and ``ref_phase_q`` and the
dropped round follow the same registered tick, so the debt's adder does not sit behind the
rescale and tick compare.

A REFpb reaches the debt three cycles after its grant, so the request is withdrawn while one
is in the issue stage or being reported. Otherwise a pull-in could pass ``PULLIN`` by one, and
with a short tPBR2PBR the next REFpb would go to the same bank before its bit was set in
``ref_done_q``.

The REFab threshold is the lower of ``AB_THRESH`` and ``POSTPONE`` less a lead
(``ref_lead_at_q``). A REFab wanted at the threshold waits for the REFpb sent just before it
(TRFCPB, 14 cycles at set point 2) and for its PREab, and at four times the rate a tick comes
every 6.1 cycles. With ``AB_THRESH`` 43 and ``POSTPONE`` 44, two or three ticks in that wait
would take the debt past ``POSTPONE`` (``top_limits_phyupd_starved``,
``top_limits_mr4_starved``). The lead is that wait in ticks at the current rate. The wait itself
is the largest of TRFCPB, TRC, TRAS + TRPAB and TCCDMW + TWRPRE + TRPAB, plus 16 nCK for the way
from the debt through the pick and back, in three register stages. A serial unit divides eight
times the wait by TREFIPB, one quotient bit a cycle for 20 cycles, and keeps the quotient
rounded up and saturated at 255 until the wait or TREFIPB changes. Every rate is a power of two
of TREFIPB, so the lead at the current rate is that quotient shifted right by ``ref_exp_q`` and
rounded up. The lead and the threshold are registered, so the debt compare only gains a second
comparator beside the one for ``AB_THRESH``. The checker compares the quotient with a plain
division once it has settled (``a_lead_base``). For example, at set point 2 the wait is 50 nCK
and the quotient 9, which is a lead of 5 at four times the rate and of 2 at the nominal rate.

A REFab from a command list is held in the channel arbiter while ``ref_list_room`` is low, so the
list engine simply sees its command accepted later. The flag is registered from the debt and
drops while a refresh is between the issue stage and the debt, because the debt only shows a
REFab two cycles after it is sent and the list's next REFab can be granted before that. The
floor of seven rounds below zero leaves one round for the spread of the refreshes over the
banks, since within a round some banks have had one refresh more than others, and for our
interval clock running up to one tick ahead of the device's.

While a switch or a list waits for room, the scheduler stops traffic and still lets refresh run
(``own_refresh`` high, ``own_traffic`` low), which pdc_sched passes on as ``ref_seq_wait``. The
debt must then fall by ``debt + SEQ_DEBT - POSTPONE`` before the sequence can start. REFpbs pay
one per TPBR2PBR, and at MR4 code 3 in pair mode that barely outruns the interval (85 nCK
against 114.5 nCK at set point 0), so 16 refreshes by REFpb would take about 2,600 cycles. We
therefore ask for an urgent REFab while the sequence is more than two refreshes short of its
room and the REFab leaves the debt at or above minus ``PULLIN``. The scheduler closes any open
bank with a PREab and sends it. The last one or two refreshes go as REFpb, which end sooner than
a REFab (one REFpb and its TRFCPB is 132 nCK, two are 217 nCK, a REFab is 263 nCK). A REFpb that
is still between the issue stage and the debt holds the REFab back, so the debt it is judged on
is complete.

A PHY update, a periodic maintenance read or a power request waits in the channel arbiter for
its refresh room (see "Channel ownership"). Under steady traffic a REFpb only pulls in when its
bank is idle, so with ``SEQ_DEBT`` above ``POSTPONE - URGENT`` the debt could rest in the band
where the request waits and refresh is not yet urgent. While such a request waits, the arbiter
therefore raises ``arb_ref_hurry`` (registered), and the refresh controller treats its target as
urgent until the debt leaves room. With the reset ``SEQ_DEBT`` of 8 the debt is already urgent
whenever there is no room, so traffic sees no change.

The REFab catch-up above runs on ``ref_hurry`` as well as on ``ref_seq_wait``, because urgent
REFpbs alone may never reach the room. At set point 2 with a ``REF_RATE`` entry of four times
the rate, a tick comes every 12.25 nCK and a REFpb at most every 18 nCK, so the debt climbs to
the REFab threshold (39, from the lead above) and its REFab only takes it back to 31 or a little
more. With ``POSTPONE`` 44 and ``SEQ_DEBT`` 14 the room lies at 30, which only the catch-up
reaches. Traffic is not stopped for these requests, so the urgent REFab closes the open banks
with a PREab and blocks every activation until it is sent. ``ch_refresh_room`` raises PHY
updates and maintenance requests in that state, and each gets its room within 80 cycles.

Where the room lies at the pull-in floor itself (``SEQ_DEBT`` = ``POSTPONE`` + ``PULLIN``, for
example 51 + 22 = 73), only a REFab that lands in the first tick of a round leaves room, and
between REFabs the floor holds every refresh. With no refresh wanted, the page unit would
neither close nor block a bank, traffic would reopen the banks, and each REFab would wait for
its PREab and land a tick or two late, which only keeps pace with the rate. While a hurried
refresh is held by the floor and the round boundary is within the REFab lead, the refresh
controller therefore raises ``ref_park``, and the page unit closes every bank and blocks
activations as for an urgent REFab, so the REFab goes as the new round starts. The time to the
boundary is the registered remainder of the tick plus the ticks left in the round, a cycle old.
In ``top_probe_refresh`` seed 2 a PHY update then waits 388 cycles, within its bound of 1,836.

A power request is raised only while the scheduler is idle, and ``sched_idle`` leaves refresh
urgency out. The request has to be raised to wait for its room, and that wait is what ends the
urgency. Where REFpbs fall behind the rate and ``URGENT`` lies below the debt that a REFab
leaves, the debt stays urgent for good, and an idle report that followed the urgency would keep
an idle channel from ever asking for self-refresh (``ch_refresh_room_sr``). Power-down reads
``ref_due`` instead, which is the urgency of the debt alone (``URGENT``, ``POSTPONE`` or the REFab
threshold), without the hurry of a waiting request. It keeps the channel out of power-down and
wakes it from there. ``sched_idle`` also gates ``TIMING_LOAD`` through ``ch_idle``, which
therefore does not wait for an urgent debt either.

The due flag of a REFpb (``ref_positive``) is set for any debt other than zero, not only for a
positive one. A pulled-in REFpb therefore takes the row slot ahead of ordinary row commands once
its bank is closed, as an owed one does, and only a REFpb at a debt of exactly zero waits for a
slot the queues leave free. The number of refreshes is the same either way. What the flag sets
is the resting debt, which stays below zero. With a strictly positive flag the debt would rest
near zero, where a pull-in is wanted in nearly every cycle. The adaptive page timers learn only
from idle closes made while no REFpb is wanted (``iss_pre_idle_s3`` in pdc_sched), so they
would learn almost nothing, and linear reads would need more ACTs.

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
                                           the data bus for 64-byte accesses). In
                                           ``sched_act_stream`` 10 of 3,430 checked ACT1s
                                           come 2 nCK late, because an ACT2 takes the
                                           phase that the next column of the same bank
                                           group needs after tCCD_L (the test is known to
                                           fail on them). Under the adaptive
                                           policy the oldest ACT candidate goes first even
                                           when its bank is ready only in phase 1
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
Forward request FIFOs    4 x 8      one per port, write index and read slot
=======================  =========  ===================================================

The interface needs RLPH of at least 2 and WLPH of at least 4 phases, and at most 64 reads
waiting for data. The pending write list cannot overflow, because every entry holds a
write-queue index that is not reused before it is freed.

pdc_wr_buf writes every granule into two RAMs. The fetch RAM holds data and strobes and is read
only by the PHY interface, whose fetch cannot wait. The forward copy holds the data alone,
because only writes with every strobe set are forwarded, and is read only by forwards. With a
single read port the fetch would have to win, and a write batch that fetches every cycle would
hold every forward back until the batch ends.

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

Among the per-channel sequences pdc_chan_arb grants the PHY update first, then maintenance,
then power entry. A granted owner keeps the channel until it drops its request, and
``arb_gfree`` is registered.

The arbiter also keeps the exit spacing across a timing load. The timing engine loads its TXSR
counter from the set that is active at the SRX, so when a switch loads a set with a longer TXSR
shortly after a power exit, the switch's own SRX could leave too early. We count the cycles
since the last SRX on the sequencer port and hold every sequencer command until ``2 * age + 1``
reaches TXSR of the active set. The flag is registered and cleared in the cycle of the SRX ready
pulse. pdc_freq_chg pulses its timing load in the cycle in which the last PHY handshake
completes, two cycles before it shows SRX, so the flag has seen the new set by then and the
switch is not lengthened. ``own_traffic`` and ``own_refresh`` wait for the same flag, so a
``TIMING_LOAD`` that lands within TXSR of a power exit holds traffic and refresh to the TXSR of
the new set as well. A power entry is not granted before the spacing has passed either.
Otherwise the power manager could decide on an entry right after an exit, while the queues are
briefly empty, and send a PREAB some 100 cycles later into traffic that has arrived meanwhile.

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
round to whole cycles, a list SRX that follows its SRE by an odd TSR would come 2 to 4 nCK late
and never in phase 1.

A spacing that has passed at the old clock must not hold the SRX, because it was met before the
clock changed. pdc_freq_chg sends a one-cycle ``gseq_clk_chg`` to each channel together with the
rise of ``dfi_init_start``. The target set is loaded only as the handshake completes, so ``tim``
still holds the old set in that cycle, and the arbiter saturates every age (SRX, DSX, REFAB,
SRE, MRW and the short group) that meets it. A saturated age counts as met against any set. Only
a spacing still running at the handshake then holds the SRX to the new value. For example, a
channel woken from deep sleep at set point 2 just before a switch to set point 0 has already
waited the 600 nCK of set point 2 before the SRE, so its DSX does not hold the SRX for TXDSM of
set point 0 (2,812 nCK).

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

The wake reads the queue counts as well as ``sched_idle`` and admission, because a request
leaves admission one cycle before ``sched_idle``, which is registered from the counts, reports
it. Without the counts, a PDX decided in that cycle would go one cycle late (PDE + 10 nCK at
TCKE 8), and a clock stop or DSE decided there would start with the request waiting. The
power bench checks both with the request moving to its queue in every cycle around the decision
(``power_pdx_queue``, ``power_wake_queue``).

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

The payload flops follow ``pwrite``, ``paddr`` and ``pwdata`` in every cycle where the crossing
is idle (no request and no acknowledge), and hold from the edge that raises the request. We do
not load them with the start of an access, because the start depends on the pending and up
flags of the APB side, which ``presetn`` clears asynchronously. If ``presetn`` fell inside the
setup window of the starting edge, each of the 46 flops loaded by the start could keep the old
access or take the new one, and a write of 0x30 to ``CTRL`` followed by 0x1 to ``INT_STATUS``
could reach the registers as 0x31 to ``CTRL``. With the payload loaded while idle, the request
flop alone decides. It either rises with the whole access or stays low, and the access then
completes in the controller or is dropped.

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
without an error while the controller side is in reset.

The flops of the APB side load on the request and acknowledge, which the controller reset
clears asynchronously. When that reset falls at the edge of a response, the pending flag, PREADY
and PSLVERR can each take the response or keep waiting. The pending flag is dropped in any
cycle outside an access phase and PSLVERR is driven only with PREADY, so every split ends in
exactly one response, with PSLVERR. On the ``clk`` side every flop of the crossing and of
pdc_regs is cleared by ``ctrl_rst_n`` itself, so a load half taken as that reset falls is
overwritten by the reset. The bound checker of pdc_top checks each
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

Once it owns both channels, a switch sends PREAB and SRE to every channel that is still awake,
starts the MR list, runs the init handshake with the target in ``dfi_frequency``, loads the
target bank as the handshake completes and sends SRX. We leave TXSR and the CAS to the
scheduler's timing engine and the arbiter, so the switch lets go as soon as SRX has been
accepted.

pdc_freq_chg checks a request in the cycle it arrives and either takes it or pulses
``ev_freq_err``. It takes it only in its idle state, with no list running, a target below 3 and
both channels running (``ch_run`` of pdc_maint, which is ``CH_INIT_DONE`` without the channels
held by the reset pin or an MRR timeout). A list that starts in the same cycle still wins,
because the switch leaves its idle state only once ``list_busy`` is low.

The list engine times its MRR data against ``MAINT_MRR.CYCLES`` and each periodic engine does
the same for its MR4 and oscillator reads. A periodic read keeps its grant (``pseq_req`` high)
until its data is back or the limit has passed, because a port read issued behind a lost MRR
would take the next burst. A list that runs out of time stops in its blocked state and keeps
both channels. A periodic engine drops its grant and stops in a stuck state of its own
(``PER_STUCK``), which clears its bit of ``ch_run``, so pdc_top gives that channel no traffic,
refresh or grants. In both cases the tag list of pdc_dfi_if is out of step from that MRR on,
which is why nothing more is sent until reset.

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
Without it, refresh would count at code 0 for a whole interval after the init list. With code
0 at four times the interval and the device at the nominal code, a switch to set point 2 before
the first read would leave the count five rounds behind the device.

The same holds while a read waits for refresh room, so pdc_chan_arb grants a maintenance
request without room when its pending command is an MRR of MR4 (``arb_mr4_read``). The periodic
engine loads the first command of a task into ``pseq_cmd_op`` and ``pseq_cmd_arg`` when it
raises the request, so the arbiter can tell the read apart before the grant. Both are registers,
so the two compares add little depth to the owner's next-state logic. With ``SEQ_DEBT`` at
``POSTPONE + PULLIN`` the room lies a full ``PULLIN`` below zero, and a pull-in stops at minus
``PULLIN`` plus the refreshes of the round under way, so the room comes only after a round
boundary. At set point 2, pair mode and code 0 at twice the interval, the first read would wait
about 440 cycles, and a device at a quarter of the interval runs past ``POSTPONE`` in that time.
A later read changes the device's rate only at the read itself, but where REFpbs cannot follow
the rate the room may take thousands of cycles. In the same setting at code 1 a REFab goes
every 47 cycles against a round every 49, and a read that waited for room would come about
3,000 cycles after its slot. The read holds the channel only for its MRR and data, as any grant
with a ``SEQ_DEBT`` of 0 does.

The list engine can raise ``dfi_ctrlupd_req`` or ``dfi_init_start`` three cycles after it has seen
``arb_gfree`` and ``ch_drained`` on both channels, and nothing in between checks the channels
again. It relies on pdc_chan_arb starting nothing of its own while it shows ``arb_gfree``, so
the arbiter starts no closing PREAB while the flag is shown, even when the refresh room runs out
in that cycle. Such a PREAB would reach the device under the list's ctrlupd handshake.

The periodic engine takes a separate grant for each half of ZQ calibration and of the oscillator
run, so traffic goes on during TZQCAL and TOSCRUN. It asks for the second grant only when the
wait of the set at the first half and the wait of the set in force have both run. The engine
holds a ZQ latch to the larger of the two after a switch, and a grant taken earlier would keep
the channel, refresh included, with nothing to send. Its MR4 and oscillator reads are told apart
from list reads by the order of issue, and they never reach ``MRR_DATAn``.

A handshake timeout in a list or a switch leaves both channels owned by the sequencer, so no
traffic or refresh is granted until the next controller reset. During retraining the device is
first put in self-refresh, because refresh stops with the channels held.

Formal
------

The proofs, their wrappers and their results are described in "Pontarlier-DMC verification",
section "Formal". The properties sit in checkers of their own (the ``*_fv_chk`` modules among
the bound checkers).

The LEAD rule of the specification counts the scheduler's own latencies, because the wait of a
promoted entry is mostly their sum. In the traces of the progress wrapper, whose timing set
makes those latencies outweigh the DRAM timings, the first read after reset comes eight to ten
cycles after its row hit because of the WCK start, the column command in a new row comes about nine
cycles after the PREpb of the old one, and a change of direction costs three to four cycles
without a column command. The rule therefore has a term W for the WCK start and adds 9 and 4
cycles to C for the row change and the turnaround. The requests of one such trace are the
channel test ``ch_agecap_start``.

Three rules of the scheduler exist because a run of requests could otherwise hold an entry for
ever. A flush does not keep write mode against a promoted read once the minimum batch is done
(pdc_sched_mode), a forced close goes ahead after two column grants to its bank, and after
four also against promoted hits (pdc_sched_summary), and a row opened for a promoted or critical entry stays
open until its queue has used it (pdc_sched_page and pdc_sched_mode). All three are described in "Scheduler, timing engine and
refresh".

The read-return unit cannot be made smaller for its proof, because its 32 burst trackers and 64
slots are set by project-wide widths.

Synthesis and timing
--------------------

We synthesize with the OpenROAD flow scripts on ASAP7. ``SYNTHESIS`` and ``PDC_ASAP7_MACROS``
are defined, so every RAM is built from macros (see "Memories"), and ABC maps the logic to the
RVT cells of the slow (SS) library with the flow's speed script. A unit synthesized alone is
read through the slang frontend and flattened.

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
Crossing            1 ``clk`` period (2.133 ns) max between ``clk`` and ``pclk``, clock
                    latency ignored, no hold check
Resets              recovery and removal on every reset pin but those of pdc_rst_sync
==================  ==========================================================================

The only crossing is pdc_apb_cdc. Its payload is sampled directly in the other clock and must
settle before the request or acknowledge has passed the two flops of pdc_sync_2ff, so every path
between the clocks is bounded by one ``clk`` period. The two clocks are not declared as an
asynchronous clock group, because OpenSTA drops the register paths of such a group before it
applies a max delay to them. With the group and the max delay both given, the path from
``xfer_rdata_c`` to the APB read data of pdc_apb_cdc is not reported at all.
OpenSTA has no ``-datapath_only``, and ``-ignore_clock_latency`` does the same. Hold is not
checked between the clocks.

The reset pins are asserted asynchronously and released through pdc_rst_sync. Only the reset
pins of the pdc_rst_sync flops are untimed, found by their instance names (``u_*rst_sync``).
Every other reset pin is checked for recovery and removal, apart from setup and hold. In a unit
laid out alone, ``rst_n`` stands for the synchronized reset of pdc_top and gets the input delays
of every other ``clk`` port. Before placement the reset nets are not buffered, so a reset
driven from a flop shows its whole fanout on one pin, and its recovery figure at pdc_top is
pessimistic until layout. A unit without a ``clk`` port (pdc_addr_map) is timed port to port
against a virtual clock.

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
``make sta``                                        WC setup, BC hold, recovery and removal at
                                                    both corners, and the crossing paths
``make synth sta DESIGN_NAME=u FLOW_VARIANT=u``     one unit ``u`` alone
``make syn-units``                                  every unit alone, table in
                                                    ``build/syn/units.tsv``
``make pnr UNIT=u``                                 placement and routing of unit ``u``, checked
``make gate-reset GATE_UNIT=u``                     netlist of ``u`` from unknown state in Icarus
``make gate-smoke GATE_UNIT=u``                     top_smoke with the netlist of ``u`` in pdc_top
==================================================  ============================================

``make sta`` writes, for each corner, a summary, the worst paths, every failing endpoint, the
worst register-to-register paths, the worst path of every unit, the worst and failing recovery
and removal paths and a report of the paths between the clocks, and then checks them with
``syn/sta_check.py``. A missing report, a missing key or a line that does not parse fails the
target, and so do a design with a reset port and no timed reset pin, and crossing paths that
do not carry the max delay. Negative slack does not fail it. Units are named by their instance chain with the
generate scopes left out, so both channels share one row (for example
``u_channel.u_sched.u_bank_timing``).

A unit timed alone gets the port budgets above on every port, so a path from a port is
pessimistic and we also give its worst register-to-register path. In pdc_top the same unit
sees registered neighbours and the in-context figures are the ones to trust.

Results
~~~~~~~

The measured figures of the whole pdc_top and of the units synthesized alone (the scheduler, the
admission and the bank and timing engine), with the commit each was taken on, are given in
"Pontarlier-DMC", section "Measured results".

Scheduler units
~~~~~~~~~~~~~~~

The auto-precharge policy of each bank is registered in pdc_sched_page together with the
adaptive limit it is compared with (``page_ap_policy_s2``), so no path runs from ``cfg`` through
that compare into ``sch_cmd_ap_ph0``. A new value of the policy or of ``ADAPT_MIN`` takes effect
one cycle later, as the clamped limit does.

The loop that runs from the grant registers through the picks, the grant choice and the phase
choice back into the grant registers is kept short in four places without adding a cycle:

- The masks that the picks and candidacy apply for the grants in the issue stage are decoded
  from the new grants and registered with them in pdc_sched_grant (``gnt_row_bank_vld_s2``,
  ``gnt_row_bank_hot_s2``, ``gnt_col_bank_hot_s2``, ``gnt_all_s2`` and a few flags). Each mask
  in pdc_sched is then one gate after its flop rather than a decode of the grant kind and bank.
- The grant choice is written as one-hot selects, with the picks' winners and ACT flags in the
  last levels. The phase unit takes those selects and the opcode and bank of the refresh or
  idle close, which are known early, so no path runs from a pick's winning bank into the phase
  choice.
- The queue entry vectors of the row grant are registered without the phase unit's answer,
  which comes last, and a registered keep flag masks them after the flop
  (``gnt_row_keep_s2``). The answer then drives a few flops instead of 80 and their buffers.
- Each pick ranks its row candidates with its own registered copy of the mode
  (``sch_rd_rank_s2`` and ``sch_wr_rank_s2`` in pdc_sched, from ``mode_switch_s1`` of
  pdc_sched_mode). That select reaches every pair of entries, and a single ``mode_wr_s2``
  would be buffered as a long chain with candidacy at its end.

The engine's idle report ``bt_banks_idle`` is formed from the registered open state and a
registered copy of the all-banks ACT readiness, so the issue stage does not lie in front of it.

The register paths of the scheduler reach 29 levels, above the 25 levels that we aim
for, with positive slack. Six to eight levels of the deepest grant and phase paths are BUFx2
chains that ABC builds behind high-fanout nets such as ``gnt_row_bank_s2``. Bringing the loop
to 25 levels would need the picks, grant choice and phase choice of one cycle to lose about
five levels of logic, and we know no RTL change that does that without adding a cycle.

Layout
~~~~~~

Each unit is placed and routed alone with ``make pnr UNIT=u``, in the flow variant of its
synthesis. The core is sized for 40 % utilization and global placement aims at 60 % density.
After clock-tree synthesis and again after global routing, setup and hold are repaired
against both corners. Hold is repaired to 5 ps over zero, because the repair sees
global-route parasitics and the figures below come from the extracted ones.

After routing, ``syn/pnr_report.tcl`` reads the extracted parasitics and times the unit at WC
and BC with propagated clocks, and ``syn/pnr_check.py`` checks the result. A unit passes when
every net with two or more pins is routed, the detailed router leaves no violation, no setup,
hold, recovery or removal slack is negative at either corner, and every port but a clock has
both a minimum and a maximum delay in the routed constraints. A missing report, a missing key
or a line that does not parse fails the target. Recovery and removal are searched on the reset
pins alone, so the setup and hold figures stay those of the data pins.

A unit alone has no neighbours, so its ports carry the budgets of the constraint table. The
port delays are measured from the clock pin of one of the unit's own registers rather than
from the clock port. A port path then starts and ends at the latency of the unit's clock
tree, as it does between two units of pdc_top. Measured from the clock port, every input would
arrive a whole insertion delay (about 150 ps at BC) ahead of the registers, and hold repair
would pad inputs for paths that the chip does not have.

The write data of pdc_admit goes into the write-buffer macros with no cell in between, and in
pdc_top those macro pins miss hold at BC before placement. With a 5 % minimum input delay,
pdc_wr_buf alone never shows that miss, so its write-data inputs (``adm_wb_we``,
``adm_wb_idx``, ``adm_wb_data`` and ``adm_wb_strb``) get a minimum delay of 0. This is tighter
than the chip, where the admission register's clock-to-output comes on top. Before placement
it gives -50 ps on 622 macro pins, which hold repair has to remove.

The clock tree, tie cells and repair buffers added during layout raise the utilization above
the 40 % of the synthesized area. A unit with many pins and few cells gets a die sized by its
pins instead (pdc_addr_map has 1,378 pins and a die of 45 um square). In pdc_wr_buf hold repair
buffers the write-data, strobe and address pins of the macros, so the macro hold miss of the
whole pdc_top needs no RTL change. The worst setup path of pdc_admit runs from its
``wrq_lkp_rd_s2`` input, which carries the full input budget, into ``adm_wr_dep_rd_s2``. The
figures of every unit laid out and the RTL each was laid out from are given in
"Pontarlier-DMC", section "Measured results", and the units without a layout in its section
"Known issues".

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
once. A flat netlist of the whole top is too large for it. Verilator runs first and the model
is compiled at -O0 in a make step of its own, because gcc at -O1 spends over 18 minutes on
single files of the whole netlist. With
``GATE_UNIT=u`` the netlist of ``u`` takes the place of its RTL inside pdc_top, behind a
wrapper with the RTL name and parameters, which stops the run if an instance asks for other
parameters than the netlist was built with. The rest of pdc_top keeps its RTL and its bound
checkers, except the checkers that read signals inside ``u``. ``GATE_STAGE=final`` takes the
routed netlist instead of the synthesized one. The check does see the netlist: a copy of the
pdc_wr_buf netlist with two read-data bits of one macro swapped fails top_smoke with scoreboard
errors.

The top bench reads a few signals inside pdc_top by name: the covergroups of
``dv/top/pdc_top_cov.sv`` and the issue-stage drop count in ``dv/top/tb_top.sv``. A netlist
keeps none of these names, so both sit behind ```ifndef PDC_GATE_NETLIST``, and every
gate-smoke build defines it. At gate level the cycle account prints no drop figure and no
cover point is sampled. Tests that need either (top_regs_drop and the top_cov tests) run on the
RTL only.

The results of both targets, with the commit of each netlist, are given in "Pontarlier-DMC",
section "Measured results".
