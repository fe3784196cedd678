Pontarlier-DMC interface specification
======================================

Pontarlier-DMC is a two-channel LPDDR5X-class memory controller. It has four AXI4 slave ports
of 256 bits, an APB register slave, an interrupt, and one command-level PHY bundle per channel
at a 1:2 ratio. This document gives everything that can be seen at those ports and in the
registers, in enough detail to write a reference model, a device model and a PHY model without
the RTL. The microarchitecture is in the design description.

Clocks and units
----------------

``clk`` (468.75 MHz in the reference flow) runs the AXI ports, both channels and the register
file. ``pclk`` runs the APB slave only. Both resets are active low and asynchronous.

One controller cycle is two command clocks (nCK). The first half of a cycle is phase 0
(``_ph0``) and the second is phase 1 (``_ph1``). A command driven in cycle *n* on phase *p* has
the command clock ``2n + p``. One nCK of data is 8 beats of 16 bits, which is 128 bits, so one
granule of 32 bytes (a BL16 burst) occupies two consecutive phases.

All timing fields are in nCK, all ages, idle times and intervals of the scheduler, power manager
and maintenance are in controller cycles, and the refresh interval ``TREFIPB`` is in nCK.

AXI ports
---------

Signals
~~~~~~~

Port *p* uses bits ``[p*W +: W]`` of each packed signal of width ``4*W``.

==========  =====  ===========================================================
Signal      W      Notes
==========  =====  ===========================================================
s_arid      8
s_araddr    34     byte address
s_arlen     8      beats minus one
s_arsize    3      bytes per beat = 2**size, at most 32
s_arburst   2      0 FIXED, 1 INCR, 2 WRAP
s_arlock    1      exclusive access request
s_arqos     4
s_rid       8
s_rdata     256
s_rresp     2      0 OKAY, 2 SLVERR, 3 DECERR
s_rlast     1
s_aw*       ...    as for AR
s_wdata     256
s_wstrb     32
s_wlast     1
s_bid       8
s_bresp     2
==========  =====  ===========================================================

There are no CACHE, PROT, REGION or USER signals. Every channel uses the usual VALID and READY
pair.

Accepting requests
~~~~~~~~~~~~~~~~~~

A port holds at most 32 read bursts and 16 write bursts. A read burst counts from AR acceptance
to its RLAST handshake, and a write burst from AW acceptance to its B handshake. ARREADY and
AWREADY are low while the limit is reached. W beats may arrive before or after their AW, in AW
order. WREADY may be low before the AW of the data has been accepted.

All burst types and sizes are supported:

- INCR bursts of 1 to 256 beats, FIXED bursts of 1 to 16 beats, and WRAP bursts of 2, 4, 8 or
  16 beats with an address aligned to the beat size.
- Narrow beats (``size`` below 5) and an unaligned start address on INCR and FIXED. An
  unaligned first beat transfers only its bytes from the start address up to the next beat
  boundary, as AXI states.
- The controller splits a burst into line accesses. An access holds the 32-byte granules
  (aligned to 32 bytes) of one aligned 64-byte line that the burst touches, one or two, with a
  granule mask. Its granules are consecutive in the burst's beat order and ascending within the
  line, so a burst that starts or ends in the middle of a line gives a one-granule access there,
  and a WRAP burst is also split at its wrap point. For example, a four-beat WRAP read at 0x60
  gives granule 1 of the line at 0x40, then both granules of the line at 0x00, then granule 0
  of the line at 0x40. Narrow beats that fall into one granule are merged. On reads, RDATA
  carries each beat on its byte lanes (address bits 4:0 select the lanes), and other lanes are
  zero.
- Consecutive beats of a burst that fall into one granule are merged into one granule access,
  and for writes the later beat wins per byte. A WRAP burst that comes back into its first
  granule accesses it again. A FIXED write burst is one granule write whatever its length,
  while a FIXED read burst reads its granule once per beat.
- Write strobes are honoured per byte. A granule whose strobes are all zero still counts as a
  granule of the burst. It goes to the device as a masked write with every byte masked, so it
  writes no byte.

Errors
~~~~~~

===========================================================  ========  =====================
Condition (checked on the whole burst)                       Response  Device access
===========================================================  ========  =====================
INCR or FIXED burst that crosses a 4 KB boundary             SLVERR    none
WRAP with length other than 2, 4, 8 or 16, or an address     SLVERR    none
not aligned to the beat size; FIXED longer than 16 beats
start address at or beyond MAP_CAPACITY (in MiB)             DECERR    none
===========================================================  ========  =====================

An AxSIZE above 5 or an AxBURST of 3 is answered SLVERR as well. SLVERR is checked before
DECERR. Capacity is counted in MiB, so a burst that passes the 4 KB
check is wholly inside or wholly outside the capacity. An error read burst returns the full
number of beats with zero data and the error response on every beat. An error write burst
consumes its W beats and returns one B with the error.

Exclusive accesses (``s_arlock`` or ``s_awlock`` set) are served as ordinary accesses and answered
OKAY, which tells the master that exclusives are not supported.

Response order
~~~~~~~~~~~~~~

- R beats of different IDs may come in any order, but a burst is never interleaved with another
  burst once its first beat has gone. Bursts of one ID return in AR order on that port.
- B responses of a port are sent in AW order, error bursts included.
- The B of a write burst is sent once every access of the burst has been admitted to its
  channel (see the ordering table). A burst with zero strobes everywhere still waits for
  admission of its accesses.

Address map
~~~~~~~~~~~

Let *A* be a byte address. The channel bit is ``k = 6 + MAP_CTRL.CH_BIT`` (``CH_BIT`` from 0 to
9), the channel is ``A[k]``, and the channel-local address *L* (33 bits) is *A* with bit *k*
removed, ``L = {A[33:k+1], A[k-1:0]}``. Then:

==============  ====================================================================
Field           Value
==============  ====================================================================
row             ``L[32:15]``
column          ``{L[12:8], L[5]}`` in granules (a row holds 64 granules, 2 KB)
bank group      ``L[7:6] ^ {^(row & MAP_BG_HASH1), ^(row & MAP_BG_HASH0)}``
bank            ``L[14:13] ^ {^(row & MAP_BA_HASH1), ^(row & MAP_BA_HASH0)}``
device bank     ``{bank group, bank}`` (0 to 15)
==============  ====================================================================

Every aligned 64-byte line therefore stays in one channel, bank and row, and consecutive lines
of a linear stream alternate bank groups. The bank bits sit above the column bits, so a linear
stream reads 512 bytes from each of four banks (one per bank group) per channel before it moves
on, and an activation serves up to 16 granules rather than 4.

QoS
~~~

The urgency of a request is the number of thresholds ``QOS_URGENCY.THR1..THR3`` that its AxQOS
reaches or passes (0 to 3, thresholds programmed in increasing order). Ports whose bit is set in
``QOS_DISPLAY.PORTS`` form the display class. While any port is in the display class, four of
the 48 read entries of each channel are kept for display reads, so reads of other ports fill at
most 44. Without a display port all 48 are open. A display read becomes critical
when its age plus the wake latency of its channel's power state reaches
``QOS_DISPLAY.CRIT_AGE``. Each port has a
token regulator (``QOS_REGn``): every 256 cycles it gains ``RATE`` tokens up to ``LIMIT``, each
admitted access takes one token, whether it holds one granule or two, and a port with no token is treated as urgency 0 until it has
one again. A disabled regulator never demotes its port.

Age and the age cap
~~~~~~~~~~~~~~~~~~~

The age of a granule counts controller cycles from the cycle its request is presented to its
channel until its last column command is on the PHY command bus (an access of two granules
sends two), or, for a read served by forwarding,
until it is admitted. No granule may reach an age above ``SCHED_AGE.CAP``. This holds while the
channel is initialized and not in a sequence that the firmware started (init list, retraining),
and the time of a frequency switch counts as part of the age. A granule waiting at admission
for ``QOS_ADMIT_AGE`` cycles is admitted ahead of every class except display.

An entry is promoted when its age reaches ``CAP - LEAD``. Firmware must program ``LEAD`` to at
least::

    LEAD = S + R + W + ceil((Q * C) / (1 - d))

with *S* the longest sequence in cycles (a frequency switch, 1,200 at most), *R* =
``ceil(TRFCAB / 2) + ceil(TRPAB / 2)``, *W* = ``8 + ceil(TWCKS / 2)``, *Q* = 80 (read and write
entries), *d* the share of cycles that the display regulator allows (``RATE / 256``) and *C* the
cost of one entry::

    C = ceil(max(TRC, TRCD + TCCDL + TRTP + TRPPB,
                 TRCD + max(TCCDL, TCCDMW) + TWRPRE + TRPPB) / 2)
      + 9 + 2 + ceil(max(TRTW, TWTRL) / 2) + 4

