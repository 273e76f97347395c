Kolwezi-RTR verification
========================

The router is verified in simulation against models written from the
Kolwezi-RTR interface specification. The hardest units have testbenches of
their own, and the whole router is tested as a network of routers joined by
link models, with a scoreboard that follows every packet from injection to
delivery or to a drop whose cause the model accepts. Tests are self-checking,
directed or constrained-random on fixed seeds, and run with the RTL's
assertions on. The team simulator runs every test in CI. Verilator runs the
same testbench for line, branch and cover-point coverage.

Unit testbenches
----------------

Each unit testbench is one top module in ``dv/unit/NAME`` with its own file
list, and runs as ``make build/results/unit_NAME.result``.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit under test
     - Checked against
   * - ``input_port``
     - input port: a network port, the local port and a network port of the
       reduced build side by side
     - a model of the link partner, the allocator and the lookup
   * - ``route_minimal``
     - minimal torus directions
     - a walk around each ring
   * - ``route_lookup``
     - lookup pipeline with both table banks
     - a reference model of the lookup rules
   * - ``allocator``
     - VC and switch allocator, deadlock detector
     - a reference model of the allocation rules
   * - ``output_port``
     - crossbar and output ports, drain
     - a far-end model of the credits
   * - ``reconfig``
     - reconfiguration controller, banks and resident counts
     - a model of the bank commands and counting rules
   * - ``mailbox``
     - mailbox sends, fault reports, receive FIFO and its credits
     - a model of the mailbox rules
   * - ``local_if``
     - ingress and egress
     - an ingress model fed with every accepted beat, with the throttle gap
   * - ``regs``
     - APB4 registers, counters, event FIFO, interrupt
     - a model of the register map and of the counter and event timing
   * - ``firmware``
     - the network testbench's topology, firmware and route model classes
     - a register block as the specification gives it, the worked example, and
       independent searches of distances and up*/down* routes

Network testbench
-----------------

``tb_network`` instantiates a torus of routers (4x4x1 with the z links absent,
or 4x4x4) joined by link models of 4 to 6 cycles per direction. The link models
can drop a link at a given flit, skew the two ends' ``link_up`` by up to 8
cycles and hold a link down. The classes in ``dv/tb`` are plain SystemVerilog
classes joined by virtual interfaces.

.. list-table::
   :header-rows: 1

   * - Class
     - Role
   * - ``kz_topology``
     - nodes, links, failed links and dead nodes of the network
   * - ``kz_firmware``, ``kz_fw_tables``
     - table firmware: BFS tree, up*/down* and detour tables, bank commands,
       epoch changes with the drain check, rejoin, mailbox service
   * - ``kz_route_model``
     - the transaction-level model: the legal set of (port, lane) pairs of a
       head at each hop
   * - ``kz_tb_apb``, ``kz_tb_ingress``, ``kz_tb_egress``
     - APB4 master, AXI4-Stream driver with reinjection storage, egress
       monitor with random backpressure
   * - ``kz_tb_scoreboard``
     - follows every packet over each hop, checks the hop against the model,
       the header, the body, the epoch and the up*/down* order, predicts the
       drop counters, and explains every loss by a fault
   * - ``kz_tb_coverage``
     - the cover points below
   * - ``kz_tb_env``
     - agents, bring-up, traffic and the end-of-test checks (drain, credits,
       counters)
   * - ``kz_tb_tests``, ``kz_tb_tests_fault``, ``kz_tb_tests_epoch``,
       ``kz_tb_tests_cover``
     - the tests, selected with ``+test=NAME``

The network testbench has these builds.

.. list-table::
   :header-rows: 1

   * - Build
     - Network
     - Router options
   * - ``2d``
     - 4x4x1
     - full
   * - ``3d``
     - 4x4x4
     - full
   * - ``nodetour``
     - 4x4x1
     - no detour table
   * - ``norelay``
     - 4x4x1
     - no control relay
   * - ``randinit``
     - 4x4x1
     - full, every router started from a random two-state value
   * - ``single``
     - one router
     - full, for the speed measurement only

Tests by feature
----------------

