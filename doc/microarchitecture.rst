Kolwezi-RTR microarchitecture
=============================

Kolwezi-RTR is an input-queued wormhole router with seven input ports, one
shared table-lookup pipeline, a separable allocator, a crossbar and seven output
ports. Each input port buffers its three lanes in flops and keeps a record per
buffered packet, which holds the packet's route once it is computed. The
allocator sees only registered state: the front flit of each input lane, the
output credit counters and its own ownership flags. Its grants go back to the
input ports in the same cycle, and its crossbar setting is registered for the
next one. The tables sit in two single-port RAMs that the lookup pipeline shares
with the reconfiguration controller. Everything runs on one clock with one
asynchronous active-low reset.

This page describes how the RTL is built. Ports, flit and header formats, the
register map and the routing rules as seen from outside are in the Kolwezi-RTR
interface specification, and are not repeated here.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Module
     - File
     - Job
   * - ``kz_router``
     - ``rtl/top/kz_router.sv``
     - top level, wiring, link state of port 0 (the enable bit)
   * - ``kz_input_port`` (x7)
     - ``rtl/input/kz_input_port.sv``
     - three lanes, binding, route compute with the control-message rules,
       lookup handshake, reroute, resident count changes, credit return, events
   * - ``kz_input_lane`` (x3 per port)
     - ``rtl/input/kz_input_lane.sv``
     - flit FIFO, packet records, front register, pending credits, poisoned
       tail on a drop
   * - ``kz_route_minimal`` (x7)
     - ``rtl/input/kz_route_minimal.sv``
     - minimal torus directions from the programmed radices
   * - ``kz_route_lookup``
     - ``rtl/route/kz_route_lookup.sv``
     - bank choice, one round-robin grant per bank, entry decode into a route
   * - ``kz_route_table``
     - ``rtl/route/kz_route_table.sv``
     - two table banks and the dead-node bitmap
   * - ``kz_ram_1p``
     - ``rtl/common/kz_ram_1p.sv``
     - one-port RAM, behavioural model or the ASAP7 macro
   * - ``kz_reconfig_ctrl``
     - ``rtl/reconfig/kz_reconfig_ctrl.sv``
     - bank states and epochs, resident counts, table and bitmap access for the registers
   * - ``kz_mailbox``
     - ``rtl/reconfig/kz_mailbox.sv``
     - control-message transmit register, fault reports, receive FIFO
   * - ``kz_allocator``
     - ``rtl/alloc/kz_allocator.sv``
     - wrapper of the three allocation units below
   * - ``kz_vc_alloc``
     - ``rtl/alloc/kz_vc_alloc.sv``
     - output pick, output VC allocation and ownership, drain latch, reroute
   * - ``kz_sw_alloc``
     - ``rtl/alloc/kz_sw_alloc.sv``
     - switch allocation, lane priority and fairness, crossbar setting
   * - ``kz_deadlock_detector``
     - ``rtl/alloc/kz_deadlock_detector.sv``
     - blocked-head counters of all input lanes, for recovery and the escape
       timeout
   * - ``kz_crossbar``
     - ``rtl/xbar/kz_crossbar.sv``
     - 7x7 data switch with header rewrite
   * - ``kz_output_port`` (x7)
     - ``rtl/xbar/kz_output_port.sv``
     - output register, credit counters, drain discard, held-head counts
   * - ``kz_link_monitor`` (x6)
     - ``rtl/link/kz_link_monitor.sv``
     - hold and settle timing of one link
   * - ``kz_local_if``
     - ``rtl/local/kz_local_if.sv``
     - wrapper of ingress and egress, mailbox flits in and out
   * - ``kz_local_ingress``
     - ``rtl/local/kz_local_ingress.sv``
     - AXI4-Stream slave into the adaptive lane of port 0, throttling, mailbox
       flit into the control lane
   * - ``kz_local_egress``
     - ``rtl/local/kz_local_egress.sv``
     - adaptive and escape egress buffers and the AXI4-Stream master
   * - ``kz_regs``
     - ``rtl/regs/kz_regs.sv``
     - APB4 slave, configuration, mailbox commands, interrupt
   * - ``kz_counters``
     - ``rtl/regs/kz_counters.sv``
     - saturating event counters with clear
   * - ``kz_event_fifo``
     - ``rtl/regs/kz_event_fifo.sv``
     - pending events per type and the event FIFO
   * - ``kz_fifo``, ``kz_rr_arbiter``
     - ``rtl/common/``
     - flop FIFO and round-robin arbiter
   * - ``kz_pkg``
     - ``rtl/pkg/kz_pkg.sv``
     - types, configuration, register addresses

The file list is ``rtl/kz_router.f``. The two reduced builds are selected with
``Cfg.DetourTable`` and ``Cfg.ControlRelay`` (or the macros ``KZ_DETOUR_TABLE``
and ``KZ_CONTROL_RELAY``). Without the detour table the entries are 12 bits
wide and the region flag is forced to 0. Without the control relay, the input
ports send every control flit that arrives on a network port to the mailbox.

Pipeline
--------

A head flit that reaches an input port's pins in cycle 0 goes through the
following stages when nothing else competes for them.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Cycle
     - Head outside a fault region
     - Head that needs a table
   * - 0
     - flit written into its lane FIFO, header copied into a new packet record
       and into the route-compute register
     - same
   * - 1
     - ``kz_route_minimal`` on the registered header, route written into the
       record and the front register at the end of the cycle
     - lookup request, bank choice, round-robin grant per bank, RAM read
   * - 2
     - output pick, VC allocation and speculative switch allocation, grant and
       credit take, crossbar setting registered
     - RAM data decoded into a route, written into the record and the front
       register
   * - 3
     - FIFO read from the registered grant, crossbar, header rewrite, output
       register
     - allocation
   * - 4
     - flit on the output pins
     - FIFO read, crossbar, output register
   * - 5
     -
     - flit on the output pins

A table is needed by escape and control heads, by adaptive heads while the
current bank has its region flag set, and by adaptive heads that have used their
hop budget. The zero-load latency is therefore 4 cycles per hop outside a fault
region and 5 inside, link excluded.

