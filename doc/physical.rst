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
``KUN_SRAM_MACRO`` and ``KUN_ASAP7`` defined, so each undo RAM keeps its 64
data bits in a ``fakeram7_128x64`` macro and its 8 check bits in a
``fakeram7_256x32`` macro, and the checking clock is gated by the library cell
``ICGx1_ASAP7_75t_R``. The macro simulation models are never read by
synthesis.

The check bits were first held in a ``fakeram_512x8`` macro, and no layout of
``kun_ckpt_banks`` got past the power grid with it. The platform's grid joins
a macro only where its M5 straps cross the macro's M4 power pins, and the
straps come in VDD and VSS pairs every 5.4 um, with 5.09 um between pairs.
The power pins of ``fakeram_512x8`` span 4.08 um of its 4.18 um width, so a
macro placed between two pairs has no via to the grid, and the flow stops
with PDN-0233. A larger halo moves the macros but does not widen them. In
the run up to the grid at ``CORE_UTILIZATION=20`` five of the 16 had no strap
over their pins and were left unjoined (PDN-0232). The pins of
``fakeram7_128x64`` span 16.6 um and always cross three pairs.

The power pins of ``fakeram7_256x32`` span 8.26 um, more than the 5.71 um
that always holds a whole pair, so it is joined wherever it is placed. It uses
768 of its 8,192 bits and has the area of a ``fakeram7_128x64``
(344 um^2). The undo RAM keeps its ports, its one-cycle read and its power
states, and the check-bit macro is enabled, written and masked exactly as
the data macro. The other choices cost more. Flops behind the same wrapper,
with one clock gate per word and the off state modelled by a live bit per
word, took ``kun_ckpt_banks`` from 11,077 to 53,375 cells and 14,878 um^2 in
the synthesis step of ``make pnr``, past the 50,000 cells of one layout
(section 5.1). A
wider word would need the 256-bit ``fakeram7_64x256``, about three times the
area of the two macros it would replace.

The make variable ``UNIT`` names the module that ``make synth`` takes. It is
``kun_dcls_top`` unless set. ``make pnr`` takes the layouts of the
``LAYOUTS`` table of the Makefile (section 5). Reports are written under
``build/``.

.. list-table:: Targets
   :header-rows: 1
   :widths: 16 56 28

   * - Target
     - Run
     - Reports
   * - ``make synth``
     - Flow synthesis (Yosys, ABC speed script), then OpenROAD timing of the
       netlist at the slow corner before placement. Fails on a negative
       setup, recovery or removal slack.
     - ``build/synth/reports/asap7/<UNIT>/base/``: ``synth_summary.txt``,
       ``synth_paths.rpt``, ``synth_endpoints.txt``, ``synth_recovery.rpt``,
       ``synth_stat.txt``
   * - ``make pnr``
     - Every layout of ``LAYOUTS``, each by the flow from synthesis to
       finish: floorplan, placement, clock tree, global and detailed routing,
       extraction and final timing at the slow (WC) and fast (BC) corners,
       then each corner alone. A layout with ``CUT`` starts from a netlist
       with the named submodules cut out (section 5.1). Fails unless every
       layout passes the checks of ``make pnr-report``.
     - ``build/pnr/reports/asap7/<layout>/base/6_finish.rpt`` and
       ``6_corners.rpt``, and the stage logs in
       ``build/pnr/logs/asap7/<layout>/base/``
   * - ``make pnr-<layout>``
     - One layout of ``LAYOUTS``, with the same checks
     - As ``make pnr``
   * - ``make pnr-report``
     - One line of figures per layout of ``LAYOUTS`` in the flow folder
       ``PNR_BUILD`` (``build/pnr`` unless set). Fails on a missing layout
       or a missed sign-off check (section 5.2).
     - Printed only
   * - ``make gate-sim``
     - A mode 2 rollback on the synthesized netlist in Icarus, against
       Spike (section 6)
     - ``build/gate/icarus_sim/run/``
   * - ``make gate-reset``
     - The synthesized netlist started from X in Icarus, checked for known
       control outputs after reset (section 6)
     - ``build/gate/icarus/run/``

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
     - ``clk_i``, and ``clk_check_i`` of a unit run that has it
   * - Input delay, maximum and minimum
     - 520 ps, 150 ps
     - Every input but the clocks
   * - Input delay, maximum, of the configuration
     - 200 ps
     - ``cfg_i``
   * - Input delay, minimum, for hold and removal at checking-clock registers
     - 400 ps from ``clk_check``
     - Every input but the clocks, in a unit run that has ``clk_check_i``
   * - Output delay, maximum and minimum
     - 520 ps, -20 ps
     - Every output
   * - Output delay, maximum, for setup from checking-clock registers
     - 170 ps to ``clk_check``
     - Every output, in a unit run that has ``clk_check_i``
   * - False path
     - every path
     - From ``rst_ni`` of the whole design
   * - False path, hold only
     - from ``clk`` to ``clk_check``
     - Through every input but the clocks, in a unit run that has
       ``clk_check_i``
   * - False path, setup only
     - from ``clk_check`` to ``clk``
     - Through every output, in a unit run that has ``clk_check_i``

The minimum input delay is 50 ps plus ``launch_latency`` (100 ps), because a
unit's inputs are launched by registers of other units on the same clock tree,
which change no earlier than that tree's insertion delay after the edge. The
smallest fast-corner insertion delay of the ``kun_policy`` layout's tree was
101 ps. Without it, hold repair padded every register loaded from a port
against a launch at the ideal edge and ran out of buffers.

In the whole design the checking clock is the main clock after its gate, so
its registers and the registers that launch a unit's inputs hang on one tree. A
unit run builds the checking tree alone from ``clk_check_i``, so without a
matching launch delay the whole insertion delay of that tree counts against
the 150 ps minimum input delay. In the ``kun_ingress`` layout this left hold
repair at the buffer limit (section 5). The hold and removal checks at the
checking-clock registers therefore take the inputs from ``clk_check``, 50 ps
plus ``check_insertion`` (350 ps) after its edge, and the hold checks from the
``clk`` input delays to those registers are false paths. This bounds the
insertion delay the checking tree can take before hold repair adds buffers.
The 350 ps is a budget, about a fifth of the clock period. The
``kun_ingress`` runs of section 5 met hold with it. Setup checks, and the
checks at registers on ``clk_i``, keep the ``clk`` input delays.

