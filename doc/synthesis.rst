Synthesis
=========

The full design is synthesized for the ASAP7 slow corner and timed against
the 600 MHz core clock by ``make synth``. The run reads ``rtl/cvy_top.f``
with ``CVY_MACROS`` defined, so every array of more than 4,096 bits becomes
``fakeram7`` or ``fakeregfile`` macros as described in RAM mapping. The eight
units stay modules of their own (``u_ing``, ``u_buf``, ``u_lkp``, ``u_sta``,
``u_mac``, ``u_rel``, ``u_egr`` and ``u_csr``), so the timing report can be
read per unit. Synthesis still removes, splits and adds unit ports where
constants or unused outputs cross a border, as the verification document
describes under Gate-level simulation. Everything below the unit level is
flattened.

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
unit that captures it. Output ports form the group ``(ports)``. For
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

Taken with ``make synth JOBS=3`` (475 s, 7.7 GB, on a shared machine) on
the final RTL. The design meets 600 MHz at the slow corner. Its worst path
is in the order and state unit, from a predictor's wait flag into its stale
flag. Figures move between runs, because synthesis trades spare time
for area until a path only just meets by its own estimate, and because
nets of high fan-out are timed before any repair. Between runs whose RTL
differed in the egress alone, the order and state unit's worst slack
ranged from -136.3 ps to +155.0 ps and the register unit's from -111.6 ps
to +146.2 ps, on paths whose RTL was the same in every run.

.. list-table:: Design
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 1,616,149
   * - registers
     - 393,570
   * - cell and macro area
     - 534,550 um\ :sup:`2`
   * - macros
     - 760: 452 ``fakeregfile_128x64``, 89 ``fakeregfile_32x46``,
       180 ``fakeregfile_64x64``, 22 ``fakeram7_2048x39``,
       16 ``fakeram7_256x256``, 1 ``fakeram7_128x64``
   * - worst setup slack
     - 53.3 ps
   * - total negative slack
     - 0.0 ps

.. list-table:: Setup slack per unit
   :header-rows: 1

   * - unit
     - cells
     - registers
     - endpoints
     - failing
     - worst slack (ps)
   * - ``u_ing``
     - 95,660
     - 24,986
     - 28,512
     - 0
     - 81.4
   * - ``u_buf``
     - 11,381
     - 2,460
     - 15,458
     - 0
     - 121.7
   * - ``u_lkp``
     - 70,457
     - 17,945
     - 18,857
     - 0
     - 154.6
   * - ``u_sta``
     - 389,718
     - 98,733
     - 112,129
     - 0
     - 53.3
   * - ``u_mac``
     - 136,599
     - 22,845
     - 24,464
     - 0
     - 197.8
   * - ``u_rel``
     - 204,926
     - 44,205
     - 64,728
     - 0
     - 151.7
   * - ``u_egr``
     - 652,727
     - 168,888
     - 170,146
     - 0
     - 119.9
   * - ``u_csr``
     - 54,262
     - 13,487
     - 13,882
     - 0
     - 146.2
   * - output and input ports
     -
     -
     - 2,019
     - 0
     - 476.2

The cell counts of the units do not add up to the total, because the buffer
read mux and the port buffers of the top are counted only there.

Most paths that failed in a run went through few levels of logic behind a
register or a late input that fans out to many loads on one unbuffered net.
The RTL avoids that pattern where a run found it: a select or load enable
decided a cycle ahead and kept in register copies of 16 loads or fewer
(``(* keep *)``, or synthesis joins the copies), a decode registered from
the next value of the register it decodes, a late flag (a ready, pop, take
or stop) taken by the last gate of a path, and a data register that loads
in every cycle where its value is read only under a valid flag. Examples
are the Ethernet egress's chunk stage (header and beat data read through
registered one-hot selects), prep stage, aligner, output queue and slot
heads, the CAN transmitter's output register and the CAN transmit queue's
entry selects, the MAC unit's one-hot calendar rings, and the order and
state unit's head and retire masks.

Unit runs
---------

Each unit was last synthesized alone with ``make synth UNIT=<unit>`` on two
threads (the order and state unit and the egress also within
``make pnr``, with the same result). A unit run times the unit's ports
against the same 30 % budget as the full design, so its figures differ
from the unit's row above.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - registers
     - worst setup slack (ps)
     - least-slack path
   * - ``cvy_buf``
     - 12,102
     - 2,499
     - 236.1
     - reference count sum into the free flag
   * - ``cvy_csr``
     - 52,018
     - 13,487
     - 22.8
     - APB address into the counter bank's forward flags
   * - ``cvy_lkp``
     - 72,116
     - 17,945
     - 8.1
     - hashed key into the exact table's RAM address
   * - ``cvy_ing``
     - 95,585
     - 25,571
     - 126.6
     - a store's ``dead`` flag into the cell write data port
   * - ``cvy_mac``
     - 129,424
     - 22,981
     - 143.8
     - candidate window into ``mac_cand_next``
   * - ``cvy_sta``
     - 395,560
     - 100,573
     - 31.5
     - failed route's broadcast to the route compares into ``stale``
   * - ``cvy_rel``
     - 241,908
     - 55,516
     - 5.1
     - time port into the take decision
   * - ``cvy_egr``
     - 651,597
     - 168,897
     - 37.3
     - CAN queue's s2 priority compare into the entry selects

