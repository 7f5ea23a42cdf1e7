Design review
=============

The architecture and its later changes were reviewed by reviewers who had
only the requirements and the plan. Each row is a fault they showed with a concrete
case, the fix now in the design or the reason for none, and the test or run
that covers it. Severity A is data corruption or a hang, B a wrong outcome
or a missed target, C performance only. A row whose test is marked planned
has its rule in the specification and its test in the test plan, and that
test has not been run yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 35 5 35 25

   * - failing case
     - sev
     - fix
     - covered by
   * - A multicast frame to two Ethernet ports is dropped at one port's full
       queue. Freeing its cells corrupts the other copy, and keeping them
       leaks cells. Ignored CAN bits of an Ethernet frame leak the same way.
     - A
     - The reference count is written at commit from the masked destination
       set, and each destination decrements it exactly once, sent or
       dropped. Drops at commit free at once. Assertions catch underflow
       and double free.
     - top ``test_multicast_into_full_queue``; egress unit
       ``test_overload_multicast`` and ``test_overload_skewed``; buffer unit
       ``test_commit_burst_decrements``
   * - Fixed delay counted from the start stamp has already passed for a
       long CAN FD frame or a 1,500-byte frame on the shortest class.
     - B
     - Two stamps per frame. The due time uses the end stamp, and the
       shortest delay (300 cycles) exceeds the decision bound.
     - release unit ``test_random_delays``; top ``test_fixed_delay_release``
   * - Waiting for each older commit serializes a segmented transfer of 20
       secured PDUs behind its frame's end and overflows the reorder queue.
     - B
     - Speculative freshness reference with a commit-time check and replay.
     - protocol pipeline model (``make model``); order and state unit
       ``test_mac_same_route_frame``; top
       ``test_mac_stream.test_tunnel_line_rate`` and
       ``test_mac.test_back_to_back_after_bad_mac``
   * - A UDP tunnel frame packed to 1,500 bytes of tunnel payload exceeds
       the MTU.
     - B
     - The 1,500-byte limit applies to the Ethernet payload.
     - top ``test_tunnels`` (loop-back of every packed frame); egress unit
       ``test_pack_limits``
   * - Moving a secured route between ways with a state reset lets a replay
       through.
     - A
     - The action holds a software-chosen state index. A move rewrites only
       the entry, and only a new route runs a state init.
     - top ``test_route_moves_under_traffic``; order and state unit
       ``test_generation_wrap``; the freshness part is planned
   * - Four tunnel PDUs multicast to four full CAN queues make five drops
       in one cycle and count a PDU both accepted and dropped.
     - B
     - The commit is the only outcome. A full queue is a transmit drop of
       that destination, counted per egress.
     - top ``test_multicast_into_full_queue``; egress unit
       ``test_overload_multicast``
   * - The time base steps back 10 ms while a PDU is in flight, stalling a
       release FIFO and an open tunnel frame.
     - A
     - A step epoch travels with each stamp. Held frames are released at a
       step, older-epoch arrivals are released at once, packers close at a
       step, and a stored rate time beyond the burst is treated as idle.
     - top ``test_time_steps``; release unit ``test_random_delays``; egress
       unit ``test_time_step``; order and state unit
       ``test_rate_idle_after_step_back``
   * - A counter snapshot in a commit burst counts an update in two
       snapshots.
     - B
     - Forwarding matches on the counter bank as well as the route.
     - planned: snapshot test (counter banks not built)
   * - 32 PDUs of one tunnel frame share one due time, and releasing one
       head per FIFO per cycle makes later ones 30 to 60 cycles late.
     - B
     - Heads move ahead of their due time into per-egress release stages.
     - release unit ``test_bursts``
   * - 27-byte PDUs held 20 us on four ports need more than 2,048 cells of
       64 bytes.
     - B
     - Cells are 32 bytes, 4,096 of them. The thin margin is to be
       measured.
     - planned: occupancy measurement under the throughput test
   * - Sixteen secured 64-byte CAN PDUs ending together need about 400
       cycles of the CAN slot against 160.
     - B
     - No fix within the fixed calendar. The specification states the
       limit, and latency is measured with independent bus phases.
     - planned: latency measurement (MAC unit not yet in the top)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 5 35 25

   * - failing case
     - sev
     - fix
     - covered by
   * - One duplicate secured PDU gets a far candidate. Every younger PDU of
       the route is predicted through it and replays one at a time at the
       queue head, which is slower than the arrival rate, so the port
       starts dropping good traffic.
     - B
     - A candidate that already fails its window is never used as a
       prediction, and a MAC failure re-predicts the younger PDUs of its
       route at once.
     - protocol pipeline model (``make model``); top
       ``test_mac_stream.test_duplicate_in_stream``
   * - Two ways of 2,048 one-entry rows cannot hold 4,096 routes, since two
       hash choices with one entry per row fill to about half.
     - B
     - Two entries per row in each way (8,192 slots), read together.
     - lookup unit ``test_full_table`` (4,096 random keys)
   * - A PDU larger than the token-bucket burst passes, and the next one
       finds the stored time beyond the burst and resets the policer.
     - B
     - A PDU whose cost exceeds the burst is rejected.
     - order and state unit ``test_rate_over_burst`` and
       ``test_rate_boundary``; top ``test_rate_enforcement``
   * - A reset in mid-frame turns a received frame's tail into a new frame,
       and joins two frames on transmit.
     - A
     - After reset each receive port discards beats through the first last
       beat, and each transmit port first sends one errored last beat.
     - top ``test_reset_in_traffic``; egress units ``test_reset_beat``
   * - The PDUs of one tunnel frame block each other in one release FIFO,
       so a PDU for an idle bus is late.
     - B
     - Entries move to per-egress release FIFOs ahead of time in due order,
       with a look-ahead longer than any group due together.
     - release unit ``test_bursts``

