Physical implementation
=======================

We synthesize and time the design at full size (``K_MAX`` 16, four streams,
four receive chains, 2,048-tone banks) and lay it out at the reduced size
(``K_MAX`` 4, two streams, two receive chains, 256-tone banks), one unit at a
time, with the OpenROAD flow scripts on ASAP7. Every run has one 320 MHz
clock (3,125 ps) and uses the settings of ``syn/config.mk`` and the
constraints of ``syn/constraints.sdc``. Synthesis maps to the slow corner
(WC), and layout checks setup and hold at the slow and the fast (BC) corner.
The targets need the flow scripts (``FLOW_HOME``) and are not part of CI.
Run times and peaks are from an 8-core machine with 24 GB, shared with
other jobs.

Constraints
-----------

The SDC has the one clock ``clk``. Every port gets 30 % of the cycle
(937.5 ps) for the neighbouring side, another unit of the block or the modem
outside it, and the shortest path on that side is one clock-to-q, taken as
50 ps. ``rst_n`` is an input like the others. The reset is synchronous, so
``rst_n`` is a data input of the reset logic in every unit. It also reaches
outputs of the APB, ``s_rx``, ``s_csi`` and ``m_llr`` interfaces without a
register, among them the handshakes ``s_rx_tready`` (``hl_rot``),
``s_csi_tready`` (``hl_csi``), ``s_apb_pready`` (``hl_ctl``) and
``m_llr_tvalid`` (``hl_out``).

No timing run sets a false path, multicycle path, delay limit, disabled arc,
case analysis or clock group. That covers the SDC, the timing scripts in
``syn/``, ``syn/synth.mk``, the Makefile and the flow scripts that these
call. The gate-level checks run with zero delays and time nothing. A timing
run departs from the SDC as written in these points only:

====================================  =====================================  ==============================================================
run                                   setting                                reason
====================================  =====================================  ==============================================================
synthesis timing (``syn/sta.tcl``),   ideal clock                            No clock tree exists before clock tree synthesis. The flow
joined timing (``syn/sta_join.tcl``,                                         propagates the clock from that step on, and the final timing
``syn/sta_model.tcl``), layout                                               of a layout run reads the routed tree.
before clock tree synthesis
joined timing against the models      ``set_assigned_delay -min`` at BC on   A model holds late delays only. Each arc to a unit output gets
                                      every arc to a unit output             the earliest BC arrival that the unit run found at that output,
                                                                             less the minimum input delay for an arc from an input. Both are
                                                                             lower bounds, so BC hold can come out low but never high.
block abstracts (flow step            ``set_clock_latency -source 0``        The flow keeps the source latency out of the model. The SDC
``generate_abstract``)                                                       sets none, so the setting changes nothing here.
unit layout with blocks, both hold    ``set_assigned_delay -min`` at WC and  A block model holds late delays only. Each arc to a block output
repairs and the final timing          BC on every arc to a block output      gets the earliest arrival that the block's routed timing found at
(``syn/block_early.tcl``)                                                    that output at the same corner, less the earliest input arrival
                                                                             for an arc from an input, and at most the least late delay of
                                                                             the arc's own table (see `Layout checks`_).
====================================  =====================================  ==============================================================

The hold margin and the repair limits of `Flow settings`_ steer the repairs
and change no check.

A partition is one piece of a block whose clock tree would be balanced over
the whole block, so the neighbour that launches an input sees the clock at
about the insertion delay of this partition's own registers. The SDC
therefore launches the inputs at the clock arrival at a reference pin of the
partition (``set_input_delay -reference_pin``), which OpenSTA takes per
corner once the clock is propagated and as zero while it is ideal. One SDC
serves every layout step at both corners.

==================  ======================================================  ============================================================
constraint          value                                                   origin
==================  ======================================================  ============================================================
input delay, max    937.5 ps + ``HL_CLOCK_SPREAD``, after ``HL_CLOCK_PIN``  30 % of the cycle, launched at the latest clock pin
input delay, min    50 ps + ``HL_CLOCK_OFFSET``, after ``HL_CLOCK_PIN``     one clock-to-q, launched at the earliest clock pin
output delay, max   937.5 ps - ``HL_CLOCK_EARLY``                           30 % of the cycle, captured at the earliest clock pin
output delay, min   0 ps                                                    hold across a boundary is checked at the receiving side
input drive         ``BUFx2_ASAP7_75t_R``
output load         2.0 fF
==================  ======================================================  ============================================================

The figures of each partition are in ``syn/config.mk``
(``HL_CLOCK_PIN_<module>`` and so on). The reference pin is the clock pin
nearest the earliest arrival at both corners, preferring one that leaves the
hold launch optimistic at neither, and the spread runs from it to the latest
pin. OpenSTA takes no reference pin on an output, so the capture is fixed at
the earliest arrival at either corner. The offset applies only where the
reference is a block clock pin, and moves the hold launch to the earliest
register behind it.

``make pnr-clock PNR_UNIT=<unit> [PNR_BLOCK=<block>]`` measures them after
clock tree synthesis without timing repair, on the placement estimate, one
corner at a time. A unit is measured over the abstracts of its routed
blocks, and a block clock pin counts with the earliest and latest arrival
inside the block. A layout run without figures stops in its SDC, and
synthesis launches and captures at the ideal edge (``HL_CLOCK_IDEAL``).

Layout repairs hold to a margin of 30 ps (``HOLD_SLACK_MARGIN``), because
the flow repairs hold on estimated parasitics and not after detailed
routing. With 10 ps the extracted routing of ``hl_lin`` and ``hl_tbuf`` came
out 10.6 and 25.6 ps below the margin at BC. The ``hl_qrd_core`` and
``hl_llr`` units use 70 ps (`Flow settings`_).

The model leaves these points to the integration:

* The routed trees are shorter than the placement estimate of the figures,
  so the reference pin and the output capture can lie behind the earliest
  routed pin, optimistic for hold at the inputs and setup at the outputs
  (see `Interface clock`_). ``make pnr-report`` names such a partition.
* A boundary between partitions whose trees spread differently can be
  optimistic by the difference of the spreads. No joined timing of routed
  neighbours is built.
* Each side of a boundary assumes that the other spends 30 % of the cycle,
  so each may spend 70 %. Paths across a boundary are timed only by
  ``make synth-join``, against unit models.
* The 50 ps minimum input delay is above the fastest BC clock-to-output of
  the library (33 to 45 ps), so a boundary endpoint with less than about
  17 ps of hold slack can fail once the partitions are joined.

Partitions
----------

Every layout run is kept under about 40,000 cells of synthesis, and the
full-size units are far past that, so ``make pnr`` lays out the reduced
configuration. A unit under 50,000 cells of the reduced ``make synth`` is
laid out whole (flat): ``hl_ctl``, ``hl_out``, ``hl_csi``, ``hl_tbuf``,
``hl_rot`` and ``hl_lin``.

A larger unit is laid out hierarchically. The leaf modules listed in
``HL_BLOCKS_<unit>`` of ``syn/config.mk`` are laid out first, each once,
from ``syn/block.mk``. Their abstracts, a LEF and a timing model per corner,
go into the layout of the unit, where every instance of a leaf is a macro
and the remaining logic, the glue, is placed and routed. Blocks route up to
M5, and the unit runs its M6 power straps over them.

* ``hl_llr`` (109,667 cells): two ``hl_llr_axis`` and ``hl_llr_bias``. The
  glue keeps the rest of ``hl_llr_tree``, ``hl_llr_pack`` and delay lines.
* ``hl_qrd_post`` (83,351 cells): ``hl_qrd_post_solve``,
  ``hl_qrd_post_smat`` and ``hl_qrd_post_snr``. The glue keeps the input
  rounding, the tone buffers and their register file.
* ``hl_kbest`` (152,172 cells): two ``hl_enum_child``, ``hl_kbest_const``,
  the two windows of the root ``hl_enum`` (``hl_enum_window`` and
  ``hl_enum_window_nofar``), ``hl_kbest_merge`` and two ``hl_kbest_resid``.
  The glue keeps the rest of the root ``hl_enum`` and of ``hl_kbest_level``,
  delay lines and 13 register files.
* ``hl_qrd_core`` (369,040 cells): 16 ``hl_cordic_rot``, 4
  ``hl_cordic_vec``, ``hl_qrd_step0`` and ``hl_qrd_step1``. The glue keeps
  the input norms, the output assembly and delay lines.

The unit cells are of the reduced ``make synth`` of this release. The cells
in `Layout results`_ are of the synthesis that fed each layout run. Every
layout ran on the RTL before its Verible formatting, the removal of eight
overwritten assignments and the code-rule fixes (every register loading its
own ``_next``, named widths), changes that yosys proved equal module by
module or instance by instance.

A block is built once, at its own parameter defaults and the size
parameters of the run (``K_MAX``, ``MAX_STREAMS``, ``MAX_RX`` and
``BANK_TONES``), so every instance of it in the unit must have exactly those
values. A module that is used with other values gets a module per parameter
set. The enumerators below the root of ``hl_kbest`` are a module of their own
(``hl_enum_child``), the root window without the far half is
``hl_enum_window_nofar`` and each column step of ``hl_qrd_core`` is a module
per step value.

The unit is synthesized with its blocks as black boxes, and yosys names every
block instance with its parameters, which the netlist reader of OpenROAD
rejects. ``syn/strip_params.py`` removes them after a check. It elaborates
each block with slang at the settings of the block run and stops the flow
when an instance has another value of a parameter, when it connects a net of
another width to a block port, or when yosys resized a block port while it
read the unit. Neither tool stops on a width mismatch by itself. Yosys makes
one black box of a module for all its instances and fits the connections of
the others to its ports with a warning, and link only warns on a port of
another width (STA-0200) and leaves it unconnected. ``make pnr-synth
PNR_UNIT=<unit>`` runs the synthesis and the check without the block
layouts.

The top of ``make synth`` goes through the same check against its units,
and every unit instance matches its unit run at both sizes. ``hl_qrd``
passes ``MAX_RX`` to ``hl_qrd_post``, so that the reduced build computes and
buffers two receive lanes there, as the unit run and its layout do.

Each corner of a block model is written by a run that loads only that
corner, because with both loaded the BC model took its clock-to-output
delays from the WC tree. The ``<block>_typ.lib`` that the flow names is a
copy of the WC model. The models leave out the paths inside a block, slew
(setup and hold at a pin are scalars), pin limits, crosstalk and variation
of the block tree, so a unit is timed approximately at its block pins.

Synthesis
---------

``make synth`` synthesizes and times each unit alone, with the budgets of the
SDC at its ports, and then the top with the units as black boxes. Each unit
keeps its module hierarchy, identical instances are merged into one module
first (``syn/dedup_rtlil.py``), and high-fanout nets are buffered as in the
floorplan step, the reset net among them. Cells are the instances of the
linked netlist. Budgets are the cell counts planned with the architecture.
The full-size columns come from ``make synth`` and the reduced ones from
``make synth SYN_SIZE=reduced``. The reset column is the worst setup slack
of the paths that start at ``rst_n``.

=============================  ============================  =============  ===========  ===========  =============  ============
unit                           budget                        cells, full    WC slack,    reset WC     cells,         WC slack,
                                                             size           full (ps)    slack, full  reduced (2)    reduced (ps)
                                                                                         (ps)                        (2)
