Cavy-GW architecture
====================

Cavy-GW is a store-and-forward match-action gateway between 16 CAN FD buses
and four Ethernet ports. Every Ethernet frame and every CAN PDU becomes one
key. The key is looked up, the outcome is decided at a single commit point in
arrival order per ingress channel, and an accepted frame is handed to the
egress queues of its destinations. Frame data stays in one shared frame
buffer from ingress until the last destination has sent it.

The block has one clock (``clk``) and one asynchronous active-low reset
(``rst_n``) that is released through ``cvy_sync_reset``. Every port is
synchronous to ``clk``. The reference implementation targets 600 MHz on
ASAP7, so every stage is budgeted at about 15 levels of logic.

Data flow
---------

::

   eth rx x4 --+                        +--> cvy_mac (later: AES pipeline)
   can rx x16 -+--> cvy_ing --msgs--> cvy_sta --keys--> cvy_lkp
               |       |                 |  <--results--+
               |       | cells, descs    | outcomes
               |       v                 v
               |    cvy_buf <--------- cvy_rel --> cvy_egr --> eth tx x4
               |   (frame buffer) <----------------- |         can tx x16
               +-- time, apb --> cvy_csr (registers, table commands, counters)

Five ingress channels carry keys: one per Ethernet port (channels 0 to 3)
and one for all 16 CAN buses (channel 4). Entries of one channel stay in
arrival order from the parser to the commit. Every key contains its source
port, which a ternary mask cannot hide, so every route belongs to one
channel and per-route order is per-channel order.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - contents
   * - ``cvy_ing``
     - Four Ethernet RX adapters and parsers, the tunnel PDU splitter, the
       CAN RX adapter for 16 buses, start and end stamps with the step epoch,
       cell writes into ``cvy_buf`` and the per-channel message streams to
       ``cvy_sta``.
   * - ``cvy_buf``
     - 4,096 cells of 32 bytes in banked one-port RAM, cell links, the free
       list, per-frame descriptors and reference counts.
   * - ``cvy_lkp``
     - Two hashed exact-match ways of 2,048 rows with two entries per row,
       the 64-entry ternary table, 24 default actions, the priority merge
       and the table command port.
   * - ``cvy_sta``
     - The per-channel reorder queues, the lookup request arbiter, the
       round-robin commit, and the route state memory with its three-cycle
       read-modify-write pipeline.
   * - ``cvy_rel``
     - The release path into the per-egress enqueue ports.
   * - ``cvy_egr``
     - 16 CAN transmit queues sorted by identifier with their engines, four
       Ethernet ports with four class queues each, Ethernet TX engines with
       VLAN rewrite and pacing, and four tunnel packers.
   * - ``cvy_csr``
     - The APB4 slave, configuration registers, table commands, event
       counters and the interrupt.

RAMs sit behind ``cvy_ram_sp`` (one port) and ``cvy_ram_tp`` (one read and
one write port). Both are behavioral in simulation. When the macro mapping
is selected for synthesis, an array of more than 4,096 bits is tiled from
the ASAP7 ``fakeram7`` macros (one-port, no write mask) or the
``fakeregfile`` macros (one read and one write port).

Shared definitions
------------------

Widths, field positions, states and drop reasons are localparams in
``rtl/include/cvy_defs.vh``. Register offsets and fields are in
``rtl/include/cvy_regs.vh``, and the two exact-match hash functions in
``rtl/include/cvy_hash.vh``. Every module includes these files inside its
body, so module headers list port names only and declare the ports after
the include. The layouts of keys, actions and table entries are those of
the interface specification.

The descriptor that ``cvy_ing`` writes for every stored frame or PDU and
``cvy_egr`` reads back holds the length, the kind (Ethernet frame or CAN
PDU), the original bus number, IDE, the identifier, FDF, BRS, ESI and the
low 32 bits of the start stamp (``DESC_*`` fields).

The egress enqueue entry that ``cvy_sta`` forms at commit and ``cvy_rel``
delivers holds the handle, the kind, the length, the effective IDE and
identifier (after rewrite), the VLAN operation with VLAN ID and PCP, the
Ethernet class and the source port (``ENQ_*`` fields).

Interfaces between units
------------------------

Every interface is named after its producer. A transfer with ``valid`` and
``ready`` happens in a cycle where both are high. An interface without
``ready`` is always accepted. Per-channel or per-port signals are packed
vectors, element ``i`` in bits ``[i*W +: W]``.

