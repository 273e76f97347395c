Kolwezi-RTR all-reduce engine interface specification
=====================================================

``kz_ar`` is the in-network all-reduce engine. One instance sits on every node
between the accelerator and the router's local port. It reduces one vector from
every node of a communicator (sum, maximum or minimum) and leaves the result,
the same bits at every node, in every node's memory. The reduction happens in the
network of engines: each engine combines what its ring predecessor sent with its
own share and passes the partial result on, so no node gathers the whole data
set.

The engine runs the bandwidth-optimal torus algorithm. It does a reduce-scatter
along X, then Y, then Z, and an all-gather along Z, Y and X, each dimension a
ring, so a node sends and receives 2(P-1)/P of the vector and every hop is to a
ring neighbour. It survives what the router survives. A packet cut by a dead
cable, dropped for a dead destination or ejected for reinjection is sent again,
and a dead node ends the collective with an error at every surviving node
instead of a hang.

Host traffic passes through the engine unchanged, apart from the collective bit
described below. Everything runs on the router's clock (533 MHz at the ASAP7
slow corner) with one active-low reset that clears the flops asynchronously and
is asserted and released on a clock edge, within the input budget that the
timing constraints give it. The router's side of the
streams is in the Kolwezi-RTR interface specification, section "Local
interface". The internals are in the Kolwezi-RTR all-reduce engine
microarchitecture.

Parameters
----------

``kz_ar`` has one configuration parameter ``Cfg`` of type
``kz_ar_pkg::kz_ar_cfg_t`` and takes its bundles as type parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``KzArDefaultCfg``
     - build configuration, below
   * - ``axis_in_req_t``
     - ``kz_axis_in_req_t``
     - host ingress and router ingress streams (TUSER ``first``, ``reinject``)
   * - ``axis_out_req_t``
     - ``kz_axis_out_req_t``
     - router egress and host egress streams (TUSER ``first``, ``reinject``,
       ``cause``, ``control``)
   * - ``axis_rsp_t``
     - ``kz_axis_rsp_t``
     - TREADY
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``kz_ar_axi_req_t``, ``kz_ar_axi_rsp_t``
     - AXI4 master bundles
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``kz_apb_req_t``, ``kz_apb_rsp_t``
     - APB4 bundles

The configuration sizes the queues and buffers. Every field must keep its
default, which the packet formats and the register map assume.

======================  =======  ==================================================
Field                   Default  Meaning
======================  =======  ==================================================
``Window``              16       unacknowledged data packets per stream
``RecvSlots``           32       receive buffer, in packets (two windows)
``OperandSlots``        32       operand reads ahead of the combining point
``TxReadSlots``         16       transmitter reads in flight, in pieces
``FwdSlots``            8        forward queue, in pieces
``MaxReads``            32       AXI reads outstanding
``MaxWrites``           16       AXI writes outstanding
``DescDepth``           4        descriptor queue
``ComplDepth``          4        completion FIFO
``CtrlDepth``           4        one-flit control packets waiting to leave
``HostPackets``         2        host buffers, in packets of up to nine flits
======================  =======  ==================================================

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - router clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``host_in_req_i``, ``host_in_rsp_o``
     - in, out
     - ``axis_in_req_t``, ``axis_rsp_t``
     - AXI4-Stream slave from the accelerator, in the router's ingress format
   * - ``host_out_req_o``, ``host_out_rsp_i``
     - out, in
     - ``axis_out_req_t``, ``axis_rsp_t``
     - AXI4-Stream master to the accelerator, in the router's egress format
   * - ``rtr_in_req_o``, ``rtr_in_rsp_i``
     - out, in
     - ``axis_in_req_t``, ``axis_rsp_t``
     - AXI4-Stream master into the router's ingress
   * - ``rtr_out_req_i``, ``rtr_out_rsp_o``
     - in, out
     - ``axis_out_req_t``, ``axis_rsp_t``
     - AXI4-Stream slave from the router's egress
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 master, 48-bit address, 256-bit data, one ID (0), INCR bursts
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - APB4 slave, 12-bit byte address, 32-bit data, PSLVERR
   * - ``irq_o``
     - out
     - logic
     - level interrupt, from a register