=============================  ============================  =============  ===========  ===========  =============  ============
``hl_csi``                                                   19,051         +791.9       +920.6       7,864          +803.2
``hl_qrd_core``                300,000 with ``hl_qrd_post``  1,383,941      +1,395.0     +1,960.0     369,040        +1,392.6
``hl_qrd_post``                                              222,735        +1,064.9     +2,023.3     83,351         +1,544.3
``hl_tbuf``                                                  33,601         +1,789.4     +1,975.7     7,629          +1,828.4
``hl_rot``                     45,000                        78,255         +404.6       +952.0       23,030         +429.1
``hl_lin``                     30,000                        136,526        +925.6       +2,023.2     41,467         +925.6
``hl_kbest`` with ``hl_enum``  500,000                       1,611,263      +1,262.3     +1,966.2     152,172        +1,557.7
``hl_llr``                     50,000                        357,649        +517.0       +2,040.7     109,667        +608.3
``hl_out``                                                   9,826          +936.5       +936.5       5,254          +1,174.7
``hl_ctl``                                                   2,034          +785.2       +963.1       1,965          +785.3
``hl_mimo``, units joined      about 1,000,000               3,854,897      +745.1 (1)   +745.1 (1)   801,455        +760.7 (1)
=============================  ============================  =============  ===========  ===========  =============  ============

(1) The top level timed against the timing models of the ten units, see
`Joined timing at full size`_.

(2) Of the release 1.0 RTL, timed without the paths from ``rst_n``. The
reduced netlist was also joined whole and buffered (+769.3 ps WC setup). The
reduced size has not been synthesized on the current RTL.

The full-size columns are of one ``make synth`` on the current RTL and
timing scripts, run as its two parts. ``make -j2 synth-blocks`` took the
units two at a time, beside layout runs, in 58 minutes, and ``make
synth-join`` took 4 minutes. The largest peak that the flow logs record is
4.1 GB in one process, when the ``hl_kbest`` netlist is read into the
database (yosys peaked at 2.5 GB on the same unit). The unit timing runs,
up to 11 minutes long (``hl_qrd_core``), log no peak, so the peak of the
whole run was not measured.

Every path meets 320 MHz at WC at full size, the paths from ``rst_n``
included. The worst unit is ``hl_rot`` (+404.6 ps, from ``swap_wait_i`` to
``ev_flag_o``), and the worst path of the joined top runs from ``rst_n``
through ``hl_ctl`` to ``s_apb_prdata``. In ``hl_rot``, ``hl_csi``,
``hl_ctl`` and ``hl_out`` the worst reset path ends at an output, and in
``hl_out`` it is the worst path of the unit. In the other six units it ends
at a register, with +1,960.0 ps or more. BC hold before clock tree synthesis
is -2.3 ps in ``hl_kbest``, ``hl_llr`` and ``hl_lin``, -2.0 ps in
``hl_qrd_core`` and ``hl_qrd_post`` and -1.6 ps in ``hl_out``, and at least
+44.5 ps on the reset paths of every unit. Hold is repaired in layout only.

Five units are over their budgets at full size (``hl_qrd``, ``hl_kbest``,
``hl_llr``, ``hl_lin`` and ``hl_rot``). Each already shares its work over
the cycles of a vector or a tone, and the cost is in the multipliers, the
CORDIC gain compensation and the comparators, so a cut needs a change of
architecture.

Joined timing at full size
~~~~~~~~~~~~~~~~~~~~~~~~~~

The joined full-size netlist does not fit in memory with its buffering
(past 10 GB), so ``make synth-join`` times the top against the timing models
that each unit run writes per corner. A model holds only late delays, and
``syn/sta_join.tcl`` sets the earliest BC arrival at each unit output as the
early delay of its arcs, a lower bound. The report of ``make synth`` fails
on a unit whose STA log does not name both models, or whose model or
early-arrival file is missing or empty. It also fails when a unit log or the
join lacks a reset line for a corner, or reports no path from ``rst_n``
where the design has that port, and on negative WC setup slack of a unit, of
its reset paths or of the join.

=============================  ==================================================  ==================================================================
paths                          WC setup                                            BC hold
=============================  ==================================================  ==================================================================
all                            +745.1 ps                                           +2.4 ps
unit to unit                   +1,236.5 ps (``hl_kbest`` to ``hl_llr``)            +2.4 ps (``hl_rot`` to ``hl_lin`` and to ``hl_kbest``)
block input to unit            +1,229.1 ps                                         +44.7 ps
unit to block output           +1,417.7 ps                                         +45.2 ps
block input to block output    +745.1 ps                                           +74.8 ps
``rst_n`` to unit              +1,229.1 ps (through ``hl_out`` to ``hl_tbuf``)     +145.2 ps (``hl_csi``)
``rst_n`` to block output      +745.1 ps (``s_apb_prdata`` through ``hl_ctl``)     +159.7 ps (``s_apb_pready``)
=============================  ==================================================  ==================================================================

The reset rows come from the ``HL reset`` and ``HL class reset_to_unit`` and
``reset_to_port`` lines of the join log
(``logs/asap7/hl_mimo_top/full/hl_sta.log`` under ``build/synth``), which
also lists the slack at every unit input that ``rst_n`` reaches and at
``s_rx_tready``, ``s_csi_tready``, ``s_apb_pready`` and ``m_llr_tvalid``,
and reports the worst paths from ``rst_n`` in full. Besides the rst_n pin of
each unit, ``rst_n`` reaches inputs of ``hl_tbuf``, ``hl_rot``, ``hl_out``
and ``hl_ctl`` through other units. The eight worst setup paths of the
join all start at ``rst_n``.

The top is not buffered, so the driving cell of the port drives the rst_n
pins of the ten units and one gate of the top (70.7 fF at WC), with 505.8 ps
of slew and 228.6 ps of delay. That is the one slew violation of the join
(320 ps limit), and it makes the WC reset figures of the join pessimistic by
up to about that delay. The path from ``rst_n`` to ``s_apb_prdata`` has
+963.1 ps in the ``hl_ctl`` run, where the port drives the buffered net of
that unit alone. A unit modelled from its
unbuffered netlist (``make synth-model``) hangs its whole reset load on the
port as well, so its reset figure and the ``rst_n`` arcs of its model, and
with them the reset figures of the join, are far slower than a buffered
netlist would give. No unit of this run needed such a model.

