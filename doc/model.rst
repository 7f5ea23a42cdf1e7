Commit protocol models
======================

The freshness of a secured PDU is decided at commit, but its MAC is
computed earlier, against a predicted freshness reference. Two Murphi
models in ``model/`` check that this speculation never changes an outcome.
They are explored exhaustively by Rumur (``make model``), which is not part
of ``make ci``.

Protocol as modeled
-------------------

When a PDU's data has arrived, the reference service predicts its
reference: the candidate of the youngest older uncommitted PDU of the same
route in the reorder queue, or the committed freshness when there is none.
A PDU whose candidate exceeds its own reference by more than the window is
never used as a reference. The MAC engine computes the tag over the
candidate, which is the smallest value above the reference whose low ``F``
bits equal the received bits.

At commit, with committed freshness ``L`` and candidate ``V``, the MAC
result stands if ``V - 2^F <= L < V`` (``L = V - 1`` when ``F = 0``). If it
does not, the PDU stays at the head of its queue, its candidate is computed
again from ``L`` (a replay), and it commits when the new MAC result is in.
When a PDU fails its MAC, the younger uncommitted PDUs of its route that
were predicted through it, directly or through each other, are predicted
again at once.

The checks at commit are taken in this order, and the first that fails
gives the reason:

#. ingress reason (frame error)
#. route generation (route replaced)
#. cost above the burst, before the state is read (rate)
#. token bucket ``S <= t + tau - c``, with a stored time beyond ``t + tau``
   taken as ``t`` (rate)
#. the MAC result stands, otherwise replay
#. ``V - L <= window`` (freshness)
#. MAC

An accepted PDU writes ``L = V`` and ``S = max(S, t) + c``. A rejected PDU
writes nothing.

The interface specification makes the rate check the last one at commit.
The models take it before the secured checks. Only the reason of a PDU that
fails both differs, because neither order writes any state for a rejected
PDU.

Message model
-------------

``model/commit_msg.m`` follows one ingress channel message by message. The
ingress sends frames of one or two PDUs: a key for each PDU, a PDU message
for each (keys may run ahead of PDU messages), and one end message that
closes the frame with a good or bad status. The key takes the lookup
result, with the route generation held in the table at that moment. Every
message is checked against the state of the receiving side, and one that
is not expected there (a PDU message with no entry waiting, an end message
before the PDU message of an entry, a key into an occupied entry) is an
error. The MAC engine answers before an entry can commit.

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - PDUs in a run
     - 3
   * - reorder queue
     - 3 entries
   * - routes
     - 2: route 0 sends 2 freshness bits, route 1 none
   * - window
     - 2
   * - time stamps
     - 0 and 1, a step forward or back between frames
   * - rate
     - ``tau`` = 1, cost 1, or 2 for a PDU above the burst
   * - route replacement
     - one state init of either route at any point between commits, to
       the sender's freshness with ``S = 0``, or back to freshness 0 with
       ``S`` = 3; the table entry takes the new generation later

Each PDU is one of six kinds: the sender's next freshness value, a value
skipped, a value far ahead (beyond the window), the next value with a
damaged MAC, the next value at a cost above the burst, and the last value
sent again.

Pipeline model
--------------

``model/commit_pipe.m`` steps one channel cycle by cycle. A PDU arrives
complete (key, data and end in one cycle), so the message order is left to
the message model, and rate enforcement is left out.

.. list-table::
   :header-rows: 1

   * - block
     - behavior
   * - reorder queue
     - 3 entries, 3 PDUs in a run, kinds as in the message model with a
       frame error in place of the cost above the burst
   * - reference service
     - one prediction a cycle, oldest first; it reads the committed
       freshness from the state memory as it was before the write of that
       cycle
   * - MAC engine
     - pipelined, 2 cycles, one request a cycle; a replay goes ahead of a
       prediction; every result carries a one-bit tag of its request and
       is dropped unless it matches the entry's current tag
   * - issue
     - in queue order, one operation a cycle, a waiting state init first;
       an entry issues when its MAC result is in
   * - state pipeline
     - read, modify (commit check), write; the read stage takes the value
       of an operation in modify or write by forwarding, and the memory
       returns the old value when read and written in one cycle
   * - replay
     - decided in the modify stage; the commit in the read stage behind it
       is cancelled and issues again after the head
   * - route replacement
     - one state init through the same pipeline, the table entry written
       in the cycle after the init is written