The outputs are the mirror case. The registers that take a unit's outputs
hang on the tree of the registers that launch them, so in the whole design
a checking register's insertion delay is matched at the capture. A unit run
counts it in full against the output budget, which left ``kun_ingress``
247 ps short on ``chk_valid_o``. Setup from checking-clock registers to the
outputs is therefore checked against ``clk_check`` with the 520 ps budget
less ``check_insertion``, and not against ``clk``.

A unit whose registers all hang on the checking clock in the whole design,
and whose own tree is deep, takes ``LAUNCH_LATENCY=350`` on the make command
line, which gives its inputs the checking tree's bound in place of
``launch_latency`` (the minimum input delay becomes 400 ps). Its inputs are
launched by registers of the same tree. ``kun_signature``, whose 6,375
registers made hold repair reach the buffer limit at the 150 ps minimum, and
``kun_ckpt_banks`` are laid out so (section 5).

Every unit's ``cfg_i`` is the configuration register of ``kun_control``
(``cfg_q``), wired to the unit with no logic between. Its maximum input delay
is therefore the launching register's clock-to-output and route, taken as
200 ps, and not the 520 ps budget of a launching path with logic. The
``kun_ingress`` layout missed setup by 246.1 ps after global routing on the
520 ps budget (section 5), on a path from ``cfg_i`` through the device-range
compare to ``cmp_lead_dreq_device_o``. The earlier layouts of ``kun_bus``
and ``kun_store_buffer`` in section 5 were started before this change and
time ``cfg_i`` at 520 ps, which is the stricter check.

The reset input asserts every flop asynchronously, and its release reaches the
flops only through the reset synchronizer. In the whole design the paths from
``rst_ni`` are false paths, and the synchronizer's output is timed. In a unit
run ``rst_ni`` stands for that output, launched by the synchronizer's
register, so it takes the input delays of the other inputs and the recovery
and removal checks of the unit's flops apply to it.

3 Synthesis
===========

The whole design was synthesized and timed by ``make synth``. The timing is
taken before placement, with ideal clocks and without wire parasitics, so it
bounds the logic delay only. The table gives the results on the current RTL
at the default sizes and at the reduced sizes
(``make synth SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"``), whose netlist the
gate-level runs of section 6 take.

.. list-table:: Whole design, ``make synth``
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Default sizes
     - Reduced sizes
   * - Standard cells and macros
     - 455,478
     - 392,375
   * - Design area, macros included
     - 71,832 um^2
     - 63,674 um^2
   * - RAM macros
     - 32 (16 ``fakeram7_128x64``, 16 ``fakeram7_256x32``)
     - 32
   * - Worst slack at the slow corner (setup)
     - +13.8 ps
     - +297.8 ps
   * - Total negative slack at the slow corner (setup)
     - 0 ps
     - 0 ps
   * - Recovery and removal slack of the synchronized reset
     - +1,463.1 ps, +198.5 ps
     - +1,464.6 ps, +197.3 ps
   * - Wall time, beside other runs
     - 19 minutes
     - 19 minutes

At the default sizes the worst path runs from a bit of the configuration
register through the policy's store-hold logic to ``store_hold_o``, 32
cells deep. At the reduced sizes it runs within the mcycle mirror of the
checkpoint, from ``mcycle_step_q`` to ``mcycle_q``, followed by the policy's
store hold from its open-epoch sequence (+318.7 ps). The policy logic is the
same in both, so the 305 ps between its two figures is the spread of ABC's
mapping of the whole flattened design. A run of the default sizes before the
last change of the bus, whose policy RTL was the same, gave that path
+293.5 ps and the design +282.5 ps.

Earlier runs failed in the 64-bit counts that add a registered step of at
most 2 every cycle: the counts of the checkpoint's counter mirrors (worst
-524.2 ps, then -90.4 ps once each increment was registered as a step) and
the retirement count of the leading signature engine. ABC mapped each such
increment as a ripple of OR gates about 20 cells deep, because its speed
script recovers area on every cone up to the depth of the deepest one, and
its delay model put the ripple within the period. Rewriting the adder in RTL
does not survive that mapping, so each count now carries into its high half
from a registered flag that is set when the low half is all ones (bits [31:1]
where the step can be 2). No carry chain spans more than 32 bits, and the
counts and the cycle timing at every port are unchanged. The flags are proved
equal to the whole sums for every state by ``make formal`` (verification plan,
section 6). A shorter period given to ABC (``ABC_CLOCK_PERIOD_IN_PS``) changed
no cell, as the speed script sets no delay target, so the period is left at
the clock's.

The run before the last failed at 3 endpoints, all in the forwarding stage
of the store buffer (worst -60.5 ps, total -120.7 ps). The lowest set bit of
the 64-entry uncorrectable vector (``s2_unc_q``) was picked in one cycle by a
prefix OR, which ABC mapped as a ripple of about 25 OR gates into
``s3_unc_first_q[63]``. That logic had +241.4 ps in the run before it, so the
failure came from the same mapping and moved with the rest of the netlist.

The pick has since been split in two levels of 8 across the register between
stages 2 and 3, as the counts were. Stage 2 registers the lowest entry of each
group and a flag per group (``s3_unc_member_q``, ``s3_unc_any_q``), so no cone
of the pick takes more than 8 register bits, and stage 3 picks the lowest
flagged group while it reads the epoch. The load latency and every output are
unchanged. An eqy proof (SAT strategy, depth 2) showed ``kun_sb_forward``
equivalent to the one-level pick at every port, with the unchanged address
match and lane decoder cut out as black boxes. The last whole-design run,
with the split pick, the rollback read stop and the sequencer's acknowledge
rules, has no failing endpoint. A unit run does not reproduce the ripple, because
its deepest cone is far shorter than the whole design's, but in a run of
``kun_store_buffer`` the one-level pick was already 12 cells deep. The table
gives that run's paths before and after the split. The epoch read takes one
more level. In a run of ``kun_sb_forward`` the worst slack, on the address
compare, is +629.1 ps before and +677.4 ps after.