Found by the protocol model and at integration
----------------------------------------------

These faults were shown by the protocol models and by top-level tests after
the reviews. The architecture changes they caused are recorded here as the
review rows are.

.. list-table::
   :header-rows: 1
   :widths: 35 5 35 25

   * - failing case
     - sev
     - fix
     - covered by
   * - A frame with an RX error carries PDU ``b`` of a route, and a good
       frame then repeats ``b``'s freshness in PDU ``c``. ``c`` is predicted
       through ``b`` with a candidate beyond the window, but ``b`` is
       rejected, and the sequential definition accepts ``c``. Dropping such
       a PDU early would lose it.
     - B
     - A far candidate is only excluded from predictions. It always goes
       through the commit check and replays.
     - protocol pipeline model (``make model``)
   * - A PDU multicast to many full egress queues makes up to 20 reference
       decrements in one cycle against one per cycle at the buffer, so
       the drop queues overflow and cells leak.
     - A
     - A decrement carries a count, and the egress merges every pending
       decrement of the winning handle, serving requesters that fell behind
       first.
     - egress unit ``test_overload_multicast`` and ``test_overload_skewed``
   * - During a burst of 128 commits the buffer's count writes take its
       read-modify-write every cycle, no decrement is taken, and a full CAN
       queue's drop queue overflows.
     - A
     - Set counts and decrement sums live in separate RAMs, so both proceed
       in every cycle.
     - buffer unit ``test_commit_burst_decrements``; top ``test_tunnels``
   * - Tunnel frames multicast to many full CAN queues reach them at
       different times, so the heads of the drop queues name different
       handles. The merge serves one handle per cycle, a 128-entry drop
       queue overflows, and stale handles are decremented.
     - A
     - Decrements wait in a table of one bit per handle and destination,
       which a destination can never set twice. A drain sends one handle's
       bits per cycle as one count, so no queue of decrements is left to
       overflow.
     - egress unit ``test_overload_staggered``; top ``test_tunnels`` at
       seeds 6, 9, 12, 15, 17 and 18

Release calendar rework
-----------------------

The release calendar was rebuilt around four source groups, and the new
design was reviewed once more by a reviewer who had only the requirements
and the design note. The first three rows are the faults of the earlier
calendar that caused the rework, the last three those of the review.

