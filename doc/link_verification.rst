Kolwezi-RTR link layer verification
===================================

The link layer is verified in simulation in a testbench of its own, in which two
``kz_link`` blocks face each other through a PHY model, with a router model at
each end and a reference model written from the Kolwezi-RTR link layer
interface specification. Two unit testbenches cover the CRC and the
receiver's order logic. Tests are self-checking, directed or constrained-random
on fixed seeds, and run with the RTL's assertions on. The results are in the
README, each with the make target that measured it.

Testbench
---------

The link testbench is in ``dv/link`` and ``make test-link`` runs its tests in
the team simulator. Ends are called A and B, and a test whose name ends in
``_a`` or ``_b`` starts its case at that end.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Role
   * - two ``kz_link``
     - the devices under test, A and B, with the default ``Cfg``
   * - PHY model
     - one per direction, a latency of 1 to 3 cycles chosen per test and equal
       on the four lanes. It corrupts bits at a given rate and in bursts,
       kills a lane silently (garbage with valid and ``lane_ok`` high) or
       loudly (valid and ``lane_ok`` low), brings a lane back, and kills one
       direction or the whole cable. At x4 it can hold the ack of the
       partner's link flits at a fixed value or put a chosen NAK on them, with
       the CRC computed again, and it counts the sends of each sequence number
       and the down and spare sets on each lane.
   * - router models
     - one per end. Each sends random flit streams on the three lanes within
       its credits and acts as a far router with 16, 10 and 1 slots that
       returns credits after random delays. It drives ``router_ready_i`` and
       follows the router's hold and settle rules on ``link_up_o``.
   * - APB agents
     - one per end, for the settings, the enables, retrain requests, lane
       masks, counters and the interrupt
   * - reference model
     - transaction level, written from the specification. It predicts the
       flits each router receives, the state and cause after each event, the
       counters and the interrupt bits.
   * - watchdog
     - ends a test that has made no progress for a set number of cycles

Checks
------

These checks run in every test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Delivery
     - every router flit sent while the link stays up reaches the far router
       once, in order and intact. Flits lost to a drop are only those the
       specification allows (taken but not yet passed on when the link went
       down).
   * - Credits
     - at both ends, the credit pulses a router returns reach the far router,
       none lost or added, and a router never holds more credits than the
       far depth. After a drop both ends restart from zero.
   * - ``link_up``
     - rise and drop seen at both ends, at most 8 cycles apart, whenever one
       direction works. ``link_up`` stays low while either router is not
       ready.
   * - Outputs at rest
     - no flit or credit pulse toward a router while its ``link_up_o`` is low
       (from the cycle after it falls), valid low on every lane in reset and
       in Disabled
   * - Registers
     - status, causes, counters and interrupt bits against the reference
       model at the end of each test
   * - Assertions
     - the RTL's own, including the window bound of 27
   * - State sequence
     - in the state controller tests, the states each end shows on its lanes
       against the sequence the specification gives for the case
   * - Down and spare sets
     - every field but kind and lane is 0, with the check byte computed by
       the testbench over those zeros

