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

Taken on 8 threads at high effort. The MAC unit was not yet part of the
top.

.. list-table:: Design
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 707,270
   * - registers
     - 182,600
   * - cell and macro area
     - 405,964 um\ :sup:`2`
   * - macros
     - 753: 644 ``fakeregfile_128x64``, 65 ``fakeregfile_32x46``,
       8 ``fakeregfile_64x64``, 20 ``fakeram7_2048x39``,
       16 ``fakeram7_256x256``
   * - run time
     - 168 s (450 s of CPU), 4.0 GB of memory
   * - worst setup slack
     - -212.6 ps
   * - total negative slack
     - -304,236 ps
   * - layout estimate of synthesis
     - clock met with 5 ps to spare

.. list-table:: Setup slack per unit
   :header-rows: 1

   * - unit
     - cells
     - endpoints
     - failing
     - worst slack (ps)
     - total negative slack (ps)
   * - ``u_ing``
     - 67,691
     - 21,678
     - 95
     - -165.6
     - -2,845.3
   * - ``u_buf``
     - 10,323
     - 15,010
     - 0
     - 138.4
     - 0
   * - ``u_lkp``
     - 71,762
     - 18,857
     - 0
     - 248.0
     - 0
   * - ``u_sta``
     - 140,873
     - 45,499
     - 246
     - -154.9
     - -8,120.9
   * - ``u_rel``
     - 98,384
     - 39,080
     - 4,044
     - -212.6
     - -269,055.4
   * - ``u_egr``
     - 301,558
     - 79,526
     - 441
     - -180.7
     - -24,196.5
   * - ``u_csr``
     - 16,608
     - 4,535
     - 1
     - -19.6
     - -19.6
   * - output ports
     - 
     - 2,018
     - 0
     - 542.1
     - 0
   * - ``u_sync_reset``
     - 
     - 1
     - 0
     - 1,524.7
     - 0

The cell counts of the units do not add up to the total, because the reset
synchronizer and the port buffers of the top are counted only there.

Failing paths
-------------

Names are relative to the unit, and ``[*]`` stands for any index. A path
from ``time_ns`` starts 500.1 ps into the cycle because of the input delay,
so the logic behind that port has 70% of a cycle. Most of the failing paths
run through more than the 15 logic levels that fit in one stage.

.. list-table:: Failing paths ending in ``u_ing``
   :header-rows: 1

   * - start
     - end
     - endpoints
     - worst slack (ps)
     - levels
   * - ``g_eth[*].u_eth.u_parse.beat_index_s2[*]``
     - ``g_eth[*].u_eth.u_parse.csum_sum_s3[*]``
     - 5
     - -165.6
     - 29
   * - ``g_eth[*].u_eth.u_parse.etype_s2[*]``
     - ``g_eth[*].u_eth.u_parse.csum_sum_s3[*]``
     - 3
     - -162.1
     - 33
   * - ``g_eth[*].u_eth.u_parse.ip_l4[*]``
     - ``g_eth[*].u_eth.u_parse.csum_sum_s3[*]``
     - 4
     - -144.4
     - 32
   * - ``g_eth[*].u_eth.u_parse.l3_s2[*]``
     - ``g_eth[*].u_eth.u_parse.csum_sum_s3[*]``
     - 4
     - -92.0
     - 27
   * - ``g_eth[*].u_eth.u_tun.t_hdr_last[*]``
     - ``g_eth[*].u_eth.u_tun.tun_fail_s5``
     - 3
     - -44.2
     - 27
   * - ``g_chan[*].u_chan.u_store.phase[*]``
     - ``g_chan[*].u_chan.u_store.end_reason[*]``
     - 4
     - -27.9
     - 21
   * - ``g_chan[*].u_chan.u_store.phase[*]``
     - ``g_chan[*].u_chan.u_fifo.in_ram[*]``
     - 3
     - -26.6
     - 25
   * - ``g_chan[*].u_chan.u_store.phase[*]``
     - ``g_chan[*].u_chan.u_store.end_stamp[*]``
     - 66
     - -23.9
     - 21
   * - ``g_eth[*].u_eth.u_tun.t_hdr_last[*]``
     - ``g_eth[*].u_eth.u_tun.pdu_first_s5[*]``
     - 3
     - -4.7
     - 16

