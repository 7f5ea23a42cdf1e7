Cavy-GW interface specification
===============================

Cavy-GW forwards Ethernet frames between four Ethernet ports and CAN PDUs
between 16 CAN FD buses and the Ethernet ports. Every Ethernet frame and
every CAN PDU forms one key. The key selects a route, the route's action
decides the destinations and the rewrite, and the frame is sent on each
destination. CAN PDUs cross Ethernet in the tunnel format defined below.
This document gives everything that is seen at the block's ports and
registers.

Ports 0 to 15 are the CAN buses and ports 16 to 19 are Ethernet ports 0 to
3. A destination bitmap uses the same numbering.

Ports
-----

Every signal is synchronous to ``clk``. Per-bus CAN signals are packed
vectors, bus ``b`` in bits ``[b*W +: W]``.

.. list-table:: Clock, reset, time and interrupt
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock, 600 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously inside
   * - ``time_ns``
     - in
     - 64
     - current time in nanoseconds
   * - ``time_frac``
     - in
     - 16
     - fraction of a nanosecond
   * - ``time_step``
     - in
     - 1
     - high for one cycle when the time base was resynchronized
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

.. list-table:: Ethernet port ``p`` (0 to 3), AXI4-Stream
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``ethp_rx_tdata``, ``ethp_rx_tkeep``
     - in
     - 64, 8
     - received frame bytes, byte ``i`` of a beat in bits ``[8i+7:8i]``
   * - ``ethp_rx_tvalid``, ``ethp_rx_tready``
     - in, out
     - 1, 1
     - handshake
   * - ``ethp_rx_tlast``, ``ethp_rx_tuser``
     - in
     - 1, 1
     - last beat of a frame, and on the last beat the error flag
   * - ``ethp_tx_tdata``, ``ethp_tx_tkeep``
     - out
     - 64, 8
     - transmitted frame bytes
   * - ``ethp_tx_tvalid``, ``ethp_tx_tready``
     - out, in
     - 1, 1
     - handshake
   * - ``ethp_tx_tlast``, ``ethp_tx_tuser``
     - out
     - 1, 1
     - last beat, and on the last beat an error flag

.. list-table:: CAN buses, 16 of each
   :header-rows: 1

   * - port
     - dir
     - width per bus
     - meaning
   * - ``can_rx_valid``, ``can_rx_ready``
     - in, out
     - 1, 1
     - handshake of one data beat
   * - ``can_rx_data``
     - in
     - 64
     - eight data bytes, byte ``i`` in bits ``[8i+7:8i]``
   * - ``can_rx_last``
     - in
     - 1
     - last beat of a frame
   * - ``can_rx_id``, ``can_rx_ide``
     - in
     - 29, 1
     - identifier (11 bits in ``[10:0]`` when IDE is low) and IDE
   * - ``can_rx_fdf``, ``can_rx_brs``, ``can_rx_esi``
     - in
     - 1 each
     - FD format, bit-rate switch and error state indicator
   * - ``can_rx_dlc``
     - in
     - 4
     - data length code
   * - ``can_rx_stamp``
     - in
     - 64
     - start-of-frame time in nanoseconds
   * - ``can_tx_valid``, ``can_tx_ready``
     - out, in
     - 1, 1
     - handshake of one data beat
   * - ``can_tx_data``, ``can_tx_last``
     - out
     - 64, 1
     - data beat and last beat
   * - ``can_tx_error``
     - out
     - 1
     - on the last beat, the frame must be discarded
   * - ``can_tx_id``, ``can_tx_ide``, ``can_tx_fdf``, ``can_tx_brs``,
       ``can_tx_esi``, ``can_tx_dlc``
     - out
     - 29, 1, 1, 1, 1, 4
     - frame header, held on every beat of the frame

.. list-table:: APB4 register port
   :header-rows: 1

   * - port
     - dir
     - width
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
   * - ``apb_paddr``
     - in
     - 16
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
   * - ``apb_pready``, ``apb_prdata``, ``apb_pslverr``
     - out
     - 1, 32, 1

Ethernet streams
~~~~~~~~~~~~~~~~

A frame is carried without its FCS. The MAC checks the FCS and sets
``tuser`` on the last beat of a frame that failed it or had any other
receive error. ``tkeep`` is all ones on every beat but the last, whose
valid bytes are contiguous from byte 0. A receive port takes one beat per
cycle. Its MAC delivers at most one beat every three cycles, and ``tready``
is low only during reset and initialization. On transmit the block pads a
frame shorter than 60 bytes with zero bytes to 60, sets ``tuser`` low, and
the MAC appends the FCS.

CAN frame ports
~~~~~~~~~~~~~~~

A CAN frame is carried as ``max(1, ceil(n/8))`` beats, where ``n`` is the
data length. The header signals are sampled with the first beat of a frame,
and data bytes beyond ``n`` are ignored. A received frame whose number of
beats differs from this is dropped as an RX error. The data length code
gives the length in the usual way: codes 0 to 8 are 0 to 8 bytes, and for
an FD frame codes 9 to 15 are 12, 16, 20, 24, 32, 48 and 64 bytes. A
classical frame with a code above 8 has 8 bytes. Remote frames are not
carried. ``can_rx_ready`` of one bus can be low while the adapter takes a
frame from another bus, and the controller holds its beat meanwhile.

On transmit the header is held on every beat of a frame, the data length
code is the smallest whose length equals the PDU's length, and data bytes
beyond the length are zero.

Time and stamps
~~~~~~~~~~~~~~~

Every frame and PDU carries two stamps. The start stamp is ``time_ns`` in
the cycle the frame's first beat was accepted (for a CAN frame, its
``can_rx_stamp``). The end stamp is ``time_ns`` in the cycle its last beat
was accepted. The PDUs of a tunnel frame take the frame's stamps. A 2-bit
step epoch counts ``time_step`` pulses and is kept with each stamp.

