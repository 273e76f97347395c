Kolwezi-RTR interface specification
====================================

Kolwezi-RTR is a seven-port wormhole router for a 3D torus of up to 16 x 16 x 16
nodes. Six network ports face link-layer controllers, and port 0 faces the local
node through AXI4-Stream and an APB register block. Each network port carries an
adaptive virtual channel, an escape virtual channel and a one-slot control lane,
all with credit flow control. Firmware exchanges one-flit control messages over
the control lane through a mailbox in the registers. This page gives everything
that is visible at the ports and registers. Unit internals are described in
"Kolwezi-RTR microarchitecture".

The routing algorithm is Detour-UD, from "Dynamic Fault-Tolerance of an Adaptive
Router for Parallel Computers", section 3. Packets route minimal and fully
adaptive outside fault regions, follow a detour table inside them, and recover
onto the escape lane with up*/down* tables when a head is blocked too long.

Parameters
----------

The router has one configuration parameter ``Cfg`` of type ``kz_pkg::kz_cfg_t``
and takes its bundles as type parameters. The defaults are the specification's
sizes.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``AdaptiveDepth``
     - 16
     - adaptive lane buffer per input port, in flits
   * - ``EscapeDepth``
     - 10
     - escape lane buffer per input port
   * - ``ControlDepth``
     - 1
     - control lane buffer per input port
   * - ``EgressAdaptiveDepth``, ``EgressEscapeDepth``
     - 16, 10
     - egress buffers toward the local node
   * - ``LinkHoldCycles``
     - 32
     - cycles a port stays deaf after ``link_up`` was last low
   * - ``LinkSettleCycles``
     - 16
     - further cycles before the port sends flits or credits
   * - ``MailboxDepth``
     - 4
     - mailbox receive FIFO, in control flits
   * - ``EventDepth``
     - 16
     - event FIFO entries
   * - ``DetourTable``
     - 1
     - 0 removes the detour table (12-bit entries, region flag ignored)
   * - ``ControlRelay``
     - 1
     - 0 removes the hardware control relay

The two build options also follow the macros ``KZ_DETOUR_TABLE`` and
``KZ_CONTROL_RELAY`` when ``Cfg`` is left at its default. Lint and test run on
the full build and on each reduced one.

Ports
-----

Everything runs on ``clk_i``. ``rst_ni`` is an active-low reset that clears the
flops asynchronously. It must be asserted and released on a ``clk_i`` edge,
within the input budget that the timing constraints give it, because a router
reset alone changes its outputs under the capture of live neighbours.
Network ports are numbered 1 to 6 in the order X+, X-, Y+, Y-, Z+, Z-. Array
index ``i`` of the ``net_*`` ports is network port ``i+1``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - clock, 533 MHz target
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``net_flit_i[6]``
     - in
     - ``flit_t``
     - flit from the link layer
   * - ``net_credit_o[6]``
     - out
     - ``credit_t``
     - credit pulses to the upstream router, one wire per lane (bit k is lane
       k: 0 adaptive, 1 escape, 2 control)
   * - ``net_flit_o[6]``
     - out
     - ``flit_t``
     - flit to the link layer, from a register
   * - ``net_credit_i[6]``
     - in
     - ``credit_t``
     - credit pulses from the downstream router
   * - ``net_link_up_i[6]``
     - in
     - logic
     - the link layer's link state
   * - ``net_ready_o[6]``
     - out
     - logic
     - the router is out of reset and enabled
   * - ``ingress_req_i`` / ``ingress_rsp_o``
     - in / out
     - ``axis_in_req_t`` / ``axis_rsp_t``
     - AXI4-Stream slave from the local node
   * - ``egress_req_o`` / ``egress_rsp_i``
     - out / in
     - ``axis_out_req_t`` / ``axis_rsp_t``
     - AXI4-Stream master to the local node
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - ``apb_req_t`` / ``apb_rsp_t``
     - APB4 slave, 12-bit byte address, 32-bit data
   * - ``irq_o``
     - out
     - logic
     - interrupt, active high, from a register

Flits
-----

A flit (``kz_flit_t``) has these fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - the flit is present in this cycle
   * - ``lane``
     - 2
     - 0 adaptive, 1 escape, 2 control
   * - ``head``
     - 1
     - first flit of a packet
   * - ``tail``
     - 1
     - last flit of a packet (a one-flit packet has both)
   * - ``poison``
     - 1
     - the packet was cut short and must be discarded at its destination
   * - ``data``
     - 128
     - header and payload on a head flit, payload otherwise

A packet is 1 to 9 flits on one lane, and a control message is one flit. The
head flit carries the header in data bits 47:0 and payload above it. The router
rewrites only the hop count, the phase, the epoch and the ejection cause, and
never touches payload or body flits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``dest``
     - destination node, x in 3:0, y in 7:4, z in 11:8
   * - 23:12
     - ``src``
     - source node, filled in at injection
   * - 31:24
     - ``hops``
     - network links taken so far
   * - 32
     - ``phase``
     - set once an escape packet has taken a down link
   * - 36:33
     - ``epoch``
     - table epoch the packet is stamped with
   * - 37
     - ``control``
     - control message
   * - 38
     - ``neighbour``
     - control message for the next router only
   * - 39
     - ``reinject``
     - the packet was reinjected by its sender after an ejection
   * - 41:40
     - ``eject_cause``
     - why the packet was ejected (0 none, 1 lost escape path, 2 escape timeout)
   * - 44:42
     - ``nbr_port``
     - output port (1 to 6) of a neighbour control message at the router that
       sent it, 0 otherwise
   * - 47:45
     - reserved
     - written as 0 at injection and carried unchanged

Credits and link state
----------------------

Each input lane returns one credit pulse for each buffer slot it frees, and an
output port sends a flit only while it holds a credit for that lane. The
downstream buffer depths are 16 adaptive, 10 escape and 1 control flits per
network port. An input lane that owes no other credit sends the pulse in the
cycle in which the flit leaves its buffer, so the sender must not use it for a
flit that reaches the input in that same cycle. A link of one cycle or more
already ensures this.

The credit loop is the time from the cycle in which an output port takes a
credit to the first cycle in which it can take the same credit again. With L
cycles of link latency each way and no contention it depends on the flit that
used the credit at the far end:

