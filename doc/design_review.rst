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
       (0.556 flits per cycle with 5-flit packets on a 6-cycle link, against
       10/19 for one-flit packets in the interface specification).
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
     - None in this release. An empty detour set waits for the deadlock
       detector as it does at the first route compute, and a threshold of 0
       disables recovery, so it is documented as a configuration that can hang
       inside a fault region. Keeping the unmasked detour mask as a parked
       route would remove it (listed in the known issues).
     - Reasoning only, no test.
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
