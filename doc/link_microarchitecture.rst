Kolwezi-RTR link layer microarchitecture
========================================

``kz_link`` is built from a transmitter and a receiver, a transmit and a
receive lane unit, a link state controller and a register block. The
transmitter numbers every router flit, keeps it in the replay buffer and builds
one link flit per slot in its flit register. The CRC is added on the way from
that register to the lane registers, which drive the PHY. On the far side the
receive lanes put the flit back together, and the receiver checks its CRC and
decides its order in the same cycle. It then passes the flit to the router
register or parks it in the hold buffer. The controller trains the lanes,
chooses the widths and owns ``link_up_o``. Everything runs on one clock with
one asynchronous active-low reset.

This page describes how the RTL is built. Ports, formats, rules and registers
as seen from outside are in the Kolwezi-RTR link layer interface
specification and are not repeated here.

Units
-----

The file list is ``rtl/kz_link.f``.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Module
     - File
     - Job
   * - ``kz_link``
     - ``rtl/linklayer/kz_link.sv``
     - top level and wiring, status and counter events gathered for the
       registers
   * - ``kz_ll_tx``
     - ``rtl/linklayer/kz_ll_tx.sv``
     - sequence numbers, replay buffer, replay marks and timer, pick of the
       next flit, flit and header registers, CRC of the outgoing flit, credit
       running counts, resume
   * - ``kz_ll_rx``
     - ``rtl/linklayer/kz_ll_rx.sv``
     - CRC check, order decision, hold buffer and stage register, delivery,
       NAK requests and repeats, credit pulses, ack and NAK for the transmitter
   * - ``kz_ll_lane_tx``
     - ``rtl/linklayer/kz_ll_lane_tx.sv``
     - slot phase and take, copy of the later chunks, lane map per width,
       training, spare and down sets, lane output registers
   * - ``kz_ll_lane_rx``
     - ``rtl/linklayer/kz_ll_lane_rx.sv``
     - set check per lane, reassembly, chunk boundary, phase timer and
       per-lane test windows
   * - ``kz_ll_ctrl``
     - ``rtl/linklayer/kz_ll_ctrl.sv``
     - states, retrain and down causes, training and down timers, error-rate
       and retrain windows, widths, ``link_up_o``, link reset, resume, events
       and interrupt causes
   * - ``kz_ll_regs``
     - ``rtl/linklayer/kz_ll_regs.sv``
     - APB4 slave, control bits, settings, status, counters, interrupt
   * - ``kz_ll_crc``
     - ``rtl/linklayer/kz_ll_crc.sv``
     - CRC-24 of a link flit, combinational, one instance in the transmitter
       and one in the receiver
   * - ``kz_ram_1r1w``
     - ``rtl/common/kz_ram_1r1w.sv``
     - RAM with one write and one read port, behavioural or ASAP7 macros
   * - ``kz_counters``
     - ``rtl/regs/kz_counters.sv``
     - saturating event counters with clear, shared with the router
   * - ``kz_ll_pkg``
     - ``rtl/linklayer/kz_ll_pkg.sv``
     - types, build configuration, register addresses, CRC and set functions

``kz_ll_crc`` turns the package's bit-serial ``crc24`` into one XOR of fixed
flit bits per check bit at elaboration. Synthesis kept the serial form as a
chain about 65 cells deep, which does not fit in a stage.

Pipeline
--------

A router flit crosses three register stages from pin to pin at x4, plus the
PHY's P cycles. Take a flit on ``router_flit_i`` in cycle 0, with nothing older
waiting and no error.

.. list-table::
   :header-rows: 1
   :widths: 10 55 35

   * - Cycle
     - Work
     - Registers loaded at the end
   * - 0
     - flit written into the replay buffer at ``tx_next`` and taken straight
       into the flit register (the bypass), header registers refreshed
     - ``kz_ll_tx``: ``body_q``, ``ack_q``, ``nak_q``, ``credit_q``
   * - 1
     - CRC over the flit and header registers, steering onto the lanes
     - ``kz_ll_lane_tx``: ``phy_q``
   * - 2
     - link flit on ``phy_tx_o``
     -
   * - 2 + P
     - link flit on ``phy_rx_i``, one mux level through the receive lanes,
       CRC check and order decision side by side
     - ``kz_ll_rx``: ``router_payload_q``, ``router_valid_q``, sequence
       state, ``peer_q``. ``kz_ll_lane_rx``: set check of every lane
   * - 3 + P
     - flit on ``router_flit_o``
     -