.. list-table::
   :header-rows: 1

   * - Flit at the far end
     - Credit loop
     - L = 4
     - L = 6
   * - body or tail flit
     - 2L + 5
     - 13
     - 17
   * - head routed without a table
     - 2L + 6
     - 14
     - 18
   * - head that needs a table lookup
     - 2L + 7
     - 15
     - 19

A lane of D slots therefore carries at most D flits per loop on one link. The
table gives that bound for one-flit packets, whose loop is that of their head.
Adaptive heads outside a fault region route without a table, and so does any
head at its destination. Escape heads and relayed control heads that go on
past the far end need one.

.. list-table::
   :header-rows: 1

   * - Lane
     - Slots
     - L = 4
     - L = 6
   * - adaptive
     - 16
     - 1 flit per cycle
     - 16/18 = 0.89
   * - escape
     - 10
     - 10/15 = 0.67
     - 10/19 = 0.53
   * - control, relayed
     - 1
     - 1/15
     - 1/19

Long packets do a little better when a burst of credits ends inside a packet,
because a body flit that does not wait behind its own head has the shorter
body-flit loop. A stream of 9-flit packets on the adaptive lane of a 6-cycle
link carries 0.90 flits per cycle. On the escape lane, 10 credits and 5-flit
packets end every burst on a packet boundary, so every body flit waits behind
its head. Packets that go on past the far end then carry 10/19 = 0.53, like
one-flit packets, and packets whose destination is the far end, whose heads need
no table there, carry 10/18 = 0.56. The network tests ``back_to_back``
(one-flit packets at L = 4 and L = 6) and ``lane_rate_adaptive_l4``,
``lane_rate_adaptive_l6`` and ``lane_rate_escape_l6`` (``make test-net``)
measure these rates.

Port 0's output lanes count the egress buffers (16 adaptive, 10 escape) and
the mailbox receive FIFO (``MailboxDepth`` control flits).

