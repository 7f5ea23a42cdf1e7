Synthesis
=========

The full design is synthesized for the ASAP7 slow corner and timed against
the 600 MHz core clock by ``make synth``. The run reads ``rtl/cvy_top.f``
with ``CVY_MACROS`` defined, so every array of more than 4,096 bits becomes
``fakeram7`` or ``fakeregfile`` macros as described in RAM mapping. The seven
units stay modules of their own (``u_ing``, ``u_buf``, ``u_lkp``, ``u_sta``,
``u_rel``, ``u_egr`` and ``u_csr``), so logic is not moved across unit
borders and the timing report can be read per unit. Everything below the
unit level is flattened.

The target is no negative setup slack at the slow corner. A path that misses
the clock is fixed in the RTL, by another pipeline stage or by moving logic
between stages, and never by relaxing the clock.

Inputs
------

.. list-table::
   :header-rows: 1

   * - input
     - files or value
   * - standard cells
     - ASAP7 RVT, SS corner (0.63 V, 100 C), NLDM: the AO, INVBUF, OA, SEQ
       and SIMPLE libraries, which are the set that the platform uses by
       default
   * - macros
     - the Liberty files of the nine ``fakeram7`` and three ``fakeregfile``
       macros, read after the cells because the first file sets the time
       unit (ps)
   * - LEF
     - technology LEF, RVT cell LEF and macro LEF, for the wire estimate
   * - cells not used
     - ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*`` and ``ICG*``, as in the
       platform
   * - constraints
     - ``syn/cvy_top.sdc``

Registers keep the polarity of the RTL, so an equivalence check can pair
them by name. The synthesis script and the tool options are kept in
``tools/``.

Running
-------

``make synth`` synthesizes ``cvy_top`` in ``build/synth/top/``. One unit can
be synthesized alone with the same script and constraints, for example
``make synth UNIT=buf``, and a module of a unit with
``make synth UNIT=egr MODULE=cvy_egr_can``. Both runs write to
``build/synth/<unit or module>/``. All CPU cores are used. Synthesis runs at
high effort, and ``SYNTH_EFFORT=medium`` selects a faster and less thorough
build.

.. list-table:: Files of a run
   :header-rows: 1

   * - file
     - contents
   * - ``netlist.v``
     - gate netlist, with the units as modules
   * - ``synth.log``
     - messages of the synthesis run
   * - ``results.rpt``, ``cells.rpt``, ``memories.rpt``
     - cell, register and area totals, cells per module, inferred memories
   * - ``timing.rpt``
     - worst and total negative setup slack
   * - ``endpoints.rpt``
     - every timed endpoint with its slack and startpoint, one a line
   * - ``failing.rpt``
     - the full path to every endpoint without positive slack
   * - ``paths.rpt``
     - the full paths to the 20 worst endpoints
   * - ``design_rules.rpt``
     - nets over the slew, capacitance and fan-out limits
   * - ``summary.txt``
     - the summary printed at the end of the run

The summary is printed by ``syn/timing_summary.py``. It groups the endpoints
by the first level of their instance path, so a path counts against the
unit that captures it. Output ports form the group ``(ports)``, and the reset
synchronizer, which sits in the top, forms the group ``u_sync_reset``. For
each unit it prints the cells of the module, the timed endpoints, the failing
endpoints, the worst slack and the total negative slack. The failing paths
follow, with the bits of one bus taken together: start, end, number of
endpoints, worst slack and the largest number of logic levels (cells between
the launching register or port and the endpoint).

``make synth`` fails when synthesis fails, when any endpoint has negative
slack (status 1 from the summary), and when a report is missing, a line does
not parse or the reports disagree with each other (status 2). The reports are
checked against each other: the worst endpoint against the reported worst
slack, the failing endpoints against the failing paths, the cells per module
against the total, and every unit instance must have timed endpoints.

Constraints
-----------

.. list-table:: ``syn/cvy_top.sdc``
   :header-rows: 1

   * - constraint
     - value
     - reason
   * - clock ``clk``
     - 1,667 ps
     - 600 MHz core clock
   * - input delay on every input but ``clk``
     - max 500.1 ps, min 0
     - every port meets registered logic of a neighbouring block on the
       same clock, which is given 30% of the period
   * - output delay on every output
     - max 500.1 ps, min 0
     - as for the inputs
   * - false path from ``rst_n``
     - 
     - ``rst_n`` only reaches the asynchronous pins of the reset
       synchronizer
   * - false path to every asynchronous set and reset pin
     - 
     - the synchronized reset is unbuffered before placement, so only data
       pins are timed. Recovery and removal are timed after clock tree
       synthesis.

The minimum delays are not used by synthesis, which times setup only. They
are in the file for the hold analysis of layout.

How slack is measured
---------------------

The timing report takes the clock as ideal, estimates every wire from its
fan-out and times the netlist as written, before any repair by layout. Buffer
trees towards the data pins of registers and macros are built during
synthesis, because without them a register that drives the address pins of
64 register files would be timed unbuffered and miss the clock by several
hundred picoseconds. Other nets of high fan-out and the design rules on slew
and capacitance are left to layout. The reset and clock nets, which are
built in layout, are the largest of these.

Synthesis also makes its own estimate of the layout, with a clock tree,
placed wires and buffers at the ports, and sizes the logic only as far as
that estimate asks. That estimate is printed in ``synth.log`` and is more
optimistic than the timing report. The figures below are those of the timing
report.

