Table epochs
============

Each router keeps its routing tables in two SRAM banks, so firmware can load
the tables of a new epoch while packets still use the old ones. A bank is free,
loaded, current or draining, and a live bank (any state but free) carries a
4-bit epoch. Escape and control packets carry an epoch in the header and are
routed only by the bank of that epoch, so the escape lane of one router never
mixes two up*/down* trees. Adaptive packets ignore epochs, except that a
recovering head takes the epoch of the current bank. The protocol below is the
one that the two Murphi models in ``model/`` check, and the rules at the end
are what the RTL and firmware must follow for those results to hold.

Bank commands
-------------

Firmware drives the banks with three commands written to ``BANK_CMD``. A
command that is refused answers PSLVERR and changes nothing. Table writes go
only to a free bank.

.. list-table::
   :header-rows: 1

   * - Command
     - Accepted when
     - Effect
   * - Arm (bank, epoch, region)
     - ``CTRL.enable`` is set, the bank is free, and the other bank is free or
       has another epoch
     - the bank becomes loaded with the epoch and region flag
   * - Commit (bank)
     - ``CTRL.enable`` is set and a bank is loaded
     - the loaded bank becomes current, the current bank becomes draining
   * - Retire (bank)
     - the bank is draining, its resident count is zero, and no packet is
       counted into it in the same cycle
     - the bank becomes free

Arm and commit are refused while the router is not enabled. A router that was
reset comes back with both banks free and enable clear, so a command that
firmware meant for the router before the reset cannot arm a bank whose RAM
holds garbage (see the first counterexample below).

Counting packets
----------------

Every bank has a resident count of the escape and control packets bound to it
at this router, and a wrapping event counter that moves whenever the resident
count moves. A packet is bound when it arrives or when it is recovered, and the
count covers it until its tail leaves. After its head leaves on a network port,
the output port keeps counting that head until its credit comes back, so a
packet on its way to the next router is counted at the router it came from.
For a while a packet is counted at two routers, but it is never counted at
none.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
     - Resident count of the bank
   * - escape or control head written into the input FIFO
     - the cycle after the write, from the registered header
     - +1 for the live bank whose epoch equals the header's, if there is one
   * - recovery lookup granted
     - the grant cycle
     - +1 for the current bank
   * - tail leaves the input port (switch, ejection, discard or delivery)
     - the pop cycle
     - -1 for the bound bank
   * - head leaves on a network port
     - the pop cycle
     - +1 at the output port for the bank in the route state
   * - credit for that head returns
     - the cycle after the credit pulse arrives (the pulse is registered)
     - -1 at the output port
   * - link drops
     - the cycle after ``link_up`` falls, when the port stops receiving
     - every head the output port still holds is released
   * - router reset
     - reset
     - counts and event counters are cleared

The event counter of a bank moves by one in every cycle that brings any of
these changes to it, even when an increment and a decrement cancel. The resident
count needs 8 bits, because one router holds at most 60 escape packets, 7
control flits, 7 recovered heads and 66 heads waiting for credits. The event
counter has 24 bits. After the last commit no packet of the old epoch is
created (recovered heads and reinjected packets take the new one). At most
4,096 x 74 old packets are left, each passes a router at most twice (an
up*/down* route visits a router at most once per phase), and a pass makes three
events. That is under 1.9 million events, so the counter cannot wrap
around to its old value between two reads of one drain check. Both fields of a
bank are read in one 32-bit register access, so a pair comes from one cycle.

Binding and lookups
-------------------

An escape or control head is bound once, in the cycle after its head is
written, to the live bank whose epoch equals its stamp, and the route state
keeps that bank. Its lookup reads the bound bank, whatever has been armed
since. A head that matched no live bank is answered as an ejection with the
lost escape path cause, without a RAM read, even if a bank of its epoch is
armed before its lookup. A head routed again after its output link dropped
reads its bound bank again.

A recovering head reads the current bank and is counted in it at the lookup
grant. The lookup returns the bank and its epoch with the entry, and the route
state keeps both. The stamp and the phase written as the head leaves come from
the route state, never from the bank that is current when it leaves, so a
commit between the lookup and the departure cannot restamp the packet. A head
whose route is already a recovery route is not recovered again and does not
time out on the adaptive lane, so its binding never changes.