The link layer raises and drops ``link_up`` at both ends. The two ends may see a
change up to 8 cycles apart (the specification's maximum skew), and every drop
must be seen at both ends. The link layer holds ``link_up`` low at both ends
while either end's ``net_ready_o`` is low. Flits and credits in flight when a link
drops are lost, and the router closes the packets that a drop cuts as described
under Link faults.

A port ignores flits and credits on its link until ``link_up`` has been high for
more than ``LinkHoldCycles`` cycles without a break, and it sends flits and
credits only ``LinkSettleCycles`` cycles after that. With the defaults, a link
whose ``link_up`` is first high in cycle 0 receives from cycle 33 and counts as
sending (``LINK_STATUS``) from cycle 49, and its first credit pulse is on the
pins in cycle 50. A low ``link_up`` or enable stops both from the next cycle. The
hold outlasts the skew plus the link latency, so stale traffic from before a
drop is never counted, and the settle time outlasts the skew, so the far end is
always listening before our first credit arrives.

When the port starts sending, each input lane advertises its free slots as
credit pulses, one per cycle and lane. The output port counts credits from zero
after each rise and zeroes its counters when the link drops.

An input flit is discarded and counted as a link protocol error when it is a body
or tail flit with no open packet on its lane, or a head while a packet is open on
its lane (the credit of either is returned), or when its lane is full (no credit
is returned, because the sender had none). A flit with the unused lane code 3 is
also discarded and counted as a link protocol error. It returns no credit and
leaves the packets open on the three lanes as they were.

Routing
-------

Route compute gives each head a set of candidate (output port, lane) pairs. Only
outputs whose port is sending are candidates. The allocator picks one at the
last moment, among outputs that are still sending, preferring the one with the
most credits.

1. A head whose destination is this node goes to port 0 on the lane it arrived
   on. This is checked first on every lane, and such a head is never counted as
   blocked, because an ejection port cannot be part of a deadlock.
2. An adaptive head whose hop count has reached the hop budget is recovered onto
   the escape lane (below). A budget of 0 disables this.
3. An adaptive head at a router inside a fault region (the current bank's
   region flag) takes the detour mask of the current bank's entry for its
   destination on the adaptive lane, and leaves by a port of it that is
   sending. When no port of the mask is sending, the route is parked (rule 4).
4. Any other adaptive head takes every minimal direction in each dimension on the
   adaptive lane, both directions when the offset is exactly k/2, masked by the
   live links. A dimension with radix 1 is absent. When no minimal direction is
   live, the head keeps every minimal direction and leaves as soon as one of
   them comes up, or is recovered by the deadlock detector. Such a route is
   called parked, as is a detour set with no port sending. A parked head that
   still has no port sending is routed again when a link comes up or a bank is
   committed, so that new tables with a live port reach it. A head whose route
   had a live port when it was computed and has lost all of them is routed
   again at once (see Link faults).
5. An escape head takes the up*/down* entry of the bank it is bound to (see
   Tables and epochs). In the up phase the up and down masks are legal, in the
   down phase only the down mask, and the legal set is masked by the live links.
   Taking a port of the down mask sets the phase bit as the head leaves. The
   packet keeps its lane.
6. A control head follows the control-message rules below.

Recovery routes an adaptive head with the current bank's up*/down* entry on the
escape lane, in the up phase, and binds it to that bank. The bank and epoch read
are kept with the packet, so the epoch stamp and the phase come from the same
bank even if a commit lands before the head leaves. The packet stays on escape
lanes to its destination. An adaptive head is never recovered on the spot for
lack of a live output, because every link is down for a while after enable.

A head that goes through a table lookup whose destination is marked in the
dead-node bitmap is discarded at the input port, one flit per cycle, and counted.
An escape or control head with no legal live output, an escape or control head
that needs a table and is bound to no bank, and a recovering head with no current
bank are ejected to port 0 with the lost escape path cause and counted as
ejections. An ejected escape packet leaves on egress, and an ejected control flit
goes to the mailbox.

The header is rewritten as a head leaves on a network port. The hop count is
incremented (saturating at 255), the phase bit is set when the port was in the
down mask, and the epoch is replaced by the route's epoch for packets routed by a
table on the escape or control lane. An ejected head gets its cause written.

Control messages
~~~~~~~~~~~~~~~~

A control head is routed by the first of these rules that applies.

1. Its destination is this node. It goes to port 0, which delivers it to the
   mailbox.
2. It has the neighbour bit set and arrived on a network port. It goes to the
   mailbox.
3. It has the neighbour bit set and came from port 0. It leaves on the port
   named in ``nbr_port`` on the control lane, without a table lookup and without
   being bound. When that port is not sending, or ``nbr_port`` is outside 1 to
   6, it goes to the mailbox as an ejection with the lost escape path cause.
4. It arrived on a network port in the build without the control relay. It goes
   to the mailbox, and firmware forwards it.
5. Otherwise it takes the escape entry of its bound bank on the control lane,
   as an escape head does. With no legal live output, or bound to no bank, it
   goes to the mailbox as an ejection with the lost escape path cause.

Because rule 1 comes first, a neighbour message whose destination field names
the sending node stays in that node's mailbox.

Escape timeout during an epoch change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While a bank is loaded or draining, escape and control heads are counted as
blocked like adaptive heads (see Deadlock detection). A head that reaches the
threshold is ejected to port 0 with the escape timeout cause and keeps its lane
and its binding. An escape packet then leaves on egress for reinjection, and a
control flit goes to the mailbox. Each timeout counts in ``CNT_TIMEOUT``.
Outside an epoch change escape and control heads do not time out.

Deadlock detection
------------------

Each input lane has a blocked counter. It counts the cycles in which its front
packet's head has a route on the lane's own lane, is not routed to port 0, and
gets no switch grant. The escape and control counters count only while a bank is
loaded or draining. A head already recovered onto the escape lane is not counted
on the adaptive lane. Any grant, any new front packet and any cycle without these
conditions clear the counter. When it has reached the threshold and the head gets
no grant in that cycle, an adaptive head is recovered, and an escape or control
head is ejected with the timeout cause. Any output lane the head had been
allocated is released, and the counter clears. With a threshold of *T*, a head
that is on the input pins in cycle *a* and is never granted is taken in cycle
*a* + *T* + 2, or *a* + *T* + 3 when it needs a table lookup. A head never leaves on
one lane while its packet is recovered onto another. A threshold of 0 disables
both recovery and the timeout.

Allocation and ordering
-----------------------

Each input port sends at most one flit per cycle, and each output port accepts at
most one. Control flits win over escape flits, which win over adaptive flits, when an
input port picks the lane it offers to the outputs. An adaptive lane that has
gone 15 cycles without a grant is offered in every cycle until it is granted. An
adaptive packet that holds an output lane with a credit on a sending port is
therefore granted within 18 cycles, because at most two other input ports hold
the other lanes of its output and the output's round-robin serves each of them
at most once before it.
An output lane belongs to one packet from its head's allocation until its tail's
switch grant, or until the head is handed back for rerouting, so flits of two
packets never interleave on one lane, and packets that take the same output lane
leave in the order they were allocated. Packets on different lanes or outputs
have no ordering.

Link faults
-----------

A link drop cuts the packets that cross it. The router closes each packet cut
on its side of the link, and a packet therefore always ends with a tail,
poisoned when flits were lost. What it discards is counted. A network port
stops receiving and sending in the cycle after ``link_up`` falls. Port 0 does
the same in the cycle after ``CTRL.enable`` clears, but egress goes on
presenting the whole packets already in its buffers, because AXI4-Stream keeps
a presented beat until it is taken.

Receive side
~~~~~~~~~~~~

In the cycle after a port stops receiving, each lane of that port with an open
packet closes it. When the lane still holds a flit of that packet that has not
been switched, the last such flit becomes a poisoned tail. Otherwise the lane
adds a poisoned tail with data 0 behind the flits already switched, which takes
no buffer slot and returns no credit. Each closed packet counts once in
``CNT_TRUNCATE``. A packet from port 0 that was waiting for its tail becomes
complete with the poisoned tail. The packet then moves on like any other and is
discarded whole at its destination's egress. Flits of the cut packet that
arrive after the port receives again are link protocol errors.

Egress closes the packets that port 0 was delivering in the same way. In the
cycle after port 0 stops, an egress lane whose packet has no tail yet marks its
last buffered flit as a poisoned tail, so the packet is discarded whole at
egress and counted in ``CNT_POISON``, and its slots come back as credits. The
rest of it is drained at port 0's output. The next packet on the lane is
presented alone.

Transmit side
~~~~~~~~~~~~~

When a port stops sending in cycle *d*, a packet whose head has already been
switched toward it is drained. Its output lane is marked at the end of cycle *d*
and stays marked until the packet's tail has been switched, even when the link
sends again meanwhile. This keeps headless flits off fresh credits. The
remaining flits are switched from cycle *d*\ +1 on without credits and discarded
at the output register. The flit in the output register in cycle *d* is not
sent, and a flit crossing the switch in cycle *d* is discarded in cycle *d*\ +1.
Each discarded flit counts in ``CNT_DRAIN_FLIT``, and each discarded tail in
``CNT_DRAIN``, which counts a drained packet once. While the port is not
sending, only drained packets are switched toward it.

A head that holds an output lane on a port that is not sending and has not been
switched is handed back to route compute, and the output lane is free from the
next cycle. The same happens to a routed head on any lane without an output lane
whose candidate ports have all stopped sending, unless it goes to port 0 or its
route is parked (Routing, rule 4). An adaptive head
whose set keeps a port that is sending keeps its route and leaves by one of the
ports still sending, and the port that stopped is not picked while it is down.

Route compute runs again for a handed-back head with the links live at that
time, ahead of heads that wait for their first route. A head written in the
cycle of the handback may already hold the route-compute stage and then goes
first. An adaptive head outside a fault region takes the minimal directions live
then, or is parked when none is. Inside a fault region it looks up the detour
mask of the current bank again, and an answer with no port sending is parked
as in rule 4. It then leaves by the first port of the set that comes back, or
by the tables of a later commit.
Escape and control heads look up their bound bank again, and a recovered head
looks up its escape route again in the bank it is bound to. A head is not handed
back in a cycle in which it is granted, and a handback goes before a recovery or
a timeout of the same head in the same cycle. Heads therefore do not wait on a
dead output while another legal output is up. An adaptive head leaves by another
live minimal or detour port, and an escape or control head leaves on another
legal output or is ejected as a lost escape path.

As an example, take an adaptive head at node (3, 2, 1) of a 4 x 4 x 4 torus for
node (0, 3, 1), routed while Y+ was down, so its set is X+ alone. Y+ comes up,
and X+ drops in cycle *d* while the head waits for an X+ credit. The head is
handed back in cycle *d*, routed to Y+ in cycle *d*\ +2 and can be granted in
cycle *d*\ +3, well before the blocked-head threshold.

The table lists what a drop loses and where it is counted.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Outcome
     - Counted in
   * - flits on the link
     - lost, and the receiving router closes their packet
     - ``CNT_TRUNCATE`` at the receiver
   * - credits on the link
     - lost, and the sender's credit counters restart from zero
     -
   * - packet being received
     - closed with a poisoned tail and discarded at its destination
     - ``CNT_TRUNCATE``, then ``CNT_POISON`` at the destination
   * - packet being sent
     - its remaining flits are discarded
     - ``CNT_DRAIN`` and ``CNT_DRAIN_FLIT``
   * - packet being ejected when ``CTRL.enable`` clears
     - its buffered flits are discarded at egress and the rest drained at
       port 0's output
     - ``CNT_POISON``, ``CNT_DRAIN`` and ``CNT_DRAIN_FLIT``
   * - head allocated to the port, or left with no candidate port that is
       sending, but not switched
     - routed again, nothing lost
     -
   * - escape and control heads waiting for a credit of the port
     - released from the resident counts
     - the bank's event counter in ``DRAIN0`` or ``DRAIN1``

Latency and throughput
----------------------

A head arriving on an input port's pins in cycle 0 is on the output pins in cycle
4 outside a fault region and in cycle 5 when it needs a table lookup, with no
contention. Body flits follow at one flit per cycle. Back-to-back packets on one
lane, one-flit packets included, move at one flit per cycle while the lane's
credits cover the credit loop (see Credits and link state). A flit that reaches
the input pins in cycle 0 returns its credit in cycle 2 when it is a body flit
that moves straight on, in cycle 3 when it is a head routed without a table and
in cycle 4 when it is a head that needs a table lookup.

The two table banks each serve one lookup per cycle. A router inside a fault
region whose traffic is made only of one-flit packets saturates near 0.25
flits/node/cycle, which is a documented limit.

Local interface
---------------

Ingress (AXI4-Stream slave, TDATA 128 bits, TLAST, TUSER) writes into the local
input port's adaptive lane, cut-through, with the same credit rule as a link.
TREADY is low while the router is in reset or disabled and while no credit is
held. TUSER has two bits.

.. list-table::
   :header-rows: 1

   * - TUSER bit
     - Name
     - Meaning
   * - 1
     - ``first``
     - first beat of a packet
   * - 0
     - ``reinject``
     - the packet is being sent again after an ejection

The router fills in the header of each new packet. The source is this node
unless ``reinject`` is set, in which case the sender's source field is kept. The
hop count, phase, ejection cause, the neighbour and control bits, ``nbr_port``
and the reserved bits are cleared, the epoch is the current bank's epoch (0
while no bank is current, as between enable and the first commit), and
``reinject`` is copied from TUSER. A beat accepted in cycle *a* is written only
if ``CTRL.enable`` is still set in cycle *a*\ +1.

