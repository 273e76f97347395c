Kolwezi-RTR link layer microarchitecture
========================================

``kz_link`` is built as a transmitter and a receiver that share nothing but the
acknowledgment path, a pair of lane units that turn link flits into PHY chunks
and back, a link state controller that owns the states and every timer of the
training, and a register block. Router flits go through the transmitter's
replay buffer (or past it), get their header and CRC, and are steered onto the
lanes. On the far side the lanes reassemble the flit, the receiver checks it
and decides its order, and either passes it to the router or parks it in the
hold buffer. Everything runs on one clock with one asynchronous active-low
reset.

Ports, formats, rules and registers as seen from outside are in the Kolwezi-RTR
link layer interface specification and are not repeated here.

Units
-----

The link layer's files are in ``rtl/linklayer/`` and its file list is
``rtl/kz_link.f``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``kz_link``
     - top level and wiring
   * - ``kz_ll_tx``
     - sequence numbers, replay buffer, replay marks from NAKs and the timer,
       choice of replayed, new or idle flit, header, credit running counts,
       resume after a retrain
   * - ``kz_ll_rx``
     - CRC check, order decision, hold buffer, missing ranges and NAK
       requests, credit differences paid as pulses, acknowledgment and NAK
       handed to the transmitter
   * - ``kz_ll_lane_tx``
     - steering of chunks onto the lanes per width, training set build, the
       lane output registers that drive ``phy_tx_o``
   * - ``kz_ll_lane_rx``
     - reassembly per width, chunk boundary, set check per lane, per-lane test
       windows
   * - ``kz_ll_ctrl``
     - states and phases, good masks, width choice, retrain and down causes,
       error-rate and retrain windows, ``link_up_o``, link reset
   * - ``kz_ll_crc``
     - CRC-24 of a link flit, combinational, one instance in each direction
   * - ``kz_ll_regs``
     - APB4 slave, control and settings, status, counters, interrupt
   * - ``kz_ram_1r1w``
     - 1R1W RAM wrapper in ``rtl/common``, behavioural model or ASAP7 macros
   * - ``kz_ll_pkg``
     - types, configuration, register addresses, CRC and set functions

Pipeline
--------

A router flit crosses three register stages from pin to pin at x4, plus the
PHY's P cycles. Take a flit on ``router_flit_i`` in cycle 0, with nothing
older waiting and no error.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Cycle
     - Stage
     - Work
   * - 0
     - 1, transmitter
     - choice of replay, new or idle flit, header (seq, ack, NAK, credits),
       loaded into the transmitter's flit register. The new flit bypasses the
       replay buffer and is written into it in the same cycle.
   * - 1
     - 2, lanes
     - CRC over the registered flit, steering onto the lanes, loaded into the
       lane output registers
   * - 2 to 1 + P
     - PHY
     - ``phy_tx_o`` in cycle 2, ``phy_rx_i`` at the far end in cycle 2 + P
   * - 2 + P
     - 3, receiver
     - reassembly (wires at x4), CRC check and order decision in parallel,
       loaded into ``router_flit_o``
   * - 3 + P
     -
     - the flit is on ``router_flit_o``

So the router sees 3 + P cycles, 4 to 6 with a PHY of 1 to 3 cycles, which is
the link latency the router's credit loops are built for. At x2 the receiver
waits one more cycle for chunks 2 and 3, and at x1 three more, giving 4 + P and
6 + P.

The CRC tree (about seven XOR levels over 168 bits, each input feeding about
12 check bits) is the long path. It sits alone in stage 2, fed from the flit
register, and not in stage 1 with the flit choice and the router's input
budget. On the receive side the check and the order decision run side by side
from ``phy_rx_i``, which comes from the PHY's own register.

A corrupted flit is found when the next flit or idle flit arrives, one slot
later. The NAK then crosses back in one link flit (3 + P), and the replay
crosses forward again (3 + P). The further 4 cycles of the specification's
figure of 2(3 + P) + 4 cover the gap detection, the pending-NAK register and
the replay buffer's read.

Transmitter
-----------

The replay buffer is a ``kz_ram_1r1w`` of 32 words of the 133-bit payload,
addressed by the sequence number modulo 32. Its read takes one cycle, so the
transmitter reads one cycle ahead. In each cycle it reads the flit it expects
to load next (the oldest replay mark, otherwise ``tx_send``), and the data is
ready when the flit register loads. A new flit that arrives in the cycle it
would be read, with nothing older waiting, takes the bypass into the flit
register instead. We never rely on reading a word in the cycle it is written,
because the macro's output is undefined then and the behavioural model returns
X.

The lanes take a flit once per slot (every cycle at x4, every second cycle at
x2, every fourth at x1). The flit register loads the next flit on each take and
otherwise holds. It holds an idle flit whenever nothing else is ready, so the
first slot after entering Active always has a flit.

Replay marks are one bit per buffer entry. The oldest mark is found by a
priority search starting at ``tx_ack``. The credit running counts are plain
counters of the pulses on ``router_credit_i``.

