Grasswren-CNN implementation
============================

Both blocks are taken through the stock OpenROAD flow on the ASAP7 platform at
a clock period of 2,083 ps, with ``syn/config.mk`` and
``syn/constraints.sdc``. Synthesis runs the flow's Yosys step on a whole block,
and OpenSTA then times the netlist at the slow corner before placement. Layout
is run unit by unit, because neither block fits the 40,000 cells up to which
the flow takes a block whole. The engine is laid out at a reduced configuration
and the nonlinear unit at its own parameters. The netlists of ``make
synth-reduced`` and ``make synth-nlu`` are also simulated at gate level in
Icarus. None of these targets is part of CI.

Constraints
-----------

``syn/constraints.sdc`` is the one SDC of synthesis and of every layout unit.
The clock ``clk`` has a period of 2,083 ps. Every other port is timed against
it with a budget on the far side, which is what an integrator must provide.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Ports
     - Delay (ps)
     - Meaning
   * - Inputs, maximum
     - 416.6
     - The driver's clock-to-output and wire take at most a fifth of the
       period.
   * - Inputs, minimum
     - 20
     - The driver holds its data for 20 ps after the clock edge.
   * - Outputs, maximum
     - 416.6
     - The receiver's wire and setup take at most a fifth of the period.
   * - Outputs, minimum
     - −20
     - The block holds every output for 20 ps after the clock edge, which is
       the hold budget that its own inputs assume of their drivers.

The input delays are taken from the clock pin of one of the unit's registers,
as described under "Corners and input delays", and the output delays from the
ideal clock.

Synthesis
---------

``make synth`` synthesizes the full-size gw_top, ``make synth-reduced`` the
reduced configuration and ``make synth-nlu`` gw_nlu_top. Each then times its
netlist as described under "Timing before placement". Runtimes were measured on
a machine shared with other jobs.

.. list-table::
   :header-rows: 1
   :widths: 16 10 14 12 8 14 26

   * - Target
     - Commit
     - Cells
     - Area (µm²)
     - Macros
     - Worst setup slack, WC (ps)
     - Runtime and peak memory
   * - ``make synth``
     - 2b44836
     - 1,587,985
     - 296,583
     - 44
     - 498.0
     - 1 hour 50 minutes in Yosys, 3.6 GB
   * - ``make synth``
     - f77660a
     - 1,585,037
     - 296,137
     - 44
     - 498.0
     - 2 hours 51 minutes, 3.6 GB
   * - ``make synth``
     - fba211f
     - 1,575,905
     - 295,334
     - 44
     - 527.7
     - 3 hours 16 minutes, 5.8 GB
   * - ``make synth-reduced``
     - fd62bf5
     - 864,742
     - 141,607
     - 15
     - 504.1
     - 1 hour 49 minutes in Yosys, 2.5 GB
   * - ``make synth-nlu``
     - 2b44836
     - 468,118
     - 128,241
     - 192
     - 536.9 (254.8 with high-fanout nets unbuffered)
     - 39 minutes in Yosys, 1.2 GB
   * - ``make synth-nlu``
     - a67881d
     - 466,606
     - 127,992
     - 192
     - 506.6 (254.8 with high-fanout nets unbuffered)
     - 36 minutes in Yosys, 1.2 GB
   * - ``make synth-nlu``
     - 2a44a76
     - 467,084
     - 128,123
     - 192
     - 547.2 (265.5 with high-fanout nets unbuffered)
     - 51 minutes in Yosys, 1.2 GB
   * - ``make synth-nlu``
     - a82a0b1
     - 463,342
     - 109,811
     - 128
     - 601.7
     - 42 minutes in Yosys, 1.2 GB
   * - ``make synth-nlu``
     - fd62bf5
     - 452,293
     - 108,475
     - not recorded
     - 668.0
     - not recorded

The macros of the full-size and reduced netlists are RAM macros. Those of the
nonlinear unit on a82a0b1 are 16 RAM banks of the output buffer and 112
register files. Its four table sets on 2a44a76 add 64 register files, 192
macros in all.

The worst paths of these runs are given below. The full-size run before the
registered reads-done flags is listed as well, because its path is the one
that the later cursor resets touch.

