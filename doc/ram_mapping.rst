RAM mapping
===========

Every memory of the design is an instance of ``cvy_ram_sp`` (one port),
``cvy_ram_tp`` (one read and one write port) or ``cvy_ram_tp_packed`` (one
read and one write port, several entries to a macro word). In simulation and
lint every wrapper holds a behavioral array. When the define ``CVY_MACROS``
is set for synthesis, an array of more than 4,096 bits is built from macros
of the ASAP7 platform, ``fakeram7`` macros for ``cvy_ram_sp`` and
``fakeregfile`` macros for the two-port wrappers. An array of 4,096 bits or
fewer stays in flops in both builds.

Wrapper ports
-------------

Neither wrapper has a reset, and the contents start unknown, so every user
initializes its array by a sweep after reset.

.. list-table:: ``cvy_ram_sp #(.DEPTH(D), .WIDTH(W))``
   :header-rows: 1

   * - port
     - width
     - function
   * - ``clk``
     - 1
     - clock
   * - ``en``
     - 1
     - access in this cycle
   * - ``we``
     - 1
     - the access is a write
   * - ``addr``
     - clog2(D)
     - word address
   * - ``wdata``
     - W
     - write data
   * - ``rdata``
     - W
     - data of the last read, valid the cycle after it; a write leaves it
       unchanged

.. list-table:: ``cvy_ram_tp #(.DEPTH(D), .WIDTH(W))``
   :header-rows: 1

   * - port
     - width
     - function
   * - ``clk``
     - 1
     - clock of both ports
   * - ``rd_en``, ``rd_addr``
     - 1, clog2(D)
     - read of one word
   * - ``rd_data``
     - W
     - data of the last read, valid the cycle after it
   * - ``wr_en``, ``wr_addr``, ``wr_data``
     - 1, clog2(D), W
     - write of one word

A read and a write of the same address in one cycle of ``cvy_ram_tp``
return the old word.

``cvy_ram_tp_packed #(.DEPTH(D), .WIDTH(W), .LANES(L))`` has the ports and
the timing of ``cvy_ram_tp``, and ``DEPTH`` counts entries of ``W`` bits.
``L`` must be a power of two of at least 2. In the macro build it stores
``L`` entries side by side in one word, entry ``a`` in lane ``a mod L`` of
word ``a / L``. A write drives the entry into every lane and sets the
register file write mask over its own lane only, so no read-modify-write is
needed and a write never disturbs the other entries of its word. A read and
a write of the same entry in one cycle return the old entry, and a write to
another lane of the word being read leaves the read entry as it was.

Choice of macro
---------------

Each wrapper picks its macro from the ``DEPTH`` and ``WIDTH`` parameters
with a constant function and a generate block. For every macro of its kind
it counts the tiles, ceil(D / words) times ceil(W / bits), and charges each
tile the LEF outline grown by a 2 um keep-out ring on every side. The macro
with the smallest total wins. A tie goes to the macro with fewer tiles, then
to the earlier one in the table below. The ring stands for the halo and the
pin routing that every macro needs, and it keeps the rule from preferring
many small macros over one large one of the same area.

.. list-table:: Macros and the footprint charged per tile
   :header-rows: 1

   * - macro
     - words x bits
     - outline (um)
     - charged (um\ :sup:`2`)
   * - ``fakeram7_64x21``
     - 64 x 21
     - 5.51 x 11.20
     - 144
   * - ``fakeram7_64x25``
     - 64 x 25
     - 13.11 x 6.00
     - 171
   * - ``fakeram7_64x28``
     - 64 x 28
     - 14.63 x 6.00
     - 186
   * - ``fakeram7_64x256``
     - 64 x 256
     - 33.25 x 46.80
     - 1,892
   * - ``fakeram7_128x64``
     - 128 x 64
     - 16.72 x 21.60
     - 530
   * - ``fakeram7_256x32``
     - 256 x 32
     - 8.36 x 42.00
     - 568
   * - ``fakeram7_256x34``
     - 256 x 34
     - 8.93 x 42.00
     - 594
   * - ``fakeram7_256x256``
     - 256 x 256
     - 33.25 x 84.00
     - 3,278
   * - ``fakeram7_2048x39``
     - 2048 x 39
     - 20.33 x 166.60
     - 4,150
   * - ``fakeregfile_32x46``
     - 32 x 46
     - 6.08 x 16.80
     - 209
   * - ``fakeregfile_64x64``
     - 64 x 64
     - 8.36 x 28.00
     - 395
   * - ``fakeregfile_128x64``
     - 128 x 64
     - 8.36 x 33.60
     - 464

