Kolwezi-RTR all-reduce engine verification
==========================================

The all-reduce engine is verified in simulation in a testbench of its own, in
which up to 16 ``kz_ar`` blocks exchange packets through a network model in
place of the routers. Each engine has a memory model on its AXI4 port, a host
model on its host streams and a firmware agent on its APB port, and a reference
model written from the Kolwezi-RTR all-reduce engine interface specification
predicts every destination byte. Two unit testbenches cover the reduction unit
and the reference model itself. Tests are self-checking, directed or
constrained-random on fixed seeds, and run with the RTL's assertions on. The
results are in the README, each with the make target that measured it.

Testbench
---------

The engine testbench is in ``dv/ar`` and ``make test-ar`` runs its tests in the
team simulator. Each test is built with the number of engines it needs
(``KZ_AR_TB_ENGINES``, given per test in ``dv/ar/ar.mk``), because a smaller
build runs faster. ``make test-ar-verilator`` runs the same tests in one
Verilator binary of 16 engines, built with line and user coverage.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Role
   * - ``kz_ar`` (1 to 16)
     - the devices under test, with the default ``Cfg``
   * - network model
     - takes whole packets from each engine's router ingress, fills in the
       source as the router would, and delivers them to the destination's
       egress after 10 to 30 cycles, in order per destination unless told
       otherwise. Per test it drops engine packets at a given rate or loses
       the first send of chosen data packets, reorders
       them with delays up to 300 cycles, delivers packets of chosen kinds late (hundreds to thousands of cycles), ejects engine or host packets back out of the
       sender's egress with ``reinject`` and a cause, cuts off a dead node in
       both directions, and replays recorded packets of an old collective.
       It also holds the transport checks below.
   * - memory model
     - one AXI4 slave per engine over a sparse byte store, with a random
       latency around a mean (100 cycles unless a test changes it), random
       ready and valid on every channel (80%), an error response on the n-th
       read or write or in an address range, and the rules of the bus below
   * - host model
     - sends random host packets of 1 to 9 flits between the engines of a
       set at a given rate, with gaps, some with the collective bit set.
       Checks what arrives on host egress and sends packets ejected for
       reinjection back with ``reinject``, ahead of new ones.
   * - APB agent and firmware
     - one per engine. Register-level tasks for the communicator, times and
       limits, descriptors and doorbells, completion records, status, the
       first-error record, counters, abort and halt clear. A transfer cut by
       a reset is started again after it.
   * - completion poller
     - reads ``COMPL`` until empty every 64 cycles and at each rise of
       ``irq_o``, and hands each record to the scoreboard
   * - scoreboard
     - the records every member owes, in posting order, with the causes each
       may carry. Checks results, records, engine packet formats and host
       traffic.
   * - reference model
     - ``dv/ar/kz_ar_model.svh``, a class that runs a collective phase by
       phase and step by step on every ring at once, in the specification's
       ring order, and gives every rank's destination bytes. It also checks
       its own schedule (chunks sent and received, stream totals, reads of the
       destination only after they are written) and predicts the outcome of a
       fault at each rank.
   * - reference arithmetic
     - ``dv/ar/kz_ar_ref_pkg.sv``, the element operations of the
       specification. Float addition works for any format with an 8-bit
       exponent, with extra low bits and a sticky bit, and rounds to nearest
       even once. Maximum and minimum order by sign and magnitude. NaN results
       are canonical.
   * - pin checks
     - in ``dv/ar/tb_ar.sv``, on every engine
   * - watchdog
     - ends a test at 2,000,000 cycles unless a test sets ``+max_cycles``

Every member of a communicator is programmed and enabled before any member
posts, as the specification asks of firmware. Collective numbers start at a
random value, or at a value a test chooses near the wrap. The source of each
member is filled with random elements of the type, or with a given share of
special values (zeros of both signs, subnormals, the largest finite values,
infinities, NaNs, values whose sum rounds to a tie, and for int32 the extreme
values). Destinations are 128-byte aligned at random offsets in their own
address slot.

