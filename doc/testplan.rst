Top-level test plan
===================

The top-level tests drive ``cvy_top`` through its own ports only and compare
everything it sends, and every counter, with a transaction-level reference
model. The model follows the Cavy-GW interface specification and never the
RTL. Expected tunnel frames are checked against an independent dissector
built on scapy, and the row hashes against an independent CRC.

Testbench
---------

The harness ``tb_top`` instantiates ``cvy_top`` and drives ``time_ns`` and
``time_frac`` from a free-running time base that adds 1 ns and 43,691/65,536
ns every cycle. The clock is 600 MHz (period 1.667 ns). A test can load the
time base with a new value (``time_load`` and ``time_load_ns``) to model a
resynchronization. The ``time_step`` pulse then comes in the first cycle
that shows the new time. Everything else comes from the Python environment
in ``dv/top``.

.. list-table:: Environment
   :header-rows: 1

   * - part
     - drives or watches
     - behaviour
   * - Ethernet receive driver
     - ``ethp_rx_*``
     - one beat every three cycles, as a MAC delivers them, with a gap after
       each frame chosen by the test; it records ``time_ns`` in the cycles
       the first and the last beat were taken, and can place a first beat in
       the cycle that shows a chosen ``time_ns``
   * - AXI stream sinks
     - ``ethp_tx_*``
     - always ready, or ready by a random or bursty pattern
   * - CAN receive driver
     - ``can_rx_*``
     - one queue per bus, the header held for the whole frame, the beat held
       until ``can_rx_ready`` takes it; ``can_rx_stamp`` is chosen by the
       test and ``time_ns`` is recorded when the last beat is taken
   * - CAN transmit sink
     - ``can_tx_*``
     - per-bus ready pattern, header, beat count, DLC and zero fill checks,
       and the cycle of each frame's first beat
   * - APB master
     - ``apb_*``
     - every access compared with the model, ``pslverr`` included

Each transmit monitor checks the stream rules on its own: ``tkeep``
contiguous from byte 0, no frame below 60 bytes, ``tuser`` low on every frame
but the closing beat, and exactly one closing beat after each reset before
the first frame. The closing beat may complete a frame that the reset cut,
and must be a single beat otherwise.

Every test starts with a reset, waits for ``STATUS.INIT_DONE`` and then sends
one sacrificial frame on every Ethernet port and every CAN bus. These frames
are discarded by the block, and the test checks that none of them was
counted or forwarded.

During every reset the transmit sinks take nothing, as MACs and CAN
controllers held in the same reset, and every ``tready``, ``can_rx_ready``,
``tvalid`` and ``can_tx_valid`` must be low in every cycle. The one exception
is the first cycle of the power-on reset: ``rst_n`` falls 1 ps after time
zero, and an asynchronous reset behind a synchronizer that starts asserted
sees no edge in simulation, so a random start state stays visible until the
first clock edge.

Reference model
---------------

The model in ``dv/model`` keeps the register file, the three lookup tables,
the route state and the counters. For each received frame it forms the key
or keys, looks them up with the specified priority, and gives every frame or
PDU one outcome with its deliveries per egress: the rewritten Ethernet frame,
the CAN frame, or the PDU that a tunnel frame of that port must carry.

Commit checks are applied in this order: the ingress reason (RX error,
length, tunnel format), the route (no hit or an empty destination set), the
route generation, the MAC and the rate. A PDU whose action has a security
profile other than zero is dropped as MAC.

A frame is parsed when the test queues it and committed in the model when
its port has taken the last beat, with the stamps the specification defines:
the start stamp is ``time_ns`` when the first beat was taken (for a CAN
frame, the ``can_rx_stamp`` the test drove), and the end stamp ``time_ns``
when the last beat was taken. Every route of a test belongs to one source,
so the order in which the model commits frames of different channels does
not matter.

The rate check keeps the route's time ``S`` exactly as the specification
gives it, in units of 2^-16 ns. For a delayed route the model records the
due time, the end stamp plus the delay of the class. The model also keeps
the drop log as it would be if every drop got an entry, and each drop with
the fields its entry must show.