*Q* counts entries. An entry of two granules holds its row from its first to its last column
command, for ``TCCDL`` in a read and for up to ``max(TCCDL, TCCDMW)`` in a write, because a
second MWR also waits ``TCCDMW`` after the last MWR to its bank (see "Read and write batches").
*Q* may be taken smaller where the traffic is known to occupy fewer entries. The constants are
latencies of the scheduler itself, which the DRAM timings do not contain:

=====================  ======  ==========================================================
Term                   Cycles  Latency
=====================  ======  ==========================================================
*W*                    8       WCK start after reset or a WCK stop, from the first row hit
                               through the CAS to the first column command, plus tWCKS
Row change, in *C*     9       from the PREpb of the old row through the ACT to the column
                               command in the new row
Second column, in *C*  2       the second column of a two-granule entry coming after its
                               spacings (see "Read and write batches")
Turnaround, in *C*     4       change of direction between a read and a write batch
=====================  ======  ==========================================================

Each dependent command (PREpb, then ACT, then RD or WR) waits until the one before it has left
the issue stage and the bank state and the row-hit bits have caught up, so a row change costs
its pipeline latency on top of tRPpb and tRCD. When the DRAM timings are long these latencies
are small beside them, and when they are short the latencies dominate. For example, a timing
set with tRC and tCCDMW of 4 nCK, tRCD, tCCD_L, tRTW and tWTR_L of 2 nCK and tRPpb, tRTP and
tWRPRE of 1 nCK gives C = 20, of which only 5 cycles are DRAM time.

With the 7500 MT/s timing set of the testbench and *d* = 0.25 the rule gives 9,459 cycles (C =
76, W = 10, R = 142). The reset values of 9,500 for LEAD and 10,500 for CAP meet it and promote
an entry at an age of 1,000 cycles, and the two slower sets need less. The bound is dominated by
a full queue of masked writes to other rows of one bank, which needs about 76 cycles each.

Two parts of the rule are proved formally, the timing engine and promotion. For the engine,
take a command that it holds back for a bank or for the channel. If a command that constrains
it went in phase *q* with a spacing of *t* nCK, the engine reports the held command legal in
phase *p* of the *j*-th cycle after that command as soon as ``2j + p - q >= t`` holds for every
such command. The engine therefore adds nothing to the DRAM spacings, and the DRAM terms of
*R*, *W* and *C* hold for it exactly. It sees a command only from the second cycle after it on,
and the pick masks the commands of the cycle before. In whole cycles, a held command is legal
again at the latest in phase 1 of cycle ``max(2, ceil(t / 2))`` after the last command that
constrains it, and in phase 0 of cycle ``max(2, ceil((t + 1) / 2))``, with *t* the longest
spacing of its row in the table, counted after the TRFCAB of a REFAB has run out. For example,
at 7500 MT/s a REFAB is legal 10 cycles (``ceil(TRPAB / 2)``) after its PREAB and the next
command 132 cycles (``ceil(TRFCAB / 2)``) after the REFAB, which is *R* = 142. The proof holds
for runs of any length with each of the three timing sets of the testbench, and with any set
whose fields are at most 7 nCK. It covers traffic, refresh and the WCK start, and it makes no
claim while the spacing of an MRW, MRR, MPC or low-power exit or a clock stop is still running.
A grant that the scheduler drops at issue (see ``SCHED_DROP``) is not a command and starts no
spacing. After a ``TIMING_LOAD`` or a switch, a spacing that started under the old set still
runs for its old length, and the bounds of the new set hold again from the cycle after the
load, once every such spacing has run out.

=========================  ===================================================================
Held command               Spacings that apply
=========================  ===================================================================
any command after REFAB    TRFCAB
ACT to bank *b*            TRC, TRPPB, TRFCPB, TRTP + TRPPB, TWRPRE + TRPPB of *b*, TRPAB,
                           TRRD, TPBR2ACT and TFAW
REFPB to bank *b*          as ACT without TRRD, TPBR2ACT and TFAW, and TPBR2PBR
PREPB to bank *b*          TRAS, TRTP, TWRPRE of *b*
RD to bank *b*             TRCD of *b*, TCCDS, TCCDL, TWTRS, TWTRL
WR to bank *b*             TRCD of *b*, TCCDS, TCCDL, TRTW
MWR to bank *b*            as WR, and TCCDMW of *b*
REFAB                      TRC, TRPPB, TRFCPB, TRTP + TRPPB, TWRPRE + TRPPB of every bank,
                           TRPAB
PREAB                      TRAS, TRTP, TWRPRE of every bank
RD, WR, MWR after a CAS    TWCKS
=========================  ===================================================================

For the queues, every queued entry is promoted from exactly the cycle in which its age reaches
``CAP - LEAD``, for any ``LEAD`` up to ``CAP``. This is proved with four read and four write
entries, where no more than the three other entries of its own queue and the four of the other
queue are ahead of a promoted entry. The scheduler's own latencies, its choice among the
promoted entries and *Q* are not proved, so the rule as a whole still rests on simulation.

Ordering
--------

Admission is the order point. Each channel admits at most one read and one write access per
cycle, and a read and a write admitted in the same cycle to one channel are ordered read first.
A read and a write of one line are ordered only where their granule masks overlap, and two
writes of one line are always ordered.
A granule *sees* the memory state made by every write granule admitted before it and by none
admitted after it. A port hands its granules to the channels in the order it split them, and
the read and write directions of a port are independent of each other.

=================================================  ===========================================
Case                                               Outcome
=================================================  ===========================================
Read accepted (AR) after the B of a write to the   The read returns the write's bytes (it is
same bytes, any port                               admitted after the write).
Read and write to the same bytes outstanding at    Free order per granule: each granule of the
the same time (AR before the B), any ports         read returns either the old or the new
                                                   bytes, consistently with admission order.
Two writes to the same bytes, one burst's B        The later write wins, on any port.
received before the other's AW was issued
Two writes to the same bytes outstanding together  Free order per granule between ports. On one
                                                   port the granules are admitted in AW order,
                                                   so the later AW wins.
Write after read, read's data received before the  The read returns the old bytes.
AW is issued
Read and write outstanding together, same port     Free order per granule (read and write
                                                   directions are independent).
Two reads of one ID on one port                    R in AR order.
Two reads of different IDs                         R order free, no interleaving inside a
                                                   burst.
Write buffer forwarding                            A read admitted after unissued writes that
                                                   overlap it is answered from the youngest such
                                                   write when that write covers every byte of
                                                   the read's granules, otherwise it waits for
                                                   that write's last column command.
                                                   Either way it sees exactly the admitted
                                                   writes.
Full write then partial write, then a read after   The read sees the full write merged with the
both B                                             partial write's bytes.
Write in the same channel cycle as a read          The read is ordered first and sees the old
(admitted together)                                bytes.
Error burst (DECERR, SLVERR)                       No device access. Its B keeps its AW order,
                                                   its R beats keep the per-ID order.
Controller reset                                   Every queued or in-flight request is lost
                                                   without response and the device contents are
                                                   undefined after the next init (see Resets).
APB reset alone                                    No effect on traffic or ordering.
=================================================  ===========================================

Every write granule reaches the device exactly once, before any read admitted after it that
is served by the device. These rules, and the decisions they needed inside the channel, are
checked by the Murphi models described in "Same-address ordering models".

Resets
------

The two resets are independent. Each is asserted asynchronously and released through a
two-flop synchronizer in its own clock, so the logic behind it leaves reset on the second
rising edge after the pin rises. Neither reset clears state of the other side, and the APB
crossing is built so that either side can be reset in the middle of an access.

=====================  ======================================  ======================================
Item                   Controller reset (``rst_n``) alone      APB reset (``presetn``) alone
=====================  ======================================  ======================================
Queues, trackers,      Cleared. Every queued or in-flight      Not touched.
forward FIFOs, data    request is lost without a response,
buffers                and the RAM contents are dropped.
Registers, sequences,  Back to reset values. Both channels     Not touched.
interrupt state        are uninitialized and ``irq`` is low.
AXI outputs            ARREADY, AWREADY, WREADY, RVALID and    Not touched.
                       BVALID are low.
PHY outputs            Command valids, data enables and        Not touched.
                       requests are low, command fields are
                       zero and ``dfi_reset_n`` is low.
APB outputs            An access completes with PSLVERR and    PREADY, PSLVERR and PRDATA are low.
                       has no effect.
Access in flight on    Completes with PSLVERR, also when its   If it has already crossed, it
the APB crossing       response was due in the cycle the       completes in the controller whole
                       reset arrived.                          and its response is dropped. If it
                                                               has not, it is dropped.
=====================  ======================================  ======================================

The controller side is in reset while ``rst_n`` is low and for two ``clk`` cycles after it
rises. All rows of the controller column hold for that whole time. The APB side learns of the
release through its own synchronizer, so APB accesses keep completing with PSLVERR for up to
three more ``pclk`` cycles. Firmware waits for that window to pass, or repeats a write that got
PSLVERR, before it programs the controller. A write that got PSLVERR had no effect.