A packet is dropped at ingress, all its beats accepted up to TLAST, when its
destination has a coordinate at or above that dimension's radix (bad injection)
or is marked dead (dead destination). A ninth beat without TLAST is written as a
poisoned tail and the rest of the packet is dropped (bad injection). Beats
without ``first`` outside a packet are dropped up to TLAST and counted once as a
bad injection, so the remainder of a packet interrupted by a router reset is
discarded. A ``first`` beat while a packet is open closes the open packet with a
poisoned tail before it starts the new one, and counts a bad injection. The
data of that tail is undefined, because the packet is discarded at its
destination.

A packet from port 0 requests an output only once its tail is in the local input
buffer, so a sender that pauses in mid-packet holds nothing outside its own node.

Throttling and the mailbox
~~~~~~~~~~~~~~~~~~~~~~~~~~

While a bank is loaded or draining, the first beat of a new packet (``first``
set, ``reinject`` clear) is accepted only ``THROTTLE_GAP`` or more cycles after
the previous such beat was accepted. The gap is measured from each accepted
first beat of a new packet, outside an epoch change too and also when the packet
is then dropped, and it therefore holds across the start of a change. TREADY
for a first beat depends on that beat's TUSER. A throttled first beat sees
TREADY low while a reinjected one can be accepted. A gap of 0 turns throttling
off. Reinjected packets and mailbox messages are not throttled.

Each gap takes the value of ``THROTTLE_GAP`` in the cycle its first beat is
accepted, so a write with access cycle *w* sets the gaps after first beats
accepted from cycle *w*\ +1 on. A write does not change a gap already running.
A first beat that is already waiting therefore waits for the old gap to end,
even when the new value is 0.

A mailbox message enters the control lane of port 0's input from the same input
stage as ingress, in a cycle in which ingress writes nothing. While a message
that has a credit waits, TREADY is low for a cycle. The message is taken within
two cycles at the cost of one ingress bubble.

Egress
~~~~~~

Egress (AXI4-Stream master) is store-and-forward per lane, for the adaptive and
escape lanes. Control-lane flits go to the mailbox instead. A
packet is presented only when its tail is buffered, and then streams without a
gap caused by the network. Packets of the two lanes are presented whole,
round-robin. A poisoned packet is discarded inside the router and counted. TDATA
carries the flit data including the rewritten header. TUSER has five bits.
``first`` is set on the first beat only, and the other fields are held on every
beat of the packet.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Name
     - Meaning
   * - 4
     - ``first``
     - first beat of a packet. A user holding an unfinished packet drops it.
   * - 3
     - ``reinject``
     - the packet was ejected here for reinjection (its destination is another node)
   * - 2:1
     - ``cause``
     - ejection cause from the header
   * - 0
     - ``control``
     - always 0

Reinjection
~~~~~~~~~~~