So the router sees 3 + P cycles, 6 at P = 3. At x2 the last chunk leaves one
cycle after the first and at x1 three cycles after, so the best case is 4 + P
and 6 + P. A flit that arrives after its slot has started waits for the next.

The CRC tree sits alone between the flit register and the lane registers, so
that it shares no stage with the pick or the router's input budget. On the
receive side the order decision
is formed from registers and the sequence field only, and the CRC result gates
it in the last gates before the registers.

Transmitter
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Holds
   * - ``tx_ack_q``, ``tx_send_q``, ``tx_next_q``
     - the three sequence numbers of the specification
   * - ``mark_q``
     - one replay mark per buffer slot
   * - ``pick_q``
     - the flit chosen for the next load (valid, replay, forward, seq)
   * - ``hold_q``
     - the forward register, a copy of ``router_flit_i`` from every cycle
   * - ``body_q``
     - the flit register without its header: data or idle, NAK replay, seq,
       payload
   * - ``lanes_nak_replay_q``, ``lanes_nak_q``
     - NAK replay and NAK of the flit on the lanes
   * - ``ack_q``, ``nak_q``, ``credit_q``
     - header registers: ``rx_expect``, the pending NAK, the credit running
       counts
   * - ``timer_q``, ``replay_count_q``, ``timer_mark_q``
     - replay timer, timer replays without progress, mark on ``tx_ack`` set by
       the timer alone

Every router flit taken while ``link_up`` is high gets ``tx_next`` and is
written into buffer slot ``tx_next`` modulo 32. The flit register is split
in two. The body holds the flit's kind, number and payload and changes only
on a load. The header registers are refreshed every cycle, ``ack_q`` from the
receiver's ``rx_expect``, ``nak_q`` from a new NAK request (and cleared by a
take), and ``credit_q`` by the credit pulses. A link flit therefore leaves
with the header of the cycle in which the lanes take it. The body loads on
every take and, while it holds an idle flit, in every cycle, so an idle flit
gives way to a ready flit without waiting for a slot.

The next flit is picked a cycle ahead. In each cycle ``pick_d`` takes the
oldest marked flit, otherwise flit ``tx_send`` when one is waiting, and the
replay buffer read of that number is issued in the same cycle. One cycle
later ``pick_q`` holds the choice and the RAM holds its payload, ready for the
load. The pick is made again in every cycle until it is loaded, so the read
data always belongs to ``pick_q``. A replay pick that the acknowledgment has
passed in the meantime is dropped.

When the pick is the router flit being written in that same cycle, its read
would meet the write. Such a pick is marked forward, no read is issued, and
the payload comes from ``hold_q`` instead. When nothing is picked and the
router flit is next in order in a load cycle, it goes straight into the body
(the bypass). A steady stream at x4 takes the bypass in every cycle.

The marks are set by a NAK over the numbers that are still in
[``tx_ack``, ``tx_send``) after the ack of the same link flit, and by the
timer on ``tx_ack``. A mark is cleared when its flit is loaded as a replay
(a NAK that names the flit in the cycle of that load is served by the load),
when the ack frees its slot and when the slot is written again. Resume and
link reset clear all marks. Because freed slots lose their marks, every mark
lies in the window, and the oldest mark is simply the lowest marked slot at or
above ``tx_ack`` modulo 32, or else the lowest marked slot of all, one lap
later. We find it with two priority encoders, with no rotation and no window
length, and rebuild the number from the top bit of ``tx_ack``. A second search
runs without the mark of the current pick, and the take only selects between
the two results, which keeps the lanes' take off the search.

The replay timer counts Active cycles while ``tx_ack`` differs from
``tx_send``. Progress of the ack, a resume, a link reset or an empty window
clears it and the count. When it expires, it marks ``tx_ack`` and adds one to
``replay_count_q``, or, with the count at ``REPLAY_LIMIT``, raises the replay
limit to the controller and clears the count. ``timer_mark_q`` tells a
replay caused by the timer alone from one a NAK asked for, for ``REPLAY_NAK``.
A NAK that names ``tx_ack`` in the cycle its timer replay is loaded is served
by that load, so the flit is sent once and counted in ``REPLAY_NAK``.
``REPLAY_NAK`` and ``NAK_SENT`` count a flit when its last chunk goes to the
lane registers, so a flit cut short by a retrain or a down is not counted.