After a controller reset, ARREADY and AWREADY are first high after the third rising ``clk`` edge
after ``rst_n`` rises, so a request can first be accepted on the fourth, and it is kept. Nothing
reaches the device until the init list has run to its END entry, and refresh is held until then
as well. Requests that were outstanding when the reset started get no response, so the masters
are reset with the controller.

After an APB reset, the APB side is idle again three ``pclk`` cycles after ``presetn`` rises.
An access that starts earlier waits with PREADY low. An access whose crossing from before the
reset is still finishing also waits with PREADY low until that handshake is done, and then it
completes normally. For example, a write that is in the crossing when ``presetn`` falls still
reaches its register, and the first access after the release sees the result.

APB
---

APB has ``psel``, ``penable``, ``pwrite``, ``paddr`` (12 bits, byte address of a 32-bit word),
``pwdata``, ``prdata``, ``pready`` and ``pslverr``. Each access crosses to ``clk`` and back, so
it takes a few cycles of both clocks. An address with no register, or one that is not a
multiple of four, reads zero and ignores writes with OKAY. Writes to read-only registers are
ignored. When an interrupt event and a write-one-to-clear of the same ``INT_STATUS`` bit fall in
one cycle, the event wins and the bit stays set.

Interrupt
---------

``irq`` is high while any bit of ``INT_STATUS & INT_ENABLE`` is set. ``INT_STATUS`` bits are set
by events and cleared by writing one.

PHY interface
-------------

Each channel has one bundle. In pdc_top channel *c* uses bits ``[c*W +: W]``.

Commands
~~~~~~~~

=====================  ==  ======  ========================================================
Signal                 W   Dir     Meaning
=====================  ==  ======  ========================================================
dfi_cmd_valid_ph{0,1}  1   out     command in this phase
dfi_cmd_op_ph{0,1}     5   out     opcode
dfi_cmd_bank_ph{0,1}   4   out     bank (bank group in bits 3:2)
dfi_cmd_row_ph{0,1}    18  out     row for ACT; for MRW, MRR, MPC ``[15:8]`` is the mode
                                   register address and ``[7:0]`` the operand
dfi_cmd_col_ph{0,1}    6   out     column in granules for RD, WR, MWR
dfi_cmd_ap_ph{0,1}     1   out     auto-precharge on RD, WR, MWR; pair on REFpb
=====================  ==  ======  ========================================================

======  ======  ======  ===================================================================
Code    Name    Class   Meaning
======  ======  ======  ===================================================================
1       ACT1    row     first part of an activation (bank, row)
2       ACT2    row     second part (same bank and row); the row is open from here
3       PREPB   row     precharge one bank
4       PREAB   row     precharge all banks
5       REFPB   row     refresh one bank, or banks b and b^8 when ``ap`` is set
6       REFAB   row     refresh all banks
7       RD      column  read one granule
8       WR      column  write one granule, every byte
9       MWR     column  masked write, bytes selected by the write mask
10      MRW1    row     first part of a mode-register write
11      MRW2    row     second part
12      MRR     column  mode-register read, data returns on the read path
13      CAS     column  WCK-to-CK synchronization
14      MPC     row     multi-purpose command (ZQ start 0x4F, ZQ latch 0x51, oscillator
                        start 0x07, stop 0x08)
15      SRE     row     self-refresh entry
16      SRX     row     self-refresh exit
17      PDE     row     power-down entry
18      PDX     row     power-down exit
19      DSE     row     deep-sleep entry (from self-refresh)
20      DSX     row     deep-sleep exit (to self-refresh)
======  ======  ======  ===================================================================

At most one row-class and one column-class command are sent per cycle, in different phases,
and they never address the same bank in one cycle. The two parts of ACT and of MRW are sent in
separate phases: the second part follows the first with no other row-class command between
them, within ``TAAD`` nCK, and it carries the same bank and row (or register and operand). A
column command may be sent between the two parts.

Write data
~~~~~~~~~~

==========================  ===  ===  ====================================================
Signal                      W    Dir  Meaning
==========================  ===  ===  ====================================================
dfi_wrdata_en_ph{0,1}       1    out  data in this phase
dfi_wrdata_ph{0,1}          128  out  one nCK of data
dfi_wrdata_mask_ph{0,1}     16   out  one bit per byte, 1 masks the byte
==========================  ===  ===  ====================================================

The first half of the granule (bytes 0 to 15) is sent ``WLPH`` phases after the WR or MWR
command's phase and the second half (bytes 16 to 31) in the next phase. ``WLPH`` must be at
least 4. With an odd ``WLPH`` a
granule straddles two controller cycles. For WR every mask bit is 0.

Read data
~~~~~~~~~

The controller raises ``dfi_rddata_en`` for two consecutive phases, starting ``RLPH`` phases
after the RD or MRR command's phase. ``RLPH`` must be at least 2, and at most 64 reads (RD and
MRR) may wait for their data, counted from the command to the last returned phase. The PHY returns every requested phase, in command order,
on ``dfi_rddata_valid_ph{0,1}`` and ``dfi_rddata_ph{0,1}`` after a latency of its own (which may
vary), first half first. Idle phases may fall anywhere, also between the two halves of one
granule. The controller accepts returned data in every cycle, including data
that arrives in phase 1 of one cycle and phase 0 of the next. For MRR the register value is in
bits ``[7:0]`` of the first half.

Handshakes
~~~~~~~~~~

========================  ====  ==========================================================
Signals                   Dir   Protocol
========================  ====  ==========================================================
dfi_phyupd_req,           in,   The PHY raises req at any time. The controller stops
dfi_phyupd_ack            out   issuing commands, waits until no read or write data is in
                                flight, and raises ack. In self-refresh or power-down it
                                raises ack within 4 cycles. A power sequence already under
                                way runs to its end first. If it ends in self-refresh
                                (PDX, PREAB and SRE when power-down deepens), ack follows
                                within 4 cycles, and if it wakes the channel (a PDX or
                                SRX), the request is then served as at an active channel.
                                Ack stays high until req falls, then falls, and traffic
                                resumes. During a frequency change ack waits until the
                                switch has released the channel.
dfi_ctrlupd_req,          out,  Training request from the command list or retraining. The
dfi_ctrlupd_ack           in    controller raises req with the channel idle, the PHY raises
                                ack when training is done, the controller drops req and the
                                PHY drops ack. Four-phase.
dfi_init_start,           out,  PHY initialization and frequency change. The controller
dfi_frequency,            out,  sets dfi_frequency (set point 0 to 2), then raises
dfi_init_complete         in    init_start. The PHY drops init_complete, changes frequency,
                                and raises init_complete again. The controller then drops
                                init_start. The device is in self-refresh or reset for the
                                whole handshake.
dfi_lp_req,               out,  Deep sleep and clock stop of the PHY. The controller raises
dfi_lp_wakeup,            out,  req with a wakeup code (deep sleep 0xF, clock stop 0x8) and
dfi_lp_ack                in    the PHY raises ack. To wake, the controller drops req and
                                waits for ack to fall.
dfi_dram_clk_disable      out   High while the device clock is stopped (power-down or
                                self-refresh with PWR_CTRL.CLK_STOP_EN). No command is sent
                                while it is high, and it falls at least 2 cycles before
                                PDX or SRX.
dfi_reset_n               out   DRAM reset pin, driven by RESET_PIN entries of the command
                                list, low after a controller reset. While it is low, no
                                traffic and no refresh reach the channel. Requests stay
                                queued.
========================  ====  ==========================================================

Commands may still go out between the rise of ``dfi_phyupd_req`` and the acknowledge, but none
while the acknowledge is high. The PHY raises no update request during its own low-power,
controller-update or init handshakes, and it drops the read data it still owes while
``dfi_reset_n`` is low.

A handshake that does not complete within ``PHY_TIMEOUT`` cycles (0 disables the limit) aborts
its sequence, puts the device in self-refresh if it was active, keeps the channel blocked
(``STATUS.CH_BLOCKED``) and sets ``INT_STATUS.PHY_TIMEOUT``. The same limit bounds how long
``dfi_phyupd_req`` may stay high once the controller has acknowledged it. Past the limit the
controller sets ``INT_STATUS.PHY_TIMEOUT`` and ``STATUS.CH_BLOCKED``, keeps ``dfi_phyupd_ack``
high even after req falls, and sends nothing more on that channel. In every case the only
recovery is a controller reset followed by the init list.

Device timing
-------------

Every constraint below is measured between command clocks, so a command may be placed in
either phase. For an activation, its start is the clock of ACT1 and its end the clock of ACT2.
A constraint *from A to B of t* holds when ``clock(start of B) - clock(end of A) >= t``. The same
applies to MRW1 and MRW2. A column command placed between the two parts of an ACT or MRW is
checked against the commands before and after it, but not against that ACT or MRW itself.
TRTW applies from RD only, and an MRR is spaced from everything by TMRR.

