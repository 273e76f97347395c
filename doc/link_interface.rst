Kolwezi-RTR link layer interface specification
===============================================

``kz_link`` is the link layer that sits between one network port of a
Kolwezi-RTR router and a cable. One instance sits at each end of the cable, so
a link is two ``kz_link`` blocks facing each other through their PHYs. Toward
the router it looks exactly like the far router's network port, mirrored. It
takes the router's flits, credit pulses and ready bit, and gives the router
flits, credit pulses and ``link_up``. Toward the cable it drives four PHY lanes
of 48 bits per cycle and receives four. The PHY itself (serialisation, clock
recovery, deskew) is outside the block.

The link layer packs each router flit into a 192-bit link flit protected by a
CRC-24, numbers it, and keeps it in a replay buffer until the far end
acknowledges it. A corrupted flit is replayed alone, on a NAK from the far
receiver or after a timeout, and the far receiver puts flits back in order
before it passes them to its router. Credits cross the link as running counts,
so a lost link flit loses no credit. When lanes fail, the link retrains at a
narrower width (x2 or x1) and keeps ``link_up`` high, so the router loses
nothing. Only when a direction has no working lane, or the link cannot recover,
does the link go down. Both ends then drop ``link_up``, and the router's own
link-fault handling takes over.

Everything runs on the router's clock (533 MHz at the ASAP7 slow corner) with
one active-low reset that clears the flops asynchronously and is asserted and
released on a clock edge, within the input budget that the timing constraints
give it. The router's side of these rules is in the
Kolwezi-RTR interface specification, sections "Ports", "Flits", "Credits and
link state" and "Link faults". The internals are in the Kolwezi-RTR link layer
microarchitecture.

Parameters
----------

``kz_link`` has one configuration parameter ``Cfg`` of type
``kz_ll_pkg::kz_ll_cfg_t`` and takes its bundles as type parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``KzLlDefaultCfg``
     - build configuration, below
   * - ``flit_t``
     - ``kz_flit_t``
     - the router flit
   * - ``credit_t``
     - ``kz_credit_t``
     - one credit wire per router lane
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``kz_apb_req_t``, ``kz_apb_rsp_t``
     - APB4 bundles
   * - ``phy_t``
     - ``kz_ll_phy_t``
     - four PHY lanes, each a valid bit and 48 data bits

The first five fields size the buffers and the window. They must keep their
defaults, which match the router's buffer depths and the 6-bit sequence
numbers. The others are the reset values of
the programmable settings of the same name (see Registers) and must lie within
each setting's range.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``ReplayDepth``
     - 32
     - replay buffer entries
   * - ``HoldDepth``
     - 32
     - receive hold buffer entries
   * - ``AdaptiveCredits``, ``EscapeCredits``, ``ControlCredits``
     - 16, 10, 1
     - the far router's buffer depths per lane, which bound the window
   * - ``TestTime``
     - 64
     - reset value of ``TEST_TIME``
   * - ``PhaseTimeout``
     - 256
     - reset value of ``PHASE_TIMEOUT``
   * - ``FlagCount``
     - 16
     - reset value of ``FLAG_COUNT``
   * - ``TrainTimeout``
     - 2048
     - reset value of ``TRAIN_TIMEOUT``
   * - ``DownTime``
     - 16
     - reset value of ``DOWN_TIME``
   * - ``Backoff``
     - 256
     - reset value of ``BACKOFF``
   * - ``ReplayTimeout``
     - 128
     - reset value of ``REPLAY_TIMEOUT``
   * - ``ReplayLimit``
     - 4
     - reset value of ``REPLAY_LIMIT``
   * - ``NakRepeat``
     - 64
     - reset value of ``NAK_REPEAT``
   * - ``ErrorWindow``
     - 4096
     - reset value of ``ERROR_WINDOW``
   * - ``ErrorLimit``
     - 16
     - reset value of ``ERROR_LIMIT``
   * - ``RetrainWindow``
     - 65536
     - reset value of ``RETRAIN_WINDOW``
   * - ``RetrainLimit``
     - 8
     - reset value of ``RETRAIN_LIMIT``

Ports
-----