While a router has a loaded or draining bank, an escape or control head blocked
past the threshold is ejected for reinjection. Two trees can form a cycle of
escape buffers that neither tree has on its own, and this breaks it. Outside an
epoch change escape heads never time out.

An epoch change
---------------

Say epoch 5 is current in bank 0 at every router and a link fails. Firmware
builds the new tree and runs the change:

1. At every router it writes the tables of epoch 6 into the free bank 1 (only
   the entries that differ from its shadow of bank 1, or all of them if it
   does not trust that shadow) and arms bank 1 with epoch 6.
2. Once every router is armed it commits every router, in any order. From its
   commit on, a router stamps recovered heads with epoch 6, and escape packets
   of both epochs cross the network.
3. It runs the drain check below until it passes.
4. It retires bank 0 at every router, in any order, and the change ends.

Each router throttles injection from its commit to its retire. The next change
uses epoch 7 and bank 0.

The drain check
---------------

The check starts after every commit has completed. Firmware reads the resident
count and event counter of the old epoch's bank at every router (first pass),
then does the same again (second pass). The order within a pass is free, but
the second pass starts after the first one ends. The old epoch has drained when
every count read zero in both passes and every event counter read the same
value in both passes. The check fails, and both passes start again, when any
of the following holds at a router.

* A count is not zero.
* The event counter differs between the passes.
* The bank read in the first pass is no longer draining with the old epoch.
* Firmware learns that the router was reset during the check.

A router that has no bank of the old epoch in the first pass (it was reset and
rejoined without it) is skipped. Such a router ejects any old-epoch packet that
reaches it.

The two reads of one router must be fewer than 2\ :sup:`BankEventBits` cycles
apart, which is 2\ :sup:`24` cycles (about 31 ms at 533 MHz) in the shipped
builds. The event counter adds at most one per cycle, so within that distance
it cannot come back to the value of the first read once the count has changed.
Further apart it can wrap to that value, and a bank that is still in use would
pass the check. When firmware cannot keep the two reads of a router that close,
it must count the check as failed and start both passes again. The unit
testbench of the controller shows this with a 4-bit counter: reads 15 cycles
apart always see a change, while reads 16 or more cycles apart with 16 changes
between them see the same value.

The rule holds because a packet is counted somewhere at every moment. Take any
packet of the old epoch still in the network at the end of the first pass, and
the router that counts it then. That router read zero in its first pass, so the
packet arrived after that read and its event counter moved before the second
pass, which then reads another value because the reads are close enough. A
reset clears the counter and can make it read the same value again, which is
why a reset during the check fails the check.

Faults during a change
----------------------

A link that drops releases every head its output ports still hold in the
resident counts and moves their event counters, because those credits will
never come back. Packets on the link are truncated as usual. The old tables may
still route toward the dead link, and a head with no legal live output is
ejected as a lost escape path.

A second fault during a change does not start a new change. The running change
finishes with its tables, which may send packets into the new fault and get
them ejected, and the next change starts once the last retire is done.

A router reset loses every packet the router holds, frees both banks and clears
enable. Firmware learns of it from the fault reports or from a refused arm or
commit. It then marks its shadows of both banks at that router as unknown and
leaves the router out of the running change. A reset during the drain check
fails the check.

Rejoin happens only between changes. Firmware writes the current epoch's
tables whole into bank 0, sets enable, arms bank 0 with the current epoch and
commits it. The next change brings the router's links back into the tree.
Between enable and the commit the router has no live bank, so an escape head
that reaches it is ejected and a recovery has no current bank and ejects too.
A head that arrived in that window stays unbound after the commit, so it is
ejected and never counted.

Firmware keeps a shadow of each bank's last contents and writes only changed
entries against the shadow of that same bank. After a reset, or when a refused
arm shows that the router was reset, it writes whole.

Rules for the RTL
-----------------

The reconfiguration controller and the units around it must follow these rules.

1. Arm and Commit are refused while ``CTRL.enable`` is clear. The registers can
   refuse them before they reach the controller, or the controller can see the
   enable bit.
2. Arm is refused when the bank is not free, or when the other bank is live
   with the same epoch. Commit is refused without a loaded bank.
3. Retire (bank) is refused unless the bank is draining, its resident count
   (held heads included) is zero, and no head or recovery lookup is counted
   into it in the same cycle. A retire that wins frees the bank at the end of its
   cycle, and heads written in that cycle bind to no bank.