The router-side ports connect to the router's local port unchanged.

Host traffic
------------

Host ingress is store-and-forward through a buffer of two packets, so a host
that pauses in mid-packet never holds the router's ingress against the engine. A
host packet ends at TLAST, or after nine beats when TLAST is missing. Each beat
reaches the router with the TLAST the host gave it, so the router treats a
ninth beat without TLAST and the rest as its own ingress rules say. Reinjected host packets
(TUSER ``reinject`` on the first beat) have a queue of two packets of their own.

The engine sends packets into the router whole and one at a time. At each packet
boundary a reinjected packet that is whole in its queue goes first. While such a
packet waits, no new first beat of a host or engine packet is presented, so
during an epoch change a reinjected packet waits at most for one throttle gap
and one packet already presented, whose TVALID may not be withdrawn. Otherwise
host and engine packets take turns, and the engine's own one-flit control
packets go before its data packets.

A new host packet (TUSER ``first`` set and ``reinject`` clear) must have the
collective bit (bit 48 of its first beat) clear. The engine clears it and counts
the packet in ``CNT_HOST_COLL_BIT``. A host packet reaches the router at most its
length plus two cycles later than it would wired directly.

On egress a packet whose first beat has the collective bit set and TUSER
``reinject`` clear goes to the engine, and every other packet goes to the host
through a buffer of two packets. An engine packet that the router ejected for
reinjection (collective bit and ``reinject`` both set) is dropped and counted in
``CNT_EJECTED``. Its sender's retransmission replaces it, so no engine packet
lives longer than the router keeps it in the network, and the host only ever
reinjects its own packets. The host must accept egress as the router's user rules
say (Kolwezi-RTR interface specification, section "Reinjection").

Communicator
------------

A communicator is a complete kx x ky x kz grid of ranks (each size from 1 to 16)
mapped onto distinct nodes in any order. Each member is programmed with its own
node number, the three sizes, its rank (rx, ry, rz) and, for each dimension, the
node numbers of its successor and predecessor in that dimension's ring (the
members whose rank differs from its own by +1 and -1 modulo the size in that
dimension alone). Every member has the same sizes, so the members of one ring
always work on the same region. A dimension of size 1 is skipped. A sub-box of
the torus, a ring of three, rings that pass through nodes outside the
communicator, and 63 live nodes of a 4 x 4 x 4 torus laid out as a 7 x 9 x 1
grid are all legal, because the router delivers by node number. Only hops
between physical neighbours run at full speed.

Firmware must enable every member and set its communicator before any member
posts a descriptor, because a disabled engine answers engine packets with an
abort.

Collectives
-----------

Firmware posts a collective as a descriptor: source and destination addresses,
element count, element type, operation and an 8-bit tag of its own choosing.
Source and destination are 128-byte aligned, and are either equal (in place) or
disjoint. The engine runs the descriptor queue (four entries) in order, one
collective at a time, and numbers collectives with a 16-bit collective number
that counts up by one for each descriptor taken from the queue, from the value
firmware wrote to ``COLL_START``. The number is the same at every member because
queues run in order, and every engine packet carries it. Collective numbers
compare modulo 2^16: a is later than b when (a - b) mod 2^16 is between 1 and
32767.

At its end a collective writes a completion record (collective number, tag,
status) into the completion FIFO (four entries) and raises the completion
interrupt. A collective does not start while the FIFO is full.

The descriptor is checked when its collective starts. It ends at once with
status ``DESCRIPTOR`` when an address is not 128-byte aligned, the count is zero,
the type or operation code is reserved, source and destination overlap without
being equal, or a ring setting is out of range (a size of 0 or above 16, a rank
at or above its size).

Element types and operations
----------------------------