.. list-table::
   :header-rows: 1
   :widths: 20 20 10 8 42

   * - Target
     - Commit
     - Slack (ps)
     - Cells
     - From, to
   * - ``make synth``
     - 2b44836
     - 498.0
     - 34
     - hazard index of gw_seq_hazard, state of gw_seq_plan
   * - ``make synth``
     - 2b44836
     - 934.6
     - 5
     - ``rst_n``, ``m_axi_bready`` (the worst path from ``rst_n`` to an
       output)
   * - ``make synth``
     - f77660a
     - 498.0
     - 34
     - hazard index of gw_seq_hazard, state of gw_seq_plan
   * - ``make synth``
     - fba211f
     - 527.7
     - 33
     - hazard index of gw_seq_hazard, state of gw_seq_plan
   * - ``make synth``
     - before the registered reads-done flags
     - 30.2
     - 47
     - read counters of gw_seq_hazard, cursor address of gw_seq_write
   * - ``make synth-reduced``
     - fd62bf5
     - 504.1
     - 36
     - hazard index of gw_seq_hazard, state of gw_seq_plan
   * - ``make synth-nlu``
     - 2b44836
     - 536.9
     - 38
     - rows per command of the sequencer's pass cursor, OUT lead of
       gw_nlu_seq_walk
   * - ``make synth-nlu``
     - 2b44836
     - 928.9
     - 4
     - ``rst_n``, ``pslverr`` (the worst path from ``rst_n`` to an output)
   * - ``make synth-nlu``
     - a67881d
     - 506.6
     - 39
     - rows per command of the sequencer's pass cursor, OUT lead of
       gw_nlu_seq_walk
   * - ``make synth-nlu``
     - 2a44a76
     - 547.2
     - 33
     - rows per command of the sequencer's pass cursor, OUT lead of
       gw_nlu_seq_walk
   * - ``make synth-nlu``
     - a82a0b1
     - 601.7
     - 37
     - rows per command of the sequencer's pass cursor, OUT lead of
       gw_nlu_seq_walk

The netlists of 2b44836 are of the current RTL of both blocks, and were timed
with the current ``syn/timing.tcl``, which times the paths from ``rst_n``. The
others are not of the current RTL, and were timed with the paths from
``rst_n`` cut. In the full-size run the worst path is the same as on f77660a,
and the netlist has 2,948 cells more.

* The engine RTL of f77660a has every change below except the resets of the
  walk, band, fetch and range registers of gw_seq that followed it, the W
  channel that does not wait for AWREADY and the row-wise reads of
  gw_seq_act. Its worst path is the one of fba211f with one cell more. The run
  took 2 hours 44 minutes in Yosys.
* The RTL of fba211f has the registered reads-done flags, the full read runs
  and the slot sizing fix. It does not have the later resets of control
  registers, the abort fix in gw_seq_track, the channel blocks of narrow 1×1
  layers in gw_seq_plan or the register modules shared with the nonlinear
  unit. The reset added to the cursor registers of gw_seq_write puts one more
  gate on the path that was worst before the registered reads-done flags.
* The RTL of fd62bf5 has the split of gw_seq_plan into its steps and the reset
  of the compute walker's band row address, but not the shared register
  modules.
* The RTL of a82a0b1 has the nonlinear unit's interleaved pass order, the
  shared register modules and the reset of the sequencer cursor's position.
  It does not have the split of gw_nlu_reduce into banks or the reset of the
  walker's group-fit counter. The run on fd62bf5 was made before all of these
  changes.
* The RTL of 2a44a76 has the four table sets and the reset of the walker's
  group-fit counter. It does not have the later resets of the walker's,
  cursor's, evaluator's and sum stream's control registers. Without a buffer
  tree estimate, its worst path is through a net of many loads, which the
  buffered analysis times at 547.2 ps.

Timing before placement
~~~~~~~~~~~~~~~~~~~~~~~

``syn/timing.tcl`` times the netlist with OpenSTA at 2,083 ps with the
slow-corner (WC) libraries and ``syn/constraints.sdc``. The netlist is timed
twice. The first analysis takes it as synthesized. The second times every net
of more than 16 loads as a buffer tree of four loads per buffer, with a 10 fF
load on its driver and 50 ps per tree level. The script also counts cells,
area and macros, and reports the worst path to each of the 40 worst endpoints.

The reset port is driven by a BUFx24 cell in the analysis, and its net is
timed as a buffer tree like any other net of high fanout, so every path from
``rst_n`` is timed: to the data pins of the flops through the synchronous
reset, and to ``pready``, ``arvalid``, ``rready``, ``awvalid``, ``wvalid`` and
``bready`` through the gating that holds them low in reset. The script reports
the worst path from ``rst_n`` to an output separately, and
``syn/timing_summary.py`` fails when there is none or its slack is negative.
The buffer tree is an estimate. No layout contains the reset net of a whole
block, because the layout is made unit by unit and a unit times ``rst_n`` as an
ideal input port, so the distribution of the reset net is not laid out or
timed after placement by any run.