Checks
------

These checks run in every test.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - Results
     - at every record with status ``OK``, the member's destination bytes
       against the reference model, bit for bit
   * - Completion records
     - each member's records in posting order, with the collective number
       and tag of the descriptor and a status the test allows, no record that
       no descriptor explains, and no record missing at the end
   * - Engine packets
     - as they enter the network: router header bits 47:12 zero, never sent
       for reinjection, kind 0 to 5, data bits 127:123 zero, a piece inside
       the vector, head plus ceil(len/16) body flits, unused bytes of a short
       last flit zero, control packets of one flit, at most nine flits, first
       beats only at packet boundaries, TUSER ``reinject`` constant in a packet
   * - Window
     - no data packet at or beyond the highest ack count delivered to the
       sender for its stream plus 16, unless a whole-phase ack was delivered
   * - Acks
     - the count never beyond the packets delivered to the acking engine in
       order, and every bitmap bit a packet delivered to it
   * - Memory bus
     - INCR bursts, AxSIZE 5, ID 0, at most one piece, beat aligned, never
       across 4 KiB, at most 32 reads and 16 writes outstanding, WLAST on the
       last beat, full strobes before the last beat and a run from byte 0 in
       it, writes only inside the destination ranges of the collectives
       posted at that engine, no read over a write whose data or response is
       still out
   * - Pins
     - no TREADY, TVALID, AXI valid, RREADY, BREADY or PREADY in any cycle
       of a reset, the first included, and host egress, router ingress, AR,
       AW and W held unchanged until taken
   * - Sends after a failure
     - for a collective that an engine ends with its own ``RETRY_LIMIT``, no
       data head after its first abort for it, and at most one data head
       after the latest possible expiry (placed from the timer restarts seen
       at the ports), with fewer than three engine flits taken between them
   * - Repeated acks
     - no ack of a stream (other than a whole-phase ack) equal to the
       previous one without a duplicate of that stream delivered before it
   * - Ninth beat
     - a host packet without TLAST on its ninth beat is cut there by the
       router model, counted and not delivered, as the router does
   * - Host traffic
     - every host packet arrives once at its target, unchanged apart from the
       router's header bits 47:24. Nothing on host egress has the collective
       bit or TUSER ``control``.
   * - Counters
     - at the end, ``CNT_EJECTED`` equal to the engine packets the network
       ejected to that engine, ``CNT_HOST_COLL_BIT`` equal to the host
       packets marked at it
   * - APB
     - no wait state, no unknown read data, PSLVERR only where a test expects
       it
   * - Purpose
     - a test about a rule names the counters that must rise at some engine
       (retransmissions with drops, duplicates with late copies, ejections,
       waits, stale packets, cleared collective bits) and fails if one stays
       at 0 everywhere
   * - End of test
     - all traffic and memory transactions finished within 200,000 cycles of
       the last collective, and at least one collective completed with
       ``OK`` at every member

The memory model turns a read into data when it is accepted. A read that
overlaps a write still waiting for its data or its response would therefore
make the result depend on timing, and it fails as an error of the master. A
write beat without strobes is let through and counted, because the memory
master uses such beats to finish a burst after a stop. A piece left unwritten
that way still fails the result check.

A test passes when the simulator exits cleanly and the log holds
``TEST PASSED``, which the testbench prints only when it counted no error. In
the Verilator runs the log must also hold no ``%Error`` line.

Tests
-----

The last column of each table gives the rows A1 to A7 of the design review's
section "All-reduce engine" that a test covers, or else the section of the
Kolwezi-RTR all-reduce engine interface specification whose rules it checks.
Communicators are written kx x ky x kz.