Tests by feature
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Feature
     - Tests
   * - Bring-up and mixed traffic
     - ``link_smoke``, ``link_random_1``, ``link_random_2``,
       ``link_random_3``
   * - Rate and latency
     - ``link_rate_x4``, ``link_rate_x2``, ``link_rate_x1``,
       ``link_latency_p1``, ``link_latency_p3``
   * - CRC errors, NAK and replay
     - ``link_crc_one``, ``link_error_rate``, ``link_error_burst``,
       ``link_nak_lost``, ``link_nak_lost_range``, ``link_replay_timer``,
       ``link_seq_wrap``,
       ``link_replay_count_timer``, ``link_replay_count_nak``,
       ``link_replay_count_mixed`` (replay counters against the replays seen
       on the lanes), ``link_nak_wrap`` (NAK ranges and windows across the
       replay buffer's wrap, at every first number), ``link_nak_timer_race``
       (a NAK swept across the load of the timer's replay of the same flit),
       ``link_retrain_replay_count`` (a retrain swept across a run of NAK
       replays), ``link_nak_retrain`` (a retrain while a gap is open, after
       which the NAK repeat waits its full time from the entry to Active)
   * - Model counterexamples
     - ``link_ack_beyond_send`` (an ack beyond ``tx_send`` after a retrain),
       ``link_flag_lost`` (``FLAG_COUNT`` - 1 flagged sets lost in a row), from
       the cases in ``dv/tests/cases/link_counterexamples.txt``
   * - Lane loss and width
     - ``link_spare_set`` (spare and down sets at x2 and x1), ``link_lane_loud_a``, ``link_lane_loud_b``, ``link_lane_silent_a``,
       ``link_lane_silent_b``, ``link_lane_second``, ``link_lane_l4``,
       ``link_lane_back``
   * - Retrains
     - ``link_retrain_error_a``, ``link_retrain_error_b``,
       ``link_retrain_replay_a``, ``link_retrain_replay_b``,
       ``link_retrain_firmware_a``, ``link_retrain_firmware_b``,
       ``link_retrain_both`` (one flagged set corrupted),
       ``link_retrain_during_replay``, ``link_retrain_x2``,
       ``link_retrain_x1``, ``link_retrain_limit``,
       ``link_train_timeout``
   * - Drops
     - ``link_cable_death``, ``link_direction_death_ab``,
       ``link_direction_death_ba``, ``link_drop_unacked`` (traffic with
       unacknowledged flits, then traffic after the new link-up),
       ``link_not_ready``, ``link_disable``
   * - Reset and enable
     - ``link_reset_a``, ``link_reset_b`` (one end reset alone under traffic,
       an APB access in the first cycle after reset), ``link_enable_skew``
   * - Registers and interrupt
     - ``link_regs``, ``link_irq``
   * - State controller arcs
     - ``link_disable_train_a``, ``link_disable_train_b``,
       ``link_disable_retrain_a``, ``link_disable_retrain_b``,
       ``link_retrain_not_ready_a``, ``link_retrain_not_ready_b``,
       ``link_retrain_lane_a``, ``link_retrain_lane_b``,
       ``link_retrain_last_lane_a``, ``link_retrain_last_lane_b``,
       ``link_config_back_a``, ``link_config_back_b``,
       ``link_partner_restart_a``, ``link_partner_restart_b``

Every test also checks that each end sent its flag in at least ``FLAG_COUNT``
consecutive config sets, plus the set of its first Active cycle, before its
first link flit, and the reset and register tests read every ``STATUS`` field
in the first cycle after a reset.

``link_lane_l4`` runs the sequence of review row L4: x1 on lane 0, lane 2
back and unused, then lane 0 dead loudly. It must end at x1 on lane 2 with
nothing lost. ``link_lane_back`` brings a lane back and checks that the next
retrain uses it.

State controller arcs
~~~~~~~~~~~~~~~~~~~~~

These tests drive the arcs of the link states that the other tests do not
reach, each started once at A and once at B. The state an end is in is read
from what its lanes carry, as the specification's table of lane contents
gives it: test or config sets with their ``retrain`` bit, link flits and
spare sets in Active, down sets in Down. The first Active cycle still sends a
config set, so it is counted with the config phase, and the silence after the
down sets is counted with Down, because the lanes cannot tell it from
Disabled. A ``STATUS`` read tells those two apart where it matters. Each test
compares the sequence of both ends with the one expected, and checks the down
and retrain causes with their counters, the ``link_up`` edges at both ends
with their skew, and the delivery rules. A config phase is held open with
``FLAG_COUNT`` at 64, and a case acts 20 cycles into its phase.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and expected sequence
   * - ``link_disable_train``
     - ``CTRL.ENABLE`` cleared in TrainTest, then in TrainConfig of the next
       training. That end goes Down (firmware) and then Disabled, the partner
       goes Down (partner) on its down sets and trains again after its
       back-off, and the end is enabled once the partner is in TrainTest.
       ``link_up`` stays low until the final training.
   * - ``link_disable_retrain``
     - a firmware retrain, and ``CTRL.ENABLE`` cleared at the same end in
       RetrainTest, then in RetrainConfig. Both ends go Down within 8 cycles,
       the retrain stays counted, and the link trains again once enabled.
   * - ``link_retrain_not_ready``
     - a retrain started by the partner, and the router not ready in
       RetrainTest, then in RetrainConfig. The end goes Down (router not
       ready) and stays there until its router is ready. In a third round
       both routers stay not ready for 66,000 cycles, past the range of the
       back-off counter. Each end sends exactly ``DOWN_TIME`` down sets, and
       both show test sets within 5 cycles of their routers being ready.
   * - ``link_retrain_lane``
     - a retrain started by the partner. A lane into the end is lost in
       RetrainTest and the retrain goes on at x2. In the next retrain a lane
       of the own mask is lost in RetrainConfig, which sends the end back to
       RetrainTest on ``lane_ok`` and the partner back on the end's test
       sets, and the link comes up at x2 on the remaining lanes. Nothing is
       lost and ``link_up`` never falls.
   * - ``link_retrain_last_lane``
     - three lanes into the end lost first (x1), then a retrain started by
       the partner in which the last live lane is lost in RetrainTest, and in
       a second round in RetrainConfig. The end goes Down (lanes lost) and
       the partner Down (partner).
   * - ``link_config_back``
     - a first training in which a lane into the end is lost in TrainConfig.
       The end goes back to TrainTest on ``lane_ok``, the partner on the
       end's test sets, and the link comes up once at x2 into the end.
   * - ``link_partner_restart``
     - the partner drops (router not ready for two cycles) while its lanes
       carry garbage with valid high, and restarts a first training. The end
       sees only the partner's test sets with ``retrain`` = 0 and goes Down
       (partner), in Active and in RetrainConfig.

In ``link_partner_restart`` the skew check is off. The partner's drop
reaches the end only through its test sets, about 40 cycles later, because
the direction that would carry its down sets is the garbled one. The test
prints the gap.

Measurements
------------

``make perf-link`` runs the measuring tests and writes each figure with its
target from the specification's Targets section.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Test
   * - rate at x4, x2 and x1
     - ``link_rate_x4``, ``link_rate_x2``, ``link_rate_x1``
   * - latency at P = 1 and P = 3
     - ``link_latency_p1``, ``link_latency_p3``
   * - delay of one corrupted flit
     - ``link_crc_one``
   * - rate with one flit in 1,000 corrupted
     - ``link_error_rate``
   * - lane death to traffic at the lower width
     - ``link_lane_loud_a``, ``link_lane_silent_a``
   * - cable or direction death to ``link_up`` low, and the skew
     - ``link_cable_death``, ``link_direction_death_ab``
   * - enable to ``link_up``, and the skew
     - ``link_enable_skew``

The clock figure comes from ``make synth-link``.

Unit testbenches
----------------

The unit tests ``unit_ll_crc`` and ``unit_ll_rx`` are in ``dv/unit/ll_crc``
and ``dv/unit/ll_rx`` and run as ``make build/results/unit_NAME.result``, like
the router's.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Testbench
     - Unit under test
     - Checked against
   * - ``ll_crc``
     - ``kz_ll_crc``
     - a bit-serial reference of the CRC, and an exhaustive search over all
       errors of one to three bits in 192 bits (Hamming distance at least 4)
   * - ``ll_rx``
     - ``kz_ll_rx``
     - a model of the order and hold rules (duplicates, missing ranges, NAK
       requests and repeats, delivery order, sequence wrap)

Formal proofs
-------------

The transmitter, the receiver and the CRC also have proofs of their own in
``formal/linklayer``, which ``make formal`` runs with the router's. Each job
wraps one unit in a harness that drives it at its ports, and the first line of
its ``.sby`` file states whether it is a full proof or a bounded one. In a CI
run beside every other check the CRC proof took about six minutes and the
receiver's order about five. The transmitter's bound is 20 cycles, because its
run to 24 cycles passed the 15-minute limit of a job there.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Job
     - Property
     - Mode
   * - ``tx_replay``
     - ``tx_ack`` and ``tx_next`` move only with the partner's acks and the
       router's writes, the buffer holds at most 27 flits, new flits go out
       in number order, and a watched flit goes out only while it is held and
       always with its own payload
     - bounded, 20 cycles
   * - ``tx_counts``
     - the credit counts in every link flit are the router pulses taken while
       ``link_up`` is high since the last link reset
     - proof
   * - ``rx_order``
     - the n-th flit passed to the router since the last link reset is flit n
       of the source, intact, and never one the source has not sent
     - bounded, 20 cycles
   * - ``rx_credit``
     - every credit pulse to the router was carried by a good link flit, and
       every one owed goes out in the next cycle in which ``link_up`` is high
     - proof (2-induction)
   * - ``crc_distance``
     - no error of one to three bits in a link flit leaves its CRC matching
     - proof

The transmitter's partner is abstract. Its acks and a resume number lie
between ``tx_ack`` and one past the highest number sent, its NAKs are free,
and the replay timeout and limit are free in every cycle, so the timer can
expire at any time. The router writes only with one of 27 credits, which come
back once the flits they paid for are acknowledged. The receiver's source
numbers its flits in order, holds at most 27 that its router has not been given,
and sends any number between its last ack and its next number, which covers
losses, replays and duplicates. A retrain is ``active`` low with the state
kept, and ``link_up`` that has fallen rises again only after a link reset.

Order and payload are followed through one watched flit, a free constant
sequence number and payload bit. Note that a flit can go out once more after
its ack has arrived, when it was already in the flit register or was loaded
in the same cycle. The partner drops it as a duplicate, and the proof allows
exactly that one take.

The sequence numbers wrap after 64 flits, which the bounded jobs do not reach.
The order and replay properties did not converge as full proofs with the
buffers at their fixed 32 slots, so they are bounded, and ``link_seq_wrap``
and the random tests cover the wrap in simulation. The CRC proof sends
all-zero data, because the check is affine and an error pattern passes on
every flit or on none.

Every proven property also runs in simulation as a concurrent assertion in the
unit's assertion section. These are ``a_ack_from_partner``,
``a_next_from_router``, ``a_load_held``, ``a_sent_payload``, ``a_sent_in_order``
and ``a_counts_taken`` in ``kz_ll_tx``, and ``a_pass_in_place``,
``a_credits_conserved`` and ``a_owed_paid`` in ``kz_ll_rx``, next to the
existing ``a_occupancy_bounded`` and ``a_pass_once``.

Coverage
--------

``make coverage`` measures the link layer apart from the router and writes its
verdict to ``build/results/coverage_link.result``. The data come from the
Verilator binary of ``make test-link-verilator``, which is built once with line
and user coverage and runs every test of ``LINK_TESTS``, and from the unit
testbenches ``unit_ll_crc`` and ``unit_ll_rx``. The receiver's testbench keeps
its model, checks and stimulus in a class, because Verilator copies a module's
tasks and functions into every caller, and with them in the module it ran for
more than nine minutes before writing any C++. As a class it builds in about
half a minute.

Line and branch coverage of ``rtl/linklayer`` and ``rtl/common/kz_ram_1r1w.sv``
must each reach 90%. Code that cannot run is left out through
``dv/cov/exclusions.txt``, where every entry gives its reason. The report in
``build/cov/link_report.txt`` gives the figures of each file, and
``build/cov/link_uncovered.txt`` lists what was missed. Note that Verilator
counts no hit on a branch arm whose only statement returns from a function, so
``lanes_of`` and ``width_of`` in ``kz_ll_ctrl.sv`` show missed lines although
every link-up runs them. We leave them in the figures. Two arms of the
controller answer a partner that breaks the protocol, with a good config set
whose good mask is empty or a resume number outside [tx_ack, tx_next]. The PHY
model cannot build such a set, so both arms stay missed.

The cover points are covergroups in ``dv/link/kz_link_tb_coverage.svh``,
sampled at the falling edge of the clock. Register values are taken from every
completed APB read, whichever part of the testbench made it. The PHY model
decodes link flits only at x4, so the NAK, wrap and credit points come from
x4 traffic.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Covergroup
     - Bins
     - Sampled from
   * - ``cg_retrain``
     - each retrain cause (lane, error, replay, firmware, partner) at x1, x2
       and x4, at A and at B
     - ``CAUSE.LAST_RETRAIN``, with the width the end was receiving at when
       it sent its first retrain set
   * - ``cg_down``
     - each down cause
     - ``CAUSE.LAST_DOWN`` and the ``DOWN_*`` counters
   * - ``cg_nak``
     - a NAK of one flit and of more, crossed with a first or a repeated NAK
       (the same range as the previous NAK in that direction)
     - link flits as they leave the sender
   * - ``cg_replay``
     - a replay after a NAK, a replay by the timer
     - ``REPLAY_NAK`` and ``REPLAY_TIMER`` read above zero
   * - ``cg_sequence``
     - a duplicate at either receiver, a data flit numbered 0 after one
       numbered 63
     - the receivers' duplicate pulse, link flits as they leave the sender
   * - ``cg_credit``
     - a credit count that grew by one and by more, on each router lane
     - good link flits after the PHY model's errors, against the last good
       one of that direction
   * - ``cg_lane_back``
     - a receive lane missing in one Active ``STATUS`` read and back in the
       next, with ``link_up`` high in between, at A and at B
     - ``STATUS.RX_LANES``
   * - ``cg_irq``
     - each ``IRQ_STATUS`` bit
     - ``IRQ_STATUS`` bits read as set

Duplicates are the one point taken from inside the block, because nothing at
the pins shows them. ``kz_link`` keeps the receiver's pulse for this.

Every bin is listed in ``dv/cov/points/link_points.txt``, and one that is not
expected to be hit is in ``dv/cov/points/link_known.txt`` with its reason. A bin
that is neither hit nor listed fails the result. After a change of the
covergroups the list is written again with
``dv/cov/points_report.py --list`` from the data of the link runs.

The narrow widths come from ``link_retrain_x2`` and ``link_retrain_x1``. Each
brings the link up with ``LANE_MASK`` at 0011 or 0001 and has each end start a
firmware, an error-rate and a replay-limit retrain. The errors there are bursts
on the lanes in use. ``link_retrain_x2`` then takes lane 1 away from each end
(a lane retrain at x2), brings it back unused and takes lane 0 away (a lane
retrain at x1). ``link_nak_lost_range`` loses three flits in a row and their
NAK, so that the receiver repeats a NAK of three flits.