The worst path between units has 1,236 ps of WC slack, so the 30 % budgets
are far from binding at full size. The figures leave out the paths inside a
unit, wires, the clock tree, the input slew at a unit and WC hold. ``make
synth-join-buffered``, which times the top with the buffered unit netlists,
has not run.

Layout checks
-------------

``make pnr`` lays out the ten units one after the other, a hierarchical unit
after its blocks, and goes on past a unit that fails. It ends with the table
of every partition and block (``syn/report.py``) and fails on any miss, and
when ``PARTS`` leaves out a unit. ``make pnr PARTS=<unit>`` and ``make
pnr-<unit>`` lay out one unit, ``make pnr-block PNR_UNIT=<unit>
PNR_BLOCK=<block>`` one block, and ``make pnr-report`` prints the table from
the reports of the last runs. A partition passes when all of these hold:

* every net with two or more terminals has wires, and the last pass of
  detailed routing left no violation;
* setup and hold slack are zero or more at WC and at BC, over every path of
  the SDC, and so are the worst setup and hold from ``rst_n`` of a
  partition that has that port;
* the final timing run read both corners and, in a unit, both timing models
  of each block and the early delays of every block instance, and it ran to
  its last line;
* the flow steps are in order: the netlist is no newer than the routed
  database, which is no newer than the final database, its parasitics and
  the timing run. The clock reports, and in a block the abstract, both
  models and both early-arrival files, are no older than the final database,
  and no view of a block is newer than the unit that placed it.

A missing or unparsed report fails, and so does a run time missing from the
log of a flow step. The flow reruns a partition when one of its Verilog
sources is newer than its synthesis, and ``make pnr`` also when an include
file or the SDC is. It does not see a change in ``syn/config.mk`` or
``syn/block.mk``, so a run after such a change starts from an empty build
folder.

A block model holds one late delay per arc and corner, so a hold check in
the unit behind a block instance would see the slow launch. The final
timing run of each block writes the earliest arrival at each output per
corner (``<block>_<corner>_early.txt``), and ``syn/block_early.tcl`` sets
it as the early delay of every arc of every instance to that output, before
both hold repairs of the unit and in its final timing. An arc from an input
gets that arrival less the earliest input arrival of the block run. These
arrivals are at the 2.0 fF output load of the block SDC, and some came out a
few ps above the model's late delay at its lightest load (1.44 fF), so each
early delay is also held to the least value of its arc's delay table.

The interface clock lines of the table name a partition whose routed tree
makes its port timing optimistic (`Interface clock`_), and do not fail it.

Layout results
--------------

Every row with figures has every net routed, no router DRC violation and
positive slack at both corners. ``hl_llr`` and its blocks were laid out on
the current RTL with the checks above, and ``make pnr-report`` reads them
as passing. The other rows are from the reports of earlier runs, on the
release 1.0 RTL for the flat units and ``hl_qrd_post`` and before the
noise-unit change for ``hl_qrd_core``, without the early delays of the
block models. None of those was laid out again on the current RTL. A run of
``make pnr`` on the current RTL before the early delays got through the six
flat units and stopped at ``hl_llr``, whose glue missed BC hold by 25.4 ps.
Slacks are in ps, and instances include buffers, tap and fill cells. A
hierarchical unit counts its blocks in full, with the worst slack and the
summed run time. Run times are of the layout runs, on 2 to 6 threads beside
other jobs, and include the time that a run was held back for memory.

===============  ======  ============  ========  =======  ========  =======  ===  ========  ==============================
unit             layout  instances     WC setup  WC hold  BC setup  BC hold  DRC  run time  target
===============  ======  ============  ========  =======  ========  =======  ===  ========  ==============================
``hl_ctl``       flat    5,087         +489.7    +80.2    +938.6    +53.6    0    22 min    ``make pnr PARTS=hl_ctl``
``hl_csi``       flat    18,832        +349.5    +33.3    +875.9    +30.6    0    41 min    ``make pnr PARTS=hl_csi``
``hl_out``       flat    21,252        +575.9    +50.4    +933.6    +16.4    0    21 min    ``make pnr PARTS=hl_out``
``hl_rot``       flat    65,216        +212.0    +52.0    +776.9    +28.6    0    33 min    ``make pnr PARTS=hl_rot``
``hl_lin``       flat    90,900        +192.6    +42.5    +1,242.0  +27.9    0    53 min    ``make pnr PARTS=hl_lin``
``hl_tbuf``      flat    55,374        +1,156.0  +25.1    +1,622.3  +12.7    0    41 min    ``make pnr PARTS=hl_tbuf``
``hl_qrd_post``  blocks  262,201       +406.1    +9.4     +1,357.8  +24.6    0    197 min   ``make pnr PARTS=hl_qrd_post``
``hl_llr``       blocks  393,500       +63.3     +34.5    +1,062.2  +30.5    0    232 min   ``make pnr PARTS=hl_llr``
``hl_kbest``     blocks  not routed                                                         ``make pnr PARTS=hl_kbest``
``hl_qrd_core``  blocks  1,303,571     +173.1    +36.5    +728.0    +8.1     0    279 min   ``make pnr PARTS=hl_qrd_core``
===============  ======  ============  ========  =======  ========  =======  ===  ========  ==============================

The six blocks of ``hl_kbest`` were laid out again on the current RTL, with
the root window without the far half as ``hl_enum_window_nofar``, and
``make pnr-report PARTS=hl_kbest`` reads each of them routed clean. The unit
itself is not routed, because it stopped in all three of its runs (see `The
hl_kbest unit`_). ``hl_qrd_core`` is routed clean in its second run (see
`The hl_qrd_core unit`_). Cells are of synthesis (see `Partitions`_),
instances of one block layout, and the glue counts a block instance as one.
Peaks are of the steps of the run, two threads each (four for
``hl_kbest_const``), and for the glue of its detailed routing. The run time
of the ``hl_qrd_post`` and ``hl_llr`` glue alone and the synthesis cells of
the current ``hl_llr`` blocks (--) were not read.

