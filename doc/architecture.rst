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
       round-robin commit, the route state memory with its three-cycle
       read-modify-write pipeline, and the route counters.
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
one write port), or ``cvy_ram_tp_packed``, a two-port RAM that stores
several narrow entries in one macro word. All three are behavioral in
simulation. When the macro mapping is selected for synthesis, an array of
more than 4,096 bits is tiled from the ASAP7 ``fakeram7`` macros (one-port,
no write mask) or the ``fakeregfile`` macros (one read and one write port,
with a write mask).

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
   * - key (``ing_key_valid``, ``ing_key``, ``ing_key_stamp``,
       ``ing_key_frac``)
     - Allocates the channel's next reorder entry and records the key and
       the start stamp with its fraction. Sent only in a cycle where
       ``sta_room`` of that channel is high, which guarantees a free entry.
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
message are in, the MAC request walk of its channel has passed it, and it
has no MAC request open and no new prediction pending. The heads of the five
queues are committed round robin, one per cycle. At commit the outcome is
decided in the order of the interface specification:

- an ingress reason other than ``RSN_NONE`` drops the entry with that
  reason;
- a lookup without a hit drops it as no route;
- the destination set is the action's bitmap, with the CAN bits cleared for
  an Ethernet frame; an empty set drops the entry as no route;
- a route generation other than the stored one drops it as route replaced;
- a secured PDU is dropped with the result's reason when the MAC unit found
  it too short or its key not loaded, and as MAC when its data was not
  stored, because it was then never sent to the MAC unit;
- a secured PDU whose MAC result does not stand is not committed but
  replayed (below), and otherwise it is dropped as freshness or MAC when
  those checks fail;
- the rate check drops it as rate;
- otherwise the entry is accepted, and a secured PDU sets the route's
  freshness to its candidate in the same write as the rate time.

A CAN PDU is secured when its lookup hit an action with a security profile
other than zero. Each channel has a request walk that passes its entries in
arrival order once their lookup result and PDU message are in, one plain
entry per cycle. A secured PDU with stored data stops the walk until its
request has been taken. A scan ahead of the walk picks the secured PDUs as
targets of a search pipeline of five stages, which can take a new target in
any cycle. The oldest PDU marked for a new prediction goes first once its
open result is in. A target counts as an uncommitted entry from the cycle
it is picked, so the target behind it already finds it. The search looks in
flops over the channel's reorder entries for the youngest older uncommitted
secured entry of the same state index whose MAC has not failed (below), the
predecessor, and the reference is then chosen as follows:

- without a predecessor, the committed freshness is read through the state
  pipeline as a read operation, which takes one commit slot like a state
  command and sees every commit ahead of it by forwarding;
- when the predecessor's candidate is in, the reference is its value for
  the next PDU (``mac_cand_next``);
- otherwise the request is chained to the predecessor and the MAC unit
  takes that value when the predecessor's candidate is formed.

A candidate of the predecessor that comes before the request is taken turns
the chain into that value, so a chained request always finds its
predecessor still in a lane. A predecessor that is still marked for a new
prediction sends the target back to be picked again, together with the
targets behind it, and a replay of the channel sends back every target not
yet taken. Fronts are then not picked for three cycles, so that a marked
predecessor given back with them is picked ahead of them. A target waits
in its stage while the stage ahead is full, and the last stage holds it
until there is room or its read is answered. One read is open per channel.
A predecessor committed while the target waits means the route has no
uncommitted older PDU left, and the committed freshness is read instead.

The oldest marked PDU is found from the marks of two cycles before. It is
claimed only if it is still marked, has no MAC request open and has not
been granted. The grant is tested against the head and retire pointers of
the cycle before, so neither pointer reaches the entry flags in the cycle of
the claim. A marked entry is not ready for commit in the next cycle, so an
entry marked two cycles before the claim cannot have been granted in the
last cycle, and the older test gives the same answer. A replay that moves
the head back can delay such a pick by one cycle.

The secured PDUs of one route are thus requested as they arrive, at most
one every two cycles in a channel, and the four lanes of the channel set
the pace of their MACs.