TRRD and TFAW are the exceptions to this end-to-start rule. They hold between the first parts
of two activations (``clock(ACT1 of B) - clock(ACT1 of A) >= TRRD``) and, separately, between
their second parts. The fifth of any five ACT1s comes at least ``TFAW`` nCK after the first,
``clock(ACT1 5) - clock(ACT1 1) >= TFAW``, and the same holds for ACT2s. Counting from ACT2 to
the next ACT1 would add the length of the ACT itself to every spacing. The controller sends the
second part of ACT and MRW exactly two nCK after the first (one cycle later, in the same phase),
so both spacings come out the same.

=============  ============  ===========================  =========
From           To            Scope                        Field
=============  ============  ===========================  =========
ACT            RD, WR, MWR   same bank                    TRCD
ACT            PREPB, PREAB  same bank                    TRAS
ACT            ACT           same bank                    TRC
ACT            REFPB, REFAB  same bank (any for REFAB)    TRC
ACT            ACT           other bank                   TRRD
4 ACTs         5th ACT       any, rolling window          TFAW
ACT1           ACT2          same activation, at most     TAAD
PREPB          ACT, REFPB    same bank                    TRPPB
PREPB          REFAB         any bank                     TRPPB
PREAB          ACT, REF      any bank                     TRPAB
RD             RD            same / other bank group      TCCDL / TCCDS
WR, MWR        WR, MWR       same / other bank group      TCCDL / TCCDS
MWR            MWR           same bank                    TCCDMW
RD             WR, MWR       any                          TRTW
WR, MWR        RD            same / other bank group      TWTRL / TWTRS
RD             PREPB, PREAB  same bank                    TRTP
WR, MWR        PREPB, PREAB  same bank                    TWRPRE
REFPB          ACT, REFPB    same bank (or pair)          TRFCPB
REFPB          REFAB         any bank                     TRFCPB
REFPB          ACT           other bank                   TPBR2ACT
REFPB          REFPB         any                          TPBR2PBR
REFAB          any command   any                          TRFCAB
MRW            MRW           any                          TMRW
MRW            other         any                          TMRD
MRR            any command   any                          TMRR
MPC            any command   any                          TMPC
MPC ZQ start   MPC ZQ latch  any                          TZQCAL
MPC ZQ latch   any command   any                          TZQLAT
CAS            column        first after a WCK stop       TWCKS
SRE            SRX           any                          TSR
SRX            any command   any                          TXSR
PDE            PDX           any                          TCKE
PDX            any command   any                          TXP
DSX            any command   any                          TXDSM
=============  ============  ===========================  =========

Testbench timing sets
~~~~~~~~~~~~~~~~~~~~~

Verification uses three timing sets, derived from device times in ps and rounded up to whole
nCK. Set point 0 runs at 7500 MT/s, set point 1 at 4266 MT/s and set point 2 at 1600 MT/s. They
are the values that the device model checks and that the tests program, and no test changes
them to meet a target. Deep-sleep exit is cut to 3 us so that it fits ``TXDSM``.

=========  =====  =====  =====
Field      SP0    SP1    SP2
=========  =====  =====  =====
tCK (ps)   1067   1875   5000
RLPH       20     13     6
WLPH       11     7      4
TRCD       17     10     4
TRPPB      17     10     4
TRPAB      20     12     5
TRAS       40     23     9
TRC        57     33     13
TRRD       5      3      2
TFAW       19     11     4
TAAD       8      8      8
TCCDS      2      2      2
TCCDL      4      4      4
TCCDMW     16     16     16
TRTP       10     6      6
TWTRS      19     13     8
TWTRL      25     16     10
TRTW       15     12     8
TWRPRE     45     28     13
TPBR2PBR   85     48     18
TPBR2ACT   8      4      2
TRFCPB     132    75     28
TRFCAB     263    150    56
TMRW       10     6      5
TMRD       14     8      5
TMRR       8      8      8
TMPC       14     8      5
TWCKS      4      4      4
TXP        8      4      3
TCKE       8      4      3
TSR        15     8      3
TXSR       270    154    58
TXDSM      2812   1600   600
TREFIPB    229    131    49
TZQLAT     29     16     8
TZQCAL     938    534    200
TOSCRUN    188    107    40
=========  =====  =====  =====

A PREAB counts for TRPAB even when every bank was already idle. An auto-precharge takes
effect at the clock ``TRTP`` after its RD or ``TWRPRE`` after its WR
or MWR, and counts as a PREPB there. The latency fields ``RLPH`` and ``WLPH`` count phases, so
they also are in nCK.

State rules checked by the device model:

- RD, WR, MWR and PREPB need an open bank (PREPB to an idle bank is allowed and does nothing).
  ACT needs an idle bank. REFPB needs its bank (or both banks of the pair) idle. REFAB, SRE
  and PDE need every bank idle.
- In power-down only PDX is allowed. In self-refresh only SRX, DSE and MRW are allowed. In deep
  sleep only DSX is allowed. With the device clock stopped no command is allowed.
- The first RD, WR, MWR or MRR after a WCK stop is preceded by a CAS, at least ``TWCKS`` earlier
  and with no stop between them. A WCK stop is a reset, PDE, SRE, DSE or a frequency handshake.
- No command is allowed while ``dfi_reset_n`` is low, and none during a frequency or init
  handshake. An init handshake may run while ``dfi_reset_n`` is low or before any command has
  been sent since it rose, and a frequency handshake only in self-refresh.

The controller follows the device through a reset. While ``dfi_reset_n`` is low it treats
every bank as idle and WCK as stopped, so after the pin rises every access starts with an
ACT, and the first RD, WR, MWR or MRR (from traffic or from a command list) is preceded by a
CAS.

Refresh deadline
~~~~~~~~~~~~~~~~

A round is 16 per-bank refreshes, or 8 in pair mode (``REF_CTRL.PAIR``), and ``TREFIPB`` is the
per-bank interval, so one round covers ``TREFI = round * TREFIPB`` nCK. The device model keeps
a debt per bank: each bank gains one refresh every TREFI nCK of the current set point, scaled by
the device's refresh-rate code, and a REFPB covering the bank or a REFAB pays one. A bank's debt
may never exceed 8 and never fall below -8. A REFPB may refresh a bank only once per round, in
any order. The round ends when every bank has been refreshed in it. A REFAB refreshes every
bank and leaves the round as it is. The clock that accrues debt stops while the device is in
self-refresh or deep sleep, where the device refreshes itself, and the debt is carried over the
exit and over a frequency change. Accrual starts at the END entry of the init list.

The refresh-rate code is the value the device reports in MR4 bits 2:0. The device scales its
interval by the table in ``REF_RATE`` (4 bits per code, code *i* in bits ``4i+3:4i``): bits 1:0
give a shift, and bit 3 selects a longer interval (shift left) rather than a shorter one. The
controller uses the same table for the code it last read, so a test programs the table to match
the device it models.

The code may move at any time, but the device takes the rate of a new code only at the clock of
the next MRR of MR4, the read that returns it. Every MRR of MR4 counts, whether it comes from the
periodic reads or from a command list. This is how an LPDDR5 device reports its rate, with a
temperature margin that covers one read interval, and firmware must program ``MAINT_MR4`` within
the read interval of the device. A rate that followed the code at once could not be held within
the limits by any margin of the debt. For example, at set point 2 a pair round takes 392 nCK, and
a code that halves the interval just after a read would give each bank ten more refreshes than
the controller counts before a read 2,000 cycles later.

A new code keeps the share of the interval already run, so the next refresh falls due after the
rest of the interval at the new rate. A ``TIMING_LOAD`` that changes ``TREFIPB`` outside a switch
keeps that share in the same way. A switch to a set point with another ``TREFIPB`` starts a
new ``TREFI`` at its final SRX, and the part of the interval that had run before the switch
counts for nothing. The debt itself is carried in every case.

Controller refresh
~~~~~~~~~~~~~~~~~~

The controller keeps its own debt counter per channel in per-bank refreshes. It adds one every
``TREFIPB`` nCK (shifted by the table for the last MR4 code), subtracts one per REFPB and one
round per REFAB. The shifted interval is kept to an eighth of an nCK, so that its rate is exactly
the device's (a ``TREFIPB`` of 49 nCK halved is 24.5 nCK, not 24). It refreshes
opportunistically while the debt is positive. While banks are idle it also pulls refreshes in,
as long as the debt after the refresh, less the refreshes added since the last round boundary,
stays at or above minus ``REF_CTRL.PULLIN``. A REFAB is judged in the same way. The refreshes of
the round under way are left out because a switch to another ``TREFIPB`` drops them (see below),
so the debt is at or above minus ``PULLIN`` after such a switch too. For example, in pair mode
with ``PULLIN`` 40 an idle channel sends eight REFPBs after each round boundary, which bring its
debt to -40, and the debt rises to -33 before the next boundary.