.. list-table:: Uncorrectable pick, ``make synth UNIT=kun_store_buffer``
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Path
     - Depth before
     - Slack before
     - Depth after
     - Slack after
   * - ``s2_unc_q`` to the first-entry pick
     - 12
     - +926.6 ps
     - 3
     - +1460.4 ps
   * - ``s2_unc_q`` to the any-entry flag
     - 11
     - +937.2 ps
     - 2
     - +1485.4 ps
   * - ``epoch_q`` to ``addr_err_o``
     - 5
     - +1389.7 ps
     - 6
     - +1353.0 ps
   * - Unit worst (``wait_i`` to ``wait_clear_o``)
     - 6
     - +416.3 ps
     - 7
     - +413.9 ps

Each unit was also synthesized alone with ``make synth UNIT=<module>``. The
table gives the cell counts, which decide how the layout is split. The
checkpoint, signature and store buffer rows are from the current RTL, the
ingress row from the RTL with the device check behind the queue, and the
others from older RTL. Ingress and io keep their lockstep registers on the checking clock, which
reaches a unit run as the port ``clk_check_i``. Only the ``kun_ingress`` row
was synthesized with that port clocked, and the ``kun_io`` row leaves its
checking-clock registers untimed.

.. list-table:: Units, ``make synth UNIT=<module>``
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells
     - Worst slack
   * - ``kun_store_buffer``
     - 125,957
     - +413.9 ps
   * - ``kun_shadow``
     - 109,440
     - +481.9 ps
   * - ``kun_checkpoint``
     - 64,882, of which 32 are macros
     - +171.2 ps
   * - ``kun_bus``
     - 48,587
     - +465.2 ps
   * - ``kun_signature``
     - 47,801
     - +381.4 ps
   * - ``kun_ingress``
     - 25,598
     - +47.1 ps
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

The units changed by the lockstep data-path change were synthesized alone
again on the current RTL, at their default sizes. The table gives the results.

.. list-table:: Changed units, ``make synth UNIT=<module>``
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells
     - Worst slack
   * - ``kun_sb_drain``
     - 54,071
     - +277.4 ps
   * - ``kun_sb_lookup``
     - 39,052
     - +403.0 ps
   * - ``kun_ingress``
     - 25,622
     - +27.8 ps
   * - ``kun_bus_fetch``
     - 3,362
     - +194.2 ps

The synchronized reset is timed last, for recovery and removal at the slow
corner. ``make synth`` fails unless ``synth_summary.txt`` gives both
figures and the setup slack as numbers, and fails when any of the three is
negative. A unit run times them from ``rst_ni``. In the whole design they
are timed from the synchronizer's register, whose output reaches every reset
pin on one unbuffered net before placement. ``repair_design`` therefore buffers
the netlist in memory ahead of these two checks, as placement will. The setup
figures are taken before that repair, and nothing is written after it. The
table gives the runs made with this check.

.. list-table:: Recovery and removal of the synchronized reset, ``make synth``
   :header-rows: 1
   :widths: 40 24 18 18

   * - Run
     - Start point
     - Recovery
     - Removal
   * - Whole design
     - ``u_reset_sync.sync_q``
     - +1463.1 ps
     - +198.5 ps
   * - Whole design, ``SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"``
     - ``u_reset_sync.sync_q``
     - +1464.6 ps
     - +197.3 ps
   * - ``UNIT=kun_policy``
     - ``rst_ni``
     - +1231.5 ps
     - +107.2 ps

In the whole design the synchronizer's register drives the reset tree
alone, and the reset reaches the worst recovery endpoint
(``u_bus.u_data0.u_read.drsp_o[23]``) 294.8 ps after the clock edge,
through an inverter and five levels of buffers. Yosys names that register
after the output it drives (``u_reset_sync.rst_no``). A unit run takes its
reset at the 520 ps input delay with an ideal net.

4 Worst Paths
=============

The table lists the worst path of each start point among the 50 worst paths
of the last whole-design run of ``make synth`` at the default sizes, with the
unit of the end point. Those 50 paths start at four registers. Depth counts
the cells between the start and end points.

.. list-table:: Worst paths at the slow corner before placement
   :header-rows: 1
   :widths: 14 30 36 8 12

   * - Unit
     - Start point
     - End point
     - Depth
     - Slack
   * - policy
     - ``u_control.u_regs.cfg_o[709]``
     - ``u_policy.store_hold_o``
     - 32
     - +13.8 ps
   * - signature
     - ``u_signature.u_lead.count_o[0]``
     - ``u_signature.gap_q[63]``
     - 29
     - +28.3 ps
   * - checkpoint
     - ``u_checkpoint.u_mirror.free_run_q``
     - ``u_checkpoint.u_mirror.restore_low_q[32]``
     - 32
     - +88.3 ps
   * - checkpoint
     - ``u_checkpoint.head_q[1]``
     - ``u_checkpoint.u_mirror.restore_offset_high_q[29]``
     - 28
     - +114.3 ps

The store-hold path is timed in the ``kun_policy`` layout (section 5) from
``cfg_i`` with its 200 ps input delay, where the unit's worst setup slack is
+335.5 ps at the slow corner.

In an earlier run, the two worst paths from a core port ran through the device-range compares of
the leading core's data request. Those compares now run on the request queue
head and on the first stage of the request delay line, so the core port
drives the registers directly. The table gives the worst path from each group
of core ports to a register of ``kun_ingress`` synthesized alone, with the
520 ps input delay. In the same unit run before the move, ``core_dreq_i``
reached the request delay line through 13 levels with +658.3 ps.

.. list-table:: Core-port paths of ``make synth UNIT=kun_ingress``
   :header-rows: 1
   :widths: 22 40 14 24

   * - Start point
     - End point
     - Depth
     - Slack
   * - ``core_dreq_i``
     - ``u_lead_queue.mem_q``
     - 3
     - +1141.5 ps
   * - ``core_dreq_valid_i``
     - ``u_lead_queue.mem_q``
     - 7
     - +875.4 ps
   * - ``core_halt_ack_i``
     - ``u_trail_inputs.stage_q``
     - 5
     - +971.4 ps
   * - ``core_freq_valid_i``
     - ``u_lead_requests.stage_q``
     - 1
     - +1146.4 ps
   * - ``core_freq_i``
     - ``u_lead_requests.stage_q``
     - 1
     - +1154.0 ps
   * - ``core_retire_i``
     - ``u_lead_format.capture_q``
     - 1
     - +1161.7 ps

