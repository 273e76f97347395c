Kolwezi-RTR all-reduce engine microarchitecture
===============================================

``kz_ar`` is built around two streams. The transmitter sends the current
phase's data packets to the ring successor, and the receiver takes the
predecessor's packets into a receive buffer, combines them in sequence order
with the node's own operands through the reduction unit and writes the results
to memory. A result that the transmitter will send on at the next step goes
straight into its forward queue. The scheduler turns each descriptor into a
list of phases, plans each phase and holds its context still while the
transmitter and the receiver run it. The port sits between the host, the
router's local port and these two units, and the memory master serves every
memory request over one AXI4 port. Everything runs on the router's clock with
one asynchronous active-low reset.

This page describes how the RTL is built. Ports, packet formats, rules and
registers as seen from outside are in the Kolwezi-RTR all-reduce engine
interface specification and are not repeated here.

::

                 +---------------------------------------------------------------------+
  host_in  ----->| kz_ar_port                                                          |---> rtr_in
  host_out <-----| (host and reinjection buffers, packet turns, egress split)          |<--- rtr_out
                 |      | eng_rx                                      ^ eng_tx         |
                 |      v                                             |                |
                 | kz_ar_rx ----------- reply, control packets ---> kz_ar_tx           |
                 | (classification,                                 (walk, window,     |
                 |  receive buffer, --- forward, produced --------->  issue, forward   |
                 |  kz_ar_rx_ack,                                     queue, control   |
                 |  kz_ar_combine --- kz_ar_reduce)                   queue, output)   |
                 |      | operand reads, result writes                | send reads     |
                 |      v                                             v                |
  AXI4 <-------->| kz_ar_mem (read arbiter, write table, copy job)                     |
                 |                                                                     |
  APB4 --------->| kz_ar_regs <-----> kz_ar_sched (queues, kz_ar_sched_plan,           |
  irq_o <--------|  (settings,         kz_ar_sched_flood, halt)                        |
                 |   counters)         phase and stop to tx, rx and mem,               |
                 |                     classification state to rx                      |
                 +---------------------------------------------------------------------+

Units
-----

The file list is ``rtl/kz_ar.f``.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Module
     - File
     - Job
   * - ``kz_ar``
     - ``rtl/allreduce/kz_ar.sv``
     - top level, wiring, counter events gathered for the registers
   * - ``kz_ar_port``
     - ``rtl/allreduce/kz_ar_port.sv``
     - host ingress and reinjection buffers, packet turns into the router,
       collective bit, egress split between engine, host and drop
   * - ``kz_ar_pkt_buf``
     - ``rtl/allreduce/kz_ar_pkt_buf.sv``
     - store-and-forward buffer of whole packets (three in the port)
   * - ``kz_ar_sched``
     - ``rtl/allreduce/kz_ar_sched.sv``
     - descriptor queue and checks, collective numbers, phase list, phase
       context, completion FIFO, errors, stop, flush, halt, first-error
       record, relay memory, classification state for the receiver
   * - ``kz_ar_sched_plan``
     - ``rtl/allreduce/kz_ar_sched_plan.sv``
     - chunk size, stream totals and next region of one phase
   * - ``kz_ar_sched_flood``
     - ``rtl/allreduce/kz_ar_sched_flood.sv``
     - abort jobs and one abort packet per distinct ring neighbour
   * - ``kz_ar_regs``
     - ``rtl/allreduce/kz_ar_regs.sv``
     - APB4 slave, settings, descriptor staging, commands, status, counters,
       interrupt
   * - ``kz_ar_counters``
     - ``rtl/allreduce/kz_ar_counters.sv``
     - 32-bit saturating event counters, one source each, in two 16-bit halves
   * - ``kz_ar_tx``
     - ``rtl/allreduce/kz_ar_tx.sv``
     - send stream of the phase, two issue stages, data source of each packet
   * - ``kz_ar_tx_walk``
     - ``rtl/allreduce/kz_ar_tx_walk.sv``
     - piece ranges of the send chunks, one piece offered per cycle
   * - ``kz_ar_tx_window``
     - ``rtl/allreduce/kz_ar_tx_window.sv``
     - sequence numbers, acks and waits, resend table and marks,
       retransmission timer, retry limit
   * - ``kz_ar_tx_fwd``
     - ``rtl/allreduce/kz_ar_tx_fwd.sv``
     - forward queue of results to send on
   * - ``kz_ar_tx_ctrl``
     - ``rtl/allreduce/kz_ar_tx_ctrl.sv``
     - control packet queue, fed by the scheduler and the receiver
   * - ``kz_ar_tx_queue``
     - ``rtl/allreduce/kz_ar_tx_queue.sv``
     - packet queue with a stale mark per entry (resend and new queues)
   * - ``kz_ar_tx_out``
     - ``rtl/allreduce/kz_ar_tx_out.sv``
     - packet choice at each boundary, read buffer, flit generator, output
       FIFO, send counters
   * - ``kz_ar_rx``
     - ``rtl/allreduce/kz_ar_rx.sv``
     - input register, classification, receive buffer and slots, open and
       early maps, replies and aborts to the other units
   * - ``kz_ar_rx_ack``
     - ``rtl/allreduce/kz_ar_rx_ack.sv``
     - ack snapshot and timing, one-shot control packets, receive timeout,
       probes, probe limit
   * - ``kz_ar_combine``
     - ``rtl/allreduce/kz_ar_combine.sv``
     - receive-order walker, operand reads and buffer, flit issue into the
       reduction unit, result queue, write requests and beats, forwarding,
       phase progress
   * - ``kz_ar_reduce``
     - ``rtl/allreduce/kz_ar_reduce.sv``
     - reduction of one flit pair per cycle, fixed latency
   * - ``kz_ar_reduce_fp``
     - ``rtl/allreduce/kz_ar_reduce_fp.sv``
     - one floating-point adder lane (four fp32 and eight bf16 instances)
   * - ``kz_ar_mem``
     - ``rtl/allreduce/kz_ar_mem.sv``
     - read arbitration, AXI4 bursts, read order, write table and
       write-before-read, write data, copy job, quiet after a stop
   * - ``kz_fifo``, ``kz_ram_1r1w``, ``kz_rr_arbiter``
     - ``rtl/common/``
     - shared with the router
   * - ``kz_ar_pkg``
     - ``rtl/allreduce/kz_ar_pkg.sv``
     - configuration, packet fields, bundles, unit interfaces, helpers