``syn/timing_summary.py`` prints these figures and fails when a section of the
report is missing or the slack is negative. In the ``make synth`` run on
fba211f both analyses give a worst slack of 527.7 ps, and no endpoint fails.
The slack is measured before placement, with no wires and only an estimate for
the buffering of high-fanout nets, so it is not a sign-off figure.

Reduced configuration
---------------------

``make synth-reduced``, ``make pnr`` and the gate-level targets of the engine
build it with these defines. The same build runs the four-lane cases of
``make reduced-test``.

.. list-table::
   :header-rows: 1

   * - Define
     - Full size
     - Reduced
   * - ``GW_LANES``
     - 16
     - 4
   * - ``GW_ACT_WORDS``
     - 4,096
     - 2,048
   * - ``GW_WGT_WORDS``
     - 1,024
     - 256
   * - ``GW_OBUF_WORDS``
     - 1,024
     - 256
   * - ``GW_ACC_PIXELS``
     - 1,024
     - 1,024

Four lanes is the smallest lane count the array supports, because a 3×3 beat
carries four input channels and a 1×1 beat 36 channels in four lane groups.
The stores are cut so that every activation bank, the weight ring and every
output buffer bank is one RAM macro. What changes for software is given in the
interface specification, section "Reduced configuration". Every mode runs at
this size, depthwise included, and the 21 four-lane cases in
``dv/tests/cases/reduced/`` pass on it (``make reduced-test``, part of
``make test``).

The reduced block is still far more than 40,000 cells (863,942 in the
``make synth-reduced`` run before the one on fd62bf5), because the line
readers of gw_act_buf (11,468 cells each) shrink only from 48 to 36 with the
lane count. A 1×1 beat needs 36 of them at any size.

Layout
------

``make pnr`` lays out the units of both blocks from synthesis to routing and
then runs ``syn/pnr_report.py`` on each unit's reports. The engine's units are
listed in ``PNR_UNITS`` and those of the nonlinear unit in ``NLU_PNR_UNITS``,
both in ``syn/units.mk`` and smallest first. ``make pnr-unit UNIT=<name>`` lays
out one unit, ``make pnr-nlu`` the nonlinear unit's units, and
``make -j 2 pnr`` runs two at a time.

The flow variant and the design name are the unit's name, so every unit has
its own results, reports and logs. A module with interface ports is laid out
through a wrapper with flat ports in ``syn/wrap/`` (named ``<module>_flat``).
A wrapper of a library module names the wrapped module and the folder of its
package in ``syn/units.mk``. A module that repeats is laid out once. Units
whose ports would not fit around a die sized for 40% utilization get a larger
square die, set in ``syn/units.mk``.

``syn/pnr_report.py`` fails a unit on a missed criterion or a missing report.
A unit passes with every net routed, no router DRC violation, and no negative
setup or hold slack at WC or BC. For every port it prints the minimum and
maximum delay and the worst hold and setup slack through it at both corners.

Hold repair aims 20 ps above zero (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``), and a unit can set a margin of its own in
``syn/units.mk`` (``<unit>_HOLD_MARGIN``).

Engine layout units
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Block unit
     - Layout units
     - Left out
   * - gw_seq
     - gw_seq_track, _fetch, _write, _compute, _act, _plan, _hazard
     - the connecting logic of gw_seq
   * - gw_act_buf
     - gw_act_buf_store, _plan, _issue, gw_act_buf_line
     - its own logic, 4,594 cells including the segment queue
   * - gw_pe_array
     - gw_pe_lane
     - the weight-set select and tag pipeline, 5,639 cells
   * - gw_dma
     - gw_dma_rd_flat, gw_dma_wr_beats, _range, _resp, _pack,
       gw_dma_wr_src_flat, gw_dma_wr_queue_flat
     - the error arbiter of gw_dma, and the own logic of gw_dma_wr without
       its W data queue (3,708 cells, ``make synth-reduced``)
   * - gw_post
     - gw_post_lane, gw_post_params_flat, gw_post_obuf_flat
     - its own logic
   * - gw_csr, gw_wgt, gw_mult_bank, gw_acc_buf
     - the ``_flat`` wrapper of each
     - nothing

The repeated modules laid out once are gw_act_buf_line, gw_pe_lane and
gw_post_lane. gw_dma_wr is split because it is 59,285 cells as a whole. Its W
data queue is an instance of the library FIFO gw_fifo (32 entries of 148 bits,
26,111 cells in ``make synth-reduced``) and is laid out through
gw_dma_wr_queue_flat. The rest of the own logic of gw_dma_wr (its job, range,
command and burst queues) has no flat boundary of its own, and gw_top only
wires the units together.