======  ======  ==============  ==================
Code    Type    Element bytes   Lanes per flit
======  ======  ==============  ==================
0       int32   4               4
1       fp32    4               4
2       bf16    2               8
======  ======  ==============  ==================

Operation codes are 0 sum, 1 maximum and 2 minimum. Elements are little-endian.
A reduction step computes received op own, and every operation below gives the
same bits for either order of its operands, so only the order of the steps
matters, and that is fixed by the ring.

* int32 sum wraps modulo 2^32. Maximum and minimum compare signed values.
* fp32 and bf16 sums follow IEEE 754 addition in the element type, rounded to
  nearest even after every addition. Subnormal inputs and results are kept, never
  flushed to zero. An overflow gives an infinity of the result's sign, and the
  sum of two infinities of opposite sign is a NaN. An exact zero sum is +0,
  except that (-0) + (-0) is -0.
* Every NaN result is the type's canonical quiet NaN (fp32 0x7FC00000, bf16
  0x7FC0), whatever NaNs came in.
* Floating-point maximum and minimum give the canonical NaN when either input is
  a NaN. Maximum of +0 and -0 is +0, and minimum is -0. Otherwise the result is
  the larger (smaller) input, bit for bit, subnormals included.

As an example, the fp32 sum of 0x3F800000 (1.0) and 0x33800000 (2^-24) is a tie
between 1.0 and the next value up, and rounds to 1.0, while adding 0x33800001
gives 0x3F800001.

Schedule
--------

The vector has bytes = count x element size. It is cut into pieces of 128
bytes, the last one shorter: piece i covers bytes 128i up to min(128(i+1),
bytes), and the last piece has bytes - 128(n-1) bytes for n pieces. A piece is
what one data packet carries.

The phases run in this order, and a phase whose dimension has size 1 is skipped.

=====  ==============================  ===============
Phase  Name                            Dimension
=====  ==============================  ===============
0      reduce-scatter along X          X
1      reduce-scatter along Y          Y
2      reduce-scatter along Z          Z
3      all-gather along Z              Z
4      all-gather along Y              Y
5      all-gather along X              X
=====  ==============================  ===============

When every size is 1 the engine copies the source to the destination piece by
piece, or does nothing in place. Its phase then reads as 6 in ``STATUS``.

Each phase works on a region [a, b) of pieces. The first reduce-scatter has
[0, n). A phase along a dimension of size k cuts its region into k chunks of
c = ceil((b - a)/k) pieces. Chunk j covers [a + jc, min(a + (j + 1)c, b)) and is
empty when a + jc is at or past b. A node of rank r in that dimension runs
k - 1 steps, t = 0 to k - 2.

============================  ====================  =========================
Phase kind                    Sends at step t       Receives at step t
============================  ====================  =========================
reduce-scatter                chunk (r - t) mod k   chunk (r - t - 1) mod k
all-gather                    chunk (r + 1 - t)     chunk (r - t) mod k
                              mod k
============================  ====================  =========================

In a reduce-scatter each received piece is combined with the node's own copy of
the same piece, and the result is what the node sends at the next step. After
the last step the node owns chunk (r + 1) mod k, fully reduced over the ring, and
that chunk is the next phase's region. An all-gather along a dimension runs on
the region that the reduce-scatter along that dimension ran on. The node starts
from its owned chunk, writes each received piece and, except at the last step,
sends it on at the next step. Every element is therefore reduced in one fixed
ring order, and every node ends with the same bits.

As an example, take a ring of k = 3 on a region of 10 pieces. Then c = 4 and the
chunks are pieces 0 to 3, 4 to 7 and 8 to 9. The node of rank 1 sends chunk 1 and
then chunk 0 in its reduce-scatter, receives chunk 0 and then chunk 2, and owns
chunk 2 (pieces 8 and 9) at the end. A region of 2 pieces on a ring of 3 has
c = 1 and an empty third chunk.

Sequence numbers
~~~~~~~~~~~~~~~~