The start stamp of an Ethernet frame also keeps all 16 bits of
``time_frac`` from the cycle its first beat was accepted, without rounding.
A CAN frame's start stamp has a fraction of zero, because ``can_rx_stamp``
carries whole nanoseconds. Only the rate check uses the fraction, and the
end stamp has none.

Formats
-------

Ethernet frames
~~~~~~~~~~~~~~~

An Ethernet frame is Ethernet II: destination and source address, up to
two VLAN tags (TPID 0x8100 or 0x88A8), then the EtherType. The outer VLAN
ID is that of the first tag, or zero for an untagged frame. A frame is
IPv4 UDP when its EtherType is 0x0800, the IP version is 4, the header
length is 5 or more words, the more-fragments flag and the fragment offset
are zero, and the protocol is 17.

A frame shorter than 60 bytes or longer than 1,536 bytes is dropped as
length. A frame with ``tuser`` set is dropped as RX error.

Tunnel frames
~~~~~~~~~~~~~

A received frame is a tunnel frame when ``TUN_CTRL.ETYPE_EN`` is set and
its EtherType equals ``TUN_CFG.ETYPE`` (EtherType encapsulation), or when
``TUN_CTRL.UDP_EN`` is set and it is IPv4 UDP with the destination port
``TUN_CFG.UDP_PORT`` (UDP encapsulation). The tunnel payload follows the
EtherType or the UDP header:

.. list-table:: Tunnel payload, all fields big-endian
   :header-rows: 1

   * - bytes
     - field
   * - 1
     - PDU count, 1 to 32
   * - per PDU, 1
     - bus number, 0 to 15
   * - per PDU, 4
     - identifier, IDE in bit 31, the identifier in bits 28 to 0
   * - per PDU, 1
     - flags: FDF in bit 0, BRS in bit 1, ESI in bit 2
   * - per PDU, 1
     - data length in bytes
   * - per PDU, 4
     - time stamp, low 32 bits of nanoseconds
   * - per PDU, length
     - data

The PDUs follow each other without gaps. Bytes after the last PDU up to the
frame's end are pad and are ignored. The format check fails for a count of
0 or above 32, a bus number above 15, a length that is not a valid CAN
length for the flags (0 to 8 for a classical PDU, one of 0 to 8, 12, 16,
20, 24, 32, 48 or 64 for an FD PDU), a PDU that runs past the frame's end,
or, in UDP encapsulation, a wrong IPv4 header checksum. A tunnel frame
forms keys only for its PDUs. When the check fails, each PDU whose header
passed it forms a key and is dropped as tunnel format, a PDU whose data
runs past the frame's end included. The PDU whose header failed and every
PDU after it form no key. When no PDU formed a key (a bad count, a wrong
checksum, or a failure in the first header), the frame counts as one drop
at ingress, with its ingress reason in the same order (RX error, then
length, then tunnel format).

Keys
----

A key is 41 bits.

.. list-table:: Key layout
   :header-rows: 1

   * - bits
     - CAN PDU (type 0)
     - Ethernet (type 1)
     - UDP (type 2)
   * - 40:39
     - 0
     - 1
     - 2
   * - 38:34
     - source port
     - source port
     - source port
   * - 33:30
     - bus number
     - 0
     - 0
   * - 29
     - IDE
     - 0
     - 0
   * - 28:16
     - identifier bits 28 to 16
     - 0 in 28, VLAN ID in 27:16
     - 0 in 28, VLAN ID in 27:16
   * - 15:0
     - identifier bits 15 to 0
     - EtherType
     - UDP destination port

A native CAN frame has source port ``b`` (its bus) and bus number 0. A
tunnel PDU has source port ``16 + p`` (its Ethernet port) and the bus
number from its header. An IPv4 UDP frame that is not a tunnel frame forms a
UDP key, and any other Ethernet frame an Ethernet key.

Lookup
------

Exact table
~~~~~~~~~~~

The exact table has two ways of 2,048 rows, with two entries per row. A key
can sit in four slots: way 0 at row ``h0(key)`` and way 1 at row
``h1(key)``, slot 0 or 1 in each. An exact table index is ``way * 4096 +
slot * 2048 + row``. Software places each entry and moves entries between
slots when a row is full.

``h0`` and ``h1`` are CRC-16 remainders over the 41 key bits, most
significant bit first, without reflection or final XOR, taking the low 11
bits. ``h0`` uses polynomial 0x1021 with initial value 0xFFFF, and ``h1``
uses polynomial 0x8005 with initial value 0. For each key bit from 40 down
to 0, the feedback is the CRC's bit 15 XOR the key bit, the CRC shifts left
by one, and the polynomial is XORed in when the feedback is one.

Ternary table and defaults
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ternary table has 64 entries of value, mask and action. A key matches
when it equals the value in every bit whose mask bit is one. The type and
source bits are always compared, whatever the mask. Among matching entries
the lowest index wins.

There are 24 default actions: index ``s`` for source port ``s`` (0 to 19),
and index ``20 + p`` for tunnel PDUs from Ethernet port ``p``.

Priority
~~~~~~~~

A valid exact entry with an equal key wins. Otherwise the lowest matching
valid ternary entry applies, otherwise the source's default action when it
is valid. Otherwise the key has no route.

Actions
-------

.. list-table:: Action layout (121 bits)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 19:0
     - DEST
     - destination bitmap over the 20 ports
   * - 20
     - CAN_ID_EN
     - rewrite the CAN identifier and IDE
   * - 49:21
     - CAN_ID
     - new identifier
   * - 50
     - CAN_IDE
     - new IDE
   * - 52:51
     - VLAN_OP
     - 0 keep, 1 set, 2 remove, 3 keep
   * - 64:53
     - VID
     - VLAN ID for set
   * - 67:65
     - PCP
     - priority for set
   * - 71:68
     - RATE_PROF
     - rate profile, 0 to 15
   * - 75:72
     - SEC_PROF
     - security profile, 0 is unsecured
   * - 81:76
     - KEY_IDX
     - MAC key, 0 to 63
   * - 97:82
     - DATA_ID
     - data ID of the MAC
   * - 98
     - DELAYED
     - fixed-delay release
   * - 101:99
     - DELAY_CLASS
     - delay class, 0 to 7
   * - 103:102
     - ETH_CLASS
     - Ethernet class queue, 3 is the highest priority
   * - 116:104
     - STATE_IDX
     - route state index, 0 to 4,183
   * - 120:117
     - GEN
     - route generation

