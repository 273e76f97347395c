Kolwezi-RTR interface specification
====================================

Kolwezi-RTR is a seven-port wormhole router for a 3D torus of up to 16 x 16 x 16
nodes. Six network ports face link-layer controllers, and port 0 faces the local
node through AXI4-Stream. Each network port carries an adaptive virtual channel,
an escape virtual channel and a one-slot control lane, all with credit flow
control. This page gives everything that is visible at the ports and registers.
Unit internals are described in "Kolwezi-RTR microarchitecture".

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
   * - ``EgressAdaptiveDepth``, ``EgressEscapeDepth``, ``EgressControlDepth``
     - 16, 10, 1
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

Everything runs on ``clk_i``. ``rst_ni`` is an asynchronous, active-low reset.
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
     - credit pulses to the upstream router, one wire per lane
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
     - interrupt, held low in this release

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

A packet is 1 to 9 flits on one lane. The head flit carries the header in data
bits 47:0 and payload above it. The router rewrites only the hop count, the
phase, the epoch and the ejection cause, and never touches payload or body flits.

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
network port. The credit round trip is about 2L + 6 cycles for a link latency of
L, so with L from 4 to 6 the adaptive lane runs at full rate, one escape lane
reaches 10/18 to 10/14 of the link and the control lane one flit per round trip.