Ingress to frame buffer
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signals
     - rule
   * - ``buf_free_valid``, ``buf_free_cell``, ``ing_free_pop``
     - The head of the free list. A pop in a cycle with ``buf_free_valid``
       high takes ``buf_free_cell``. One pop per cycle is sustained.
   * - ``ing_cell_wr_*``
     - Writes 32 bytes (byte 0 in bits 7:0) into a cell the ingress owns,
       together with the link to the next cell of the same frame, which
       the ingress has already popped. The link of a frame's last cell is
       ignored. ``ready`` may be low for a bank conflict.
   * - ``ing_desc_wr_*``
     - Writes the descriptor of a stored frame or PDU, indexed by its handle
       (its first cell). It is written before or in the cycle of the PDU
       message that names the handle.
   * - ``ing_abort_*``
     - Returns ``ncell`` cells of a chain starting at ``handle`` to the
       free list. The links of the first ``ncell - 1`` cells must have been
       written. Used for frames dropped at ingress.

Ingress to order and state
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel carries three kinds of message, each with its own strobe. Any
of them can occur in the same cycle, and they then take effect in the order
key, PDU, end.

.. list-table::
   :header-rows: 1

   * - message
     - rule
   * - key (``ing_key_valid``, ``ing_key``, ``ing_key_stamp``)
     - Allocates the channel's next reorder entry and records the key and
       the start stamp. Sent only in a cycle where ``sta_room`` of that
       channel is high, which guarantees a free entry.
   * - PDU (``ing_pdu_*``)
     - Completes the oldest entry of the channel that has no PDU message
       yet: handle and whether one was stored, length in bytes, and an
       ingress drop reason (``RSN_NONE`` when the data was stored).
   * - end (``ing_end_*``)
     - Closes every entry of the channel that has had its key but no end
       message: the frame's drop reason (``RSN_NONE`` for a good frame,
       otherwise RX error, tunnel format, length or reorder full) and the
       end stamp. Every entry it closes has had its PDU message.

An entry's ingress reason is its PDU reason if that is not ``RSN_NONE``,
otherwise its end reason. A frame or PDU that gets no entry (no key formed,
no room in the reorder queue) is dropped at ingress and reported once on
``ing_drop_*`` with its reason and source port.

Lookup
~~~~~~

``cvy_sta`` sends one key per cycle on ``sta_lk_*`` with a tag naming the
channel and entry. ``lkp_lk_ready`` is low only in the cycle where a table
command uses the way RAMs. Results return on ``lkp_rsp_*`` in request
order, at a fixed latency of at most 12 cycles counted in accepted cycles,
with the hit kind (none, exact, ternary, default) and the action.

``cvy_csr`` drives table commands on ``csr_tbl_*`` (write, read or
invalidate, of an exact slot, a ternary entry or a default action). The
lookup raises ``lkp_tbl_done`` for one cycle when a command has finished,
and for a read presents the entry on ``lkp_tbl_rd_*`` in that cycle. A key
sent after ``lkp_tbl_done`` sees the new entry. A key in flight meanwhile
sees the entry wholly old or wholly new.

Commit
~~~~~~

An entry is ready when its lookup result, its PDU message and its end
message are in. The heads of the five queues are committed round robin, one
per cycle. At commit the outcome is decided:

- an ingress reason other than ``RSN_NONE`` drops the entry with that
  reason;
- a lookup without a hit drops it as no route;
- the destination set is the action's bitmap, with the CAN bits cleared for
  an Ethernet frame; an empty set drops the entry as no route;
- otherwise the entry is accepted.

For an entry with a stored handle, ``sta_ref_*`` writes the handle's
reference count: the number of destinations for an accepted entry, zero for
a drop, which frees the cells at once. An accepted entry leaves on
``sta_out_*`` with its destination set, its enqueue entry, its release mode
and its end stamp. Every commit, accepted or dropped, is reported on
``sta_ev_*``.

Release and egress
~~~~~~~~~~~~~~~~~~

``cvy_rel`` delivers each outcome on ``rel_enq_*``, one enqueue port per
egress (CAN buses 0 to 15, Ethernet ports 16 to 19). An egress never refuses
an enqueue. A full queue drops the frame for that destination only, which
decrements the reference count once and is reported on ``egr_drop_valid``.