Bring-up, types and operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 52 18

   * - Test
     - Engines
     - Case and checks
     - Covers
   * - ``ar_smoke``
     - 2
     - 2 x 1 x 1, 256 int32 elements summed
     - Collectives
   * - ``ar_int32_sum``, ``ar_int32_max``, ``ar_int32_min``, ``ar_fp32_sum``,
       ``ar_fp32_max``, ``ar_fp32_min``, ``ar_bf16_sum``, ``ar_bf16_max``,
       ``ar_bf16_min``
     - 4
     - 2 x 2 x 1, each type and operation. 1,001 elements with a fifth of
       special values, then 640 elements of special values only, in place.
       Every result bit is checked against the reference arithmetic, which tests NaN canonicalization, signed zeros, subnormals, overflow and ties through the whole engine.
     - Element types and operations

Rings, shapes and layouts
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 52 18

   * - Test
     - Engines
     - Case and checks
     - Covers
   * - ``ar_ring_1``
     - 4
     - 1 x 4 x 1, 3,000 fp32 sum. X is skipped, so the reduce-scatter along
       Y must read the source.
     - A4
   * - ``ar_ring_2``, ``ar_ring_3``, ``ar_ring_16``
     - 2, 3, 16
     - one ring of 2 (3,000 fp32), 3 (3,001 int32) and 16 (8,192 fp32)
     - Schedule
   * - ``ar_shape_4x4x1``
     - 16
     - 4 x 4 x 1, 8,192 fp32 sum
     - Schedule
   * - ``ar_shape_1x4x4``
     - 16
     - 1 x 4 x 4, 8,192 bf16 sum, source and destination apart, X skipped
     - A4
   * - ``ar_shape_4x1x4``
     - 16
     - 4 x 1 x 4, 8,192 int32 maximum, Y skipped
     - Schedule
   * - ``ar_copy``
     - 1
     - 1 x 1 x 1, counts 1, 32, 33, 1,000 and 4,096 in fp32 and bf16. The
       engine copies source to destination.
     - A4
   * - ``ar_copy_in_place``
     - 1
     - the same in place, with no write burst on the bus
     - A4
   * - ``ar_in_place``, ``ar_apart``
     - 8
     - 2 x 2 x 2, 4,000 fp32 sum, in place and apart
     - Memory use
   * - ``ar_uneven``
     - 3
     - ring of 3, counts 1, 31, 33, 97, 1,000, 1,025 and 3,001 over the three
       types, every other one in place. Short last pieces and chunks that do
       not divide evenly.
     - Schedule
   * - ``ar_empty_chunks``
     - 16
     - counts 1, 32, 64, 96 and 200 on a ring of 16 and on 4 x 2 x 2, fewer
       pieces than ranks, which leaves chunks and whole streams empty
     - Schedule
   * - ``ar_back_to_back``
     - 4
     - 2 x 2 x 1 from collective number 0xFFFE, eight collectives of random
       count, type, operation and placement, four queued at once. The
       numbers wrap through 0.
     - A1
   * - ``ar_grid_scattered``
     - 16
     - 7 x 2 x 1 on node numbers drawn from the whole 12-bit range, ranks
       placed on engines in shuffled order, a fp32 sum of 5,000 and a bf16
       maximum of 333 in place
     - A7
   * - ``ar_addr_carry``
     - 4
     - 92 sums of 77 to 1,023 elements in int32, fp32 and bf16, one at a
       time, on 1 x 1 x 1, rings of 2 to 4 and 2 x 2 x 1, five of them in
       place. A buffer starts one or more pieces below a multiple of 2^k and
       ends above it, and on every shape each k from 12 to 47 is crossed by a
       source and by a destination. A copy goes from address 0 to a buffer
       that ends at 2^48. Sixteen of the sums on rings and the grid run with
       router ingress ready on 30% of cycles. Every read must fall in the
       running collective's source or destination.
     - Memory use

Transport
~~~~~~~~~

The transport tests run three collectives on 2 x 2 x 2 (2,000 int32, 3,111 fp32
in place, 4,222 bf16) with host traffic between the members. ``RETX_TIME`` is
256 cycles (1,024 with reordering, to stay above the model's longest round
trip), ``RECV_TIMEOUT`` twice that and ``RETRY_LIMIT`` 8, so retransmission and
probes are frequent. Every collective must complete with ``OK`` at every
member.