.. list-table:: Failing paths ending in ``u_sta``
   :header-rows: 1

   * - start
     - end
     - endpoints
     - worst slack (ps)
     - levels
   * - ``u_cmt.u_rate.sum_s4[*]``
     - ``u_state.limit_s5[*]``
     - 10
     - -154.9
     - 36
   * - ``u_cmt.u_rate.tau_s3[*]``
     - ``u_cmt.u_rate.ceiling_s4[*]``
     - 6
     - -79.9
     - 37
   * - ``u_cmt.u_rate.start_s3[*]``
     - ``u_cmt.u_rate.ceiling_s4[*]``
     - 9
     - -67.8
     - 37
   * - ``g_roq[*].u_roq.wr_ptr[*]``
     - ``g_roq[*].u_roq.u_end_ram.g_array.mem[*][*]``
     - 215
     - -66.7
     - 12
   * - ``u_cmt.u_rate.sum_s4[*]``
     - ``u_state.restart_s5[*]``
     - 4
     - -31.1
     - 28
   * - ``u_cmt.u_rate.sum_s4[*]``
     - ``u_state.rate_s5``
     - 1
     - -12.6
     - 35
   * - ``u_state.u_state_ram.g_macro.row_read_q[*]``
     - ``u_state.value_s6[*]``
     - 1
     - -2.3
     - 32

.. list-table:: Failing paths ending in ``u_rel``
   :header-rows: 1

   * - start
     - end
     - endpoints
     - worst slack (ps)
     - levels
   * - ``u_cal.u_link_ram.g_macro.row_read_q[*]``
     - ``u_cal.head_due[*][*]``
     - 1,181
     - -212.6
     - 23
   * - ``u_cal.u_link_ram.g_macro.row_read_q[*]``
     - ``u_cal.head_pending[*]``
     - 26
     - -210.8
     - 23
   * - ``u_cal.u_link_ram.g_macro.row_read_q[*]``
     - ``u_cal.head_epoch[*][*]``
     - 123
     - -206.1
     - 23
   * - ``time_ns[*]`` (port)
     - ``u_cal.leaf_key[*]``
     - 1,439
     - -187.1
     - 26
   * - ``u_cal.u_link_ram.g_macro.row_read_q[*]``
     - ``u_cal.head_addr[*][*]``
     - 799
     - -164.9
     - 23
   * - ``u_cal.fifo_s2[*]``
     - ``u_cal.head_addr[*][*]``
     - 124
     - -131.4
     - 23
   * - ``time_ns[*]`` (port)
     - ``g_port[*].u_hold.rd_ptr[*]``
     - 22
     - -116.4
     - 24
   * - ``u_cal.fifo_s2[*]``
     - ``u_cal.head_due[*][*]``
     - 162
     - -108.3
     - 22
   * - ``u_cal.fifo_s2[*]``
     - ``u_cal.head_epoch[*][*]``
     - 18
     - -98.4
     - 22
   * - ``u_cal.fifo_s2[*]``
     - ``u_cal.head_seq[*][*]``
     - 23
     - -76.9
     - 20
   * - ``u_cal.u_link_ram.g_macro.row_read_q[*]``
     - ``u_cal.head_valid[*]``
     - 4
     - -67.6
     - 22
   * - ``time_ns[*]`` (port)
     - ``g_port[*].u_release.count[*]``
     - 6
     - -64.8
     - 23
   * - ``time_ns[*]`` (port)
     - ``g_port[*].u_release.rd_ptr[*]``
     - 6
     - -53.0
     - 23
   * - ``time_ns[*]`` (port)
     - ``g_port[*].u_hold.slot0[*]``
     - 55
     - -44.5
     - 18
   * - ``time_ns[*]`` (port)
     - ``g_port[*].u_hold.count[*]``
     - 10
     - -44.3
     - 22
   * - ``time_ns[*]`` (port)
     - ``g_port[*].u_hold.slot1[*]``
     - 5
     - -33.8
     - 17
   * - ``u_cal.fifo_s2[*]``
     - ``u_cal.head_pending[*]``
     - 2
     - -24.1
     - 21
   * - ``time_ns[*]`` (port)
     - ``g_port[*].u_release.slot1[*]``
     - 4
     - -17.9
     - 18
   * - ``time_ns[*]`` (port)
     - ``g_port[*].u_release.slot0[*]``
     - 35
     - -16.0
     - 17