The scoreboard accepts every legal outcome where the specification leaves
a choice:

- per destination, the frames sent equal the expected multiset,
- Ethernet frames of one class and one source leave in arrival order, and
  delayed ones in the order of their due times, where due times less than
  4 ns apart and frames released by a time step may leave in either order,
- PDUs of one source appear in order across the tunnel frames of a port,
- CAN frames of equal priority from one source leave in arrival order,
- each tunnel frame is dissected by scapy, rebuilt from the port's template
  and its PDUs, and compared byte for byte,
- a tunnel frame holds at most 32 PDUs and 1,500 bytes of Ethernet payload,
  and exactly one PDU when packing is off,
- where a test sends a burst well inside the flush time, a frame was closed
  only because the next PDU did not fit.

A frame or PDU expected at an egress but never sent there counts as a
transmit drop of that egress, and is added to the model's drops and drop
log. ``TXDROP_CNT`` must equal that count per
egress, and tests that keep the load below the egress rate require it to be
zero. ``DROP_CNT`` and ``ACCEPT_CNT`` must equal the model's counts. After
every traffic phase the test waits until ``FREE_CELLS`` is 4,096 and the
transmit ports have been quiet for 1 us.

Every port not held back in a phase is also checked for pacing. The
previous frame's time is taken to begin one cycle before the cycle its
first beat is first offered and runs at the speeds in effect meanwhile,
each ``PORT_SPEED`` write applying from the third cycle after its first access cycle. The next
frame must not start in a cycle that begins before that time has ended. A
hold of the transmit ports that ends with nothing offered does not count as
holding a port back.

Readings of the specification
-----------------------------

Where the specification leaves a point open, the model takes the reading
below, and the tests avoid the combinations marked as avoided.

.. list-table::
   :header-rows: 1

   * - point
     - reading
   * - tunnel format drops
     - settled in the specification: one drop for each PDU whose header
       passed the check (a PDU whose data runs past the end included), and
       one drop for the frame when no PDU did (bad count, wrong IPv4
       checksum, or a failure in the first header)
   * - busy bits
     - ``CMD_BUSY`` and ``ST_BUSY`` show a running command only, so a
       command written in the first cycle after ``INIT_DONE`` is accepted
   * - discarded first frame
     - not counted in any counter
   * - transmit drops
     - each is also counted in ``DROP_CNT[13]``, so that counter equals the
       sum of ``TXDROP_CNT``
   * - reserved register bits
     - read as zero; ``PORT_SPEED`` reads back the value written
   * - unmapped addresses
     - every address not in the register table, including ``0x0400``
       (reason 0), ``0x0438`` and unaligned addresses
   * - read command
     - only the registers the target has are compared afterwards: key and
       action for an exact slot, key, mask and action for a ternary entry,
       action for a default
   * - route state after reset
     - generation, freshness and rate time are zero
   * - standard identifiers
     - ``can_tx_id`` bits 28:11 are ignored when IDE is low; the tests
       drive them as zero and never rewrite to a standard identifier above
       0x7FF
   * - frame end for tunnels
     - the Ethernet frame's end; the IPv4 total length and the UDP length of
       a received tunnel frame are not used
   * - read of an invalid entry
     - the data registers are unspecified after a read of an invalid entry,
       and those a target lacks after any read; only ``CMD_VALID`` is
       compared, and the test writes such registers before using them
   * - rate time of a stamp
     - ``t`` is the start stamp in ns with a zero fraction, taken modulo
       2^48, so ``t = (stamp mod 2^48) * 2^16``
   * - rate comparison
     - the difference ``d = S - t`` is taken modulo 2^64 as a signed value;
       ``d > tau`` makes the route idle (``d = 0``), and the PDU passes when
       ``max(d, 0) <= tau - c``, which holds the rule that a cost above the
       burst never passes; ``S`` then becomes ``t + max(d, 0) + c``
   * - rate profile off
     - mode 0 passes every PDU and leaves ``S`` unchanged
   * - due time
     - the frame is due in the first cycle whose ``time_ns`` is at least
       the end stamp plus the delay
   * - release at a time step
     - every held frame becomes due in the cycle of the pulse, with the
       same allowance as frames due together
   * - stamps at a time step
     - a beat taken in the cycle of the pulse carries the new epoch; the
       tests take no beat in that cycle
   * - drop log state index
     - a drop for RX error, length or tunnel format may show zero or the
       state index of the route its key finds; other drops at commit show
       the found route's index, and drops without a route or at a full
       egress show zero
   * - checks at one frame (avoided)
     - ``tuser`` together with a bad length, a tunnel frame with a bad
       length, a VLAN insert on a frame of more than 1,532 bytes, a
       security profile on an Ethernet route, and reserved bits in a PDU
       header are never sent