An ejected packet leaves on egress with TUSER ``reinject`` set and its cause.
The user sends it again on ingress with TUSER ``reinject`` set. The router keeps
its source field and counts it in ``CNT_REINJECT`` when its head is written into
the local input lane.

The router does not wait for reinjection before it ejects more packets. Escape
heads from other nodes keep arriving and being ejected while a path stays lost,
and timeout ejections go on for as long as the epoch change lasts. No finite
amount of storage follows from the router's side alone. Egress
delivers at most one flit per cycle. The input lanes can hold 7 x (16 + 10) =
182 flits that may be ejected, and egress holds 26 more. The local node must
follow these rules.

* Accept egress traffic without ever depending on ingress progress.
* Keep ejected packets in storage that does not depend on ingress, sized for one
  flit per cycle over the longest time reinjection may be blocked.
* When that storage is full, drop further ejected packets rather than stall
  egress. They have already been counted in ``CNT_EJECT`` or ``CNT_TIMEOUT``.

Control messages and the mailbox
--------------------------------

Firmware sends and receives one-flit control messages through the mailbox. A
message travels on the control lane and is routed as described under Routing.
Control-lane flits that leave the router on port 0 go into the mailbox, not to
egress.

Firmware writes the payload into ``MBOX_TX_DATA0`` to ``MBOX_TX_DATA2`` and
then writes ``MBOX_TX_CMD``, which loads the message into the mailbox's one-flit
transmit register. The message enters the control lane of port 0's input, and
the register is free again once port 0 has taken it. The flit is a head and a
tail on the control lane, not poisoned, with this data.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 11:0
     - ``dest``
     - ``MBOX_TX_CMD`` destination
   * - 23:12
     - ``src``
     - this node
   * - 31:24, 32
     - ``hops``, ``phase``
     - 0
   * - 36:33
     - ``epoch``
     - the current epoch in the cycle port 0 takes the flit (0 without a
       current bank)
   * - 37
     - ``control``
     - 1
   * - 38
     - ``neighbour``
     - ``MBOX_TX_CMD`` neighbour bit
   * - 39, 41:40
     - ``reinject``, ``eject_cause``
     - 0
   * - 44:42
     - ``nbr_port``
     - ``MBOX_TX_CMD`` port for a neighbour message, 0 otherwise
   * - 47:45
     - reserved
     - 0
   * - 79:48
     - payload
     - ``MBOX_TX_DATA0``
   * - 111:80
     - payload
     - ``MBOX_TX_DATA1``
   * - 127:112
     - payload
     - ``MBOX_TX_DATA2`` bits 15:0

``MBOX_STATUS`` bit 0 (TX busy) is set while the transmit register holds a
message, and also for the one cycle in which a pending fault report claims the
free register before it loads. A write to ``MBOX_TX_CMD`` is refused with
PSLVERR, and sends nothing, when TX busy is set in its access cycle, while the
router is disabled, or when the neighbour bit is set with a port outside 1 to 6.
An accepted send reaches the mailbox in the next cycle and loads even if a
report claimed the register in between. The report waits, and an accepted
message is not lost to a report. Clearing ``CTRL.enable`` empties the
transmit register, and a message that port 0 had not taken is lost.

Fault reports
~~~~~~~~~~~~~

With ``FAULT_REPORT`` enabled and the router enabled, a network port that stops
sending queues a link-down report, and a port that starts sending queues a
link-up report. Sending is the "port sending" bit of ``LINK_STATUS``. A port
has one pending report of each kind. Reports go out from the transmit register
when firmware has nothing to send, ports in round-robin order. When both kinds
are pending for a port, the kind that matches the present link state goes
last, and the last report of a port gives its present state. Link edges while
reports are off are not reported later. Links already sending when reports are
turned on send nothing. Clearing ``FAULT_REPORT`` enable or
``CTRL.enable`` drops the pending reports.

A report is a control message to the ``FAULT_REPORT`` destination with the
neighbour bit clear and this payload. All other payload bits are 0.

.. list-table::
   :header-rows: 1

   * - Payload bits
     - Flit bits
     - Field
   * - 3:0
     - 51:48
     - kind, 1 link down, 2 link up
   * - 6:4
     - 54:52
     - port, 1 to 6
   * - 18:7
     - 66:55
     - reporting node

Receiving
~~~~~~~~~

Control flits that leave on port 0 are pushed into a receive FIFO of
``MailboxDepth`` flits, which keeps all 128 data bits of each, the header
included, and firmware sees the source, the epoch and any ejection cause.
``MBOX_STATUS`` gives the fill and whether a flit is there. ``MBOX_RX_DATA0``
to ``MBOX_RX_DATA3`` show the oldest flit and read 0 when the FIFO is empty. A
write to ``MBOX_RX_POP`` removes the oldest flit in the next cycle, and is
refused with PSLVERR when the FIFO is empty in its access cycle. Each flit
pushed counts in ``CNT_MAILBOX``. The FIFO keeps its flits while the router is
disabled. A poisoned control flit is dropped before the FIFO.

The free slots of the FIFO are the credits of port 0's output control lane.
Like the egress credits, they are zero while the router is disabled, and the
free slots are advertised one per cycle after enable rises. After that, each
pop and each dropped poisoned flit returns one credit. A full FIFO therefore
holds control flits back in the input control lanes.

In the build without the relay, firmware forwards every message that is not
for its own node by sending it again, routed. It must keep reading the receive
FIFO while such a send waits for TX busy to clear, because a send that blocks
the reader lets full FIFOs along the path hold each other up.

Registers
---------

The APB4 slave decodes a 12-bit byte address. PSTRB and PPROT are ignored, so
every write stores a whole word. A write to a read-only register and a read of
a write-only register do not answer PSLVERR. A refused access answers PSLVERR
and changes nothing. PREADY is low while the router is in reset, and an access
whose setup phase is in the first cycle after reset completes normally.

The timing rules below count from the access cycle, the cycle in which PSEL,
PENABLE and PREADY are all high and the access completes. PREADY alone does not
mark it, because PREADY can also be high outside transfers. A read returns the
register as it stands in the access cycle. A write to an RW, WC or W1C register
takes effect at the end of the access cycle, so its effect reads back from the
next cycle. Bank and mailbox commands have their own timing, given with them.
Most accesses have no wait state, and their access cycle is the first cycle with
PENABLE set. The accesses below have a fixed number of wait states, whatever the
traffic.