Every unit in the table below was laid out on its current RTL with the
current ``syn/constraints.sdc``, whose minimum output delay is −20 ps. Each
has every net routed and no router DRC violation, and none has negative setup
or hold slack at WC or BC at 2,083 ps. The worst output hold column is the
smallest hold slack through any output port at either corner. The units were
laid out two to four at a time on one machine beside the synthesis runs and
the test suites.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 14 12 10 8 8 18

   * - Unit
     - Cells after synthesis
     - Die edge (µm)
     - Setup WNS WC / BC (ps)
     - Hold WNS WC / BC (ps)
     - Worst output hold (ps)
     - Runtime (min)
     - Peak memory (GB)
     - Target
   * - gw_dma_wr_beats
     - 598
     - 16.1
     - 855.5 / 1,093.6
     - 54.6 / 35.3
     - 74.5
     - 3.6
     - 1.49
     - ``make pnr-unit``
   * - gw_dma_wr_range
     - 1,587
     - 24.3
     - 889.0 / 1,305.3
     - 54.5 / 36.1
     - 87.9
     - 5.1
     - 1.91
     - ``make pnr-unit``
   * - gw_act_buf_issue
     - 3,044
     - 45.0
     - 536.9 / 923.3
     - 48.5 / 30.5
     - 103.2
     - 27.8
     - 2.95
     - ``make pnr-unit``
   * - gw_dma_wr_resp
     - 3,986
     - 39.5
     - 585.3 / 948.4
     - 55.7 / 35.7
     - 69.4
     - 22.5
     - 2.48
     - ``make pnr-unit``
   * - gw_seq_track
     - 5,624
     - 46.6
     - 578.0 / 944.7
     - 36.9 / 26.9
     - 104.3
     - 26.2
     - 3.22
     - ``make pnr-unit``
   * - gw_post_lane
     - 6,264
     - 45.0
     - 566.9 / 1,170.3
     - 60.2 / 40.3
     - 106.2
     - 18.3
     - 3.30
     - ``make pnr-unit``
   * - gw_act_buf_plan
     - 7,402
     - 51.4
     - 687.0 / 1,003.3
     - 36.4 / 28.5
     - 106.0
     - 26.5
     - 3.76
     - ``make pnr-unit``
   * - gw_acc_buf_flat (2 RAM macros)
     - 7,284
     - 131.6
     - 910.0 / 1,388.4
     - 44.3 / 17.9
     - 159.7
     - 23.4
     - 5.49
     - ``make pnr-unit``
   * - gw_mult_bank_flat
     - 12,552
     - 72.0
     - 625.4 / 1,169.1
     - 57.2 / 35.0
     - 125.0
     - 60.1
     - 4.94
     - ``make pnr-unit``
   * - gw_seq_fetch
     - 4,094
     - 90.0
     - 814.7 / 1,065.0
     - 46.1 / 32.1
     - 110.1
     - 29.6
     - 5.13
     - ``make pnr-unit``
   * - gw_seq_act
     - 15,091
     - 100.0
     - 255.3 / 1,020.4
     - 61.0 / 34.8
     - 132.4
     - 65.3
     - 7.04
     - ``make pnr-unit``

gw_acc_buf_flat failed its first layout with the current constraints. Hold
repair at 20 ps left one path from a register to a write data pin of a RAM
macro at −1.4 ps at BC after routing (7,284 cells, 898.7 / 1,399.6 ps setup,
16.5 / −1.4 ps hold, 40.9 minutes), because the macros are clocked from a later
branch of the tree than the registers that drive them. The unit's hold repair
margin was then raised to 40 ps (``gw_acc_buf_flat_HOLD_MARGIN`` in
``syn/units.mk``), and with it the unit passes with the figures in the
table.

The units below passed in earlier runs whose minimum output delay was
+20 ps, a hold requirement that every path meets, so their output hold was
never checked. They have not been laid out with the current constraints.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 14 12 8 8 18

   * - Unit
     - Cells after synthesis
     - Die edge (µm)
     - Setup WNS WC / BC (ps)
     - Hold WNS WC / BC (ps)
     - Runtime (min)
     - Peak memory (GB)
     - Commit and constraints
   * - gw_seq_compute
     - 13,306
     - 90
     - 391.1 / 1,098.4
     - 58.4 / 39.7
     - 167.0
     - 5.89
     - fd62bf5, a fixed 140 ps in the minimum input delay
   * - gw_seq_plan
     - 14,431
     - 70.9
     - 750.2 / 1,046.5
     - 56.8 / 47.6
     - 195.0
     - 5.41
     - fd62bf5, a fixed 140 ps in the minimum input delay
   * - gw_dma_wr_src_flat
     - 12,291
     - 67.0
     - 580.9 / 1,137.7
     - 50.1 / 31.2
     - 118.0
     - 5.36
     - 27ca173