The configuration ``Cfg`` sizes most queues and buffers below. Its defaults are
the only legal values, and several units stop elaboration, or the simulation at
time zero, when a size breaks the relations they rely on (the receive buffer
must be two windows and match the ack bitmap, the operand slots must fill the
memory tag, queue depths must be powers of two).

Signals between units
---------------------

Every hand-over between units is one of three kinds. Streams of flits and
memory requests use valid and ready, with valid held and the payload stable
until taken, which the units assert. Events (errors, replies, aborts, done
flags of a copy) are one-cycle pulses. The phase context is a register that
holds still for the whole phase, and the state the receiver classifies with is
registered in the scheduler.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Signal
     - From, to
     - Protocol
   * - ``eng_tx`` (``kz_ar_flit_t``)
     - ``kz_ar_tx`` to port
     - valid and ready, whole packets. The port marks the first beat of each
       engine packet and keeps the packet's turn until its last beat.
   * - ``eng_rx``, ``eng_rx_first``
     - port to ``kz_ar_rx``
     - valid only. The receiver ties ready high and never stalls the router's egress.
   * - ``phase`` (``kz_ar_phase_t``)
     - scheduler to transmitter and receiver
     - register. Valid and stable for the whole phase, low for at least one
       cycle between two phases.
   * - ``stop``
     - scheduler to transmitter, receiver and memory master
     - level, from the cycle after an error until the completion record
   * - ``send_done``, ``recv_done``
     - transmitter, receiver to scheduler
     - levels while the phase is valid, latched by the scheduler
   * - ``copy``, ``copy_start``, ``copy_done``
     - scheduler to memory master and back
     - job registers with a start pulse, a done pulse
   * - ``mem_idle``
     - memory master to scheduler
     - combinational from the master's registers
   * - ``tx_error``, ``rx_error``, ``mem_error`` (``kz_ar_error_t``)
     - window, ack unit, memory master to scheduler
     - one-cycle pulses from registers, with cause, peer and step
   * - ``abort_in`` (``kz_ar_abort_in_t``)
     - receiver to scheduler
     - one-cycle pulse from a register per abort packet taken
   * - ``reply`` (``kz_ar_reply_t``)
     - receiver to window
     - one-cycle pulse from a register per ack or wait taken
   * - ``sched_ctrl``, ``rx_ctrl`` (``kz_ar_ctrl_t``)
     - flood and ack unit to the control queue
     - valid and ready. The receiver's ready depends on the queue count
       alone.
   * - ``fwd``, ``fwd_seq``, ``fwd_room``
     - combine path to forward queue
     - valid and ready per flit, room for a whole piece as a level
   * - ``produced`` (``seq_t``)
     - combine path to transmitter
     - pieces of the phase whose write the memory master has taken and whose
       forward decision is made
   * - ``rd_req``, ``rd_data`` (x2)
     - combine path (client 0) and transmitter (client 1) to memory master
     - valid and ready for requests, data with the requester's slot as tag,
       data ready tied high in both clients
   * - ``wr_req``, ``wr_data``, ``wr_done``
     - combine path to memory master
     - valid and ready, a pulse per write response of the phase
   * - ``cur``, ``finished``, ``early``, ``next_coll``, ``next_first``,
       ``done_last``, ``done_prev``, ``answer``, ``halted``, ``halt_coll``,
       ``halt_cause``
     - scheduler to receiver
     - registers, or gates of registers
   * - ``settings`` (``kz_ar_settings_t``)
     - registers to all units
     - registers
   * - ``desc``, ``coll_start``, ``abort``, ``halt_clear``, ``compl_pop``
     - registers to scheduler
     - registered one-cycle pulses in the cycle after the access, fields held
       beside them
   * - ``events`` (``kz_ar_events_t``)
     - port, transmitter, receiver, scheduler, memory master to registers
     - one-cycle pulses, one bit per counter, from registers except the
       port's two, which are gates of its stream handshakes

The phase handshake
~~~~~~~~~~~~~~~~~~~

The scheduler loads ``phase`` in one cycle with everything the phase needs:
collective number, phase, ring size and rank, successor and predecessor, the
region and chunk size, the stream totals (``send_total``, ``recv_total`` and
``send_first``, the packets of the step-0 send), the piece count and the last
piece's length, both addresses, type and operation. The transmitter and the
receiver start their streams in the first cycle the phase is valid. Each raises
its done level once its side is complete. The transmitter is done when every
packet it sent is acknowledged (at once for a stream of zero packets), and the
receiver when every expected packet has been combined and every result write
has its response. The scheduler latches both, clears ``phase.valid`` and plans
the next phase while it is low. A falling ``phase.valid`` flushes the
transmitter and closes the receiver's stream.

``stop`` is the only way to end a phase early. Every unit drops its queued work
on it, withdraws any request not yet taken, and frees its slots. The memory
master does not cut the bus. It drains the data of reads it has issued and
finishes open write bursts itself with zero strobes, and then reports idle. The
scheduler keeps ``stop`` high for at least four cycles before it looks at
``mem_idle``, so that every unit has let go of its requests first.

Port
----

``kz_ar_port`` holds three ``kz_ar_pkt_buf`` instances of two packets each (18
beats): the host ingress buffer, the reinjection buffer and the host egress
buffer. A packet buffer is a flop FIFO with counts of end beats written and
read, and its output shows a packet only once the writer has marked its end
beat, that is while the two counts differ. The router's late TREADY then only
enables the read count. A packet
therefore always leaves in consecutive cycles. On ingress the end is TLAST or
the ninth beat. Each beat keeps the host's own TLAST, and that is what the
router sees, so a ninth beat without TLAST still reaches it without one. The
buffer is chosen by TUSER ``reinject`` of the first
beat. The collective bit of a new host packet is cleared on its way in and
counted.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Holds
   * - ``live_q``
     - high from the second cycle out of reset. Every TREADY and buffer write
       is gated by it.
   * - ``in_open_q``, ``in_reinject_q``, ``in_beats_q``
     - host ingress packet open, its buffer, its beat count
   * - ``source_q``
     - the source that owns router ingress until its last beat (none,
       reinjection, host, engine)
   * - ``engine_turn_q``
     - the engine goes next when host and engine both wait
   * - ``engine_open_q``
     - an engine packet has started and its next beat is not a first beat
   * - ``egress_q``
     - the class of the packet on egress (host, engine, drop), taken from its
       first beat