Requests leave one per cycle from a register, replays first. Because
``mac_req_room`` is a lane count that falls only through accepted requests,
a channel whose room was high in the previous cycle still has room, unless
it was sent a request in that cycle, and it is then skipped for one cycle.

The commit check uses the committed freshness ``L`` after forwarding, the
candidate ``V`` and the number of received bits ``F`` of the request. The
MAC result stands when ``V - 2^F <= L < V`` modulo 2^64. ``V - 2^F``,
``V - window`` and the masks of ``F`` are formed before the state read, so
the modify stage compares only: the stand check is two masked equalities
of the bits above ``F`` and a compare of the bits below, and because ``V -
L`` is then at most 2^32, the window check is the sign of ``L - (V -
window)`` over 34 bits.

A result that does not stand sends the entry back to the head of its
queue. The younger entries of its channel in the commit pipeline are
cancelled, one of them in the modify stage writing back the value it read,
and are granted again later. The entry is requested again with the replay
bit and reference ``L`` and commits when that result is in. The queue room
counts an entry until its outcome, not its grant, so the cancelled entries
keep their places.

A MAC result with reason MAC for a PDU without received bits (``F = 0``)
marks the younger uncommitted secured PDUs of its state index that have none
either for a new prediction, in the cycle after the result. The failed PDU
is passed over by every later search, so its successors are predicted from
its own reference. With ``F = 0`` a successor predicted through a PDU that
is then rejected never stands, because its candidate is one above the value
the committed freshness gives. Successors with received bits are not marked,
because their results still stand whenever their bits give the same value
against the unchanged committed freshness. The failed PDU cannot be granted
before the mark is taken, so a marked PDU is not in the commit pipeline.
Like a replay, such a result gives back every target in the search pipeline.
The result of a PDU that is already marked marks nothing.

A failed result against a wrong prediction does not decide its PDU. Its
result then does not stand at commit, and the PDU replays and marks its
successors again, so the outcome is still the sequential one. A PDU that is
too short, has no loaded key or has a candidate beyond the window marks
nothing, because its value for the next PDU is its own reference already.
Any other successor whose result does not stand is replayed by the commit
check.

When a secured PDU replays, the younger
uncommitted secured PDUs of its state index in the channel are marked for a
new prediction, whichever older candidate they were predicted from, and
their candidates are no longer used. Each of them, oldest first and once
its open result is in, is searched again as above and requested again with
the replay bit, chained to the replaying PDU and to each other, so they
leave back to back and their MACs are computed again in parallel lanes. The
replay sends the younger entries of its channel out of the commit pipeline
and holds the head, and a marked PDU is therefore never in the commit
pipeline.

Each failed MAC of an ``F = 0`` route still costs its younger PDUs one MAC
round, and consecutive failures cost one round each. These rounds run while
the frames arrive, so a successor in a later frame is usually decided soon
after its frame ends instead of replaying at the head. A successor with
received bits whose result does not stand follows the dropped PDU in the
commit pipeline and replays within a few cycles, with the committed
freshness as its reference and without a reference read.

The commit check is repeated on a replay's result. Another channel can
commit a PDU of the same state index while the replay runs, and the result
then does not stand again, so a replay can repeat for as long as that
continues. The interface specification therefore asks that secured routes
of different ingress channels do not share a state index.

For an entry with a stored handle, ``sta_ref_*`` writes the handle's
reference count: the number of destinations for an accepted entry, zero for
a drop, which frees the cells at once. An accepted entry leaves on
``sta_out_*`` with its destination set, its enqueue entry, its release mode
and its end stamp. Every commit, accepted or dropped, is reported on
``sta_ev_*``.

Route counters
~~~~~~~~~~~~~~

The route counters follow the commit in a read-modify-write pipeline of
their own, one operation per cycle. An outcome with a lookup hit leaves the
outcome stage (s7) as an update of its state index, which reads in s8,
increments the accept or the drop half of a 64-bit word in s9 and writes it
in s10. Each bank is a one-read, one-write RAM of 4,184 words, swept to zero
after reset beside the route state. An update reads the live bank, and
values still in s10 or being written are forwarded when both the bank and
the index match, so back-to-back updates of one route count at full rate.