``cvy_egr`` reads cells and descriptors through ``egr_rd_*`` and
``egr_desc_rd_*``. Each request carries a tag that returns with its
response, and responses come back in request order. Each destination
decrements the reference count once, when it has sent the frame or dropped
it. A PDU packed into a tunnel frame is decremented when that tunnel frame
has been sent or dropped. All destinations share ``egr_ref_dec_*``, which
carries a handle and a count from 1 to 20 (``egr_ref_dec_count``), and the
buffer subtracts the count in one step. In each cycle ``cvy_egr`` takes one
destination's pending decrement together with every other destination's
pending decrement of the same handle, so a frame that many full queues drop
at once costs one transfer. A destination whose pending handle has already
been decremented by others is taken first, so that it falls back in step
with them. The cells return to the free list when the count reaches zero.

Initialization
~~~~~~~~~~~~~~

After reset every unit with a sweep (buffer free list, table valid bits,
route state, queues) raises its ``*_init_done`` when finished. ``cvy_csr``
combines them into ``init_done`` and ``STATUS.INIT_DONE``. Until then the
ingress holds every RX ready low, and table commands report busy.

Security configuration
~~~~~~~~~~~~~~~~~~~~~~

``cvy_csr`` drives the 16 security profiles to ``cvy_sta`` as packed
vectors, profile ``n`` in element ``n``: ``cfg_sec_mac_len`` (5 bits),
``cfg_sec_fresh_len`` (3 bits), ``cfg_sec_fresh_bits`` (6 bits) and
``cfg_sec_window`` (32 bits). The values are already limited to their
ranges as the interface specification states, so ``cvy_sta`` uses them as
they are. A profile write takes effect for requests sent after it. Key
loads go from ``cvy_csr`` to ``cvy_mac`` on ``csr_key_*``, and
``mac_key_done`` ends the command.

MAC unit ports
~~~~~~~~~~~~~~

``cvy_mac`` verifies secured CAN PDUs for ``cvy_sta``. It shares one AES-128
pipeline of exactly 20 cycles among 20 lanes on a fixed calendar. Lane ``l``
(0 to 19) serves channel ``l mod 5`` and may issue one block in every cycle
whose count modulo 20 equals ``l``, counted from the release of reset, so
each channel owns four lanes and the result of a block returns in the
lane's next issue cycle, where it chains into the lane's next block. A
lane takes a whole PDU: it reads the PDU's cells, forms the CMAC message
(data ID, payload, full freshness value, padding) block by block, and
issues one block per calendar turn. An Ethernet channel thus has at most
0.2 blocks per cycle, and the CAN channel shares the same 0.2 among its 16
buses.

cvy_sta computes the freshness reference (its prediction) and sends it with
the request. The unit reconstructs the full freshness value against that
reference, checks the window and compares the MAC. A request is accepted
only for PDUs of at most 64 bytes (two cells), which covers every CAN PDU.

.. list-table:: Request from ``cvy_sta``
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``sta_mac_req_valid``
     - 1
     - request, sent only in a cycle where ``mac_req_room`` of its channel
       is high
   * - ``sta_mac_req_chan``
     - 3
     - ingress channel
   * - ``sta_mac_req_tag``
     - 9
     - reorder entry, returned with the result
   * - ``sta_mac_req_replay``
     - 1
     - the request repeats an earlier one with a new reference, returned
       with the result
   * - ``sta_mac_req_handle``
     - 12
     - first cell of the PDU
   * - ``sta_mac_req_len``
     - 11
     - PDU data length in bytes, at most 64
   * - ``sta_mac_req_mac_len``
     - 5
     - truncated MAC length in bytes, 3 to 16
   * - ``sta_mac_req_fresh_len``
     - 3
     - truncated freshness length in bytes, 0 to 4
   * - ``sta_mac_req_fresh_bits``
     - 6
     - freshness bits sent, 0 to 8 times the freshness length, in the low
       bits of the freshness bytes (most significant byte first)
   * - ``sta_mac_req_window``
     - 32
     - acceptance window
   * - ``sta_mac_req_key_idx``
     - 6
     - key index
   * - ``sta_mac_req_data_id``
     - 16
     - data ID
   * - ``sta_mac_req_ref``
     - 64
     - freshness reference ``L``
   * - ``mac_req_room``
     - 5
     - per channel, a lane is free

A replay is an ordinary request on the same handle with the replay bit
set, so the PDU's cells must stay allocated until its last result. Requests
of one channel take lanes in arrival order, but their results can return in
another order and are matched by tag.