.. list-table:: Failing paths ending in ``u_egr``
   :header-rows: 1

   * - start
     - end
     - endpoints
     - worst slack (ps)
     - levels
   * - ``g_can[*].u_can.u_queue.in_prio_s1[*]``
     - ``g_can[*].u_can.u_queue.le_s2[*]``
     - 232
     - -180.7
     - 22
   * - ``time_ns[*]`` (port)
     - ``g_eth[*].u_eth.u_pack.elapsed_s1[*]``
     - 21
     - -152.3
     - 28
   * - ``g_eth[*].u_eth.u_fetch.state[*]``
     - ``g_eth[*].u_eth.u_pdu_fifo.u_ram.g_array.mem[*][*]``
     - 111
     - -72.6
     - 15
   * - ``u_dec_merge.head_valid[*]``
     - ``u_dec_merge.spare_behind[*]``
     - 1
     - -43.9
     - 23
   * - ``g_eth[*].u_eth.enq_entry_s1[*]``
     - ``g_eth[*].u_eth.u_queue.count[*][*]``
     - 8
     - -41.2
     - 17
   * - ``u_dec_merge.head_valid[*]``
     - ``u_dec_merge.spare_handle[*]``
     - 12
     - -34.9
     - 22
   * - ``g_eth[*].u_eth.enq_entry_s1[*]``
     - ``g_eth[*].u_eth.u_queue.tunnel_flag[*][*]``
     - 48
     - -22.5
     - 14
   * - ``g_eth[*].u_eth.u_fetch.state[*]``
     - ``g_eth[*].u_eth.u_tf_fifo.rd_ptr[*]``
     - 2
     - -16.5
     - 15
   * - ``g_eth[*].u_eth.enq_entry_s1[*]``
     - ``g_eth[*].u_eth.u_pack.wr_ptr[*]``
     - 2
     - -15.2
     - 26
   * - ``g_can[*].u_can.u_queue.q_valid[*]``
     - ``g_can[*].u_can.u_queue.q_prio[*]``
     - 3
     - -7.2
     - 11
   * - ``g_can[*].u_can.u_queue.in_prio_s2[*]``
     - ``g_can[*].u_can.u_queue.le_s2[*]``
     - 1
     - -3.6
     - 20

.. list-table:: Failing paths ending in ``u_csr``
   :header-rows: 1

   * - start
     - end
     - endpoints
     - worst slack (ps)
     - levels
   * - ``apb_paddr[*]`` (port)
     - ``irq_enable_q[*]``
     - 1
     - -19.6
     - 17

The list changes from run to run with small changes of the RTL, because
synthesis sizes the logic against its own layout estimate, which sees these
paths as met. The paths of more than 20 levels failed in every run so far (the
checksum of ``u_parse``, the rate stage of ``u_sta``, the head arrays and
``leaf_key`` of ``u_cal``, ``elapsed_s1`` of ``u_pack`` and ``le_s2`` of the
CAN queues) and need a change of the RTL. The paths of about 15 levels or
fewer pass several nets with a fan-out of 30 to 60 and slews of 250 to
400 ps, which the timing report leaves unbuffered, and buffering in layout
can recover part of their slack.