A resume in the first Active cycle sets ``tx_ack`` and ``tx_send`` to the
partner's expected number when it lies in [``tx_ack``, ``tx_next``], clears
the marks and the timer and leaves an idle flit in the body. Outside that
range the transmitter reports a resume error to the controller instead. The
CRC of the outgoing flit is computed here, from the body and header
registers, and ``flit_o`` goes to the transmit lanes without another register.

Receiver
--------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Holds
   * - ``rx_expect_q``, ``rx_top_q``, ``rx_deliver_q``
     - the three sequence numbers of the specification
   * - ``present_q``
     - one present bit per hold buffer slot
   * - ``stage_q``, ``stage_valid_q``
     - the stage register for the next flit in order while its predecessor
       leaves
   * - ``read_pending_q``
     - the hold buffer read of the next flit is in flight
   * - ``router_valid_q``, ``router_payload_q``
     - ``router_flit_o``
   * - ``nak_req_q``, ``nak_timer_q``, ``progress_q``
     - NAK request for the transmitter, repeat timer, registered progress
   * - ``first_present_q``, ``any_present_q``
     - first present slot after ``rx_expect``, registered for the repeat
   * - ``credits_seen_q``, ``owed_q``, ``router_credit_q``
     - last credit counts seen, pulses owed per lane, ``router_credit_o``
   * - ``peer_q`` and the report flags
     - ack and NAK of the last good flit, good, CRC error, slot, duplicate

Each assembled flit is checked by ``kz_ll_crc`` while its number is compared
with ``rx_expect``, ``rx_top`` and the present bits. The comparisons need only
registers and the sequence field, so the CRC result selects among prepared
outcomes at the end of the cycle. A duplicate is dropped, but its ack, NAK and
credits are used like those of any good flit. A kept flit goes one of three
ways.

* It is next in order and nothing waits (``rx_deliver`` equals
  ``rx_expect``). It goes straight into the router register.
* It is next in order and the flit before it leaves in this cycle, from the
  hold buffer or the stage register. Its own read would have to be issued now,
  while it is only being written, so it waits one cycle in the stage register
  and leaves from there.
* Otherwise it is written into the hold buffer at its number modulo 32 and its
  present bit is set.

An in-order flit moves ``rx_expect`` in one step to the first number after it
whose slot is not present, so the jump covers any run of held flits. The
search always ends, because the slot of ``rx_expect`` is never present.

While ``rx_deliver`` trails ``rx_expect``, one flit per cycle leaves from the
stage register or the hold buffer. The read of the flit after ``rx_deliver``
is issued from registers alone whenever its slot is present and is used in the
next cycle only if a flit left in this one. A present bit is cleared as its
flit leaves the buffer. A read never meets a write, because a present slot
takes no new flit.

A new gap is NAKed at once from the flit that shows it. The repeat runs on
``nak_timer_q`` and asks for [``rx_expect``, first present slot or
``rx_top``), at most 16 flits. The first-present search and the progress that restarts the
timer are registered, to keep both off the CRC path. The price is a range one
cycle stale now and then, and the partner drops the duplicates.

Every good flit carries the partner's credit counts. Per lane, the difference
from ``credits_seen_q`` is added to ``owed_q``, and one pulse is paid per cycle
while ``link_up`` is high. Both sums, with and without the new difference, are
formed ahead of the CRC result, which only picks one.

Lanes
-----

Transmit lanes
~~~~~~~~~~~~~~

``phase_q`` counts the chunks of a slot at x2 and x1 and stays 0 at x4. The
lanes take the flit (``flit_take``) at its first chunk, with ``phase_q`` at 0.
Chunk 0 goes out from the transmitter's flit register in that cycle, and
chunks 1 to 3 are copied into ``held_q`` at the take, so the later chunks come
from the copy. The header registers change every cycle, and without the copy
chunks of two versions of the header would share one CRC.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Width
     - Chunk on a lane in use
   * - x4
     - lane k carries chunk k
   * - x2
     - the lower lane of the mask carries chunk 0 then 2, the other chunk 1
       then 3
   * - x1
     - the lane carries chunk ``phase_q``

Each lane register takes, in this order, the down set, a chunk when the lane
is in use and the controller sends flits, the controller's set with the lane's own number, or valid
low. Down sets carry no state, so they are constants per lane, and the
decision to go down reaches the lane registers through one mux level.

Receive lanes
~~~~~~~~~~~~~

Every lane's chunk is checked as a training set in every cycle (check, marker,
reserved bits, lane number, valid and ``phy_lane_ok_i``). The result, the
decoded fields, ``lane_ok`` and valid are registered for the controller, so
the controller decides on flops only.