The link layer raises and drops ``link_up`` at both ends. The two ends may see a
change up to 8 cycles apart (the specification's maximum skew), and every drop
must be seen at both ends. The link layer holds ``link_up`` low at both ends
while either end's ``net_ready_o`` is low. Flits and credits in flight when a link
drops are lost.

A port ignores flits and credits on its link until ``link_up`` has been high for
more than ``LinkHoldCycles`` cycles without a break, and it sends flits and
credits only ``LinkSettleCycles`` cycles after that. With the defaults, a link
whose ``link_up`` is first high in cycle 0 receives from cycle 33 and sends from
cycle 49. A low ``link_up`` or enable stops both from the next cycle. The
hold outlasts the skew plus the link latency, so stale traffic from before a
drop is never counted, and the settle time outlasts the skew, so the far end is
always listening before our first credit arrives.

When the port starts sending, each input lane advertises its free slots as
credit pulses, one per cycle and lane. The output port counts credits from zero
after each rise and zeroes its counters when the link drops.

An input flit is discarded and counted as a link protocol error when it is a body
or tail flit with no open packet on its lane, or a head while a packet is open on
its lane (the credit of either is returned), or when its lane is full (no credit
is returned, because the sender had none).

Routing
-------

Route compute gives each head a set of candidate (output port, lane) pairs. The
allocator picks one at the last moment, among live outputs, preferring the one
with the most credits.

1. A head whose destination is this node goes to port 0 on the lane it arrived
   on. This is checked first on every lane, and such a head is never counted as
   blocked, because an ejection port cannot be part of a deadlock.
2. An adaptive head whose hop count has reached the hop budget is recovered onto
   the escape lane (below). A budget of 0 disables this.
3. An adaptive head at a router inside a fault region (the current bank's
   region flag) takes the detour mask of the current bank's entry for its
   destination, masked by live links, on the adaptive lane. An empty set leaves
   it waiting for the deadlock detector.
4. Any other adaptive head takes every minimal direction in each dimension on the
   adaptive lane, both directions when the offset is exactly k/2. A dimension
   with radix 1 is absent.
5. An escape or control head takes the up*/down* entry of the live bank whose
   epoch equals its stamp. In the up phase the up and down masks are legal, in
   the down phase only the down mask. Taking a port of the down mask sets the
   phase bit as the head leaves. The packet keeps its lane.

Recovery routes an adaptive head with the current bank's up*/down* entry on the
escape lane, in the up phase. The bank and epoch read are kept with the packet,
so the epoch stamp and the phase come from the same bank even if a commit lands
before the head leaves. The packet stays on escape lanes to its destination.

A head that goes through a table lookup whose destination is marked in the
dead-node bitmap is discarded at the input port, one flit per cycle, and counted.
An escape head with no legal live output, or whose epoch matches no live bank, or
a recovering head with no current bank, is ejected to port 0 with the lost escape
path cause, and counted as an ejection.

The header is rewritten as a head leaves on a network port. The hop count is
incremented (saturating at 255), the phase bit is set when the port was in the down mask, and the
epoch is replaced by the route's epoch for packets routed by a table on the
escape or control lane.

Deadlock detection
------------------

Each adaptive input lane has a blocked counter. It counts the cycles in which its
front packet's head has a route on the adaptive lane, is not routed to port 0,
and gets no switch grant. A head already recovered onto the escape lane is not
counted. Any grant and any new front packet clear it. When it has reached the
threshold and the head gets no grant in that cycle, the head is recovered, any
output lane it had been allocated is released, and the counter clears. A head
never leaves on one lane while its packet is recovered onto another. A threshold
of 0 disables recovery.

Allocation and ordering
-----------------------

Each input port sends at most one flit per cycle, and each output port accepts at
most one. Control flits win over escape flits, which win over adaptive flits, when an
input port picks the lane it offers to the outputs. An adaptive request that
keeps losing that pick is offered at least once every 16 cycles, and the output's
round-robin then serves it among the other input ports.
An output lane belongs to one packet from its head's allocation until its tail's
switch grant, so flits of two packets never interleave on one lane, and packets
that take the same output lane leave in the order they were allocated. Packets on
different lanes or outputs have no ordering.

Latency and throughput
----------------------

A head arriving on an input port's pins in cycle 0 is on the output pins in cycle
4 outside a fault region and in cycle 5 when it needs a table lookup, with no
contention. Body flits follow at one flit per cycle. Back-to-back packets on one
lane, one-flit packets included, move at one flit per cycle.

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
hop count, phase, ejection cause and the neighbour and control bits are cleared,
the epoch is the current bank's epoch, and ``reinject`` is copied from TUSER.

A packet is dropped at ingress, all its beats accepted up to TLAST, when its
destination has a coordinate at or above that dimension's radix (bad injection)
or is marked dead (dead destination). A ninth beat without TLAST is written as a
poisoned tail and the rest of the packet is dropped (bad injection). Beats
without ``first`` outside a packet are dropped up to TLAST and counted once as a
bad injection, so the remainder of a packet interrupted by a router reset is
discarded. A ``first`` beat while a packet is open closes the open packet with a
poisoned tail before it starts the new one, and counts a bad injection.

A packet from port 0 requests an output only once its tail is in the local input
buffer, so a sender that pauses in mid-packet holds nothing outside its own node.

Egress (AXI4-Stream master) is store-and-forward per lane. A packet is presented
only when its tail is buffered, and then streams without a gap caused by the
network. Packets of different lanes are presented whole, round-robin. A poisoned
packet is discarded inside the router and counted. TDATA carries the flit data
including the rewritten header. TUSER has five bits. ``first`` is set on the
first beat only, and the other fields are held on every beat of the packet.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Name
     - Meaning
   * - 4
     - ``first``
     - first beat of a packet; a user holding an unfinished packet drops it
   * - 3
     - ``reinject``
     - the packet was ejected here for reinjection (its destination is another node)
   * - 2:1
     - ``cause``
     - ejection cause from the header
   * - 0
     - ``control``
     - the packet arrived on the control lane

The local node must accept egress traffic regardless of its own ingress progress.
A user that reinjects ejected packets must keep storage for them that does not
depend on ingress. The worst-case amount is part of the reinjection work that is
not built in this release.

Control messages and the mailbox
--------------------------------

Firmware sends and receives one-flit control messages through the mailbox. A
message travels on the control lane and is routed as described under Routing.
Control-lane flits that leave the router on port 0 go into the mailbox, never to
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
message. It is also set for the one cycle in which a pending fault report
claims the free register, one cycle before the report loads. A send decided on
the status of the cycle before still finds the register free and is loaded,
and the report waits, so a firmware message is never lost to a report.
Clearing ``CTRL.enable`` empties the transmit register, and a message that port
0 had not taken is lost.

Fault reports
~~~~~~~~~~~~~

With ``FAULT_REPORT`` enabled and the router enabled, a network port that stops
sending queues a link-down report, and a port that starts sending queues a
link-up report. Sending is the "port sending" bit of ``LINK_STATUS``. A port
has one pending report of each kind. Reports go out from the transmit register
when firmware has nothing to send, ports in round-robin order. When both kinds
are pending for a port, the kind that matches the present link state goes
last, so the last report of a port gives its present state. Link edges while
reports are off are not reported later, so links already sending when reports
are turned on send nothing. Clearing ``FAULT_REPORT`` enable or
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
``MailboxDepth`` flits, which keeps all 128 data bits of each (the header
included). ``MBOX_RX_DATA0`` to ``MBOX_RX_DATA3`` show the oldest flit and read
0 when the FIFO is empty, and ``MBOX_RX_POP`` removes it. The FIFO keeps its
flits while the router is disabled. A poisoned control flit is dropped before
the FIFO.

The free slots of the FIFO are the credits of port 0's output control lane.
They are zero while the router is disabled, are loaded with the free slots when
enable rises, and are then returned one per cycle, one for each pop and one for
each dropped poisoned flit. A full FIFO therefore holds control flits back in
the input control lanes.

Registers
---------

The APB4 slave decodes a 12-bit byte address. Every access takes two cycles
except bank commands and the table and bitmap data ports, which add wait states.
PSTRB and PPROT are ignored, so every write stores a whole word. PSLVERR is set for an
unmapped address, an illegal field value and a refused table or bank operation,
and such a write changes nothing. PREADY is low while the router is in reset, and
an access whose setup phase is in the first cycle after reset completes normally.
A counted event shows in a counter read whose access phase is at least three
cycles later.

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
     - [11:0] blocked-head threshold in cycles, 0 disables recovery
   * - 0x014
     - ``HOP_BUDGET``
     - RW
     - 64
     - [7:0] hop budget, 0 disables it
   * - 0x020
     - ``BANK_CMD``
     - WO
     - 
     - [1:0] command (1 arm, 2 commit, 3 retire), [4] bank, [11:8] epoch, [12] region
   * - 0x024
     - ``BANK_STATUS``
     - RO
     - 0
     - bank 0 state [1:0], epoch [7:4], region [8]; bank 1 at [17:16], [23:20], [24]
   * - 0x030
     - ``TABLE_ADDR``
     - RW
     - 0
     - [11:0] entry index (destination node), [16] bank
   * - 0x034
     - ``TABLE_DATA``
     - RW
     - 
     - [17:12] detour, [11:6] up, [5:0] down
   * - 0x038
     - ``BITMAP_ADDR``
     - RW
     - 0
     - [6:0] bitmap word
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
   * - 0x080
     - ``CNT_DEAD_DEST``
     - RC
     - 0
     - packets discarded for a dead destination (input ports and ingress)
   * - 0x084
     - ``CNT_BAD_INJECT``
     - RC
     - 0
     - packets dropped or cut at ingress
   * - 0x088
     - ``CNT_POISON``
     - RC
     - 0
     - poisoned packets discarded at egress
   * - 0x08C
     - ``CNT_RECOVER_BLOCKED``
     - RC
     - 0
     - recoveries after the blocked-head threshold
   * - 0x090
     - ``CNT_RECOVER_HOPS``
     - RC
     - 0
     - recoveries after the hop budget
   * - 0x094
     - ``CNT_EJECT``
     - RC
     - 0
     - packets ejected for reinjection
   * - 0x098
     - ``CNT_LINK_ERROR``
     - RC
     - 0
     - link protocol errors

Firmware changes ``NODE``, ``RADIX`` and ``HOP_BUDGET`` only while the router
is disabled, because a buffered head is compared with ``NODE`` and
``HOP_BUDGET`` as it arrives.

In the masks of a table entry, bit i stands for network port i+1. Counters are 32
bits, saturate, and clear on any write. An event that arrives in the cycles of
a clearing write may be lost with the old count. Bank states are 0 free, 1 loaded, 2
current and 3 draining.

Writing ``TABLE_DATA`` stores the entry at (bank, index) of ``TABLE_ADDR`` and
then increments the index, wrapping at 4,095. The bank must be free, otherwise
the write fails with PSLVERR and the index stays. Reading ``TABLE_DATA`` returns
the entry at (bank, index) of any bank and leaves the index. In the build without
the detour table bits 17:12 are ignored and read as 0. After a reset the banks
hold unknown data, so firmware must load every entry it needs before the first
arm of each bank. Writing ``BITMAP_DATA`` stores the word and increments the word
index, wrapping at 127. The bitmap is all clear after reset and can be written at
any time.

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
cycle *t*\ +1, so heads bound and lookups made from that cycle see them. A
commit is a register update, so no port stalls for it. Packets injected after
a commit carry the new epoch, and adaptive packets may carry any epoch.

An escape or control head is bound at this router in the cycle after it is
written into an input lane, to the live bank whose epoch equals its header
epoch, and every lookup for it reads that bank, whatever is armed or committed
later. A head that matches no live bank stays unbound and is ejected with the
lost escape path cause without a table read, even when a bank of its epoch is
armed before its lookup. A recovered head is bound to the current bank in the
cycle its lookup is granted, and takes that bank's epoch. Packets bound to a
bank are counted in its resident count until they leave the router, and a head
sent on a network port stays counted at the output port until its credit
returns. The counting rules are in "Kolwezi-RTR table epochs".

``DRAIN0`` and ``DRAIN1`` show the resident count and the event counter of
bank 0 and bank 1, read together in one access. A change of the count in cycle
*t* shows in the register from cycle *t*\ +2. The event counter adds one in
every cycle in which the bank's count changes, whatever the number of changes
in that cycle, and wraps at 2\ :sup:`24`. A reset clears both fields of both
banks and frees both banks.

A retire taken in cycle *t* is accepted only when the bank is draining, its
count is zero, no change of its count happened in cycle *t*\ -1, and no
increment of it happens in cycle *t*. The bank is free from cycle *t*\ +1.
When a retire meets a head of its bank, the outcome follows from the cycle in
which the head was written. A head written in cycle *t*\ -1 is bound in cycle
*t*, so the retire is refused. A head written in cycle *t* binds to no bank, so
the retire is accepted and the head is ejected with the lost escape path
cause.

Enable and reset
----------------

While ``CTRL.enable`` is low the router sends nothing, advertises no credits,
holds TREADY low and drives ``net_ready_o`` low, so the link layer keeps every
link down. Setting enable starts each link's hold and settle timing. Firmware
configures the node, radices, thresholds, bitmap and tables before it sets
enable.

A reset of the router loses everything it holds. Its ``net_ready_o`` outputs
drop, so the link layer takes its links down at both ends and the neighbours
count the lost traffic. After reset the router refuses AXI-Stream traffic and
advertises no credits until firmware has configured and enabled it.

Not in this release
-------------------

Link-fault handling inside the router (a poisoned tail synthesized when a link
drops mid-packet, output drain, and re-routing of heads allocated to a link that
drops), retire with the drain counters, control messages with the mailbox and the
relay, injection throttling during an epoch change, the escape timeout during an
epoch change, the event FIFO and the interrupt are not built yet. The known-issues
list in the README tracks them.