.. list-table::
   :header-rows: 1

   * - Access
     - Wait states
   * - write ``BANK_CMD``
     - 1
   * - write ``BITMAP_DATA``
     - 1
   * - read ``BITMAP_DATA``
     - 2
   * - read ``TABLE_DATA``
     - 3
   * - write ``TABLE_DATA``, bank free
     - 4
   * - write ``TABLE_DATA``, bank not free (refused)
     - 1

The table RAM gives the register block priority over the lookups, so a
``TABLE_DATA`` access never waits behind lookups. A read of a bank in use holds
off the lookups of that bank for one cycle instead, which can delay a head's
lookup by one cycle.

The access column uses the types below. The data ports ``TABLE_DATA`` and
``BITMAP_DATA`` read and write the entry at their index instead.

.. list-table::
   :header-rows: 1

   * - Access
     - Read
     - Write
   * - RO
     - the value
     - ignored
   * - RW
     - the fields as last written, or their reset values
     - stores the fields
   * - WO
     - 0
     - acts as the field description says
   * - WC
     - the count, with no side effect
     - any write clears the counter
   * - W1C
     - the value
     - a 1 clears that bit, a 0 leaves it

Bits outside the fields named in the register table read as 0 in every
register. Writing them has no effect, and the checks that refuse a write do not
look at them.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B5A0100
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] enable
   * - 0x008
     - ``NODE``
     - RW
     - 0
     - [3:0] x, [7:4] y, [11:8] z of this node
   * - 0x00C
     - ``RADIX``
     - RW
     - 0x101010
     - [4:0] kx, [12:8] ky, [20:16] kz, each 1 to 16
   * - 0x010
     - ``THRESHOLD``
     - RW
     - 128
     - [11:0] blocked-head threshold in cycles, 0 disables recovery and the
       escape timeout
   * - 0x014
     - ``HOP_BUDGET``
     - RW
     - 64
     - [7:0] hop budget, 0 disables it
   * - 0x018
     - ``THROTTLE_GAP``
     - RW
     - 0
     - [5:0] cycles between new local packets during an epoch change
   * - 0x01C
     - ``FAULT_REPORT``
     - RW
     - 0
     - [11:0] destination node of fault reports, [16] report enable
   * - 0x020
     - ``BANK_CMD``
     - WO
     - 0
     - [1:0] command (1 arm, 2 commit, 3 retire), [4] bank, [11:8] epoch, [12]
       region
   * - 0x024
     - ``BANK_STATUS``
     - RO
     - 0
     - bank 0 state [1:0], epoch [7:4], region [8]; bank 1 at [17:16], [23:20], [24]
   * - 0x028
     - ``DRAIN0``
     - RO
     - 0
     - [7:0] resident count of bank 0, [31:8] event counter of bank 0
   * - 0x02C
     - ``DRAIN1``
     - RO
     - 0
     - [7:0] resident count of bank 1, [31:8] event counter of bank 1
   * - 0x030
     - ``TABLE_ADDR``
     - RW
     - 0
     - [11:0] entry index (destination node), [16] bank. Reads give the
       current index, which ``TABLE_DATA`` writes increment
   * - 0x034
     - ``TABLE_DATA``
     - RW
     - unknown
     - [17:12] detour, [11:6] up, [5:0] down
   * - 0x038
     - ``BITMAP_ADDR``
     - RW
     - 0
     - [6:0] bitmap word. Reads give the current word, which ``BITMAP_DATA``
       writes increment
   * - 0x03C
     - ``BITMAP_DATA``
     - RW
     - 0
     - bit i marks node 32 x word + i dead
   * - 0x040
     - ``LINK_STATUS``
     - RO
     - 0
     - [5:0] ``link_up`` per network port, [13:8] port sending
   * - 0x050
     - ``MBOX_TX_DATA0``
     - RW
     - 0
     - payload bits 31:0 (flit bits 79:48)
   * - 0x054
     - ``MBOX_TX_DATA1``
     - RW
     - 0
     - payload bits 63:32 (flit bits 111:80)
   * - 0x058
     - ``MBOX_TX_DATA2``
     - RW
     - 0
     - [15:0] payload bits 79:64 (flit bits 127:112)
   * - 0x05C
     - ``MBOX_TX_CMD``
     - WO
     - 0
     - [11:0] destination, [14:12] port of a neighbour message, [16] neighbour.
       A write sends the message.
   * - 0x060
     - ``MBOX_STATUS``
     - RO
     - 0
     - [0] TX busy, [11:8] receive FIFO fill, [16] a received flit is waiting
   * - 0x064 to 0x070
     - ``MBOX_RX_DATA0`` to ``MBOX_RX_DATA3``
     - RO
     - 0
     - bits 31:0, 63:32, 95:64 and 127:96 of the oldest received flit, 0 when
       the FIFO is empty
   * - 0x074
     - ``MBOX_RX_POP``
     - WO
     - 0
     - any write removes the oldest received flit
   * - 0x080
     - ``CNT_DEAD_DEST``
     - WC
     - 0
     - packets discarded for a dead destination (input ports and ingress)
   * - 0x084
     - ``CNT_BAD_INJECT``
     - WC
     - 0
     - packets dropped or cut at ingress
   * - 0x088
     - ``CNT_POISON``
     - WC
     - 0
     - poisoned packets discarded at egress
   * - 0x08C
     - ``CNT_RECOVER_BLOCKED``
     - WC
     - 0
     - recoveries after the blocked-head threshold
   * - 0x090
     - ``CNT_RECOVER_HOPS``
     - WC
     - 0
     - recoveries after the hop budget
   * - 0x094
     - ``CNT_EJECT``
     - WC
     - 0
     - heads ejected with the lost escape path cause
   * - 0x098
     - ``CNT_LINK_ERROR``
     - WC
     - 0
     - link protocol errors
   * - 0x09C
     - ``CNT_TRUNCATE``
     - WC
     - 0
     - packets closed with a poisoned tail when a port stopped receiving
   * - 0x0A0
     - ``CNT_DRAIN``
     - WC
     - 0
     - packets drained at output ports
   * - 0x0A4
     - ``CNT_DRAIN_FLIT``
     - WC
     - 0
     - flits discarded by drain
   * - 0x0A8
     - ``CNT_TIMEOUT``
     - WC
     - 0
     - escape and control heads ejected by the escape timeout
   * - 0x0AC
     - ``CNT_REINJECT``
     - WC
     - 0
     - reinjected packets written at ingress
   * - 0x0B0
     - ``CNT_MAILBOX``
     - WC
     - 0
     - control flits pushed into the mailbox receive FIFO
   * - 0x0C0
     - ``EVENT_STATUS``
     - RO, W1C
     - 0
     - [4:0] entries in the event FIFO (read only), [8] overflow (sticky,
       write 1 to clear)
   * - 0x0C4
     - ``EVENT_DATA``
     - RO
     - 0
     - oldest event entry, 0 when empty. A read removes the entry.
   * - 0x0D0
     - ``IRQ_STATUS``
     - RO, W1C
     - 0
     - [0] event FIFO not empty, [1] mailbox receive FIFO not empty, [2] error
       (sticky, write 1 to clear). Bits 0 and 1 follow their FIFOs and cannot
       be cleared.
   * - 0x0D4
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] event, [1] mailbox, [2] error