A REFPB may go to any bank (or pair) that has not been refreshed in the current round. The
controller takes a closed bank without queued requests first, then any closed bank, then an open
bank without queued row hits, so a bank that a stream is using is refreshed last. Among the
closed banks without queued requests, the one refreshed last comes after the others. A REFAB in
the middle of a round does not end it, so the banks left still have their REFPB first and no
bank is more than one refresh ahead of another. An ordinary REFPB waits until its bank is closed
and idle. At ``REF_CTRL2.URGENT``, or at ``POSTPONE`` when ``URGENT`` lies above it, the
controller keeps one target among the banks left in the round (a closed one first), blocks new
activations to that bank alone, closes it and refreshes it. It uses REFAB when ``PB_EN`` is
clear, when the debt reaches the REFAB threshold (below), before self-refresh entry with the
debt at ``POSTPONE``, or while a global sequence waits for room (see below). Where a code of
``REF_RATE`` gives an interval shorter than ``TPBR2PBR``, per-bank refresh cannot keep up, and
firmware must set ``AB_THRESH`` from 1 to ``POSTPONE``. An ``AB_THRESH`` of 0 disables the REFAB
at a threshold.

A REFAB at the threshold must still wait for the precharge of the open banks and for a REFPB
that has just been sent, and the debt keeps growing meanwhile. So with any ``AB_THRESH`` other
than 0 the REFAB threshold is the lower of ``AB_THRESH`` and ``POSTPONE`` less a lead, and at
least 1. The lead is the longest wait of the REFAB in refresh intervals at the current rate,
rounded up. That wait is the largest of ``TRFCPB``, ``TRC``, ``TRAS + TRPAB`` and
``TCCDMW + TWRPRE + TRPAB``, plus 16 nCK. For example, at set point 2 with a ``REF_RATE`` entry
of four times the rate, the wait is 34 + 16 = 50 nCK, which is 5 intervals of 12.25 nCK, so with
``POSTPONE`` 44 the REFAB starts at a debt of 39 even when ``AB_THRESH`` is 43. At set point 0
and the nominal rate the wait is 148 nCK and the lead 1. The lead follows a new code within 3
cycles and a new timing set within 30. While refresh can run, the debt then stays at or below
``POSTPONE``.

A debt above ``POSTPONE`` sets ``INT_STATUS.REF_OVERFLOW`` while it lasts. The debt is kept and
not clipped (up to 1,023), so every interval that passed while refresh could not run, for
example during a long PHY update, is paid back afterwards. An MR4 code above
``REF_CTRL2.ALARM_CODE`` sets ``INT_STATUS.MR4_ALARM``.

A write to ``REF_CTRL`` applies to the refreshes chosen after it. A REFPB that was chosen before
it still goes out, at most four cycles after the new value is in force, and ends at or above
minus the old ``PULLIN``. A write that lowers ``PULLIN`` below the debt can therefore be followed
by one more REFPB, after which nothing is pulled in until the debt is back at the new limit.

The controller takes the code of every MRR of MR4 from the cycle after its data is in, and it
changes its interval as the device does. At a new code it keeps the share already run. At a new
``TREFIPB`` loaded by a switch it starts a new interval and takes back the refreshes it has
added since the last round boundary (at most 15, or 7 in pair mode), which the device has not
counted yet.

At a new ``TREFIPB`` loaded by ``TIMING_LOAD`` it keeps the refreshes of the round so far and
scales the rest of the running interval by the new ``TREFIPB`` over the old one, rounded up to an
eighth of an nCK. The product and quotient take 41 cycles. In that time the interval runs on
from the old remainder at the new length, and the difference is then added in one cycle. A
refresh that fell due early or late in those cycles is made up at most one per cycle, so the
count is within one refresh of the device's for the 41 cycles and a few after, and equal to it
from then on. A new code that arrives meanwhile is taken when the correction is added. Two
``TIMING_LOAD`` commands that change ``TREFIPB`` must land at least 45 cycles apart.

Between an MRR of MR4 and the cycle in which its code is taken, about ``RLPH / 2 + 4`` cycles,
the controller still counts at the old rate. No refresh is sent in that time, because the read
holds the channel, and the count is at most one refresh off the device's. Once the code is
taken, the controller moves the running interval by what those cycles are worth at the new rate,
so from then on its count and its round boundary are those of a rate taken at the clock of the
MRR. ``POSTPONE`` and ``PULLIN`` must each leave one round to the device's limit of 8 (at most
112, or 56 in pair mode). That round covers this refresh, the spread of the refreshes over the
banks and the part of a ``TREFI`` that has run.

A global sequence waits until the debt plus ``REF_CTRL2.SEQ_DEBT`` is at most ``POSTPONE``, so
refresh must be able to bring the debt that low. With ``PB_EN`` set it catches up to minus
``PULLIN``, and with ``PB_EN`` clear it stops below ``URGENT``. While ``REF_CTRL.EN`` is set, a
write to ``REF_CTRL`` or ``REF_CTRL2`` is therefore refused when, with the other register as it
is held, ``SEQ_DEBT`` is above ``POSTPONE + PULLIN``, or ``PB_EN`` is clear and
``URGENT + SEQ_DEBT`` is above ``POSTPONE``. A refused write completes with OKAY, changes nothing
and sets ``INT_STATUS.CFG_ERR``. With ``EN`` clear every value is taken, so firmware programs
``REF_CTRL2`` before it sets ``EN``. For example, ``POSTPONE`` 96, ``URGENT`` 88 and ``SEQ_DEBT``
16 are taken with ``PB_EN`` set and refused with it clear.

A PHY update, periodic maintenance other than an MR4 read (see below) or power transition waits
for the same room. While one of them waits, refresh treats its target bank as urgent until the
sum is at most ``POSTPONE``, which takes at most ``SEQ_DEBT`` refreshes plus those that fall due
meanwhile.

While any of these requests, or a global sequence, is more than two refreshes short of its room,
the controller catches up with REFAB, which pays a whole round in one ``TRFCAB``, as long as the
debt after it stays at or above minus ``PULLIN``. The last one or two refreshes go as REFPB,
which end sooner. Traffic is stopped for a global sequence, and for the other requests each
REFAB closes the open banks first. For example, at set point 0 in pair mode with MR4 code 3, a
REFPB every ``TPBR2PBR`` (85 nCK) gains only about a quarter of a refresh on the interval
(114.5 nCK), while a REFAB gains almost six in 263 nCK. Where REFPBs cannot follow the rate at
all, only the REFAB brings the debt down to the room. At set point 2 with a ``REF_RATE`` entry of
four times the rate, a refresh falls due every 12.25 nCK and a REFPB can go every 18 nCK, so
the REFAB that starts at 39 (see above) would leave the debt at 31 or more, short of the room at
30 that ``POSTPONE`` 44 and ``SEQ_DEBT`` 14 leave.

An MRR of MR4 from the periodic reads does not wait for room. It is granted as soon as the
channel runs traffic and no global sequence is pending, whatever the debt, and it holds the
channel only for the read and its data, far less than a round. Until the read the controller
counts at the code it read last, and after the END that starts a channel the device refreshes at
its own code from the first cycle. A read that waited for room could leave the two counts apart
for a round or more. For example, at set point 2 in pair mode with code 0 at twice the interval,
``POSTPONE`` 51 and ``SEQ_DEBT`` 73, the room lies at -22, and a device at a quarter of the
interval passes ``POSTPONE`` before a pulled-in debt gets there. Where REFPBs cannot follow the
rate, the room can also take thousands of cycles to reach, and the read would miss its interval.

A REFAB of a command list pays a round like any other, and it may take the debt below minus
``PULLIN``. It is sent on a channel only when the debt left after it is at least seven rounds below
zero (-112, or -56 in pair mode), and otherwise waits until the debt has grown enough. The round
short of the device's limit covers the spread of the refreshes over the banks and the phase of
the controller's interval against the device's, so every bank stays at or above -8 whatever the
list holds. For example, from a debt of 2 a list sends seven REFABs without waiting for room, and
an eighth waits until the debt is back at -96, about one ``TREFI`` later. The controller's own
refresh resumes once the debt is above minus ``PULLIN`` again. While ``REF_CTRL.EN`` is clear, and
during the init list, no debt is kept and list REFABs do not wait.

Read and write batches
~~~~~~~~~~~~~~~~~~~~~~

Each channel serves reads and writes in batches, because every change of direction costs the
write-to-read or read-to-write gap on the data bus. The watermarks count write entries. A write
batch starts when the write queue holds ``SCHED_WM.WR_HI`` entries, when reads are empty or
blocked and writes are pending, when a write is flagged for flush, or during a drain. It runs
until the write count falls to ``WR_LO``. A read batch then runs until the write count reaches
``WR_HI`` again. A display-critical read or a promoted entry may cut a batch short once it has
sent at least ``WR_BATCH`` (or ``RD_BATCH``) column commands, at least one of its own direction.
While such a read waits, a flush starts a write batch only once the read batch has reached that
minimum.