.. list-table::
   :header-rows: 1
   :widths: 22 8 52 18

   * - Test
     - Engines
     - Case and checks
     - Covers
   * - ``ar_drop``
     - 8
     - 20 engine packets in 1,000 dropped
     - A2
   * - ``ar_drop_heavy``
     - 8
     - 50 engine packets in 1,000 dropped
     - A2
   * - ``ar_reorder``
     - 8
     - every packet delayed 10 to 300 cycles, in any order
     - Transport
   * - ``ar_late``
     - 8
     - 10 in 1,000 delivered 600 to 3,000 cycles late, after their
       retransmission
     - A1
   * - ``ar_transport_mix``
     - 8
     - drops, reordering, late delivery and ejection together
     - A1, A2
   * - ``ar_ejected``
     - 8
     - 30 engine packets in 1,000 ejected for reinjection. The engine drops
       them on egress and counts them, and their senders' retransmission
       replaces them.
     - A1
   * - ``ar_late_doorbell``
     - 4
     - ring of 4, one member rings its doorbell ten retry periods
       (``RETX_TIME`` 256 x ``RETRY_LIMIT`` 4) after the others. Its partners
       must wait without failing.
     - A2
   * - ``ar_partner_behind``
     - 8
     - 2 x 2 x 2, one member with a memory latency of 1,200 cycles rings 3,000
       cycles late, twice. Its ring partners run several phases ahead and
       must complete without an error.
     - A2
   * - ``ar_stale``
     - 4
     - every data packet of collective c recorded and delivered again during
       collective c + 2. Results stay right, and ``CNT_STALE`` at each engine
       rises by exactly the packets replayed to it.
     - A1
   * - ``ar_late_wait``
     - 4
     - 1 x 4 x 1, every wait delivered 800 to 2,500 cycles late, eight bf16
       minima with doorbells staggered by up to 2,500 cycles and four queued
       ahead. A wait that reaches its sender after the packets it was about
       are acknowledged must not hold the stream.
     - A2, Waits, retransmission and probes
   * - ``ar_host_load``
     - 16
     - 4 x 4 x 1, host traffic of 40 packets of 1 to 9 flits per 1,000 cycles
       at every member during a 32,768 fp32 sum
     - Host traffic
   * - ``ar_backpressure``
     - 8
     - 2 x 2 x 2, every memory at a latency of 300 cycles with ready and
       valid on 30% of cycles, host egress ready on 20% and router ingress
       ready on 50%, three collectives of 3,000 to 7,000 elements, one per
       type, with sum, maximum and minimum, the last in place
     - Host traffic, Memory interface

Errors, halt and reset
~~~~~~~~~~~~~~~~~~~~~~

Each error test checks the status of every member's record, that every survivor
is halted with ``ERR_INFO`` naming the failed collective and ``IRQ_STATUS``
showing the halt (and the abort, where an abort packet halted it), the recorded
peer, origin and carried cause, that a doorbell is refused while halted, and
then recovers. In the dead-node, memory and firmware tests the causes each
member may end with are narrowed by the reference model's prediction of the
fault's outcome. Halt clear must clear ``ERR_INFO.valid``, and after a new
``COLL_START`` a collective must complete with ``OK`` everywhere.