gw_seq_compute has since had resets added to control registers that had none.
It was started again with the current constraints and stopped after a few
minutes, because it could not finish within the time left for the runs.
gw_seq_plan and gw_dma_wr_src_flat are of their current RTL. Their runtimes
are from a machine at a load average of about 13 to 20.

These units were started and stopped without a figure, to free memory or
time for other checks.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Where it was stopped
   * - gw_csr_flat
     - In its first pass of detailed routing, after about two and a half
       hours, with the earlier constraints. It is about 34,000 cells and
       needed 7.5 to 8 GB in detailed routing.
   * - gw_dma_rd_flat
     - In its first pass of detailed routing, after about two and a half
       hours, with the earlier constraints and before the read request's
       store step. It is about 32,000 cells and needed 7.5 to 8 GB in detailed
       routing.
   * - gw_dma_wr_queue_flat
     - Killed in detailed routing at about 8 GB, after about an hour and a
       half of it, with the earlier constraints. It is 26,160 cells after
       synthesis in ``make pnr-unit``.
   * - gw_post_params_flat
     - In its first optimization pass of detailed routing, after an hour and
       a half, with 2,814 violations after the initial pass, with the earlier
       constraints.
   * - gw_dma_wr_pack
     - At the start of detailed routing, after about an hour, at 2.5 GB, with
       the earlier constraints.
   * - gw_act_buf_line
     - In placement with the current constraints, a few minutes after it
       started, to free memory for ``make synth``.

The other 6 units have not been laid out: gw_seq_write, gw_seq_hazard,
gw_act_buf_store, gw_wgt_flat, gw_pe_lane and gw_post_obuf_flat, the last
three with RAM macros. The logic of gw_seq, gw_act_buf, gw_pe_array, gw_dma,
gw_dma_wr and gw_post outside their layout units has no layout of its own.

Nonlinear unit layout units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The nonlinear unit has no reduced size, because its 16 lanes are the 16 bytes
of a beat, so its units are built at the block's own parameters with the same
configuration and SDC as the engine's. A unit whose stores map to macros names
them in ``syn/units.mk`` (``<unit>_MACROS``), and gw_nlu_recip is built with
the tag width that gw_nlu_eval gives it (``<unit>_PARAMS``). gw_nlu_reduce and
gw_nlu_reduce_sum (66,952 and 46,323 cells) are split by stage and by bank
(nonlinear unit architecture, section "Datapath pipeline"), and their 16 slot
banks and 16 sum banks are laid out once each.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Block unit
     - Layout units
     - Left out
   * - gw_nlu_seq
     - gw_nlu_seq_track, _progress, _write, _admit, _walk
     - the connecting logic of gw_nlu_seq and its request and command queues
   * - gw_nlu_eval
     - gw_nlu_ratio, gw_nlu_recip, gw_nlu_exp_step
     - the own logic of gw_nlu_eval and gw_nlu_exp (2,772 cells), and
       gw_nlu_exp_tables (3,628 cells), which has no clock
   * - gw_nlu_reduce
     - gw_nlu_reduce_bank, _sum_bank, _tree, _lookup
     - the hold and slot stages of gw_nlu_reduce, and the beat fields,
       reciprocal stream and stream queue of gw_nlu_reduce_sum
   * - gw_nlu_out
     - gw_nlu_ratio, gw_nlu_out_buf_flat
     - its own logic, 8,828 cells
   * - gw_nlu_table, gw_nlu_csr
     - the ``_flat`` wrapper of each
     - nothing
   * - gw_dma
     - none, the engine's gw_dma units stand for it
     - all of it
   * - gw_nlu_top
     - none
     - its own logic, 2,068 cells

The block's gw_dma differs from the engine's reduced one only in the output
buffer address, 10 bits rather than 8, which widens the request's source field
by two bits and the bank counter of gw_dma_wr_src from 2 to 4 bits. Its read
side, with the word FIFO and the read geometry FIFO, is the same logic at both
sizes, so the engine's gw_dma_rd_flat, gw_dma_wr_* and gw_dma_wr_queue_flat
units stand for it (the W queue is 26,111 cells in the engine and 26,113
here). The descriptor queue is laid out inside gw_nlu_csr_flat.
gw_nlu_exp_tables was laid out once, with every net routed, no router DRC
violation and positive slack against its port budgets, and then taken off the
list, because ``syn/pnr_report.py`` fails a unit without a clock.