At x4 the flit is the four PHY inputs through one mux level. At x2 chunks 0
and 1 wait in ``held_q`` and chunks 2 and 3 come from the pins in the second
cycle. At x1 chunks 0 to 2 wait and chunk 3 comes from the pin. In Active a
flit is valid in the last cycle of its slot when all its chunks were valid and the
chunk on the first lane in use is not a good set.

The boundary follows the last good set. A good set on the first lane in use
resets ``phase_q`` while the controller's ``realign`` is high, so the next
chunk is chunk 0. ``realign`` falls at the first good link flit of the Active
period, and from then on the phase runs freely.

The phase timer ``phase_count_q`` runs from the start of a test phase. Each
lane has a state (undecided, open, passed, failed) and a window counter. A
good test or config set opens the window, and in a retrain only a set with
``retrain`` = 1 counts. An open lane fails on any cycle without such a set and
passes when the window reaches ``TEST_TIME``. An undecided lane fails early on
three rules: its registered ``lane_ok`` is low, the phase timer has run out,
or another lane has already passed. The partner starts its sets on every lane
in the same cycle, so a lane that is still shut when another passes is dead,
and failing it at once keeps a lane death short.

Link state controller
---------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Register
     - Holds
   * - ``state_q``
     - the link state
   * - ``flag_q``, ``flag_count_q``, ``partner_*_q``
     - config handshake, cycles flagged, partner's mask, expected number,
       ready bit and flag
   * - ``own_mask_q``, ``own_lanes_q``, ``own_width_q``
     - own good mask and receive lanes, fixed at the end of a test phase
   * - ``tx_lanes_q``, ``tx_width_q``, ``rx_lanes_q``, ``rx_width_q``
     - widths in use, fixed at each entry to Active
   * - ``train_count_q``, ``down_count_q``
     - training timer, down and back-off counter
   * - ``slot_count_q``, ``error_count_q``, ``error_rate_q``
     - error-rate window and the registered error-rate cause
   * - ``window_count_q``, ``retrain_count_q``
     - retrain-limit window
   * - ``test_run_q``, ``down_last_q``
     - good test sets in a row per lane, good down sets of the last cycle
   * - ``aligned_q``
     - a good link flit has arrived in this Active period
   * - ``link_up_q``, ``link_reset_q``, ``resume_q``, ``resume_seq_q``
     - outputs to the router and the data path
   * - ``last_down_q``, ``last_retrain_q``, ``events_q``, ``irq_q``
     - causes for ``CAUSE``, counter events, interrupt causes

Apart from ``router_ready_i``, the controller decides on flops. The lane
reports are registered in the receive lanes, the control bits and settings
are registers of ``kz_ll_regs``, and the receiver's CRC error and slot pulses
and the transmitter's replay limit and resume error are registered once more
at its inputs. The next state is a shallow function of these.

The states and their arcs are those of the specification. The causes are
fixed priority encoders, and any down cause forces Down. In Active, the
retrain cause is the first of lane loss, error rate, replay limit, firmware
and partner. The down causes are taken in this order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - States
     - Down causes, first match wins
   * - Active
     - firmware, router not ready, partner down sets, lanes lost, resume
       error (training failed), partner (when partner is the retrain cause
       chosen and no lane shows four test sets with ``retrain`` = 1), retrain
       limit
   * - training states
     - firmware, router not ready (retrain), partner down sets, lanes lost
       (retrain), a good test set with ``retrain`` = 0 (retrain, partner),
       training timer, empty own mask at the end of a test phase, good config
       set with an empty mask

``link_up_q`` is loaded from the next state and ``router_ready_i``. Entry to
Down gives a one-cycle ``link_reset`` and entry to Active a one-cycle
``resume`` with ``resume_seq`` (the partner's expected number after a retrain,
0 after a first training). The lane registers see the down decision in its own
cycle, because ``down_o`` includes the entry to Down.

In the first Active cycle ``resume`` is high and the controller sends one more
config set, with the flag, on every lane instead of a slot. The transmitter
takes its resume in that cycle, before the first take. From the second cycle
the lanes carry link flits.

The error-rate cause is registered. ``error_rate_q`` rises in the cycle after
the controller sees the CRC error that reaches ``ERROR_LIMIT``, and the
retrain is decided from it then. The count and the compare thus stay off the
path into the lane registers.

Registers
---------