.. list-table::
   :header-rows: 1
   :widths: 22 8 52 18

   * - Test
     - Engines
     - Case and checks
     - Covers
   * - ``ar_err_retry``
     - 4
     - ring of 4, a member cut off 600 cycles into a 16,000 int32 sum. Its
       predecessor ends with ``RETRY_LIMIT`` and the dead node as peer, the
       others with ``ABORT_PACKET`` from that predecessor. Every survivor ends
       within ``RECV_TIMEOUT`` + 2 x ``RETRY_LIMIT`` x ``RETX_TIME`` + 2,000
       cycles of the death.
     - A3
   * - ``ar_err_probe``
     - 4
     - the same with a receive timeout of 128 and a limit of 2 at the
       successor, which finds its dead predecessor by ``PROBE_LIMIT`` first
     - A2, A3
   * - ``ar_err_memory_read``, ``ar_err_memory_write``
     - 8
     - 2 x 2 x 2, an error response on a read (the 40th) or a write (the
       30th) at one member. It ends with ``MEMORY``, the others with an abort
       carrying ``MEMORY`` and its node as origin, or ``OK`` if they had
       finished.
     - A3
   * - ``ar_err_descriptor``
     - 2
     - eight bad descriptors at one member of a pair (misaligned source,
       misaligned destination, zero count, type 3, operation 3, overlapping
       ranges, a ring of 17, a rank past its size). ``DESCRIPTOR`` there and
       ``ABORT_PACKET`` at its partner each time.
     - A3
   * - ``ar_err_firmware``, ``ar_err_firmware_first``
     - 4
     - ``CTRL.abort`` at rank 2, and at rank 0, of a ring of 4 in
       mid-collective. ``FIRMWARE`` there, ``ABORT_PACKET`` with that origin
       elsewhere.
     - A3
   * - ``ar_err_firmware_idle``
     - 2
     - ``CTRL.abort`` with nothing running halts, a doorbell is refused, halt
       clear releases the engine and a collective completes
     - Errors
   * - ``ar_err_flood_halt``
     - 8
     - 2 x 2 x 2 from collective number 0xFFF0, three collectives queued at
       every member and a read error at one in the first. The first ends
       with ``MEMORY`` there and by abort or ``OK`` elsewhere, the queued ones
       end ``FLUSHED`` or by abort, and every member halts naming the first.
     - A3
   * - ``ar_reset_one``
     - 4
     - 2 x 2 x 1, one member reset 1,200 cycles into a 16,000 fp32 sum and
       left disabled. The others end by abort, retry limit or probe limit and
       halt. Recovery programs and enables the reset member again.
     - A3
   * - ``ar_apb_first_cycle``
     - 2
     - an ID read and a ``NODE`` write whose setup phase is the first cycle
       after reset, then ``ar_smoke``
     - Reset
   * - ``ar_regs``
     - 2
     - reset values, read-back of every writable register through its field
       mask, PSLVERR on reads and writes of unmapped addresses and on writes
       to read-only registers, the doorbell refused once the queue is full,
       ``COLL_START`` refused while a collective runs, then every queued
       collective completes
     - Registers
   * - ``ar_irq``
     - 2
     - a completion with ``IRQ_ENABLE`` clear leaves ``irq_o`` low and sets
       the status bit, the enable raises ``irq_o`` within two cycles, the
       write that clears the bit lowers it, and exactly one record is read
     - Registers
   * - ``ar_host_coll_bit``
     - 4
     - host traffic during a 12,000 fp32 sum on a ring of 4, one host packet
       in five with the collective bit set and 20 in 1,000 ejected for
       reinjection. Host packets arrive unchanged and reinjected ones go back
       through the reinjection queue while engine packets flow.
     - A5
   * - ``ar_comm_queue``
     - 3
     - ``COMM`` and ``NBR_X`` to ``NBR_Z`` written for another ring while a
       collective runs, a second descriptor posted, which starts from the
       queue right after the first completes and must run on the new ring
     - Registers
   * - ``ar_retry_reply``
     - 2
     - ``RETRY_LIMIT`` 1 with one reply before the first expiry, 2 with one
       reply between the first and second expiries, and 1 against a live
       successor that answers each burst with a wait and acknowledges 250
       cycles later. The end comes at the expiry the rule gives, or the
       collective completes.
     - Waits, retransmission and probes
   * - ``ar_fail_no_send``
     - 3
     - a ring of three whose successor stops answering at a random point,
       six runs with memory latency 10 to 120 and the router taking beats at
       50 percent, so retransmission bursts run into each other. Nothing of
       the collective leaves after its failure beyond what the specification
       allows.
     - Errors
   * - ``ar_relay_halt_clear``
     - 2
     - an abort packet taken from the router from seven cycles before to
       four cycles after a halt clear, with a free and with a full relay
       memory. The one that reaches the scheduler in the clear's cycle is
       relayed once and does not halt the engine.
     - Coinciding events
   * - ``ar_ack_repeat``
     - 4
     - nine collectives of 1,500 to 4,000 elements on rings of 2 to 4 with
       ``ACK_COALESCE`` 0
     - Acknowledgment
   * - ``ar_host_ninth_beat``
     - 2
     - a twelve-beat host packet with TLAST on the twelfth only, then a
       2-beat packet. Beat 9 reaches the router without TLAST, the router
       model discards the packet, and the next one arrives intact.
     - Host traffic
   * - ``ar_reset_ready``
     - 2
     - an engine reset in mid-collective with 32 reads and 16 writes
       outstanding, with the reset checks above
     - Reset
   * - ``ar_retx_wrap``
     - 2
     - a ring of two, a 4,096 fp32 sum with ``RETX_TIME`` 1,500,
       ``ACK_COALESCE`` 0 and 20 cycles of network delay, run four times from
       reset. The network loses the first send of packets 14 to 17, 1 and 16,
       30 to 33, or 32 to 35 of engine 0's phase-0 stream, and the walk of the
       first expiry must send each again, oldest first, within half a period
       of its first resend and with no resend after it.
     - Waits, retransmission and probes
   * - ``ar_counters``
     - 4
     - 2 x 2 x 1 in five stages: drops, late copies, ejections and host
       packets with the collective bit; a member 4,000 cycles late; a member
       with slow memory; stale and malformed packets injected; a write error
       with its abort flood and the recovery. After each stage every counter
       of every member is compared with what the network took at ingress and
       delivered at egress: exactly where the counter is defined exactly, the
       receive counts with or without ejected packets and kinds 6 and 7,
       which the specification leaves open, and duplicates and early packets
       as bounds. Stale packets are exact in a stage with no halt clear and
       no ``COLL_START`` write.
     - Counters
   * - ``ar_flood_ring_one``
     - 4
     - aborts on 1 x 1 x 1, 4 x 1 x 1, 1 x 4 x 1, 2 x 1 x 2 and 1 x 1 x 4, with
       the neighbour registers of a ring of one holding the member itself or
       other nodes. Every abort goes to a neighbour in a ring larger than one
       and names the failed collective, every other member relays once to
       each such neighbour, the origin sends to each at least once, and
       ``CNT_ABORT_SENT`` and ``CNT_ABORT_RELAYED`` agree with the network.
     - Errors
   * - ``ar_abort_held_packet``
     - 4
     - a ring of four whose member stops its router ingress in the middle of
       a forwarded data packet of a later step, then takes ``CTRL.abort``. The
       ingress opens once the record is written, the rest of the packet
       leaves, and a recovery collective completes.
     - Errors
   * - ``ar_late_small_chunks``
     - 4
     - a ring of four whose last member rings ten retry periods late, on
       chunks of 9 to 13 pieces at memory latency 40 or 100, six cases each
       from reset. The member before it issues pieces of later steps that all
       meet waits, and only the resends of its oldest packet keep it within
       the retry limit. Every collective completes.
     - Waits, retransmission and probes