Layout
------

``make pnr`` takes each unit through floorplan, placement, clock tree,
routing and the final reports of the OpenROAD flow scripts on the asap7
platform, with the unit as its own top and its netlist from the synthesis
recipe above. The design has no size parameters, and every unit but the
buffer is past 40,000 cells, so layout goes unit by unit, all from one
flow configuration (``pnr/config.mk``) and one SDC (``pnr/cvy_pnr.sdc``).
``make pnr UNIT=csr`` lays out one unit in ``build/pnr/csr/``, and
``make pnr`` every unit in turn. Layout is not part of ``make ci``. A unit
whose synthesis misses the clock is not laid out.

.. list-table:: Layout settings
   :header-rows: 1

   * - setting
     - value
   * - corners
     - slow (``WC``) and fast (``BC``) cell libraries, the macros' one
       Liberty view at both
   * - clock
     - 1,667 ps
   * - port delays
     - max 500.1 ps on every input and output, as in synthesis. Min
       150 ps on an input from another unit and -150 ps on an output to
       another unit, 0 on a port at the block's pins and on ``rst_n``
   * - floorplan
     - 40 % core utilization, aspect ratio 1, 2 um core margin, the
       platform's macro halo and power grid
   * - reset
     - ``rst_n`` of a unit comes from the reset synchronizer in the
       register unit and is timed as data, recovery and removal included.
       The register unit's ``rst_sync_n`` has an output delay of 1,166.9 ps
       max and 0 min, and its own ``rst_n`` is a false path

A register that drives a port of a unit is clocked through the clock tree of
its own unit, so its data changes no earlier than about one insertion delay
after the ideal clock edge. An input from another unit therefore has a
minimum delay of 150 ps, and an output to another unit must hold its value
for 150 ps after the edge. The two minimums add up to zero, so on every path
between two units the hold checks of the driving and the receiving unit
together cover the difference between their clock trees, whatever the
value. The value lies below the earliest output change of every unit at the
fast corner (195 ps), so a driving unit needs no buffers at its outputs. The
split relies on the top delivering the clock to every unit at the same
time, and the top's own registers that drive a unit must hold their outputs
for 150 ps as well.

A port that the top wires to a pin of the block keeps the minimum of the
block's constraints, 0, because the interface specification gives the SoC
no hold requirement. The unit then pads every path from such an input by
its own clock insertion delay. These ports are the receive ports and time
inputs of the ingress, the time input of the release unit, the transmit
ready and time inputs and the transmit data and header outputs of the
egress, and the APB port, ``irq``, the time inputs and the frame-counter
inputs of the register unit, which the top forms from pins. An output that
is a pin of the block and also feeds the frame counters keeps -150 ps, such
as the receive ready outputs of the ingress.

The one reset synchronizer of the block sits in the register unit, and
every other unit takes its ``rst_n`` from the register unit's
``rst_sync_n``, so all units leave reset in the same cycle. The register
unit's layout times the synchronizer to that output, and each other unit's
layout times its ``rst_n`` to its registers. The output delay of
1,166.9 ps leaves each receiving unit the input delay of 500.1 ps, so the
two budgets add up to the clock. The last stage of the synchronizer is
built three times, each copy sampling the same first stage: one for the
output, one for the unit's own registers and one that the register port
reads to refuse transfers in reset. The copies are released in the same
cycle, because the first stage has settled when they sample it, as any
synchronizer assumes. Each drives a load of its own, so the output is not
slowed by the unit's reset tree. A synchronizer in each unit would keep the
reset off the wires between units, but the first stages of two
synchronizers can resolve the same release one cycle apart.

The buffer read mux (``cvy_buf_rdmux``) sits in the top, between the buffer
and its readers, so it is in no unit's layout. It is laid out as a block of
its own with ``make pnr UNIT=buf MODULE=cvy_buf_rdmux``, with the port
delays of a unit, which times its reset from ``rst_sync_n`` as well. Its
887 ports need more die edge than a core of 40 % of its cells gives, so its
core margin is 6 um instead of 2 um. Its pass-through paths (such as
``buf_cell_rsp_data`` to ``buf_mac_rsp_data``) are plain wires, and the
split of the minimum delays leaves their hold at exactly zero. Its routed
netlist is proved with ``make equiv UNIT=buf MODULE=cvy_buf_rdmux
EQ_NETLIST=<routed netlist>``.