.. list-table::
   :header-rows: 1
   :widths: 35 5 35 25

   * - failing case
     - sev
     - fix
     - covered by
   * - A class-1 frame is moved 280 ns after its end. A class-0 tunnel PDU
       ending 50 ns later is decided 300 ns after that, lands behind the
       class-1 entry at the same CAN egress and leaves 30 cycles late.
     - B
     - The mover takes no entry more than 128 ns before it is due, and the
       specification requires a decision 150 ns before the due time, which
       the 192-cycle decision bound leaves for the shortest delay.
     - release unit ``test_late_decision``; top
       ``test_release_cases.test_window_against_decision``
   * - Four ports end 32-PDU tunnel frames together on class-0 routes, 8
       per CAN bus, and the mover's one new due time every 8 cycles
       releases the later ones late.
     - B
     - One mover per source group, each moving one entry per cycle, and a
       release FIFO per egress and group chosen by due key.
     - release unit ``test_burst_due_together``; top
       ``test_release_cases.test_burst_release``
   * - Frames held at a time step leave one every six cycles.
     - B
     - Each group drains its older-epoch entries at one per cycle, and a
       new-epoch entry due within 48 ns goes first.
     - release unit ``test_step_flush``; top ``test_time_step``
   * - The mover takes the only entry of a FIFO while an arrival for that
       FIFO becomes its head, and a head load from the moved entry's stale
       link then overwrites the arrival, losing it and freeing an entry
       twice.
     - A
     - No fix needed: the mover reads a link only while the FIFO holds at
       least two entries, so no head is loaded from a tail's link. The
       checkers now assert that every head names an entry in use.
     - release unit ``test_take_recycled``
   * - A thousand held entries due at one CAN bus occupy its egress for
       about 1,000 cycles while 257 immediate outcomes for that bus arrive,
       and the 256-entry hold queue overflows.
     - A
     - At 254 waiting entries the hold queue takes the egress ahead of the
       held heads, so it never overflows. Held entries at that egress are
       then late, and the specification states the limit.
     - release unit ``test_hold_full``
   * - Three 32-PDU frames of one port on three classes fall due together,
       and one mover per group moves the third frame 23 cycles late.
     - B
     - No redesign. The specification limits a source group to about 60
       entries due within 128 ns, and each entry beyond it is about one
       cycle late.
     - release unit ``test_one_source_due_together`` (measured and
       checked against the stated limit)

Re-prediction after a rejection
-------------------------------

A top-level test with every feature at once found tunnel PDUs decided up to
979 cycles after their frame when rejected secured PDUs of a route were
followed by more PDUs of that route. The commit then stopped marking the
younger PDUs of a route for a new prediction at every drop, and marks them
only at a replay. The change was reviewed by a reviewer who had only the
requirements and the design documents. The first row is the fault that
caused the change, the others those of the review. No wrong outcome was
found.

.. list-table::
   :header-rows: 1
   :widths: 35 5 35 25

   * - failing case
     - sev
     - fix
     - covered by
   * - A route with received freshness bits loses a PDU to a bad MAC. Each
       younger PDU of the route is requested again, although its result
       stands against the unchanged committed value, and every rejection of
       the route costs a MAC round.
     - B
     - A drop marks no younger PDU. The commit check replays any PDU whose
       result does not stand, and a replay marks the younger PDUs of its
       state index.
     - order and state unit ``test_mac_rejection_chain`` (request counts);
       top ``test_mixed`` (measured, still fails the bound)
   * - Two secured routes of different channels share a state index. A
       replaying PDU of one channel does not stand again each time the
       other channel commits a PDU of that index during its replay, so it
       can hold its channel for as long as that traffic lasts.
     - A
     - No hardware fix. The interface specification forbids sharing a
       secured state index across ingress channels.
     - not tested (a rule for software)
   * - With ``F = 0`` a rejection makes the younger PDUs of the route be
       requested again one after another, about 25 cycles apart, because
       each waits for the candidate of the one before. A frame of 20 PDUs
       whose first one fails is decided 545 cycles after its end.
     - B
     - No fix. The specification names the case in which the tunnel bound is
       not met.
     - top ``test_reject_chain`` (fails, known issue)
   * - A successor in a later frame keeps its stale result until that frame
       has ended and only then replays, where the earlier design recomputed
       it at the drop.
     - B
     - No fix. The Commit section of the architecture description states
       it.
     - not tested
   * - Forged PDUs of one route with ``F = 0`` cost one round each at the
       head of the channel, stall the port and fill its reorder queue, so
       unrelated keys are dropped as reorder queue full.
     - B
     - No fix.
     - top ``test_reject_chain_every_port`` (fails, known issue)
   * - A replay marks younger PDUs whose results would have stood, which
       costs them one request each.
     - C
     - No fix.
     - order and state unit ``test_mac_rejection_chain``
   * - A frame of many short secured PDUs of one route is requested at
       about one PDU per 23 cycles, so its last PDU misses 192 cycles with
       no rejection at all. Twenty good PDUs of 24 to 64 bytes, one route
       or twenty, are decided 207 to 256 cycles after the frame.
     - B
     - No fix. The specification names the case in which the tunnel bound is
       not met.
     - top ``test_reject_chain`` (control cases, fail, known issue)