The worst path of the unit run (+47.1 ps) runs from ``cfg_i``, which carries
the device-range registers, through the bound compares of the delay line's
first stage to ``cmp_lead_dreq_device_o``. Both of its ends carry a port delay in
the unit run, and in the whole design it runs from the control unit's
registers to the compare unit's input register.

5 Layout
========

The whole design is past the 50,000 cells that one layout takes (section
5.1), so ``make pnr`` takes it unit by unit. A layout of the whole design at
the default ``CORE_UTILIZATION`` stops at the power grid (PDN-0179, a VSS
channel on M2 left unrepaired), and ``make pnr`` no longer starts one. The
``LAYOUTS`` table of the Makefile names 18 layouts and gives each its module,
its sizes (``SIZES``), the submodules it cuts out (``CUT``) and its flow
variables, all with the one configuration and constraint file. Every unit
port takes the input or output delay of section 2 in place of its real
neighbour, so a unit's figures are not its timing within the whole design.

The layouts run one after another, because the detailed routing of the
largest takes most of the 24 GB machine. ``PNR_JOBS`` runs more at once
where memory allows. Make keeps going past a failed layout, and ``make pnr``
fails unless every layout of the table passes the checks of section 5.2. The
flow does not count its variables or ``syn/config.mk`` among its inputs, so
each layout's settings, with a checksum of ``syn/config.mk``, are kept in
``build/pnr/settings``. A layout whose settings changed is started again from
nothing, and a layout that is newer than its settings, the RTL, the
constraints and ``syn/cut.py`` is not run again. The variables that the table
sets cannot be given to ``make pnr`` on the command line or in the
environment, because the flow would pass them to every layout.

A unit with many port bits needs a larger die to place its pins, so its
``CORE_UTILIZATION`` is lowered. The table gives every layout with its
settings and its state. The figures are those of ``make pnr-report``, setup
at the slow corner and hold at the fast corner. The layouts marked *this
release* were made on the RTL, constraints and settings of this repository by
``make pnr-<layout>`` in one work folder, several at a time. The others were
not run again after the last change of the Makefile, and their figures are
from earlier runs of the same settings, described in the notes below the
table.

.. list-table:: Layouts of ``make pnr``
   :header-rows: 1
   :widths: 20 26 12 10 10 22

   * - Layout
     - Settings
     - Cells
     - Setup, slow
     - Hold, fast
     - State
   * - ``kun_ingress``
     - ``SHADOW_CSRS=3``, ``CORE_UTILIZATION=25``, pins one track apart,
       ``SETUP_SLACK_MARGIN=50``
     - 33,043
     - +82.2 ps
     - +4.7 ps
     - This release, no violation
   * - ``kun_signature``
     - ``CORE_UTILIZATION=30``, ``LAUNCH_LATENCY=350``
     - 56,398
     - +198.3 ps
     - +21.6 ps
     - This release, no violation
   * - ``kun_shadow_array_0``
     - ``SHADOW_CSRS=3 SLICE_BASE=0``, ``CORE_UTILIZATION=40``
     - 22,655
     - +469.7 ps
     - +48.5 ps
     - This release, no violation
   * - ``kun_policy``
     - ``CORE_UTILIZATION=30``
     - 13,178
     - +335.5 ps
     - +17.6 ps
     - This release, no violation
   * - ``kun_io``
     - ``CORE_UTILIZATION=15``
     - 4,882
     - +305.3 ps
     - +39.7 ps
     - This release, no violation
   * - ``kun_compare``
     - ``CORE_UTILIZATION=25``
     - 4,483
     - +731.6 ps
     - +30.5 ps
     - This release, no violation
   * - ``kun_rollback_seq``
     - ``CORE_UTILIZATION=7``
     - 3,532
     - +194.3 ps
     - +30.8 ps
     - This release, no violation
   * - ``kun_dcls_top``, own logic
     - every unit cut, ``CORE_UTILIZATION=10``
     - 1,417
     - +108.6 ps
     - +30.2 ps
     - This release, no violation
   * - ``kun_bus``
     - ``AXI_OUTSTANDING=2``, ``CORE_UTILIZATION=25``
     - 46,995
     - +283.5 ps
     - +37.6 ps
     - Earlier run on this RTL, no violation
   * - ``kun_store_buffer``
     - ``DEPTH=8 AXI_OUTSTANDING=2``, ``CORE_UTILIZATION=30``
     - 47,213
     - +53.2 ps
     - +21.9 ps
     - Earlier run on this RTL, no violation
   * - ``kun_ckpt_banks``
     - ``CORE_UTILIZATION=30``, ``LAUNCH_LATENCY=350``
     - 18,000 and 32 macros
     - +133.5 ps
     - +31.0 ps
     - Earlier run on this RTL, no violation
   * - ``kun_checkpoint``, own logic
     - banks, mirror and restore cut, ``SHADOW_CSRS=3``,
       ``CORE_UTILIZATION=30``
     - 21,522
     - +123.3 ps
     - +37.5 ps
     - Earlier run on this RTL, no violation
   * - ``kun_control``
     - ``CORE_UTILIZATION=30``
     - 17,516
     - +449.2 ps
     - +30.6 ps
     - Earlier run on RTL unchanged since, no violation. A run of this
       release was stopped in the second pass of detailed routing to leave
       the machine to the per-landing run.
   * - ``kun_ckpt_mirror``
     - ``CORE_UTILIZATION=40``
     - 12,756
     - +51.3 ps
     - +37.7 ps
     - This release, no violation
   * - ``kun_shadow``, own logic
     - ``kun_shadow_array`` cut, ``CORE_UTILIZATION=40``
     - 7,207
     - +290.4 ps
     - +34.3 ps
     - This release, no violation
   * - ``kun_ckpt_restore``
     - ``SHADOW_CSRS=3``, ``CORE_UTILIZATION=35``
     - 25,591 after global routing
     - +30.2 ps
     - +16.0 ps
     - Unfinished. Two earlier runs were stopped in detailed routing, and
       the figures are over both corners after global routing.
   * - ``kun_shadow_array_24``
     - ``SHADOW_CSRS=3 SLICE_BASE=24``, ``CORE_UTILIZATION=40``
     - none
     - none
     - none
     - Unfinished. A run of this release reached global routing with
       +520.6 ps of setup and +28.4 ps of hold over both corners and 22,605
       cells, and was stopped at the start of detailed routing to leave the
       machine to the per-landing run.
   * - ``kun_shadow_array_48``
     - ``SHADOW_CSRS=3 SLICE_BASE=48``, ``CORE_UTILIZATION=40``
     - none
     - none
     - none
     - Not run