A snapshot request (``csr_cnt_snap``) flips the live bank between two
updates in s8, and ``sta_cnt_swap`` is raised for one cycle together with
the first ``sta_ev_*`` event that counts in the new bank. The register unit
swaps its own banks on that pulse, so both split the outcomes at the same
commit. A route read (``csr_cnt_rd_*``) takes a commit slot like a state
command, after it in priority, travels the commit pipeline as a state read
and enters the counter pipeline in s8 as a read of the shadow bank that
writes zero. The counts return on ``sta_cnt_rd_*`` three cycles later. An
update of the old bank still in flight at a swap reaches such a read through
forwarding, because the forwarding compares the bank.

Global counters
~~~~~~~~~~~~~~~

The register unit keeps the global counters in the same scheme, in 75
words of two 32-bit halves per bank (frames and bytes of one port share a
word). Every unit reports its events to the register unit, which forms one
increment per word and cycle. Several events can reach one word in a cycle
(up to 20 transmit drops), so events are not queued one by one. Each word
has a pending count per bank instead, and a scan visits the 150 pending
counts in turn and moves a non-zero one into the read-modify-write pipeline
of the counter memory, at most one per cycle. A count therefore waits at
most 150 cycles, plus one cycle for each shadow read meanwhile, which is at
most one in three cycles. At 20 increments per cycle and 8 bytes per cycle
and port, plus one whole frame of up to 65,535 bytes, the pending counts
of 13 bits and the pending bytes of 17 bits cannot overflow, which a
checker confirms.

Frames are counted by monitors on the port handshakes, so the register
unit sees a frame whole without the ingress or egress units. An increment
takes the bank that is live in the cycle it is formed, and the register
unit swaps its live bank on ``sta_cnt_swap``, delayed as far as the
outcome events, so outcomes split at the same commit in both units. A
snapshot stays busy until the pending counts of the old bank are zero. A
shadow read is decoded in the setup phase of its transfer and goes ahead of
the scan, so its count leaves the counter memory in the first access cycle.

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
has been sent or dropped. Each Ethernet port ends in a two-entry output
register, so ``eth_tx_tready`` drives only flops. A port takes the next
frame from its class queues when the frame taken before has started at the
pacer. The class is thus chosen at most one frame ahead, and a stalled port
keeps its other frames in the class queues. With a buffer read latency of 8
to 16 cycles the next frame reaches the pacer 25 to 33 cycles after it is
taken, within the 40 cycles that a 60-byte frame occupies at 10 Gb/s, so
the port keeps line rate. All destinations share
``egr_ref_dec_*``, which
carries a handle and a count from 1 to 20 (``egr_ref_dec_count``), and the
buffer subtracts the count in one step. The cells return to the free list
when the count reaches zero.

Decrements wait in a pending table of one bit per handle and destination
(4,096 x 20 bits in flops). A destination sets its bit in the cycle after it
drops the frame or has sent it, and a CAN bus can set one bit for a drop and
one for a sent frame in the same cycle. A destination decrements a handle
once, and the handle is not stored again before that decrement has reached
the buffer, so a bit is never set twice. The table thus takes every
decrement when it occurs and cannot overflow under any load, however far
apart the destinations see the same frame. No destination waits for the
decrement port. The table flops have no reset. A flag that is set by reset
clears every row at the clock edges during and just after reset, and the
drain ignores the table until it is clear.