Window bound
~~~~~~~~~~~~

The replay buffer never holds more than 27 flits, the sum of the far router's
credits (16 + 10 + 1). The router sends a flit only with a credit of the far
router. The far router returns that credit only after the far receiver has
passed the flit on, and at that point the far receiver's ``rx_expect`` is
already beyond it. The far transmitter builds the credit count and the ack
into the same link flit, so the ack that frees our entry arrives no later than
the credit count that gives our router its credit back. At most 27 flits are
therefore taken and not freed. The same argument bounds the hold buffer. 27 is
below 32, so a buffer slot is never reused while its flit is still needed, and
the window stays inside half of the 64 sequence numbers, which keeps the
modular comparisons of the receiver unambiguous. ``kz_ll_tx`` asserts the
bound.

Receiver
--------

The hold buffer is a second ``kz_ram_1r1w`` of 32 x 133 bits, indexed by the
sequence number modulo 32, with one present bit per slot in flops. A good data
flit that is the next to deliver goes straight to ``router_flit_o``. Any other
kept flit is written into the hold buffer, and delivery reads it out one cycle
ahead, one flit per cycle, in order. The present bits, ``rx_expect`` and
``rx_top`` are in flops, so the duplicate check and the missing-range test
work in the same cycle as the CRC check.

The receiver hands the acknowledgment and NAK of each good flit to the
transmitter as one bundle with a valid pulse, and its own NAK requests as
another. The transmitter owns the pending NAK and sends it once.

Lanes
-----

The transmit lane unit takes the transmitter's flit with its CRC and drives
chunk k onto the lane given by the lane mapping of the current transmit width.
Unused lanes get spare sets. In the training and down states it drives the
controller's set on every lane, with each lane's own number and check.

The receive lane unit checks each lane's chunk as a training set every cycle
and reports the kind of good set per lane to the controller. It runs the
per-lane test windows of the test phase and reports each lane as undecided,
passed or failed.

x2 and x1 boundary
~~~~~~~~~~~~~~~~~~

At x2 and x1 a chunk counter says which chunk the first lane in use carries.
Every good set on that lane resets it, so the next chunk is chunk 0. The
partner's last training set therefore fixes the boundary of its first link
flit. After the first good link flit of an Active period the counter runs
freely, because a data chunk can by chance look like a good set. A flit is
handed to the receiver when its last chunk is in, with the earlier chunks held
in registers. At x4 every cycle is a whole flit and the counter is not used.

Link state controller
---------------------

The controller keeps the state register and the timers of the training and
down states: the training timer, the phase timer, the flag counter, the down
and back-off counter, the error-rate window with its error count, and the
retrain window with its retrain count. It takes the lane reports, the
receiver's CRC error and slot pulses, the transmitter's replay-limit and
resume-error signals, ``router_ready_i`` and the control bits, and drives the
states' outputs: the set fields for the lanes, the widths and lanes in use,
the active and ``link_up`` signals, the one-cycle link reset on every entry to
Down, and the resume pulse with the partner's expected number on every entry
to Active. ``link_up_o`` is a register loaded from the next state.

Retrain causes and down causes are each a fixed priority encoder, and a down
cause masks every retrain cause of the same cycle.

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
     - A decides Down
   * - *d* + 1
     - A's state is Down and A's ``link_up_o`` is low. The lane unit builds
       the first down set.
   * - *d* + 2
     - first down set on A's ``phy_tx_o``
   * - *d* + 2 + P
     - first down set on B's ``phy_rx_i``
   * - *d* + 3 + P
     - second down set, B decides Down
   * - *d* + 4 + P
     - B's ``link_up_o`` is low

The skew is 3 + P cycles, 4 to 6 with a PHY of 1 to 3 cycles, against the
specification's 8. The two cycles left at P = 3 are the whole margin, so the
set check must not gain a register stage of its own. When B is the end whose
direction died, B decides from its lanes lost and A follows on B's down sets
by the same count.

The rise is bounded by the set latency from one end's decision to the other
end's reaction, 2 + P cycles. Both ends send their flag for ``FLAG_COUNT``
cycles, at least 8, which is longer than that latency, so neither end leaves
the config phase before the other has seen its flag, and the two entries to
Active are at most one set latency apart.

Registers
---------

``kz_ll_regs`` is the APB4 slave. It holds the control bits and the settings,
clamps settings written below their minimum, shows the controller's status,
counts the event pulses in saturating 32-bit counters and keeps the sticky
interrupt bits. ``irq_o`` is registered.

Buffers and macros
------------------

Both buffers are 32 words of 133 bits behind ``kz_ram_1r1w``. In synthesis
``KZ_ASAP7_MACROS`` is defined and each buffer maps to three
``fakeregfile_32x46`` side by side, 138 columns of which the top 5 are spare.
Every other size stops elaboration. In simulation the behavioural model
returns X in a cycle without a read and on a read of the word being written,
so a consumer that samples at the wrong time shows up.
