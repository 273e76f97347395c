Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan against the
requirements added cases C1 to C5. The table keeps each failing case, its
severity, the fix (or why there is none) and the test, proof or run that covers
it. A test name is given only where that test exists and exercises the case, a
proof is named by its job in ``make formal``, and a cover that is only
reasoning is marked as such. Rows D1 to D3 were found in network test runs of
the link-fault and reconfiguration work. That work has not had a separate
review of its plan. Rows E1 to E4 come from a review of the handback of waiting
adaptive heads and the shorter credit loop, made by a reviewer who had only the
requirements and the changed documents.

.. list-table::
   :header-rows: 1
   :widths: 4 6 40 30 20

   * - #
     - Sev.
     - Failing case
     - Fix
     - Covered by
   * - R1
     - High
     - During an epoch change after a link returns or the root moves, a link can
       point up in the old tree and down in the new one. Old-epoch packets at
       routers not yet committed and new-epoch packets at committed ones then
       fill a ring of escape buffers, each waiting on the next. Each tree is
       acyclic but their union is not, and nothing recovers an escape head
       whose outputs are live. Control flits routed by each router's current
       bank close the same cycle.
     - While a router has a loaded or draining bank, an escape head blocked past
       the threshold is ejected for reinjection. Control flits carry an epoch,
       are routed by that epoch's bank, and go to the mailbox when blocked past
       the threshold during a change.
     - Epoch message model (``make model``); network tests ``two_epoch_ring``
       and ``nodetour_two_epoch_ring``
   * - R2
     - High
     - An escape head leaves on a link that drops before its credit returns.
       The sender ignores credit pulses from then on, so its resident count for
       that epoch never reaches zero, every retire fails and throttling stays
       on.
     - A link drop releases every head the output port still holds in the
       resident count and bumps the event counter.
     - Epoch message model (``make model``); network test
       ``link_drop_during_drain``; output port unit test ``unit_output_port``
       (every held head released on a drop); ``make formal`` (proof
       ``output_port/held``, held-head counts are zero after a drop)
   * - R3
     - High
     - A link flaps while the upstream output drains a packet, and headless
       body flits go out on fresh credits. Or the link drops during credit
       advertisement and the upstream ends up with more credits than slots.
     - Drain is latched per packet until its tail. Each input lane has a
       pending-credit counter that is cleared on a drop, loaded with the free
       slots on a rise and incremented per freed slot. Headless flits and
       flits without credit are discarded and counted, and their credits
       returned.
     - Input port unit test ``unit_input_port`` (pending counters, headless
       and no-credit discards); allocator unit test ``unit_allocator`` (flap
       during a drain); output port unit test ``unit_output_port`` (drop during
       credit advertisement); network tests ``link_skew`` and ``fault_flap``;
       ``make formal`` (proofs ``input_lane/credit`` and
       ``output_port/credit``)
   * - R4
     - High
     - A recovering head reads bank A, firmware commits before it leaves, and
       the rewrite stamps bank B's epoch with A's phase. Downstream routes it
       by B, so it can take an up link after a down link, and the resident
       counts go wrong.
     - The lookup returns the bank and epoch with the entry, both are kept in
       the packet's route state, and the stamp, phase and counts use them.
     - Epoch pipeline model (``make model``); lookup unit test
       ``unit_route_lookup`` (stored bank and epoch); network tests
       ``recovery`` (up*/down* order and epoch stamps) and
       ``commit_while_recovering_head_waits``; ``make formal`` (proof
       ``route_lookup/escape_bank``, a bound head's escape lookup reads its own
       bank)
   * - R5
     - High
     - Firmware writes only changed entries into a free bank whose contents are
       two epochs old, or unknown after a reset, so the table mixes trees.
     - A diff is taken against that bank's own last contents, and each bank's
       first load after a reset is whole.
     - Epoch message model (``make model``); firmware unit test
       ``unit_firmware`` (diff against the bank's shadow, and a router reset
       before its arm rejoined with whole loads); network tests ``stale_arm_after_reset`` and
       ``reset_one``
   * - R6
     - High
     - VC allocation chained a 16:1 route-state read, a most-credits compare
       over six candidates and a 14-way round-robin, about 2.3 to 3.0 ns
       against 1.876 ns.
     - The front packet's route state and a credit ranking per lane are
       registered, so the output pick is a masked priority select before the
       arbiters.
     - ``make synth`` with three seeds. The loop meets the clock with about
       100 ps to spare, short of the 150 ps margin asked for layout.
   * - R7
     - High
     - Lookup arbitration straight from the input pins took about 2.05 ns plus
       the input delay.
     - Only the FIFO write hangs off the pins. Route compute and lookup
       arbitration work from the registered head in the next cycle, with
       speculative switch allocation keeping the latency at 4 and 5.
     - Network tests ``latency`` and ``latency_region``; ``make synth``
   * - R8
     - High
     - With one lookup per bank per cycle, a region router carrying only
       one-flit packets needs 1.62 lookups per cycle at 0.4 load and saturates
       near 0.25.
     - No change: the bank size is the specification's. The throughput targets
       use lengths of 1 to 9 flits, and the one-flit limit is documented.
     - ``make perf`` (throughput with the 1 to 9 mix, and ``region_one_flit``
       for the one-flit figure); network test ``region_one_flit``
   * - R9
     - High
     - VC allocation ran only after the previous tail had crossed, leaving idle
       cycles between packets on a lane, so the local port could not carry 0.5
       flits per cycle of short packets.
     - The output lane is released on the tail's switch grant, and the next
       packet allocates in the following cycle with speculative switch
       allocation.
     - Network test ``back_to_back``; allocator unit test
       ``unit_allocator`` (back-to-back packets on one VC move one flit a
       cycle)
   * - R10
     - High
     - A head holding an output lane gets its switch grant in the same cycle as
       its blocked counter passes the threshold. It leaves on one lane and its
       body follows on another.
     - The allocator owns the decision. The detector releases a lane only when
       the head has no grant, and any grant clears the counter. A packet never
       holds two output lanes (assertion).
     - Allocator unit test ``unit_allocator`` (both orders of the
       coincidence); the VC allocator's assertions ``a_one_vc_per_packet`` and
       ``a_held_vc_onehot`` in every simulation of the allocator; ``make
       formal`` (proof ``allocator/owner``)
   * - R11
     - Medium
     - Egress backpressure holds an adaptive head routed to port 0 past the
       threshold. It is recovered, finds no escape entry for its own address
       and is ejected at its own destination.
     - Destination-is-self is checked first on every lane, and a head routed to
       port 0 never counts as blocked.
     - Network test ``egress_backpressure``
   * - R12
     - Medium
     - The credit loop of 2L + 6 cycles lets one escape lane reach only 56 to
       71 percent of the link and the control lane one flit per round trip.
     - None: both depths are the specification's. The rates are documented.
     - Network tests ``control_messages`` and ``make perf`` (``control_lane``)
       measure the control lane, and ``lane_rate_escape_l6`` the escape lane
       (0.556 flits per cycle with 5-flit packets on a 6-cycle link whose far
       end is their destination, so their heads need no table there, against
       10/19 for packets that go on past the far end).
   * - R13
     - Medium
     - A head sitting in the output register when its link drops is lost,
       though none of it crossed the link.
     - None: the output register drives the link, so this is a flit in flight.
       The packet counts as truncated by the fault.
     - Network test ``fault_head``
   * - C1
     - High
     - Two nodes each send a nine-beat packet to the other and pause after the
       header beat until an operand packet arrives. Cut-through ingress
       forwards both heads, each takes the other node's local adaptive lane
       until its tail, and the operand packets need those lanes. Heads routed
       to port 0 never count as blocked, so the deadlock is permanent.
     - A packet from port 0 requests an output only once its tail is in the
       local input buffer, which holds a whole packet.
     - Input port unit test ``unit_input_port`` (port 0 waits for the tail)
   * - C2
     - High
     - The two ends of a link see ``link_up`` rise some cycles apart. The early
       end advertises its credits while the late end still ignores them, so
       they are lost and the link stays up with no credit.
     - The specification bounds the skew at 8 cycles. A port listens only after
       ``link_up`` has been high for 32 cycles and sends 16 cycles later, so
       the far end is always listening first, and stale traffic from before a
       drop is never counted.
     - Network test ``link_skew``
   * - C3
     - High
     - After a router reset in mid-packet the user keeps the next beat valid,
       and ingress takes payload as a header. On egress, a user holding part of
       a packet joins it to the next one.
     - TUSER carries a first-beat bit in both directions. Ingress drops beats
       until one has it, and on egress it tells the user to drop an unfinished
       packet.
     - Local interface unit test ``unit_local_if`` (missing first bit, reset
       in mid-packet)
   * - C4
     - High
     - Nothing tells the link layer that a router is in reset or not yet
       enabled, so a neighbour keeps sending into it, and credits are either
       never advertised or doubled at enable.
     - ``net_ready_o`` is low from reset until the router is enabled, and the
       link layer must hold ``link_up`` low at both ends while it is low.
     - Network tests ``reset_traffic`` and ``reset_one``
   * - C5
     - Medium
     - A user with a finite reinjection buffer stops accepting egress while it
       waits for ingress, and the head in front of the local input buffer waits
       for egress.
     - The specification requires the user to accept egress regardless of
       ingress and to keep ejected packets in storage that does not depend on
       ingress. Reinjected packets are exempt from throttling. No finite
       worst-case storage follows from the router alone (see the known issues).
     - Network test ``reinject_load`` (a user with a 64-packet store)
   * - D1
     - High
     - After enable every link is down for 49 cycles. An adaptive head with no
       live minimal output, sent to recovery at once, finds no live escape
       output either and is ejected at its own source, so packets injected
       right after enable come back as lost escape paths.
     - An adaptive head with no live output keeps its minimal set (or its empty
       detour set) and waits like any blocked head, so it leaves when a link
       comes up or recovers at the threshold. A head whose route was computed
       with live ports and whose last live port then drops is handed back to
       route compute (row E1 onwards).
     - Network test ``reset_traffic``; allocator unit test ``unit_allocator``
       (dead adaptive head waits)
   * - D2
     - Medium
     - A recovered head handed back after its output link dropped asks its
       escape lookup with epoch 0, because the packet's own stamp is still the
       adaptive one, and the lookup's epoch checks fire.
     - The request carries the epoch of the bank the head is bound to.
     - Network test ``fault_flap``; input port unit test ``unit_input_port``
       (a recovered head routed again asks with its bank's epoch)
   * - D3
     - Low
     - Between enable and the first commit a router has no current bank, and a
       local packet accepted then carries epoch 0.
     - None: adaptive packets may carry any epoch, and a recovery takes the
       epoch of the current bank. Firmware that wants every stamp to name a
       live epoch starts local traffic after the commit.
     - Network test ``reset_one`` (a beat offered in the first cycle after
       reset)
   * - E1
     - High
     - A head recovered by the hop budget waits on the escape lane, its port
       drops and it is handed back. Rechecking the budget would recover it a
       second time, count it twice in its bank and leave that bank's count at
       one for ever, so no retire is accepted again.
     - Route compute checks the bound flag before the hop budget, so a bound
       adaptive-lane head always asks for its escape route in its own bank.
       The design already did this, and the microarchitecture's list of rules
       now has the same order.
     - Input port unit test ``unit_input_port`` (a recovered head routed again
       asks with its bank's epoch) and network test ``fault_flap``. The
       budget case followed by a drain check has no test of its own.
   * - E2
     - Medium
     - Inside a fault region a head with the detour route {Y+} is handed back
       when Y+ drops. Its new detour answer, masked by the live links, is empty,
       and an empty set is never handed back, so the head cannot use Y+ when it
       returns and waits for the deadlock detector. With a threshold of 0 it
       never leaves.
     - A detour answer keeps the whole detour mask, and one with no live port
       is parked, so the head leaves by the first port of the set that comes
       back. The allocator also hands back every parked head that still has no
       live port in the cycle after a link comes up or a bank is committed, so
       new tables with a live port reach it, a minimal parked head included.
     - Network tests ``region_head_link_back`` (the dropped port comes back)
       and ``region_head_commit`` (firmware commits new tables from the fault
       report while the port stays down), both with a threshold of 0. Lookup
       unit test ``unit_route_lookup`` (parked detour answers) and allocator
       unit test ``unit_allocator`` (handback of parked heads after a commit
       or a link rise).
   * - E3
     - Low
     - The credit loop was one cycle longer than the plan, 2L + 7 for a head
       routed without a table, so the adaptive lane of a 6-cycle link ran at
       16/19 of the link.
     - An input lane that owes no other credit returns the credit of a popped
       flit in the pop cycle. The loops are now 2L + 5 for a body flit, 2L + 6
       for a head routed without a table and 2L + 7 for a head that needs a
       lookup, given in the interface specification with the rates they allow.
     - Input port unit test ``unit_input_port`` (credit cycle of a head, of
       streaming packets and after a rise); network tests ``back_to_back``,
       ``lane_rate_adaptive_l4``, ``lane_rate_adaptive_l6`` and
       ``lane_rate_escape_l6``
   * - E4
     - Medium
     - An adaptive head routed to X+ alone waits for a credit, and X+ drops
       while Y+, also minimal, is up. The head waited for the blocked-head
       threshold and then left on the escape lane.
     - Every routed head without an output lane whose ports are all dead is
       handed back to route compute, except heads for port 0, parked routes
       and empty detour sets. A head that keeps a live port keeps its route
       and leaves by it.
     - Allocator unit test ``unit_allocator`` and input port unit test
       ``unit_input_port`` (handback when the last live port drops); network
       test ``reroute_waiting_head``

Link layer
----------

The link layer's plan was reviewed before design work by a reviewer who had
only the requirements, the plan and the router's rules for its network ports
and for link faults. Rows L1 to L5 keep the cases found. The tests named in
them belong to the link testbench (see Kolwezi-RTR link layer verification),
and every one of them passes in ``make test-link``. The replay model found a
further fault after the review, listed as L6.

.. list-table::
   :header-rows: 1
   :widths: 4 6 40 30 20

   * - #
     - Sev.
     - Failing case
     - Fix
     - Covered by
   * - L1
     - High
     - Flits 35 and 36 are unacknowledged when the link drops. Both buffers
       are emptied but the sequence numbers are kept, so after the next
       link-up the receiver still expects 35, holds 37 and NAKs 35 and 36,
       which the transmitter no longer has. No acknowledgment or credit comes
       back, and the link retrains and drops for ever. A reset of one end
       alone does the same, since the other end's 37 lies outside the window
       of a receiver that restarted at 0.
     - Every entry to Down and every reset clears the replay and receive
       state, so each link-up after a drop or a reset of either end starts
       the sequence numbers and credit counts at zero at both ends. A retrain
       keeps them.
     - Link tests ``link_drop_unacked``, ``link_reset_a`` and
       ``link_reset_b``; the replay model with a drop and a reset of one end
       (``make model``)
   * - L2
     - High
     - A starts a retrain and B joins about ten cycles later. B's first config
       set already carries the flag that it has seen A's set, so A goes active
       without ever sending its own flag, and B waits until its training
       timeout drops the link. In a first training the same order leaves
       ``link_up`` high at A and low at B for the whole timeout.
     - An end enters Active only once it has received the partner's flag and
       has sent its own flag in at least ``FLAG_COUNT`` consecutive cycles (16
       by default). The two ends then enter Active within one set latency.
     - Link tests ``link_retrain_both`` (both ends at once, one flagged set
       corrupted, ``link_up`` skew checked at every rise) and
       ``link_flag_lost`` (``FLAG_COUNT`` - 1 flagged sets lost in a row); the
       configuration model (``make model``); every link test checks the flag
       count before the first link flit
   * - L3
     - High
     - A's lane 3 drops ``lane_ok`` and A starts a retrain. For about twelve
       cycles A's lanes 0 to 2 still carry B's link flits, which fail the set
       check, so all three are marked bad and the retrain drops the link.
       Every retrain started by one end fails this way.
     - Each lane's test window opens at its first good set of the phase. A
       lane whose window is still shut when another lane passes, or whose
       ``lane_ok`` drops, fails at once, and ``PHASE_TIMEOUT`` ends a phase in
       which no window opens. In a retrain only sets with the retrain bit
       open a window.
     - Link tests ``link_retrain_error_a``, ``link_retrain_error_b``,
       ``link_retrain_replay_a``, ``link_retrain_replay_b``,
       ``link_retrain_firmware_a``, ``link_retrain_firmware_b``,
       ``link_lane_loud_a`` and ``link_lane_loud_b``
   * - L4
     - Medium
     - A direction runs at x1 on lane 0, lane 2 comes back unused, and then
       lane 0 dies loudly. The plan drops the link because every lane in use
       is lost, although lane 2 works.
     - When every lane in use is lost but another lane still has valid and
       ``lane_ok`` high, the link retrains, and it goes down only if that
       retrain finds no good lane. Unused lanes send spare sets, so a working
       unused lane keeps its valid high.
     - Link test ``link_lane_l4`` (ends at x1 on lane 2 with nothing lost)
   * - L5
     - Medium
     - A one-cycle transmit stage from the router's pins through the flit
       choice, the header, a CRC-24 over 168 bits (about seven XOR levels
       with a fan-out of about 12) and the lane steering is close to the
       1.876 ns period once an input budget is added. A fourth stage would
       make the link latency 4 + P, above 6 at P = 3.
     - The three register stages stay. The CRC has a stage of its own behind
       the flit register, apart from the flit choice and the input budget,
       and the receiver checks the CRC and decides the order in parallel.
     - ``make synth-link`` at 533 MHz on the slow corner (+58.5 ps with ideal
       clocks, after the oldest-mark search, the ack progress and the
       error-rate cause were shortened); ``make pnr-link`` closes the layout
       at both corners after extraction, +349.3 ps setup at the slow corner;
       link tests ``link_latency_p1`` and ``link_latency_p3`` (4 and 6
       cycles, 3 + P at x4).
   * - L6
     - High
     - Flit 0 is lost while B holds flit 1, and a retrain resumes A from B's
       expected number 0. Once the resent flit 0 arrives, B acknowledges 2
       while A's ``tx_send`` is 1, and the rule that took an ack only within
       [tx_ack, tx_send] ignored it. The same link flit returns both credits,
       so A's router could fill slots that still held unacknowledged flits.
     - An ack within [tx_ack, tx_next] is always taken, and when it is beyond
       ``tx_send``, ``tx_send`` moves up to it. The transmitter asserts that
       no ack outside [tx_ack, tx_next] arrives.
     - Replay model (``make model``, found there); link test
       ``link_ack_beyond_send``

All-reduce engine
-----------------

The all-reduce engine's plan was reviewed before design work by reviewers who
had only the requirements and the plan. Rows A1 to A7 keep the cases found. The
engine tests named in them belong to the engine testbench (see Kolwezi-RTR
all-reduce engine verification).

.. list-table::
   :header-rows: 1
   :widths: 4 6 40 30 20

   * - #
     - Sev.
     - Failing case
     - Fix
     - Covered by
   * - A1
     - High
     - Collectives C1, C2 and C3 use tags 5, 9 and 5. A C1 packet is ejected for
       reinjection during an epoch change and held in the host's store. Its
       retransmission gets through, and C1 and C2 finish. The host reinjects the
       old packet during C3, and the successor takes it as C3's sequence number
       3, writes and forwards C1's bits, and drops the real one as a duplicate.
       The nodes of that ring end with different results and no error.
     - Every engine packet carries a 16-bit collective number that the engine
       counts from a value firmware writes, and classification uses it. Engine
       packets ejected for reinjection are dropped at egress and counted, and
       retransmission replaces them, so no engine packet outlives the router's
       time in the network.
     - Engine tests ``ar_stale`` (packets of an older collective delivered
       late are dropped and counted, results exact) and ``ar_ejected``
       (ejected engine packets dropped at the port, counted and sent again);
       network test ``ar_epoch`` (engine packets ejected during an epoch
       change, each matched by ``CNT_EJECTED``, results exact)
   * - A2
     - High
     - A live partner is taken for dead. A node's X successor rings its doorbell
       a retry limit times the retransmit time late, drops the node's packets
       without an answer, and the node fails. With one slow X ring, a node
       reaches reduce-scatter along Z while its Z successor is still in
       reduce-scatter along X, and its packets are dropped as of a later phase
       for tens of thousands of cycles. Rings of different dimensions are
       disjoint, so partners are not within one phase of each other.
     - A live engine that cannot take a packet answers with a wait. The retry
       limit counts only expiries with no reply of any kind. A receive timeout
       sends a probe that any live engine answers, and only unanswered probes
       fail. Opening a phase acknowledges held early packets at once, so the
       sender resumes without its timer.
     - Engine tests ``ar_late_doorbell``, ``ar_partner_behind`` and
       ``ar_late_wait``; network tests ``ar_link_fault`` and
       ``ar_link_fault_early`` (a link failing under a collective, which
       completes without error). The 1 MiB run on 4 x 4 x 4 with one failed
       link has not been run
   * - A3
     - High
     - A node dies in the all-gather along X after its all-gather along Y was
       acknowledged. The 60 nodes outside its X ring finish and start the next
       queued collective, and its three ring partners fail. The members then
       disagree and time out against each other, so the target that every
       survivor ends with an error fails by construction.
     - An engine that ends a collective with an error sends a one-flit abort to
       each ring neighbour, and every engine relays the first abort of a
       collective once, so it floods the communicator. An abort for c ends c or
       any later collective, flushes the queue and halts the engine until
       firmware clears it. A member that had completed c keeps its success and
       halts too.
     - Engine tests ``ar_err_retry``, ``ar_err_probe``,
       ``ar_err_flood_halt`` and ``ar_reset_one``; network test
       ``ar_node_death`` on 4 x 4 x 1 (every survivor halted with the same
       collective number within the bound, and the next collective on the 15
       live nodes completed). The 4 x 4 x 4 version has not been run
   * - A4
     - High
     - A 1 x 4 x 4 communicator with source and destination apart. X is skipped,
       so the reduce-scatter along Y reads its operands from the unwritten
       destination, and every node completes with a sum of garbage. With
       1 x 1 x 1 the destination is never written.
     - The first reduce-scatter that runs reads the source. When every ring is
       of one the engine copies the source to the destination, or does nothing
       in place.
     - Engine tests ``ar_ring_1``, ``ar_shape_1x4x4``, ``ar_shape_4x1x4``,
       ``ar_shape_4x4x1``, ``ar_copy``, ``ar_copy_in_place``, ``ar_in_place``
       and ``ar_apart``
   * - A5
     - Medium
     - During an epoch change the engine always has a new packet ready, and its
       first beat waits throttled with TVALID high, which may not be withdrawn.
       A reinjected host packet behind it waits a throttle gap each time, and
       the host's store of ejected packets overflows.
     - Reinjected host packets have their own queue and win every packet
       boundary. While one waits, the engine presents no new first beat.
     - Network test ``ar_epoch`` (longest wait of a reinjected host packet
       21 cycles against a bound of 31, and no new first beat while one
       waited); the port's assertion ``a_no_new_head_while_reinject``
   * - A6
     - Medium
     - A reduce-scatter reads each piece twice (the operand, and again to send
       it, since a whole chunk separates its production and its send) at about
       28 bytes per cycle. 16 outstanding reads at 100 cycles give about 20,
       which caps the bandwidth target.
     - At least 32 reads outstanding, with an operand buffer to match. A result
       that the transmitter will send goes straight to its forward queue when
       there is room, so most pieces are not read back.
     - ``make perf-ar`` (``ar_perf_bandwidth``, 16 engines on the engine
       testbench's network model, memory latency 100). The 1 MiB run on
       4 x 4 x 4 routers with its memory read rate has not been run
   * - A7
     - Low
     - A communicator formed again after a node death with rings of 3 and 4 in
       one dimension puts ring partners on different regions and corrupts the
       result.
     - A communicator is a complete kx x ky x kz grid of ranks mapped onto
       distinct nodes in any order, and every member has the same sizes.
     - Engine test ``ar_grid_scattered`` (a 7 x 2 x 1 grid on scattered node
       numbers; the 7 x 9 x 1 grid needs 63 engines, more than the engine
       testbench builds); network test ``ar_node_death`` (the next collective
       runs on a 5 x 3 grid of the live nodes)