A table entry (exact slot) is 163 bits: bit 0 valid, bits 41 to 1 the key,
bits 162 to 42 the action.

Forwarding
----------

The destination set is the action's bitmap. For a frame with an Ethernet or
UDP key the CAN bits 15 to 0 are ignored. A frame whose destination set is
empty is dropped as no route. An accepted frame is sent once on each
destination:

.. list-table::
   :header-rows: 1

   * - what
     - to an Ethernet port
     - to a CAN bus
   * - Ethernet frame
     - the frame with the VLAN operation applied
     - never
   * - CAN PDU (native or tunnel)
     - inside a tunnel frame of that port
     - a CAN frame

The VLAN operation acts on the outer tag. Set replaces the PCP and VLAN ID
of a tagged frame (TPID and DEI unchanged) or inserts a tag (TPID 0x8100,
DEI 0) after the source address of an untagged frame. Remove deletes the
outer tag of a tagged frame and leaves an untagged frame unchanged.

A CAN PDU is sent with the action's identifier and IDE when CAN_ID_EN is
set, else with its own, and with its own flags, length and data, both on a
CAN bus and inside a tunnel frame. Inside a tunnel frame its bus number is
its native bus, or the bus number it arrived with from a tunnel, and its
time stamp is the low 32 bits of its native start-of-frame stamp, or the
stamp it arrived with from a tunnel.

Security profile, rate profile and fixed-delay release are part of the
action. Their checks are described in the sections on rate enforcement,
freshness and MAC, and fixed-delay release.

Egress
------

CAN transmit queues
~~~~~~~~~~~~~~~~~~~

Each bus has a queue of 32 frames, sent lowest priority value first and in
arrival order among equal values. The priority value is 30 bits: a standard
frame has ``{id[10:0], 0, 18'b0}`` and an extended frame ``{id[28:18], 1,
id[17:0]}``, which is the bus arbitration order. A frame that finds the
queue full is dropped for that bus as egress full. A stalled bus keeps its
queue's 32 frames and the frame it is sending.

Ethernet transmit queues
~~~~~~~~~~~~~~~~~~~~~~~~

Each Ethernet port has four class queues of 32 frames, served by strict
priority with class 3 first, and in arrival order within a class. A frame
waits for at most the frame being sent and one frame fetched ahead of it
before its class is served, and a stalled port keeps a class queue's 32
frames, the frame it is sending and at most that one frame fetched ahead. A
frame that finds its queue full is dropped for that port as egress full. The
port is paced to ``PORT_SPEED`` Gb/s: a frame of ``L`` bytes as sent
(after padding) occupies ``(L + 24) * 8 / PORT_SPEED`` ns from up to one
cycle before its first beat is first offered (``tvalid`` high), or, when
that beat is offered in the cycle after the previous frame's last beat was
taken, from up to one cycle before that last beat was first offered,
counting the FCS and 20 bytes of preamble and gap, and the next frame does
not start earlier. A new ``PORT_SPEED``
applies from the third cycle after the cycle that writes it, also to the
rest of the time of a frame already started.

Tunnel packing
~~~~~~~~~~~~~~

CAN PDUs sent to Ethernet port ``p`` are collected by that port's packer in
the order they reach it. When ``TUN_CTRL.PACK[p]`` is set, the open frame
is closed when the next PDU would take its Ethernet payload past 1,500
bytes (the payload is the tunnel payload, plus 28 bytes of IPv4 and UDP
header in UDP encapsulation), when ``TUN_FLUSH`` nanoseconds have passed
since its first PDU, or at a time step. A frame that holds 32 PDUs, or has
no room for another PDU header, is closed at once. When packing is off,
every PDU is sent in a frame of its own. A closed frame enters class
queue ``TPL_CTRL.CLASS``. A frame that finds that queue full is dropped,
which counts one egress-full drop for each of its PDUs.

The tunnel frame is built from the port's template: destination and source
address, a VLAN tag (TPID 0x8100, ``TPL_VLAN``) when ``TPL_CTRL.VLAN`` is
set, then either the EtherType ``TUN_CFG.ETYPE`` and the tunnel payload, or
EtherType 0x0800, an IPv4 header, a UDP header and the tunnel payload. The
IPv4 header has version 4, header length 5, ``TPL_IP.TOS``, the total
length, identification 0, flags and fragment offset 0, ``TPL_IP.TTL``,
protocol 17, the header checksum, ``TPL_IP_SRC`` and ``TPL_IP_DST``. The UDP
header has source port ``TPL_UDP.SPORT``, destination port
``TUN_CFG.UDP_PORT``, the UDP length and checksum 0. Frames shorter than 60
bytes are padded.

Rate enforcement
----------------

Each action names one of 16 rate profiles. A profile is off (mode 0), a
token bucket counted in bytes (mode 1) or in PDUs (mode 2), or a minimum
interval (mode 3). ``RATE_COST`` is the time per byte, the time per PDU or
the interval, in units of 2^-16 ns. ``RATE_BURST`` is the burst ``tau`` in
ns, and the minimum interval ignores it. The check uses the start stamp, so
the PDUs of one tunnel frame share one time. A PDU's length is its data
length, and an Ethernet frame's length is its length as received.

Times in the route state are 64 bits: 48 bits of ns and 16 bits of
fraction, compared modulo 2^64 as signed differences, so a route idle for
more than about 39 hours is also treated as idle. A PDU's time ``t`` is the
low 48 bits of its start stamp in ns followed by the start stamp's fraction.