``cvy_ram_tp_packed`` applies the rule of the register files to an array of
ceil(D / L) words of L x W bits. The charged figure is truncated to whole
square micrometres, as the constant function computes it. The outlines are those of the platform LEF
files. With this rule a 256 x 256 array is one ``fakeram7_256x256``, a
2,048 x 163 array is five ``fakeram7_2048x39`` side by side, and a 4,096-word
array of up to 64 bits is 32 ``fakeregfile_128x64``.

Tiling
------

Tiles are arranged in rows by the high address bits and in columns by slices
of the word, the last column padded with zeros. Only the row addressed by an
access is enabled (``ce_in`` or ``ren_in`` and ``wen_in``). The write mask
of the register files is tied to all ones in ``cvy_ram_tp``, and both of
their clocks are ``clk``. The read data is selected by the row of the last
read, which is held in a register beside the tiles, so the read latency
stays one cycle.

In ``cvy_ram_tp_packed`` a lane may straddle two columns. A write enables
only the columns that hold bits of its lane. The row and lane of the last
read are held as one select bit per lane and row, and the entry is picked by
a single AND-OR over all of them. A lane index decoded behind the row mux
fanned out to every bit of a wide entry and cost about 250 ps on the
descriptor read.

The wrappers rely on two properties of the macros that the Liberty files do
not state, and the simulation models in ``dv/models`` behave this way: the
read output holds its value until the next read, through writes and idle
cycles, and a ``fakeregfile`` read of the word written on the same edge
returns the old word.

The models hold the 12 macros as plain Verilog and are used only in
simulation. Synthesis takes the macros as Liberty cells of the platform.
The wrapper test runs a set of wrapper instances in the behavioral build and
in the macro build with the same random stimulus. Both runs are checked
against a model of the port contract, and their read traces must agree
wherever both are known. In the instances of ``cvy_ram_tp_packed``, 30 % of
the writes go to another entry of the word that is read in the same cycle.

Frame buffer arrays
-------------------

Cell ``c`` of the frame buffer lives in data bank ``c[3:0]`` at row
``c[11:4]``. The bank RAM takes one cell write and one cell read per cycle
when they address different banks. When they meet in one bank, the side
that lost the previous meeting goes first, so a waiting request is served
in the next cycle.

.. list-table:: Arrays of ``cvy_buf`` in the macro build
   :header-rows: 1

   * - array
     - wrapper
     - words x bits
     - macros
   * - cell data, 16 banks
     - ``cvy_ram_sp``
     - 256 x 256 each
     - 16 ``fakeram7_256x256``
   * - cell links, egress copy
     - ``cvy_ram_tp_packed``, 16 lanes
     - 4096 x 12
     - 6 ``fakeregfile_128x64``
   * - cell links, free walk copy
     - ``cvy_ram_tp_packed``, 16 lanes
     - 4096 x 12
     - 6 ``fakeregfile_128x64``
   * - descriptors
     - ``cvy_ram_tp_packed``, 16 lanes
     - 4096 x 81
     - 42 ``fakeregfile_128x64``
   * - cell count and reference count per handle
     - ``cvy_ram_tp_packed``, 16 lanes
     - 4096 x 11
     - 6 ``fakeregfile_128x64``
   * - decrement sums, eight handles a word
     - ``cvy_ram_tp``
     - 512 x 40
     - 4 ``fakeregfile_128x64``
   * - free list
     - ``cvy_ram_sp``
     - 2048 x 25
     - 1 ``fakeram7_2048x39``
   * - free requests
     - ``cvy_ram_sp``
     - 2048 x 37
     - 1 ``fakeram7_2048x39``
   * - frees of count-zero commits
     - ``cvy_ram_sp``
     - 128 x 37
     - 1 ``fakeram7_128x64``