4. The bank state that binding and lookups read is registered. A command takes
   effect for heads bound or looked up from the next cycle.
5. An escape or control head is bound in the cycle after its head is written,
   from the registered header and bank state, and the route state keeps the
   bank. Its lookup reads that bank. A head bound to no bank gets an ejection
   with the lost escape path cause and no RAM read, even if a bank of its
   epoch is armed before its lookup.
6. A recovery lookup reads the current bank and counts the head in it at the
   grant. The route state keeps the bank and the epoch read.
7. The header stamp and the phase come from the route state. The output port
   counts a head it sends against the bank in the route state, which travels
   with the switch grant to the output port, until the head's credit returns.
8. The input port decrements the bound bank when the packet's tail leaves, by
   the switch, by ejection, by a dead-destination discard or by delivery.
9. A link drop releases every held head of that output port in the counts of
   their banks and moves their event counters.
10. Every change of a resident count moves the event counter of that bank. The
    count (8 bits) and the event counter (24 bits, wrapping) of a bank are read
    together in one 32-bit register.
11. A head routed again after its output link dropped reads its bound bank.
12. A head whose route is a recovery route is never recovered again and never
    times out on the adaptive lane.
13. While a bank is loaded or draining, an escape or control head blocked past
    the threshold is ejected for reinjection with the timeout cause.
14. Reset frees both banks and clears every count and event counter.

Firmware must follow these rules.

1. Arm every router before committing any, and commit every router before the
   drain check starts.
2. Run the drain check as described above, and retire only after it passes.
3. Do not start a change while a change or a rejoin is in progress. A second
   fault waits for the next change.
4. Write a diff only against a trusted shadow of that bank. Distrust both
   shadows of a router once it is known to have been reset.
5. Rejoin in the order whole write, enable, arm, commit, and only between
   changes.
6. Take the next epoch as the current one plus one, modulo 16. A retired epoch
   number is reused only after its drain check passed.

Models
------

Both models are written for rumur, which generates a C verifier. ``make model``
checks that rumur and the C compiler exist, generates and compiles every model
(``-O2 -mcx16``), runs it in the build folder, and fails when a model finds an
error, does not finish within 300 s, or cannot run.

The message model (``epoch_messages.m``) has three routers on a ring with root
0, two banks each, up to three packets and one firmware agent. Every router has
a one-packet escape buffer per input and the up*/down* tables of a BFS tree
over the links that firmware believes are up. At the start link 0-1 is down
and epoch 0 holds the tree without it. The link then comes back, and the change
to the full tree turns link 1-2 around, so packets of both epochs can fill the
three escape buffers of the ring. Firmware follows the procedure above. It reads
fault reports late, loads and arms every router in one step, commits routers in
any order, runs the two drain passes in any order or in router order, and
retires everywhere in one step. Faults come one at a time so the ring never
splits. A fault is a link drop or the reset of router 1 or 2, a dropped link
can come back, and a reset router rejoins. A packet is injected adaptive at any
router toward a destination that no other packet has, can be delivered by the
adaptive network over a live link or recovered at any time, and an ejected
packet is reinjected at the router that ejected it. The model checks these
properties.

* An escape packet is routed only by a live bank of its own epoch whose tables
  are the ones it was stamped from, and never by tables of unknown contents.
* Every bound packet holds a live bank of its epoch, and the live banks of a
  router have distinct epochs.
* A retire never succeeds while a packet bound to that bank or a held head of
  it remains at the router.
* When the drain check passes, no packet of the old epoch is bound, on a link
  or held anywhere.
* Packets leave the network only by delivery, a dead destination, truncation
  on a link that drops, or a router reset. An ejected packet is reinjected and
  delivered once.
* Every state has a way forward, and from every state all packets can finish
  and the change can end (a liveness property).

The message model leaves out multi-flit packets, buffers deeper than one
packet, control flits and the mailbox, throttling, the region flag and the
detour table, adaptive routing beyond one hop, a moving root and faults that
split the network. A credit returns in the same step that frees the slot,
which only shortens the overlap in the counts. Arming and retiring are single
steps because their order is not visible to traffic before the first commit and
after a passed drain check. The event counter is kept only as "moved since the
first-pass read", which is what a counter that cannot wrap within a check
gives. Epochs run modulo 2, so an epoch number is reused at every second
change.