Router ingress picks a source only at a packet boundary. A whole packet in the
reinjection buffer wins. Otherwise host and engine alternate when both wait,
and either goes alone. The pick is combinational in the cycle the boundary is
free, so a waiting engine packet reaches the router in the same cycle as its
first flit leaves the transmitter, and the first beat of a host packet is
presented in the cycle after its last beat entered the buffer. Once a source is
presented it keeps TVALID until its last beat, which is what the router's
ingress needs during an epoch change. A reinjected packet that becomes whole
while another packet is presented waits for that packet only.

Egress is classified on the first beat. The collective bit sends the packet to
the engine, the collective bit with ``reinject`` drops it (counted in
``CNT_EJECTED``), and anything else goes to the host egress buffer. The class
is combinational from the first beat into TREADY and is kept in ``egress_q``
for the rest of the packet. The engine's TREADY is always high and an engine
packet never waits. A host packet is shown on host egress in the cycle after
its last beat entered the host egress buffer.

Scheduler
---------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Work
   * - ``SchedIdle``
     - latches the communicator from the registers each cycle, the start
       cycle included, and a start takes its first phase from the registers.
       Starts the
       next descriptor when enabled, not halting, the queue is not empty, the
       completion FIFO has room and no abort arrives in that cycle.
   * - ``SchedCheck``
     - alignment, count, type and operation codes, ring sizes and ranks
   * - ``SchedRange``
     - byte length, end addresses, piece count and last piece length
   * - ``SchedOverlap``
     - overlap of source and destination when they are not equal
   * - ``SchedDecide``
     - ends with ``DESCRIPTOR`` on a bad descriptor. Otherwise starts the
       first phase, or the copy job, or finishes at once (every ring of one,
       in place).
   * - ``SchedPlanStart``, ``SchedPlan``
     - runs the planner on the phase's region and loads the phase context
   * - ``SchedOpen``
     - phase valid, waits for both done levels, then picks the next phase of
       the list or finishes
   * - ``SchedCopy``
     - waits for the copy job
   * - ``SchedFinish``
     - waits for memory to be idle and the completion FIFO to have room,
       writes the record
   * - ``SchedStop``
     - ``stop`` high, at least four cycles, then memory idle, then the record
       with the cause
   * - ``SchedFlush``
     - one ``FLUSHED`` record per queued descriptor as the FIFO has room, each
       with the next collective number
   * - ``SchedHalted``
     - refuses doorbells until halt clear. A doorbell that landed in the cycle
       the halt began is flushed from here.

The phase list is a six-bit mask with the reduce-scatter of dimension d at bit
d and its all-gather at bit 5 - d, each set when the ring has more than one
member. An empty list means the copy. The region of a reduce-scatter is saved
per dimension, because the all-gather of that dimension runs on it.

``kz_ar_sched_plan`` finds c = ceil((b - a)/k) with a restoring divider, one
quotient bit per cycle, and then walks the k chunks at two cycles each to pick
up the sizes of the two chunks that set the totals (the node's own chunk and
the one after it). This keeps a divider and a multiplier out of every stage.
Leading zeros of the region size go four bits per cycle. The divider takes 24
cycles for a region of 2^20 pieces or more and as few as 6 for an empty one,
and a plan takes that plus 5 + 2k cycles, between 15 and 61. The plan sits
between two phases and counts in the time of a short collective. The first
phase context is valid 6 cycles plus the plan after the descriptor starts, and
between two phases the context is invalid for the next phase's plan plus one
cycle.

The failure of the running collective is one priority encoder: the
transmitter's retry limit, the receiver's probe limit, a memory error, the
firmware abort, a cleared enable, a bad descriptor, and last an abort packet
for this collective or an earlier one. An abort packet for a later collective,
and any abort with nothing running, is a halt request instead. It sets
``halting_q``, which refuses doorbells from the next cycle, and
``halt_pending_q``, which sends the scheduler to ``SchedFlush`` as soon as it
is idle. The first-error record is written by whichever comes first and kept
until halt clear.

``kz_ar_sched_flood`` takes abort jobs (collective, cause, origin) into a queue
of four. The neighbour list is the successor and predecessor of every dimension
whose ring has more than one member, and a node that appears twice is sent to
once. The comparisons that find the duplicates are registered (``distinct_q``),
because the communicator does not change during a collective. One abort packet
leaves per accepted control request, lowest neighbour first. The engine's own
abort always finds room, because a relay is taken only while two entries are
free. The relay memory in the scheduler holds the collective numbers of the
first four aborts sent or relayed since the last halt clear, fills from the
bottom and is emptied only by halt clear and reset. An abort that reaches the
scheduler in the cycle of a halt clear is checked against the emptied memory,
so it is relayed once and remembered in the first entry.

The receiver classifies on registered state of the scheduler. ``early`` names
the next phase of the running collective while a phase is open, and the phase
about to open while the scheduler checks the descriptor or plans.
``next_first`` names the first phase of the next collective when a descriptor
is queued and every packet of the running one has been received and written.
``done_last`` and ``done_prev`` are the last two collectives completed, cleared
by a write of ``COLL_START``. ``answer`` carries the collective and phase that
waits and answers report.

Registers
---------

``kz_ar_regs`` decodes the address in the APB setup phase into registered
selects (``select_q``, ``refused_q``), so every access completes in its first
access cycle with no wait state. The first cycle after reset also loads the
decode, which covers an access whose setup phase fell in the reset. A doorbell
is refused on the scheduler's ``desc_ready`` and a ``COLL_START`` write on its
``busy`` in the access cycle, and both, like abort, halt clear and the pop of
``COMPL``, reach the scheduler as registered one-cycle pulses in the next
cycle. Settings written below their minimum store the minimum.