As an example, take a one-flit adaptive packet for node x=1, y=0, z=0 that
arrives on port X- of node 0 in a torus with radix 4 in X. In cycle 0 the lane
accepts the flit, and because the port's route-compute register is free, the
header goes straight into it. In cycle 1 ``kz_route_minimal`` finds an X offset
of 1 in a ring of 4, so the only candidate is X+, and the route is stored. In
cycle 2 the front register shows a routed head. The allocator picks X+, whose
adaptive VC is free and has credits, and grants the VC and the switch in the
same cycle. Because the flit is also the tail, the output VC is not marked
busy, and one credit of X+ adaptive is taken. In cycle 3 the input lane pops
the flit, the crossbar increments its hop count, and the flit enters the output
register of X+, which drives it on the link in cycle 4.

Body flits need only switch allocation, because their input lane already holds
the output VC, and stream at one flit per cycle behind the head. An output VC is
freed at the end of the cycle in which its tail wins the switch, and the next
packet in the same input lane has had its route computed while the previous one
was buffered. Back-to-back packets on one lane, one-flit packets included,
therefore leave at one flit per cycle.

The local port adds two stages at ingress and three at egress. An AXI4-Stream beat accepted in
cycle *a* is checked in cycle *a*\ +1 and reaches port 0's input in cycle
*a*\ +2. A one-flit packet in port 0's output register in cycle *t* is shown on
the egress stream in cycle *t*\ +3, behind egress's own output register. A
packet that a node sends to itself therefore shows on egress 9 cycles after its
beat was accepted.

Signals between units
---------------------

The bundles are packed structs of ``kz_pkg``, apart from the parked, grant,
recovery, reroute, timeout and credit-take vectors and the link state. The table gives the source and sink of each and the
cycle in which it is valid, counted as in the pipeline table.

.. list-table::
   :header-rows: 1
   :widths: 20 28 52

   * - Struct
     - From, to
     - Timing
   * - ``kz_flit_t``
     - link or ingress to input port
     - written into the lane FIFO at the end of the cycle it is valid (cycle 0)
   * - ``kz_flit_t``
     - input port to crossbar (``xbar_flit_o``)
     - combinational FIFO read in the cycle after a grant (cycle 3)
   * - ``kz_flit_t``
     - crossbar to output port
     - combinational in cycle 3, registered into the output register
   * - ``kz_credit_t``
     - input port to the upstream output port
     - one pulse per lane and cycle, from the pending counter and the pop of
       the cycle, both registered, gated by ``tx_live``
   * - ``kz_lookup_req_t``
     - input port to ``kz_route_lookup``
     - combinational from registers in cycle 1, granted (``lookup_gnt``) in the
       same cycle
   * - ``kz_lookup_rsp_t``
     - ``kz_route_lookup`` to input port
     - cycle 2, combinational from the lookup pipeline register, the RAM output
       and the bitmap, stored at the end of cycle 2
   * - ``kz_route_t``
     - inside the response, the packet record and the front
     - stored per packet from route compute until the tail leaves
   * - ``kz_vc_front_t``
     - input lane to allocator
     - a register per lane, not combinational from this cycle's grant
   * - ``parked``
     - input lane to allocator
     - a register per lane beside the front, set when the route of the front
       packet was made with none of its ports live
   * - ``commit``
     - ``kz_reconfig_ctrl`` to allocator
     - registered, high for one cycle after an accepted commit
   * - ``grant``, ``recover``, ``timeout``
     - allocator to input port
     - combinational in the allocation cycle (cycle 2). A timeout does not
       meet a grant of its lane.
   * - ``reroute``
     - allocator to input port
     - from registered state only, not with a grant of its lane
   * - ``credit_take``
     - allocator to output port
     - combinational in cycle 2, counted at its end
   * - ``kz_credit_state_t``
     - output port to allocator
     - the credit counters, registered
   * - ``kz_xbar_sel_t``
     - allocator to crossbar
     - registered at the end of cycle 2, used in cycle 3
   * - ``kz_node_cfg_t``
     - ``kz_regs`` to all units
     - registers
   * - ``kz_bank_t``, region, current epoch
     - ``kz_reconfig_ctrl`` to lookup, input ports (``bank_i``), ingress,
       mailbox, registers
     - registered, new values from the cycle after a bank command
   * - ``kz_bank_t`` (``bank_next``)
     - ``kz_reconfig_ctrl`` to input ports (``bank_next_i``)
     - combinational from registers, the bank states of the next cycle
   * - ``change``
     - ``kz_reconfig_ctrl`` to allocator and ingress (``epoch_change_i``)
     - registered, changes together with the bank states
   * - ``rx_live``, ``tx_live``
     - link monitors (port 0 a register of the enable bit) to input and output
       ports, allocator, lookup, mailbox and registers (``link_live_i`` is
       ``tx_live`` of ports 1 to 6)
     - registers
   * - ``kz_resident_delta_t``
     - input and output ports to ``kz_reconfig_ctrl`` (``count_o``, 14 of
       them)
     - combinational, one cycle's changes, summed at the end of that cycle
   * - ``kz_drain_status_t``
     - ``kz_reconfig_ctrl`` to registers
     - registered, two cycles after a change is presented
   * - ``kz_cfg_req_t``, ``kz_cfg_rsp_t``
     - ``kz_regs`` to ``kz_reconfig_ctrl`` and back
     - one-cycle pulses, both from registers
   * - ``kz_port_events_t``, ``kz_out_events_t``, ``kz_local_events_t``,
       ``kz_mbox_events_t``
     - input ports, output ports, ingress and egress, mailbox to ``kz_regs``
     - one-cycle pulses from registers, at most one per field and cycle
   * - ``kz_mbox_cmd_t``
     - ``kz_regs`` to ``kz_mailbox``
     - send and pop are registered one-cycle pulses in the cycle after the
       access, with the fields held beside them
   * - ``kz_mbox_status_t``
     - ``kz_mailbox`` to ``kz_regs``
     - combinational from the mailbox registers and FIFO
   * - ``kz_flit_t`` (``mbox_flit``), ``mbox_ready``
     - ``kz_mailbox`` to ingress, ready back
     - the flit from the holding register until ``mbox_ready``, which is
       combinational in the cycle ingress takes it
   * - ``kz_flit_t`` (``mbox_rx_flit``), ``mbox_rx_credit``
     - port 0's output register to ``kz_mailbox`` through ``kz_local_if``,
       credit back
     - control-lane flits of port 0's output register, one credit pulse per
       cycle from a register