A display-critical read also ends a write batch before its minimum in two cases. The batch
ends at once when every write left misses a row that a critical read hits (none hits an open
row and every bank they want is open at such a row), promoted writes included, because none of
them can go before the read. Once the batch has sent a write, it also ends after it has run
4 × ``WR_BATCH`` cycles while a critical read waits, because a batch of row misses can take
several hundred cycles for its minimum. In a read batch, a critical read whose row is open
holds the batch against ``WR_HI`` and a flush until its column has gone, since the writes
could close that row first. A promoted write still ends such a read batch after ``RD_BATCH``
reads, and after at least one.

A row that a queue opens for a promoted or critical entry stays open until two column commands
of that queue have gone to it, and only an urgent refresh closes it earlier. A bank that a queue
closes for such an entry is kept for that queue from the PREpb to its ACT, and the other queue
opens no row in it meanwhile. A batch therefore ends at once when some of its entries miss a row
or bank kept for the other direction and none of the others can go, and once its minimum is
done when a promoted or critical entry waits for such a row. A batch that keeps such a row or
bank of its own ends only once the row has had those columns or its direction runs empty, and
meanwhile opens and closes no rows outside the banks it keeps. A critical read still ends a
write batch as described above, and a row that a critical read hits does not keep a read batch
going. A promoted or critical miss closes its bank's row after four entries have sent their
last column to that bank while it waited, even when promoted entries still hit the row, and the
oldest promoted entry of a queue closes it against promoted hits at once, so younger hits
cannot hold it back.

Once the first column command of an access has been sent, its second is sent as soon as the
device timing allows the column with its auto-precharge, ahead of every other column command of
either direction, and the direction never changes between the two. The second waits ``TCCDL``
after the first and ``TCCDS`` after a column of another bank group sent between them. When it is
an MWR, it also waits ``TCCDMW`` after the last MWR to its bank, which may belong to another
access and may have been sent before the first column. When it carries the auto-precharge, it
waits until that precharge meets ``TRAS``. An ACT1 or ACT2 that wants the same phase still goes
first, so the second column can come a few nCK after these spacings. It goes at the latest in
cycle ``c + ceil(t / 2) + 2``, taking the largest value over its spacings, where *c* is the cycle
of the command that starts a spacing of *t* nCK. For example, take a WR to bank 15 in cycle
*n*, phase 0, an MWR to bank 1 in cycle *n* + 1, phase 0, and an ACT1 to bank 0 in cycle *n* + 2,
phase 0, with ``TCCDL`` of 4 and ``TCCDS`` of 2. The second WR of the access is legal from cycle
*n* + 2, phase 0, and goes in cycle *n* + 3, phase 1, after the ACT1 and its ACT2. It is 3 nCK
late and within the bound of cycle *n* + 4.

A write batch also ends early, once it has sent ``WR_BATCH`` column commands, when none of its
writes can be activated or hit (none is queued for a closed bank that is ready for an ACT, and
none hits an open row), no write is flagged for flush and at least
``SCHED_WM2.EARLY_READS`` reads are queued. ``WR_HI`` then starts no write batch until
``SCHED_WM2.REARM_READS`` reads have been sent (their last column command), so the direction
cannot flip every cycle. Reads running empty, a flush and a promoted write still start a write
batch in that time. ``EARLY_READS`` of 0 disables the early end.