========================  ======  ============  ========  =======  ========  =======  ===  ========  =======  ==============================
block                     cells   instances     WC setup  WC hold  BC setup  BC hold  DRC  run time  peak     target
========================  ======  ============  ========  =======  ========  =======  ===  ========  =======  ==============================
``hl_qrd_post_solve``     25,425  64,902        +406.1    +63.0    +1,357.8  +31.3    0    39 min    7.7 GB   ``make pnr-block``
``hl_qrd_post_smat``      14,037  36,748        +423.5    +81.5    +1,362.9  +44.1    0    22 min    4.5 GB   ``make pnr-block``
``hl_qrd_post_snr``       28,088  71,735        +1,359.5  +65.2    +1,796.2  +31.0    0    42 min    8.4 GB   ``make pnr-block``
``hl_qrd_post`` glue      15,363  88,819        +794.4    +9.4     +1,527.0  +24.6    0    not read  11.1 GB  ``make pnr PARTS=hl_qrd_post``
``hl_llr_axis`` x 2       --      105,954       +671.7    +34.5    +1,491.4  +30.5    0    127 min   12.5 GB  ``make pnr-block``
``hl_llr_bias``           --      48,640        +536.7    +44.6    +1,425.0  +30.8    0    34 min    6.4 GB   ``make pnr-block``
``hl_llr`` glue           --      132,952       +63.3     +92.9    +1,062.2  +42.3    0    not read  18.1 GB  ``make pnr PARTS=hl_llr``
``hl_enum_child`` x 2     21,289  56,598        +1,120.7  +37.8    +2,129.4  +30.8    0    63 min    6.8 GB   ``make pnr-block``
``hl_kbest_const``        20,276  54,740        +1,247.0  +39.6    +1,701.3  +26.9    0    50 min    7.7 GB   ``make pnr-block``
``hl_enum_window``        4,213   12,144        +726.4    +45.8    +1,517.3  +51.4    0    12 min    3.2 GB   ``make pnr-block``
``hl_enum_window_nofar``  3,312   9,638         +841.0    +39.7    +1,588.3  +42.8    0    13 min    1.8 GB   ``make pnr-block``
``hl_kbest_merge``        8,667   24,634        +619.6    +52.9    +1,419.1  +30.4    0    22 min    3.6 GB   ``make pnr-block``
``hl_kbest_resid`` x 2    7,487   19,714        +522.0    +43.6    +1,419.6  +45.3    0    20 min    3.3 GB   ``make pnr-block``
``hl_kbest`` glue         43,458  not routed                                                                  ``make pnr PARTS=hl_kbest``
``hl_cordic_rot`` x 16    14,893  39,006        +555.9    +36.5    +1,419.0  +39.7    0    24 min    4.7 GB   ``make pnr-block``
``hl_cordic_vec`` x 4     12,883  37,216        +204.9    +95.9    +816.9    +46.2    0    23 min    4.6 GB   ``make pnr-block``
``hl_qrd_step0``          31,380  91,970        +336.3    +56.0    +782.6    +11.7    0    69 min    12.6 GB  ``make pnr-block``
``hl_qrd_step1``          26,214  79,034        +173.1    +78.1    +728.0    +8.1     0    60 min    10.9 GB  ``make pnr-block``
``hl_qrd_core`` glue      21,134  359,629       +352.2    +45.8    +981.2    +45.9    0    108 min   20.0 GB  ``make pnr PARTS=hl_qrd_core``
========================  ======  ============  ========  =======  ========  =======  ===  ========  =======  ==============================

The hl_kbest unit
~~~~~~~~~~~~~~~~~

The unit has no routed layout. Its glue is placed on a die of 332 um at
45 %, with the clock pin at the middle of the left edge and the blocks and
register files along the die edges. ``hl_kbest_const`` sits in the lower
right corner, about 4 um from the bottom and the right edge. The unit
synthesis passes the instance check (8 instances of 6 blocks).

``make pnr-clock PNR_UNIT=hl_kbest`` measured the unit over the current block
abstracts, with the pins 0.5 um apart, at 527.9 to 812.1 ps (WC) and 377.9 to
594.9 ps (BC). The reference is the clock pin of an ``hl_kbest_resid``
block, whose earliest register lies 60.8 ps behind it at BC.

``make pnr PARTS=hl_kbest PNR_CORES=8`` with these figures stopped in global
routing. The pins reach every edge (148 inputs on the left, 400 on the top,
399 on the bottom and 627 on the right). The hold repair after clock tree
synthesis put 2,533 buffers on 932 endpoints, and all of them were
legalized. Global routing failed with congestion after its 30 extra
iterations (GRT-0116, total overflow 2,422 at 12 % average usage, 1,765 of it
on M5). The overflow went from 4,099 after 5 iterations to 1,700 after 15
and back up to 2,595 after 25. All of it lies between x = 267 and 328 um and
y = 0 and 93 um, at the ``hl_kbest_const`` block, on ``vec_rgrp_i``, the
nets of buffers and the write data of ``u_const_rdelay``. The pin placer put
343 ``vec_rgrp_i`` pins on the two edge stretches that face the block, so
their nets and buffers must pass through the strip of about 4 um between
the block and the die edge. The run took 60 minutes on 8 threads up to its
stop, 39 of them in global routing. It is the third run of the unit under
the current SDC. The two before it, on the earlier blocks and with the
default pin spacing, stopped in legalization and in global routing at the
left edge (see `Flow settings`_).

The spacing moved the congestion from the left edge to the corner of
``hl_kbest_const`` but did not remove it.