A drain reads the row of one handle per cycle, clears it in the same cycle
and sends the handle with the number of bits set as its count. Every
decrement of the handle that has arrived by then leaves in one transfer, and
a handle that waits longer collects more of them, so merging improves as
the buffer port falls behind. The handles are in 64 groups of 64. The drain
picks a group with a set bit round robin, then the next set handle of that
group after the one it took last, so every waiting handle is taken within
a bounded number of reads. The round-robin mask follows the pick a cycle
late to keep it off the arbiter's path, so a group is often picked twice in
a row.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - pick
     - a group from the registered vector of groups with a set bit, if the
       output queue has room for every decrement in flight
   * - view
     - the handles of that group with a set bit
   * - find
     - the next such handle, skipping the two taken in the last two cycles
       whose rows are not yet cleared in the view
   * - read
     - the row is read and cleared at one edge, so a bit set at that edge
       stays for the next read
   * - merge, count
     - the row's bits and their count, into an output queue of eight
       entries that feeds ``egr_ref_dec_*``

Release calendar
~~~~~~~~~~~~~~~~

``cvy_rel`` keeps every held outcome in one of 160 calendar FIFOs, one per
source port and delay class, and moves it shortly before it is due into a
release FIFO of each of its destinations. The release FIFOs are read in due
order, one entry per egress and cycle.

The sources are split into four source groups by the two low bits of the
port number, so that each group contains one Ethernet port and four CAN
buses (40 calendar FIFOs). Every group has its own arrays, free list, head
tree and mover, and moves one entry per cycle independently of the others.
Each egress has one release FIFO per group and one hold FIFO for immediate
outcomes.

.. list-table::
   :header-rows: 1

   * - structure
     - size
     - contents
   * - entry array, per group
     - 1,024 x 118 bits
     - due tag, destination set, enqueue entry
   * - link array, per group
     - 1,024 x 30 bits
     - address and due tag of the next entry of the same FIFO
   * - FIFO registers, per group
     - 40 x 41 bits
     - entry count, head address and due tag, tail address
   * - free list, per group
     - 1,024 x 10 bits
     - entries given back by the mover, behind a counter of never used ones
   * - release FIFO, per egress and group
     - 64 x 98 bits
     - due tag and enqueue entry, four words ahead of the array in a ring
   * - hold FIFO, per egress
     - 256 x 78 bits
     - immediate outcomes waiting for their egress

The due tag is the step epoch of the end stamp and the due time modulo
2^18 ns. Due times are compared as differences modulo 2^18, which is far
beyond the longest delay.

Pipeline
^^^^^^^^

The unit registers the low 18 bits of ``time_ns`` and the epoch once (the
time stage). Every leaf key and every release key is computed from this
register. The time step is the difference between the input and the
register, limited to 0 to 7. It is formed from the four low bits and a
compare of the others, and it is zero in the cycle of a jump. Each egress
registers a copy of the step beside its keys, and the step of the current
cycle only selects the release decision.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - s1
     - outcome registered, class delay selected, source group and FIFO
       number formed
   * - s2
     - due time (end stamp plus delay) registered. A delayed outcome of the
       current epoch takes a free entry of its group, is written to the
       entry array and linked behind its FIFO's tail, or becomes the head of
       an empty FIFO. Anything else goes on as an immediate outcome.
   * - leaf
     - key per calendar FIFO, the nanoseconds until its head is due
       (clamped to 0 to 1,023) and a bit that marks a FIFO under the mover,
       or none for an empty FIFO or a head of an older epoch
   * - tree (3 stages)
     - smallest key of the group's 40 leaves, one of four nodes per stage,
       with its FIFO number in binary and one-hot
   * - pick
     - the tree's result or the first FIFO of the flush vector, checked
       against the FIFO registers and registered with the head's address
   * - issue
     - the mover reads the entry and link arrays at a head (from the tree)
       or at the next entry of its chain
   * - move
     - the entry is given back to the free list and registered for the
       release FIFOs of its destinations, and the link names the next entry
   * - push
     - the entry is written into each release FIFO
   * - release key
     - per release FIFO, for its head and for the word behind it, the due
       time minus the time stage (signed, limited to -1,024 to 1,023, or
       -1,024 for an older epoch) and a near flag for a key of at most 14 ns
   * - enqueue
     - per egress, the offer with the smallest key goes to the enqueue
       register when it is due. With no offer near, or with a full hold
       FIFO, the oldest waiting immediate outcome goes