Every finished layout had every net routed, no router DRC violation, no
negative setup or hold slack at either corner, and positive recovery and
removal slack. The earlier runs of ``kun_policy``, ``kun_io``,
``kun_rollback_seq``, ``kun_bus`` and ``kun_store_buffer`` timed ``cfg_i``
at the 520 ps budget, and those of ``kun_control``, ``kun_ckpt_mirror`` and
the own logic of ``kun_shadow`` were made on earlier RTL and constraints,
unchanged in those units since. Of these the six layouts of this release
gave the same figures again, except ``kun_io`` (+275.4 ps in the earlier
run). The
earlier runs of ``kun_bus`` and ``kun_store_buffer`` took 54 and 57 minutes
at ``NUM_CORES=4`` and 16.8 GB and 16.4 GB, and that of ``kun_ckpt_banks``
48 minutes and 11.9 GB.

The table gives the wall time and peak memory of the runs of this release,
each beside other layout runs.

.. list-table:: Layout runs of this release
   :header-rows: 1
   :widths: 34 22 22 22

   * - Layout
     - ``NUM_CORES``
     - Wall time
     - Peak memory
   * - ``kun_ingress``
     - 8 to global routing, then 6
     - 86 minutes
     - 13.2 GB
   * - ``kun_signature``
     - 6
     - 95 minutes
     - 21.5 GB
   * - ``kun_shadow_array_0``
     - 2
     - 183 minutes
     - 9.3 GB
   * - ``kun_policy``
     - 2
     - 40 minutes
     - 4.5 GB
   * - ``kun_io``
     - 2
     - 28 minutes
     - 2.7 GB
   * - ``kun_compare``
     - 2
     - 21 minutes
     - 2.3 GB
   * - ``kun_rollback_seq``
     - 2
     - 20 minutes
     - 2.9 GB
   * - ``kun_dcls_top``, own logic
     - 2
     - 13 minutes
     - 2.0 GB
   * - ``kun_shadow``, own logic
     - 3
     - 20 minutes
     - 3.0 GB
   * - ``kun_ckpt_mirror``
     - 3
     - 33 minutes
     - 4.3 GB

The router's memory follows the routed wire, at about 1 GB plus 45 MB per mm
in every layout of this flow, and the thread count changes it little. The
earlier ``kun_ingress`` layouts, at ``CORE_UTILIZATION=12`` with the pins two
tracks apart, had 367 mm of wire after global routing, of which the nets
between a pin and its port buffer were 69%. The 5,791 port bits filled the
edges of the 175 um die, the final placement pulled the logic to them, and
the router reached 20 GB, more than the machine could hold beside anything
else. Hold repair inserted 809 buffers and setup had +0.2 ps after global
routing. The layout now takes a die of about 120 um at 25% with the pins one
track apart, which gives 10,036 pin slots for the 5,791 bits. Two runs to
global routing without the margin, at 25% and 35%, gave 257 mm and 251 mm of
wire and +9.9 ps and +3.2 ps of setup, with about ten hold buffers each. The
worst path in both runs from ``u_lead_queue.rd_ptr_q``, a checking register,
through the head's device-range compare to ``chk_valid_o``. With
``SETUP_SLACK_MARGIN=50`` the repair after the clock tree and after global
routing works to 50 ps above the clock instead of 0 ps, which left +54.0 ps
after global routing and +82.2 ps after detailed routing. No constraint is
changed by it. Detailed routing ended with no violation, and hold at the
fast corner is +4.7 ps.

``kun_signature`` took ``LAUNCH_LATENCY=350`` (section 2), as in its earlier
runs, because its 6,375 registers and the registers that launch its inputs
all hang on the checking tree in the whole design. An earlier run at the
default bound stopped in clock-tree synthesis at the flow's buffer limit
with -14.4 ps of hold left. Its earlier runs with the bound were stopped in
detailed routing for other runs. This release's run had no other detailed
route beside it, and the router peaked at 21.5 GB with 419 mm of wire after
global routing.

In ``kun_dcls_top`` the worst setup path runs through the error glue from
one cut port to another, so it takes both port budgets of section 2. The
worst hold path at the fast corner is the checking clock itself, from
``clk_i`` through the clock gate to its port ``u_checkpoint_clk_i``, which the
constraints time as data against the minimum output delay. That check says
nothing about the clock, whose skew to the units' registers is not timed
while the units are laid out apart. The reset figures are those of the
interrupt synchronizers, reset by the reset synchronizer's register.

``kun_ckpt_banks`` takes ``LAUNCH_LATENCY=350``, as the unit runs on the
checking clock. Two earlier runs at the default bound reached the buffer
limit in hold repair at the address pins of the ``fakeram7_128x64`` macros,
whose clock pins hang on leaf wires of about 312 um with 460.8 ps of
insertion delay at the fast corner. With the bound, hold repair inserted 562
buffers, and the worst hold paths run from the write stage to the macros'
write-enable and data pins, across about 160 ps of skew between the
register tree and the macro tree.

The fakeram libraries are characterized for input transitions from 9 ps to
227 ps and give 227 ps only as a library default, which the timer applies to
macro outputs, so no transition limit is checked at the macro clock,
address, data or control pins. On the routed ``kun_ckpt_banks`` layout with
extracted parasitics, three ``fakeram7_128x64`` macros on one clock leaf net
see a clock transition above that range at the slow corner (up to 295 ps)
and two at the fast corner (up to 279 ps). Their clock-to-output delay
(218 ps) and setup and hold times (50 ps) are then taken from tables that are
flat across the characterized range, so those figures are extrapolated.
Every other macro pin measured at most 183 ps, and the worst slack of a path
that starts or ends at a macro is +327.7 ps in setup at the slow corner and
+31.0 ps in hold at the fast corner.

``make pnr`` as a whole was not run in this release, and it fails until
``kun_ckpt_restore`` and the last two shadow slices have finished. The two
slices differ from the first only in the constant that init loads.

5.1 Layout Plan
---------------