A phase is one stream of data packets from each node to its successor. The
packets of a stream carry a sequence number that counts from 0 in send order:
step by step, and within a step piece by piece in ascending order. Empty chunks
add nothing. A node therefore sends (region size) - (size of chunk (r + 1) mod k)
packets in a reduce-scatter and (region size) - (size of chunk (r + 2) mod k) in
an all-gather, and receives (region size) - (size of chunk r) and (region size)
- (size of chunk (r + 1) mod k) respectively. A stream of zero packets is
complete at once.

Memory use
~~~~~~~~~~

Memory is the working store. The first reduce-scatter that runs reads its
operands and its step-0 sends from the source. Every later phase reads both from
the destination, where the previous phase left its owned chunk. Every result is
written to the destination at its piece's offset (destination + 128 x piece).

A piece sent at step t of 1 or more is the result received at step t - 1 (send
sequence number q is receive sequence number q minus the size of the step-0
send chunk). The engine sends it straight from the reduction's output when its
forward queue has room, and otherwise reads it back from the destination. A piece
is read back only after the write of it has its response. The receiving side
waits only for memory, never for the sending side or the network, which keeps
the rings free of deadlock whatever the chunk sizes, and means every sent piece
can be sent again from memory. Within a phase no sent piece is overwritten, so a
piece sent again is always the one sent first.

A phase ends at a node when every packet it expects has been received and its
result written, with the write response in, and every packet it sent has been
acknowledged. Only then does the next phase start. The collective completes after
its last phase with every write answered.

Packets
-------

Engine packets travel on the router's adaptive lane like host packets. The head
flit carries the router's header in bits 47:0. The engine writes the destination
in bits 11:0 and zeros in bits 47:12, and the router fills in the rest. Bit 48 is
the collective bit, set on every engine packet. The engine header above it has
common fields and fields of each kind.

======  ===========  =========================================================
Bits    Field        Meaning
======  ===========  =========================================================
48      collective   1 on every engine packet
51:49   kind         0 data, 1 ack, 2 wait, 3 probe, 4 answer, 5 abort
67:52   coll         collective number
70:68   phase        phase number, 0 to 5
======  ===========  =========================================================

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields in bits 127:71
     - Sent to
   * - data
     - step 74:71, sequence number 98:75, piece 122:99, zero 127:123
     - the successor of the phase's dimension
   * - ack
     - count 94:71 (every sequence number below it was received), bitmap
       126:95 (bit i set: sequence number count + 1 + i was received), whole
       127 (every packet of the phase was received, count and bitmap then 0)
     - the predecessor of the phase's dimension
   * - wait
     - none. Its coll and phase are the sender's own current collective and
       phase
     - the source of the data packet that was dropped
   * - probe
     - none. Its coll and phase name the prober's open receive stream
     - the predecessor of the phase's dimension
   * - answer
     - none. Its coll and phase are the answerer's own current (or, when idle,
       last) collective and phase
     - the source of the probe
   * - abort
     - cause 74:71, origin node 86:75, zero 127:87
     - each distinct ring neighbour (successor and predecessor of every
       dimension of size above 1, each node once)

A data packet is the head flit and ceil(len/16) body flits, one to eight, for a
piece of len bytes. Body flit i carries bytes 16i to 16i + 15 of the piece, byte j
of the flit in bits 8j + 7 to 8j. The unused bytes of a short last flit are zero.
The other kinds are one flit. A packet of kind 6 or 7, and a data packet whose
length does not match its piece, is dropped and counted in ``CNT_STALE``.

Transport
---------

Each data packet stream has a window of 16 unacknowledged packets. Packets
arrive in any order, because the router routes adaptively and detours, and the
receiver holds them in a buffer of 32 packets (two windows) until it can combine
them in sequence order.

Acknowledgment
~~~~~~~~~~~~~~