``make test-net`` runs the CI tests, ``make test-net-long`` the longer runs,
both in the team simulator. A test named ``nodetour_X`` or ``norelay_X`` runs
test ``X`` on that build, and ``X_3d`` runs it on 4x4x4.

.. list-table::
   :header-rows: 1

   * - Feature
     - CI tests
     - Longer runs
   * - Routing, delivery, no fault
     - ``smoke``, ``uniform``, ``random_init``, ``uniform_3d``,
       ``nodetour_smoke``, ``norelay_smoke``, ``norelay_uniform``
     - ``uniform_3d_long``
   * - Fault regions, detour tables, the worked example
     - ``uniform_fault``, ``worked_example``, ``worked_example_d2``,
       ``nodetour_uniform``, ``nodetour_worked_example``, ``latency_region``,
       ``region_head_link_back``, ``region_head_commit``
     - ``uniform_3d_fault``
   * - Dead nodes
     - ``dead_node``, ``dead_node_runtime``
     - ``dead_node_runtime_3d``
   * - Latency and rate
     - ``latency``, ``back_to_back``, ``adaptive_under_escape``
     - ``latency_3d``
   * - Recovery by threshold and hop budget
     - ``recovery``, ``region_one_flit``
     - ``recovery_3d``
   * - Link faults at run time
     - ``fault_drop_adaptive``, ``fault_drop_adaptive_l6``,
       ``fault_drop_escape``, ``fault_head``, ``fault_control``,
       ``fault_recovering``, ``fault_flap``, ``fault_flap_seed102``,
       ``link_skew``, ``fault_target_2d``
     - ``fault_drop_3d``, ``fault_drop_escape_3d``, ``fault_target_3d``,
       ``link_skew_3d``
   * - Resets
     - ``reset_traffic``, ``reset_one``
     - ``reset_traffic_3d``, ``reset_one_3d``
   * - Epoch changes
     - ``epoch_switch``, ``epoch_second_fault``, ``epoch_root_fault``,
       ``epoch_overlap``, ``two_epoch_ring``, ``nodetour_epoch_switch``,
       ``nodetour_epoch_second_fault``, ``nodetour_two_epoch_ring``,
       ``norelay_epoch_switch``, ``norelay_epoch_second_fault``
     - ``epoch_switch_3d``, ``epoch_second_fault_3d``,
       ``epoch_root_fault_3d``, ``two_epoch_ring_3d``
   * - Counterexamples of the epoch models
     - ``stale_arm_after_reset``, ``unbound_head_at_rejoin``,
       ``reset_between_drain_reads``, ``retire_same_cycle_as_head``,
       ``arm_while_head_waits_for_route``, ``link_drop_during_drain``,
       ``commit_while_recovering_head_waits``,
       ``norelay_stale_arm_after_reset``,
       ``norelay_retire_same_cycle_as_head``
     - ``stale_arm_after_reset_3d``
   * - Control messages, mailbox, interrupt
     - ``control_messages``, ``norelay_control_messages``, ``irq_service``,
       ``norelay_irq_service``
     - ``control_messages_3d``, ``norelay_control_messages_long``
   * - Local interface: backpressure, throttling, reinjection, a packet cut
       in egress by a disable (adaptive lane only)
     - ``egress_backpressure``, ``epoch_throttle``, ``reinject_load``,
       ``egress_disable``, ``egress_disable_hang``
     - ``epoch_throttle_3d``, ``reinject_load_3d``, ``reinject_load_heavy``
   * - Bank commands in every state, mailbox and event FIFO limits, recovery
       by the hop budget
     - ``cover_bank_commands``, ``cover_mailbox_events``,
       ``recovery_hop_budget`` (``recovery`` with a threshold of 64 and a hop
       budget of 2), none of them in a make list yet
     -

Network on link layers
----------------------

