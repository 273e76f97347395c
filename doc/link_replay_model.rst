Link replay model
=================

The link layer protects every link flit with a CRC and drops a flit that fails
it, so the replay protocol is what turns a lossy lane bundle into the lossless
network port that the router expects. Two Murphi models in ``model/`` check it
before the RTL is written. The replay model (``link_replay.m``) follows the
sequence numbers, acknowledgments, NAKs, replay timer, retrain resume, link
drops and router credits at message level. The config model
(``link_config.m``) follows the flag handshake of the config phase cycle by
cycle. The rules at the end of this document are the ones the RTL must follow
for the results to hold.

The replay model
----------------

End A sends router flits to end B. B sends no data, only idle link flits that
carry its ack, its pending NAK and its credit running count. The ack and NAK
fields of a data flit are built and used exactly like those of an idle flit,
so the second data direction would only repeat the first one and is left out.

Each direction is a FIFO of link flits. Any flit at the head of a FIFO can be
lost, which stands for a flit that failed its CRC. A flit that reaches an end
outside Active is dropped there. The ends follow the receive and transmit rules
of the link design as written, with these abstractions.

* The router on A's side sends a flit whenever it holds a credit and
  ``link_up`` is high. Its credits start at zero at every rise and come only
  from the pulses that A's link layer pays.
* The router on B's side holds every flit it is passed until it frees the
  slot, which it may do at any time. A slot freed while ``link_up`` is high is
  a credit pulse into B's running count. At every rise the router advertises
  all its free slots at once, as the router's interface specification
  describes under "Credits and link state".
* Credit pulses that A's receiver owes are paid at once. The three credit
  lanes are one lane of ``Credits`` slots with a running count modulo
  ``Credits + 1``, which is as tight as the control lane (1 credit, modulo 2).
* The replay timer expires at any time while something is unacknowledged, and
  the NAK repeat fires at any time while ``rx_expect != rx_top``. The
  replay limit starts a retrain of A.
* An end in Active can start a retrain at any time, which covers every retrain
  cause. An end reaches the config phase of a training or retrain once the
  partner is in the same kind of training and every link flit the partner sent
  before has arrived or been lost, because the training sets follow them on the
  lanes. It enters Active once both ends are in the config phase. A records
  B's ``rx_expect`` when it reaches its config phase and resumes from that
  value when it enters Active.
* A drop or a reset of one end (one fault per run at most) applies
  ``link_reset`` to that end. The partner follows when it sees down sets, test
  sets with the retrain bit clear, or no valid lane. A partner that is still
  training goes back to its test phase, so the flag it took from our old
  config sets is not carried into the new training. The retrain limit is a
  drop of this kind.

Delivery is checked per link-up. Each end restarts its router flit count at
zero with ``link_reset``, so the flits lost in a drop are no longer expected
and every flit after the new rise must arrive in order.

The model checks these properties.

* Router B gets every flit exactly once and in order within a link-up, and its
  input buffer never overflows.
* A never sends a replay buffer entry that was freed, never writes a slot that
  still holds an unacknowledged entry, and never has more than ``Credits``
  entries outstanding (the window bound).
* ``tx_ack``, ``tx_send`` and ``tx_next`` stay in window order, and so do
  ``rx_deliver``, ``rx_expect`` and ``rx_top``. An ack outside
  ``[tx_ack, tx_next]`` and a resume from an expect outside that range are
  errors, because neither can happen within a link-up.
* Router A never holds more than ``Credits`` credits, so no credit is paid
  twice.
* No state is stuck, and from every state the link can reach Active at both
  ends with every flit acknowledged and every credit back at router A (a
  liveness property). Lost flits are a choice of the model, so this says that
  the protocol always has a way forward, not that it gets there under any
  loss.

The config model
----------------

The config model starts both ends in the test phase. Each end leaves it in
any cycle, so the partner can join many cycles later, as in a retrain that one
end starts alone. Every cycle each end puts one word on its lanes: a test set,
a config set, a flagged config set or a link flit. A word reaches the partner
``Latency`` cycles later and can be lost within a budget of lost sets. An end
sets its flag on the first good config set of its config phase, and enters
Active once it has seen the partner's flag and has sent ``FlagCount`` flagged
sets. The model checks that an end in Active has a flagged set that reached
the partner or is still on its way, that both ends can always reach Active
(liveness), and that the second end enters Active at most ``SkewLimit`` cycles
after the first.

It leaves out the test phase rules, the retrain bit, router ready and the
training timeout. The first three do not change the order of flagged sets,
and the last is what the liveness property stands in for: an end that cannot
reach Active would wait for the timeout.

Sizes and what the runs leave out
---------------------------------

The window follows from the credits, as in the RTL, where 27 credits bound a
window of 32 in a sequence space of 64. The replay model runs at two sizes.

.. list-table::
   :header-rows: 1

   * - Size
     - Window (credits)
     - Sequence space
     - Buffer slots
     - Duplicate test
   * - w2
     - 2
     - 4
     - 2
     - ``d >= 2``
   * - w3
     - 3
     - 8
     - 4
     - ``d >= 4``

The w2 size is tighter than the RTL, because its window fills the whole half
of the sequence space. The w3 size leaves a margin, like the RTL. NAKs carry
at most one number in both sizes, so at w3 a gap of two is NAKed in two steps,
which stands for the RTL's limit of 16 in a window of 27. The replay limit is
one timer replay.