The receiver acknowledges its open stream with an ack packet. Its count is the
number of packets stored in order, capped at the number already combined plus 16
minus the number of early packets held (see below), so the sender never has more
packets in flight than the buffer can take. The bitmap shows the stored packets
above the count. An ack is sent when the count or bitmap has changed and
``ACK_COALESCE`` cycles have passed since the stream's last ack (at once when
``ACK_COALESCE`` is 0; for a phase's first ack the cycles count from the opening
of the phase), and at once when a duplicate arrives, when the phase's
last packet is stored, and when a phase opens with early packets already held,
so that a waiting sender resumes without its timer.

Acks, waits, probes, answers and aborts leave through a control queue of four,
whose last entry is kept for the engine's own aborts. A one-shot packet of the
receiver (a whole-phase ack, a wait, an answer or an abort answer) that finds
the receiver's control register still full is dropped, while the open stream's
ack and a due probe stay pending until they can go. Producing a control packet
never stalls egress.

Classification of data packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A live engine (enabled and not halted) with collective c running sorts each data
packet by its collective number and phase. The first rule that applies decides.

.. list-table::
   :header-rows: 1

   * - Rule
     - Packet
     - Outcome
   * - open
     - coll c, the current phase
     - stored if its sequence number is new (``CNT_DATA_RECV``); otherwise a
       duplicate, dropped (``CNT_DUPLICATE``) and acknowledged again
   * - early
     - coll c and the next phase of c; or coll c + 1 and the first phase of the
       list, when the next descriptor is queued and every packet of c has been
       received and written
     - kept (``CNT_EARLY_KEPT``) if the buffer has room beyond one window, else
       dropped with a wait (``CNT_EARLY_DROPPED``). A second copy of a kept
       early packet is a duplicate (``CNT_DUPLICATE``) and is answered with a
       wait, because its phase has no ack to give yet
   * - finished
     - coll c and a phase before the current one; coll c - 1
     - dropped and answered with an ack with whole set, because its sender still
       waits for that ack
   * - wait
     - coll c and a phase after the next one; coll c + 1 otherwise
     - dropped and answered with a wait
   * - other
     - any other collective number
     - dropped and counted (``CNT_STALE``)

An idle live engine whose next collective number is m treats coll m as wait,
and coll m - 1 and m - 2 as finished once it has completed them. After a reset
or a ``COLL_START`` write no collective counts as finished, so such packets are
counted stale until the next collective completes. Early packets have sequence numbers below
16, because no ack of their phase has been sent. An early packet is kept only
while the early packets held, plus one, plus the slots the open stream can still
claim (the highest count advertised, plus 16, minus the packets combined) is at
most 32. When its phase opens, it is combined in order like any other.

Waits, retransmission and probes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A sender that gets a wait from its current successor sends no new packets of the
stream until an ack of the stream arrives. Its retransmission timer keeps
running. A wait that arrives while every packet sent so far is acknowledged is
ignored, because no ack would follow to end it.

The retransmission timer restarts when an ack advances the count and when the
oldest unacknowledged packet changes. When it has run for ``RETX_TIME`` cycles
with packets unacknowledged it expires, and the sender sends again every
unacknowledged packet that the last bitmap does not show as received, oldest
first, or only the oldest while it is being told to wait. An expiry with no reply
of any kind (ack or wait of the stream) since the previous expiry counts, and
``RETRY_LIMIT`` such expiries in a row end the collective with cause
``RETRY_LIMIT`` (peer is the successor). Retransmitted packets count in
``CNT_RETRANSMIT``.

While the open phase still misses packets, ``RECV_TIMEOUT`` cycles with no new
data packet stored send a probe to the predecessor (``CNT_PROBE_SENT``) and start
the timeout again. Any answer or new data from the predecessor resets the count
of unanswered probes, and ``RETRY_LIMIT`` unanswered probes in a row end the
collective with cause ``PROBE_LIMIT`` (peer is the predecessor). A live engine
answers every probe with its own collective number and phase, so a live but late
predecessor is never taken for dead.