The builds ``link2d`` and ``link3d`` (define ``KZ_TB_LINK_LAYER``) put a pair of
link layers and the link testbench's PHY models on every link in place of the
link model, so the routers see the link layer's ``link_up``, credits and
latency. Each PHY gets the drawn link latency less the link layer's three
cycles, so the routers still see links of 4 to 6 cycles. The firmware class
enables every link layer over its own APB port and reads its status and
counters. The scoreboard's checks are those of the other builds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``link_lane_death`` (4x4x1, CI), ``link_lane_death_3d``, ``link_lane_x1``
     - a lane and then a second lane of one direction of a busy link die
       loudly under 0.3 load (``link_lane_x1``: three lanes, down to x1).
       No packet is lost, no fault report is sent, ``link_up`` stays high at
       both ends, and the width change shows in ``STATUS`` and
       ``WIDTH_CHANGES``.
   * - ``link_bit_errors`` (CI), ``link_bit_errors_3d``
     - one link flit in 1,000 corrupted on every link under 0.3 load. Nothing
       is lost or delivered corrupted, and ``CRC_ERRORS`` equals the
       corrupted flits.
   * - ``link_cable_death`` (CI), ``link_cable_death_3d``
     - a whole cable dies at a random cycle under 0.3 load. Both routers see
       ``link_up`` drop, the fault report reaches the firmware node, the full
       firmware loop runs, and the cable's return is taken back into the
       tables.
   * - ``link_direction_death``, ``link_reset``
     - one direction of a cable dies, and one link layer is reset alone under
       traffic
   * - ``link_uniform``, ``link_latency_2d``, ``link_latency_3d`` (``make perf``)
     - uniform traffic at 0.5 on 4x4x4, and the zero-load latency per hop with
       the link layer's share

The router makes a fault report when one of its ports goes live or drops, and
the scoreboard takes that cycle as the start of the report's stay. The links
of one router come up a few cycles apart on link layers, so a bring-up report
can be made before its only legal port is live and is ejected at its source,
which the specification allows.

Reinjection under load
----------------------

``reinject_load`` runs uniform traffic with a blocked-head threshold of 2
cycles. It fails the X+ link of router (1, 1) 500 cycles after traffic starts
and the Y- link of router (2, 2) 400 cycles later, so both failed links end at
router (2, 1). The firmware learns the faults from the routers' reports and
computes new tables 1,500 cycles after the last report it reads (``+settle``).
The test runs 1,000 more cycles once the firmware has settled, drains the
network and makes the common end-of-test checks.

The user model of each node keeps ejected packets in a store of 64 whole
packets (``+reinject_depth``) and sends them again ahead of new packets. A
packet ejected while the store is full is dropped, as the interface
specification allows. The scoreboard keeps each drop with its ejection cause,
and the test checks that the drops counted by the users, by the scoreboard and
by cause agree, and that every packet created was delivered, popped from a
mailbox, lost to a fault, discarded for a dead destination or dropped. Drops
are reported and do not fail the test.

Every lost-path ejection, in this test and in all others, is checked against
the router's state as the testbench sees it from the pins. The scoreboard keeps
the table entries each router took over APB, bank by bank, and the contents of
a bank when it was armed. It samples ``link_up`` at every router pin and takes
a port as able to send from 49 cycles after its ``link_up`` rose until it fell.
An escape or control head used the bank of its header epoch, to which it was
bound. A recovery used the current bank, but an ejected head keeps the epoch it
arrived with, so every bank that was current during the stay is tried. It is an
error when each bank tried has a legal port in its entry that could send during
the head's whole stay at the router, and when an entry differs from the
firmware's tables of that epoch. With ``+lost_trace=1`` every record is
printed.

For example, in ``reinject_load`` an adaptive packet for (2, 1) reaches (1, 1)
after the X+ link of (1, 1) has failed. X+ is its only minimal port, so
the head is parked, and after 2 cycles it is recovered onto the escape lane.
The current bank still holds the tables from before the fault, whose entry at
(1, 1) for (2, 1) has X+ as its only port, so the head is ejected. The user
sends it again from (1, 1), where the same happens, until the new tables are
committed. The scoreboard records each of these ejections with the table ports
down for the whole stay.

All 550 lost-path ejections on 4x4x1 and all 2,104 on 4x4x4 (with a store
large enough to keep every packet) are of this kind, at the three routers on
the failed links and for five router and destination pairs. One packet comes
back about every 220 cycles on 4x4x1 and every 570 cycles on 4x4x4, the time
it takes to get through its user's store again, so each trapped packet is
ejected several times. The ejections stop when the new tables are committed,
which is about 2,200 cycles after the first failure on 4x4x1 and 7,800 cycles
on 4x4x4, where the firmware node is still reading the bring-up reports when
the links fail. Escape timeouts happen only during the change, which takes 344
and 1,281 cycles.