Every other address is unmapped. These accesses are refused.

.. list-table::
   :header-rows: 1

   * - Access
     - Refused when
   * - any access
     - the address is unmapped
   * - write ``RADIX``
     - a radix is 0 or above 16
   * - write ``BANK_CMD``
     - the command is refused (see Tables and epochs)
   * - write ``TABLE_DATA``
     - the bank is not free
   * - write ``MBOX_TX_CMD``
     - TX busy is set in the access cycle, the router is disabled, or the
       neighbour bit is set with a port outside 1 to 6
   * - write ``MBOX_RX_POP``
     - the receive FIFO is empty in the access cycle

Firmware changes ``NODE``, ``RADIX`` and ``HOP_BUDGET`` only while the router
is disabled, because a buffered head is compared with ``NODE`` and
``HOP_BUDGET`` as it arrives.

In the masks of a table entry, bit i stands for network port i+1. Bank states
are 0 free, 1 loaded, 2 current and 3 draining. A retire changes only the
state, so ``BANK_STATUS`` shows a free bank with the epoch and region flag it
was last armed with, or 0 after reset. They have no effect while the bank is
free. In the build without the detour table the region flag still shows as
armed.

Counters are 32 bits, saturate, and clear on any write. An event that happens
in cycle *t* shows in a counter read whose access cycle is *t*\ +3 or later. A
clearing write in access cycle *w* removes exactly what a read in cycle *w*
would return, and keeps the events from cycle *w*\ -2 on. No event is lost or
counted twice.

Writing ``TABLE_DATA`` stores the entry at (bank, index) of ``TABLE_ADDR`` and
then increments the index, wrapping at 4,095. The bank must be free, otherwise
the write fails with PSLVERR and the index stays. Reading ``TABLE_DATA`` returns
the entry at (bank, index) of any bank and leaves the index. In the build without
the detour table bits 17:12 are ignored and read as 0. After a reset the banks
hold unknown data, so firmware must load every entry it needs before the first
arm of each bank. Writing ``BITMAP_DATA`` stores the word and increments the word
index, wrapping at 127. Reading ``BITMAP_DATA`` returns the word at the index
and leaves the index. The bitmap is all clear after reset and can be written at
any time.

A ``BITMAP_DATA`` write with access cycle *w* changes the word at the end of
that cycle. A dead-node check made in cycle *w* sees the old word, and checks
from cycle *w*\ +1 on see the new one. Ingress checks a first beat in the cycle
after it is accepted, so first beats accepted from cycle *w* on see the new
word. A head that goes through a table lookup is checked in the cycle the
lookup answers, which with no contention is two cycles after the head reaches
the pins of a network port.

Tables and epochs
-----------------

Each bank has a state, a 4-bit epoch and a region flag. Firmware writes tables
only into a free bank, arms it with an epoch, commits it, and retires the old
bank once the packets of its epoch have left the network. The procedure of an
epoch change and the drain check that firmware runs before a retire are given
in "Kolwezi-RTR table epochs".

.. list-table::
   :header-rows: 1

   * - Command
     - Accepted when
     - Effect
   * - Arm (bank, epoch, region)
     - ``CTRL.enable`` is set, the bank is free, and the other bank is free or
       has another epoch
     - the bank becomes loaded with that epoch and region flag
   * - Commit (bank)
     - ``CTRL.enable`` is set and a bank is loaded
     - the loaded bank becomes current and the current bank, if any, becomes
       draining. With both banks loaded, the bank field names the one.
   * - Retire (bank)
     - the bank is draining and passes the count test below, whether or not
       the router is enabled
     - the bank becomes free
   * - command code 0
     - never
     -

A refused command answers PSLVERR and changes nothing. A bank command is taken
by the bank logic in the first cycle of its access phase (cycle *t*) and
completes in cycle *t*\ +1 with one wait state. The new bank states hold from
cycle *t*\ +1, and heads bound and lookups made from that cycle see them. A
commit is a register update, so no port stalls for it. Packets injected after
a commit carry the new epoch, and adaptive packets may carry any epoch.

An escape or control head is bound at this router in the cycle after it is
written into an input lane, to the live bank whose epoch equals its header
epoch, and each lookup for it reads that bank, whatever is armed or committed
later. A bank command taken in cycle *t* therefore binds the heads written in
cycle *t* or later by the new bank states. Adaptive heads and neighbour messages
from port 0 are not bound. A head that matches no live bank stays unbound, and
when it needs a table it is ejected with the lost escape path cause without a
table read, even when a bank of its epoch is armed before its lookup. A
recovered head is bound to the current bank in the cycle its lookup is granted,
and takes that bank's epoch. Packets bound to a bank are counted in its resident
count until they leave the router, and a head sent on a network port stays
counted at the output port until its credit returns. The counting rules are in
"Kolwezi-RTR table epochs".