Every unit in the next table was laid out on its current RTL with the current
constraints, and ``syn/pnr_report.py`` passes it.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 14 12 10 8 8 18

   * - Unit
     - Cells after synthesis
     - Die edge (µm)
     - Setup WNS WC / BC (ps)
     - Hold WNS WC / BC (ps)
     - Worst output hold (ps)
     - Runtime (min)
     - Peak memory (GB)
     - Target
   * - gw_nlu_reduce_sum_bank (1 register file)
     - 1,790
     - 36.9
     - 600.3 / 954.9
     - 45.5 / 14.4
     - 116.3
     - 6.7
     - 2.09
     - ``make pnr-unit``
   * - gw_nlu_seq_track
     - 2,790
     - 32.4
     - 639.3 / 969.1
     - 41.2 / 29.2
     - 104.2
     - 16.9
     - 2.26
     - ``make pnr-unit``
   * - gw_nlu_reduce_bank (2 register files)
     - 3,206
     - 42.3
     - 866.8 / 1,065.6
     - 60.6 / 13.7
     - 130.1
     - 27.4
     - 3.96
     - ``make pnr-unit``
   * - gw_nlu_seq_progress
     - 4,234
     - 55.0
     - 664.3 / 1,070.7
     - 58.2 / 34.7
     - 100.5
     - 20.1
     - 3.97
     - ``make pnr-unit``
   * - gw_nlu_ratio
     - 5,195
     - 42.5
     - 810.9 / 1,378.4
     - 21.6 / 21.2
     - 103.7
     - 15.3
     - 2.94
     - ``make pnr-unit``
   * - gw_nlu_exp_step
     - 9,894
     - 58.9
     - 210.7 / 971.9
     - 67.2 / 33.6
     - 106.5
     - 22.2
     - 4.05
     - ``make pnr-unit``

The units below passed in earlier runs with the minimum output delay of
+20 ps, and have not been laid out with the current constraints.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 14 12 8 8 18

   * - Unit
     - Cells after synthesis
     - Die edge (µm)
     - Setup WNS WC / BC (ps)
     - Hold WNS WC / BC (ps)
     - Runtime (min)
     - Peak memory (GB)
     - Commit and constraints
   * - gw_nlu_recip
     - 9,518
     - 64.7
     - 981.3 / 1,366.9
     - 44.3 / 19.9
     - 89.8
     - 3.90
     - f77660a, its current RTL, a fixed 140 ps in the minimum input delay
   * - gw_nlu_seq_admit
     - 8,396
     - 60
     - 894.5 / 1,098.1
     - 45.8 / 47.7
     - 95.3
     - 3.83
     - f77660a, its current RTL, a fixed 140 ps in the minimum input delay
   * - gw_nlu_seq_write
     - 9,497
     - 60.1
     - 683.9 / 1,195.2
     - 48.5 / 51.0
     - 105.3
     - 3.71
     - f77660a, its current RTL, a fixed 140 ps in the minimum input delay
   * - gw_nlu_reduce_tree
     - 15,445
     - 78.7
     - 911.9 / 1,283.9
     - 49.7 / 30.6
     - 22.0
     - 6.31
     - e82032b, its current RTL
   * - gw_nlu_reduce_lookup
     - 10,833
     - 90
     - 784.0 / 1,048.4
     - 37.9 / 28.6
     - 18.7
     - 6.79
     - e82032b, its current RTL
   * - gw_nlu_seq_walk
     - 33,423
     - 102.4
     - 386.9 / 947.0
     - 65.0 / 40.8
     - 37.0
     - 10.35
     - e82032b, before the read request's store step that its cursor now sets

gw_nlu_reduce_lookup was started again with the current constraints and
stopped in routing to free memory for ``make synth``.

gw_nlu_out_buf_flat, the 16 RAM banks of the output buffer, failed twice in
CTS with the earlier constraints, where hold repair stopped at its buffer
limit. The clock tree of the macros ends about 250 ps later than that of the
registers after CTS has balanced the two, so every path from an input or a
register into a macro pin needs that much delay. The first attempt, with the
fixed 140 ps in the minimum input delay, had 3,738 endpoints with hold
violations and a worst hold slack of −477.7 ps. The second, with the input
delays taken from the clock at one of the unit's registers, had 1,223
endpoints and −262.0 ps on the address pins of the macros when repair stopped.
After two attempts this is listed as a miss. It has not been run with the
current constraints.