A release FIFO offers its head, or the word behind it in the cycle after
the head was taken. The taken head is popped in that cycle, so the release
decision reaches only the enqueue register and the register that selects
the offer. An offer's key was formed against the time two cycles back,
and the registered step brings it to the time of the previous cycle. The
offer is due when the rest does not exceed the step of the current cycle.
All keys of an egress have the same reference, so the offer with the
smallest key is chosen from registers, and whenever any offer is due, this
one is. The decision is formed for each of the eight step values, and the
step from ``time_ns`` selects it. A held entry is therefore in the enqueue
register at the first edge whose time has reached its due time, when its
egress is idle. The ring keeps three words with keys while it is read in
every cycle, so entries of one release FIFO that are due together leave in
consecutive cycles.

Immediate outcomes give way while an offer at their egress is near, so
that the hold FIFO is decided from registers. The egress can then stay
idle for up to seven cycles before a due time. An immediate outcome reaches
the enqueue register three cycles after it is offered when no offer at its
egress is near.

Immediate outcomes wait in the hold FIFO of their egress while due held
entries take it. The hold FIFO counts as full from 254 entries, with the
flag registered from its count, and a full hold FIFO takes the egress
ahead of the release FIFOs. It then loses at least as many entries as it
gains, so it never overflows and no outcome is dropped. The held entries
due at that egress wait meanwhile and leave late.

Mover
^^^^^

The mover picks the tree's result when its key is below the window of
128 ns, the FIFO is not under the mover, and the FIFO's head has not been
written for five cycles, so that the tree has seen it. A newer head is
skipped, because taking it could overtake a head of another FIFO. The pick
is issued in the next cycle if the group's release FIFOs have room and no
chain goes on.

A FIFO under the mover keeps showing the due time at which it was taken,
with its marking bit set, until its new head is in its leaf. This bounds
the entries behind it, so the tree offers no head due after them in the
meantime. A marked result is not taken, and a ready head of the same due
time sorts ahead of it. The tree thus offers a new FIFO about every six
cycles, which limits how many separate due times a group can move.

After a take, the mover reads the next entry of the same FIFO in every
cycle without waiting for the decision, and the read counts only if the
chain goes on. The link is read only while the FIFO's count shows an entry
behind the one under the mover, so the mover never reads past the tail,
where a link is stale and its tag can match by chance. With such an entry,
the chain goes on while the next entry has the same due tag (the PDUs of
one tunnel frame), or while both are of an older epoch and no current head
is due within 48 ns. When the chain stops, the FIFO's head registers are
loaded from the registered link one cycle later. The FIFO still holds the
entry that the link names, so no arrival can become its head in that
cycle. A chain that runs out of entries leaves the head registers as they
are, and the next arrival becomes the head. A chain that stops while its
FIFO holds more entries costs one cycle for the speculative read. The
checkers keep their own map of the entries in use and assert that the head
of every FIFO outside the mover names one. A pick due within 48 ns is kept over that cycle, because
its FIFO is marked as under the mover and the tree cannot offer it again
at once.

The count of each calendar FIFO decides whether it is empty. An arrival
compares against the count less the entry that the mover moves in that
cycle, so an arrival either links behind an entry that stays or becomes the
head, never both. A link written in the cycle that the mover reads the same
address is forwarded from a register, because the array returns the old
word.

Ordering rule
^^^^^^^^^^^^^

An entry decided within the decision bound reaches the unit at least
150 ns before it is due (the lead), and the mover takes no entry earlier
than 128 ns before it is due. An arrival is visible to the mover's tree
eight cycles (13 ns) after it is offered. Every entry already moved is
therefore due no later than any entry with its lead still to come, and
each mover takes heads in order of due time. As a
result, within one epoch, an entry pushed into a release FIFO behind an
entry that is not yet due has a due time no earlier than that entry's,
unless it was stored less than 128 ns before its due time. Such a late
entry waits only behind entries due less than 128 ns after it was stored,
because every entry moved before it became visible was taken within the
window of that time. The checkers assert this for every release FIFO and
every mover against the store time of the moved entry, and the formal
harness checks it for a mover.