``DRAIN0`` and ``DRAIN1`` show the resident count and the event counter of
bank 0 and bank 1, read together in one access. A change of the count in cycle
*t* shows in the register from cycle *t*\ +2. The event counter adds one in
every cycle in which the bank's count changes, whatever the number of changes
in that cycle. It has ``BankEventBits`` bits, a field of the configuration
struct that is 24 in the shipped builds, and wraps at 2\ :sup:`BankEventBits`.
Narrower counters are built only for tests, and the upper bits of the 24-bit
field then read as 0. A reset clears both fields of both banks and frees both
banks.

Because the counter adds at most one per cycle, two reads fewer than
2\ :sup:`BankEventBits` cycles apart show different values whenever a change
of the count reached the register between them. Reads further apart can find
the counter wrapped back to the first value, so the two reads of one bank in a
drain check must be fewer than 2\ :sup:`BankEventBits` cycles apart
(16,777,216 cycles, about 31 ms at 533 MHz, in the shipped builds).

A retire taken in cycle *t* is accepted only when the bank is draining, its
count is zero, no change of its count happened in cycle *t*\ -1, and no
increment of it happens in cycle *t*. The bank is free from cycle *t*\ +1.
When a retire meets a head of its bank, the outcome follows from the cycle in
which the head was written. A head written in cycle *t*\ -1 is bound in cycle
*t*, and the retire is refused. A head written in cycle *t* binds to no bank.
The retire is accepted and the head is ejected with the lost escape path
cause.

Events and interrupt
--------------------

The event FIFO keeps ``EventDepth`` entries of the events below, with the port
they happened on and a time stamp. Firmware sees what happened and in which
order without polling the counters. Each entry is one 32-bit word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:16
     - time stamp, the low 16 bits of a cycle counter that is 0 in the first
       cycle after reset
   * - 15:12
     - 0
   * - 11:8
     - port, 0 to 6, or 7 for none
   * - 7:4
     - 0
   * - 3:0
     - type

.. list-table::
   :header-rows: 1

   * - Type
     - Event
     - Port
   * - 1
     - a network port stopped sending
     - that port
   * - 2
     - a network port started sending
     - that port
   * - 3
     - packet discarded for a dead destination
     - the input port, 0 for ingress
   * - 4
     - packet closed with a poisoned tail
     - the input port
   * - 5
     - packet drained
     - the output port
   * - 6
     - bad injection
     - 0
   * - 7
     - poisoned packet discarded at egress
     - 0
   * - 8
     - recovery, after the threshold or the hop budget
     - the input port
   * - 9
     - ejection, for a lost escape path or the escape timeout
     - the input port
   * - 10
     - control flit pushed into the mailbox receive FIFO
     - 7
   * - 11
     - refused ``BANK_CMD`` write
     - 7
   * - 12
     - link protocol error
     - the input port

An event that happens in cycle *t* is stamped with the counter value of cycle
*t*\ +1 and can be read from cycle *t*\ +3. Events wait in one pending set per
type, and one entry moves into the FIFO per cycle, the lowest type number first
and the lowest port within a type. An event whose type and port are already
waiting merges into that entry. Entries of one type that wait together carry the
stamp of the oldest of them. Each event is still counted in its counter.

Reading ``EVENT_DATA`` returns the oldest entry and removes it, and reads 0
without effect when the FIFO is empty. An entry can be read from the cycle after
it enters the FIFO. A read whose access cycle is the cycle in which an entry
enters an empty FIFO therefore returns 0 and leaves the entry for the next read.
An entry that meets a full FIFO is dropped and sets the overflow bit of
``EVENT_STATUS``, unless ``EVENT_DATA`` is read in that cycle, in which case it
is stored. Overflow stays set until it is
written with 1, and a drop in the cycle of that write sets it again.

``irq_o`` is the OR over the three bits of ``IRQ_STATUS`` AND ``IRQ_ENABLE``,
registered, and follows them one cycle later. The event and mailbox bits of ``IRQ_STATUS`` are
levels that follow their FIFOs. The error bit is set two cycles after an event
FIFO drop, a link protocol error or a refused ``BANK_CMD`` write, and stays set
until it is written with 1. A new error wins over a clearing write: for an
error in cycle *t* the bit reads 1 from cycle *t*\ +2, and a clearing write
with access cycle *t*\ +1 leaves it set.

Enable and reset
----------------

While ``CTRL.enable`` is low the router sends nothing on its links, advertises
no credits, holds TREADY low and drives ``net_ready_o`` low, so the link layer keeps every
link down. Arm and commit are refused, and mailbox sends are refused. Setting
enable starts each link's hold and settle timing. ``net_ready_o`` is driven by
the enable bit directly. It rises in cycle *w*\ +1 after a ``CTRL`` write with
access cycle *w* that sets enable, and falls in cycle *w*\ +1 after one that
clears it. Firmware brings a router up in this order.

1. Configure ``NODE``, ``RADIX``, ``THRESHOLD``, ``HOP_BUDGET``,
   ``THROTTLE_GAP`` and ``FAULT_REPORT``.
2. Write the tables of the current epoch whole into bank 0.
3. Write the dead-node bitmap.
4. Set ``CTRL.enable``.
5. Arm bank 0 with the current epoch and commit it.

Between enable and the commit the router has no live bank. An escape or
control head that needs a table is ejected then, and so is a recovery.

Clearing ``CTRL.enable`` stops all ports from the next cycle on. Packets cut on
port 0 and on the links are closed and drained as described under Link faults.
The mailbox transmit register is emptied and pending fault reports are dropped,
while the receive FIFO keeps its flits.

A reset loses everything the router holds, frees both banks, clears the resident
counts, counters, event FIFO and interrupt state, and clears ``CTRL.enable``.
While the router is in reset and until it is enabled again, ``net_ready_o`` is
low, and no port accepts a transfer (TREADY, PREADY in reset, and credits are
low). A router can be reset alone. The link layer then takes its links down at
both ends, and each neighbour sees a link drop on the port that faces it. The
neighbour closes the packets it was receiving with poisoned tails, drains the
packets it was sending, routes again the heads allocated to that port, releases
its held heads of that port, and sends a link-down report when its reports are
on. Once the reset router is configured and enabled again, its links come up
and the neighbours send link-up reports. How the router rejoins the epochs of
the network is described in "Kolwezi-RTR table epochs".