Outputs toward the router and the PHY come from registers. ``phy_rx_i`` comes
from the PHY's own output register, and ``router_flit_i`` from the router's
output register.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - router clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``router_flit_i``
     - in
     - ``flit_t``
     - flit from the router (its ``net_flit_o``)
   * - ``router_credit_i``
     - in
     - ``credit_t``
     - credit pulses from the router (its ``net_credit_o``)
   * - ``router_ready_i``
     - in
     - logic
     - the router is out of reset and enabled (its ``net_ready_o``)
   * - ``router_flit_o``
     - out
     - ``flit_t``
     - flit to the router (its ``net_flit_i``)
   * - ``router_credit_o``
     - out
     - ``credit_t``
     - credit pulses to the router (its ``net_credit_i``)
   * - ``link_up_o``
     - out
     - logic
     - link state (the router's ``net_link_up_i``)
   * - ``phy_tx_o``
     - out
     - ``phy_t``
     - four transmit lanes, index i is lane i
   * - ``phy_rx_i``
     - in
     - ``phy_t``
     - four receive lanes
   * - ``phy_lane_ok_i``
     - in
     - logic [3:0]
     - per receive lane, the PHY has signal and lock
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - ``apb_req_t`` / ``apb_rsp_t``
     - APB4 slave, 12-bit byte address, 32-bit data
   * - ``irq_o``
     - out
     - logic
     - interrupt, active high

Lane i of ``phy_tx_o`` at one end is lane i of ``phy_rx_i`` at the other. The
PHY deskews its lanes, so the four lanes of a direction have the same latency,
called P in this document. A transmit lane with valid low is electrically idle.

Link flits
----------

A link flit (``kz_ll_flit_t``) is 192 bits. Bit 0 is the first bit of lane 0.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``kind``
     - 1 data, 2 idle, 0 and 3 reserved
   * - 7:2
     - ``seq``
     - sequence number of a data flit. On an idle flit, the number of the next
       flit the transmitter will send in order.
   * - 13:8
     - ``ack``
     - the sender's receiver's next expected number (cumulative acknowledgment)
   * - 24
     - ``nak.valid``
     - a NAK is carried
   * - 23:18
     - ``nak.first``
     - first number of the NAKed range
   * - 17:14
     - ``nak.count_minus_one``
     - length of the range minus one (1 to 16 flits)
   * - 34:30
     - ``credits.adaptive``
     - running count of adaptive credits, modulo 32
   * - 29:26
     - ``credits.escape``
     - running count of escape credits, modulo 16
   * - 25
     - ``credits.control``
     - running count of control credits, modulo 2
   * - 167:35
     - ``payload``
     - the router flit without ``valid``: ``lane`` at 167:166, ``head`` at
       165, ``tail`` at 164, ``poison`` at 163, ``data`` at 162:35. Zero on an
       idle flit.
   * - 191:168
     - ``crc``
     - CRC-24 of bits 167:0

The CRC is ``kz_ll_pkg::crc24``, with polynomial 0x864CFB
(x\ :sup:`24` + x\ :sup:`23` + x\ :sup:`18` + x\ :sup:`17` + x\ :sup:`14` +
x\ :sup:`11` + x\ :sup:`10` + x\ :sup:`7` + x\ :sup:`6` + x\ :sup:`5` +
x\ :sup:`4` + x\ :sup:`3` + x + 1). Bits 167 down to 0 are shifted in, bit 167
first, into a register that starts at zero. There is no reflection. The final
register is inverted (XOR 0xFFFFFF) and stored with its bit 23 in flit bit 191.
The inversion keeps an all-zero flit from passing. For example, an idle flit
with seq 0, ack 0, no NAK and zero credits (bits 167:0 equal to 2) has CRC
0x752AF2, so at x4 lane 3 carries 0x752AF2000000 and lane 0 carries
0x000000000002. The polynomial must have a Hamming distance of at least 4 over
the 192 bits, so every error of three bits or fewer and every burst of up to 24
bits is detected. ``unit_ll_crc`` checks the distance exhaustively.

A received link flit passes when its CRC matches and its kind is data or idle.
A flit with a matching CRC and a reserved kind counts as a CRC error. A flit
that fails is dropped whole, and none of its fields is used.

Every link flit carries the acknowledgment, the pending NAK and the credit
counts, whatever its kind. An idle flit is sent whenever there is nothing else
to send, so the reverse direction always has room for them.

Lane mapping
~~~~~~~~~~~~

Chunk k of a link flit is bits 48k+47 to 48k. Each direction has its own width
and its own set of lanes in use.

.. list-table::
   :header-rows: 1

   * - Width
     - Lanes in use
     - Cycles per flit
     - Chunks
   * - x4
     - 0, 1, 2, 3
     - 1
     - lane k carries chunk k
   * - x2
     - the two lowest-numbered good lanes
     - 2
     - the lower lane carries chunk 0, then chunk 2, and the higher lane
       chunk 1, then chunk 3
   * - x1
     - the one good lane
     - 4
     - chunks 0, 1, 2 and 3 in that order

For example, an x2 direction whose good lanes are 1, 2 and 3 uses lanes 1 and
2. Lane 1 carries chunks 0 and 2 and lane 2 chunks 1 and 3, while lane 3 sends
spare sets.

Training sets
-------------

A training set (``kz_ll_set_t``) is one 48-bit chunk. In the training states
the same set, with its own lane number, goes out on every lane in the same
cycle.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``kind``
     - 0 test, 1 config, 2 down, 3 spare
   * - 3:2
     - ``lane``
     - the lane it is sent on
   * - 7:4
     - ``good``
     - the sender's receive good-lane mask (config sets), 0 in other sets
   * - 13:8
     - ``expect_seq``
     - the sender's receiver's next expected number (test and config sets)
   * - 14
     - ``ready``
     - the sender's ``router_ready_i`` (test and config sets)
   * - 15
     - ``flag``
     - the sender has received a good config set from the partner in this
       config phase (config sets), 0 in other sets
   * - 16
     - ``retrain``
     - the sender is in a retrain and keeps its replay state (test and config
       sets)
   * - 31:17
     - reserved
     - 0
   * - 39:32
     - ``marker``
     - 0xB5
   * - 47:40
     - ``check``
     - CRC-8 of bits 39:0

The check is ``kz_ll_pkg::set_check``: polynomial 0x07, zero start value, bit
39 first, result inverted (XOR 0xFF). Down and spare sets carry 0 in
``good``, ``expect_seq``, ``ready``, ``flag`` and ``retrain``, and a receiver
uses only their kind and lane. For example, a test set on lane 0 in a first
training with the router ready and every other field 0 is 0x88B500004000.

A chunk is a good set on lane i when ``set_is_good(chunk, i)`` holds (check,
marker, zero reserved bits and lane field i) and lane i's valid and
``phy_lane_ok_i`` are both high. ``make_set`` builds one.

What each lane sends depends on the state.

.. list-table::
   :header-rows: 1

   * - State
     - Lanes in the transmit width
     - Other lanes
   * - reset, Disabled
     - valid low
     - valid low
   * - TrainTest, RetrainTest
     - test sets
     - test sets
   * - TrainConfig, RetrainConfig
     - config sets
     - config sets
   * - Active
     - link flit chunks
     - spare sets, valid high
   * - Down, first ``DOWN_TIME`` cycles
     - down sets
     - down sets
   * - Down, after that
     - valid low
     - valid low

Spare sets keep an unused lane's valid high, so a partner that sees every lane
lose its valid knows that this end stopped sending (reset or down), and an
unused lane that works can take over when the lanes in use fail.

Link states
-----------

The state (``link_state_e``) is shown in ``STATUS.STATE``.

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - ``link_up_o``
   * - 0
     - Disabled
     - low
   * - 1
     - TrainTest
     - low
   * - 2
     - TrainConfig
     - low
   * - 3
     - Active
     - high
   * - 4
     - RetrainTest
     - high
   * - 5
     - RetrainConfig
     - high
   * - 6
     - Down
     - low

``link_up_o`` is a register that follows the state.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Condition
   * - reset
     - Disabled
     -
   * - Disabled
     - TrainTest
     - ``CTRL.ENABLE`` and ``router_ready_i`` high
   * - TrainTest, RetrainTest
     - TrainConfig, RetrainConfig
     - every receive lane decided, own good mask not empty
   * - TrainConfig, RetrainConfig
     - Active
     - the enter rule under Configuration phase
   * - TrainConfig, RetrainConfig
     - TrainTest, RetrainTest
     - ``phy_lane_ok_i`` low on a lane of the own good mask, or four
       consecutive good test sets on one lane after the first good config set
       of the phase
   * - Active
     - RetrainTest
     - a retrain cause, within the retrain limit
   * - every state but Disabled and Down
     - Down
     - a down cause (see Down causes)
   * - Down
     - TrainTest
     - ``BACKOFF`` cycles since entry and the down sets over, ``CTRL.ENABLE``
       and ``router_ready_i`` high
   * - Down
     - Disabled
     - the down sets over and ``CTRL.ENABLE`` low

Clearing ``CTRL.ENABLE`` has no effect in Disabled and Down apart from the
last row.

Training
~~~~~~~~

A training has a test phase and a configuration phase, and both ends follow the
same rules, so neither leads. A first training (TrainTest, TrainConfig) starts
from Disabled or Down with empty replay state. A retrain (RetrainTest,
RetrainConfig) starts from Active and keeps the replay state, and its sets
carry ``retrain`` = 1.

The training timer starts on entry to TrainTest or RetrainTest from another
state and keeps running when the config phase returns to the test phase. If
the link has not entered Active ``TRAIN_TIMEOUT`` cycles after the timer
started, it goes Down with cause training failed.

Test phase
~~~~~~~~~~

Each receive lane is tested on its own. At the start of the phase every lane is
undecided. A lane's window opens at its first good test or config set of the
phase, which in a retrain must carry ``retrain`` = 1 (see Retrain causes). The
lane passes when the ``TEST_TIME`` cycles from the window opening all carry
such a set with ``phy_lane_ok_i`` high. Any other cycle in the window fails it, and a
lane whose ``phy_lane_ok_i`` is low in any cycle of the phase fails at once. The
partner starts its sets on every lane in the same cycle, so the windows of
working lanes open together: a lane whose window has not opened by the cycle in
which the first lane of this end passes fails then. ``PHASE_TIMEOUT`` ends only a
phase in which no window opens, and then every lane fails. The phase ends when
every lane is decided. The own good mask is then
fixed as the passed lanes AND ``CTRL.LANE_MASK``. An empty mask sends the link
Down with cause training failed.

The window opens on the first good set rather than at the phase start because
the end that starts a retrain still receives the partner's link flits until the
partner joins. A lane that passed stays passed for the rest of the phase.

Configuration phase
~~~~~~~~~~~~~~~~~~~

Every lane sends config sets with the own good mask, the receiver's next
expected number, ``ready`` = ``router_ready_i`` and the flag. The flag is 0
at the start of the phase, rises at the first good config set from the partner
on any lane and stays high for the rest of the phase. From the latest good
config set, the lowest-numbered lane first when several arrive in one cycle,
the end records the partner's good mask, expected number, ready bit and flag.
The recorded flag is cleared at the start of every config phase, so every
other record is written again by a config set of the new phase before the end
can enter Active. A good config set whose good mask is empty sends the link
Down with cause training failed at once. ``STATUS.PARTNER_READY`` shows the
recorded ready bit, which reads 0 after a reset and from an entry to Down.

The end enters Active when all of these hold in one cycle:

* the recorded partner flag is 1,
* its own flag has gone out in at least ``FLAG_COUNT`` consecutive cycles,
* ``router_ready_i`` is high and the recorded partner ready bit is 1.

After a retrain, a partner expected number outside [tx_ack, tx_next] sends the
link Down with cause training failed two cycles after the entry to Active (see
Replay).

The flag rule makes both ends wait until each has seen the other's flag, even
when one flagged set is corrupted, and both enter Active within one set latency
of each other.

The config phase returns to the test phase, with the training timer still
running, when ``phy_lane_ok_i`` is low on a lane of the own good mask, or when
any lane carries four consecutive good test sets after the first good config
set of the phase. Test sets before that first config set do not count, because
the partner may still be finishing its own test phase.

Width choice
~~~~~~~~~~~~

The receive width follows the own good mask and the transmit width the
partner's, both fixed on entry to Active.

.. list-table::
   :header-rows: 1

   * - Lanes in the mask
     - Width
     - Lanes in use
   * - 4
     - x4
     - 0 to 3
   * - 2 or 3
     - x2
     - the two lowest-numbered lanes of the mask
   * - 1
     - x1
     - that lane
   * - 0
     - none
     - the link goes Down (training failed)

An entry to Active after a retrain whose transmit or receive width differs from
the one before counts in ``WIDTH_CHANGES`` and sets ``IRQ_STATUS.WIDTH_CHANGE``.
A lane that comes back while the link is Active is not used until the next
retrain tests it again.

Active
~~~~~~

The first cycle of Active sends one more config set on every lane, with the
flag, so that the transmitter takes its resume before the first slot. From the
second cycle the lanes in use carry link flits at the transmit width, every
slot carries one, idle when there is nothing else, and the other lanes carry
spare sets.
The receiver needs to know where a flit starts at x2 and x1. The boundary is
set by the last good set seen on the first lane in use, and the chunk after it
is chunk 0. Good config sets still arriving after the entry to Active are ignored
(they are not CRC errors) and set the boundary again, until the first good
link flit of this Active period has been received. After that, sets never move
the boundary.

A slot is counted for the error rate and can be a CRC error only once all its
chunks are in. When the chunk on the first lane in use in the last cycle of a
slot passes as a good training set, the slot is taken as training sets: it is
neither passed on nor counted as a CRC error. A link flit whose chunk there
happens to pass as a set (about one flit in 2^33 of random content) is
therefore lost like a corrupted one and repaired by replay.

Retrain causes
~~~~~~~~~~~~~~

In Active, the link starts a retrain on the first of these causes that holds in
a cycle. Only that cause is counted and recorded in ``CAUSE.LAST_RETRAIN``.

.. list-table::
   :header-rows: 1

   * - Order
     - Code
     - Cause
     - Condition
   * - 1
     - 1
     - lane loss
     - a receive lane in use has valid or ``phy_lane_ok_i`` low, while some
       lane has both high
   * - 2
     - 2
     - error rate
     - ``ERROR_LIMIT`` CRC errors within one window of ``ERROR_WINDOW`` slots.
       The window restarts on entry to Active and every ``ERROR_WINDOW``
       slots.
   * - 3
     - 3
     - replay limit
     - the replay timer expires with its count at ``REPLAY_LIMIT``
   * - 4
     - 4
     - firmware
     - ``CTRL.RETRAIN`` written with 1
   * - 5
     - 5
     - partner
     - four consecutive good test sets with ``retrain`` = 1 on one lane

The retrain limit counts retrains in a window of ``RETRAIN_WINDOW`` cycles.
The window and the count restart at every entry to Active from a first
training and every ``RETRAIN_WINDOW`` cycles. A retrain that would be more
than the ``RETRAIN_LIMIT``-th in the window sends the link Down with cause
retrain limit instead. It is then not counted as a retrain, and
``CAUSE.LAST_RETRAIN`` keeps its value.

Entry to RetrainTest counts the cause and sets ``IRQ_STATUS.RETRAIN``.

In RetrainTest and RetrainConfig the link goes Down on the causes below, and
in particular on a good test set with ``retrain`` = 0, because the partner has
lost its replay state. Config sets with ``retrain`` = 0 do not send the link
Down there, because the partner's last config sets of a first training can
still arrive when a retrain begins right after the link came up. In
RetrainConfig they count like any config set. For the same reason only
sets with ``retrain`` = 1 open or keep a lane's test window in a retrain. A
first training that receives sets with ``retrain`` = 1 simply keeps training,
since the partner will go down on ours.

Down causes
~~~~~~~~~~~

When several causes hold in one cycle, the first in this order acts and is
recorded and counted. In Active: firmware, router not ready, partner down sets,
lanes lost, a bad resume number (training failed), and then the retrain causes
in their order, where the partner cause with ``retrain`` = 0 sets is a Down
(partner) and a retrain beyond the limit a Down (retrain limit). In the
training and retrain states: firmware, router not ready (retrain states),
partner down sets, lanes lost (retrain states), a good test set with
``retrain`` = 0 (partner, retrain states), the training timer, and then the
phase rules below.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Condition
     - In states
   * - 1
     - lanes lost
     - no receive lane has both valid and ``phy_lane_ok_i`` high
     - Active, RetrainTest, RetrainConfig
   * - 2
     - training failed
     - training timer expired, own good mask empty at the end of the test
       phase, partner mask empty or partner expected number out of range at
       the entry to Active
     - the four training states
   * - 3
     - retrain limit
     - a retrain cause beyond ``RETRAIN_LIMIT`` in the window
     - Active
   * - 4
     - router not ready
     - ``router_ready_i`` low
     - Active, RetrainTest, RetrainConfig
   * - 5
     - firmware
     - ``CTRL.ENABLE`` low
     - every state but Disabled and Down
   * - 6
     - partner
     - two consecutive good down sets on one lane, four consecutive good test
       sets with ``retrain`` = 0 on one lane (Active), a good test set with
       ``retrain`` = 0 (retrain states)
     - every state but Disabled and Down

A first training ignores the loss of valid. If the partner never answers, its
timer ends it. ``router_ready_i`` low in a first training does not end it, but
the end sends ``ready`` = 0 and neither end can enter Active.

Down and back-off
~~~~~~~~~~~~~~~~~

Entry to Down clears the replay and receive state (link reset, see Replay),
records the cause in ``CAUSE.LAST_DOWN`` and counts it. The end sends down sets
for ``DOWN_TIME`` cycles, then keeps every lane's valid low. It leaves for
TrainTest once ``BACKOFF`` cycles have passed since the entry and the down sets
are over, with ``CTRL.ENABLE`` and ``router_ready_i`` high, and for Disabled
once the down sets are over with ``CTRL.ENABLE`` low.

The down sets make the partner go down within one set latency whenever this
end's transmit direction still works. When it does not, the partner sees its
own lanes lost. Either way both ends go down.

Replay
------

Sequence numbers are 6 bits, and all their arithmetic is modulo 64. Only data
flits take a number.

Transmitter
~~~~~~~~~~~

The transmitter keeps three numbers. ``tx_ack`` is the oldest flit not yet
acknowledged, ``tx_send`` the next flit to send in order, and ``tx_next`` the
number the next flit from the router will get, with tx_ack <= tx_send <=
tx_next in window order. A valid ``router_flit_i`` in a cycle with
``link_up_o`` high gets number ``tx_next`` and is written into the replay
buffer, whatever the state. Flits that arrive during a retrain wait there.
The buffer never holds more than 27 flits (``tx_next`` - ``tx_ack`` <= 27),
because the router sends a flit only with a credit of the far router, and the
far router returns that credit only after the flit has been acknowledged. The
block asserts this bound.

In Active, each slot carries one link flit, chosen in this order:

1. a replay of the oldest flit marked for replay,
2. the flit numbered ``tx_send``, then ``tx_send`` advances,
3. an idle flit with seq = ``tx_send``.

A replayed flit keeps its number and payload and gets a new header and CRC.
Every link flit carries ack = the own receiver's ``rx_expect``, the credit
counts at the time it is built, and the pending NAK request, which is then
cleared, so each request goes out once. A request made while another is still
pending replaces it.

Acknowledgment and NAK
~~~~~~~~~~~~~~~~~~~~~~

Each good link flit from the partner, data or idle, duplicates included, is
used in this order.

1. Its ack *a*: when *a* lies in [tx_ack, tx_next], every flit below *a* is
   freed and ``tx_ack`` = *a*. When *a* is beyond ``tx_send``, which happens
   after a retrain when the partner held flits that have not been sent again
   yet, ``tx_send`` moves up to *a* as well. An ack outside [tx_ack, tx_next]
   cannot occur within one link-up; it is ignored, and the block asserts that
   it never comes.
2. Its NAK (first *f*, count *c*): every number of [*f*, *f* + *c*) that still
   lies in [tx_ack, tx_send) after step 1 is marked for replay.

So a NAK for a flit that the same link flit acknowledges replays nothing.
A mark is cleared when the flit is replayed or freed, and a flit marked twice
is replayed once. ``NAK_RECEIVED`` counts each received NAK once and
``REPLAY_NAK`` each flit later replayed because of a NAK.

Replay timer
~~~~~~~~~~~~

In Active, while ``tx_ack`` differs from ``tx_send``, the timer counts the
cycles in which ``tx_ack`` does not advance. After ``REPLAY_TIMEOUT`` cycles
it marks flit ``tx_ack`` for replay, counts it in ``REPLAY_TIMER``, adds one to
its timer-replay count and starts again. When it expires with the count
already at ``REPLAY_LIMIT``, it asks for a retrain (cause replay limit)
instead, and the count clears. Any advance of ``tx_ack`` clears the timer and
the count. With the defaults, a link whose acknowledgment stops retrains after
5 x 128 = 640 cycles. The timer does not count outside Active, and it clears on
entry to Active.

Receiver
~~~~~~~~

The receiver keeps ``rx_expect`` (the lowest number not yet received, which is
the ack it sends), ``rx_top`` (one past the highest number known to have been
sent), ``rx_deliver`` (the next number to pass to the router) and a present
bit per hold buffer slot (slot = number modulo 32). It takes link flits only in
Active.

A good data flit with number *s* is handled as follows, with
*d* = *s* - ``rx_expect``.

* When *d* >= 32 or slot *s* is present, it is a duplicate. Its ack, NAK and
  credits are used and the flit is dropped.
* Otherwise it is kept. It goes to the router at once when *s* = ``rx_deliver``
  = ``rx_expect`` and nothing waits, and into the hold buffer otherwise. When
  *s* - ``rx_top`` < 32, the flits [``rx_top``, *s*) are missing. If that
  range is not empty, a NAK of it is requested (first ``rx_top``, count
  min(*s* - ``rx_top``, 16)). Then ``rx_top`` = *s* + 1.

A good idle flit with seq *n* shows a loss when *n* - ``rx_top`` is 1 to 31. A
NAK of [``rx_top``, *n*) is requested, at most 16 flits, and ``rx_top`` =
*n*. So a lost last flit is found by the next idle flit.

``rx_expect`` advances past a flit passed at once and over present slots, at
least one per cycle.
``rx_deliver`` advances over present slots and passes one flit per cycle to the
router, in order, clearing the slot's present bit. The receiver keeps its state
and keeps passing flits to the router during a retrain.

The receiver repeats a NAK while a range stays missing. In Active, while ``rx_expect`` differs from ``rx_top`` and
``rx_expect`` has not advanced for ``NAK_REPEAT`` cycles since the last NAK
request or advance, the receiver requests a NAK of [``rx_expect``, the first
present slot after it or ``rx_top``), at most 16 flits, and starts again. The
first present slot is taken from a search one cycle old, so a repeated range
can also name a flit that arrived in the cycle before. Such a flit is sent
again and dropped as a duplicate. The repeat timer restarts on entry to
Active. ``NAK_SENT`` counts the link flits
that carry a NAK.

Retrain and link reset
~~~~~~~~~~~~~~~~~~~~~~

On entry to Active after a retrain the transmitter resumes from the partner's
recorded expected number *e*. It frees every flit below *e*, clears its replay
marks and its replay timer, sends one idle flit and then sends again in order
from *e* (``tx_ack`` = ``tx_send`` = *e*). A NAK request still pending from
before the retrain goes out in the first link flit. It names only numbers below
*e* or numbers not yet sent again, so the partner's transmitter marks nothing
for it. Flits the partner already holds arrive
as duplicates and are dropped. Nothing is lost, duplicated or reordered at the
router by a retrain. An *e* outside [tx_ack, tx_next] is a protocol error. The
transmitter keeps its numbers, and the link goes Down (training failed) two
cycles after the entry to Active, so ``link_up_o`` shows a pulse of that length,
which the router ignores because of its hold time. On entry to Active from a
first training *e* is taken as 0.

Entry to Down, and the block's reset, perform a link reset. All numbers become
0, the replay marks, the present bits and the pending NAK are cleared, and the
credit counts, the last seen credit counts and the owed credit pulses become 0.
Flits in the replay and hold buffers are lost. Every link-up after a drop or a
reset therefore restarts numbers and credit counts at zero at both ends.

Credits
-------

The transmitter counts the ``router_credit_i`` pulses it takes while
``link_up_o`` is high, per lane, modulo 32 (adaptive), 16 (escape) and 2
(control), and every link flit carries the counts. The receiver keeps the last
counts seen in a good link flit, duplicates included, and pays the difference
as ``router_credit_o`` pulses, one per lane per cycle, while ``link_up_o`` is
high. A link flit lost to a CRC error loses no credit, because the next good
flit carries the count again. The moduli hold because a lane never has more
credits outstanding than the far router's depth (16, 10 and 1).

As an example, the receiver has seen an adaptive count of 30, and the next good
flit carries 2. It pays four adaptive pulses in the next four cycles. Credits
taken during a retrain go out in the first link flits after it.

The counts survive a retrain and restart at zero after every link reset, when
the routers also restart their credits.

Link state toward the router
----------------------------

``link_up_o`` is high in Active, RetrainTest and RetrainConfig. It follows the
router's rules in the Kolwezi-RTR interface specification, section "Credits and
link state".

* The two ends see ``link_up_o`` rise, and fall, at most 8 cycles apart, the
  specification's maximum skew, whenever one direction of the cable works.
  Every drop is seen at both ends.
* ``link_up_o`` stays low at both ends while either router's ready is low. An
  end leaves Disabled and Down only with ``router_ready_i`` high, enters
  Active only when the partner's ready bit is also 1, and goes Down when
  ``router_ready_i`` falls while the link is up. Its down sets then take the
  partner down.
* The router ignores the link for ``LinkHoldCycles`` cycles after
  ``link_up_o`` rises and sends only ``LinkSettleCycles`` cycles later (32 and
  16 by default). Because the skew is smaller than the settle time, the far
  end is listening before the first credit arrives. The link layer passes no
  flit or credit from before a link reset, and nothing stale reaches the
  router.

Router flits and credit pulses are taken only while ``link_up_o`` is high.
From the cycle after ``link_up_o`` falls until it rises again,
``router_flit_o`` carries no valid flit and ``router_credit_o`` no pulse.
Flits and credits in the link layer when the link goes down are lost, which
the router handles as a link fault.

Registers
---------

The APB4 slave decodes a 12-bit byte address with 32-bit data and no wait
states. PSTRB and PPROT are ignored. An access to an address not listed,
including an address that is not a multiple of 4, answers PSLVERR, reads 0 and
writes nothing. A write to a read-only register is ignored without PSLVERR. A
write takes effect at the end of its access cycle and reads back from the next
cycle. Bits outside the named fields read as 0.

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
   * - WC
     - the count
     - any write clears the counter
   * - W1C
     - the value
     - a 1 clears that bit, a 0 leaves it

Control and status
~~~~~~~~~~~~~~~~~~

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
     - 0x4B5A4C01
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0xF0
     - [0] ``ENABLE``, [1] ``RETRAIN`` (writing 1 requests a retrain, reads
       0), [7:4] ``LANE_MASK`` (receive lanes allowed in the good mask)
   * - 0x008
     - ``STATUS``
     - RO
     - 0, except ``ROUTER_READY`` and ``LANE_OK``, which follow
       ``router_ready_i`` and ``phy_lane_ok_i``
     - [2:0] ``STATE``, [3] ``LINK_UP``, [5:4] ``TX_WIDTH``, [7:6]
       ``RX_WIDTH``, [11:8] ``TX_LANES``, [15:12] ``RX_LANES``, [16]
       ``PARTNER_READY``, [17] ``ROUTER_READY``, [23:20] ``LANE_OK``
   * - 0x00C
     - ``CAUSE``
     - RO
     - 0
     - [2:0] ``LAST_DOWN`` (down cause code), [6:4] ``LAST_RETRAIN`` (retrain
       cause code)
   * - 0x010
     - ``SEQUENCE``
     - RO
     - 0
     - [5:0] ``TX_NEXT``, [13:8] ``TX_ACK``, [21:16] ``RX_EXPECT``

Widths are coded 0 none, 1 x1, 2 x2 and 3 x4. ``TX_WIDTH``, ``RX_WIDTH`` and
the lane masks in use are set on each entry to Active, keep their values
through a retrain, and read 0 from entry to Down until the next entry to
Active. ``PARTNER_READY`` is the recorded partner ready bit, ``ROUTER_READY``
is ``router_ready_i`` and ``LANE_OK`` is ``phy_lane_ok_i``.

A ``RETRAIN`` request outside Active is ignored and not remembered.
``LANE_MASK`` takes effect at the end of the next test phase, so firmware that
removes a lane from a running link writes the mask and then requests a
retrain.

Interrupt
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``LINK_DOWN``, [1] ``LINK_UP``, [2] ``WIDTH_CHANGE``, [3]
       ``RETRAIN``, each sticky
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - the same bits

``LINK_DOWN`` is set when ``link_up_o`` falls, ``LINK_UP`` when it rises,
``WIDTH_CHANGE`` on a width change after a retrain and ``RETRAIN`` on each
entry to RetrainTest. A bit set in the same cycle as a write that clears it
stays set. ``irq_o`` is the OR of ``IRQ_STATUS`` AND ``IRQ_ENABLE``,
registered, so it follows them one cycle later.

Settings
~~~~~~~~

Settings are RW and reset to the ``Cfg`` field of the same name. A write below
the minimum stores the minimum. The maximum is the largest value of the field.
A write takes effect from the next cycle, also on a timer that is running, so
firmware changes timing settings while the link is Disabled or Down.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Field
     - Default
     - Range
     - Meaning
   * - 0x040
     - ``TEST_TIME``
     - [9:0]
     - 64
     - 8 to 1,023
     - cycles a receive lane is tested
   * - 0x044
     - ``PHASE_TIMEOUT``
     - [11:0]
     - 256
     - 32 to 4,095
     - cycles from the test phase start for a lane's window to open
   * - 0x048
     - ``FLAG_COUNT``
     - [7:0]
     - 16
     - 8 to 255
     - consecutive cycles the own flag is sent before Active
   * - 0x04C
     - ``TRAIN_TIMEOUT``
     - [15:0]
     - 2,048
     - 256 to 65,535
     - cycles from the start of a training to Active
   * - 0x050
     - ``DOWN_TIME``
     - [7:0]
     - 16
     - 8 to 255
     - cycles of down sets
   * - 0x054
     - ``BACKOFF``
     - [15:0]
     - 256
     - 32 to 65,535
     - cycles from entry to Down before a new training
   * - 0x058
     - ``REPLAY_TIMEOUT``
     - [11:0]
     - 128
     - 32 to 4,095
     - cycles without an acknowledgment before a timer replay
   * - 0x05C
     - ``REPLAY_LIMIT``
     - [3:0]
     - 4
     - 1 to 15
     - timer replays without progress before a retrain
   * - 0x060
     - ``NAK_REPEAT``
     - [11:0]
     - 64
     - 16 to 4,095
     - cycles without progress before a NAK is repeated
   * - 0x064
     - ``ERROR_WINDOW``
     - [15:0]
     - 4,096
     - 16 to 65,535
     - received slots per error-rate window
   * - 0x068
     - ``ERROR_LIMIT``
     - [7:0]
     - 16
     - 1 to 255
     - CRC errors in a window that start a retrain
   * - 0x06C
     - ``RETRAIN_WINDOW``
     - [23:0]
     - 65,536
     - 1,024 to 16,777,215
     - cycles per retrain-limit window
   * - 0x070
     - ``RETRAIN_LIMIT``
     - [7:0]
     - 8
     - 1 to 255
     - retrains allowed in a window

Counters
~~~~~~~~

Counter i is at 0x100 + 4i and counts bit i of ``kz_ll_events_t``. Counters
are 32 bits, WC, reset to 0 and saturate. An event reaches its counter at most
two cycles after it shows at the pins, and a link flit sent (``NAK_SENT``,
``REPLAY_NAK``) shows there with its last chunk, so a flit cut short by a
retrain or a down is not counted. A clearing write in the cycle in which
an event is counted leaves the counter at 1, so no event is lost.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Counts
   * - 0x100
     - ``CRC_ERRORS``
     - received slots whose flit failed (CRC or reserved kind)
   * - 0x104
     - ``NAK_SENT``
     - link flits sent with a NAK
   * - 0x108
     - ``NAK_RECEIVED``
     - good link flits received with a NAK
   * - 0x10C
     - ``REPLAY_NAK``
     - flits replayed because of a NAK
   * - 0x110
     - ``REPLAY_TIMER``
     - timer replays
   * - 0x114
     - ``RETRAIN_LANE``
     - retrains for lane loss
   * - 0x118
     - ``RETRAIN_ERROR``
     - retrains for the error rate
   * - 0x11C
     - ``RETRAIN_REPLAY``
     - retrains for the replay limit
   * - 0x120
     - ``RETRAIN_FIRMWARE``
     - retrains requested by firmware
   * - 0x124
     - ``RETRAIN_PARTNER``
     - retrains started by the partner
   * - 0x128
     - ``DOWN_LANES``
     - downs for lanes lost
   * - 0x12C
     - ``DOWN_TRAIN_FAILED``
     - downs for a failed training
   * - 0x130
     - ``DOWN_RETRAIN_LIMIT``
     - downs for the retrain limit
   * - 0x134
     - ``DOWN_NOT_READY``
     - downs for the router not ready
   * - 0x138
     - ``DOWN_FIRMWARE``
     - downs for ``CTRL.ENABLE`` cleared
   * - 0x13C
     - ``DOWN_PARTNER``
     - downs started by the partner
   * - 0x140
     - ``WIDTH_CHANGES``
     - width changes after a retrain
   * - 0x144
     - ``FLITS_SENT``
     - router flits taken from the router
   * - 0x148
     - ``FLITS_RECEIVED``
     - router flits passed to the router

Enable and reset
----------------

After reset ``CTRL.ENABLE`` is 0 and the block is Disabled. Firmware sets the
settings, then ``ENABLE``, at both ends. The link trains once both ends are
enabled and both routers are ready.

While ``rst_ni`` is low the block drives every lane's valid low, ``link_up_o``
low, no flit, no credit pulse and PREADY low. An APB access whose setup phase
is in the first cycle after reset completes normally. A reset of one end
alone sends nothing, so the partner sees every lane lose its valid and goes
Down (lanes lost) if the link was up. The reset end's router sees
``link_up_o`` low from the first cycle of the reset. The link trains again once the
reset end is enabled. If the partner's first training times out before that,
it goes Down (training failed) and tries again after its back-off.

Coinciding events
-----------------

.. list-table::
   :header-rows: 1

   * - Events
     - Outcome
   * - A NAK for a flit that the same link flit acknowledges
     - the ack is applied first, nothing below it is replayed, the NAK still
       counts in ``NAK_RECEIVED``
   * - A timer replay and a NAK mark the same flit
     - one replay when the NAK reaches the transmitter no later than the
       cycle in which the timer's replay is loaded into the flit register (five
       cycles before its first chunk is on the lanes at x4), counted in
       ``REPLAY_TIMER`` at the expiry and in ``REPLAY_NAK`` when sent. A NAK
       that arrives after that load marks the flit again, and it is sent a
       second time, counted in ``REPLAY_NAK``.
       ``REPLAY_TIMER`` counts expiries, so an expiry whose flit is freed
       before it is sent counts without a replay
   * - A retrain during a replay
     - replays stop with the link flits. On entry to Active the marks are
       cleared and the transmitter resends in order from the partner's
       expected number. Those resends are not counted as replays.
   * - A lane lost during a first training
     - in the test phase the lane fails or never opens its window. In the
       config phase, a lane of the own mask sends the link back to the test
       phase. Loss of valid alone is ignored.
   * - A lane lost during a retrain
     - as in a first training. With no lane left that has both valid and
       ``phy_lane_ok_i`` high, Down (lanes lost).
   * - A down cause during a retrain
     - Down with that cause. ``link_up_o`` falls and held flits not yet
       passed to the router are lost. The retrain stays counted.
   * - Two retrain causes in one cycle
     - the first in the order of the retrain causes is counted and recorded
   * - A retrain cause and a down cause in one cycle
     - as in the order given under Down causes
   * - Two down causes in one cycle
     - the first in the order given under Down causes is counted and recorded
   * - A retrain cause beyond the retrain limit
     - Down (retrain limit), no retrain counted
   * - ``CTRL.RETRAIN`` written outside Active
     - ignored, not remembered
   * - Both ends start a retrain in the same cycle
     - both retrain, each sees the other's test sets with ``retrain`` = 1
   * - A clearing write in the cycle a counter counts
     - the counter reads 1 afterwards
   * - A W1C write in the cycle an interrupt bit is set
     - the bit stays set
   * - ``CTRL.ENABLE`` cleared in Down
     - the down sets finish, then Disabled
   * - An ack beyond ``tx_send`` after a retrain
     - the flits below it are freed and ``tx_send`` moves up to it
   * - An ack outside [tx_ack, tx_next]
     - cannot occur; ignored, the rest of the flit is used