The links are kept twice because the egress reads them with every cell and
the free walk follows them at one cell per cycle, and each copy has one
read port. Both copies are written one cycle after the cell write is
accepted, ahead of the bank arbitration, so a read that races with the write
of the same cell can return the new link with the old data.

The descriptor RAM has one read port for two readers. A commit reads the
length of its frame there to find the cell count, and that read cannot
wait, so an egress read that meets it waits in a two-entry buffer in front
of the port. ``egr_desc_rd_ready`` is low only when that
buffer is full. The cell count is written with the reference count when the
commit takes effect, and a descriptor written in the cycle of the commit's
read is forwarded.

The decrement pipeline reads and writes back a whole word of eight sums.
The word of a decrement still in flight is forwarded whole, so a decrement
of another handle in the same word is not lost. The sweep after reset
clears 512 words, each eight times, and keeps the initialization at 4,096
cycles.

The three queues are one-port RAMs that hold two entries per word. A word
is written when a second entry arrives. A lone entry is written on its own,
with the top bit of the word set, only when the RAM holds no word, so a
short queue does not wait for a second push, and at most one such word is
ever stored. A write has the port in its cycle, and a read, which fetches
two entries into eight output registers, takes a cycle without a write.
Because the writes come at most every second cycle, the queue still passes
one entry per cycle in and out. An entry takes four cycles from its push to
the head of an empty queue.

The free requests (an abort, or a reference count that reaches zero) wait
in a queue of 4,096 entries. Every entry names a distinct frame that still
holds at least one cell, so the queue cannot overflow and a commit, which
cannot be refused, never loses a free.

The links, the descriptors and the per-handle counts are packed 16 entries
to a word. Sixteen links fill three register file columns exactly, and the
descriptors and the counts leave 48 and 16 bits of a word row unused. The queues keep their one-port RAMs, because a
``fakeram7_2048x39`` holds a queue of 2,048 words in one macro, and the
decrement sums are already eight to a word.

.. list-table:: Macro area of ``cvy_buf``, ``make synth UNIT=buf JOBS=2``
   :header-rows: 1

   * - figure
     - value
   * - macros
     - 83: 64 ``fakeregfile_128x64``, 2 ``fakeram7_2048x39``,
       1 ``fakeram7_128x64``, 16 ``fakeram7_256x256``
   * - bookkeeping macros, Liberty area (um\ :sup:`2`)
     - 24,664
   * - cell data macros, Liberty area (um\ :sup:`2`)
     - 44,030
   * - bookkeeping over cell data, Liberty area
     - 0.56
   * - bookkeeping macros, charged footprint (um\ :sup:`2`)
     - 38,526
   * - cell data macros, charged footprint (um\ :sup:`2`)
     - 52,448
   * - bookkeeping over cell data, charged footprint
     - 0.73
   * - cell and macro area of the unit (um\ :sup:`2`)
     - 70,486
   * - worst setup slack, total negative slack (ps)
     - 236.1, 0.0

The Liberty areas are those of the cell report of the run (``cells.rpt``),
and the charged footprint is the one of the macro choice above. The
descriptors take 42 of the 64 register files and are the largest part of
the bookkeeping.

.. list-table:: Timing of ``cvy_buf`` at its ports, in clock edges
   :header-rows: 1

   * - from
     - to
     - edges
   * - release of ``rst_n``
     - ``buf_init_done`` raised
     - 4,097
   * - edge that accepts a cell read, no bank conflict
     - ``buf_rd_rsp_valid`` raised
     - 3
   * - edge that accepts a descriptor read, with ``sta_ref_valid`` low
       in the same cycle
     - ``buf_desc_rsp_valid`` raised
     - 2

The free walk returns one cell per cycle.