The other units have no figure:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Unit
     - State
   * - gw_nlu_csr_flat
     - Stopped in the first pass of detailed routing at 6.6 GB to free
       memory for other checks, with the earlier constraints.
   * - gw_nlu_table_flat
     - Not laid out. With four table sets it holds 128 register files.

Corners and input delays
~~~~~~~~~~~~~~~~~~~~~~~~

The BC library set of the flow mixes FF libraries of 2025 with SS libraries
of 2021, so OpenSTA warns that some XNOR, XOR and half-adder arcs of one are
missing from the other (STA-1111), and what that does to BC timing has not
been looked into.

The input delays of a unit are taken from the clock pin of one of its
registers (``-reference_pin`` in ``syn/constraints.sdc``), because the flops
that drive an input in the block sit on the same clock tree. Before CTS that
pin has the ideal clock, and after it the clock of the built tree, so the
minimum input delay follows the unit's own insertion delay. Units laid out
before commit 27ca173 used a fixed 140 ps for that delay instead, and
gw_csr_flat showed hold violations of up to 114 ps before repair after CTS
with it, which suggests a deeper clock tree there. In a unit of RAM macros,
such as gw_nlu_out_buf_flat, the macro tree ends later than the register tree
that the reference pin sits on, so the paths into the macros still need hold
buffers.

Gate level
----------

The netlists are simulated in Icarus. A run from X uses the platform's cell
models as they are. A run from zero replaces the model of the flop cell with
``dv/gate/gw_gate_dff_zero.v``. The RAM macros are modelled by
``dv/gate/gw_gate_fakeram.v``. The register files have no usable Verilog model
in the platform, because its models use pin names that do not match the
Liberty files, so ``dv/gate/gw_gate_regfile.v`` models them from the Liberty
pin names. Both macro models turn every word that a write with an unknown
enable or address could reach into X. The testbenches of both blocks share
their bench, reset and port connection code in ``dv/gate/``.

Engine
~~~~~~

These checks ran on the ``make synth-reduced`` netlist of fd62bf5.

.. list-table::
   :header-rows: 1
   :widths: 60 15 25

   * - Check
     - Result
     - Target
   * - One four-lane 3×3 layer (``reduced_gate_conv3x3``) in Icarus started
       from X with the platform's cell models, pushed over APB, served over
       AXI from a memory image, record and all 128 output bytes compared with
       the model
     - passed (535 cycles)
     - ``make gate-test-x``
   * - The same layer with every flop starting at zero
     - passed
     - ``make gate-test``
   * - Reset from X in Icarus with the platform's cell models and a
       behavioural RAM model, every valid, ready, interrupt and APB response
       output known in reset and for 32 cycles after, then an ``ID`` read
     - passed
     - ``make gate-reset``

The three checks passed with the testbenches of fd62bf5 and again with those
of 52d4527, whose bench and reset code is shared with the nonlinear unit's and
whose RAM model turns every word that a write with an unknown enable or
address could reach into X. The testbenches now also share the netlist's port
connections and the reset, push, poll and record steps, and this version has
not been run on a netlist. Icarus compiles it against a stand-in module with
the netlist's ports. Built with Verilator on the reduced RTL in place of the
netlist, the layer passes in the same 535 cycles. The reset check passes there
too, which shows only that the testbench works, because Verilator has no
unknown values.