A layout of 60,000 cells takes about 18 GB, and two layouts share the 24 GB
of the layout machine, so every layout is kept under 50,000 cells. The store
buffer, the shadow and the checkpoint stay past that at their smallest sizes
(``kun_store_buffer`` 76,501 cells at ``DEPTH=32 AXI_OUTSTANDING=2``,
``kun_checkpoint`` 56,550 cells at ``SHADOW_CSRS=3``), so each is laid out by
its submodules. The shadow's entry array is split for this into three column
slices (Units, section 4), each of which holds 24 bits of every entry's code
word at the full 95 entries. The slices differ only in the constant that init
loads, and each is laid out alone.

The table gives the plan. Parameters not named in ``SIZES`` keep their
defaults, and the cells are those of ``make synth UNIT=<module>
SIZES="..."`` of the current RTL. ``CORE_UTILIZATION`` is lowered below the
default of 40 where the core would otherwise leave a port bit less than about
0.11 um of its perimeter, the pin spacing of the ``kun_ingress`` layout. These
values are estimates from the synthesized area. The layouts of ``make pnr``
(section 5) differ from the plan for the store buffer, which is laid out
whole at 8 entries, for ``kun_ckpt_restore`` (35) and for ``kun_ingress``,
whose pins are placed one track apart.

``kun_ckpt_banks`` holds the check bits of each undo RAM in a
``fakeram7_256x32`` macro (section 1). Its 32 macros are 16
``fakeram7_128x64`` and 16 ``fakeram7_256x32``, and the cell count is that of
the synthesis in its ``make pnr`` run. The ``fakeram_512x8`` it replaces
cannot be joined to the power grid, and check bits in flops would have taken
the unit to 53,375 cells, past the 50,000 cells of one layout.

Each shadow slice is a layout of its own name (``kun_shadow_array_0``,
``_24`` and ``_48``) with its own folders, so the three share no netlist.

.. list-table:: Layout plan, ``make synth UNIT=<module> SIZES="..."``
   :header-rows: 1
   :widths: 24 34 14 12 16

   * - Module
     - ``SIZES``
     - ``CORE_UTILIZATION``
     - Port bits
     - Cells
   * - ``kun_shadow_array``
     - none (bits 0 to 23)
     - 40
     - 431
     - 32,342
   * - ``kun_shadow_array``
     - ``SLICE_BASE=24``
     - 40
     - 431
     - 32,460
   * - ``kun_shadow_array``
     - ``SLICE_BASE=48``
     - 40
     - 431
     - 32,309
   * - ``kun_sb_lookup``
     - ``DEPTH=32``
     - 11
     - 6,158
     - 24,531
   * - ``kun_sb_drain``
     - ``DEPTH=32 AXI_OUTSTANDING=2``
     - 9
     - 6,188
     - 25,599
   * - ``kun_sb_wait``
     - ``DEPTH=32``
     - 40
     - 1,518
     - 5,615
   * - ``kun_sb_epoch``
     - ``DEPTH=32``
     - 40
     - 385
     - 2,520
   * - ``kun_ckpt_restore``
     - none
     - 40
     - 3,297
     - 31,489
   * - ``kun_ckpt_banks``
     - none
     - 30
     - 1,502
     - 11,077, of which 32 are macros
   * - ``kun_ckpt_mirror``
     - none
     - 40
     - 728
     - 10,292

A module is synthesized with its submodules, so these layouts leave out the
logic of each unit's own top module. The table gives its size, from the same
``make synth`` run with ``SYNTH_BLACKBOXES`` naming the submodules. Such a
run ends in an error when OpenROAD reads the netlist, so it gives no timing,
and its cell count, from the Yosys statistics, includes one cell per black
box.

.. list-table:: Top-module logic outside the layouts
   :header-rows: 1
   :widths: 24 30 30 16

   * - Unit
     - ``SIZES``
     - Black boxes
     - Cells
   * - ``kun_store_buffer``
     - ``DEPTH=32 AXI_OUTSTANDING=2``
     - ``kun_sb_lookup``, ``kun_sb_drain``, ``kun_sb_wait``, ``kun_sb_epoch``
     - 21,641
   * - ``kun_checkpoint``
     - ``SHADOW_CSRS=3``
     - ``kun_ckpt_banks``, ``kun_ckpt_mirror``, ``kun_ckpt_restore``
     - 16,521
   * - ``kun_shadow``
     - none
     - ``kun_shadow_array``
     - 5,130
   * - ``kun_dcls_top``
     - none
     - every unit
     - 675

In the store buffer that logic is the entry storage (address and byte-lane
code words, strobe copies, epochs and entry state). The lookup, the drain and
the wait read every entry through their ports, about 180 bits per entry, which
gives the lookup and the drain some 6,000 port bits each at 32 entries. Their
entry inputs come from registers of the top module, so the input delay of
section 2 is a pessimistic stand-in for them. In the checkpoint it is the slot
table, the store-count compares and the dirty and lane vectors, and in the
shadow it is the two pipeline stages, the first-write detection, the PC, the
scrub check and poison bits and the error report. In the whole design it is
the reset synchronizer, the checking-clock gate, the interrupt synchronizers
and the glue between units, of which 664 standard cells (72.1 um^2) remain
once the eleven black boxes are taken out. That row is from the same flow
synthesis run by the first step of ``make pnr`` with ``CUT`` (below).

The checkpoint's own logic can be laid out with the whole unit at half its
slots. ``kun_checkpoint`` at ``SLOTS=4 SHADOW_CSRS=3`` synthesizes to 34,988
cells with 2,528 port bits and takes the default ``CORE_UTILIZATION``.
``SLOTS`` is a parameter of the unit and not of the top level, which always
builds eight slots, so that layout has half the undo banks, slot registers and
dirty vectors of the shipped unit.

The shadow slices keep the timing of the unit. Every slice output is a
register, and every slice input comes from a register of ``kun_shadow`` or
from a unit port that fed the same logic before the split, so the port delays
of section 2 stand in for the slice's neighbours as they do for a unit. The
split was compared with the single-module shadow it replaced by simulating
both side by side under random records, restore writes, init, PC loads and
matching upsets in both arrays, 200,000 cycles at each of three seeds with
the shipped 32 CSRs and two seeds with 3 CSRs, and no output differed. A
Yosys induction proof (``equiv_induct``) of the two at 3 CSRs did not finish
within 40 minutes, so the equivalence is not proved.