Latest figures
--------------

Taken with ``make synth`` on 6 threads, on the RTL of this release. Figures
move between runs, because synthesis trades spare time for area until a
path only just meets, and because nets of high fan-out are timed before
any repair. The run before, on the same RTL of every unit but the register
unit and the release hold FIFO, met the clock in the order and state unit
(+102.8 ps) and missed it in the egress (-85.8 ps) and the register unit
(-133.4 ps, since fixed).

.. list-table:: Design
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 1,577,474
   * - registers
     - 378,216
   * - cell and macro area
     - 537,255 um\ :sup:`2`
   * - macros
     - 760: 452 ``fakeregfile_128x64``, 89 ``fakeregfile_32x46``,
       180 ``fakeregfile_64x64``, 22 ``fakeram7_2048x39``,
       16 ``fakeram7_256x256``, 1 ``fakeram7_128x64``
   * - run time
     - 1,141 s
   * - worst setup slack
     - -431.9 ps
   * - total negative slack
     - -78233.3 ps

.. list-table:: Setup slack per unit
   :header-rows: 1

   * - unit
     - cells
     - registers
     - endpoints
     - failing
     - worst slack (ps)
     - total negative slack (ps)
   * - ``u_ing``
     - 94,444
     - 24,990
     - 28,516
     - 0
     - 64.2
     - 0.0
   * - ``u_buf``
     - 11,370
     - 2,460
     - 15,458
     - 0
     - 183.9
     - 0.0
   * - ``u_lkp``
     - 71,718
     - 17,945
     - 18,857
     - 0
     - 246.5
     - 0.0
   * - ``u_sta``
     - 364,675
     - 95,250
     - 108,638
     - 435
     - -431.9
     - -78232.4
   * - ``u_mac``
     - 113,761
     - 18,605
     - 20,230
     - 0
     - 119.4
     - 0.0
   * - ``u_rel``
     - 216,384
     - 44,843
     - 65,366
     - 0
     - 46.0
     - 0.0
   * - ``u_egr``
     - 652,289
     - 160,619
     - 161,878
     - 0
     - 43.6
     - 0.0
   * - ``u_csr``
     - 52,435
     - 13,481
     - 13,877
     - 0
     - 7.1
     - 0.0
   * - output and input ports
     -
     -
     - 2,019
     - 0
     - 641.3
     - 0.0

The cell counts of the units do not add up to the total, because the reset
synchronizer, the buffer read mux and the port buffers of the top are
counted only there.

Failing paths
-------------

Names are relative to the unit, and ``[*]`` stands for any index.

.. list-table::
   :header-rows: 1

   * - worst slack (ps)
     - levels
     - endpoints
     - path
   * - -431.9
     - 13
     - 112
     - ``u_sta/u_cmt.entry_s1[*] -> u_sta/g_roq[*].u_roq.u_pdu_ram.g_array.rd_data_q[*]``
   * - -177.6
     - 12
     - 300
     - ``u_sta/u_cmt.entry_s1[*] -> u_sta/g_roq[*].u_roq.u_start_ram.g_array.rd_data_q[*]``
   * - -21.7
     - 9
     - 23
     - ``u_sta/g_roq[*].u_roq.head[*] -> u_sta/g_roq[*].u_pred.eligible_vec[*]``

The entry register of the commit stage addresses the read mux of every
reorder queue. A copy of it per queue is the intended fix.

Unit runs
---------

The buffer and the ingress were last synthesized alone with
``make synth UNIT=buf`` and ``make synth UNIT=ing`` on two threads at high
effort.

.. list-table::
   :header-rows: 1

   * - figure
     - ``cvy_buf``
     - ``cvy_ing``
   * - cells
     - 12,102
     - 97,966
   * - registers
     - 2,499
     - 25,581
   * - cell and macro area
     - 70,486 um\ :sup:`2`
     - 19,708 um\ :sup:`2`
   * - macros
     - 83: 64 ``fakeregfile_128x64``, 2 ``fakeram7_2048x39``,
       1 ``fakeram7_128x64``, 16 ``fakeram7_256x256``
     - 65 ``fakeregfile_32x46``
   * - worst setup slack
     - 236.1 ps
     - 214.6 ps
   * - total negative slack
     - 0.0 ps
     - 0.0 ps

The ingress meets the clock with 214.6 ps to spare, on ``ing_cell_wr_data``
from the state of a store. The record queues have 223.4 ps, the tunnel
splitter 237.1 ps and the phase logic of the stores
(``g_chan[*].u_chan.u_store.phase_from[*]``) 240.7 ps. The tunnel and store
paths missed the clock by up to 27.5 ps before three changes:

- The saved key and the PDU message fields are loaded from the record's own
  bits instead of ``key_now`` and the phase decode. Their wide loads had put
  nets of 30 to 79 loads in the middle of the phase logic, and the timing
  report times such nets unbuffered.
- The abort grant comes from a registered turn, as the descriptor grant
  does, so the phase logic of one store no longer reaches the state of
  another through a round robin.
- The tunnel splitter compares both candidate positions of a header or of
  the PDU count, and ``t_hdr_new`` or ``tun_start_s4`` then picks a result.

The counts of a record queue take the late push as a select between two
sums. In the full design, before that change, the path from the record
stage of an Ethernet port (``u_rec.beat_index_s7``) to the count of its
queue had the least slack of the ingress, 15.8 ps.