The table gives the runs of both sizes with the seeds of ``tb_epoch.mk``. The
second 4x4x4 run has a store of 100,000 packets (``+reinject_depth=100000``)
and matches the run of the release tree, which failed on the full store. Run
times are wall-clock times in the simulator on a shared eight-core machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Lost-path ejections
     - Escape timeouts
     - Packets ejected (more than once, most times)
     - Fullest store
     - Drops
     - Run time
   * - ``reinject_load`` (4x4x1)
     - 550
     - 18
     - 129 (96, 14)
     - 52
     - 0
     - 47 s
   * - ``reinject_load_3d`` (4x4x4)
     - 2,069
     - 55
     - 304 (244, 28)
     - 64
     - 93, all lost path
     - 488 s
   * - ``reinject_load_3d``, large store
     - 2,104
     - 55
     - 302 (247, 30)
     - 127
     - 0
     - 376 s

Coverage
--------

Cover points are covergroups of ``kz_tb_coverage``, sampled from what the
testbench sees: the link pins, the register agent's accesses and the values it
reads (counters, ``MBOX_STATUS``, ``EVENT_STATUS``, ``EVENT_DATA``), the
ingress pins, and the causes the scoreboard gives each drop. Nothing is
sampled from inside the RTL. Crosses are plain, without ``binsof``, because
Verilator ignores it, and a cross bin that cannot occur is listed in the
known-issues list of cover points with its reason.

Coverage is measured in Verilator, which builds the network testbench with
``--coverage-user`` (cover points) and line and branch coverage, runs the
tests and writes one data file per run. ``make coverage`` runs that flow and
reads the cover points with ``dv/cov/points_report.py``, which prints every
bin as hit or not hit with its count, summed over all data files, and fails
when a bin is missing from the data or not hit and is not in
``dv/cov/points/known.txt``. The team simulator also compiles and samples the
covergroups in every network test, but its figures are not used.
``get_coverage()`` returns 0 in Verilator, so every figure comes from the
data files. The cover points have not yet been measured by ``make coverage``,
and the norelay build's bins need that build's own data files.

A head meets a bank access when it arrives at the router's input pins (a link
head, or the first beat of a packet on ingress) within 4 cycles of the cycle
in which the bank logic takes the access. The register agent reports an access
after its last clock edge, so that cycle is taken as two cycles earlier. A head
is "of the bank" when it is on the escape or control lane and carries the
epoch of the bank that the access names (for a commit, the loaded bank).

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Point
     - Bins
     - Expected from
   * - ``cg_cut``
     - lane x first flit lost, when a link drop cuts a packet
     - adaptive, escape, control x head, body, tail
     - ``fault_drop_adaptive``, ``fault_drop_escape``, ``fault_control``,
       ``fault_flap``
   * - ``cg_drop``
     - drop cause x lane
     - drain, drain of a head in the output register, lost escape path,
       escape timeout, dead destination at ingress, dead destination in the
       network x adaptive, escape, control
     - ``fault_drop_*``, ``fault_head``, ``fault_recovering``,
       ``epoch_second_fault``, ``two_epoch_ring``, ``dead_node``,
       ``dead_node_runtime``
   * - ``cg_bank_command``
     - command x state of the bank it names, command x result, command x
       enable, retire of a draining bank
     - none, arm, commit, retire x free, loaded, current, draining, accepted,
       refused, disabled, enabled
     - ``cover_bank_commands``, bring-up of every test,
       ``retire_same_cycle_as_head``, ``stale_arm_after_reset``
   * - ``cg_table_write``
     - ``TABLE_DATA`` write by bank state and result
     - free, loaded, current, draining, accepted, refused
     - ``cover_bank_commands``
   * - ``cg_access_meets_head``
     - bank access x head at the same router
     - table write, arm, commit, retire, refused x head of the bank, head of
       another epoch, adaptive head
     - ``epoch_switch``, ``retire_same_cycle_as_head``,
       ``arm_while_head_waits_for_route``,
       ``commit_while_recovering_head_waits``, ``cover_bank_commands``
   * - ``cg_recovery``
     - recovery counter read non-zero
     - threshold, hop budget
     - ``recovery``, ``recovery_hop_budget``
   * - ``cg_control``
     - control flit read from a mailbox x build
     - delivered, forwarded hop (no relay), neighbour message, link-down
       report, link-up report, lost escape path, timeout x relay, norelay
     - ``control_messages``, ``norelay_control_messages``, ``fault_control``,
       ``two_epoch_ring``, ``irq_service``
   * - ``cg_mailbox``
     - ``MBOX_STATUS`` fill read, send and pop results
     - empty, partial, full, send, send refused, pop refused
     - ``cover_mailbox_events``, ``control_messages``
   * - ``cg_events``
     - ``EVENT_STATUS`` read, ``EVENT_DATA`` type read
     - empty, partial, full, overflow, event types 1 to 12
     - ``cover_mailbox_events``, ``cover_bank_commands``, ``irq_service``
   * - ``cg_injection``
     - first beat accepted on ingress, mailbox send
     - new packet, reinjected, and during an epoch change: new, new after a
       throttle wait, reinjected, mailbox send
     - ``epoch_throttle``, ``reinject_load``