Ring partners can drift apart by several phases, because the rings of different
dimensions are disjoint and progress on their own. The wait and probe rules keep
that from being taken for a failure, and the finished-phase rule keeps a lagging
partner from waiting for ever. A node is never more than one collective behind a
ring partner, because a collective ends only when all its sends are
acknowledged.

Errors
------

A collective ends with an error on the retry limit, on the probe limit, on a
memory error response, on a descriptor that breaks a rule, on a firmware abort
and on an abort packet.

==========  ==================  ====================================================
Code        Status              Cause
==========  ==================  ====================================================
0           ``OK``              completed
1           ``RETRY_LIMIT``     retransmission expiries without reply
2           ``PROBE_LIMIT``     probes without answer
3           ``MEMORY``          an AXI response other than OKAY
4           ``DESCRIPTOR``      the descriptor breaks a rule
5           ``FIRMWARE``        ``CTRL.abort``
6           ``ABORT_PACKET``    an abort packet for this or an earlier collective
7           ``FLUSHED``         still queued when an earlier collective failed
8           ``DISABLED``        ``CTRL.enable`` cleared while the collective runs,
                                and the cause in abort packets of a disabled engine
==========  ==================  ====================================================

On an error the engine stops sending for the collective and drops its packets
from then on, lets every outstanding memory transaction finish, writes the
completion record with the cause, flushes the rest of the queue (each descriptor
takes the next collective number and gets a record with status ``FLUSHED`` as
the FIFO has room), records the first error for firmware (collective number,
phase, step, peer, origin, cause and the cause an abort packet carried) and
halts. A halted engine refuses doorbells until firmware clears the halt.

The transmitter starts no data packet of a failed collective from the cycle of
the error on. A packet whose head has already entered its output stage (three
flits) still goes out whole, because a packet once started is never taken back,
so one such packet can reach the router after the expiry that ended the
collective. It always goes before the engine's first abort packet.

An engine that ends collective c with its own error (any cause but an abort
packet) sends an abort packet (c, cause, origin = itself) to each distinct ring
neighbour (``CNT_ABORT_SENT``). Every engine relays the first abort packet it
gets for a collective number once, in the same way and with the same fields
(``CNT_ABORT_RELAYED``), so an abort floods the communicator within a few
hundred cycles. A relay that finds fewer than two free entries in the engine's
abort queue is skipped and not remembered, so a later copy of the same abort is
relayed. An abort for c ends collective c or any later one that is running
or queued, and halts the engine. A member that has already completed c keeps
that success record and halts too. Earlier collectives finish normally.

A halted engine answers every data packet and probe of its failed collective or
a later one with an abort packet carrying the packet's collective number, its
own cause and itself as origin. A disabled engine answers every data packet and
probe with an abort packet with cause ``DISABLED``, so a member reset in
mid-collective ends the collective everywhere. Acks, waits, answers and aborts
that reach a disabled engine are dropped.

An abort packet for a collective number later than the running one lets the
running one finish. Doorbells are refused from its arrival, and when the running
collective ends the queue is flushed and the engine halts. The first-error record
and the halt then name the collective number the abort carried, so every member
reports the same one, while each completion record keeps its own collective's
number. The same holds when an abort for c ends a later collective c + 1 that
is running: the first-error record names c. An engine remembers the collective numbers of the last four aborts it
relayed or sent. Once four are remembered it relays no abort for a new number
until the halt is cleared, which stops two aborts from bouncing between
neighbours for ever.

Clearing ``CTRL.enable`` while a collective runs ends it with cause
``DISABLED``, with the abort flood and the halt of any other error. Clearing
it with nothing running keeps the queued descriptors, which run after the next
enable.

A dead successor is found by the retry limit, because the router drops packets
to a dead node at ingress, a dead predecessor by the probe limit, and every
other member by the flood, so every surviving member halts with the same failed
collective number and none hangs. Firmware then forms a communicator of the live
nodes, writes ``COLL_START`` and posts again. A firmware abort with nothing
running flushes the queue and halts, sends no abort packet, and records the
first flushed collective number in ``ERR_INFO`` with cause ``FIRMWARE``.

