..
   ============================================================================
   physical.rst
   Synthesis, layout and timing on ASAP7
   ============================================================================

=================================
Kununurra-DCLS Physical Design
=================================

1 Flow
======

The design is built with the stock OpenROAD flow scripts on the ASAP7 PDK
(RVT cells) for one clock at 575 MHz. One flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
every run. The RTL is read through the slang front end with
``KUN_SRAM_MACRO`` and ``KUN_ASAP7`` defined, so each undo bank is tiled from a
``fakeram7_128x64`` and a ``fakeram_512x8`` macro and the checking clock is
gated by the library cell ``ICGx1_ASAP7_75t_R``. The macro simulation models
are never read by synthesis.

The make variable ``UNIT`` names the module that a run takes. It is
``kun_dcls_top`` unless set, and a unit is built from the same configuration
and constraints as the whole design. Reports are written under ``build/``.

.. list-table:: Targets
   :header-rows: 1
   :widths: 16 56 28

   * - Target
     - Run
     - Reports
   * - ``make synth``
     - Flow synthesis (Yosys, ABC speed script), then OpenROAD timing of the
       netlist at the slow corner before placement
     - ``build/synth/reports/asap7/<UNIT>/base/``: ``synth_summary.txt``,
       ``synth_paths.rpt``, ``synth_endpoints.txt``, ``synth_stat.txt``
   * - ``make pnr``
     - Flow from synthesis to finish: floorplan, placement, clock tree,
       global and detailed routing, extraction and final timing at the slow
       (WC) and fast (BC) corners
     - ``build/pnr/reports/asap7/<UNIT>/base/6_finish.rpt`` and the stage
       logs in ``build/pnr/logs/asap7/<UNIT>/base/``

The slow corner is the SS library at 0.63 V and 100 C, and the fast corner is
the FF library at 0.77 V and 25 C. The fakeram macros have one timing view,
which is used at both corners.

2 Constraints
=============

The clock and every port but the clock are constrained as in the table.

.. list-table:: Constraints
   :header-rows: 1
   :widths: 36 20 44

   * - Item
     - Value
     - Ports
   * - Clock period (575 MHz)
     - 1739 ps
     - ``clk_i``
   * - Input delay, maximum and minimum
     - 520 ps, 50 ps
     - Every input but ``clk_i``
   * - Output delay, maximum and minimum
     - 520 ps, -20 ps
     - Every output
   * - False path
     - every path
     - From ``rst_ni``

The reset input asserts every flop asynchronously, and its release reaches the
flops only through the reset synchronizer, whose output is timed. The paths
from ``rst_ni`` are therefore false paths. The synchronized reset is not
buffered before placement, so ``make synth`` checks setup on data pins only,
and recovery and removal are checked by ``make pnr`` after the reset tree is
buffered. In a unit run ``rst_ni`` is the synchronized reset, and the same
false path leaves its recovery and removal to the whole-design layout.

3 Synthesis
===========

The whole design was synthesized and timed by ``make synth`` once the
rollback sequence drove the restore, so the undo banks and the restore logic
are kept. The timing is taken before placement, with ideal clocks and without
wire parasitics, so it bounds the logic delay only. The table gives the
results.

.. list-table:: Whole design, ``make synth``
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Standard cells
     - 442,436
   * - Design area, macros included
     - 67,262 um^2
   * - RAM macros
     - 32 (16 ``fakeram7_128x64``, 16 ``fakeram_512x8``)
   * - Worst negative slack at the slow corner (setup)
     - -524.2 ps
   * - Total negative slack at the slow corner (setup)
     - -5,955 ps

Every failing path ended in the 64-bit counters of the checkpoint's counter
mirrors, starting at ``core0_halt_ack_i`` (the leading core's run flag, which
decided the increment of the free-running count in the same cycle) or at the
policy's record output (the instret increments of a record pair). The mirrors
were then restructured so that each increment is registered as a step and
added in the next cycle, and the checkpoint unit alone met the clock with a
worst slack of +153.7 ps (``make synth UNIT=kun_checkpoint``). The whole
design has not been synthesized again since that change. The worst paths
outside the mirrors had positive slack: the device-range compares from
``core0_dreq_i`` into the ingress registers (+21.9 ps) and the trailing
signature count (+48.2 ps).

Each unit was also synthesized alone with ``make synth UNIT=<module>``. The
table gives the cell counts, which decide how the layout is split.

.. list-table:: Units, ``make synth UNIT=<module>``
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells
     - Worst slack
   * - ``kun_store_buffer``
     - 121,062
     - +395.9 ps
   * - ``kun_shadow``
     - 109,440
     - +481.9 ps
   * - ``kun_checkpoint``
     - 52,356, of which 32 are macros
     - +497.3 ps
   * - ``kun_bus``
     - 48,587
     - +465.2 ps
   * - ``kun_signature``
     - 47,561
     - +516.7 ps
   * - ``kun_ingress``
     - 23,901
     - +366.4 ps
   * - ``kun_control``
     - 13,096
     - +552.5 ps
   * - ``kun_policy``
     - 6,789
     - +486.8 ps
   * - ``kun_compare``
     - 2,903
     - +844.4 ps
   * - ``kun_io``
     - 2,672
     - +625.6 ps
   * - ``kun_rollback_seq``
     - 1,227
     - +608.3 ps