Formal proofs and mutants
-------------------------

``make formal`` proves the properties that simulation checks least well
(ordering, exclusive ownership, nothing lost or duplicated, progress within a
bound) with SymbiYosys at small sizes, and each proven property is also a
concurrent assertion that the simulator runs. ``make mutants`` applies each
one-line fault of the mutant table to a copy of the RTL and runs the test named
in its row, which must fail for the mutant to count as killed.

The adaptive fairness of the switch allocator is proved on the switch allocator
alone (job ``allocator/fairness``). A firm adaptive request that keeps its
output is granted within N = 22 cycles, while every other lane of its input and
every other input to its output may request in every cycle. That is 15 cycles
passed over and one turn of each of the six other inputs at the output. In the
router at most two other inputs hold a lane of one output, so the bound there
is 18 cycles, which the allocator unit test checks on every body flit of its
random phases and in a directed case. The network test
``adaptive_under_escape`` runs an adaptive packet beside an escape stream on
one input port and reports the longest gap between its flits against 18. A
single link cannot keep an escape lane requesting in every cycle, because the
credit loop of the escape lane is longer than its 10 slots, so that test stays
well inside the bound.

Mutant table
~~~~~~~~~~~~

The table (``dv/mutants/table.tsv``) was drawn by ``dv/mutants/draw.py`` in
four draws: 30 rows across the router's units, 12 more from the deadlock
detector, route table, link monitor, event FIFO, counters and minimal route,
15 from the link layer and 15 from the all-reduce engine. Single rows were
drawn in place of rows that left, as the second table below lists. Each row holds the
line's old and new text and the test that must fail. ``make mutants`` runs
every row, four at a time, and prints one line a row and the counts. It fails
when a row survives without a passing proof, when more than two rows are
waived, when a row's line no longer reads as its old text, or when a row's
test is not in ``dv/mutants/enabled.txt``. A kill is a failure of the test's
checks, of an RTL assertion or of the testbench's cycle watchdog. A build
error or a wall-clock time-out is not a kill.