Memory interface
----------------

The engine reads and writes one piece per burst: INCR, ID 0, 32-byte beats
(AxSIZE 5) and ceil(len/32) beats. A 128-byte aligned piece never crosses a
4 KiB boundary. Write strobes cover the bytes of the piece only, so a short last
piece leaves the rest of its last beat untouched. Up to 32 reads and 16 writes
are outstanding. Reads of a piece that has a write outstanding wait for that
write's response. A SLVERR or DECERR response ends the collective with cause
``MEMORY`` and counts in ``CNT_MEM_ERROR``, and every transaction already issued
still completes before the completion record is written.

Registers
---------

APB4 accesses take two cycles with no wait states. PSLVERR is returned for an
address that is not in the table, a write to a read-only register, a doorbell
while the engine is halted or the queue is full (nothing is queued), and a write
of ``COLL_START`` while a collective runs or is queued (nothing changes). A read
that returns PSLVERR gives 0, and a read of ``DOORBELL`` gives 0 without error.
Reserved bits read as 0 and ignore writes. Byte strobes are ignored, so every
write is a whole word. Commands (doorbell, ``COLL_START``, abort, halt clear and
the pop of ``COMPL``) reach the engine one cycle after their access, and a
doorbell or ``COLL_START`` write is refused or taken on the state in its access
cycle.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B5A4152
   * - 0x004
     - ``CTRL``
     - RW
     - 0 enable. 1 abort (write 1, reads 0). 2 halt clear (write 1, reads 0)
   * - 0x008
     - ``STATUS``
     - RO
     - 0 enabled, 1 halted, 2 running, 5:3 phase, 9:6 step, 12:10 descriptors
       queued, 15:13 completion records, 31:16 current collective number (the
       next one when idle)
   * - 0x00C
     - ``NODE``
     - RW
     - 11:0 own node number
   * - 0x010
     - ``COMM``
     - RW
     - 4:0 kx, 9:5 ky, 14:10 kz, 19:16 rx, 23:20 ry, 27:24 rz
   * - 0x014, 0x018, 0x01C
     - ``NBR_X``, ``NBR_Y``, ``NBR_Z``
     - RW
     - 11:0 successor, 27:16 predecessor
   * - 0x020
     - ``COLL_START``
     - RW
     - 15:0 number of the next collective taken from the queue
   * - 0x024
     - ``RETX_TIME``
     - RW
     - 19:0 cycles, reset 2048, minimum 64
   * - 0x028
     - ``RETRY_LIMIT``
     - RW
     - 7:0, reset 4, minimum 1
   * - 0x02C
     - ``RECV_TIMEOUT``
     - RW
     - 19:0 cycles, reset 4096, minimum 64
   * - 0x030
     - ``ACK_COALESCE``
     - RW
     - 7:0 cycles, reset 8
   * - 0x040, 0x044
     - ``DESC_SRC_LO``, ``DESC_SRC_HI``
     - RW
     - source address bits 31:0 and 47:32
   * - 0x048, 0x04C
     - ``DESC_DST_LO``, ``DESC_DST_HI``
     - RW
     - destination address bits 31:0 and 47:32
   * - 0x050
     - ``DESC_COUNT``
     - RW
     - 27:0 elements
   * - 0x054
     - ``DESC_CTRL``
     - RW
     - 1:0 type, 3:2 operation, 15:8 tag
   * - 0x058
     - ``DOORBELL``
     - WO
     - any write queues the staged descriptor
   * - 0x060
     - ``COMPL``
     - RO
     - 0 valid, 7:4 status, 15:8 tag, 31:16 collective number. A read that
       returns valid pops the record
   * - 0x070
     - ``ERR_INFO``
     - RO
     - 15:0 collective number, 18:16 phase, 22:19 step, 26:23 cause, 30:27 cause
       carried by the abort packet, 31 valid
   * - 0x074
     - ``ERR_PEER``
     - RO
     - 11:0 peer, 27:16 origin
   * - 0x080
     - ``IRQ_STATUS``
     - RW1C
     - 0 completion record written, 1 halted on an error, 2 abort packet received
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - the same bits. ``irq_o`` is high while a set status bit is enabled
   * - 0x100 + 4n
     - ``CNT_n``
     - RO, write clears
     - 32-bit saturating counters, below