Two more structs give layouts rather than signals. ``kz_header_t`` is the
header in the low 48 bits of a head flit, which route compute, ingress and
egress read and the crossbar rewrites. ``kz_entry_t`` is a table entry
({detour, up, down}). The AXI4-Stream and APB bundles go only to the pins.

The route of a packet (``kz_route_t``) has these fields.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - ``ports``
     - candidate outputs (bit 0 is the local port)
   * - ``down``
     - candidates taken from the down mask, which set the phase bit on leaving
   * - ``lane``
     - output lane
   * - ``discard``
     - dead destination, drop the packet at the input
   * - ``eject``, ``eject_cause``
     - the packet goes to port 0 with the cause written (lost escape path or
       escape timeout)
   * - ``to_local``
     - the packet goes to port 0 and is not counted as blocked
   * - ``stamp``, ``epoch``
     - a table routed the packet, and the epoch of the bank read
   * - ``bound``, ``bank``
     - the packet is counted in the resident count of ``bank`` at this router

Input port
----------

Lanes and packet records
~~~~~~~~~~~~~~~~~~~~~~~~

An input port has three ``kz_input_lane`` instances of depth 16 (adaptive), 10
(escape) and 1 (control). A flit is written when it is valid, ``rx_live`` is
high and its lane passes the framing check. The lane keeps the flits in a
``kz_fifo`` and a copy of their head and tail bits in a separate array, which
lets it build the next front without reading the data array.

Each accepted head opens a packet record in a ring as deep as the lane. The
record holds the fields route compute needs (destination, hops, phase, epoch,
the neighbour bit and ``nbr_port``, and the compares with ``NODE`` and the hop
budget made as the head arrived), the binding, the route, a routed flag and a
complete flag, which is set when the packet's tail is in the FIFO. The front
packet pointer advances when a tail is granted or dropped.

The lane checks each flit against its open-packet flag. A body or tail flit
with no open packet and a head while a packet is open are discarded and their
credit is returned. A flit for a full lane is discarded without a credit,
because its sender had none. A flit with the unused lane code 3 is discarded
without a credit. All of these pulse ``link_error``.

Closing a packet on a drop
~~~~~~~~~~~~~~~~~~~~~~~~~~

The port registers ``rx_live`` and, in the cycle after it falls, tells each
lane to close its open packet (``close_q``). No flit is written in that cycle.
When the lane still holds a flit of the packet that has not been granted, the
last one is marked as a poisoned tail (``cut_q``) and leaves as one. Otherwise the lane sets a flag for a synthesized tail, and once the flits ahead
of it have gone the front shows a flit with head 0, tail 1, poison 1 and data 0
under the packet's route. Its grant pops nothing from the FIFO and returns no
credit. A lane has at most one synthesized tail at a time. Each closed packet
pulses ``truncate`` once. On port 0 the closed packet becomes complete and can
be shown.

Front register
~~~~~~~~~~~~~~

``front_o`` is a register. The lane computes two candidate values each cycle,
one for the case that the front flit stays and one for the case that it leaves,
from registered state and this cycle's writes, route results, recovery, reroute
and timeout. The grant from the allocator arrives late in the cycle and only
selects between the two. When the front flit is a tail, the leaving view shows
the next packet's record, which is how the next head appears routed in the cycle
after its predecessor's tail is granted.

Each record also holds a parked flag, and the lane keeps a copy for its front
packet in a register beside the front (``front_parked_o``), prepared with the
same outcomes as the route. It is set when route compute found no live minimal
port (rule 7 below) or a detour answer had no live port, and cleared by any
other route, so the allocator can tell a head that is waiting for its first live
port from one that has lost its last.

A granted flit is popped in the next cycle (from ``grant_q``) and driven on
``xbar_flit_o`` with its lane, framing and data unchanged, apart from the poison
and tail bits of a closed packet. A packet whose route has ``discard`` set is
not shown. Once it is the front packet, the lane drops its flits one per cycle
as they are present, in cycles without a registered grant, and returns their
credits. On port 0 a head is shown only once its packet is complete, so a sender
that pauses mid-packet holds nothing outside its own node.

Binding
~~~~~~~

An escape or control head written in cycle *t* is bound by the bank states of
cycle *t*\ +1, except a neighbour message from port 0. A live bank with its
epoch binds the head (the current one, should two match), and ``bound`` and
``bank`` are written into the record in cycle *t*\ +1. A head that matches
nothing is stored unbound. When the head is already in the route-compute
register, the binding is taken from ``binding_q`` directly. Adaptive heads are
not bound at arrival.

The compare is made in cycle *t*, against the state the controller will show in
cycle *t*\ +1 (``bank_next_i``), and its result is registered in ``binding_q``
with the lane and record. A compare made in cycle *t*\ +1 would sit in front of the
lookup arbitration and the route-compute register, which is the longest path
of that cycle.

Route compute
~~~~~~~~~~~~~

Each port routes one head per cycle. The candidate register is loaded, in this
order, from a head handed back by the allocator (one pending flag per lane,
lowest lane first), from the order FIFO of 27 (lane, record) pairs, or straight
from the pins when both are empty, which gives the one-cycle route compute of
the pipeline table. The candidate is decided in this order:

1. A head for this node goes to port 0 on its arrival lane with ``to_local``
   set, without a lookup.
2. A control head from a network port with the neighbour bit set, or any
   control head from a network port when ``Cfg.ControlRelay`` is 0, goes to port
   0 on the control lane with ``to_local`` set.
3. A neighbour message from port 0 takes the port named by ``nbr_port`` on the
   control lane, unbound and without a lookup. When that port's ``tx_live`` is
   low, or ``nbr_port`` names no network port, the route is {port 0,
   ``to_local``, ``eject``, lost escape path} on the control lane.
4. An adaptive head that is bound, which means it was recovered before and was
   handed back, asks for ``LookupEscape`` on its bank and keeps the escape lane.
   This goes before the hop budget, so a head recovered by the budget is never
   recovered and counted in its bank a second time.
5. An adaptive head with ``hops >= hop_budget`` (budget not 0) asks for
   ``LookupRecover``.
6. An adaptive head asks for ``LookupDetour`` while the region flag is set.
7. Any other adaptive head takes every minimal port that is live, on the
   adaptive lane, without a lookup. With no live minimal port it takes the
   whole minimal set, its record is marked parked, and it waits, as a blocked
   head, for a link to come up or for the deadlock detector. It is also routed
   again after a link comes up or a bank is committed (see Allocation).