4 Worst Paths
=============

The table lists the ten worst paths of the whole design from ``make synth``,
one per start point and end instance, grouped by the unit they end in. Depth
counts the cells between the start and end points.

.. list-table:: Worst paths at the slow corner before placement
   :header-rows: 1
   :widths: 14 30 36 8 12

   * - Unit
     - Start point
     - End point
     - Depth
     - Slack
   * - control
     - ``s_apb_pstrb_i[0]``
     - ``u_control.cfg_o[722]``
     - 23
     - +206.8 ps
   * - bus
     - ``core0_freq_i[1]``
     - ``u_bus.err_o[0]``
     - 22
     - +232.3 ps
   * - bus
     - ``core0_freq_i[1]``
     - ``u_bus.u_fetch0.gen_id_q[0]``
     - 21
     - +252.3 ps
   * - bus
     - ``core0_freq_i[1]``
     - ``u_bus.u_fetch0.u_ar_slice.out_data_o[33]``
     - 21
     - +257.5 ps
   * - bus
     - ``core0_freq_i[1]``
     - ``u_bus.u_data1.err_pending_q``
     - 21
     - +275.4 ps
   * - ingress
     - ``core0_dreq_i[146]``
     - ``u_ingress.u_lead_requests.stage_q[233]``
     - 20
     - +313.2 ps
   * - ingress
     - ``core0_dreq_i[146]``
     - ``u_ingress.u_lead_queue.mem_q[381]``
     - 20
     - +314.5 ps
   * - store buffer
     - ``u_checkpoint.head_q[1]``
     - ``u_store_buffer.valid_q[9]``
     - 25
     - +383.3 ps
   * - store buffer
     - ``u_store_buffer.u_lookup.s2_unc_q[2]``
     - ``u_store_buffer.u_lookup.s3_unc_first_q[63]``
     - 19
     - +391.1 ps
   * - rollback sequencer
     - ``core0_halt_ack_i``
     - ``u_rollback_seq.wait_q[14]``
     - 20
     - +405.8 ps

The seven worst paths start at input ports, so they carry the 520 ps input
delay and have 1.2 ns for 20 to 23 levels of logic. The deepest register path
runs from the checkpoint slot head through 25 levels to the store-buffer valid
bits, and the next ones from the same head reach the policy counters
(24 levels, +412.9 ps) and the shadow PC (24 levels, +458.4 ps). The
store-buffer youngest select (19 levels) is the worst path inside one unit.

5 Layout
========

The whole design is past the 40,000 cells that one layout takes, and its sizes
are package constants, so ``make pnr`` takes it unit by unit. The units were
chosen from the worst paths of section 4 among those under 40,000 cells
(``kun_control``, ``kun_ingress`` and ``kun_policy``). ``kun_bus``, the other
unit with paths in that list, is past 40,000 cells. Every unit port takes the
input or output delay of section 2 in place of its real neighbour, so a unit's
figures are not its timing within the whole design.

A unit with many port bits needs a larger die to place its pins, so
``CORE_UTILIZATION`` is lowered on the command line for it. The table gives the
results of the layouts that finished.

.. list-table:: Layout, ``make pnr UNIT=<module>``
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``kun_control``
     - ``kun_ingress``
   * - Port bits
     - 1,614
     - 5,784
   * - ``CORE_UTILIZATION``
     - 40 (default)
     - 15
   * - Standard cells after layout
     - 17,992
     - 32,439
   * - Die area, utilization
     - 4,642 um^2, 47.6%
     - 23,360 um^2, 16.9%
   * - Nets routed, router DRC violations
     - all, 0
     - all, 0
   * - Worst setup slack, slow corner
     - +407.5 ps
     - +132.5 ps
   * - Worst hold slack, fast corner
     - +21.3 ps
     - +30.0 ps
   * - Total negative setup and hold slack
     - 0 ps, 0 ps
     - 0 ps, 0 ps
   * - Run time from floorplan, peak memory
     - 1 hour 41 minutes, 5.9 GB (4 threads)
     - 1 hour 42 minutes, 7.9 GB (3 threads)

The worst setup path of ``kun_control`` runs from ``paddr_i[2]`` to
``cfg_o[28]``, and that of ``kun_ingress`` from ``skew_i[2]`` through the unit
to ``core_drsp_o[69]``, where both port delays apply.

The layout of ``kun_policy`` (``CORE_UTILIZATION=30``, 2,439 port bits) stopped
in clock-tree synthesis. After the clock tree was built, 1,077 endpoints failed
hold, the worst by 167.5 ps, and hold repair reached the flow's buffer limit
after 2,168 buffers with the worst hold slack at -114.3 ps. The worst
endpoints are registers loaded straight from input ports (``rec_i`` into
``u_count.rec_o``), where the 50 ps minimum input delay is shorter than the
clock insertion delay of the placed tree.