The fourth run (``make pnr-hl_kbest``, 6 threads) had the six blocks laid
out again, the early delays of the block models and the macro fence 25 um
inside the core (``HL_MACRO_FENCE``). The macro placer takes the fence as a
weighted goal, not a bound: ``hl_kbest_const`` moved off the corner to
about (41, 238) um, but one ``hl_enum_child`` sits in the lower left
corner and ``hl_kbest_merge``, the far window and four register files on
the bottom edge, about 4 um from it. The hold repair after clock tree
synthesis put 5,611 buffers on 922 endpoints. Global routing failed again
with congestion (GRT-0116), now with a total overflow of 4,623 (M4 1,245,
M5 1,412, M6 1,322, M7 644). Where the overflow lies has not been read. A
fence that binds (macros moved inward after placement, or placed by
``MACRO_PLACEMENT_TCL``) has not been tried.

The hl_qrd_core unit
~~~~~~~~~~~~~~~~~~~~

All four blocks of ``hl_qrd_core`` are routed clean. With a macro halo of
3 um the unit floorplan gets its power grid, and with a legalizer window of
150 um the clock tree places its load cells between the blocks.
``make pnr-clock PNR_UNIT=hl_qrd_core`` measured the unit at 900.4 to
1,638.9 ps (WC) and 649.5 to 1,224.2 ps (BC), with the clock pin of a
rotation block as the reference. The tree is deep because it spans a
506 um die of 22 blocks.

Both layout runs of the unit used ``make pnr PARTS=hl_qrd_core`` with 6
threads and the same placement.

* The first run repaired hold to the common 30 ps margin, with 4,443 buffers
  on 907 endpoints after clock tree synthesis and 161 more after global
  routing (no overflow, +359.6 ps of WC setup slack). It was stopped once in
  detailed routing and continued from its global routing. Detailed routing
  then took 77 minutes at a peak of 20.1 GB and left no violation. Setup
  was met at both corners (+339.7 ps WC, +983.9 ps BC on the glue), but hold
  was not: -18.4 ps at WC on an input to a glue register (``in_h_i`` to
  ``hold_h_reg``) and -3.9 ps at BC on a register-file read address in
  ``g_tail``. The repair after global routing had left both at least 30 ps
  above zero, so the extraction took 48.4 and 33.9 ps more from them than
  the global-route estimate.
* The second run restarted at clock tree synthesis with a 70 ps margin
  (``HL_HOLD_SLACK_MARGIN_hl_qrd_core``), above the larger difference. The
  repairs put 9,422 buffers on 1,786 endpoints after the tree and 1,077 after
  global routing, again with no overflow (+366.2 ps of WC setup slack).
  Detailed routing went from 7,275 violations after its first pass to none
  after its eighth. The glue meets setup and hold at both corners, with
  +45.8 ps (WC) and +45.9 ps (BC) of hold slack, and the unit's worst
  figures are those of its blocks.

Interface clock
~~~~~~~~~~~~~~~

The table compares the tree that ``make pnr-clock`` measured on the
placement estimate, the source of the SDC figures, with the routed tree that
``make pnr-report`` reads, each from the earliest to the latest clock pin.
The hold launch and the output capture are given behind the earliest routed
pin, where a positive figure is optimistic. ``make pnr-report`` also gives
the setup launch (the reference pin plus ``HL_CLOCK_SPREAD``) behind the
latest routed pin, where a negative figure is optimistic, and names a
partition with an optimistic figure without failing on it. The final timing report
(``hl_sta.log``) shows the worst port paths with their clock trees.

========================  ============  ============  ===========  ===========  =============  ================
partition                 estimate,     estimate,     routed,      routed,      hold launch,   output capture,
                          WC (ps)       BC (ps)       WC (ps)      BC (ps)      WC / BC (ps)   WC / BC (ps)
========================  ============  ============  ===========  ===========  =============  ================
``hl_ctl``                123.1-138.5   66.5-77.2     117.1-131.4  62.4-71.4    0.0 / 0.0      -51.1 / +3.6
``hl_csi``                143.8-173.0   87.4-110.6    122.0-148.9  71.6-89.5    1.1 / 1.1      -35.0 / +15.4
``hl_out``                171.0-225.7   105.8-162.6   142.8-184.2  85.1-115.7   10.9 / 6.0     -37.8 / +19.9
``hl_rot``                202.4-294.3   133.0-215.4   160.8-204.6  99.3-137.1   3.9 / 3.4      -28.8 / +32.7
``hl_lin``                303.4-354.9   206.2-265.6   224.7-272.5  147.0-183.1  17.7 / 2.8     -18.7 / +59.0
``hl_tbuf``               259.6-494.2   184.3-399.3   180.5-345.1  118.5-270.5  0.0 / 0.0      +3.5 / +65.5
``hl_qrd_post``           365.2-604.2   243.5-395.5   311.2-567.1  198.2-329.4  -42.9 / -0.2   not read / +44.8
``hl_llr``                523.8-774.8   367.8-584.0   270.5-495.0  195.7-353.7  67.3 / 18.7    +96.5 / +171.3
``hl_qrd_post_solve``     210.9-262.9   137.1-179.9   160.0-196.7  97.0-124.7   0.9 / 0.3      -23.0 / +40.0
``hl_qrd_post_smat``      120.1-143.5   72.9-91.2     103.9-123.5  61.2-73.9    5.1 / 2.7      -31.9 / +10.8
``hl_qrd_post_snr``       213.4-262.1   141.2-179.1   160.4-194.3  98.5-122.8   1.7 / 1.8      -19.4 / +42.5
``hl_llr_axis``           241.2-287.4   162.6-202.9   169.7-202.2  106.0-130.1  0.6 / 0.7      -7.7 / +56.0
``hl_llr_bias``           192.1-228.1   121.0-152.0   149.4-171.4  89.7-104.2   7.3 / 3.3      -28.4 / +31.3
``hl_enum_child``         194.1-230.8   125.0-154.4   158.0-186.3  95.9-116.2   1.4 / 0.4      -34.0 / +28.1
``hl_kbest_const``        249.2-318.9   167.8-230.3   162.4-204.6  97.5-130.0   6.7 / 6.8      +4.6 / +69.5
``hl_enum_window``        137.7-166.7   73.0-96.1     130.8-154.9  69.8-86.4    4.5 / 4.9      -58.8 / +2.2
``hl_enum_window_nofar``  128.5-153.9   69.3-90.6     119.7-138.8  63.2-76.4    0.2 / 0.2      -50.7 / +5.8
``hl_kbest_merge``        147.7-179.2   93.0-120.4    116.8-142.7  67.7-88.6    3.6 / 4.3      -23.8 / +25.3
``hl_kbest_resid``        126.1-162.5   78.9-107.5    104.4-119.6  60.8-72.4    3.0 / 3.2      -26.4 / +17.2
``hl_cordic_rot``         163.2-210.0   105.2-143.9   126.3-157.1  76.3-98.9    0.2 / 0.4      -21.3 / +28.7
``hl_cordic_vec``         159.3-190.9   103.5-130.6   120.0-139.4  72.7-87.4    2.3 / 2.1      -17.0 / +30.3
``hl_qrd_step0``          303.5-414.4   212.6-297.7   238.3-282.1  146.3-184.1  1.8 / 17.9     -26.3 / +65.7
``hl_qrd_step1``          282.9-364.5   179.1-251.9   231.0-278.9  140.7-176.4  37.3 / 25.2    -52.0 / +38.3
``hl_qrd_core``           900.4-1638.9  649.5-1224.2  584.6-972.8  390.9-677.0  -21.0 / +27.3  +64.4 / +258.1
========================  ============  ============  ===========  ===========  =============  ================