Runs that finish in five minutes keep one link flit in flight per direction,
except ``replay_w2_pipelined``, which has two in flight from A to B. Two in
flight in both directions, even without a drop, reached 21 million states
without a fault and did not finish. The liveness pass is run only at w2 with one flit in flight, the
other runs check safety and stuck states. The w3 run has no drop or reset,
because with one it passed 21 million states without finishing. Drops and
resets are therefore checked at w2 only.

Widths, lanes and chunk order are left out, since a flit is either received
whole or lost. The router's link hold and settle times are left out, because
the lanes already deliver training sets behind every older link flit, so no
flit from before a drop reaches the receiver after the new rise.

Decisions for the specification
-------------------------------

Writing the models forced these decisions. The specification must state each
of them.

1. An ack within ``[tx_ack, tx_next]`` is always taken. It frees everything
   below it, and if it is beyond ``tx_send``, ``tx_send`` moves up to it and
   the marks below it are cleared. This replaces "within
   ``[tx_ack, tx_send]``", which the model broke (first counterexample below).
   An ack outside ``[tx_ack, tx_next]`` cannot occur within a link-up and can
   be asserted.
2. ``rx_expect`` advances over present slots only while ``rx_expect !=
   rx_top``. Without the bound the advance never stops at w2 once every hold
   slot is present. In the RTL 27 credits always leave a hold slot free, but
   the bound keeps the rule correct without that margin.
3. The credit running count of a lane counts modulo at least one more than
   the lane's credits.
4. A new NAK request replaces a pending one that has not been sent yet. The
   NAK repeat covers the one that was dropped.
5. The replay timer and its count run only in Active. A resume clears the
   marks, the timer and the count.
6. The partner's expect used at a resume comes from the latest config set of
   the current config phase. It may be lower than the partner's
   ``rx_expect`` when the resume happens, if the partner took flits in Active
   before this retrain reached it, and the resume must accept it (decision 1
   then brings ``tx_send`` up). It is never higher.
7. The receiver keeps passing held flits to the router during a retrain, and
   the credits that the router frees meanwhile are counted and sent after the
   resume.
8. An end in training whose partner drops, resets or starts its test phase
   again clears its flag and returns to its test phase, so the flag of an
   earlier training never lets it into Active.
9. ``FLAG_COUNT`` flagged sets lost in a row leave the partner waiting for
   ``TRAIN_TIMEOUT``, so the handshake tolerates ``FLAG_COUNT - 1`` lost
   sets. With ``FLAG_COUNT`` at least twice the set latency, the second end
   enters Active at most one set latency plus one cycle per lost flagged set
   after the first (config model, table below).

Counterexamples
---------------

Each case is kept as a directed test for the link testbench in
``dv/tests/cases/link_counterexamples.txt``. The second one reproduces a fault
that the design had already fixed, and was run to show that the config model
catches it.

.. list-table::
   :header-rows: 1

   * - Case
     - Failing case
     - Fix
   * - ``link_ack_beyond_send`` (replay model)
     - Flit 0 is lost and B holds flit 1. After a retrain A resumes from 0
       and sends 0 again, and B acks 2 while ``tx_send`` is 1. A ignores the
       ack but pays the two credits in the same flit, so router A sends flit 2
       into the slot that still holds flit 0. In the RTL the buffer grows past
       27 entries by as many flits as B held.
     - Decision 1.
   * - ``link_flag_lost`` (config model)
     - With an end entering Active on the partner's flag alone, it enters after
       sending one flagged set. When that set is lost the partner never sees
       the flag and waits for its training timeout.
     - Active only after ``FLAG_COUNT`` own flagged sets.

We also ran two variants by hand to show that the replay model catches known
faults. With three credits in a sequence space of four, A overwrites an
unacknowledged slot within a few steps. With the numbers kept across a drop
and only the buffers emptied (the fault that made every link-up restart them
at zero), B's first ack after the new rise names a flit that A no longer has,
and the model stops on an ack outside ``[tx_ack, tx_next]``.

Results
-------

.. list-table:: Runs of ``make model-link`` (part of ``make model``) on an eight-core machine shared with other jobs, two verifier threads each
   :header-rows: 1

   * - Run
     - Size
     - States
     - Time
   * - link_replay_w2
     - w2, one drop or reset, one flit in flight each way, liveness
     - 4,298,418
     - 77 s
   * - link_replay_w2_pipelined
     - w2, one drop or reset, two flits in flight from A, no liveness
     - 4,298,418P
     - 77 sP
   * - link_replay_w3
     - w3, no drop, one flit in flight each way, no liveness
     - 13,575,522
     - 162 s
   * - link_config_l1_n2
     - latency 1, ``FlagCount`` 2, one lost set, skew at most 1 cycle
     - 48
     - under 1 s
   * - link_config_l2_n4
     - latency 2, ``FlagCount`` 4, two lost sets, skew at most 1 cycle
     - 179
     - under 1 s
   * - link_config_l2_n6
     - latency 2, ``FlagCount`` 6, one lost set, skew at most 3 cycles
     - 146
     - under 1 s
   * - link_config_l3_n8
     - latency 3, ``FlagCount`` 8, one lost set, skew at most 4 cycles
     - 250
     - under 1 s

``make model-link`` took 7 min 21 s, of which generating and compiling the
verifiers took about 20 s. The w3 run has taken between 162 s and 207 s on
this machine, so it is the first to cut down if the machine gets busier.
With ``FlagCount`` at twice the set latency the two ends enter Active one or
two cycles apart, and with a larger ``FlagCount`` at most the set latency
plus one cycle per lost set apart, as the skew limits above show. Each limit
is the smallest that passes.