For mixed traffic at set point 0 we recommend ``WR_HI`` 30 and ``WR_LO`` 16 entries of 32. A
write batch only keeps its activations going while about 16 writes are queued, because with
fewer most of them find their bank still busy (within tRC or another row's writes), and the
activation stream that paces scattered 64-byte traffic stops. A batch of 14 entries is up to
28 column commands, 56 nCK of data against about 40 nCK of turnaround. The performance tests
use the recommended values.

Power
-----

After ``PWR_PD_IDLE`` cycles with empty queues the channel enters power-down (PDE) and after
``PWR_SR_IDLE`` cycles self-refresh (REFAB if needed, PREAB, SRE). The idle count only looks at
the read and write queues and admission, so refresh commands, periodic maintenance and global
sequences do not restart it. They only delay the entry while they run. Refresh is due when the
debt is at ``URGENT``, at ``POSTPONE`` or at the REFAB threshold (see Controller refresh).
Power-down is not entered while refresh is due. Self-refresh entry does not wait for due refresh,
only for the refresh room of a power transition. With ``CLK_STOP_EN`` the device clock is stopped in either state. ``CTRL.DEEP_SLEEP`` moves a channel
in self-refresh to deep sleep with the PHY low-power handshake. ``CTRL.SR_REQ`` puts an idle
channel into self-refresh without waiting for ``PWR_SR_IDLE``, and traffic still wakes it. A
request waiting at admission or in a queue, due refresh, due maintenance or a global sequence
wakes the channel, and once a request waits no clock stop or deep-sleep entry starts.
``STATUS.CHn_POWER`` shows the state (0 active, 1 power-down, 2 self-refresh,
3 self-refresh with clock stop, 4 deep sleep).

Each state has a wake latency in controller cycles, saturated at 4095:

=============================  ==============================================
State                          Wake latency (cycles)
=============================  ==============================================
active                         0
power-down                     ceil(TXP / 2)
power-down, clock stopped      ceil(TXP / 2) + 4
self-refresh                   ceil(TXSR / 2)
self-refresh, clock stopped    ceil(TXSR / 2) + 4
deep sleep                     ceil(TXSR / 2) + ceil(TXDSM / 2) + 4
=============================  ==============================================

A state whose wake latency exceeds ``PWR_CTRL.DISP_TOLERANCE`` is not entered while a display
port is enabled. The same latency is what a display read gains toward ``CRIT_AGE`` while its
channel sleeps (see QoS). For example, with ``TXSR`` of 270 nCK a display read that arrives at a
channel in self-refresh is critical 135 cycles earlier than it would be at an active channel.

A read arrives at its channel five cycles after its AR handshake, and a write one cycle after
the handshake of the W beat that ends its line, when its port has no older request to present,
and later otherwise. A port takes no W beat before the handshake of its AW, so W beats offered
first wait with WREADY low. A request counts as waiting from its arrival on. It aborts a
low-power entry when it arrives at least four cycles before the PDE or SRE is sent, and
otherwise the entry completes. An aborted entry has sent only PREAB, and REFAB on the way into
self-refresh, and the channel goes straight back to traffic. After a completed entry the channel
exits at these clocks. PDX goes ``TCKE`` nCK after the PDE, in whichever phase that clock falls,
when the first waiting request arrived two or more cycles before the PDE, and otherwise at the
later of that clock and phase 0 of the fourth cycle after the request arrived. SRX goes at the
later of phase 0 of cycle ``ceil(TSR / 2) + 4`` after the SRE (24 nCK at a ``TSR`` of 15 nCK)
and phase 0 of the fourth cycle after the first waiting request arrived. In the same way, a DSE
that waits for ``TXDSM`` after a DSX (``DEEP_SLEEP`` cleared and set again) goes ``TXDSM`` nCK
after the DSX.

Frequency change
----------------

Writing ``CTRL.FREQ_REQ`` with ``FREQ_TARGET`` starts a switch. The controller stops issuing
new commands on both channels (queued requests stay queued, and admission goes on) and waits for
data in flight. A channel whose refresh debt plus ``REF_CTRL2.SEQ_DEBT`` is above ``POSTPONE``
is precharged (PREAB) at once and refreshes until the sum is at most ``POSTPONE``. Refresh then
stops on that channel while it waits for the other one. A channel with the debt at ``URGENT``
owes ``URGENT + SEQ_DEBT - POSTPONE`` refreshes before the switch, plus those that fall due while
it catches up, and pays them with REFAB down to the last two (see Controller refresh). The switch then precharges all banks, enters self-refresh (unless already there),
runs the target's MR list (``LIST_SPn``), performs the PHY frequency handshake, loads timing bank
``FREQ_TARGET`` into the active set, exits self-refresh, waits ``TXSR``, sends CAS and resumes.
``STATUS.CUR_SETPOINT`` changes and ``INT_STATUS.FREQ_DONE`` is set. The requirement is at most
1,200 cycles, counted from the APB access that writes ``FREQ_REQ`` to the first command on each
channel after ``dfi_init_start`` falls, less the cycles from the rise of ``dfi_init_start`` to
the rise of ``dfi_init_complete`` (the later of the two channels where they differ). A channel
in deep sleep adds its exit time (``TXDSM`` after the DSX) to that figure, because the device
cannot take a command before it. A channel with queued requests is never in deep sleep, so the
figure with full queues is not affected.

The refresh debt is carried across the switch. It does not grow in self-refresh, so a switch
requested with the debt at ``POSTPONE`` and the write queue above ``SCHED_WM.WR_HI`` still pays
the debt down to the limit above before SRE, and starts the new set point with that debt.

Timing across a switch
~~~~~~~~~~~~~~~~~~~~~~

The device changes its clock during the frequency handshake, so a spacing of the device timing
table that starts before the handshake and ends after it runs partly at each clock. It is met
when the time between its two commands is at least the smaller of its value times tCK at the old
set point and its value times tCK at the new one. Both values are rounded up from the same
device time, so either product covers it. For this check each controller cycle lasts two tCK of
the set point in force, which is the old one until ``dfi_init_start`` rises and the new one from
the cycle in which it falls. The cycles in between count at the shorter tCK of the two.

The controller meets this with one rule. A spacing whose old value has passed when
``dfi_init_start`` rises was met at the old clock and holds nothing after the switch. For a
spacing still running then, the second command waits until the larger of the two values has
passed, counted at two nCK per cycle from the first command, handshake included. Every cycle
lasts at least two tCK of the faster set point, so the spacing then lasts at least its value at
that set point. We chose the larger value rather than carrying the remaining time over in new
nCK because it needs no division, and it costs at most the difference of the two values once per
switch.

The timing engine counts every spacing with the value of the set in force at its first command,
which gives the old value. The final SRX of the switch is held until the new value of each
spacing that ends at any command and was still running when the handshake began has passed since
the last command that starts it: ``TRFCAB``, ``TXSR``, ``TXDSM``, ``TSR``, ``TMRD``, ``TMRR``,
``TMPC``, ``TZQLAT`` and ``TXP``. A ZQ latch waits ``TZQCAL`` of the set in force at the latch
from its ZQ start, so it gets the larger value the same way. Every other spacing of the table
ends at a command that comes at least ``TXSR`` of the new set after the SRX, and ``TXSR`` is
longer than each of them in any set (tXSR is tRFCab plus 7.5 ns), so they need no hold of their
own.

For example, in a switch from set point 2 to 0, an MRW sent one cycle (2 nCK) before
``dfi_init_start`` rises has not met ``TMRD`` of set point 2 (5 nCK), so the final SRX waits
``TMRD`` of set point 0 (14 nCK) from it. A switch requested 37 cycles after a DSX at set point
2 sends its SRE no earlier than ``TXDSM`` of set point 2 (600 nCK) after the DSX, so that
spacing has passed before the handshake and ``TXDSM`` of set point 0 (2,812 nCK) does not hold
the SRX. The same holds for a REFAB, SRX or DSX before the SRE of the switch, because the SRE
waits out their old values. Any command after an SRX waits at least ``TXSR`` of the set point in
force.

Channel states, refusals and timeouts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel in power-down is woken for the switch, and a stopped clock is restarted. A channel in
self-refresh or deep sleep is taken over in self-refresh (deep sleep is left with DSX first), so
the switch sends no PREAB or SRE to it.

A FREQ_REQ is refused when its target is 3, when a switch is pending or running, when an init or
retraining list runs, when ``STATUS.CH_INIT_DONE`` is not ``2'b11``, or while a channel is held
by a low ``dfi_reset_n`` or an MRR timeout. A refused request starts nothing, sets
``INT_STATUS.FREQ_ERR`` and leaves ``CUR_SETPOINT`` and ``FREQ_BUSY`` as they were.

Other requests that meet a running switch wait for it:

==============================  ==========================================================
Request                         Outcome
==============================  ==========================================================
CTRL.RETRAIN_REQ, oscillator    runs after the switch has ended
drift retraining
periodic ZQ, MR4, oscillator    runs after the switch has ended, at most one of each kind
                                is kept
``dfi_phyupd_req``              acknowledged after the switch has released the channel
==============================  ==========================================================

If the PHY frequency handshake does not complete within ``PHY_TIMEOUT`` cycles, the switch is
aborted with both channels left in self-refresh. ``STATUS.CH_BLOCKED`` and
``INT_STATUS.PHY_TIMEOUT`` are set, ``FREQ_BUSY`` falls and ``CUR_SETPOINT`` keeps the old set
point. Software recovers with a controller reset and the init list.

Registers
---------

All registers are 32 bits. Undefined bits read zero. Reset values are zero unless stated.

=================  =====  ====  ===========================================================
Register           Addr   Acc   Fields
=================  =====  ====  ===========================================================
ID                 0x000  RO    0x50444D43
CTRL               0x004  RW    INIT_START[0] (W1, runs LIST_INIT), TIMING_LOAD[1] (W1,
                                copies TBANK LOAD_SEL to the active set once both channels
                                are idle), LOAD_SEL[3:2], FREQ_REQ[4] (W1), FREQ_TARGET[6:5],
                                RETRAIN_REQ[7] (W1, runs LIST_RETRAIN), DEEP_SLEEP[8],
                                SR_REQ[9] (self-refresh on request). W1 bits read back 0.
STATUS             0x008  RO    CH_INIT_DONE[1:0], CUR_SETPOINT[3:2], LIST_BUSY[4],
                                FREQ_BUSY[5], LOAD_PENDING[6], CH_BLOCKED[7],
                                CH0_POWER[11:8], CH1_POWER[15:12]
INT_STATUS         0x00C  W1C   LIST_DONE[0], LIST_ERR[1], FREQ_DONE[2], PHY_TIMEOUT[3],
                                REF_OVERFLOW[5:4], MR4_ALARM[7:6], OSC_DRIFT[9:8],
                                RETRAIN_DONE[10], FREQ_ERR[11], MRR_TIMEOUT[12],
                                CFG_ERR[13]
INT_ENABLE         0x010  RW    MASK[13:0], one bit per INT_STATUS bit
MRR_DATA0, 1       0x014  RO    DATA[7:0], MA[15:8], VALID[31]: last MRR of channel 0, 1
LIST_STATUS        0x01C  RO    PC[5:0], the ``CMD_LIST`` index (0 to 63) of the last entry
                                run, ERR_CODE[11:8] (1 illegal
                                type, 2 illegal opcode, 3 handshake timeout, 4 list ended
                                with dfi_reset_n low, 5 MRR timeout)
MAP_CTRL           0x020  RW    CH_BIT[3:0], reset 2
MAP_BG_HASH0, 1    0x024  RW    MASK[17:0], row bits folded into bank-group bit 0, 1
MAP_BA_HASH0, 1    0x02C  RW    MASK[17:0], row bits folded into bank bit 0, 1
MAP_CAPACITY       0x034  RW    MIB[14:0], reset 16384
QOS_URGENCY        0x040  RW    THR1[3:0], THR2[7:4], THR3[11:8], reset 4, 8, 12
QOS_DISPLAY        0x044  RW    PORTS[3:0], CRIT_AGE[15:4]
QOS_REG0..3        0x048  RW    LIMIT[11:0], RATE[23:16], EN[31]
QOS_ADMIT_AGE      0x058  RW    AGE[11:0], reset 256
SCHED_WM           0x060  RW    WR_HI[5:0], WR_LO[13:8] in write entries, RD_BATCH[21:16],
                                WR_BATCH[29:24] in column commands, reset 24, 8, 16, 16
SCHED_AGE          0x064  RW    CAP[15:0], LEAD[31:16], reset 10500, 9500
SCHED_PAGE         0x068  RW    POLICY[1:0] (0 open, 1 closed, 2 adaptive), ADAPT_MIN[15:8],
                                ADAPT_MAX[23:16], ADAPT_STEP[27:24]
SCHED_WM2          0x06C  RW    EARLY_READS[5:0], queued reads that let a write batch end
                                early, 0 disables, REARM_READS[13:8], reads sent before
                                ``WR_HI`` starts a write batch again, reset 8, 16
REF_CTRL           0x070  RW    EN[0], PB_EN[1], PAIR[2], POSTPONE[15:8], PULLIN[23:16],
                                AB_THRESH[31:24]
REF_CTRL2          0x074  RW    URGENT[7:0], ALARM_CODE[10:8], SEQ_DEBT[23:16]
REF_RATE           0x078  RW    TABLE[31:0], 4 bits per MR4 code
PWR_PD_IDLE        0x080  RW    CYCLES[15:0], 0 disables power-down
PWR_SR_IDLE        0x084  RW    CYCLES[23:0], 0 disables self-refresh
PWR_CTRL           0x088  RW    CLK_STOP_EN[0], DISP_TOLERANCE[27:16]
MAINT_ZQ           0x090  RW    INTERVAL[23:0] cycles, 0 disables
MAINT_MR4          0x094  RW    INTERVAL[23:0]
MAINT_OSC          0x098  RW    INTERVAL[23:0]
MAINT_OSC_CTRL     0x09C  RW    THRESH[15:0], RETRAIN_EN[16]
LIST_INIT          0x0A0  RW    START[5:0], LEN[14:8]
LIST_SP0..2        0x0A4  RW    START[5:0], LEN[14:8] of each set point's MR list
LIST_RETRAIN       0x0B0  RW    START[5:0], LEN[14:8]
PHY_TIMEOUT        0x0B4  RW    CYCLES[23:0]
MAINT_MRR          0x0B8  RW    CYCLES[15:0], MRR data limit, 0 disables
SCHED_DROP         0x0C0  RO    CH0[15:0], CH1[31:16], commands of that channel that the
                                scheduler granted and then dropped at issue instead of
                                sending, counted from the controller reset and saturating
                                at 0xFFFF
TBANK0..2          0x100  RW    timing set n at 0x100 + 0x40 * n, eleven words
TACTIVE            0x1C0  RO    the active timing set, same layout
CMD_LIST           0x200  RW    64 entries of 32 bits
=================  =====  ====  ===========================================================

The generated register header of the software folder and ``pdc_regmap.vh`` give every offset
and field position.

Timing set
~~~~~~~~~~

=====  ================================================================================
Word   Fields (8 bits unless a range is given)
=====  ================================================================================
T0     TRCD[7:0], TRPPB[15:8], TRPAB[23:16], TRAS[31:24]
T1     TRC, TRRD, TFAW, TAAD
T2     TCCDS, TCCDL, TCCDMW, TRTP
T3     TWTRS, TWTRL, TRTW, TWRPRE
T4     RLPH, WLPH, TPBR2PBR, TPBR2ACT
T5     TRFCPB[15:0], TRFCAB[31:16]
T6     TMRW, TMRD, TMRR, TMPC
T7     TWCKS, TXP, TCKE, TSR
T8     TXSR[15:0], TXDSM[31:16]
T9     TREFIPB[15:0], TZQLAT[23:16]
T10    TZQCAL[15:0], TOSCRUN[31:16]
=====  ================================================================================

Fields that span data, such as write-to-read, include the latencies, because every spacing is
measured between the two command clocks. ``TCCDS`` and ``TCCDL`` are at least 2, because a
granule holds the data bus for two phases. The active set is loaded from bank ``FREQ_TARGET`` at
a switch, or from ``LOAD_SEL`` by ``TIMING_LOAD``, and set point 0's bank is loaded by INIT_START
before the list runs. A spacing that runs when ``TIMING_LOAD`` copies a new set keeps the value
it started with. The auto-precharge of a column command is part of that command's spacing, so its
``TRTP`` or ``TWRPRE`` and the ``TRPPB`` that follows it take the set in force when the RD, WR or
MWR was sent. ``TXSR`` and ``TXDSM`` are the exceptions. A ``TIMING_LOAD`` that lands within
``TXSR`` of an SRX, or within ``TXDSM`` of a DSX, holds traffic, refresh and sequences until that
spacing of the newly loaded set has passed since the SRX or DSX.

Command list
~~~~~~~~~~~~

=========  ===========  ==================================================================
TYPE       Name         Fields and action
[31:28]
=========  ===========  ==================================================================
0          END          Ends the list. At the end of LIST_INIT both channels become
                        initialized, refresh starts and LIST_DONE is set.
1          CMD          OP[27:23] device opcode, CH[22:21] channel mask, BANK[19:16],
                        MA[15:8], DATA[7:0]. Allowed opcodes: PREAB, REFAB, MRW1 (sent as
                        MRW1 and MRW2), MRR, MPC, CAS, SRE, SRX. Each command passes the
                        timing engine and waits for its spacing.
2          WAIT         WAIT[23:0] cycles.
3          PHY_INIT     FREQ[1:0]: the init_start and init_complete handshake.
4          TRAIN        The ctrlupd handshake.
5          RESET_PIN    VALUE[0] onto dfi_reset_n.
6 to 15    illegal      The list stops, LIST_ERR is set, LIST_STATUS gives the PC and
                        code 1.
=========  ===========  ==================================================================

An MRR result of a list goes to ``MRR_DATAn`` of its channel. The periodic MR4 and oscillator
reads do not change ``MRR_DATAn``. A handshake timeout in a list or in a switch, and an
illegal entry in a set point's MR list, leave both channels blocked (in self-refresh during a
switch) until the next controller reset. A handshake timeout in any list sets ``LIST_ERR`` with
code 3 as well as ``PHY_TIMEOUT``, and in a set point's MR list it also ends the switch without
the frequency handshake. A CMD with an opcode not in the allowed list stops the list with code 2.
An illegal entry (code 1 or 2) in the init or retraining list releases both channels. After the
init list they are left uninitialized, and after a retraining list traffic goes on, unless the list
had pulsed the reset pin (see below).
A REFAB waits on each channel of its mask for refresh room, as given in "Controller refresh", so
a list may hold any number of them. A list also stops after LEN entries without an END, which counts as its END (at the end of
LIST_INIT the channels become initialized), and an END ends any list early. INIT_START or
RETRAIN_REQ written while another global sequence runs waits until that sequence has ended. While the init list runs,
neither channel accepts traffic into its queues.