``kz_ll_regs`` decodes the address in the APB setup phase into registered
selects, so every access completes in its first access cycle. The control bits
are ``enable_q``, ``lane_mask_q`` and ``retrain_q``, a one-cycle pulse per
write of ``CTRL.RETRAIN``. Settings written below their minimum store the
minimum. The 19 event pulses go to ``kz_counters`` with one source each, which
adds them through an increment register into saturating 32-bit counts. A count
therefore shows an event two cycles after its pulse, and a clear loads the
increment of its own cycle, so no event is lost. ``IRQ_STATUS`` bits are
sticky with a new cause winning over its clear, and ``irq_o`` is registered.

Buffers and macros
------------------

.. list-table::
   :header-rows: 1
   :widths: 16 16 20 24 24

   * - Buffer
     - Instance
     - Size
     - Write
     - Read
   * - replay
     - ``kz_ll_tx.u_buffer``
     - 32 x 133 bits
     - router flit at ``tx_next``
     - the pick, one cycle ahead
   * - hold
     - ``kz_ll_rx.u_hold``
     - 32 x 133 bits
     - kept flit out of order, at its number
     - the flit after ``rx_deliver``

Both are ``kz_ram_1r1w``. Synthesis defines ``KZ_ASAP7_MACROS``, and each
buffer then maps to three ``fakeregfile_32x46`` side by side, 138 columns of
which the top 5 are spare. Any other depth, or a width above 138, stops
elaboration. In simulation the behavioural model returns X in a cycle without
a read and on a read of the word being written, so a consumer that samples at
the wrong time shows up. Neither unit uses the output after such a cycle,
because the forward register and the stage register take the flits a read
would miss.

Window bound
~~~~~~~~~~~~

The replay buffer never holds more than 27 flits, the sum of the far router's
credits (16 + 10 + 1). Our router sends a flit only with a credit of the far
router, and the far router returns that credit only after the far receiver has
passed the flit on. By then the far receiver's ``rx_expect`` is past the flit.
The far transmitter loads ``ack_q`` from ``rx_expect`` and ``credit_q`` from
the credit pulses in every cycle, so the link flit that carries the credit
back also carries an ack beyond the flit. Our receiver hands that ack to the
transmitter before it pays the credit to our router. At most 27 flits are
therefore taken and not freed.

The same argument bounds the hold buffer, since every flit between
``rx_deliver`` and ``rx_top`` still holds a credit of our router. 27 is below
32, so a slot is never reused while its flit is still needed, and the window
stays inside half of the 64 sequence numbers, which keeps the modular
comparisons unambiguous. ``kz_ll_tx`` and ``kz_link`` assert the bound.

Skew budget
~~~~~~~~~~~

Count from cycle *d*, in which end A decides to go Down, to ``link_up_o`` low
at end B, with B's drop caused by A's down sets.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Event
   * - *d*
     - A decides Down and loads its lane registers with the down set
   * - *d* + 1
     - A's ``link_up_o`` is low, first down set on A's ``phy_tx_o``
   * - *d* + 1 + P
     - first down set on B's ``phy_rx_i``
   * - *d* + 2 + P
     - second down set on B's ``phy_rx_i``, the first one's check registered
   * - *d* + 3 + P
     - B sees two good down sets in a row and decides Down
   * - *d* + 4 + P
     - B's ``link_up_o`` is low

The two ends' ``link_up_o`` fall P + 3 cycles apart, 6 at P = 3, against the
specification's 8. The two cycles left at P = 3 are the whole margin for any
register added on this path.
When B is the end whose receive direction died, B decides from its lanes lost
and A follows on B's down sets by the same count.

Synthesis
---------

``make synth-link`` synthesizes ``kz_link`` at the ASAP7 slow corner with a
1,876 ps clock (533 MHz). Its last run gave these figures.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - worst setup slack, ideal clocks
     - +31.7 ps
   * - total negative slack
     - 0 ps
   * - cells
     - 14,304
   * - registers
     - 2,419
   * - macros
     - 6
   * - area
     - 2,633 um2

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Unit
     - Registers
   * - ``u_tx``
     - 386
   * - ``u_rx``
     - 400
   * - ``u_lane_tx``
     - 339
   * - ``u_lane_rx``
     - 279
   * - ``u_ctrl``
     - 182
   * - ``u_regs``
     - 833

The worst path runs from the transmit lanes' ``phase_q`` through the
transmitter's pick into ``pick_q``, 21 cells deep. The same report gives a
layout estimate, with wires from a rough placement, the clock tree and port
buffers, of 2 ps slack. The routed layout of ``make pnr-link``, timed after
extraction, has +330.6 ps at the slow corner, on the reset's assertion into APB
read data. The worst register-to-register path has +332.8 ps.