A write of a time or limit below its minimum stores the minimum. Timer settings
take effect at once. The communicator, node number and neighbours are read when
a collective starts, so a write while one runs changes the next one. Halt clear
also clears ``ERR_INFO.valid`` and the memory of relayed aborts.

==  ======================  ==================================================
n   Counter                 Counts
==  ======================  ==================================================
0   ``CNT_DATA_SENT``       data packets sent, retransmissions included
1   ``CNT_DATA_RECV``       data packets received, of any outcome
2   ``CNT_CTRL_SENT``       one-flit packets sent
3   ``CNT_CTRL_RECV``       one-flit packets received
4   ``CNT_RETRANSMIT``      data packets sent again
5   ``CNT_WAIT_SENT``       waits sent
6   ``CNT_WAIT_RECV``       waits received
7   ``CNT_PROBE_SENT``      probes sent
8   ``CNT_PROBE_RECV``      probes received
9   ``CNT_ABORT_SENT``      abort packets sent, relays and answers included
10  ``CNT_ABORT_RELAYED``   collective numbers whose abort was relayed
11  ``CNT_DUPLICATE``       duplicate data packets
12  ``CNT_EARLY_KEPT``      early data packets kept
13  ``CNT_EARLY_DROPPED``   early data packets dropped with a wait
14  ``CNT_STALE``           data packets of another collective, malformed packets
15  ``CNT_EJECTED``         engine packets ejected by the router and dropped
16  ``CNT_HOST_COLL_BIT``   new host packets whose collective bit was cleared
17  ``CNT_MEM_ERROR``       AXI error responses
==  ======================  ==================================================

The C header ``sw/include/kz_ar_regs.h`` gives the addresses and fields.

Reset
-----

A reset of the engine alone clears every queue, buffer, record and counter and
leaves it disabled. While it is in reset every TREADY it drives is low and every
TVALID is low, the memory master issues and accepts nothing (RREADY and BREADY
low), and PREADY is low, so no APB
access completes. An APB
access in the first cycle after reset is served normally. The memory side of
the engine's AXI4 port is reset with the engine, as AXI4 has one reset for both
ends of an interface, so no answer to a request made before the reset reaches
it after. A packet that was
crossing into the router when the reset came is left open at the router, which
closes it with a poisoned tail when the next first beat arrives (Kolwezi-RTR
interface specification, section "Local interface"). The collective that was
running ends at the other members with an abort, because this engine answers
their packets with aborts until firmware enables it again.

Coinciding events
-----------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - An ack of the stream and a retransmission expiry
     - the ack counts as a reply, so the expiry does not count toward the limit
   * - The last write response of a phase and an abort packet
     - the abort ends the collective, which does not complete
   * - A doorbell and an error that halts the engine
     - the doorbell is taken, because the halt shows a cycle later, and its
       descriptor is flushed with status ``FLUSHED``
   * - A firmware abort and the completion of the running collective
     - the collective completes, and the abort then flushes the queue and halts
   * - A ``CTRL`` write that sets abort and halt clear
     - the clear acts first, then the abort, so the engine ends halted with
       cause ``FIRMWARE``
   * - Halt clear and an abort packet
     - an abort that reaches the scheduler after the clear halts the engine
       again. One that reaches it in the same cycle as the clear is relayed
       and remembered but does not halt the engine (a known weakness)
   * - Two abort packets for different collective numbers
     - both end what they cover, and each is relayed once
   * - A read of ``COMPL`` and a new record
     - the read pops the oldest record, the new one is kept
   * - A counter write and an event of that counter
     - the counter restarts from the event's increment