The 18 counters are ``kz_ar_counters``, which count as the router's
``kz_counters`` with one source each. A count shows an event two cycles after
its pulse, saturates at all ones, and a clear loads the increment of its own
cycle and no event is lost. Each count is two 16-bit halves with a registered
flag that the low half is all ones: the high half adds that flag and the event,
so no add is wider than 16 bits and the count is read with no adder.
``IRQ_STATUS`` bits are sticky with a new cause winning over its clear, and
``irq_o`` is a register of status and enable. The completion interrupt
therefore rises three cycles after the scheduler writes the record.

Transmitter
-----------

The transmitter is a small pipeline with the window beside it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Work
   * - walk
     - ``kz_ar_tx_walk`` offers the next new piece of the stream with its
       step, one per cycle
   * - stage 1
     - a marked resend from the window, or else a new piece when the window
       lets it be numbered, its data source is ready and the second stage will
       have room. Result in ``issue_q``, with the low half of its read
       address.
   * - stage 2
     - takes a read-buffer slot and issues the memory read (``rd_req_q``)
       with the rest of its address added, or
       keeps the forward-queue slot, and pushes the packet into the resend or
       new-packet queue of ``kz_ar_tx_out``
   * - output
     - at each packet boundary a control packet, else a resend whose data is
       in, else a new packet whose data is in and whose window is open. The
       flit generator runs one cycle ahead of a three-entry output FIFO.

The data source of a new packet is decided in stage 1. Step 0 reads memory, the
source for the first reduce-scatter that runs and the destination otherwise. A
later step sends receive sequence number ``recv_seq_q`` (the send sequence
number minus ``send_first``). It is taken from the forward queue when the
queue's head holds it, or read back from the destination once the combine path
reports its write requested and its forward decision made (``produced``) and it
is not about to enter the queue. A queue head below ``recv_seq_q`` was read
back already and is skipped. Resends always read memory. A resend of a later
step waits until its piece's write has been taken, because its first send may
have come from the forward queue before that. The memory master then holds the
read until the write's response, which keeps the rule that a piece is read back
only after its write is answered.