Targets
-------

These are the specification's figures. ``make perf-link`` measures them on the
link testbench, with a PHY latency P of 1 to 3 cycles.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Rate at x4, no error
     - one router flit per cycle in each direction
   * - Rate at x2 and x1
     - one router flit per 2 and per 4 cycles
   * - Latency, router pins to router pins, no error
     - 3 + P cycles at x4, 4 + P at x2, 6 + P at x1
   * - One corrupted data flit
     - reaches the router at most 2(3 + P) + 4 cycles later than without the
       error
   * - One link flit in 1,000 corrupted at random, saturated adaptive stream
       from a router-like source with 16, 10 and 1 credits
     - at least 0.95 of the rate without errors
   * - A lane dies under traffic
     - ``link_up_o`` stays high, nothing lost, duplicated or reordered,
       traffic resumes at the lower width within ``TEST_TIME`` + 128 cycles
   * - A cable dies, or one direction of it (valid and ``phy_lane_ok_i``
       low on its lanes)
     - ``link_up_o`` low at both ends within 64 cycles, skew at most 8 cycles
   * - Both ends enabled to ``link_up_o``
     - within ``TEST_TIME`` + 128 cycles of the later enable, skew at most 8
       cycles
   * - Clock
     - 533 MHz at the ASAP7 slow corner

A dead lane, silent or loud, is decided no later than the cycle in which the
first working lane passes, so the lane-death figure holds with the default
settings. A cable whose lanes die silently, with valid high and garbage on them, is found
by the error rate and goes down only at the end of the retrain's test phase,
so it is outside the 64-cycle figure.