A survivor is killed by a new or extended test, which the row then names, or
proved equivalent. ``dv/mutants/equivalent.tsv`` names each proof, and
whenever the row's test does not kill the mutant, the runner runs the proof
again on the patched copy. At most two
survivors may be waived with a reason (``dv/mutants/waived.tsv``).

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Row
     - Proof or waiver
     - Reason
   * - M33
     - eqy on the input lane, six parameter sets
     - ``show_body_q`` is read only together with ``body_written_q``, and both
       are loaded at the first clock after reset
   * - M73
     - eqy on the combine path behind a model of the scheduler's phase
       register, with the partition of the start flag's readers proved by PDR
     - the phase's valid bit resets to 0, so the start flag is cleared at the
       first clock after reset before anything reads it
   * - M78
     - SymbiYosys miter of the design's and the patched transmit walker under
       the transmitter's stream tracking, k-induction
     - the walker is read only while the stream is active, and its piece data
       only with a valid piece, and every start empties the queue that the
       patched walker keeps between phases. The patched walker can show other
       piece data without a valid piece after a gap, so the proof compares
       data only with a valid piece. That the transmitter reads nothing else
       of the walker was established by reading ``kz_ar_tx``, not by the
       proof
   * - M56
     - eqy on the link controller and the transmit lanes joined as in
       ``kz_link``, every other controller input free, PDR after signal
       correspondence
     - the lanes read ``lane_carries`` only with a flit to send, and the
       controller sends flits only in Active, where the width is never none
   * - M53
     - waived, not proved
     - the present bit it clears is already clear whenever only the mutant
       clears it, for a partner that keeps to the replay window. eqy runs on
       the receiver were stopped undecided

The proof tops of M56, M73 and M78 repeat a little of the design around the
unit: the connection of the link controller to the transmit lanes, the
scheduler's phase register, and the transmitter's stream tracking. A change to
that logic in the design is not followed by the proof and must be copied into
its top by hand.

A row leaves the table only when its fault does not build or its line is gone,
and ``dv/mutants/removed.tsv`` keeps it with the reason. When the line was
rewritten but the logic it faulted is still in the design, the row comes back
under its own id, with the same fault on the line that now does the same job.
``draw.py --follow`` moves rows whose text has moved and prints the rows whose
line is gone; it no longer moves those out of the table. No row's fault has
been rewritten in place.

.. list-table::
   :header-rows: 1
   :widths: 12 40 14 34

   * - Row
     - Why it left
     - Drawn in its place
     - Now
   * - M10
     - its fault did not build, because the egress depth check evaluates the
       function it sat in
     - M31
     - out: the egress has since lost its control lane buffer, whose depth the
       line chose
   * - M09
     - the lookup request's phase and epoch were moved to the candidate register
     - M32 and M33, for M09 and M23
     - back on the epoch select of the candidate (the phase select beside it is
       not faulted, because a row holds one line)
   * - M23
     - the register refusal was rewritten over a decoded select
     - M32 and M33, for M09 and M23
     - back on the refusal, as ``!select.radix``
   * - M12, M14, M15, M21, M28
     - the lines were rewritten: deadlock detection per lane, the counters in
       a block of their own (``kz_counters``), a change of spacing alone in a
       reset, the lookup response joined onto one line, and a reroute priority
       in the order queue's load
     - M34 to M38
     - back. M12 has the same line and fault as M39, and M14 the same as M48
   * - M06
     - the switch allocator's adaptive wait was rewritten as a clear condition
     - M67 (drawn as M51 on a branch and renumbered when it merged)
     - back, with the fault's ``&&`` to ``||`` written as ``||`` to ``&&`` on
       the negated condition
   * - M64
     - the link receiver's NAK repeat timer was rewritten
     - M66
     - back on the timer's restart, which no longer holds the progress term,
       and killed by ``link_nak_retrain``
   * - M51
     - the link transmitter's NAK_SENT count moved to the flit's last chunk
     - M83
     - back on the count at the last chunk

Some rows name another test than the one they were drawn with, a test that
kills them: M51 and M60 (``link_smoke``), M52 (``link_replay_timer``), M57
(``link_rate_x1``), M63 (``link_replay_count_mixed``), M64
(``link_nak_retrain``), M65 (``link_regs``), M71 (``ar_addr_carry``), M76
(``ar_abort_held_packet``), M77 (``ar_counters``), M79
(``ar_late_small_chunks``) and M82 (``ar_flood_ring_one``). Every other row
names the test that the draw gave it.

Two of these kills are narrower than the others. ``ar_abort_held_packet``
catches M76 through the forward queue's own assertions (a slot read and freed
after the flush had freed it), not through its checks at the ports.
``ar_late_small_chunks`` catches M79 when the stuck new packet keeps out the
resend that a waiting sender needs, which depends on timing: 9 of 24 settings
of chunk length and memory latency tried caught it, and the test runs six of
them, each from reset.