The routed trees of the flat units are 5 to 36 % shorter than the estimate
and that of the ``hl_llr`` glue about 40 %. The setup launch of the flat
units stays 2 to 75 ps behind the latest routed pin, and that of
``hl_qrd_post`` lies 20.7 ps ahead of it at WC (against +794.4 ps of slack),
read from its reports by hand. In ``make pnr-report`` the setup launch of the
six blocks of ``hl_kbest`` lies 7.3 to 36.5 ps behind the latest routed pin,
and that of the blocks of ``hl_qrd_core`` was behind it as well. The WC
output capture of ``hl_qrd_post`` was not read.

The SDC figures of ``hl_kbest_const`` were measured on its earlier RTL, with
37,910 cells of synthesis against 20,276 now, and were not measured again.
Its routed tree is 36 % (WC) and 44 % (BC) shorter than that estimate, so
its output capture lies 69.5 ps (BC) behind the earliest routed pin, against
+1,247.0 ps (WC) and +1,701.3 ps (BC) of setup slack, and its hold launch
6.8 ps behind it, against +26.9 ps of BC hold slack.

The routed tree of the ``hl_qrd_core`` glue is 35 to 45 % shorter than its
estimate, so its output capture lies 64.4 ps (WC) and 258.1 ps (BC) behind
the earliest routed pin, against +352.2 ps and +981.2 ps of setup slack, and
its BC hold launch 27.3 ps behind it, against +45.9 ps of BC hold slack.

In ``hl_qrd_step1`` the reference pin, the read clock of a register file,
lies 37.3 ps (WC) and 25.2 ps (BC) behind the earliest routed pin, the most
of any partition. Its worst input hold path has 83.4 ps (WC) and 60.7 ps
(BC) of slack, more than that difference.

Flow settings
-------------

Most settings are the flow's own for ASAP7. These apply to every run of
their kind:

======================  ======================  ====================================================================================================
setting                 value                   reason
======================  ======================  ====================================================================================================
``SYNTH_ARGS``          ``-noabc``              The generic ABC pass (scorr, fraig) did not finish on the datapath units. ABC mapping still runs.
``ADDER_MAP_FILE``      empty                   Full-adder extraction took half the synthesis time and mapped to weak cells (``HAxp5``, ``FAx1``).
``CORE_UTILIZATION``    45 %, 35 % in a block   The figure counts the macro area, and the core is square. A block has four routing layers, not six.
``CTS_ARGS``, unit      the flow's default      Glue registers are balanced to the trees inside the blocks, where the block input registers sit.
``PDN_TCL``, block      ``syn/pdn_block.tcl``   The platform's block grid left the M4 power pins of the macros in a block open (PSM-0069 on
                                                ``hl_qrd_step0``). The script connects them to the M5 straps, and ``check_power_grid`` passes on
                                                that block (``make pnr-pdn``, PSM-0040).
``MAX_ROUTING_LAYER``   M5 in a block           The unit runs its M6 straps over the block (``syn/pdn_blocks.tcl``).
======================  ======================  ====================================================================================================

The settings of single partitions are ``HL_<setting>_<module>`` in
``syn/config.mk``. ``syn/repair_limit.tcl`` passes the repair buffer limit
to both timing repairs. The default is 20 % of the instances, and
``repair_timing`` accepts at most 100 %.

=================  ==========================  ====================================================================================================
partition          setting                     reason
=================  ==========================  ====================================================================================================
``hl_out``         utilization 35 %            Its four register files (8.36 x 28 um) are 49.4 um in a row with their halos, wider than the 48.7 um
                                               core at 45 % (MPL-0004).
``hl_out``         repair limit 80 %           Its ports ``llr_data_i`` and ``llr_ctx_i`` reach register files with 50 ps of hold time behind about
                                               130 ps of insertion delay. The default limit stopped earlier repairs, and the current run inserted
                                               863 hold buffers.
``hl_rot``         utilization 30 %            The die edge at 45 % (334 um) has 3,412 pin positions for 3,460 pins (PPL-0024).
``hl_rot``         repair limit 35 %           About 750 input bits are registered behind about 280 ps (WC) of insertion delay. The default limit
                                               stopped the repair against a fixed launch, and the current run inserted 679 hold buffers.