An init or retraining list that ends (by END or by LEN) with ``dfi_reset_n`` low is a list
error. ``INT_STATUS.LIST_ERR`` is set instead of ``LIST_DONE`` or ``RETRAIN_DONE``,
``LIST_STATUS.ERR_CODE`` reads 4, and no traffic or refresh reaches either channel until a later
list raises the pin and ends cleanly. ``STATUS.CH_INIT_DONE`` still reads ``2'b11`` after an
init list that ended this way.

A reset pulse in any list leaves the device uninitialized, also when the list put it in
self-refresh first. Traffic and refresh stay off both channels from the fall of the pin until
the END of the list that raised it again, and the refresh debt restarts at zero from that END.
The power manager leaves a low-power state of a device under the pin without PDX or SRX, and a
switch whose MR list pulses the pin sends no final SRX to it.

Periodic maintenance
~~~~~~~~~~~~~~~~~~~~

Each channel runs ZQ calibration (``MAINT_ZQ``), MR4 reads (``MAINT_MR4``) and oscillator
readouts (``MAINT_OSC``) on their own intervals, counted from the end of the init list. A
readout starts the oscillator, waits ``TOSCRUN``, stops it and reads MR35 and MR36.

With ``MAINT_MR4`` not 0, a channel also reads MR4 as soon as it starts to run, which is at the
END of the init list and at the END of a list that raised the reset pin again. Refresh restarts
from zero at that END and the device refreshes at its own code from there, while the controller
would otherwise count at the code it read last (code 0 after a controller reset) for a whole
interval. The read is requested right after the END and goes out as soon as the channel is
granted, so the code is in within the time given in "Controller refresh" for any MRR of MR4,
and the count is at most one refresh off the device's. The next reads follow every
``MAINT_MR4`` cycles from the END of the init list. For example, with ``MAINT_MR4`` at 1500 a
channel reads MR4 right after the END and then about 1500, 3000 and 4500 cycles after it.

We read MR4 through the periodic engine rather than adding an MRR to the list, so the list runs
as firmware wrote it, its entry count and ``MRR_DATAn`` are unchanged, and a list that already
holds an MRR of MR4 still works as before. The cost is the few cycles at the old code between
the END and the data, which the refresh margin already covers. A retraining list that does not
pulse the pin gives no extra read, because the channel keeps running through it.

The drift baseline of a channel is the first readout whose run starts after the end of the last
init or retraining list. Every later periodic readout is compared with that baseline, and
none of them moves it. A run that a list interrupts is neither the baseline nor compared. When a
readout differs from the baseline by more than ``MAINT_OSC_CTRL.THRESH``,
``INT_STATUS.OSC_DRIFT`` of that channel is set, and with ``RETRAIN_EN`` the retraining list is
run. For example, with a threshold of 100 and readouts of 4096, 4156 and 4216, the third
readout is flagged although it is only 60 away from the second. Drift found before a retraining
run starts is served by that run, and drift found while it runs starts one more run after it.

MRR timeout
~~~~~~~~~~~

``MAINT_MRR.CYCLES`` bounds the wait for MRR data, counted in controller cycles from the issue of
the MRR (0 turns the limit off). It covers MRRs of a list (init, retraining or a set point's MR
list) and the periodic MR4 and oscillator reads. When the data has not returned in time, the
sequence ends, ``INT_STATUS.MRR_TIMEOUT`` and ``STATUS.CH_BLOCKED`` are set, and the channel is
held (both channels for a list) until the next controller reset, because a late MRR burst could
otherwise be taken for port read data. A list MRR timeout also sets ``LIST_STATUS.ERR_CODE`` to
5, without ``LIST_ERR``. In a switch's MR list it also ends the switch, with both channels left
in self-refresh, but sets neither ``LIST_ERR`` nor ``PHY_TIMEOUT``. Recovery is a controller reset
and the init list.

Read data is matched to its request in issue order, so no port read may be issued between an MRR
and its data. A periodic MR4 or oscillator read keeps the channel from its first MRR until the
data of its last MRR has returned or the timeout has passed. A list MRR needs no extra rule
because the list owns both channels for its whole run. A lost MRR therefore never shifts port
read data, and every port read issued before the MRR returns its own data. The cost is one read
latency of traffic per MR4 or oscillator readout. With ``MAINT_MRR.CYCLES`` at 0 a lost periodic
MRR holds its channel for good.