Tests
-----

Each module runs as its own simulation, on the seed given by ``SEED``.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - specification sections
   * - ``test_regs.test_register_access``
     - ID, VERSION and every reset value; a write and two reads in the
       first cycles after reset; commands refused before ``INIT_DONE`` and
       a command accepted right after it (a refusal counts only after a
       ``STATUS`` read that showed ``INIT_DONE`` and no busy bit); read-write
       registers with random strobes, ``DELAY`` and the rate profiles
       included; read-only registers ignore writes; ``LOG_POP`` reads zero
       and a pop of the empty log clears the entry registers; ``pslverr``
       and zero data on unmapped addresses; ``TBL_HASH`` for random keys;
       write, read and invalidate on every table target with ``CMD_VALID``;
       ``CMD_DONE``, ``irq`` and W1C; ``TIME_STEP`` set by a pulse and kept
       by a pulse in the access phase of its clearing write; state init and
       read; a command right behind another
     - Registers, Table commands, State commands, Interrupt, Reset and
       initialization
   * - ``test_regs.test_reset_values_after_reset``
     - a second reset restores every register, clears the tables and the
       route state
     - Registers, Reset and initialization
   * - ``test_routing.test_random_routing``
     - random exact (placed over the four slots by cuckoo moves), ternary and
       default routes; random Ethernet frames with 0 to 2 tags, IPv4 UDP
       frames, short, long and errored frames and CAN frames on every port at
       once; multicast, VLAN and identifier rewrites, tunnel packing on random
       ports; no transmit drop
     - Keys, Lookup, Actions, Forwarding, Egress, Outcomes and drop reasons
   * - ``test_routing.test_ethertype_not_tunnel``
     - a frame with the tunnel EtherType is a plain frame while the
       encapsulation is off and a tunnel frame once it is on
     - Tunnel frames
   * - ``test_tunnel.test_tunnels``
     - tunnel frames in both encapsulations with tags, IPv4 options and pad;
       every format fault (count 0, count above 32, invalid length, bus above
       15, truncated header, truncated data, bad IPv4 checksum); packing of a
       burst with the early-close check; the flush timeout from the first
       PDU; the close at a time step; every tunnel frame the block sent fed
       back into its own ingress and accepted again, each frame sent once
       the PDUs before it have left their bus; no transmit drop there
     - Tunnel frames, Tunnel packing, Keys
   * - ``test_tunnel.test_full_frames_to_one_bus``
     - tunnel frames of 32 PDUs on every port, each port's PDUs to one CAN
       bus: back to back, PDUs that find the bus queue full are transmit
       drops counted in ``TXDROP_CNT`` and ``DROP_CNT``, and at least 32 are
       sent; paced to one queue's worth, no transmit drop
     - CAN transmit queues, Outcomes and drop reasons
   * - ``test_tunnel.test_packing_off``
     - one PDU per frame in both encapsulations, with and without the
       template tag
     - Tunnel packing
   * - ``test_mcast_full.test_multicast_into_full_queue``
     - multicast to a held port and a free port, and to a held bus and a free
       bus: the free egresses get every frame, the held ones at least a
       queue's worth and the rest counted as transmit drops, ``FREE_CELLS``
       back to 4,096
     - Egress, Outcomes and drop reasons
   * - ``test_vlan.test_vlan_set``
     - VLAN set on an exact route (PCP 5, VID 0x123): untagged frames of
       60, 61 and 100 bytes whose first byte after the EtherType has bit 4
       set or clear get the tag 81 00 a1 23 with DEI 0 after the source
       address, and C-tagged and S-tagged frames with DEI 0 and 1 keep their
       TPID and DEI. Each frame is compared with expected bytes worked out
       apart from the model, decoded by scapy, and compared with the model
     - Forwarding
   * - ``test_eth_class.test_class3_under_load``
     - Ethernet ports 0, 2 and 3 each send a 60-byte frame every 24 cycles
       to port 1 on class 0 routes, and every twelfth frame of port 0 takes
       a class 3 route: at most two frames start on port 1 between the
       cycle a class 3 frame enters its queue and its own start (the frame
       being sent and one fetched ahead), every class 3 frame is sent, and
       the class 0 frames that found their queue full are counted as
       transmit drops
     - Ethernet transmit queues
   * - ``test_eth_class.test_order_after_stall``
     - port 1 held while 60 frames, 15 of each class, arrive from three
       ports: after the first two frames sent, the classes leave in
       non-increasing order, arrival order within a class, none dropped
     - Ethernet transmit queues
   * - ``test_eth_class.test_stalled_queue_depth``
     - port 1 held while 40 frames of one class arrive: 33 or 34 are sent
       afterwards (the queue's 32, the frame being sent and at most one
       fetched ahead), the first to arrive, and the rest are egress-full
       drops in ``TXDROP_CNT``, ``DROP_CNT`` and the drop log
     - Ethernet transmit queues, Drop log
   * - ``test_secured_line_rate.test_four_ports_one_route_each``
     - every Ethernet port receives a 155-byte tunnel frame every 143.2 ns
       (10 Gb/s) with four secured PDUs of 24 bytes of one route (F = 32,
       16-byte MAC, one AES block each), 100 frames per port, every tenth
       with one wrong MAC on a value that the next PDU does not reuse:
       outcomes as the model gives them, every good PDU accepted, no
       capacity drop, and every PDU decided within 192 cycles of its frame's
       last beat, because no rejection here delays its successor
     - Freshness and MAC, Order
   * - ``test_secured_line_rate.test_long_frames_one_route``
     - port 0 receives six tunnel frames of 32 secured PDUs of 20 bytes of
       one route back to back at 10 Gb/s (F = 8, window 1,000), once with
       every PDU good and once with one PDU that repeats the committed
       freshness value: every good PDU accepted, the repeat dropped as MAC
       and no capacity drop. The decision latency is only reported, because
       these frames need a MAC block every 15.5 cycles and the specification
       gives no issue rate for a port
     - Freshness and MAC, Order
   * - ``test_route_move.test_route_moves_under_traffic``
     - exact entries moved between their slots while their frames flow, with
       defaults that would send a missed frame elsewhere: no frame lost,
       duplicated or misrouted
     - Exact table, Table commands
   * - ``test_reset.test_reset_in_traffic``
     - reset asserted twice with frames in flight on every port kind and
       random transmit backpressure: ready and valid outputs low during
       reset, reset values, one closing beat per transmit port, the first
       received frame discarded, traffic correct afterwards
     - Reset and initialization
   * - ``test_first_access.test_first_access_after_reset``
     - every port offered a transfer from the first cycle after reset: no
       ready or valid during reset, a register write and read in that cycle,
       every command refused before ``INIT_DONE`` without effect, every
       receive port taking its first beat in the cycle after the first cycle
       that holds ``INIT_DONE``, closing beats first on all 20 transmit ports
     - Reset and initialization, Registers
   * - ``test_first_access.test_commands_at_init_done``
     - each command written one cycle before ``INIT_DONE`` (refused) and in
       the first cycle that holds it (accepted)
     - Reset and initialization, Table commands, Keys
   * - ``test_first_access.test_reset_during_init``, ``test_one_cycle_reset``
     - reset in the middle of initialization and for one cycle, with sources
       offering throughout: initialization restarts, first-cycle checks again
     - Reset and initialization
   * - ``test_first_access.test_reset_in_access``
     - reset in each cycle of a register write and read and of a busy table,
       state and key command: nothing of the cut transfer remains
     - Reset and initialization, Registers
   * - ``test_register_reset.test_register_access_in_reset``
     - ``rst_n`` held low for 20 cycles while the APB master runs: a write to
       ``TPL_DMAC_LO`` and a read of ``ID`` set up in the fourth reset cycle,
       in both orders, and a write set up in the eighteenth. A transfer that
       completes in reset must carry ``pslverr`` and leave no effect, and
       one that is held by ``pready`` past the end of reset must then be
       carried out with OKAY. A transfer set up or completed in the cycle in
       which ``rst_n`` rose may be taken either way. Ready and valid outputs
       stay low meanwhile
     - Reset and initialization, Registers
   * - ``test_backpressure.test_backpressure``
     - random and bursty ready on every transmit port under load, port speeds
       including 0 and values above 10; transmit drops only where counted
     - Egress, Outcomes and drop reasons
   * - ``test_backpressure.test_slow_port``
     - frame spacing on a 1 Gb/s port
     - Ethernet transmit queues
   * - ``test_backpressure.test_speed_lowered``
     - a port idle after a 10 Gb/s frame is set to 1 or 2 Gb/s, then two
       frames arrive for it back to back; the second starts within one
       cycle of the end of the first one's time at the new speed, early or
       late (49 rounds, the first with the lengths 293 and 60)
     - Ethernet transmit queues
   * - ``test_rate.test_rate_enforcement``
     - random profiles in every mode and random routes, Ethernet frames,
       tunnel PDUs and CAN frames on every port at once with bursts and
       idle gaps; CAN start stamps, Ethernet first beats and tunnel frames
       placed exactly on ``S = t + tau - c`` and one unit beyond it in every
       mode; ``S = t + tau`` and one unit above it; a 1,500-byte and a
       1,401-byte frame against a 1,400-byte burst; back-to-back frames of
       one route; profile changes between frames; ``S`` of every route read
       back through a state read and compared exactly
     - Rate enforcement, State commands
   * - ``test_release.test_fixed_delay_release``
     - the fixed latency from the last beat to the transmit port measured
       on immediate routes; every delay class, values below 500 and above
       20,000 included, on Ethernet frames (long ones), tunnel PDUs and
       native CAN frames to CAN buses and to tunnel frames; PDUs of one
       tunnel frame due together at one bus and at eight buses; one frame
       due at all 20 egresses; four ports' frames due together at one port;
       multicast to a held and a free bus and port
     - Fixed-delay release, Egress
   * - ``test_time_step.test_time_steps``
     - a backward step, a forward step past 2^47 ns, a pulse without a
       jump and a short forward step, each with frames held on six egresses,
       tunnel frames open in two packers and a frame whose last beat comes
       just before the step; ``TIME_STEP`` and ``irq``; rate-limited routes
       before and after each step, with ``S`` read back; delayed frames
       after the step held their full delay
     - Time and stamps, Fixed-delay release, Rate enforcement, Tunnel
       packing, Interrupt
   * - ``test_drop_log.test_drop_log``
     - drops for no route (also an action with CAN bits only for an
       Ethernet frame), rate, MAC, RX error, length, tunnel format and a
       full egress, one at a time, each entry checked for reason, source,
       state index and a time within the drop's window; ``LOG_COUNT``,
       ``DROP_LOGGED``, a pop of the empty log; 296 drops from one port: the
       newest 256 kept in order and ``LOG_OVERFLOW`` set; a burst of
       egress-full drops at 20 held egresses at once: entries plus
       ``LOG_LOST`` equal the drops, some drops lost, ``LOG_OVERFLOW`` set
     - Drop log and interrupt
   * - ``test_start_random_init.test_from_any_initial_state``
     - reset values, initialization and forwarding when every register and
       memory of ``cvy_top`` starts from a random value
     - Reset and initialization