``hl_tbuf``        clock pin at the left edge  The pin placer put ``clk`` near a corner, about 170 um of wire (126 ps at BC) from the tree roots.
                                               ``syn/io_clk_left.tcl`` fixes it at the middle of the left edge.
``hl_tbuf``        repair limit 100 %          Each of 588 staged write flops feeds a macro of both banks, whose clock pins sit later in the tree.
                                               The current run inserted 4,792 hold buffers.
``hl_tbuf``        legalizer window 150 um     Clock and hold buffers land deep in the macro rows. With a window of 60 um, 132 hold buffers on the
                                               staged write data found no site (DPL-0036).
``hl_llr``         utilization 60 %            At 45 % the glue covered 7 % of a 290 um core, and its register tree ran 440 ps deep.
``hl_llr``         macro clusters, 2 in 50 um  With the automatic clustering (4 pins within 224 um) clock tree synthesis did not finish the H-tree
                                               of the 11 macro clock pins in 15 minutes. Clusters of two take seconds (``HL_CTS_ARGS_hl_llr``).
``hl_llr``         hold margin 70 ps           With 30 ps the glue missed hold at BC by 25.4 ps once routed, in a run of
                                               the current RTL before the early delays of the block models were set.
``hl_llr``         repair limit 60 %           With the 70 ps margin and the early delays of the blocks the repair after
                                               clock tree synthesis stopped at the default limit (4,736 buffers, RSZ-0060).
                                               The inputs of ``hl_llr_axis`` hold their data 131 ps (BC) behind its clock
                                               pin, which the tree reaches about 70 ps after the glue registers.
``hl_qrd_post``    utilization 60 %, clock     At 45 % the cells covered 6 % of a 258 um die, and ``clk`` was placed near a corner (163 ps of wire
                   pin at the left edge        at BC).
``hl_qrd_post``    clock nets cut to 80 um     Clock tree synthesis left the six register-file clock pins on one unbuffered 150 um net (1.8 ns of
                                               slew at BC, 884 to 990 ps deep), because its own wire repair takes its limit from WC. The clock nets
                                               are repaired again after the tree is built (``HL_CLOCK_MAX_WIRE``).
``hl_qrd_post``    repair limit 100 %          A ceiling only. The run inserted 2,640 hold buffers.
``hl_kbest``       clock pin at the left edge  In a corner of the 339 um die, ``clk`` had 277 ps of wire (BC) to the tree root, and at the left
                                               edge 117 ps.
``hl_kbest``       legalizer window 150 um     The hold repair after clock tree synthesis put 4,162 buffers on 1,125 endpoints, and 121 of them
                                               found no site within the default window (DPL-0036).
``hl_kbest``       pins 0.5 um apart           Global routing overflowed within 20 um of the upper half of the left edge, on input nets and their
                                               hold buffers (GRT-0116). At the default spacing of two tracks the inputs fit into about 150 um of
                                               edge. With 0.5 um the 1,966 pins take 78 % of 2,508 positions, on all four edges
                                               (``HL_PLACE_PINS_ARGS``).
``hl_kbest``       macros 25 um inside the     The macro placer put ``hl_kbest_const`` about 4 um from the bottom and
                   core                        right die edges, and the nets of the 343 pins on those edges overflowed in
                                               that strip (GRT-0116). ``syn/macro_fence.tcl`` sets the placer's fence
                                               25 um inside the core (``HL_MACRO_FENCE``). The placer takes it as a goal
                                               only, and the unit still overflows (see `The hl_kbest unit`_).
``hl_qrd_core``    utilization 60 %            The 22 blocks (147,290 um2) and the glue cells (4,205 um2) give a die of about 500 um. The figure
                                               follows ``hl_llr``.
``hl_qrd_core``    macro halo 3 um             With 2 um the blocks sat 4 um apart, and the power grid left a piece of row in a corner between
                                               four blocks unconnected (PDN-0179).
``hl_qrd_core``    hold margin 70 ps           With 30 ps the extracted routing came out 48.4 ps (WC) and 33.9 ps (BC) below the margin of the
                                               repair after global routing, and the layout missed hold (-18.4 and -3.9 ps).
``hl_qrd_step0``   repair limit 35 %           About 2,100 input bits are registered off the ports. Against a fixed launch the default limit
                                               stopped the repair at 6,729 buffers. ``hl_qrd_step1`` has the same limit. Under the interface
                                               clock the repairs inserted 406 and 235 buffers.
``hl_qrd_step0``   incremental repair off      The repair after global routing put a buffer on a register-file read address, and the incremental
                                               routing of that net stopped on a router fault (GRT-0183). Those endpoints keep only the margin of
                                               the repair after clock tree synthesis (``HL_SKIP_INCREMENTAL_REPAIR``).
=================  ==========================  ====================================================================================================

Gate-level checks
-----------------

The gate-level checks run the joined netlist of ``make synth
SYN_SIZE=reduced`` under Icarus Verilog with zero cell delays, so they check
function and reset, not timing, and not the full-size or layout netlists.
The checks and their limits are described in ``doc/verification.rst``,
section "Gate-level checks". ``make gls`` ran both on the netlist of this
release (801,455 cells) in one call, in 17 minutes with a peak of 4.9 GB,
beside a layout run. The times below are of the single steps, run one after
the other beside the full-size ``make synth``.

==================  ========================================================================================  ======
target              result                                                                                    time
==================  ========================================================================================  ======
``make gls-top``    1,897 cycles compared at every output port, 136 ``m_llr`` beats, 35 MMSE, 8 MMSE-SIC and  21 min
                    91 K-best vectors, no mismatch
``make gls-reset``  138 checked bits known for 300 cycles after a one-cycle and an eight-cycle reset          5 min
==================  ========================================================================================  ======
