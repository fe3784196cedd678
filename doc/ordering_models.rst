Same-address ordering models
============================

We check the same-address ordering protocol with two Murphi models. The
message model follows the requests of two ports through admission, the
queues, the device and the responses, one event at a time. The pipeline model follows one channel clock by clock, with
the admission lookup in s1, the queue write in s2, the scheduler, and the
write buffer with its fetch, forward copy and free. ``make model`` builds and
runs both with rumur. ``make -C model faults`` runs them again with one rule
switched off at a time and fails unless every run ends in a counterexample.

Abstraction
-----------

Both models use one channel and one address. A granule is two byte halves. A
full write covers both halves and a partial write covers the lower half only.
Each write carries its own value (its number in admission order), so a stale,
lost or repeated write shows up as a wrong value. The models keep an image of
memory that is updated in admission order, and a read takes its expected value
from that image when it is admitted. Its data must match exactly, whether it
comes from the device or from a forward.

The scheduler may pick any ready entry, or none, in every step. This covers
every issue order that the dependencies allow, urgency and aging included.
Read and write modes, the flush flag and device timing are not modelled.

Message model
-------------

Port 0 sends two write bursts and two read bursts, and port 1 sends one of
each. Every burst is one granule, and any write burst may instead be a decode
error burst with no granule. Port 0 uses two read IDs. The queues hold two
reads and two writes. AW acceptance and write admission are separate steps,
so an error burst can queue behind a good burst that waits for a free write
entry. A read is admitted in the step that accepts its AR, because nothing
else is ordered against AR.

The model checks the following:

* every read returns the admission-order image,
* B is sent only after admission and in AW order per port,
* R is sent in AR order per ID,
* device memory equals the image whenever no write to that address is queued, so every write reaches the device once and in admission order,
* every dependency points to a queued request,
* no state with work pending is stuck, and from every state all requests can complete.

Pipeline model
--------------

One rule firing is one clock. Its parameters choose the read and the write
offered to admission, the entry that issues, and the use of the write-buffer
read port (a PHY fetch, a forward copy, or nothing). The tables are the read
queue, the write queue with one dependency bit per read entry and one write
index, the write buffer with its fetched flag, and the pending forwards. A
granule between lookup and queue write keeps its allocated entry in a pipeline
state, which stands for the s2 register. The queues have two entries each,
and a run admits four reads and four writes, so every entry is reused.

The model checks data and write order as the message model does. It has no
ports, so B and R order are left to the message model. It also checks the
following:

* every dependency points to a live entry of the same address that is older than its owner,
* the oldest queued entry can always issue,
* no two consecutive cycles pass with entries queued and none of them ready,
* counts of admitted, answered and written requests agree, so nothing is lost or duplicated,
* from every state all admitted requests can complete.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Time on 2 threads
   * - Message
     - 2 ports, 1 address, 3 writes, 3 reads, 2 read and 2 write entries
     - 258,900
     - 1,086,075
     - about 20 s
   * - Pipeline
     - 1 address, 4 reads, 4 writes, 2 read and 2 write entries
     - 98,834
     - 658,505
     - about 30 s

Larger runs passed once but take longer than the five minutes allowed for
``make model``, so they are not part of it. Their times are rough, because
they shared the machine with each other.

.. list-table::
   :header-rows: 1

   * - Model
     - Change
     - States
     - Time on 2 threads
   * - Message
     - Two addresses
     - 5,532,606
     - about 12 min
   * - Message
     - Two writes on port 1
     - 1,943,996
     - about 7 min
   * - Pipeline
     - Two addresses, 2 reads, 3 writes
     - 116,781
     - about 2.5 min

Decisions
---------

The rules left the following open. We decided them as below, and the models
check the protocol with these decisions.

* The admission cycle of a granule is its s1 lookup cycle. Once the last granule of a burst has passed s1, its B may be sent, because any read accepted after the B reaches s1 in a later cycle and finds the write in the queue or in flight.
* A write also compares with the read admitted in the same cycle. If that read enters the read queue, the write takes a dependency bit on the read's new entry. The hazard table names only queue entries and granules of earlier cycles, and without this rule the write can issue before the read (see "Compare with the read of the same cycle" below).
* A write depends on the youngest older matching write only, so each write entry holds one write index. The older writes are already chained behind each other.
* The lookup compares with unissued entries and in-flight granules only. A write that has issued but is not yet fetched is not compared, because the device orders a later read behind it.
* A dependency found in s1 in cycle t is masked with the issue vectors of cycles t and t+1, and the entry is written at the end of t+1. From t+2 on, the queue clears it like any other.
* A read entry is freed when its RD issues, and its data returns by tag. The entry can take a new read from the next cycle, so a stale dependency bit on it points to a different read.
* A forward from an in-flight write copies no earlier than the cycle after that write's queue write, when its data is in the buffer.
* A read is admitted only while a read entry is free, even when it will forward, so the admission stall does not depend on the lookup result.
* A write entry, which is also its write-buffer entry, is freed at the end of the cycle in which its fetch or its last forward copy completes. It can be allocated again from the next cycle.
* The device takes write data at WR issue. The fetch can follow in any later cycle, and a forward copy can wait any number of cycles because the read-data-buffer write port serves device data first. This wait is what makes the hold rule necessary.
* A read that forwards is answered at once, so it can be ready before an older read of the same ID that waits for a partial write. Its R then waits for the older one. This never deadlocked with the queue sizes above.