The per-egress choice of the smallest key among the four release FIFOs
makes each egress serve its entries in due order, so an entry waits only
for entries at the same egress that are due no later than it.

Time steps
^^^^^^^^^^

An outcome whose stamp carries an older epoch than the time stage is
released at once. Release FIFO heads of an older epoch are due at once
and go ahead of current heads. Calendar FIFOs whose head is of an older
epoch are marked in a flush vector per group. When the tree offers no
current head due within 48 ns, the mover takes the first marked FIFO and
runs through its consecutive older entries at one per cycle, so each group
drains its held entries at one per cycle, four per cycle over the unit.
A current head due within 48 ns stops the chain and takes the mover first,
so the flush does not hold the new epoch back. An older entry pushed
behind such an entry waits for it at most 48 ns. A full group drains in
about 1,100 cycles, and no more than two further steps may come meanwhile,
because the epoch is two bits wide.

Capacities
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - limit
     - value
     - when exceeded
   * - held entries per group
     - 1,024
     - the outcome is released at once as an immediate outcome
   * - entries of one group due within the window of 128 ns, over all its
       FIFOs
     - about 60
     - later ones are moved after their due time and leave late, by about
       one cycle for each entry beyond the limit
   * - separate due times of one group
     - one per six cycles on average over the window
     - later ones are moved after their due time and leave late
   * - entries in a release FIFO
     - 56 (of 64)
     - the group's mover stops until that FIFO drains, which delays the
       group's other egresses
   * - immediate outcomes waiting at an egress
     - 254 (of 256)
     - the hold FIFO takes the egress ahead of due held entries, which
       leave late
   * - lead of an arriving entry
     - 150 ns
     - the entry can wait behind entries due after it, but only behind
       those due less than 128 ns after it is stored, so it leaves no later
       than an entry due 150 ns after its arrival

Thirty-two PDUs from each Ethernet port due together (128 entries) take 32
cycles of each group's mover and reach the release FIFOs before their due
time.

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
they are. A profile write takes effect for PDUs picked for their first MAC
request after it. Key loads go from ``cvy_csr`` to ``cvy_mac`` on
``csr_key_*``, and ``mac_key_done`` ends the command.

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

cvy_sta sends the freshness reference (its prediction) with the request, or
names an older request of the same channel whose value for the next PDU is
the reference. The unit reconstructs the full freshness value against that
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
     - freshness reference ``L``, unless chained
   * - ``sta_mac_req_chain``
     - 1
     - the reference is the value for the next PDU of the open request
       ``sta_mac_req_prev`` of the same channel
   * - ``sta_mac_req_prev``
     - 6
     - reorder entry of that request
   * - ``mac_req_room``
     - 5
     - per channel, a lane is free

A replay is an ordinary request on the same handle with the replay bit
set, so the PDU's cells must stay allocated until its last result. Requests
of one channel take lanes in arrival order, but their results can return in
another order and are matched by tag. A request takes the free lane of its
channel whose turn comes first once the request's first cell can be in,
which is 10 cycles after the request when the buffer answers within 6
cycles. A first cell that comes later can miss that turn and wait for the
lane's next one.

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
   * - ``mac_cand_next``
     - 64
     - value for the next PDU of the route: ``V`` when ``mac_cand_use`` is
       high, otherwise the request's reference

A chained request looks up, in the cycle after it is taken, the busy lane
of its channel that holds the request it names. That lane's value for the
next PDU becomes the new lane's reference at allocation when its candidate
is already formed, and otherwise in the cycle its candidate is sent. Chains
of any length resolve one after another in this way. A candidate is sent 8
cycles after the buffer response of the PDU's last cell, long before its
MAC, when the lane's reference is known by then. A lane whose last cell
comes first keeps its four freshness bytes and is started once its
reference is in, in a cycle without a cell response, and so is a PDU that
reads no cell, with ``mac_cand_use`` low and ``mac_cand_fresh`` zero. The
lane stores the value and the window check with it. A block that holds
only data ID and payload is issued as soon as the cell it reads is in, so
the first two blocks of a two-cell PDU do not wait for the second cell, and
those of a chained request do not wait for the reference. The first block
that holds freshness bytes and every block after it wait for the
candidate, which comes only after every cell. When a lane cannot issue in
the turn in which its previous block returns, because its next block is
not ready or a key load took the slot, the returned value is parked (one
block per lane) and added to the lane's next block. The result follows the
candidate by at least one block pass. A PDU that reads no cell takes its
result slot only after its candidate. The reference reported with the
result is the one the lane used.