Nonlinear unit
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 44 26 18

   * - Netlist
     - Check
     - Result
     - Target
   * - 2b44836
     - Four descriptors (SIGMOID, TANH, SOFTMAX_C, SOFTMAX_S) pushed over APB
       and served over AXI from a memory image, every flop starting at zero,
       records and all 174 output bytes compared with the model
     - passed (1,407 cycles, 4 minutes 8 seconds)
     - ``make nlu-gate-test``
   * - 2b44836
     - Reset from X, then an ``ID`` read
     - passed (2 minutes 37 seconds)
     - ``make nlu-gate-reset``
   * - 2b44836
     - The four descriptors started from X
     - passed (1,407 cycles, all 174 bytes, 5 minutes 32 seconds)
     - ``make nlu-gate-test-x``
   * - a67881d
     - Four descriptors (SIGMOID, TANH, SOFTMAX_C, SOFTMAX_S) pushed over APB
       and served over AXI from a memory image, every flop starting at zero,
       records and all 174 output bytes compared with the model
     - passed (1,407 cycles, 2 minutes 34 seconds)
     - ``make nlu-gate-test``
   * - a67881d
     - Reset from X, then an ``ID`` read
     - passed (1 minute 31 seconds)
     - ``make nlu-gate-reset``
   * - a67881d
     - The four descriptors started from X
     - passed (1,407 cycles, all 174 bytes, 4 minutes 46 seconds)
     - ``make nlu-gate-test-x``
   * - 2a44a76
     - Four descriptors (SIGMOID, TANH, SOFTMAX_C, SOFTMAX_S) pushed over APB
       and served over AXI from a memory image, every flop starting at zero,
       records and all 174 output bytes compared with the model
     - passed (1,407 cycles, 5 minutes 43 seconds)
     - ``make nlu-gate-test``
   * - 2a44a76
     - Reset from X, then an ``ID`` read
     - passed (3 minutes 20 seconds)
     - ``make nlu-gate-reset``
   * - 2a44a76
     - The four descriptors started from X
     - failed at the first W beat, about cycle 400
     - ``make nlu-gate-test-x``
   * - a82a0b1
     - Four descriptors (SIGMOID, TANH, SOFTMAX_C, SOFTMAX_S) pushed over APB
       and served over AXI from a memory image, every flop starting at zero,
       records and all 174 output bytes compared with the model
     - passed (1,407 cycles)
     - ``make nlu-gate-test``
   * - a82a0b1
     - The netlist from X with the platform's cell models, every valid,
       ready, interrupt and APB response output known in reset and for 32
       cycles after, then an ``ID`` read
     - passed
     - ``make nlu-gate-reset``
   * - a82a0b1
     - The four descriptors started from X
     - failed, ``m_axi_rready`` unknown from cycle 387
     - ``make nlu-gate-test-x``
   * - fd62bf5
     - The four descriptors, every flop starting at zero
     - passed (3 minutes 41 seconds, 4.3 GB)
     - ``make nlu-gate-test``
   * - fd62bf5
     - Reset from X
     - passed (2 minutes 18 seconds, 4.6 GB)
     - ``make nlu-gate-reset``
   * - fd62bf5
     - The four descriptors started from X
     - failed at cycle 96
     - ``make nlu-gate-test-x``

The case and the reset check first passed on the netlist of fd62bf5. The rows
of a82a0b1 were measured with the testbenches of 52d4527, and those of
2a44a76 with the current ones, which share their port connections and their
reset, push, poll and record steps with the engine's.

On the netlist of 2a44a76 the case from X runs past cycle 387, where the
group-fit counter stopped it on a82a0b1. The first W beat (address 0x10002000,
strobes 0xFFF8) carries unknown data in every strobed byte. A dump of the top
and of gw_nlu_out, gw_nlu_table, gw_nlu_eval and gw_nlu_reduce shows no valid,
ready or last signal of those units unknown after reset. Bytes 11 to 15 of
that word were written known into the output buffer and are unknown on W, so
the unknown value is likely to arise between the output buffer's write port
and the W channel, in the buffer's macro model or the write data path of
gw_dma. It was not traced further, because the later commit a67881d gave the
walker's, cursor's, evaluator's and sum stream's control registers a reset,
and on its netlist the case passes from X. Which of those registers held the
unknown value was not determined.

Unknown values from synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A register without a reset whose load synthesis builds from its own output can
stay unknown from power-up in a netlist started from X, although the RTL
leaves it known. Each register found so far has been given a reset.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Netlist
     - Register
     - What was traced
   * - engine, before fd62bf5
     - the compute walker's ``band_row_addr``
     - Synthesis mapped its zero load as x & ~x on the old value of one bit
       (an OA21 cell whose inputs are the bit and, through an OR3, its
       inverse), so the layer failed from X. The register has had a reset
       since, and the layer passes from X on fd62bf5.
   * - nonlinear unit, fd62bf5
     - the walker's loop counter ``outer_left``
     - Synthesis built its hold term from its own output
       (D = AO21(A1 = Q, A2, B = OA211(..., C = ~Q))), so its load stayed
       unknown although both terms were 1, and the case failed at cycle 96.
       The cursor's position registers now have a reset, and the case then
       runs to cycle 387.
   * - nonlinear unit, a82a0b1
     - bit 0 of the walker's group-fit counter ``fit_bit``
     - Synthesis built its load from its own output (AO21 with A1 = ~Q and
       B = Q & 1, unknown although both selects are 1). It stays unknown from
       power-up and spreads into the walker's state once a second
       descriptor's group is fitted (cycle 381). ``m_axi_rready`` becomes
       unknown at cycle 387, then ``m_axi_arvalid`` and both interrupts. A
       dump of that run traced it. ``fit_bit`` has a reset since, and on the
       netlist of 2a44a76 the case runs past cycle 387.