The bucket is kept in virtual-time form. Each route stores a time ``S``, the
time at which its bucket would be empty. A PDU at time ``t`` with cost ``c``
(its length times the profile's time per byte, or the profile's time per
PDU) passes when ``S <= t + tau - c``, where ``tau`` is the burst expressed
as time, and then ``S`` becomes ``max(S, t) + c``. A PDU whose cost exceeds
``tau`` never passes, because a bucket of that size can never hold it. The
minimum-interval mode is the same rule with ``tau = c`` equal to the
interval, so a minimum-interval route accepts at most one PDU of a tunnel
frame. A stored time beyond ``t + tau`` can only follow a backward time
step, and the route is then treated as idle (``S`` is taken as ``t``). A
dropped PDU leaves ``S`` unchanged. The rate check is the last check at
commit, so a PDU dropped for any other reason does not consume its bucket.

Freshness and MAC
-----------------

A CAN PDU, native or from a tunnel, is secured when its action names a
security profile other than zero. An Ethernet frame is never verified, and
the security profile of its action is ignored. Each of the 16 security
profiles (registers ``SEC_CFG`` and ``SEC_WINDOW``) gives the truncated MAC
length ``M`` in bytes (3 to 16), the truncated freshness length in bytes (0
to 4), the number of freshness bits ``F`` sent in those bytes (0 to 32) and
the acceptance window.