8. An escape or control head asks for ``LookupEscape`` with its phase, its
   ``bound`` flag and its bank.

A route found without a lookup is written into the record at the end of the
cycle. A lookup frees the candidate register when it is granted, so a port can
issue a lookup every cycle. The granted request is remembered in ``flight_q``,
which steers the response of the next cycle into the right record and writes
the port's binding into the stored route (the request's, or the current
bank at the grant for a recovery). It also raises the ``recover_hops``,
``recover_blocked``, ``dead_dest`` and ``eject`` events. A detour answer is
stored with the whole detour set, and when none of its ports is live the
record is marked parked.

A head taken by the deadlock detector (``recover_i``) has its record marked
unrouted, and a recovery register requests ``LookupRecover`` for it. The
recovery register goes before the candidate, so a
recovered head is routed again two cycles after it was taken and can allocate
in the third.

A head handed back by ``reroute_i`` has its record marked unrouted and its
pending flag set, and it is decided again by the rules above with the live
links of that time. The pending flag is set at the end of the handback cycle,
so a head written in that cycle into an idle port is loaded into the candidate
register first. An adaptive head inside a fault region asks for
``LookupDetour`` again. An escape or control head looks up its bound bank again. A
head taken by ``timeout_i`` on the escape or control lane keeps its record, and
its route becomes {port 0, ``to_local``, ``eject``, escape timeout} with its
lane and binding kept. The new route shows in the front register in the next
cycle. The adaptive lane does not time out.

``kz_route_minimal`` works per dimension. The ring offset is the coordinate
difference, plus the radix when the difference is negative. The plus direction
is taken when twice the offset is at most the radix, the minus direction when
it is at least the radix, and both at exactly half an even ring. A dimension
with radix 1 gives no ports. There is no divide.

Resident counts and events
~~~~~~~~~~~~~~~~~~~~~~~~~~

``count_o`` is combinational. Per bank it adds one for a binding in the cycle
after the head is written and one for a recovery lookup granted while a current
bank exists, and it subtracts one for each bound tail that leaves, in its pop
cycle (the cycle after the grant) or its drop cycle. A port presents at most two
increments and three decrements of a bank in one cycle.

The event pulses are registered. ``truncate``, ``eject_timeout`` and ``eject``
can arise on several lanes in one cycle. Each keeps a small count of pulses
owed and sends one per cycle. An ejection is counted when its route is stored,
not when it leaves.

Credit return
~~~~~~~~~~~~~

Each lane has a pending-credit counter. It is zero while ``tx_live`` is low, is
loaded with the lane's free slots in the cycle ``tx_live`` rises, and afterwards
adds one for each popped or dropped flit and for each flit discarded for a
framing error. The lane sends one pulse per cycle while the counter is not zero
or a flit is popped or dropped in that cycle, and the pulse takes one from the
counter. The pop and the drop come from registers (``grant_q`` and the front
register), so the credit pin sees a few gates after a flop. The credit of a
framing error comes from the pins and goes through the counter, one cycle later.
Nothing is sent in the rise cycle, because the free slots loaded then already
count that cycle's pop. A synthesized tail returns nothing.

A one-flit adaptive packet written in cycle 0 is routed in cycle 1, granted in
cycle 2, and popped in cycle 3, which is also the cycle of its credit. Upstream,
the credit is counted at the end of the cycle it arrives and can be taken again
in the next one, and a take in cycle *A* puts the flit on the link in cycle
*A*\ +2. The loop is therefore 2 + L + 3 + L + 1 = 2L + 6 cycles for such a head,
one less for a body flit that moves straight on and one more for a head that
needs a lookup.

Route lookup
------------

``kz_route_lookup`` serves the seven ports with one pipeline per bank. In cycle
1 each request chooses its bank. Detour and recovery requests read the current
bank. Escape and control requests read the bank they are bound to, with no
epoch compare, because a bank stays live while a head is counted in it. One
``kz_rr_arbiter`` per bank grants one port, and its winner's address
(destination bits 11:1) goes to the RAM in the same cycle. A bank whose port the
reconfiguration controller uses in that cycle (``bank_busy_i``) grants nothing,
and its requesters retry.

A request with no bank to read is granted at once without a RAM read and
answered in cycle 2 with a fixed route. An unbound escape or control request
and a recovery with no current bank get {``eject``, lost escape path, port 0,
``to_local``} on the request's lane (the escape lane for a recovery), unbound.
A detour request with no current bank gets an empty route and is parked.

In cycle 2 the read word's half is selected by destination bit 0, the dead-node
bit of the destination is read from the bitmap, and the route is formed from
the live links (``tx_live`` of the network ports).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Route
   * - Detour
     - The ports are the whole detour mask, on the adaptive lane, unbound and
       without a stamp, and the allocator picks only live ports from it. When
       no port of the mask is live, the response sets ``parked``, and so does a
       detour request with no current bank, which gets an empty set. A dead
       destination sets ``discard``.
   * - Escape
     - The legal set is the down mask in phase 1 and both masks in phase 0,
       masked by the live links. The ports are the legal set, ``down`` is its
       part in the down mask and the lane is the request's. A dead destination
       sets ``discard``, and an empty legal set gives ``eject`` with the lost
       escape path cause and ``to_local`` on port 0.
   * - Recover
     - As escape in phase 0 on the current bank, on the escape lane.

Each escape and recovery answer read from a RAM is stamped and bound with that
bank and its epoch, a discard or an ejection included, because the input port
counts the head in that bank either way. The bank and epoch stored with the
route are those of the bank at grant time, so a commit that lands before the
head leaves changes neither its stamp nor the meaning of its phase. Each
ejection carries the lost escape path cause.

Table banks and RAM
-------------------

``kz_route_table`` holds two banks, each one ``kz_ram_1p`` of 2,048 words. A
word holds two entries. The entry of index *i* sits in word *i*/2 (rounded
down), in the upper half when *i* is odd. An entry is {detour, up, down} with
six bits each, so a word is 36 bits (24 bits in the build without the detour
table). The reconfiguration controller and the lookup pipeline share each RAM
through a mux in which the controller wins, and the lookup pipeline does not ask
while the controller holds the bank.