The pipeline model (``epoch_pipeline.m``) is one router, cycle by cycle, from
the registered header to the credit return. Port 0 has a two-packet escape
queue, port 1 a one-packet escape queue and an adaptive head that can be taken
for recovery. Each cycle can bring a head on each port, a recovery, a credit
return and one bank command (arm, commit or retire on either bank), and
round-robin grants pick any requester. It has the stalls the pipeline defines
(one route compute per port per cycle, one grant per bank per cycle, one grant
per output per cycle, credits) and no bypass of the registered bank state or
counts. It checks that lookups read only live banks of the right epoch or the
current bank, that a head leaves stamped with the epoch of the bank it is
counted in, that the counts equal the packets bound to each bank, that no
bound packet holds a freed bank, and that the router always drains. It leaves
out multi-flit packets, link drops and the table write port, which only
touches free banks that no lookup reads.

.. list-table:: Runs of ``make model`` on an eight-core machine shared with other jobs
   :header-rows: 1

   * - Run
     - Size
     - States
     - Time
   * - messages_two_trees
     - 3 packets, no fault, drain passes in any order
     - 196,065
     - 9 s
   * - messages_stray_retire
     - 2 packets, one retire issued before the drain check passes
     - 137,101
     - 6 s
   * - messages_one_fault
     - 2 packets, one fault, drain passes in router order
     - 1,674,447
     - 49 s
   * - messages_two_faults
     - 1 packet, two faults, drain passes in router order
     - 1,731,866
     - 30 s
   * - pipeline
     - 2 ports, recovery, 2 banks, epochs modulo 2
     - 128,372
     - 43 s

The whole target took 3 min 0 s, of which generating and compiling the
verifiers took about 40 s. Three packets with one fault and two packets with
two faults reached 10 and 21 million states and did not finish within five
minutes, so the runs split the sizes as above.

Counterexamples
---------------

Each case below was found by a model, fixed in the protocol above, and is kept
as a directed test for the network testbench in
``dv/tests/cases/epoch_counterexamples.txt``. The last three cases reproduce
faults that the plan had already fixed, and were run to show that the models
catch them.

.. list-table::
   :header-rows: 1

   * - Case
     - Failing case
     - Fix
   * - ``stale_arm_after_reset`` (message model)
     - A router resets after firmware wrote changed entries into its free bank
       and before the arm. The arm reaches the reset router, finds a free bank
       and loads it with garbage that firmware believes is the new table.
     - Arm and commit are refused while the router is not enabled, and rejoin
       sets enable before it arms.
   * - ``unbound_head_at_rejoin`` (message model)
     - A head reaches a rejoining router before its bank is armed, so it is
       not counted. The arm then gives its epoch a bank, the drain check reads
       zero, and a lookup by epoch would route the head by the old tables.
     - The bank is bound when the head is written and the lookup reads the
       bound bank. An unbound head is ejected.
   * - ``reset_between_drain_reads`` (message model)
     - A packet passes a router between the router's two drain reads, and the
       router resets before its second read, clearing the event counter that
       saw it.
     - A reset during the check, or a second read that finds the bank no
       longer draining, fails the check.
   * - ``retire_same_cycle_as_head`` (pipeline model)
     - A head is written in the cycle before a retire of its bank lands. The
       retire reads a count of zero while the head is counted into the bank in
       the same cycle.
     - Retire also checks the increments of its own cycle.
   * - ``arm_while_head_waits_for_route`` (pipeline model)
     - An unbound head waits behind another head of its port for a route
       compute, and an arm of its epoch lands. A lookup by epoch routes it by a
       bank it is not counted in.
     - Same fix as ``unbound_head_at_rejoin``.
   * - ``two_epoch_ring`` (message model)
     - Without the escape timeout, three escape buffers of the ring fill with
       packets of both epochs, each waiting on the next.
     - Escape timeout while a bank is loaded or draining.
   * - ``link_drop_during_drain`` (message model)
     - Without the release on a link drop, a head held for a credit that never
       returns keeps the count above zero and the drain check fails forever.
     - A link drop releases the held heads.
   * - ``commit_while_recovering_head_waits`` (pipeline model)
     - Stamping a recovered head with the epoch that is current when it leaves
       gives it another bank's epoch after a commit.
     - Stamp and phase from the route state.