The own logic of ``kun_shadow`` and of ``kun_dcls_top`` is laid out with its
submodules cut out, by the ``CUT`` setting of their layouts.
The module is first synthesized in ``build/cut`` with the submodules named by
``CUT`` as black boxes (``SYNTH_BLACKBOXES``). ``syn/cut.py`` then deletes
their instances from that netlist and makes ports of the nets that joined
them to the remaining logic, and the flow runs from floorplan on the result
(``SYNTH_NETLIST_FILES``) with the one configuration and constraint file.
Each cut net therefore takes the input or output delay of section 2 in place
of the submodule, as a unit port does in place of its neighbour. The table
gives how each net is treated.

.. list-table:: Nets at a cut submodule
   :header-rows: 1
   :widths: 60 40

   * - Net
     - In the layout
   * - Submodule output read by the remaining logic
     - Input port
   * - Net of the remaining logic read by a submodule
     - Output port
   * - Module input read only by submodules
     - Removed with its port
   * - Submodule output driving a module output
     - Left open, and the port is removed when no bit of it is driven
   * - Net between two submodules
     - Left out

A new port is named after the submodule pin it joined, for example
``g_slice_0__u_array_wr_code_i``. A net read by several submodules takes one
port, named after the first instance in name order, so the checking clock of
``kun_dcls_top`` leaves on ``u_checkpoint_clk_i`` and the synchronized reset
on ``u_bus_rst_ni``. The script takes a pin's direction from its ``_i`` or
``_o`` suffix, which the house style gives every port, and it stops on a pin
named otherwise. A change of ``CUT`` is a change of the layout's settings,
so ``make pnr`` removes the layout's folders under ``build/cut`` and
``build/pnr`` and starts it again.

This cut was chosen over placing each submodule's abstract as a macro
(``generate_abstract``) because an abstract needs a finished layout of the
submodule, or of a stand-in, before the top module can be placed, and the
macro of a shadow slice or of a unit would take most of the die that the
small logic around it needs. The cut keeps the boundary that every unit
layout already assumes, and it needs one flow run per module. It does not
place the top module's logic against its submodules, so wire lengths between
them are not known, as between units.

The table gives the two layouts. ``CORE_UTILIZATION`` is chosen from the
synthesized area so that the die perimeter leaves each port bit about
0.11 um. The ``kun_shadow`` layout is at the shipped 32 shadow CSRs.

.. list-table:: Own-logic layouts of ``make pnr``
   :header-rows: 1
   :widths: 18 30 14 12 12 14

   * - Module
     - ``CUT``
     - ``CORE_UTILIZATION``
     - Port bits
     - Cells
     - Area
   * - ``kun_shadow``
     - ``kun_shadow_array``
     - 40
     - 1,596
     - 5,127
     - 728.3 um^2
   * - ``kun_dcls_top``
     - the eleven units
     - 10
     - 1,050
     - 664
     - 72.1 um^2

The cut added 72 input and 438 output bits to ``kun_shadow``, and removed
``rd_idx_i`` and ``rd_code_o``, which join the slices directly. 144 of the
168 bits of ``undo_wr_o`` carry the slices' old code words and are left open.
The cut of ``kun_dcls_top`` added 455 input and 87 output bits and removed
141 of its ports, which reach only units. The Yosys ``check`` of both cut
netlists, with the cell libraries read, found no undriven net other than
those 144 open bits.

5.2 Layout Reports
------------------

The flow's final report gives the worst path of each group over both
corners, so it hides the fast-corner hold slack whenever the slow corner is
worse. On a finished layout of ``kun_policy`` the worst hold path of the
clock group and the removal path both lay at the slow corner. After
``finish``, ``make pnr`` therefore runs ``syn/corners.tcl`` in OpenROAD. The
script loads the final database, its constraints and its extracted
parasitics as the final report does, and writes the worst setup and hold
slack and the worst path of each group at each corner alone to
``6_corners.rpt`` in the layout's report folder. ``make pnr-corners`` runs
the same step by itself on every finished layout in ``PNR_BUILD``.

``make pnr-report`` prints one line per layout of ``LAYOUTS``. The table lists its
columns.

.. list-table:: Columns of ``make pnr-report``
   :header-rows: 1
   :widths: 26 74

   * - Column
     - Figure and source
   * - Cells
     - Standard cells and macros (``6_report.json``)
   * - Area
     - Cell area and utilization (``6_report.json``)
   * - Setup WC, Hold BC
     - Setup slack of the clock groups at the slow corner and hold slack at
       the fast corner, the sign-off figures (``6_corners.rpt``)
   * - Setup BC, Hold WC
     - The same checks at the other corner (``6_corners.rpt``)
   * - DRC
     - The router's violation count (``5_2_route.json``, ``5_2_route.log``)
   * - Unrouted
     - Unrouted nets. The flow stops in detailed routing when a net is left
       unrouted, so a layout that reached the final report has none.
   * - Recovery, removal
     - Slack of the reset, the worst over both corners with the corner it was
       found at (``6_finish.rpt``)

The target fails when a file, a metric or a report section is missing or
cannot be read. It also fails when a corner's worst path in
``6_corners.rpt`` does not match the worst slack printed for that corner, or
when the worse of the two corners does not match the final report, because
the two reports are then of different runs. A layout fails the sign-off
checks on a negative setup or hold slack at either corner, a negative or
missing recovery or removal slack, or a router DRC count above zero, and the
target prints each check that failed with its figure. ``make pnr`` ends with
the same checks.

Before the first finished layout was reported with them, these targets were
run on a stand-in, the clock-tree database of a ``kun_control`` run with
parasitics estimated from placement in place of the extracted ones, where
they printed the figures of both corners. ``make pnr-report`` failed there
when the per-corner report was missing, when one corner's worst slack was
altered, and when both corners were moved away from the final report.

5.3 Layout of Every Module
--------------------------

Every module of ``rtl/`` is laid out inside the layout of its unit, or of its
unit's own logic. The table gives each unit, how it is laid out and its
state. Library modules (``rtl/lib``) are laid out inside the units that use
them, and the reset synchronizer and the checking clock's gate inside the
own logic of ``kun_dcls_top``.