``kz_ram_1p`` is a one-port RAM with a one-cycle synchronous read. In
simulation it is a behavioural model whose output becomes unknown in a cycle
without a read, as the macro's does, so a consumer that samples it at the wrong
time shows up as X. Synthesis defines ``KZ_ASAP7_MACROS``, and the wrapper then
instantiates ``fakeram7_2048x39`` for a 2,048-word RAM up to 39 bits wide. The
spare columns are written with zeros and ignored on reads. Any other size stops
elaboration with an error, because there is no macro for it.

The macro has no write mask, so a single-entry write is a read-modify-write of
its word, done by the reconfiguration controller. A bank being written must be
free, so the lookup pipeline cannot read a word in the middle of its update.

The dead-node bitmap is 128 words of 32 bits in flops, reset to all live. Bit
*i* of word *w* marks node 32\ *w* + *i*. It has three read ports, one per bank
for the lookup pipeline and one for ingress, and one write port for the
controller.

Reconfiguration controller
--------------------------

``kz_reconfig_ctrl`` holds the state, epoch and region flag of both banks,
keeps the resident counts, and performs one operation at a time for the
registers. Arm requires ``enable_i``, a free named bank and another bank that
is free or carries another epoch. Commit requires ``enable_i`` and a loaded
bank, makes it current (the bank field names it when both are loaded) and turns
the old current bank into draining. Retire requires a draining bank and a
count test, and does not look at ``enable_i``. The none command is refused.

The bank states, the region flag of the current bank and its epoch
(``current_epoch_o``, 0 without a current bank) are registers. All of them
change at the end of the cycle of the bank command, and lookups, binding and
ingress see a command from the next cycle. ``change_o`` (a bank is loaded or
draining) is registered from the same next state and changes together with
the bank states. The RAM controls are driven from registers, because the lookup
arbiter uses them to hold off the bank in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 14 28 30

   * - Operation
     - Done in cycle
     - RAM port in use
     - APB wait states
   * - bank command
     - 1
     - none
     - 1
   * - table write, free bank
     - 4
     - cycle 1 (read), cycle 3 (write)
     - 4
   * - table write, other bank
     - 1, error
     - none
     - 1
   * - table read
     - 3
     - cycle 1
     - 3
   * - bitmap write
     - 1
     - none (bitmap written at the end of cycle 1)
     - 1
   * - bitmap read
     - 2
     - none
     - 2

Cycles are counted from the request pulse in cycle 0. During a table write the
word is read in cycle 1, merged with the new entry in cycle 2 and written back
in cycle 3. A table read of a live bank takes its RAM from the lookup pipeline
for one cycle.

Resident counts
~~~~~~~~~~~~~~~

``count_i`` brings a ``kz_resident_delta_t`` from each input port (index 0 to
6) and each output port (7 to 13). The increments and decrements of each bank
are summed in one registered stage and added to the 8-bit count in the next, so
a change presented in cycle *t* is in ``drain_o`` from cycle *t*\ +2. The stage
also registers whether the bank had any change, and the 24-bit event counter
adds that bit. The event counter therefore counts cycles with a change rather
than changes, and wraps.

A retire of bank *b* in cycle *t* is accepted when the bank is draining, its
registered count is zero (covering changes up to cycle *t*\ -2), the sum stage
holds no change of it (cycle *t*\ -1), and no input or output port presents an
increment for it in cycle *t*. The bank is free at the end of cycle *t*, and
done and the error bit answer in cycle *t*\ +1. Heads of its epoch written into
an input lane in cycle *t* are bound from the bank state of cycle *t*\ +1, so
they bind to no bank. Reset clears the counts and event counters and frees both banks.

Mailbox
-------

``kz_mailbox`` sits between the registers and the control lanes of port 0. Its
transmit side is one holding register of type ``message_t``, loaded from
``cmd_i`` on a send or from a pending fault report, and shown on ``tx_flit_o``
as a finished control flit until ``kz_local_if`` takes it with ``tx_ready_i``.
The header is formed as the flit leaves, and the epoch is the one current in
the cycle it is taken.

Fault reports are kept as one pending bit per network port and kind, set on
the edges of ``link_live_i`` against its registered copy and cleared while the
router or the reports are disabled. A round-robin arbiter picks the port. A
report first claims the free register for one cycle (``claim_q``, shown as TX
busy) and loads in the next unless a firmware send loads in that cycle, in
which case it claims again later. The send check uses only the register's own
valid bit. A send written against the status of the cycle before is not
refused by the mailbox.

The receive side is a ``kz_fifo`` of ``MailboxDepth`` data words. Control flits
on ``rx_flit_i`` are pushed unless poisoned. A pending-credit counter gives
``rx_credit_o`` as the egress lanes do. It is zero while disabled, loaded with
the free slots in the cycle enable rises (less a flit pushed in that
cycle), and then adds pops and dropped poisoned flits and sends one pulse per
cycle. The events ``arrival``, ``sent`` and ``report`` are registered, one cycle
after the push or the take.

Allocation
----------

``kz_allocator`` makes all its decisions in one cycle from the registered
fronts, the registered output state and the credit counters. It contains
``kz_vc_alloc``, ``kz_sw_alloc`` and ``kz_deadlock_detector``.

Requests and the output pick
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An output VC can take a head when it is free, its port's ``tx_live`` is high and
its credit count on that lane is not zero. The zero test is kept out of the
allocation path. A flag registered in the previous cycle says whether the count
stays above zero after that cycle's take. When it does not, the count can only
be 0 or 1, because credits arrive at one per cycle at most, and its low bit
gives the answer.

For a routed head without an output VC, the usable outputs are the route's
ports (port 0 alone when ``to_local`` is set) whose VC on the route's lane can
take it. The pick among them uses a credit ranking that was registered in the
previous cycle. For each pair of outputs and each lane, one bit says whether
the first had at least as many credits as the second. The pick is then a
masked select with no compare in the path, and ties go to the lower port
number.

An input lane requests the switch in one of two ways. A firm request comes from
a lane that holds an output VC, shows a body flit or a routed head, and has a
credit on the held VC, or whose held VC is marked for drain. A speculative
request comes from a routed head without a VC that has at least one usable
output. An adaptive input lane may ask for an escape output VC, which is how a
recovered head leaves. While a port's ``tx_live`` is low no head can pick it,
so only draining lanes request it.

VC allocation
~~~~~~~~~~~~~

