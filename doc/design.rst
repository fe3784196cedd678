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

================  ==============================================  =========
Module            Job                                             Instances
================  ==============================================  =========
pdc_port_rd       AR, outstanding limit, burst split, slot            4
                  reservation, DECERR and SLVERR bursts
pdc_port_wr       AW, W merge into granules, B in AW order            4
pdc_addr_map      channel, bank, row and column of a granule          8
pdc_rd_return     read data buffers, burst tracker, R channel         4
pdc_admit         per-port holding registers, class and               2
                  round-robin arbitration, admission age
pdc_rd_queue      48 read entries, row-hit CAM, hazard lookup         2
pdc_wr_queue      32 write entries, row-hit CAM, hazard lookup        2
pdc_sched         picks, read/write mode, precharge policy            2
pdc_bank_timing   bank machines and timers in nCK, phase readiness    2
pdc_refresh       debt counter, per-bank and all-bank requests        2
pdc_power         power-down, self-refresh, clock stop, deep sleep    2
pdc_chan_arb      channel ownership among traffic and sequences       2
pdc_wr_buf        32 x 288 write data RAM, fetch and forward          2
pdc_dfi_if        PHY command slots, data alignment, read tags        2
pdc_channel       channel wiring                                      2
pdc_apb_cdc       APB slave and four-phase crossing                   1
pdc_regs          register file, timing banks and active copy         1
pdc_maint         command-list engine, periodic maintenance           1
pdc_freq_chg      set-point switch                                    1
pdc_top           top wiring                                          1
================  ==============================================  =========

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
prt_wr_bank/row/col       4/18/6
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
ch_fwd_ready       1      per port, the port's skid buffer for this channel has room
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
sch_pre_all       1
================  =====  ============================================================

Row-hit bits clear on a close and set one cycle after the ACT. The issue vectors free read
entries and clear dependencies, including the dependencies found by a lookup still in flight.

Admission to the write buffer: ``adm_wb_we``, ``adm_wb_idx`` (5), ``adm_wb_data`` (256) and
``adm_wb_strb`` (32) write a granule at the write-queue index. ``adm_fwd_valid``, ``adm_fwd_idx``
and ``adm_fwd_tag`` (7) ask for a forward copy. The write buffer returns ``wbf_free`` (M bits, a
pulse when an entry's data has been fetched and every forward from it is done), and the write
queue does not reuse an index before that pulse.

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
phase. pdc_chan_arb drives the port from the owner of the channel.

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
``gseq_stop`` high the scheduler stops traffic but refresh goes on until the channel is owned,
and ``arb_gfree`` stays low while the refresh debt leaves no room for the sequence, so the
REFAB before a switch comes from the refresh engine rather than from the switch itself.

A list MRW1 is sent once on the global port, and the scheduler sends MRW1 and MRW2 and pulses
``gseq_cmd_ready`` after MRW2. The next command is presented the cycle after a ready pulse. TXSR
and the CAS after a switch are left to the timing engine, which inserts CAS before the first
column command after any WCK stop. The periodic engine takes two separate grants for ZQ start
and latch, and for oscillator start and readout, so traffic runs during TZQCAL and TOSCRUN.