.. list-table:: Layout of each unit, ``make pnr``
   :header-rows: 1
   :widths: 22 44 34

   * - Unit
     - Layouts of ``LAYOUTS``
     - State (section 5)
   * - ``kun_policy``
     - ``kun_policy``
     - Finished in this release
   * - ``kun_io``
     - ``kun_io``
     - Finished in this release
   * - ``kun_compare``
     - ``kun_compare``
     - Finished in this release
   * - ``kun_rollback_seq``
     - ``kun_rollback_seq``
     - Finished in this release
   * - ``kun_dcls_top``
     - ``kun_dcls_top``, own logic with every unit cut
     - Finished in this release
   * - ``kun_ingress``
     - ``kun_ingress``
     - Finished in this release
   * - ``kun_signature``
     - ``kun_signature``
     - Finished in this release
   * - ``kun_shadow``
     - ``kun_shadow``, own logic with ``kun_shadow_array`` cut
     - Finished in this release
   * - ``kun_shadow_array``
     - ``kun_shadow_array_0``, ``_24`` and ``_48``, one column slice each
     - First slice finished in this release, the second stopped in detailed routing, the third not run
   * - ``kun_bus``
     - ``kun_bus``
     - Finished in an earlier run
   * - ``kun_control``
     - ``kun_control``
     - Finished in an earlier run
   * - ``kun_store_buffer``
     - ``kun_store_buffer``, whole with its parts at 8 entries
     - Finished in an earlier run
   * - ``kun_checkpoint``
     - ``kun_checkpoint``, own logic with the banks, mirror and restore cut
     - Finished in an earlier run
   * - ``kun_ckpt_banks``
     - ``kun_ckpt_banks``
     - Finished in an earlier run
   * - ``kun_ckpt_restore``
     - ``kun_ckpt_restore``
     - Unfinished, stopped twice in detailed routing
   * - ``kun_ckpt_mirror``
     - ``kun_ckpt_mirror``
     - Finished in this release

The store buffer at 8 entries keeps every part of the unit and its own
logic in one layout below 50,000 cells, so it replaces the split of the
layout plan (section 5.1) for the store buffer.

6 Gate-Level Simulation
=======================

The netlist of ``make synth`` (``1_2_yosys.v``) is simulated at zero delay
with the fakeram simulation models. Both targets run Icarus with the PDK's
own cell models (typical corner, RVT), whose primitive tables keep X wherever
a flop or gate cannot resolve it, so every flop and RAM word starts at X.
``SIZES`` names the sizes that the netlist was synthesized at, and the test
takes the same sizes. ``make gate-sim GATE_SIM=verilator`` builds the
netlist in Verilator instead, with cell models made by Yosys from the
Liberty functions and a model of the clock-gate cell. On the reduced netlist
that build was stopped after 28 minutes in Verilator's front end, so no
Verilator result is given.

.. list-table:: Gate-level targets
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Check
   * - ``make gate-sim``
     - The directed store-data mismatch of the rollback tests in mode 2 at
       skew 3 (seed 501) on a store-heavy program, against Spike, with the
       same checks as the RTL run. At reduced sizes it is the reduced
       rollback test, which also checks the size registers and the
       outstanding-transaction limits. The run fails when it has not ended
       by cycle 3,000.
   * - ``make gate-reset``
     - With every input idle, ``rst_ni`` is held low from time 0 for 8 cycles
       and released. Every control output must read 0 or 1 in the last cycle
       of reset and in each of the 200 cycles after it.

The cycle limit of ``make gate-sim`` is about twice the RTL run of the same
test, which ended at cycle 1,421 at reduced sizes and at cycle 1,396 at full
size when the limit was set. A netlist at zero delay runs the same cycles, so a netlist run that
does not finish its program fails on the testbench's watchdog instead of
running to the 300,000-cycle limit of the RTL tests. ``KUN_GATE_CYCLES``
overrides the limit. The limit was checked on the RTL models only, by
running the gate-level test classes on the Verilator builds of ``make
test``. Both passed within it, and the reduced run failed on the watchdog at
cycle 1,000 when the limit was set to 1,000. The netlist run of the table
below passed under the limit.

The control outputs of ``make gate-reset`` are 45 bits: the fault pair, the
APB ready, and for each core the halt request, drain, PC load and invalidate
strobes of the restore port with the valid of each restore write lane, the
data and fetch response valids, the two request readies and the interrupt
lines, and every AXI valid and ready driven by the two masters.

The full-size netlist is not simulated, so the runs below take the reduced
netlist: 32 store-buffer entries, 4 outstanding transactions and every CSR in
the shadow. ``SHADOW_CSRS`` stays at its default because the testbench's
restore checks expect the full CSR list. The table gives the runs on the
netlist of the current RTL (392,375 cells, section 3), made beside layout
runs with the commands

.. code-block:: sh

   make synth SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"
   make gate-reset SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"
   make gate-sim SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"

.. list-table:: Gate-level results, reduced sizes
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - ``make gate-reset``
     - ``make gate-sim``
   * - Result
     - Pass, no control bit unknown
     - Pass, within the cycle limit
   * - Simulated time
     - 363.7 ns (8 cycles of reset, 200 after)
     - 3,690.5 ns
   * - Fault injected
     - None
     - Store data of step 203, cycle 356
   * - Halt request, restore writes
     - None
     - Cycle 362, 95 writes from cycle 421 to 469
   * - Resume
     - None
     - Cycles 470 to 473 at step 171, recovery latency 60 cycles
   * - Wall time
     - 73 s
     - 478 s

To show that both checks can fail, each was run on a copy of the netlist with
one planted fault. The table gives the faults and the first errors reported.
The ``make gate-reset`` run failed. The ``make gate-sim`` run had logged 26
errors against Spike by 1,082 ns and was stopped after 20 minutes, before it
ended. It ran before the cycle limit was added, when a run that did not
finish its program waited for the 300,000-cycle limit of the RTL test, which
takes hours in Icarus. It has not been repeated under the limit.

.. list-table:: Planted netlist faults
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Fault
     - First error
   * - ``make gate-reset``
     - Reset pin of ``u_control.fault_hi_q`` tied high
     - ``fault_o[1]`` at X in the last cycle of reset and after it
   * - ``make gate-sim``
     - Input of the inverter that drives the PC-load strobe tied high. The
       netlist drives both cores' strobes from that inverter.
     - No PC load with the invalidate at the entry restore of each core
       (cycles 114 and 117), then a resume without PC load at cycle 491