The MAC unit reads cells through a read port of its own.

.. list-table:: Frame buffer read port of ``cvy_mac``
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

The frame buffer has one read port. ``cvy_buf_rdmux`` shares it between
the egress and the MAC unit. When both wait, their requests are taken in
turn, and a request that the buffer has not taken is offered again
unchanged. The buffer answers in request order, so the mux records the
requester of each read it passes on in a FIFO of eight entries and routes
every response by the oldest entry. The egress responses thus keep their
order. The mux holds requests back while eight reads are in flight, which
the buffer's read pipeline (at most five) never reaches. The ports of
``cvy_buf`` and ``cvy_egr`` stay as they are, and the top connects the
buffer's read port to the ``mux_rd_req_*``, ``buf_rd_req_ready`` and
``buf_cell_rsp_*`` signals.

.. list-table:: ``cvy_buf_rdmux`` ports
   :header-rows: 1

   * - signals
     - width
     - meaning
   * - ``egr_rd_req_valid``, ``egr_rd_req_ready``, ``egr_rd_req_cell``,
       ``egr_rd_req_tag``
     - 1, 1, 12, 6
     - egress read request, as at the buffer
   * - ``buf_rd_rsp_valid``, ``buf_rd_rsp_tag``, ``buf_rd_rsp_data``,
       ``buf_rd_rsp_next``
     - 1, 6, 256, 12
     - egress response, in request order
   * - ``mac_rd_req_valid``, ``mac_rd_req_ready``, ``mac_rd_req_cell``,
       ``mac_rd_req_tag``
     - 1, 1, 12, 6
     - MAC unit read request
   * - ``buf_mac_rsp_valid``, ``buf_mac_rsp_tag``, ``buf_mac_rsp_data``,
       ``buf_mac_rsp_next``
     - 1, 6, 256, 12
     - MAC unit response
   * - ``mux_rd_req_valid``, ``buf_rd_req_ready``, ``mux_rd_req_cell``,
       ``mux_rd_req_tag``
     - 1, 1, 12, 6
     - request to the buffer's ``egr_rd_req_*`` port
   * - ``buf_cell_rsp_valid``, ``buf_cell_rsp_tag``, ``buf_cell_rsp_data``,
       ``buf_cell_rsp_next``
     - 1, 6, 256, 12
     - response from the buffer's ``buf_rd_rsp_*`` port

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
     - one cycle, in which the key is written

A key load encrypts the zero block and stores ``K1`` beside the key. It
takes the next calendar slot, whatever that slot's lane is doing. A lane in
the middle of a PDU keeps the chain value that returns in the lost slot and
issues its block one turn later, so a load costs one lane one turn.
``mac_key_done`` is high 29 cycles after the cycle of ``csr_key_valid``,
under any load. Keys cannot be read back. A lane copies its key and ``K1``
when it takes a request, so a request accepted in the cycle of
``mac_key_done`` or later uses the new key, and one accepted earlier uses
the old key throughout.

The result leaves the unit in the cycle after the last block comes out of
the cipher. With a read latency of 6 cycles and an idle unit, a 64-byte
PDU on the CAN channel takes 97 to 101 cycles from request to result when
its message is four blocks long, and 117 to 121 cycles when it is five
blocks long, depending on the calendar phase. With 64-byte PDUs queued on
all five channels and a read latency of 4 to 10 cycles, each channel
sustains about 0.18 blocks per cycle.