``test_start_random_init`` always starts from a random state; the other
modules do so when the run sets ``RANDOM_INIT=1``.

Release measurement
-------------------

Release timing is seen only at the transmit ports, so each bound allows the
egress's fixed transmit latency. For every path it is measured first as the
time from the last beat to the first transmitted beat on an immediate route,
one frame at a time. A delayed frame must start on its egress no earlier than
the cycle in which it is due, and no later than that cycle plus the fixed
latency plus one cycle for itself and one for each other frame due at the
same egress in the same cycle. Where several such frames leave one egress,
the k-th also gets k times the spacing that the egress keeps between frames
waiting in its queue, measured with the egress held and then released. For a
frame due at all 20 egresses, the latency of the longest immediate copy at
each egress kind is allowed. A copy bound for a held egress is only checked
not to leave early.

The release error reported is the time from due to the first transmitted
beat, less the smallest such time of frames alone at that egress kind.

Model self-tests
----------------

``dv/model/test_*.py`` run under pytest:

.. list-table::
   :header-rows: 1

   * - file
     - checks
   * - ``test_hash.py``
     - the shift-register CRC against the catalogue check values of
       CRC-16/IBM-3740 and CRC-16/UMTS, and ``h0`` and ``h1`` against
       polynomial long division over GF(2)
   * - ``test_dlc.py``
     - the DLC table, the smallest code for a length, beat counts and the
       arbitration priority value
   * - ``test_tunnel_format.py``
     - model-built tunnel frames dissected by scapy and scapy-built frames
       parsed by the model, in both encapsulations; every format fault and
       its drop count; IPv4 UDP detection
   * - ``test_model.py``
     - lookup priority, the action layout, the register file, generations,
       forwarding, VLAN operations against scapy, cuckoo placement, and the
       scoreboard rejecting early closes, lost order, repeats and a wrong
       template, and ordering delayed frames by due time
   * - ``test_rate.py``
     - hand-computed bucket values in every mode: exact boundaries in whole
       and fractional units, a cost above the burst, the idle rule after a
       backward step and after 2^47 ns, 48-bit stamps, mode 0, the rate
       check after no route and MAC, tunnel PDUs sharing one start stamp,
       and the received length of an Ethernet frame
   * - ``test_log.py``
     - entry fields and order, the state index allowed for an RX error, and
       a log past 256 entries