Each output VC has a round-robin arbiter over the speculative heads that picked
it. Adaptive and control output VCs have 7 requesters, escape output VCs 14 (the
escape lane and the adaptive lane of each port). The winner holds the VC from
that cycle until its tail wins the switch, and the VC is freed at the end of
that cycle. A one-flit packet that wins VC and switch allocation together does
not mark the VC busy. A recovery or a timeout releases any VC the head holds.
Each input lane keeps its held VC as a one-hot mask over the 21 output VCs, a
flag that its head has been switched (``started_q``) and a drain flag, and each
output VC has a busy flag.

Dead outputs are handled from registered state only. When the port of a held
VC has ``tx_live`` low and the head has been switched, the drain flag is set at
the end of the cycle and is kept until the tail is switched, whatever the link
does meanwhile, and the VC stays busy until then. A drained lane requests firmly
without a credit. Its grants take no credit and carry ``drain`` in the crossbar
setting, and the output port discards the flit. A head that has not been
switched and either holds a VC on a dead port or, without a VC, has a route
whose ports are all dead gets ``reroute_o``, unless the route is ``to_local``
or parked. A parked route waits, because route compute would give it the same
set again. It leaves as soon as one of its ports comes up, or is recovered by
the deadlock detector.

A parked head can only get a new set from new links or new tables, so the
allocator registers a rescan flag in the cycle after a port's ``tx_live``
rises or ``commit_i`` is high, and in that cycle hands back every parked head
that has not been switched and still has no live port. As an example, a head
at a region router whose detour set {Y+} drops is handed back, and its detour
answer, with no live port, parks it on {Y+}. When Y+ comes back the head
leaves by it without a handback. When firmware instead commits tables that
send it by X+, the commit reaches the allocator one cycle after the command,
the head is handed back in the next cycle and takes X+ as a table hop, 8
cycles after the command in all. A rerouted head's VC is
free from the next cycle. Such a head holds no credit on the dead port, and a
reroute therefore does not meet a grant. It goes before a recovery or a timeout of the
same head.

Switch allocation
~~~~~~~~~~~~~~~~~

Switch allocation is separable, input first. Each input port chooses one
requesting lane, control over escape over adaptive. A per-port counter counts
the cycles in which the adaptive lane requested and got no grant, whether it was
chosen or not, and stops at 15. While it is at 15 the adaptive lane is chosen in
every cycle it requests, until it is granted. The count restarts on a grant, in
a cycle without an adaptive request, and when a speculative adaptive head is
chosen and not granted. A speculative head can lose VC allocation to other heads
for as long as they come, and holding the choice for it would stall the escape
lane behind it, so it only gets its turn.

A firm adaptive request, whose lane holds an output VC with a credit on a live
port, keeps its output until it is granted. It is therefore passed over for at
most 15 cycles and then loses the output's round-robin at most once to each
other input that holds a VC of that output. An output has three VCs, so there
are at most two such inputs, and the request is granted within 18 cycles. For
example, an adaptive packet whose input streams escape flits, at an output
whose escape and control VCs other inputs keep busy, gets each body flit through
within 18 cycles, whereas a counter restarted at every offer could meet the
round-robin pointing elsewhere at every offer.

Each output port has two round-robin arbiters, one for firm and one for
speculative requests. A firm request beats any speculative one. A speculative
winner's grant stands only if the same head also won VC allocation, and the
speculative arbiter's pointer moves only then, so a head that lost VC
allocation keeps its turn. An output whose speculative winner lost VC allocation
stays idle for that cycle, and the head that did win the VC asks firmly in the
next.