An entry counts as uncommitted, and so as a reference for younger PDUs,
until its commit check has passed. Every stage works from the registers as
they were at the start of the cycle, so the model holds no bypass besides
the forwarding of the state pipeline.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - outcome equals the sequential definition
     - at every commit, against a reference that keeps its own route state
       and computes the candidate by search instead of by splicing bits
   * - accepted freshness of a route strictly increases
     - against the last accepted value since the last init of the route
   * - a rejected PDU changes no state
     - the written value equals the value read (pipeline model), and the
       committed state equals the reference after every rule (message
       model)
   * - every PDU gets exactly one outcome
     - a second outcome is an error, and at the end every PDU has one
   * - no deadlock
     - message model: a state with work left and no rule enabled; pipeline
       model: the head retires within 12 cycles (the longest wait seen is
       11); message model: a replay settles unless an init intervenes

Results
-------

Both models pass every property.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time on 8 threads
     - time on 2 threads
   * - ``commit_msg``
     - 7,841,881
     - 19,989,476
     - 47 s
     - 66 s
   * - ``commit_pipe``
     - 3,210,408
     - 5,293,104
     - 13 s
     - 39 s

To show that the properties can fail, each fault below was put into a copy
of a model and the copy checked.

.. list-table::
   :header-rows: 1

   * - fault
     - model
     - found as
   * - no forwarding from the write stage
     - pipeline
     - outcome differs from the sequential definition
   * - no forwarding from the copy behind the write stage
     - pipeline
     - outcome differs from the sequential definition
   * - no cancel of the commit behind a replay
     - pipeline
     - commit of an entry that is not the head
   * - MAC result tags ignored
     - pipeline
     - MAC result for an older candidate
   * - stand check ``L <= V`` instead of ``L < V``
     - both
     - outcome differs from the sequential definition
   * - watchdog of 7 cycles
     - pipeline
     - the head does not retire
   * - splice with ``<`` instead of ``<=``
     - message
     - replay does not settle
   * - no idle rule after a backward time step
     - message
     - outcome differs from the sequential definition
   * - window check off by one
     - message
     - outcome differs from the sequential definition
   * - commit never enabled for the last entry
     - message
     - deadlock

Two changes are harmless, as expected: without the early prediction after a
failed MAC the younger PDUs replay instead, and without the tag toggle on a
replay no stale result exists, because a replaying entry has no MAC
request in flight.

Counterexample to "certain to fail"
-----------------------------------

The interface specification states that a PDU whose candidate exceeds its
predicted reference by more than the window is certain to fail. This holds
only when the prediction is right. Adding that claim to the message model
as an assertion gives this case (route 0, two freshness bits, window 2,
committed freshness 0):

.. list-table::
   :header-rows: 1

   * - step
     - event
   * - 1
     - a frame with PDU ``a`` (route 1) and PDU ``b`` (route 0, freshness
       2) arrives and ends with an RX error
   * - 2
     - PDU ``c`` (route 0, freshness 2 sent again) arrives in a good frame
   * - 3
     - ``b`` is predicted from 0, candidate 2; ``c`` is predicted through
       ``b``, reference 2, candidate 6, which exceeds its reference by 4
   * - 4
     - ``a`` and ``b`` are dropped for the RX error; ``c`` replays from 0,
       candidate 2, and its MAC verifies

Expected by the sentence: ``c`` fails. Seen, and required by the sequential
definition: ``c`` is accepted with freshness 2. The rule is sound as a
choice of reference, which is all the models use it for, but a PDU marked
this way must still go through the commit check. A design that dropped it
early would lose ``c``.

Left out
--------

- More than one channel, more than 3 PDUs in flight, queues deeper than 3,
  and 64-bit values: values are small and are moved down by whole
  multiples of ``2^F`` in the message model, which keeps every relation
  the protocol uses.
- The AES pipeline itself: a MAC result is true exactly when the tag is
  undamaged and the candidate equals the sender's value.
- Generation wrap after 16 inits with a PDU of the old generation still in
  flight.
- Commands other than the state init, the minimum-interval rate mode, and
  rate enforcement in the pipeline model.
- Fairness between channels and the round-robin commit.