The platform's RAM views put M4 power rails 0.048 um from the macro edge,
next to the signal pins, and start the ``fakeram7`` blockage at the edge
itself. Wires into those pins then break the M4 end-of-line rule, and the
router was left with about 6,000 violations in the buffer after four
iterations. ``pnr/macro_lef.py`` therefore writes a copy of each RAM view
for the run, with those rails and the blockage moved 0.1 um inside both
edges, as the register-file views already have it. Pins, size and
function of the macros are unchanged.

``pnr/check_pnr.py`` passes a unit only if the flow ended without error,
every net is routed, the router reports no violation, and the worst setup
and hold slack are at least zero at both corners. A missing report or a line
it cannot read fails the unit. The routed netlist,
``build/pnr/<unit>/results/asap7/<unit>/base/6_final.v``, is proved equal to
the RTL with ``make equiv UNIT=<unit> EQ_NETLIST=<routed netlist>``.

.. list-table:: Units laid out with ``make pnr`` (cells without fill and
   tap cells, slack in ps)
   :header-rows: 1

   * - unit
     - cells
     - macros
     - utilization
     - routed, violations
     - setup WC / BC
     - hold WC / BC
     - routed netlist equal to RTL
   * - ``cvy_buf``
     - 29,976
     - 83
     - 41 %
     - every net, 0
     - 189.4 / 730.1
     - 53.3 / 12.5
     - proved
   * - ``cvy_buf_rdmux``
     - 380
     - 0
     - 32 %
     - every net, 0
     - 148.1 / 418.8
     - 0.0 / 0.0
     - proved
   * - ``cvy_csr``
     - 71,220
     - 6
     - 47 %
     - every net, 0
     - 23.9 / 241.5
     - 56.8 / 23.6
     - proved
   * - ``cvy_lkp``
     - 85,557
     - 20
     - 41 %
     - every net, 0
     - 321.4 / 766.9
     - 44.2 / 20.7
     - proved
   * - ``cvy_ing``
     - 122,953
     - 65
     - 45 %
     - every net, 0
     - 43.0 / 450.4
     - 55.9 / 11.6
     - proved
   * - ``cvy_mac``
     - 142,658
     - 28
     - 43 %
     - every net, 0
     - 331.1 / 731.3
     - 47.7 / 10.0
     - proved
   * - ``cvy_rel``
     - 337,415
     - 368
     - 43 %
     - every net, 0
     - 142.7 / 680.8
     - 50.3 / 11.3
     - proved
   * - ``cvy_sta``
     - 606,750
     - 202
     - 47 %
     - every net, 0
     - 13.0 / 627.9
     - 9.8 / 9.5
     - proved
   * - ``cvy_egr``
     - 803,204
     - 20
     - 46 %
     - every net, 0
     - 28.8 / 652.5
     - 39.8 / 9.7
     - proved

The buffer and lookup units were laid out with a minimum port delay of 0 on
every port, which covers the split, and every other unit with the port
delays above. Hold buffers behind an input from another unit cover the skew
of the receiving unit's own clock tree (290 ps to 580 ps at the slow corner
in the order and state unit), and setup pays for them, so a path from such
an input must carry little logic before its first register. In the order
and state unit the MAC result tag therefore reaches the failed route's
register only through an eight-way select, and the group of eight is
selected in the next cycle. The MAC unit, the order and state unit and
the egress were laid out on the final RTL, and the register unit, the
ingress and the release unit on RTL that the final RTL leaves unchanged. The buffer and
lookup units were laid out on earlier RTL that has not changed in function
since. In the ingress ``eth_rx_tvalid`` reaches its register through about
20 hold pads, so the receive beat registers load in every cycle the port is
ready and the pin drives only the valid flag.

The register unit's synchronizer has a copy of its last stage that drives
``rst_sync_n`` alone, because the stage that also drives the unit's own
reset tree sits behind a long clock tree and reached the output late. That
output is still the unit's worst path at the slow corner.

The synchronizer's last stages clear the other registers of the register
unit, and a check with free registers finds no partner for such a register.
The equivalence check therefore cuts the synchronizer's four registers out
of both designs, compares their pins and checks the cut cell on its own
(see the tools description). Both the synthesized and the routed netlist of
the register unit are proved that way. Every other unit takes its clear
from an input and needs no cut.

Hold is repaired to a margin of 10 ps (``HOLD_SLACK_MARGIN``), because
routing can move a path that was repaired to a margin of 0 below zero at the
fast corner. The buffer, lookup and MAC units were laid out with a margin of 0.

Hold repair puts up to 500 ps of buffers behind an input from another
unit at the slow corner, and setup pays for them, so the egress keeps the
logic between its longest such paths and their first register short. The
template configuration inputs are registered before the checksum adders,
and the CAN queue compares its s2 entry with s1 from registers, not with
the arriving priority. The worst setup path at the
slow corner runs from ``can_tx_ready``, a pin of the block with a minimum
delay of 0, into a CAN transmitter's valid flag. The layouts of the MAC
unit, the order and state unit and the egress took 120 s, 619 s and
1,361 s on three cores.