Chained MAC requests
--------------------

Secured PDUs of one route were requested about 23 cycles apart, because each
request waited for the candidate of the route's previous PDU. At line rate
a port whose tunnel frames carried one route fell behind by about 6 cycles
per frame, and frames of 32 short PDUs of one route filled the reorder
queue. The order and state unit now searches in a pipeline and chains a
request to the older request of its route, whose candidate the MAC unit
passes on as the reference. The plan was reviewed by a reviewer who had
only the requirements and the design documents. The first row is the fault
that caused the change, the others those of the review.

.. list-table::
   :header-rows: 1
   :widths: 35 5 35 25

   * - failing case
     - sev
     - fix
     - covered by
   * - Every Ethernet port receives tunnel frames of four 24-byte secured
       PDUs of one route at 10 Gb/s. Decisions fall behind from 150 to 594
       cycles after 80 frames, and frames of 32 PDUs of one route lose good
       PDUs as reorder queue full.
     - B
     - Requests of one route are chained and leave back to back, and
       re-requests after a replay leave back to back too.
     - order and state unit ``test_mac_route_line_rate``; top
       ``test_secured_line_rate`` (both inputs)
   * - A chained request's source reads no cell (too short, key not
       loaded), so its lane could be released before the chained request
       looks it up, and the chained lane would wait forever.
     - A
     - No change needed. Such a lane is released at least six cycles
       after its candidate, the value it passes on stays until the lane is
       taken again, and a checker asserts that every chained request finds
       its source.
     - MAC unit ``test_chained_requests``
   * - A target given back while its committed-freshness read is in flight
       lets the next target take another route's value as its reference.
     - B
     - Reads leave only from the last stage, one per channel, and an
       answer is taken only by the target that sent it.
     - order and state unit checker; ``test_mac_route_line_rate``
   * - A replaying PDU keeps its old candidate, so re-requests are
       predicted from a stale value and replay one after another.
     - C
     - A replay clears the PDU's candidate.
     - top ``test_reject_chain`` (figures in the README)
   * - A re-request chains to a replay that has not been accepted yet, and
       the chained lane finds no source.
     - A
     - No change needed. Each channel has its own replay slot, which goes
       before its other requests, and a checker asserts that the source is
       open.
     - MAC unit checker, every top-level test
   * - A younger marked PDU is picked while an older one of its route still
       waits for its result, is given back and picked again, and holds up
       the fronts of the channel.
     - C
     - Only the oldest marked PDU is picked, once its result is in.
     - top ``test_reject_chain``
   * - A chained or re-requested PDU copies its key when its request is
       taken, which can be long before its first block, so a key load in
       between gives it the new key where the specification names the old
       one.
     - B
     - No fix. The interface specification's Keys section states which
       PDUs may be verified with either key.
     - not tested
   * - Targets without an older PDU of their route read the committed
       freshness one at a time, which adds cycles to a 64-byte secured CAN
       PDU behind short ones.
     - C
     - No fix. The worst 64-byte CAN decision measured is 158 cycles
       against 160.
     - top ``test_decision_latency_can``
   * - A front chains to an older marked PDU that is picked one or two
       cycles behind it, is taken first, and finds no source.
     - A
     - No change needed. The stale state enters the search at its first
       stage, so such a front is given back.
     - order and state unit checker; top ``test_reject_chain``
   * - A route is replaced with an initialization of the same state index,
       and PDUs of the new generation are predicted through PDUs of the old
       one, which are dropped as route replaced.
     - C
     - No fix. It costs one replay per route replacement under traffic.
     - not tested
   * - Found at integration: an ``F = 0`` route with runs of too-short and
       bad-MAC PDUs. With requests running ahead, every PDU is predicted
       through older PDUs that later fail, and each failure makes its
       successor replay at the head, so a mixed-traffic run decided its
       worst PDU 3,429 cycles after the frame.
     - B
     - A PDU whose MAC result fails is passed over by later predictions of
       its route, and with ``F = 0`` its younger PDUs are predicted again at
       once. Requests already in lanes still run to their results, so a run
       of failures still costs about one MAC round each.
     - order and state unit ``test_mac_failed_run``; top ``test_mixed`` and
       ``test_reject_chain`` (figures in the README, still fail the bound)