Random mixes
~~~~~~~~~~~~

``ar_random_1`` to ``ar_random_6`` (16 engines) run 6, 8, 10, 12, 12 and 12
collectives on one communicator of random shape up to 4 x 4 x 2 over shuffled
engines, with random counts up to 6,000, types, operations and placement and a
tenth of special values. ``ACK_COALESCE`` keeps its reset value or takes a
random one up to 64. The network's delay starts at 1 to 20 cycles with a spread
of up to 60, and it reorders or not, and drops (up to 20 in 1,000), ejects (up
to 20) and delivers late (up to 10) at random rates. Each memory has its own
latency between 20 and 200 cycles, host traffic runs throughout, doorbells are
staggered by up to 2,000 cycles and up to four collectives are posted ahead of
the oldest unfinished one. They cover A1, A2 and A7 together.

Measurements
~~~~~~~~~~~~

``make perf-ar`` runs two measurements on 4 x 4 x 1 with a memory latency of
100 cycles and writes their figures to a report. They are not part of
``make test-ar``.

.. list-table::
   :header-rows: 1
   :widths: 24 64 12

   * - Test
     - Figure
     - Covers
   * - ``ar_perf_bandwidth``
     - bus bandwidth of a 1 MiB fp32 sum (262,144 elements), 2(P - 1)/P of
       the vector over the cycles from the last doorbell to the last record
     - A6
   * - ``ar_perf_latency``
     - cycles of a 256-byte fp32 all-reduce, three times
     - Collectives