The flush flag does not change ordering. It only shortens the wait of a read
behind a partial write while the scheduler stays in read mode, so it belongs
to the scheduler tests.

The pipeline model also shows that the oldest queued entry always has its
dependencies clear, because every dependency points to an older entry and an
in-flight entry is younger than every queued one. The queue checkers assert
that the oldest queued entry has all its dependency bits clear.

Counterexamples
---------------

Each rule has a switch in the model, true in the design. With the switch
false the models fail as follows. The fault runs search on one thread, so
they stop on the shortest counterexample and give the same one every time.
Cycle numbers count from the first admission, A is the one address, and W1,
W2 and so on are writes in admission order. The traces also contain other
requests that play no part, which are left out here. Each case is covered by
a directed test of the queue testbench, named in the last column.

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Switch
     - Property that failed
     - Steps
     - Test
   * - Youngest write decides (message model)
     - YOUNGEST_DECIDES
     - read data
     - 5
     - queues_full_partial
   * - Youngest write decides
     - YOUNGEST_DECIDES
     - forwarded data
     - 4 cycles
     - queues_full_partial
   * - Clear with issue vectors in the window
     - CLEAR_IN_WINDOW
     - dependency on a free entry
     - 3 cycles
     - queues_same_cycle
   * - Compare with in-flight granules
     - COMPARE_IN_FLIGHT
     - read data
     - 4 cycles
     - queues_same_cycle, queues_rising_urgency
   * - Hold write-buffer entry for forwards
     - HOLD_FOR_FORWARDS
     - forwarded data
     - 7 cycles
     - queues_forward_held
   * - Compare with the read of the same cycle
     - COMPARE_SAME_CYCLE
     - read data
     - 4 cycles
     - queues_read_write_pair

Youngest write decides
   In the message model, port 0 sends W1 (full) and W2 (partial) to A, and
   both are admitted and stay unissued. Port 0 then reads A. The faulty lookup forwards
   from W1 and returns W1 in both halves, but the read must see W2 in the
   lower half and W1 in the upper half. The pipeline model finds the same case
   with W1 queued and W2 still in flight when the read reaches s1.

Clear with issue vectors in the window
   Cycle 0 admits a read R0 of A (read entry 0) together with W1. Cycle 1
   admits W2 to A, whose lookup finds R0 in flight and sets its bit for read
   entry 0. In cycle 2, R0 issues while W2 is written to the queue. W2 keeps
   its bit for read entry 0, which is now free. W2 then waits for whichever
   read takes entry 0 next, or hangs if none comes. The same happens when the
   read issues in the lookup cycle itself, and in the mirror case of a read
   whose partial write issues in the window. Masking in only one of the two
   cycles fails as well, so both are needed.

Compare with in-flight granules
   Cycle 0 admits W1 (full) to A. In cycle 1 a read of A reaches s1 while W1
   is still in s2. Its lookup misses W1, so the read enters the read queue
   with no dependency. It issues in cycle 3 before W1 and returns the old
   value instead of W1's. A write admitted in cycle 1 misses W1 in the same
   way and can pass it on the device, and a read admitted one cycle after W2
   forwards from an older W1 instead of waiting for or forwarding from W2.

Hold write-buffer entry for forwards
   Cycle 0 admits W1 (full) to A into write entry 0. In cycle 1 a read of A
   forwards from W1, and its copy is held off. W1 issues in cycle 2 and is
   fetched in cycle 3, and entry 0 is freed although the forward is pending.
   Cycle 4 allocates entry 0 to W3, whose data is written in cycle 5. The
   forward copies in cycle 6 and returns W3's data instead of W1's.

Compare with the read of the same cycle
   Cycle 0 admits a read of A and W1 (full) to A. The read is ordered first
   but W1 takes no dependency on it. W1 issues in cycle 2 and the read issues
   in cycle 3, so it returns W1's data instead of the old value.

What the models leave out
-------------------------

The models cover one channel and one address, and bursts of one granule. They
leave out the second channel, bursts that span both channels, narrow beats,
read-data-buffer slots and R backpressure (the slot deadlock of multi-granule
bursts is not covered), QoS arbitration among ports, the read and write modes
of the scheduler, and device timing. The pipeline model lets the PHY fetch
issued writes in any order, which includes the real fetch order. It has no
ports, so B and R order are checked in the message model only. Larger sizes
are listed under Results.