A winning input gets ``grant_o`` on its chosen lane and the output gets
``credit_take_o`` on the winner's output lane. The credit counters include the
take from the next cycle on. The crossbar setting (``kz_xbar_sel_t``) of each
output is registered with the input port, the output lane, ``set_phase`` (the
route's down bit for this output), the stamp and epoch, the eject flag with its
cause, the drain flag, and the route's ``bound`` and ``bank`` for the output
port's held-head count.

Deadlock detector
~~~~~~~~~~~~~~~~~

Each of the 21 input lanes has a 12-bit counter. It counts the cycles in which
the front is a routed head whose route lane is the lane's own, not routed to port
0, not granted and not rerouted, and it clears in any other cycle. The escape
and control counters count only while ``epoch_change_i`` is high. The threshold
compare uses the
incremented count and is registered, which leaves the recovery decision one gate
after the grant. A head is released in a cycle in which the compare flag is
set, the head is still blocked and it has no grant. On the adaptive lane the
release is ``recover_o``, on the escape and control lanes it is ``timeout_o``.
With a threshold of *T*, a head blocked from cycle *c* on is released in cycle
*c* + *T*. A threshold of 0 disables the detector.

A granted head is never recovered, because recovery requires the absence of a
grant in the same cycle, and a head granted earlier is no longer the front. The
recovery clears the counter, releases any VC the head holds in the same cycle
and, in the input port, marks the record unrouted. A packet therefore never
leaves partly on one lane and partly on another. Recovered heads, whose route is
on the escape lane, are not counted on the adaptive lane, and heads for port 0,
timed-out heads included, are not counted at all.

Crossbar
--------

``kz_crossbar`` is combinational. Each output takes the flit of the input named
by its registered setting and gives it the output lane of the setting. On a
head, the header is rewritten as follows.

- Leaving on a network port, the hop count is incremented, stopping at 255 so
  that a packet that wandered that far still looks over its hop budget, the
  phase bit is ORed with ``set_phase``, and the epoch is replaced by the
  route's epoch when the route is stamped.
- With the eject flag, the ejection cause of the setting is written (lost
  escape path or escape timeout). Ejected packets always go to port 0.

Payload and body flits pass unchanged.

Output ports
------------

``kz_output_port`` registers the crossbar output and drives it on the link (or
toward ``kz_local_if`` for port 0). A flit is sent only while ``tx_live`` is high
in the cycle it sits in the output register. A flit switched with ``drain``, or
switched while ``tx_live`` is low, is discarded at the register, and so is a
flit still in the register when ``tx_live`` falls. Each discarded flit pulses
``drain_flit``, and a discarded tail also pulses ``drain_packet``, at most one
of each per cycle.

Each lane has a 5-bit credit counter that adds the credit pulses while
``rx_live`` is high, subtracts the allocator's takes, and is held at zero while
``rx_live`` is low. The take arrives late in the cycle, so both possible next
counts are formed first and the take only selects between them. The counters of
port 0 count the egress buffers on the adaptive and escape lanes and the
mailbox receive FIFO on the control lane, and port 0's link state is the enable
bit.

Held heads
~~~~~~~~~~

A network port keeps the resident count of the escape and control heads it has
sent until their credits return. The escape and control lanes each have a
marker queue as deep as the far end's lane (10 and 1). Each flit switched on
such a lane without ``drain`` while ``rx_live`` and ``tx_live`` are high
pushes a marker, which
records whether the flit is a bound head and its bank. A bound head adds one
to its bank on ``count_o`` in its crossbar cycle. After ``rx_live`` rises, the
first *D* credit pulses of a lane (*D* its depth) are the far end advertising
its buffer, and each later pulse pops the oldest marker. The credit is
registered first, and a held head is subtracted one cycle after its credit
pulse. In the first cycle that ``rx_live`` is low, one cycle after ``link_up``
falls, all held heads are subtracted at once (up to 11), and credit pulses are
ignored while it stays low. Port 0 holds nothing, because ejection is
delivery.

Link monitor
------------

``kz_link_monitor`` counts the cycles since ``link_up`` was low or the router
was disabled. With ``link_up`` first high in cycle 0, ``rx_live`` is high from
cycle 33 (``LinkHoldCycles`` + 1) and ``tx_live`` from cycle 49
(``LinkHoldCycles`` + ``LinkSettleCycles`` + 1). The input lanes load their
pending counters in cycle 49 and send their first credits in cycle 50. A low
``link_up`` or enable in cycle *d* drops both flags in cycle *d* + 1. Both flags
are registers, so no pin reaches the allocator in the same cycle.
``net_ready_o`` is the enable bit.

Local interface
---------------

Ingress
~~~~~~~

``kz_local_ingress`` registers each accepted beat after the pins. In the next
cycle it classifies the beat, reads the dead-node bit of a first beat's
destination and fills in its header, and the flit then leaves from an output
register into the adaptive lane of port 0. TREADY is high while the router is
enabled, a credit is held, no poisoned tail is pending, no mailbox flit is
waiting behind a full beat register, and the beat is not a throttled first beat.
A credit is taken for every accepted beat and refunded when the beat is dropped,
so TREADY does not wait for the checks of the beat before it. A beat accepted in
cycle *a* is written only if the router is still enabled in cycle *a*\ +1.

Throttling uses one down-counter (``gap_q``). Each accepted first beat of a new
packet (not reinjected) loads it with ``THROTTLE_GAP`` - 1, and it counts down
to zero, outside epoch changes too. While ``epoch_change_i`` is high and the
counter is not zero, TREADY is low for a first beat without ``reinject``. The
counter is cleared while the router is disabled.

The mailbox flit shares the output register. It is taken (``mbox_ready_o``) when
it has a credit of port 0's control lane, which ingress counts for it, and
the beat register is empty, or a poisoned tail waits for an adaptive credit. A
waiting mailbox flit holds TREADY low while the beat register is full. The
register then empties and the flit goes within two cycles. A reinjected head pulses
``reinject`` as it is written.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Beat
     - Action
   * - first, destination inside the radices and live
     - header filled in, written as a head
   * - first, destination outside the radices
     - dropped up to TLAST, ``bad_inject``
   * - first, destination dead
     - dropped up to TLAST, ``dead_dest``
   * - body of an open packet
     - written as a body or tail flit. The ninth flit is always a tail,
       poisoned when it lacks TLAST, and the rest of the packet is dropped up
       to TLAST with ``bad_inject``.
   * - not first, no open packet
     - dropped up to TLAST, ``bad_inject`` once
   * - first while a packet is open
     - held for a cycle while a poisoned tail closes the open packet (which
       takes a credit of its own), ``bad_inject``, then treated as a new first
       beat

Egress
~~~~~~

``kz_local_egress`` keeps a flit buffer for the adaptive and the escape lane (16
and 10 deep) and a second FIFO with one entry per buffered packet, which records
whether any of its flits was poisoned. A lane with a complete packet is ready. A
round-robin pick between the ready lanes chooses the next packet when no packet
is being sent or when the current tail is taken into the output register or
dropped, so packets follow each other without a gap. The packet then streams whole. TUSER carries ``first`` on the head, and
``reinject`` (destination not this node) and the cause from the header on every
beat. ``control`` is always 0. A poisoned packet is popped one flit per cycle
without TVALID, and ``poison_drop`` pulses as its tail goes. The stream leaves
through an output register, so every bit of ``egress_req_o`` comes straight from
a flop. The register loads the next beat when it is empty or when its beat is
taken, which keeps one beat per cycle while TREADY is high and adds one cycle of
egress latency. TUSER ``reinject`` and ``cause`` are loaded with the head and
held for the rest of the packet. A lane returns a credit when one of its flits
leaves egress, that is when its beat is taken from the output register or when
it is dropped as poisoned, so a lane never holds more than its depth, the beat
in the register included. The credits start with the free slots when the router
is enabled. Elaboration stops when an egress lane is shallower than a
whole packet.

Each lane also tracks whether its last packet is open. In the first cycle in
which the registered enable is low, it marks the last buffered flit of that
packet as the tail and pushes a poisoned entry for it, so the packet is dropped
like any poisoned one. Port 0 sends nothing in that cycle, so the mark never
meets a write. The flit buffer is kept in the module rather than in
``kz_fifo``, because the close rewrites an entry already buffered.

``kz_local_if`` splits port 0's output register by lane. Control-lane flits go
to the mailbox (``mbox_rx_flit_o``) and the others to egress, and the control
credit toward port 0's output is the mailbox's ``mbox_rx_credit_i``.

Registers
---------

``kz_regs`` answers plain registers without wait states. PREADY is low in reset
and in the first cycle after it, so an access whose setup phase falls in that
cycle completes normally. It is also low while an operation of the
reconfiguration controller is outstanding. A bank command or a table or bitmap
data access is captured in its setup phase and issued as a one-cycle request in
the first access cycle, and PREADY rises with the done pulse, which also brings
the read data and the error. The table index and the bitmap word index step
after a successful data write.

Each event input (``port_events_i``, ``out_events_i``, ``local_events_i``,
the mailbox arrival, a refused bank command and the link state) is registered
once, and the counters and the event FIFO work from those registers.

``kz_counters`` holds the 13 counters. Each has up to eight sources, the seven
ports and one slot for the local interface or the mailbox, whose pulses are
added by a registered population count and then a saturating add. An event
pulse at ``kz_regs`` in cycle *t* is therefore in the counter from cycle *t*\ +3.
A clearing write loads the registered increment instead of zero, which keeps the
pulses still in the pipeline.

``kz_event_fifo`` keeps one pending port mask and one stamp per event type. An
event sets its port's bit, and the stamp is taken from the free-running 16-bit
cycle counter when the type had nothing waiting. In each cycle the lowest type
with a bit set moves its lowest port into a ``kz_fifo`` of ``EventDepth``
entries. When the FIFO is full and no entry is read in that cycle, the entry is
dropped, the sticky overflow flag is set, and a registered overflow pulse goes
to the error bit. Link edges are found by comparing the registered ``tx_live``
of the network ports with its copy one cycle older.

The error bit is a register set by an overflow pulse, a registered link error
or a registered refused bank command, and cleared by writing 1, with a new error
taking priority. ``irq_o`` is a register of the OR of status and enable.

Mailbox commands leave as registered one-cycle pulses in the cycle after the
access, with the command fields and the three payload registers beside them. A
write to ``MBOX_TX_CMD`` or ``MBOX_RX_POP`` is refused on the mailbox status of
its access cycle, and a send pulse still on its way also counts as busy.

Assertions
----------

Each module carries its assertions at its end, outside synthesis. They run in
all simulations.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Checks
   * - ``kz_router``
     - one source per open output lane, no flit on a link that is not sending,
       no TREADY or credit while disabled
   * - ``kz_fifo``
     - no overflow, no underflow
   * - ``kz_rr_arbiter``
     - one-hot grant, only to a requester, some grant whenever there is a
       request
   * - ``kz_ram_1p``
     - controls known while enabled
   * - ``kz_input_lane``
     - FIFO count matches the ungranted flits, grants only to a body or routed
       head, recovery only of a routed head without a grant, popped flit is the
       granted one, route written only into an unrouted record, discarded
       packets hidden, parked flag copied from the record, credits within the
       lane depth, no credit while ``tx_live`` is low, port 0 head shown only
       when complete, one close per
       open packet, at most one synthesized tail at a time, reroute and timeout
       only of a routed front head without a grant
   * - ``kz_input_port``
     - one lane granted per cycle, recovery only on the adaptive lane and one at
       a time, a response exactly one cycle after each lookup grant with its
       lane, order queue within bounds, pop follows grant, no reroute or timeout
       of a granted head, timeout only on the escape and control lanes,
       releases never exceed the bound packets, owed
       event counts fit, bank states equal to the next state shown a cycle
       before
   * - ``kz_route_minimal``
     - no ports for an absent dimension or for this node
   * - ``kz_route_lookup``
     - reads only a live bank not held by the controller, one grant per bank
       and port, escape reads its bound bank, response exactly when granted,
       lane and stamp epoch echoed, an ejection always has a cause, stamp equal
       to bound, a parked answer only on the adaptive lane without a stamp
   * - ``kz_route_table``
     - controller and lookup not using one bank in the same cycle
   * - ``kz_reconfig_ctrl``
     - one operation at a time, done answers a request, one RAM at a time, at
       most one current bank, writes only into a free bank, no count underflow
       or overflow, a retire frees only an empty bank, no increment into a free
       bank, a free bank's count is zero
   * - ``kz_mailbox``
     - transmit flit held and stable until taken, a report loads only into the
       empty register it claimed, receive credits plus FIFO fill within the
       depth, received flits one flit long
   * - ``kz_allocator``
     - one grant per input port, no recovery, reroute or timeout with a
       grant, timeout only during an epoch change, one take per output with a
       credit on a live port, crossbar setting follows the take, drained
       settings without a take, as many grants as takes and drained grants,
       credit flag equal to a nonzero count, counts rising by one per cycle at
       most
   * - ``kz_vc_alloc``
     - one output VC per packet, held VC stable until the tail, body flits only
       on a held VC, one owner per output VC matching its busy flag, no
       discarded route shown, one-hot pick, drain only on a held VC whose head
       was switched, reroute only without a grant or an allocation, at most one
       of reroute, recovery and timeout, no reroute of a parked head without a
       VC outside a rescan cycle
   * - ``kz_sw_alloc``
     - one chosen lane that requests, one target, adaptive chosen at the
       fairness limit, a firm adaptive request granted within 22 cycles,
       speculative grant only with VC allocation, firm requests
       first, one winner per output, drained grants firm and without a credit
   * - ``kz_deadlock_detector``
     - no release with a grant, release only of a blocked head, release
       clears the counter, escape and control releases only during an epoch
       change
   * - ``kz_crossbar``
     - selected input valid and in range, each input flit switched to one
       output
   * - ``kz_output_port``
     - depth fits the counter, count within the depth, take only with a credit,
       counters zero after a drop, send only while ``tx_live``, drained flits
       never sent, a flit sent or discarded but not both, marker queues within
       their depth, held counts never negative and within bounds, a drop
       releases every held head
   * - ``kz_link_monitor``
     - ``tx_live`` implies ``rx_live``, a low ``link_up`` clears both
   * - ``kz_local_ingress``
     - AXI4-Stream hold rules, accept only enabled and with a credit, credit
       within the depth, head framing, at most nine flits, one event per cycle,
       throttle gap kept during an epoch change, mailbox flit one control flit,
       taken only in a cycle without a write and within two cycles
   * - ``kz_local_egress``
     - lane code legal, head framing per lane, AXI4-Stream hold rules, TUSER
       first only outside a packet, no gap inside a packet, one lane at a time,
       no flit while port 0 is stopped, open packet closed after a stop, credits
       plus buffered and outstanding flits equal the depth, no control flit
   * - ``kz_regs``
     - APB4 protocol, PSLVERR only on completion, wait states only for
       controller operations, request is a pulse, legal radices, mailbox
       commands are pulses, a send only to a free register while enabled and
       with a legal port, a pop only of a waiting flit, ``irq_o`` registered,
       error bit sticky
   * - ``kz_counters``
     - no decrease without a clear, saturation holds, a clear keeps the
       increment of its cycle
   * - ``kz_event_fifo``
     - fill within the depth, no pop when empty, one entry picked per cycle
       and one whenever an event waits, waiting events kept until picked, a
       drop sets overflow, entry type never 0