Every engine test also prints its figures at the end: collectives passed and
failed, records, bytes checked, data and control packets by kind, window and
ack checks, network drops, late deliveries and ejections, the longest egress
stall, the most reads and writes outstanding, and host packets sent and
delivered.

Unit testbenches
----------------

The unit tests ``unit_ar_reduce`` and ``unit_ar_ref`` are in
``dv/unit/ar_reduce`` and ``dv/unit/ar_ref`` and run as
``make build/results/unit_NAME.result``, like the router's.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Testbench
     - Unit under test
     - Checked against
   * - ``ar_reduce``
     - ``kz_ar_reduce`` with its adder lanes
     - ``reduce_flit`` of the reference arithmetic on 3,000,000 flits (a
       third of that in Verilator) of random type, operation and pass, in
       bursts back to back and with gaps, with 40 resets in mid-stream. Float
       lane pairs are drawn from twelve kinds (special values, close
       exponents, cancellation to zero and to subnormals, ties, subnormals,
       near overflow, carries into the exponent, a special value and its
       negation). Results are matched in order, and every one must come
       exactly ``ReduceLatency`` cycles after its input, and nothing may come
       out in reset.
   * - ``ar_ref``
     - ``kz_ar_ref_pkg`` and ``kz_ar_model``
     - the arithmetic against the simulator's double precision on 300,000
       fp32 and 200,000 bf16 pairs, against single precision where the
       simulator has it, every bf16 value against a set of second operands,
       20,000 int32 pairs, cases written out from the specification's rules,
       and the lane order of a flit. The model on a ring of 2 with an empty
       chunk, a ring of 3 whose fp32 result depends on the ring order, the
       copy, a 2 x 2 x 1 bf16 sum whose ties add up, 300 random shapes (every
       member gets the same bits, order-free operations equal a plain fold),
       and the predicted outcomes of faults on a ring of 4 and on
       2 x 2 x 1.

Not covered
-----------

The network model stands in for the routers. It delivers whole packets and
holds router ingress only at random (in ``ar_backpressure``), so the engine is
not shown here against the router's credits, its throttling during an epoch
change or its poisoned tails. Review row A5 is checked only through the port's
own assertions (a whole reinjected packet goes first, and no new first beat is
presented while one waits), in the tests that reinject host packets. The
model's ejection returns a packet whole after the usual delay. The engine's
handling of ejections that pile up during a long epoch change is therefore not
shown.

No test forces the specification's coinciding events. An ack and an expiry in
one cycle, a firmware abort meeting a completion, halt clear meeting an abort
packet, two aborts for different collectives and a counter clear meeting its
event may occur in the random runs but are not checked as such. The following
are also not exercised.

* An abort packet for a later collective than the running one, and the relay
  memory full.
* ``CTRL.enable`` cleared while a collective runs (the reset test covers the
  answers of a disabled engine).
* A completion FIFO full at the start of a collective, since the poller drains
  it.
* Settings written below their minimum.
* More than one dead or reset node in one collective.
* A memory error in the copy job.

Review row A6 is covered only by ``ar_perf_bandwidth`` in ``make perf-ar``,
which is outside ``make test-ar``. In the engine tests the figure checked is
the bound of 32 reads and 16 writes outstanding, not the bandwidth.