A secured PDU's data is the payload, then the truncated freshness bytes,
then the ``M`` MAC bytes. The freshness bytes hold a big-endian number whose
low ``F`` bits are the received freshness bits, and their other bits are
ignored. A secured PDU shorter than its freshness and MAC bytes is dropped as
secured PDU too short, and one whose key (the action's ``KEY_IDX``) has
never been loaded is dropped as invalid key.

The MAC is AES-128-CMAC under the key over the message formed by the 16-bit
data ID (the action's ``DATA_ID``), the payload and the 64-bit full
freshness value, each most significant byte first. The received MAC is
compared with the leading ``M`` bytes of the tag in constant time.

The outcome is defined sequentially per route. Each PDU is reconstructed
against the route's committed freshness ``L`` after every older PDU of the
route has its outcome. The candidate ``V`` is the smallest value above ``L``
whose low ``F`` bits equal the received bits (``L + 1`` when ``F`` is zero),
computed modulo 2^64. The PDU fails freshness when ``V - L`` exceeds the
window, and MAC when the tag over ``V`` differs from the received MAC. An
accepted PDU sets the route's freshness to ``V``. A rejected PDU changes no
state.

The hardware computes MACs ahead of commit against a predicted reference:
the value that the youngest older uncommitted PDU of the same route passes
on, or the committed value when there is none. A PDU passes on its
candidate when it is long enough, its key is loaded and the candidate is
within the window of its own reference, and otherwise its reference. A PDU
whose MAC result has failed is passed over.
Every PDU still goes through the commit check, because its prediction is
wrong when an older PDU of the route was rejected. Its MAC result stands
when its received bits give the same candidate against the committed
value. Otherwise its MAC is computed again against the committed value (a
replay) before it is decided, and the younger uncommitted PDUs of its route
are predicted again and recomputed. The outcome always equals the
sequential definition.

Secured routes of different ingress channels must not share a state index.
If they do, outcomes are still as defined, but a PDU whose replay overlaps
a commit of the same state index from another channel is replayed again,
and it holds its channel for as long as that repeats.

Checks at commit
~~~~~~~~~~~~~~~~

The checks of a PDU at commit are taken in this order, and the first that
fails gives its drop reason:

#. the ingress reason (RX error, then length, then tunnel format);
#. no route;
#. route replaced;
#. secured PDU too short;
#. invalid key;
#. freshness;
#. MAC;
#. rate.

Keys
~~~~

The 64 AES-128 keys are loaded through ``KEY_VALUE0`` to ``KEY_VALUE3``
and ``KEY_CMD`` and can never be read back. A write to ``KEY_CMD`` loads
the key held in ``KEY_VALUE`` into key ``INDEX`` and marks it loaded.
``STATUS.KEY_BUSY`` is high until the key is stored, and then
``IRQ_STATUS.KEY_DONE`` is set. A write to ``KEY_CMD`` while
``STATUS.KEY_BUSY`` is high, or before ``STATUS.INIT_DONE``, gets
``pslverr`` and is ignored. A PDU that arrives after ``KEY_DONE`` is set
is verified with the new key, and one decided before the write to
``KEY_CMD`` with the old key. Any other PDU can be verified with either,
also when its MAC is computed again after an older PDU of its route was
rejected. Reset marks every key as not loaded.

Fixed-delay release
-------------------

A route marked delayed releases each accepted frame at its end stamp plus
the delay of its class (eight classes, 500 ns to 20 us, registers
``DELAY``). A frame reaches its egress queue within one cycle of that time,
plus one cycle for each other frame due at the same egress in the same
cycle. Frames due together are released in consecutive cycles at each
egress, and a busy egress never delays another. An egress takes one frame
per cycle, so a frame that comes due while frames due earlier still wait
there is later by up to the number of those frames. An immediate frame
gives way while a held frame at its egress is due within 14 ns, so it can
wait up to nine cycles longer. At a time step every held frame is released
at once, and a frame whose stamps carry an older epoch is released on
arrival.

From its egress queue a frame reaches its port after a fixed latency when
its egress is idle and nothing else reads the frame buffer. The egresses
and the MAC unit share the buffer's read ports, and a cell read gives way
to an ingress write to the same bank, so the frame can be later by up to
one cycle for each read that other egresses and the MAC unit make at the
same time and for each such write.

The release unit needs each decision at least 150 ns before the frame is
due (the lead). A frame decided within the decision bound of 192 cycles
(320 ns) after its last beat has this lead, because the shortest delay is
500 ns. A frame decided later, even at or after its due time, is still released
exactly once and never before it is due. It can wait behind frames due
after it, for at most the lead it lacks, so it reaches its egress queue no
later than the allowance above gives a frame due 150 ns after the
decision. The allowance above also assumes the limits below. Ports
form four source groups by their number modulo 4, so that each group
contains one Ethernet port and four CAN buses.

.. list-table::
   :header-rows: 1

   * - limit
     - value
     - beyond it
   * - held frames of one source group
     - 1,024
     - a delayed frame is released on arrival
   * - frames of one source group due within 128 ns, over all its ports
       and classes
     - 60
     - later ones are released late, by about one cycle for each frame
       beyond the limit
   * - separate due times of one source group
     - one per 10 ns on average over 128 ns
     - later ones are released late
   * - held frames of one source group due within 128 ns at one egress
     - 56
     - the group's other egresses are delayed too
   * - immediate frames waiting at one egress while held frames are due
       there
     - 254
     - the immediate frames go first, and the held frames are released
       late

Held frames released by a time step reach their egresses within 16 cycles
of the step, plus one cycle for each other held frame of the same source
group. Meanwhile a frame of the new epoch goes ahead of held frames from
48 ns before its due time, and a held frame can wait up to 48 ns behind it.
At most two further steps may come while the held frames of a step are
released.

Outcomes and drop reasons
-------------------------

Every frame or PDU that forms a key gets exactly one outcome, accepted or
dropped with one reason. Frames that form no key are dropped at ingress with
a reason. A frame dropped for one destination at a full queue is a transmit
drop of that destination, not a second outcome.

.. list-table::
   :header-rows: 1

   * - code
     - reason
     - cause
   * - 1
     - no route
     - no entry, or an empty destination set
   * - 2
     - rate
     - the route's rate profile refused it
   * - 3
     - MAC
     - the MAC of a secured PDU did not verify
   * - 4
     - freshness
     - the freshness value is outside the acceptance window
   * - 5
     - route replaced
     - the route's generation changed while the PDU was in flight
   * - 6
     - RX error
     - error flag on the last beat, or a CAN frame with a wrong beat count
   * - 7
     - tunnel format
     - the tunnel format check failed
   * - 8
     - length
     - an Ethernet frame shorter than 60 or longer than 1,536 bytes
   * - 9
     - secured PDU too short
     - shorter than its freshness and MAC bytes
   * - 10
     - invalid key
     - the MAC key is not loaded
   * - 11
     - buffer full
     - no free cell to store the frame
   * - 12
     - reorder queue full
     - no reorder entry for the key
   * - 13
     - egress full
     - a destination queue was full (transmit drop)

Registers
---------

Registers are 32 bits wide at byte addresses. Every transfer has one wait
state. ``pready`` is low in the first cycle of the access phase and high in
the second, so a transfer takes three cycles including its setup phase. A
read returns the value the register holds in the first access cycle, and a
write takes effect at the end of that cycle, so the next transfer sees it.
An access to an address not listed here returns zero with ``pslverr`` set.
Writes to read-only (RO) registers are ignored, and write-only (WO)
registers read as zero. A read of a read-and-clear (RC) register returns
its value and clears it, and writes to it are ignored. Byte strobes are
honored on read-write (RW) registers and on ``KEY_VALUE``.

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ID
     - RO
     - 0x43565947
     -
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x0008
     - STATUS
     - RO
     - 0x0000000A
     - 0 INIT_DONE, 1 CMD_BUSY, 2 CMD_VALID, 3 ST_BUSY, 4 KEY_BUSY
   * - 0x000C
     - FREE_CELLS
     - RO
     - 0
     - 12:0 cells on the free list
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - 0
     - 0 DROP_LOGGED, 1 LOG_OVERFLOW, 2 CMD_DONE, 3 TIME_STEP, 4 KEY_DONE
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x0020
     - TUN_CFG
     - RW
     - 0xC00088B5
     - 15:0 ETYPE, 31:16 UDP_PORT
   * - 0x0024
     - TUN_FLUSH
     - RW
     - 10000
     - 31:0 flush timeout in ns
   * - 0x0028
     - TUN_CTRL
     - RW
     - 0
     - 3:0 PACK per Ethernet port, 8 ETYPE_EN, 9 UDP_EN
   * - 0x0100 + 0x40 p
     - PORT_SPEED
     - RW
     - 10
     - 3:0 Gb/s, 1 to 10, where 0 and values above 10 mean 10
   * - 0x0104 + 0x40 p
     - TPL_CTRL
     - RW
     - 0
     - 0 UDP, 1 VLAN, 3:2 CLASS
   * - 0x0108 + 0x40 p
     - TPL_DMAC_LO
     - RW
     - 0
     - destination address bits 31:0
   * - 0x010C + 0x40 p
     - TPL_DMAC_HI
     - RW
     - 0
     - destination address bits 47:32
   * - 0x0110 + 0x40 p
     - TPL_SMAC_LO
     - RW
     - 0
     - source address bits 31:0
   * - 0x0114 + 0x40 p
     - TPL_SMAC_HI
     - RW
     - 0
     - source address bits 47:32
   * - 0x0118 + 0x40 p
     - TPL_VLAN
     - RW
     - 0
     - 11:0 VID, 14:12 PCP
   * - 0x011C + 0x40 p
     - TPL_IP_SRC
     - RW
     - 0
     - IPv4 source address
   * - 0x0120 + 0x40 p
     - TPL_IP_DST
     - RW
     - 0
     - IPv4 destination address
   * - 0x0124 + 0x40 p
     - TPL_UDP
     - RW
     - 0
     - 15:0 SPORT
   * - 0x0128 + 0x40 p
     - TPL_IP
     - RW
     - 0x40
     - 7:0 TTL, 15:8 TOS
   * - 0x0200
     - TBL_CMD
     - RW
     - 0
     - 1:0 OP, 5:4 TGT, 28:16 INDEX
   * - 0x0210, 0x0214
     - TBL_KEY0, TBL_KEY1
     - RW
     - 0
     - key bits 31:0 and 40:32
   * - 0x0218, 0x021C
     - TBL_MASK0, TBL_MASK1
     - RW
     - 0
     - ternary mask bits 31:0 and 40:32
   * - 0x0220 to 0x022C
     - TBL_ACT0 to TBL_ACT3
     - RW
     - 0
     - action bits 31:0, 63:32, 95:64, 120:96
   * - 0x0230
     - TBL_HASH
     - RO
     - 
     - 10:0 h0 and 26:16 h1 of TBL_KEY
   * - 0x0240
     - ST_CMD
     - RW
     - 0
     - 1:0 OP, 28:16 INDEX
   * - 0x0250, 0x0254
     - ST_FRESH0, ST_FRESH1
     - RW
     - 0
     - freshness bits 31:0 and 63:32
   * - 0x0258, 0x025C
     - ST_TIME0, ST_TIME1
     - RW
     - 0
     - rate time bits 31:0 and 63:32
   * - 0x0260
     - ST_GEN
     - RO
     - 0
     - 3:0 generation read back
   * - 0x0270 + 4 k
     - DELAY
     - RW
     - 500 * 2^k, at most 20000
     - 31:0 delay of class ``k`` (0 to 7) in ns, used as 500 below 500 and
       as 20000 above 20000
   * - 0x0300 + 0x10 n
     - RATE_MODE
     - RW
     - 0
     - 1:0 mode of rate profile ``n`` (0 to 15)
   * - 0x0304 + 0x10 n
     - RATE_COST
     - RW
     - 0
     - 31:0 cost in units of 2^-16 ns
   * - 0x0308 + 0x10 n
     - RATE_BURST
     - RW
     - 0
     - 31:0 burst in ns
   * - 0x0500 + 0x10 n
     - SEC_CFG
     - RW
     - 0
     - 4:0 MAC_LEN, 10:8 FRESH_LEN, 21:16 FRESH_BITS of security profile
       ``n`` (1 to 15)
   * - 0x0504 + 0x10 n
     - SEC_WINDOW
     - RW
     - 0
     - 31:0 acceptance window of security profile ``n``
   * - 0x0600 to 0x060C
     - KEY_VALUE0 to KEY_VALUE3
     - WO
     - 0
     - key bits 31:0, 63:32, 95:64, 127:96; the first key byte is bits
       127:120
   * - 0x0610
     - KEY_CMD
     - WO
     - 0
     - 5:0 INDEX; a write loads the key
   * - 0x0400 + 4 r
     - DROP_CNT
     - RO
     - 0
     - drops with reason ``r`` (1 to 13)
   * - 0x0480 + 4 e
     - TXDROP_CNT
     - RO
     - 0
     - transmit drops of egress ``e`` (0 to 19)
   * - 0x04F0
     - ACCEPT_CNT
     - RO
     - 0
     - accepted outcomes
   * - 0x0800
     - LOG_COUNT
     - RO
     - 0
     - 8:0 entries held in the drop log, 0 to 256
   * - 0x0804
     - LOG_LOST
     - RO
     - 0
     - drops that got no log entry
   * - 0x0808
     - LOG_POP
     - WO
     - 0
     - a write of any value takes the oldest log entry, a read returns zero
   * - 0x0810
     - LOG_ENTRY0
     - RO
     - 0
     - 0 VALID, 7:4 REASON, 12:8 SOURCE, 28:16 STATE_IDX
   * - 0x0814, 0x0818
     - LOG_ENTRY1, LOG_ENTRY2
     - RO
     - 0
     - TIME bits 31:0 and 63:32
   * - 0x0900
     - CNT_SNAP
     - WO
     - 0
     - a write of any value takes a snapshot
   * - 0x0904
     - CNT_STATUS
     - RO
     - 0
     - 0 SNAP_BUSY, 1 ROUTE_BUSY
   * - 0x0908
     - ROUTE_CNT_CMD
     - WO
     - 0
     - 12:0 INDEX; a write reads and clears the route's shadow counts
   * - 0x090C
     - ROUTE_ACCEPT
     - RO
     - 0
     - accept count of the last route read
   * - 0x0910
     - ROUTE_DROP
     - RO
     - 0
     - drop count of the last route read
   * - 0x0A00 + 4 r
     - SNAP_DROP
     - RC
     - 0
     - drops with reason ``r`` (1 to 13)
   * - 0x0A40
     - SNAP_ACCEPT
     - RC
     - 0
     - accepted outcomes
   * - 0x0A44
     - SNAP_STEP
     - RC
     - 0
     - time steps
   * - 0x0A80 + 4 e
     - SNAP_TXDROP
     - RC
     - 0
     - transmit drops of egress ``e`` (0 to 19)
   * - 0x0B00 + 4 p
     - SNAP_RX_FRAMES
     - RC
     - 0
     - frames received on port ``p`` (0 to 19)
   * - 0x0B80 + 4 p
     - SNAP_RX_BYTES
     - RC
     - 0
     - bytes received on port ``p``
   * - 0x0C00 + 4 p
     - SNAP_TX_FRAMES
     - RC
     - 0
     - frames sent on port ``p``
   * - 0x0C80 + 4 p
     - SNAP_TX_BYTES
     - RC
     - 0
     - bytes sent on port ``p``

Addresses and MAC addresses in template registers are numbers whose most
significant byte is sent first. Counters wrap at 2^32.

Security profile 0 is the unsecured profile, and its ``SEC_CFG`` and
``SEC_WINDOW`` read and write like the others but are never used. The
hardware uses a ``MAC_LEN`` below 3 as 3 and above 16 as 16, a
``FRESH_LEN`` above 4 as 4, and a ``FRESH_BITS`` above eight times the
freshness length as eight times the freshness length. The registers read
back as written.

Configuration registers (``TUN_CFG``, ``TUN_CTRL``, ``TUN_FLUSH``, the port
and template registers, ``DELAY`` and the rate and security profiles) are
written while no frame that uses them is in flight. A frame in flight at
such a write can be handled under either value, or partly under each.

Table commands
~~~~~~~~~~~~~~

A write to ``TBL_CMD`` starts a command: OP 1 writes, 2 reads, 3
invalidates; TGT 0 is the exact table, 1 the ternary table and 2 the
defaults; INDEX is the exact index (0 to 8,191), the ternary index (0 to 63)
or the default index (0 to 23). A write stores ``TBL_KEY``, ``TBL_MASK``
(ternary only) and ``TBL_ACT`` as a valid entry. A read loads the entry into
``TBL_KEY``, ``TBL_MASK`` and ``TBL_ACT`` and its valid bit into
``STATUS.CMD_VALID``. ``STATUS.CMD_BUSY`` is high until the command has
finished, and then ``IRQ_STATUS.CMD_DONE`` is set. A write to ``TBL_CMD``
or ``ST_CMD`` while either command is busy, or before ``STATUS.INIT_DONE``,
gets ``pslverr`` and is ignored. The hardware does not check that an exact
entry's key hashes to its row.

A key that reaches the lookup after a command has finished sees its result.
A key in flight while the command runs sees the entry wholly old or wholly
new. The lookup pauses for one cycle for each exact table command.

State commands
~~~~~~~~~~~~~~

A write to ``ST_CMD`` starts a state command for state index INDEX. OP 1
(init) increments the stored route generation and sets the freshness and
rate time to ``ST_FRESH`` and ``ST_TIME``. OP 2 (read) loads the stored
freshness, rate time and generation into ``ST_FRESH``, ``ST_TIME`` and
``ST_GEN``. ``STATUS.ST_BUSY`` is high until it has finished, and then
``IRQ_STATUS.CMD_DONE`` is set. A state command takes effect between two
commits, so every PDU committed after it sees its result. A write that
leaves INDEX above 4,183, the last state index, gets ``pslverr`` and is
ignored.

Installing a route runs an init command for its state index, reads the new
generation back, and writes the table entry with that generation. A PDU
still in flight with the old generation is then dropped as route replaced.
Moving an entry between slots, or rewriting it without an init, keeps its
state.

Order
-----

Keys of one ingress channel (one Ethernet port, or all CAN buses together)
are committed in arrival order. Commits of the five channels interleave in
an order the specification leaves free.

A frame sent to several destinations is handled by each independently, in
an order the specification leaves free. On one Ethernet port, frames of one
class leave in commit order. On a CAN bus, frames leave in priority order
as far as they wait in the queue together.

A secured 64-byte CAN PDU is decided at most 160 cycles after its last
byte, and every PDU of a tunnel frame at most 192 cycles after the frame's
last beat, with every port loaded. The CAN bound holds while at most four
secured CAN PDUs end within any 100 cycles, because all 16 buses share one
MAC issue slot of four lanes that issues one block every five cycles. More
secured CAN PDUs ending together are decided later, about 100 cycles more
for each further group of four.

The tunnel bound is not met in two cases. A frame whose secured PDUs need
more MAC blocks than its port's issue slot serves while the frame arrives
(for example 20 PDUs of 24 to 64 bytes) leaves its last PDUs waiting for a
lane. And when a secured PDU is rejected and the next PDU of its route was
predicted through it, that PDU's result does not stand whenever its
received bits give another candidate against the committed freshness,
which is always so with ``F = 0``. Its MAC is then computed again at the
head of its channel, the younger PDUs of the route are requested again
together and share the port's MAC lanes, and every entry behind them in
the channel waits. With ``F = 0`` each rejected PDU that is followed by
another PDU of its route in flight can cost about one MAC round. A rejected
PDU that is too short, has no loaded key, or whose candidate was beyond the
window delays nothing.

Counters
--------

Event counters are kept in two banks. The live bank counts while software
reads the shadow bank, and a snapshot swaps the two. Every counter is 32
bits wide and wraps at 2^32.

.. list-table:: Banked counters
   :header-rows: 1

   * - counter
     - counts
   * - route accept, per state index (0 to 4,183)
     - accepted outcomes of the route
   * - route drop, per state index
     - outcomes dropped at commit whose lookup hit, under the state index
       of the action found
   * - drops, per reason (1 to 13)
     - the same drops as ``DROP_CNT``
   * - transmit drops, per egress (0 to 19)
     - the same drops as ``TXDROP_CNT``
   * - accepts
     - accepted outcomes
   * - RX frames and RX bytes, per port (0 to 19)
     - Ethernet frames and CAN frames whose last beat was accepted on the
       port, whatever their outcome, and their length in bytes
   * - TX frames and TX bytes, per port
     - frames and CAN frames whose last beat was sent on the port without
       ``tuser`` or ``can_tx_error``, and their length in bytes
   * - time steps
     - cycles with ``time_step`` high

The length of an Ethernet frame counts the bytes of its beats, without FCS
and after padding on transmit. The length of a CAN frame is the data length
of its code. A frame longer than 65,535 bytes counts as 65,535 bytes.
Frames dropped at ingress and transmit drops are not route counts.
``DROP_CNT``, ``TXDROP_CNT`` and ``ACCEPT_CNT`` count from reset as before
and are not affected by snapshots. After reset both banks are zero.

Snapshots
~~~~~~~~~

A write to ``CNT_SNAP`` swaps the banks of every counter at one commit
boundary. Outcomes committed before that boundary are counted in the bank
that becomes the shadow bank, in the route counters and in the drop and
accept counters alike, and later outcomes in the new live bank. Other
events are counted in the bank that is live when they reach the register
unit, a few cycles after they happen. ``CNT_STATUS.SNAP_BUSY`` is high
from the write until every count of the old live bank has been stored,
which takes at most 200 cycles.

A snapshot does not clear the new live bank. A count stays in its bank
until a read returns it, so a count that was not read after one snapshot is
returned by a read after a later one, together with the newer counts. Every
count is returned by exactly one read, and reading every counter after each
snapshot gives the counts of each interval between snapshots.

Reading
~~~~~~~

A read of a global counter register returns its count from the shadow bank
and clears it. A write of a state index to ``ROUTE_CNT_CMD`` loads the
route's shadow counts into ``ROUTE_ACCEPT`` and ``ROUTE_DROP`` and clears
them. ``CNT_STATUS.ROUTE_BUSY`` is high until the values are loaded. The
read takes the commit slot of one outcome, like a state command.
``ROUTE_ACCEPT`` and ``ROUTE_DROP`` keep their values until the next route
read. A write of a state index above 4,183 gets ``pslverr`` and is ignored.

A snapshot and a read never overlap. A write to ``CNT_SNAP`` or
``ROUTE_CNT_CMD`` while ``SNAP_BUSY`` or ``ROUTE_BUSY`` is high, or before
``STATUS.INIT_DONE``, gets ``pslverr`` and is ignored. A read of a global
counter register while ``SNAP_BUSY`` is high, or before
``STATUS.INIT_DONE``, returns zero with ``pslverr`` and clears nothing.
Software therefore polls ``CNT_STATUS`` after a snapshot and before its
reads.

Drop log and interrupt
----------------------

Drop log
~~~~~~~~

The drop log keeps the 256 most recent drops in a ring for software to
read. Every drop that is counted in ``DROP_CNT`` is offered to the log:
drops at commit, drops at ingress (frames that formed no entry) and transmit
drops at a full egress queue. An entry holds the fields below, which a pop
loads into ``LOG_ENTRY0`` to ``LOG_ENTRY2``.

.. list-table:: Log entry
   :header-rows: 1

   * - field
     - register and bits
     - meaning
   * - VALID
     - ``LOG_ENTRY0`` 0
     - the pop found an entry
   * - REASON
     - ``LOG_ENTRY0`` 7:4
     - drop reason code
   * - SOURCE
     - ``LOG_ENTRY0`` 12:8
     - source port, or the egress port for an egress-full drop
   * - STATE_IDX
     - ``LOG_ENTRY0`` 28:16
     - for a drop at commit, the state index of the action that the lookup
       found, otherwise 0
   * - TIME
     - ``LOG_ENTRY1``, ``LOG_ENTRY2``
     - ``time_ns`` in the cycle the entry was written

The log writes at most one entry per cycle. Drops wait for it in three
queues: drops at commit (4 entries), drops at ingress (4 entries) and
egress-full drops (3 per egress port). The log serves the queues in turn in
the order commit, ingress, egress, starting after the queue it served last
and skipping empty queues. Within the egress queue the ports are served in
the same way, in port order from the port after the last one served. After
reset the commit queue and egress port 0 come first. A drop is written at
the earliest three cycles after the unit that dropped it reported it, and
drops reported in the same cycle enter their queues together.

A drop that finds its queue full in the cycle after it was reported gets no
entry. It is counted in ``LOG_LOST`` and sets ``LOG_OVERFLOW``, and it is
still counted in ``DROP_CNT``. A queue counts as full even when the log
takes an entry from it in the same cycle. When the log holds 256 entries, a
new entry replaces the oldest one and sets ``LOG_OVERFLOW``.

Software reads the log oldest first. A write to ``LOG_POP`` removes the
oldest entry and loads it into the entry registers with VALID set. When the
log is empty, it clears all three entry registers. The registers keep their
value until the next pop, so a read never changes the log. The pop takes
effect in the setup phase of its transfer: it takes the oldest entry written
before that cycle, and an entry written in that cycle is added after the
pop. A full log therefore loses nothing to an entry that arrives with a
pop. ``LOG_COUNT`` gives the number of entries held.

Interrupt
~~~~~~~~~

``irq`` is high when a bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``, one cycle after the bits are set.

.. list-table:: Interrupt status bits
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - DROP_LOGGED
     - an entry was written to the drop log
   * - 1
     - LOG_OVERFLOW
     - an unread entry was replaced, or a drop got no entry
   * - 2
     - CMD_DONE
     - a table or state command finished
   * - 3
     - TIME_STEP
     - ``time_step`` was high
   * - 4
     - KEY_DONE
     - a key load finished

A status bit is set at the end of the cycle of its event and stays set
until software writes a one to it. An event in the access phase of that write
keeps the bit set.

Reset and initialization
------------------------

``rst_n`` resets the whole block. During reset every ``tready`` and
``can_rx_ready`` is low, every ``tvalid`` and ``can_tx_valid`` is low, and
registers return to their reset values. After reset the block initializes
its tables, state and buffer (about 4,200 cycles) and then sets
``STATUS.INIT_DONE``. Until then ``CMD_BUSY`` and ``ST_BUSY`` read as one,
because the sweeps occupy the command paths. Initialization leaves every
table entry invalid and every route's generation, freshness and rate time
zero. While the block is in reset the register port still completes every
transfer with its one wait state, but with ``pslverr`` set and ``prdata``
zero, and a write has no effect. This holds for every transfer set up
before or in the cycle in which ``rst_n`` is deasserted. Registers other
than the commands and the global counters work from the first cycle after
reset. Receive ports accept beats from the cycle
after ``INIT_DONE`` is set.

A reset can cut a frame in both directions. After initialization each
Ethernet receive port and each CAN bus discards beats up to and including
the first last beat, because a stream has no start marker, so the first
frame received after a reset can be lost. Before its first frame, each
Ethernet transmit port sends one beat with ``tkeep`` 0x01, ``tlast`` and
``tuser`` set, and each CAN bus one beat with ``can_tx_last`` and
``can_tx_error`` set, which closes a frame the reset cut.