.. list-table:: Result to ``cvy_sta``, one per request, at most one per cycle
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``mac_res_valid``
     - 1
     - result, always accepted
   * - ``mac_res_chan``, ``mac_res_tag``, ``mac_res_replay``
     - 3, 9, 1
     - as in the request
   * - ``mac_res_pass``
     - 1
     - the leading MAC-length bytes of the tag equal the received MAC
   * - ``mac_res_reason``
     - 4
     - ``RSN_NONE``, ``RSN_SHORT_SECURED``, ``RSN_INVALID_KEY``,
       ``RSN_FRESHNESS`` or ``RSN_MAC``, in this order of precedence
   * - ``mac_res_fresh``
     - 64
     - candidate ``V``, valid unless the reason is too short or invalid
       key
   * - ``mac_res_ref``
     - 64
     - reference used

``V`` is the smallest value above the reference whose low bits equal the
received bits (reference plus one when no bits are sent), computed modulo
2^64. The window check passes when ``V - L`` does not exceed the window. The
tag is compared over all 16 bytes under a mask, whatever the MAC length.
A PDU shorter than its freshness and MAC bytes, or whose key index has
never been loaded, is not read from the frame buffer and takes one
calendar slot of its lane for its result.

.. list-table:: Candidate to ``cvy_sta``, one per request, at most one per cycle
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``mac_cand_valid``
     - 1
     - candidate known, always accepted; sent in the cycle of the request's
       result or earlier
   * - ``mac_cand_chan``, ``mac_cand_tag``
     - 3, 9
     - as in the request
   * - ``mac_cand_fresh``
     - 64
     - candidate ``V``
   * - ``mac_cand_use``
     - 1
     - ``V`` may serve as a prediction: the PDU is long enough, its key is
       loaded and ``V - ref`` does not exceed the window

The candidate is known a few cycles after the PDU's cells have been read,
long before its MAC. ``cvy_sta`` sends a secured PDU's request only when
every older uncommitted secured PDU of the same state index in its channel
has its candidate, and predicts the reference from the youngest of those
whose ``mac_cand_use`` was set, or from the committed freshness when there
is none. Same-route PDUs are therefore requested a few cycles apart, while
their MACs run in parallel lanes.

The frame buffer has one read port. ``cvy_buf_rdmux`` shares it between
the egress (``egr_rd_*``) and the MAC unit (``mac_rd_*``), alternating when
both wait, and returns each response to its requester. It does not change
the buffer's ports or the order of the egress responses.

.. list-table:: Frame buffer read port
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``mac_rd_req_valid``, ``mac_rd_req_ready``
     - 1, 1
     - read request; the request does not change while it waits
   * - ``mac_rd_req_cell``
     - 12
     - cell to read
   * - ``mac_rd_req_tag``
     - 6
     - lane times two plus the cell's position in the PDU (0 or 1)
   * - ``buf_mac_rsp_valid``, ``buf_mac_rsp_tag``
     - 1, 6
     - response with the request's tag, always accepted, in any order
   * - ``buf_mac_rsp_data``, ``buf_mac_rsp_next``
     - 256, 12
     - the cell's 32 bytes (byte 0 in bits 7:0) and its link

The second cell of a PDU is requested when the first returns, from its
link, and goes ahead of first cells waiting for the port.

.. list-table:: Key load from ``cvy_csr``
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``csr_key_valid``, ``mac_key_ready``
     - 1, 1
     - key load command; one command at a time
   * - ``csr_key_index``
     - 6
     - key index
   * - ``csr_key_value``
     - 128
     - AES-128 key, first key byte in bits 127:120
   * - ``mac_key_done``
     - 1
     - one cycle when the key is stored

A key load encrypts the zero block in a calendar slot that its lane leaves
idle and stores ``K1`` beside the key. Keys cannot be read back. A lane
copies its key and ``K1`` when it takes a request, so a request accepted in
the cycle of ``mac_key_done`` or later uses the new key, and one accepted
earlier uses the old key throughout. A key load can wait while every lane
issues in every slot.

With a read latency of 6 cycles and an idle unit, a 64-byte PDU (four or
five blocks) on the CAN channel takes 106 to 147 cycles from request to
result, depending on the calendar phase and the profile. With 64-byte PDUs
queued on all five channels and a read latency of 4 to 10 cycles, each
channel sustains about 0.15 blocks per cycle.