Cover points
------------

Each test logs its cover counts at the end as ``cover <name>: <count>``.

.. list-table::
   :header-rows: 1

   * - cover point
     - where
   * - every outcome per kind (accepted, no route, MAC, RX error, length,
       tunnel format)
     - all traffic tests
   * - Ethernet and PDU multicast, PDU to an Ethernet port
     - all traffic tests
   * - each tunnel fault and each format failure kind
     - ``test_tunnels``
   * - packed frames in a burst, loop-back frames and PDUs
     - ``test_tunnels``
   * - exact entry moved, moves under traffic
     - ``test_routing``, ``test_route_moves_under_traffic``
   * - command accepted right after ``INIT_DONE``, command refused while busy
     - ``test_register_access``
   * - transmit frames cut by reset
     - ``test_reset_in_traffic``
   * - transmit drops per egress kind, held egress drops
     - ``test_backpressure``, ``test_multicast_into_full_queue``
   * - paced frames checked
     - all traffic tests
   * - PDUs and frames passed and dropped per rate mode, frames at a rate
       boundary and at the idle edge, profile changes
     - ``test_rate_enforcement``
   * - delayed frames per path and class, bursts at one egress, a frame due
       at every egress
     - ``test_fixed_delay_release``
   * - each step kind, held frames released at a step, a frame in flight at
       a step
     - ``test_time_steps``
   * - log entries per reason, state index chosen for ingress reasons, drops
       without an entry
     - ``test_drop_log``