With nothing else waiting, a packet whose data is in the forward queue reaches
the router five cycles after stage 1 takes it (stage 2, the new-packet queue,
its registered ready, the generator, the output FIFO). A packet that reads
memory has its AR on the bus four cycles after stage 1 (stage 2, the request
register, the memory master's holding register and arbiter, its AR register).

A new packet is admitted to stage 1 only when stage 2 can finish it at once,
with two free entries in the new-packet queue and, unless it comes from the
forward queue, three free read slots. A new packet stuck in stage 2 would
otherwise keep out the resend that the window is waiting for. Resends need one
read slot. Neither take is gated by a flush, which keeps ``phase.valid`` and
``stop`` off these paths. A packet taken or queued in the flush cycle is
dropped with the rest of the stream, and the stream's base addresses are kept
in registers from its start, so a read issued in that cycle still has them.

Walker
~~~~~~

A step generator turns step t into the send chunk's index, (r - t) mod k in a
reduce-scatter and (r + 1 - t) mod k in an all-gather, counting down from the
first. A three-stage bounds pipeline forms j x c as two partial sums of shifted
chunk sizes, adds the region base, and clips the end to the region. The ranges
wait in a queue of four. The walker loads the head range into registers of its
own (piece, bound, step, and whether the piece is the range's last) and offers
one piece per cycle from them, so stage 1 sees the piece straight from a
register. Empty chunks are dropped at the head of the queue. Whether a piece is
its range's last is compared a piece ahead, and the late take of stage 1 only
enables the registers. Steps are computed ahead, and a run of short steps never
starves the issue stage.

Window
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Holds
   * - ``seq_next_q``
     - the next sequence number to number at stage 1
   * - ``sent_q``
     - new packets that have left, which must leave in sequence order
   * - ``acked_q``, ``bitmap_q``
     - acknowledged count and the last bitmap
   * - ``waiting_q``
     - a wait from the successor, until the next ack of the stream
   * - ``table_q``
     - 16 entries (piece, step, source, last), written as each new packet
       leaves, indexed by its number modulo 16
   * - ``mark_q``, ``pick_q``
     - resend marks per entry and the oldest mark, registered
   * - ``offer_q``, ``offer_entry_q``
     - the pick a cycle later, with its table entry, as offered to stage 1
   * - ``timer_q``, ``retry_q``, ``failed_q``
     - retransmission timer, expiries in a row without a reply, retry limit
       reached
   * - ``replied_q``
     - a reply of the stream since the last expiry
   * - ``reply_q``, ``match_q``
     - the reply as it arrives, then matched to the stream

New packets are numbered up to two windows (32) ahead of the acknowledged
count, so that their reads overlap the window, and leave only while fewer than
16 are sent and unacknowledged and no wait is pending. A reply is registered
once as it arrives and once more after it is matched to the stream and its
count compared with the full acknowledged and sent counts. The update then
works on a few low bits. An ack counts if it lies within the packets sent. An
older one reordered behind a newer one is ignored, and a whole-phase ack ends
the stream. An expiry marks every sent packet that the bitmap does not show, or
only the oldest while waiting, and the oldest mark is offered to stage 1 in
every cycle. The marks of an expiry are set a cycle after it, from the state
then, to keep the timer's compare off the pick. A wait counts only while sent
packets are unacknowledged. With none out it is a late copy about a packet
acknowledged since, and no ack would come to end it. The mark search is a
rotation by the acknowledged slot and a priority encoder over 16 bits,
registered into ``pick_q``. The pick is offered a cycle later with its table
entry read into ``offer_entry_q``, so stage 1 computes the resend's receive
sequence number and address from registers. An offer whose mark an ack or a
take has cleared since is withdrawn. A marked entry is never rewritten,
because a new packet only goes into an acknowledged slot. For two cycles after
an expiry sets its marks the offer comes from the old marks and is held back,
and a taken offer leaves two idle cycles before the next.

The timer runs while packets are unacknowledged, the stream is live and the
limit has not been reached. Progress of the ack and an expiry restart it. An
expiry without an ack or wait of the stream since the last one (or in its own
cycle) counts, an expiry that does not count restarts the row, and the expiry
that would reach ``RETRY_LIMIT`` raises the error instead of a resend, with the
successor as peer and the oldest packet's step. Once the limit is reached the
window offers no pick and the output starts no packet until the stop empties
its queues.

Forward queue
~~~~~~~~~~~~~

``kz_ar_tx_fwd`` has eight slots of one piece (eight flits). Results are
written in receive order, and a slot is claimed by the first flit of its piece.
Stage 1 takes slots in the same order, or skips one whose piece was read back.
A slot stays busy until the packet built from it has left, which can be after
later slots are free, and every slot has its own busy and ready bits for that
reason. ``fwd_room`` tells the combine path whether a whole piece still fits,
which it decides once per piece. A flush drops the pieces not yet issued and
the rest of a piece being written, and ``stop`` frees every slot but the one of
a packet that is leaving.

Control queue and output
~~~~~~~~~~~~~~~~~~~~~~~~

``kz_ar_tx_ctrl`` is a queue of four one-flit control packets with two push
ports. The scheduler's abort packets may take any entry and the receiver's only
while two are free, so the receiver's ready is exact from the count and an
abort still finds room. Both may push in one cycle.

``kz_ar_tx_out`` holds the resend and new-packet queues of 16 entries each
(``kz_ar_tx_queue``). A flush marks their entries stale instead of emptying
them. The output then frees their slots in order and sends nothing. A packet
whose stream is gone, or which the ack has overtaken while it waited, is
dropped at the boundary in the same way. The read buffer has 16 slots of one
piece, taken lowest free first and freed in any order. Read data returns in
request order with the slot as its tag, and a slot is complete at its last
beat. Body flits are read from the read buffer or the forward queue one cycle
before they enter the output FIFO. The FIFO count plus the flit in flight give
the generator's credit, so the port's ready never reaches the generator.
Whether a queue head's data is in is registered, and a head follows the
previous packet's last flit in the next cycle, because a boundary is never
closer than two cycles to the last head. New packets are reported to the window
as sent a cycle late, from a register, to keep the window's table off the
choice. ``stop`` empties the queues and the read buffer but lets a packet that
is leaving finish from its slot, which it frees at its end as usual.

Receiver
--------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work on a packet whose head is taken from egress in cycle 0
   * - 1
     - head in ``in_q``. Classified on its fields and the scheduler's state, a
       receive slot reserved for data that may be stored (``pick_q``), loaded
       into ``pkt_q``.
   * - 2
     - head in ``s2_q``. A one-flit packet is decided here, as the last flit
       below.
   * - 3 to n + 2
     - body flit i of n (from 1) in ``s2_q`` in cycle i + 2, written into the
       receive buffer at its slot
   * - n + 2
     - last flit: length, duplicate and room checks on current state, stored
       into the open or early map, or dropped with the slot given back. Ack,
       wait, abort and answer one-shots, replies and aborts to the other units
       and the counter events are registered at the end of this cycle.
   * - n + 3
     - the stored piece is visible to the ack snapshot and the combine path

The reply or abort of a one-flit packet reaches the window or the scheduler in
cycle 3. The decision at the last flit is made again on current state because
the phase can open, the piece can be stored by an earlier copy, or a stop can
come while the packet arrives. An early packet whose phase opened meanwhile
joins the open map. A head that finds a packet unfinished drops it and frees
its slot, and a packet cut at the router never holds one. A copy of a packet
already stored is a duplicate, and forces an ack, also when no slot was free
for it. This happens while the ack count is capped below a stored packet: the
sender sees that packet as missing and sends it again, and all 32 slots can be
taken by then.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Holds
   * - ``open_q``
     - the open stream is running
   * - ``consumed_q``, ``count_q``, ``run_q``
     - packets combined, packets stored in order, and their difference
   * - ``stored_q``, ``map_q``
     - the open map: one bit and one slot number per sequence number modulo
       32
   * - ``early_stored_q``, ``early_map_q``, ``early_held_q``, ``early_coll_q``,
       ``early_phase_q``
     - the early map of the next phase, 16 entries, and which phase it holds
   * - ``free_q``, ``pick_q``
     - free slots and the lowest one, registered a cycle ahead of its use
   * - ``ahead_q``
     - slots the open stream can still claim (advertised count minus
       consumed, at most 16), registered for the early room check
   * - ``all_stored_q``
     - every expected packet is stored in order

When a phase opens, the early map becomes the open map. Early entries beyond
the new stream's total go back to the free mask. A slot is taken for every data
packet that may be stored, as its head is classified, and a one-flit data
packet takes none. It is malformed anyway.

Ack unit
~~~~~~~~

``kz_ar_rx_ack`` builds the ack from a registered snapshot of the stream. Its
count is ``consumed`` plus the in-order run, capped at 16 minus the early
packets held, and its bitmap is the stored bits above the count. The snapshot
shows a change two or three cycles late and stays true while it ages, because
its count is never above what is stored. The unit keeps the count and bitmap
of the last ack sent, and an ack is due when the snapshot differs from them and
``ACK_COALESCE`` cycles have passed since the last one (since the phase opened,
for its first). The phase's last packet and a phase opened with early packets
held send it at once, once the snapshot differs. A duplicate sends it at once
even unchanged, because its sender may have lost the last ack.
Acks wait while an early packet is in flight, because the count must not move
between the early room check and the update of ``early_held``.

The control output is one register. One-shot packets from the packet path
(waits, whole-phase acks, answers, aborts) take it when it is free and are
dropped otherwise, ahead of the stream's ack and probe, which stay pending. The
receive timeout counts while the open stream misses packets, restarts on each
packet stored, and sends a probe to the predecessor on expiry. Any answer from
the predecessor or a stored packet clears the count of unanswered probes, and
an expiry with ``RETRY_LIMIT`` probes unanswered raises the probe limit once.

Combine path
~~~~~~~~~~~~

``kz_ar_combine`` walks the phase's receive order (the chunks (r - t - 1) mod k
of a reduce-scatter or (r - t) mod k of an all-gather, step by step). The chunk
offset j x c, the range and its clip are formed in a chain of registers that
load in every cycle from the chunk index, which holds still from the start of
a step until its pieces are walked, and the walker waits in its scale, low and
high states until the chain has settled. An adder whose result only some
states take is shared by synthesis with the others, with the state decode in
front of one long ripple, which is why no add sits in a state. In a
reduce-scatter the walker issues the operand read of each piece up to 32 pieces
ahead of the one being combined, into the operand slot of its sequence number
modulo 32. A read is staged with the low half of its address, and the request
register takes it with the rest of the address a cycle later. The piece at the
head goes when its packet is stored, its operand is in and the write stage is
free. Its flits are read one per cycle from the receive buffer and the operand
buffer, and reach the reduction unit a cycle later. In an all-gather the
operand is zero and the unit passes the received flit.

Flit tags (first and last flit, sequence number, and whether the transmitter
will send the piece on) wait in a side queue beside the reduction unit and
leave with its ``valid_o``, so the queue does not depend on the unit's latency.
Results enter a result queue of ``ReduceLatency`` + 4 = 9 flits. A result
leaves it once the write path has taken it and, when it is forwarded, the
forward queue too. Credits count issued flits against the queue, so the
reduction unit, which cannot stall, never overruns it. Only pieces whose
receive sequence number is below ``send_total`` - ``send_first`` are sent on at
all, and such a piece is forwarded when the forward queue has room as its first
flit reaches the head of the result queue. The decision is made there and not
at issue because the queue's room counts only what it has been handed.

The transmitter may read a piece back once ``produced`` covers it, and
``produced`` is the smaller of the write requests taken and the forward
decisions made. Counting the write requests alone would let a piece be read
back a few cycles before it entered the forward queue.

The low half of a piece's write address is added when its job is written
into the table, and the write request is staged at the piece's first flit
with it. The rest of the address is added a cycle later. The request
reaches the memory master two cycles after the first flit issues. Write beats
pair two result flits into 256 bits. The phase is received when the count of
write responses equals ``recv_total``. ``stop`` withdraws every request at the
end of its first cycle.

Reduction unit
--------------

``kz_ar_reduce`` takes one pair of 128-bit flits per cycle, as four int32 or
fp32 lanes or eight bf16 lanes, and returns the result a fixed 5 cycles later
without a stall.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - Floating-point sum
     - Integer sum, maximum, minimum, pass
   * - 0
     - operands into the input register. Beside it, each lane orders its
       operands by magnitude and finds the exponent distance.
     - operands into the input register
   * - 1
     - align the smaller operand, sticky bits from a mask beside the shifter,
       addend inverted for a subtraction
     - one magnitude compare per 16-bit half, NaN checks, pick registered
   * - 2
     - add the significands
     - pick of each half, or the sums of the two 16-bit halves with the carry
       out of the lower one kept
   * - 3
     - normalize, with a limit bit that stops the shift at the smallest
       normal exponent
     - the kept carry added into the upper half
   * - 4
     - round to nearest even and special values, then the output register
     - output register
   * - 5
     - ``valid_o``
     - ``valid_o``

The compare of the direct path is shared by the types. Each 16-bit half
compares its magnitude bits, and an fp32 or int32 word combines the two halves,
while a bf16 element uses its half alone. NaN inputs of either float type give
the canonical quiet NaN, and the max of +0 and -0 is +0 and the min -0 because
the sign decides first. ``kz_ar_reduce_fp`` keeps subnormals by treating
exponent 0 as 1 without the hidden bit, and a round carry moves into the
exponent, which turns the largest subnormal into the smallest normal and the
largest finite into infinity. The same module is the fp32 lane (23 mantissa
bits) and the bf16 lane (7).

Memory master
-------------

Every request is one piece and becomes one INCR burst of up to four 32-byte
beats with ID 0, so read data and write responses come back in request order,
and two in-order queues tell whose they are.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register or queue
     - Holds
   * - ``held_q`` (x2)
     - one read request per client, held until the arbiter grants it
   * - ``ar_q``, ``aw_q``
     - the address channels, registered
   * - ``u_read_order``
     - one entry per read in flight (requester, tag, beats), 32 deep
   * - ``u_read_skid``, ``u_write_skid``
     - two-beat buffers on R and W
   * - ``table_addr_q``, ``table_valid_q``
     - one flop row per write in flight, 16, freed in order by the responses
   * - ``u_write_order``
     - length and source of each accepted write, for the W beats
   * - ``discard_q``, ``fill_q``, ``quiet_q``
     - reads to drain, write bursts to finish and responses to wait for after
       a stop
   * - ``copy_*_q``
     - the copy job of a collective whose rings are all of one
   * - ``live_q``
     - high from the second cycle out of reset. RREADY and BREADY are gated
       by it.

Reads of the combine path, the transmitter and the copy job are arbitrated
round robin, and a read is issued only while fewer than 32 are in flight. A
held read waits while any outstanding write covers its piece, which one
comparator per table row decides in parallel. Write beats follow their burst's
address, and strobes cover only the piece's bytes in the last beat. Any
response with bit 1 set counts as an error. Each erroneous transaction gives
one error pulse, and a read and a write error in one cycle leave one pulse
owed. The copy job reads each piece and writes it from its own read data, and
the write client waits while it runs. The copy addresses step by the piece with
the carry into bits 47:23 taken from the step before, and no carry runs through
41 bits in one cycle.

Buffers and macros
------------------

.. list-table::
   :header-rows: 1
   :widths: 18 26 18 38

   * - Buffer
     - Instance
     - Size
     - Storage
   * - receive buffer
     - ``u_rx.u_buffer``
     - 256 x 128 bits (32 packets)
     - ``kz_ram_1r1w``, four ``fakeregfile_128x64`` in two banks of two
       columns
   * - operand buffer
     - ``u_rx.u_combine.u_operands``
     - 128 x 256 bits (32 pieces)
     - ``kz_ram_1r1w``, four ``fakeregfile_128x64`` side by side
   * - forward queue
     - ``u_tx.u_fwd.g_bank[*].u_buffer``
     - 2 x 32 x 128 bits (8 pieces)
     - two ``kz_ram_1r1w``, three ``fakeregfile_32x46`` each
   * - read buffer
     - ``u_tx.u_out.g_read_bank[*].g_column[*].u_read_buffer``
     - 4 x 32 x 128 bits (16 pieces)
     - four ``kz_ram_1r1w``, three ``fakeregfile_32x46`` each
   * - host buffers
     - ``u_port.u_host_buf``, ``u_reinject_buf``, ``u_host_out_buf``
     - 18 beats each
     - flops (``kz_fifo``)
   * - packet queues
     - ``u_tx.u_out.u_retx_queue``, ``u_new_queue``
     - 16 entries each
     - flops
   * - resend table
     - ``u_tx.u_window.table_q``
     - 16 entries
     - flops
   * - control queue, output FIFO
     - ``u_tx.u_ctrl``, ``u_tx.u_out.u_out_fifo``
     - 4 and 3 flits
     - flops
   * - result and side queues
     - ``u_rx.u_combine``
     - 8 entries each
     - flops
   * - descriptor queue, completion FIFO, abort jobs
     - ``u_sched``
     - 4 each
     - flops

With ``KZ_ASAP7_MACROS`` defined, ``kz_ram_1r1w`` maps a 32-word buffer of up
to 138 bits to ``fakeregfile_32x46`` macros and a buffer of 64, 128 or 256
words of up to 256 bits to banks of 64-bit register files of 64 or 128 words,
with the bank of a read registered for the output mux. The forward queue and
the read buffer are cut into 32-word banks for that reason, and the read buffer
into one column per flit of a beat, where a body flit reads one column of one
bank. The engine holds 18 ``fakeregfile_32x46`` and 8 ``fakeregfile_128x64``.
In simulation the behavioural model returns X in a cycle without a read and on
a read of the word being written. No buffer reads a word in the cycle it is
written, because a receive slot is read only after its packet is stored, a
forward slot only after it is issued, and a read slot only after it is
complete.

Throughput
----------

The engine takes one flit per cycle from egress and sends one per cycle into
ingress, and every stage between keeps that rate.

In, the receiver's ready is tied high. Classification needs one cycle per head,
the buffer takes a flit per cycle, and the decision at the last flit uses only
registers and the packet's fields. Back-to-back packets of any length pass
without a gap. A slot is always free for a packet the window lets in. The
sender never has more than 16 packets beyond the acknowledged count, the ack
count is capped at 16 beyond the combined count minus the early packets held,
and an early packet is kept only while the early packets, plus one, plus the
slots the open stream can still claim stay within 32. The combine path issues a
flit per cycle while pieces are stored and their operands are in. A flit takes
``ReduceLatency`` + 3 = 8 cycles from its issue to its pop (a cycle into the
reduction unit, 5 in it, a cycle into the queue and the pop), and the result
queue holds one flit more, so its credits never stop the issue while results
leave at one per cycle.

Out, the generator makes one flit per cycle from registers, the read buffer or
the forward queue, and a new packet's head follows the last flit of the
previous one. Control packets take a packet boundary and never a cycle inside a
data packet.

The window covers the ack loop. A stream of full pieces sends 16 packets of 9
flits, 144 cycles, before it needs the first packet's ack. Counted from the
RTL, the successor's ack of a packet enters the router nine cycles after the
packet's last flit left the router's egress there, if its transmitter is at a
packet boundary. Our window has the new count six cycles after the ack's flit
leaves the router's egress here. With our last flit eight cycles after the
head, the engines take 23 of the 144 cycles, and the stream runs at full rate
while the network's delay both ways, the coalescing time and the wait for the
successor's packet boundary stay within about 120 cycles.

The buffers cover a memory latency of 100 cycles. The combine path keeps up to
32 operand reads ahead, 256 cycles of combining at eight flits per piece. The
transmitter numbers packets up to 32 ahead of the acknowledged count and holds
16 read slots, 128 cycles of sending. The memory master allows 32 reads of 128
bytes in flight, about 41 bytes per cycle at 100 cycles, against the 32 bytes
per cycle of the R channel, which the operand reads and the read-backs of a
reduce-scatter share. 16 writes in flight give about 20 bytes per cycle against
the 16 that one result flit per cycle needs. The forward queue keeps most
results from being read back at all.

Timing
------

``syn/kz_ar.sdc`` constrains the engine at 1,876 ps (533 MHz). The router's
local port is split with the router, as the table gives, and every other port
but the clock and reset has 400 ps of input and output delay. The minimum delays
are 100 ps on the ports toward the router and 40 ps on the others.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Signal
     - Budget
   * - ``rtr_in_req_o`` TVALID, TLAST and TUSER
     - valid by 900 ps
   * - ``rtr_in_req_o`` TDATA
     - valid by 1,300 ps
   * - ``rtr_in_rsp_i`` TREADY
     - arrives at 1,300 ps
   * - ``rtr_out_req_i``
     - arrives at 400 ps
   * - ``rtr_out_rsp_o`` TREADY
     - valid by 900 ps

The RTL was shaped for that clock in these places.

* Every control decision of the transmitter works on registers: the oldest
  resend mark is registered and offered with its table entry a cycle later,
  an expiry's marks are set a cycle late, replies are matched and compared
  over two register stages, the walker's piece ranges come from a
  three-stage bounds pipeline and its piece from registers of its own that
  the late take only enables, the ready of each
  queue head and the report of a sent packet to the window are registered,
  the takes of stage 1 ignore the flush, the window's next sequence number
  takes the late new-packet take as a select rather than as the carry of its
  increment, and the generator works a cycle ahead of the output FIFO with a
  credit instead of the port's ready.
* The receiver registers each flit before it classifies it, and the free slot,
  the early room and the ack snapshot come from registers a cycle ahead.
* The planner divides one bit per cycle, and the combine walker and the
  transmit walker build j x c from shifted partial sums over several cycles,
  in registers that load in every cycle, so no multiplier or divider sits in
  a stage and no adder is shared between states. The scheduler adds the 49-bit
  range ends of a descriptor in two halves over two of its check states, with
  the adders outside the state machine so that synthesis cannot share one
  ripple adder between the states. The planner's rounding, chunk walk and
  totals work the same way: each add, subtract and compare loads a register
  of its own in every cycle, from registers that hold still, a cycle before
  the state that takes it, and a plan keeps its cycle count.
* The reduction unit orders the float operands before its input register,
  keeps the sticky mask beside the shifter and the subtraction's inverter in
  the align stage, and rounds after its last pipeline register. Its int32 sum
  adds two 16-bit halves and carries into the upper half a stage later,
  because a full 32-bit add after the pick register missed the clock where
  that register drives long wires.
* Every piece address of a read or write request (base plus 128 times the
  piece number) is added in two halves of the piece number, a cycle apart.
  The carry out of the second half picks the address bits above the piece
  number from two values formed when the phase starts, so no carry runs
  further than 12 bits in a cycle, whatever adder synthesis builds.
* The order of two collective numbers and the window's check that an ack
  lies between the acknowledged and sent counts take their borrows in
  halves: the sign of the collective difference comes from two upper-half
  subtracts chosen by the lower half's borrow, and the ack's high bits are
  compared for equality with the acknowledged count's, plus the low borrow.
  The abort check puts the first in front of a wide fan-out.
* Counts that a late ready or take moves are kept as two counts that each
  only step up (the packet buffers' ends written and read, the walker's
  queue pointers), because synthesis built an up-and-down count as one adder
  with the late signal choosing its operand.
* The memory master registers AR and AW, puts two-beat skid buffers on R and
  W, compares every write row in parallel, and splits the copy address carry.
* The flood registers its duplicate compares, the registers decode the address
  in the setup phase, and command pulses, events and the interrupt leave from
  registers.

Three paths go from inputs to outputs without a register: the egress class from
``rtr_out_req_i`` into ``rtr_out_rsp_o.tready``, the ingress buffer choice from
``host_in_req_i`` into ``host_in_rsp_o.tready``, and the APB read data from
``apb_req_i.paddr`` into ``apb_rsp_o``. The egress class path has the 500 ps
between the router's request at 400 ps and TREADY by 900 ps, and the other two
have the 1,076 ps left between two 400 ps budgets.

Assertions
----------

Each module carries its assertions at its end, outside synthesis, and they run
in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Checks
   * - ``kz_ar_port``
     - router ingress and host egress held until taken, an engine packet
       whole once started, a whole reinjected packet picked first and no new
       first beat while one waits, no TREADY or TVALID in reset, TLAST only
       at a packet's end, no collective bit on a new host packet
   * - ``kz_ar_pkt_buf``
     - whole-packet count within the depth, never whole and empty, output
       held until taken
   * - ``kz_ar_sched``
     - queue and FIFO within their depths and never pushed full, phase context
       stable while valid and low for a cycle between phases, phase only while
       running and not stopped, halt kept until a halt clear and doorbells
       refused while halting, no start while halted or with the FIFO full,
       control request held, stop only in ``SchedStop``, copy start only in
       ``SchedCopy``, completion only with memory idle, planner free at its
       start, room for the own flood, each relay once with a free entry,
       relay memory filled from the bottom and holding only the new entry
       after a halt clear, a start latching the communicator written last
   * - ``kz_ar_sched_plan``
     - start only when idle, ordered region, legal ring, divider within its
       24 bits, remainder below k,
       chunk covering the region, totals within the region, next region
       inside this one, done a pulse
   * - ``kz_ar_sched_flood``
     - request held, job count within the depth, pending set only shrinks,
       pop only of a job
   * - ``kz_ar_regs``
     - APB4 protocol, no wait state after reset, PSLVERR only on completion
       and with zero data, decode held through the access, one select,
       doorbell and ``COLL_START`` taken only on the state of their access,
       pop only of a record, commands are pulses, settings at least their
       minimum and changed only by a write, interrupt bits set and sticky,
       ``irq_o`` registered
   * - ``kz_ar_tx``
     - issue within two windows, read request held and known, output held,
       phase stable, new packets numbered within the stream's total and a
       later step at the number its receive order gives, never a resend and
       a new packet together, never a take and a skip of one forward slot
   * - ``kz_ar_tx_walk``
     - take only when valid, range queue within its depth, ranges ordered,
       the piece inside its range
   * - ``kz_ar_tx_window``
     - at most 16 sent and unacknowledged, issue within two windows, sent in
       order, a wait held only with packets out, take only of a valid pick,
       pick and marks only of unacknowledged packets, error a pulse, nothing
       sent after the limit, the limit only after an expiry with no reply
   * - ``kz_ar_tx_fwd``
     - input held, take and skip only of a ready head and never both, free,
       drop and read only of issued slots, a piece at most eight flits, one
       sequence number per piece
   * - ``kz_ar_tx_ctrl``
     - no underflow, both pushes fit, count within the depth, the scheduler's
       request held and stable
   * - ``kz_ar_tx_queue``
     - no overflow, no underflow
   * - ``kz_ar_tx_out``
     - control first at a boundary, no packet started while the stream has
       failed, nothing acknowledged sent, new packets
       only in the window, one head per cycle, read slots allocated with room,
       read data only for a used slot, frees only of complete slots, body
       count within the piece, registered ready heads true, resends from
       memory, output held and known,
       output FIFO never overrun
   * - ``kz_ar_rx``
     - whole packets, maps and free mask disjoint, slots counted, early count
       matches its map, reservations only of free slots, buffer reads only of
       the stored head, no write into the slot being read, consumption in order, run and counts consistent,
       advertised count never above the stored count, at most 16 early
       packets, room for a window
   * - ``kz_ar_rx_ack``
     - control register held, ack count never above the stored count and
       within the window, no stream ack equal to the last one without a
       duplicate between, no control packet in reset, a one-shot and a stream
       packet never together, error once
   * - ``kz_ar_combine``
     - read, write and forward requests held or withdrawn only by ``stop``,
       issue only of a stored piece with its operand, pops in order, pending
       reads within 32, operand data only into an empty slot, result queue
       never overrun and covered by its credits, every result tagged and the
       side queue within its depth, write responses never ahead of requests
   * - ``kz_ar_reduce``
     - a delay stage for the carry, controls known, legal type and operation,
       fixed latency, no extra valid, known results for known operands
   * - ``kz_ar_reduce_fp``
     - valid known, known results, operands follow the ordering stage, sum
       normalized unless at the smallest exponent
   * - ``kz_ar_mem``
     - at most 32 reads and 16 writes on the bus, no response without a
       transaction, channels held until taken, client requests held and one
       piece, write data last flags, bursts of one piece with ID 0 inside a
       4 KiB page, strobes full before the last beat and a run from byte 0 in
       it, no read issued over an outstanding write, copy started alone,
       write table count, response codes known, nothing valid or ready in
       reset
