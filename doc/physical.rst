Physical implementation
=======================

We synthesize and time the design at full size, and we lay it out at the
reduced size, one unit at a time. Every run uses the OpenROAD flow scripts on
ASAP7 with one 320 MHz clock (3,125 ps), the settings of ``syn/config.mk``
and the constraints of ``syn/constraints.sdc``. Synthesis maps to the slow
corner (WC), and layout checks setup and hold at the slow and the fast (BC)
corner. The targets below need the flow scripts with ``FLOW_HOME`` set and
are not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 15 50 35

   * - size
     - parameters
     - targets
   * - full
     - ``K_MAX`` 16, four streams, four receive chains, 2,048-tone banks
     - ``make synth``, ``make synth-unit``, ``make synth-join``
   * - reduced
     - ``K_MAX`` 4, two streams, two receive chains, 256-tone banks
     - ``make synth SYN_SIZE=reduced``, ``make pnr``, ``make pnr-block``,
       ``make gls``

The run times and memory peaks below were measured on an 8-core machine
with 24 GB, shared with other layout, synthesis and test jobs.

Constraints
-----------

The SDC has the one clock ``clk``. It gives every port 30 % of the cycle on
the neighbouring side, which is another unit inside the block or the modem
outside it, and takes one clock-to-q as the shortest path there.

The partitions are pieces of one block, whose clock tree would be built over
the whole block and balanced. The register of a neighbouring unit that
launches an input therefore sees the clock at about the insertion delay of
this partition's own registers, within the spread of its tree. The SDC
models that with the partition's own clock tree:

* An input launches at the clock arrival at one register or macro clock
  pin of the partition (``set_input_delay -reference_pin``), 50 ps later
  for hold.
  OpenSTA takes that arrival at each corner once the clock is propagated,
  and as zero while the clock is ideal, so the same SDC serves placement,
  clock tree synthesis and the routed layout.
* For setup the input launches 30 % of the cycle later, plus the spread
  from that pin to the latest clock pin of the partition.
* An output is captured for setup at the earliest clock arrival of the
  partition. OpenSTA takes no reference pin on an output, so this is a
  fixed figure, the earliest arrival at either corner.
* Hold across a boundary is checked at the receiving side, so an output has
  no hold requirement of its own.

The flow reads one SDC for both corners, which is why the launch follows a
pin and not a figure per corner. The pin is the one closest to the earliest
arrival at both corners, and in a unit with blocks it can be the clock pin
of a block (see below).

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - constraint
     - value
     - origin
   * - input delay, max
     - 937.5 ps + ``HL_CLOCK_SPREAD``, from ``HL_CLOCK_PIN``
     - 30 % of the cycle, launched at the latest clock pin
   * - input delay, min
     - 50 ps + ``HL_CLOCK_OFFSET``, from ``HL_CLOCK_PIN``
     - one clock-to-q, launched at the earliest clock pin
   * - output delay, max
     - 937.5 ps - ``HL_CLOCK_EARLY``
     - 30 % of the cycle, captured at the earliest clock pin
   * - output delay, min
     - 0 ps
     - ideal capture edge, because hold across a boundary is checked at the
       receiving unit
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
     -
   * - output load
     - 2.0 fF
     -

The three figures of each partition are kept in ``syn/config.mk``
(``HL_CLOCK_PIN_<module>`` and so on, for units and blocks). They come from
``make pnr-clock PNR_UNIT=<unit> [PNR_BLOCK=<block>]``, which takes the
partition through clock tree synthesis without timing repair
(``SKIP_CTS_REPAIR_TIMING``, flow variant ``clock``), reads the clock
arrival at every register and macro clock pin with ``syn/clock_arrival.tcl``
on the placement estimate, one corner at a time, and prints the figures. A
layout run of a partition without figures stops in its SDC. Synthesis, the
measurement run and the joined timing of ``make synth`` have no clock tree,
so they launch and capture at the ideal edge (``HL_CLOCK_IDEAL``). A unit
with blocks is measured with the abstracts of its block layouts, which must
exist (``make pnr-block``): the flow looks for them under the flow variant
of the unit, so the target links the ``clock`` variant of each block to its
``pnr`` variant, and synthesizes the unit with its blocks as black boxes as
its layout run does. The registers of a block sit behind the block's own
clock tree, so the script adds to the arrival at a block's clock pin the
earliest and latest arrival inside the block, from the routed layout of the
block at that corner (its ``clock_final_<corner>.txt``). Such a pin counts
for the earliest and latest arrival of the unit. It can also be the
reference pin. The launch then follows the arrival at the pin itself, so the
hold launch is moved by ``HL_CLOCK_OFFSET``, the earliest arrival inside the
block at either corner (rounded down), and the spread is taken from the
pin's own latest arrival. The pin is chosen so that the hold launch is
optimistic at neither corner if any pin allows that, and nearest the
earliest arrival otherwise. A flat partition or a block has no offset.

``make pnr`` and ``make pnr-block`` read the clock tree of the routed layout
with the same script, and ``make pnr-report`` prints for every partition how
far the hold launch lies behind the earliest clock pin, the setup launch
behind the latest and the output capture behind the earliest, at each
corner, and names those that come out optimistic on the routed tree,
without failing on them. The final timing report (``hl_sta.log``) shows the
worst input and output paths of each corner with their clock trees.

Earlier runs used two fixed launch figures for every partition, 45 ps for
hold and 280 ps for setup. The registers behind the inputs of the larger
units sat 177 to 747 ps into their own trees, and their hold repair at the
inputs needed thousands of buffers, see `Hold at unit and block ports`_.

Two read paths start at ports with no register in between. The read pins
of the ``hl_tbuf`` macros are driven from its ports ``q_rd_i``,
``q_tone_i``, ``r_rd_i`` and ``r_tone_i``, which come from ``s_rx`` through
``hl_rot_admit``. The read enable and address of the ``hl_out`` buffer
depend on ``m_llr_tready``.

Synthesis
---------

``make synth`` synthesizes and times each unit alone, with the input and
output budgets of the SDC at its ports. Each unit keeps its module hierarchy
through mapping, and identical instances are merged into one module before
mapping (``syn/dedup_rtlil.py``). The timing script buffers high-fanout nets
the way the floorplan step does. Cells are the instances of the linked
netlist. The top is then synthesized with the units as black boxes. Budgets
are the cell counts planned with the architecture, at full size.

.. list-table::
   :header-rows: 1

   * - unit
     - budget
     - cells, full size
     - WC slack
     - cells, reduced
     - WC slack
   * - ``hl_csi``
     -
     - 19,055
     - +592.8 ps
     - 7,880
     - +586.3 ps
   * - ``hl_qrd_core``
     - 300,000 with ``hl_qrd_post``
     - 1,443,471 (1)
     - +1,394.3 ps
     - 370,449
     - +1,414.0 ps
   * - ``hl_qrd_post``
     -
     - 152,900
     - +1,027.8 ps
     - 82,913
     - +1,439.0 ps
   * - ``hl_tbuf``
     -
     - 32,863
     - +1,307.6 ps
     - 7,630
     - +1,438.0 ps
   * - ``hl_rot``
     - 45,000
     - 78,018
     - +22.3 ps
     - 23,072
     - +452.1 ps
   * - ``hl_lin``
     - 30,000
     - 131,614
     - +645.6 ps
     - 41,466
     - +645.6 ps
   * - ``hl_kbest`` with ``hl_enum``
     - 500,000
     - 1,871,550 (1)
     - +1,382.0 ps
     - 201,189
     - +1,539.4 ps
   * - ``hl_llr``
     - 50,000
     - 333,691
     - +140.2 ps
     - 109,667
     - +328.3 ps
   * - ``hl_out``
     -
     - 3,166
     - +879.5 ps
     - 2,087
     - +889.3 ps
   * - ``hl_ctl``
     -
     - 2,034
     - +505.2 ps
     - 1,965
     - +505.3 ps
   * - ``hl_mimo``, units joined
     - about 1,000,000
     - 4,068,378
     - +494.5 ps (2)
     - 848,334
     - +505.3 ps

(1) Without buffering. The buffering runs of ``hl_qrd_core`` and
``hl_kbest`` were stopped by the kernel for memory, so their figures and
timing models come from the netlists before buffering
(``make synth-model UNIT=<unit>``, OpenSTA alone). In the last full-size run
the kernel stopped the loading of ``hl_qrd_core`` at 3.3 GB and the
buffering of ``hl_kbest`` at 6.0 GB.

(2) The top level timed against timing models of the ten units, see
`Joined timing at full size`_.

Every measured path meets 320 MHz at WC. Note that both runs were made
before four later RTL changes:

* ``hl_enum`` now squares only the entries it keeps. With four children and
  preselection that took it from 55,417 to 40,750 cells, and without
  preselection from 34,275 to 18,881 (``make synth-unit UNIT=hl_enum`` at
  full size, the second pair with ``HL_EXTRA_PARAMS="PRESEL 0"``).
  ``hl_kbest`` has not been synthesized whole since.
* ``hl_rot_admit`` compares the wait count against ``swap_wait_i`` with a
  prefix tree. Mapping had made a ripple chain of the old compare, which
  was the worst path of ``hl_rot`` (``swap_wait_i`` to ``ev_flag_o`` and
  ``swap_o``, the +22.3 ps of the table). The layout of ``hl_rot`` is of
  the new RTL.
* ``hl_qrd_core`` holds its CORDIC units itself, with each column step a
  module per step value, so that the steps can be layout blocks. The
  hierarchy changed and the function did not (the outputs of ``unit_qrd``
  and its sibling tests are the same to the bit). The unit has not been
  synthesized whole since.
* ``hl_tbuf`` registers its read requests, ``hl_out`` reads its buffer
  into three output slots, ``hl_rot`` holds the samples a cycle longer, and
  ``hl_qrd_post`` registers the write side of its register file.
  ``hl_tbuf``, ``hl_out``, ``hl_rot`` and ``hl_qrd_post`` have been laid
  out on the new RTL (see `Layout results`_), and ``make synth`` has not
  run on it.

The reduced run also joins the unit netlists under the top and times the
whole block. Its worst setup path is the APB read from ``s_apb_paddr`` to
``s_apb_prdata`` through ``hl_ctl``. Before clock tree synthesis its worst
hold slack is +47.3 ps at WC and -2.3 ps at BC. The same BC figure, up to
-2.3 ps, shows in ``hl_qrd_core``, ``hl_lin``, ``hl_kbest`` and ``hl_llr``
at both sizes. The layout flow repairs hold after clock tree synthesis, and
the routed partitions meet hold at both corners except where
`Layout results`_ says otherwise.

Cell counts over budget
~~~~~~~~~~~~~~~~~~~~~~~

Five units are over their budgets at full size: ``hl_qrd`` (``hl_qrd_core``
alone has 1,443,471 cells against 300,000 for all of ``hl_qrd``),
``hl_kbest`` with ``hl_enum`` (1,871,550 against 500,000, before the
smaller ``hl_enum``), ``hl_llr`` (333,691 against 50,000), ``hl_lin``
(131,614 against 30,000) and ``hl_rot`` (78,018 against 45,000). The whole
block is several times the planned million cells.

The work of each unit is already shared over the cycles of a vector or a
tone. The remaining cost is in the multipliers, the CORDIC gain
compensation and the comparators of the enumerator and merge, so a cut
needs a change of architecture. In ``hl_rot`` the eight complex multipliers
take 52,928 of 78,018 cells, and in ``hl_lin`` the six pair units take
75,561 of 131,616 (``make synth``).

``hl_qrd_core`` leaves out only the rotation units whose inputs are always
zero, 73 CORDIC units at full size instead of 78. The other known-zero
pairs share a unit with live work. Merging the half-used Givens steps m and
m + 2 would save three rotation units at full size and two at the reduced
size. At 15,192 cells each (``make synth``) that is about 3 % and 8 % of
``hl_qrd_core``. It is not built, and ``hl_qrd`` would stay far over its
budget.

Run time
~~~~~~~~

``make synth`` takes longer than the hour planned for it. At full size, two
at a time and before timing, the yosys runs alone took 39 minutes for
``hl_qrd_core``, 67 for ``hl_kbest``, 25 for ``hl_qrd_post`` and 12 for
``hl_llr``. The reduced ``make synth`` took 64 minutes. The merge of
identical instances is what keeps ``hl_qrd_core`` in range. Without it the
73 rotation units were mapped one by one, and such a run had mapped 35 of
its modules after about an hour of mapping when we stopped it.

Joined timing at full size
--------------------------

At full size the joined netlist does not fit in memory with its buffering,
which grew past 10 GB, so we time the top level against timing models of
the units instead (``make synth-join`` after the unit runs of
``make synth``). The timing run of each unit writes an OpenSTA timing model
per corner after its buffering. A model holds only the late delay of each
arc, even at BC, so the run also writes the earliest BC arrival at each
output. ``syn/sta_join.tcl`` sets that arrival as the early delay of the
arcs to the output, less the minimum input delay of the SDC for arcs from an
input. Both are lower bounds. The top netlist, with the units as the cells
of their models, is then timed with the SDC at its ports.

.. list-table::
   :header-rows: 1

   * - paths
     - WC setup
     - BC hold
   * - all
     - +494.5 ps
     - +2.4 ps
   * - unit to unit
     - +1,139.7 ps (``hl_kbest`` to ``hl_llr``)
     - +2.4 ps (``hl_rot`` to ``hl_lin`` and to ``hl_kbest`` on ``vec_ctx``)
   * - block input to unit
     - +1,015.8 ps
     - +89.7 ps
   * - unit to block output
     - +1,320.3 ps
     - +45.2 ps
   * - block input to block output
     - +494.5 ps (``s_apb_paddr`` to ``s_apb_prdata`` through ``hl_ctl``)
     - +95.9 ps

The worst path is the APB read through ``hl_ctl``, which spends the input
and output budgets of the SDC at both ends. A path between units runs from
a register of one unit to a register of another, and the worst of them has
1,140 ps of WC slack, so the 30 % budgets of the unit runs are far from
binding at full size. The BC hold slack of +2.4 ps is before clock tree
synthesis. The models leave out:

* paths inside a unit, which the unit's own run covers,
* buffering in ``hl_qrd_core`` and ``hl_kbest``, whose models come from the
  unbuffered netlists, so their hold values may differ from those of
  buffered units,
* the input slew at a unit, because setup and hold at a model input are
  scalars for the slew of the driving cell of the SDC,
* WC hold, because the early delays are set at BC only,
* wires and the clock tree. Every net has no wire load and every clock is
  ideal, as in the unit runs. The top level has 16 cells and is not
  buffered.

``make synth-join-buffered`` times the top with the buffered unit netlists
and no buffering of its own. It has not run, because ``hl_qrd_core`` and
``hl_kbest`` have no buffered netlist.

Layout partitions
-----------------

``make pnr`` lays out the units in the reduced configuration, chosen from
the reduced ``make synth`` counts. A unit under 50,000 cells is laid out
whole (flat): ``hl_ctl``, ``hl_out``, ``hl_csi``, ``hl_tbuf``, ``hl_rot``
and ``hl_lin``. A larger unit is laid out hierarchically. Its leaf modules
listed in ``syn/config.mk`` (``HL_BLOCKS_<unit>``) are laid out first, each
once, from ``syn/block.mk``. Their abstracts (a LEF and a timing model per
corner) then go into the layout of the unit, where every instance of a leaf
is a macro and the remaining logic, the glue, is placed and routed. The
leaves are chosen so that every layout run stays under about 40,000 cells of
synthesis. Blocks route up to M5 only, and the unit runs its M6 power straps
over them.

A block stands for every instance of its module, so a leaf with instances
of different parameters cannot be one block. That is why the enumerators
below the root of ``hl_kbest`` are a module of their own
(``hl_enum_child``), and why each column step of ``hl_qrd_core`` is a module
per step value (``hl_qrd_step0`` to ``hl_qrd_step3``, which differ by their
``STEP`` parameter), with the CORDIC
units instances of ``hl_qrd_core`` itself. The reduced build has two
steps, so ``hl_qrd_step2`` and ``hl_qrd_step3`` are not built.

The cells of the split units come from the reduced ``make synth`` with the
hierarchy kept, before the smaller ``hl_enum``, or from the syntheses of
the layout runs where the table says so.

.. list-table::
   :header-rows: 1
   :widths: 15 35 15 35

   * - unit
     - block
     - instances
     - cells
   * - ``hl_llr``
     - ``hl_llr_axis``
     - 2
     - 33,738 (layout run)
   * -
     - ``hl_llr_bias``
     - 1
     - 18,351 (layout run)
   * -
     - glue: the rest of ``hl_llr_tree``, ``hl_llr_pack``, delay lines
     -
     - 22,134 with its block instances (layout run before the current
       one, whose synthesis gives 21,914)
   * - ``hl_qrd_post`` (82,913)
     - ``hl_qrd_post_solve``
     - 1
     - 25,425
   * -
     - ``hl_qrd_post_smat``
     - 1
     - 14,037
   * -
     - ``hl_qrd_post_snr``
     - 1
     - 28,088
   * -
     - glue: input rounding, tone buffers, their register file
     -
     - 15,363
   * - ``hl_kbest`` (201,189)
     - ``hl_enum_child``
     - 2
     - 19,578 (layout run)
   * -
     - ``hl_kbest_const``
     - 1
     - 37,910 (layout run)
   * -
     - ``hl_enum_window`` of the root ``hl_enum``
     - 2
     - 3,366 (layout run)
   * -
     - ``hl_kbest_merge``
     - 1
     - 8,775 (layout run)
   * -
     - ``hl_kbest_resid``
     - 2
     - 4,843 (layout run)
   * -
     - glue: the rest of the root ``hl_enum`` and ``hl_kbest_level``, delay
       lines
     -
     - 39,502 and 13 register files
   * - ``hl_qrd_core`` (370,449)
     - ``hl_cordic_rot``
     - 16
     - 14,893
   * -
     - ``hl_cordic_vec``
     - 4
     - 12,883
   * -
     - ``hl_qrd_step0``
     - 1
     - 31,380 (layout run)
   * -
     - ``hl_qrd_step1``
     - 1
     - 26,214 (layout run)
   * -
     - glue: input norms, output assembly, delay lines
     -
     - 21,134 (layout run)

Layout results
--------------

``make pnr-report`` prints one row per partition and per block from the
reports of the last runs, and a line on its interface clock. A partition
or block whose report or report section is missing is listed as missing,
and the report fails. Instances after layout include buffers, tap and fill
cells. A hierarchical unit counts each block instance with the instances of
its block, and its slack and run time are the worst and the sum over the
unit and its blocks. Every run below is laid out with the interface clock of the current
SDC and a hold margin of 30 ps, and has every net routed, no router DRC
violation, and positive setup and hold slack at both corners. The run
times are those of the layout run alone, on 2 or 3 threads beside other
jobs. The measurement runs of ``make pnr-clock`` took 2 to 23 minutes and
under 1 GB each.

.. list-table::
   :header-rows: 1

   * - partition
     - instances
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - run time
     - layout
   * - ``hl_ctl``
     - 5,087
     - +489.7 ps
     - +80.2 ps
     - +938.6 ps
     - +53.6 ps
     - 0
     - 22 min
     - flat
   * - ``hl_csi``
     - 18,832
     - +349.5 ps
     - +33.3 ps
     - +875.9 ps
     - +30.6 ps
     - 0
     - 41 min
     - flat
   * - ``hl_out``
     - 21,252
     - +575.9 ps
     - +50.4 ps
     - +933.6 ps
     - +16.4 ps
     - 0
     - 21 min
     - flat
   * - ``hl_rot``
     - 65,216
     - +212.0 ps
     - +52.0 ps
     - +776.9 ps
     - +28.6 ps
     - 0
     - 33 min
     - flat
   * - ``hl_lin``
     - 90,900
     - +192.6 ps
     - +42.5 ps
     - +1,242.0 ps
     - +27.9 ps
     - 0
     - 53 min
     - flat
   * - ``hl_tbuf``
     - 55,374
     - +1,156.0 ps
     - +25.1 ps
     - +1,622.3 ps
     - +12.7 ps
     - 0
     - 41 min
     - flat
   * - ``hl_qrd_post``
     - 262,201
     - +406.1 ps
     - +9.4 ps
     - +1,357.8 ps
     - +24.6 ps
     - 0
     - 197 min
     - hierarchical: ``hl_qrd_post_solve`` (64,902), ``hl_qrd_post_smat``
       (36,748), ``hl_qrd_post_snr`` (71,735), glue 88,816
   * - ``hl_llr``
     - 335,249
     - +81.5 ps
     - +34.8 ps
     - +1,068.0 ps
     - +26.3 ps
     - 0
     - 151 min
     - hierarchical: 2 x ``hl_llr_axis`` (85,164), ``hl_llr_bias``
       (49,009), glue 115,912

Every row is of the current RTL. ``hl_rot`` was also laid out on the RTL
before the registered read side, whose admission timing is one cycle
shorter, with the figures of that RTL: 63,767 instances, WC setup +237.4 ps
and hold +46.5 ps, BC setup +803.9 ps and hold +30.8 ps, DRC 0, 48 minutes. The hold
repair after clock tree synthesis found few endpoints with the new launch:

.. list-table::
   :header-rows: 1

   * - partition
     - hold endpoints below 30 ps
     - worst hold slack before repair
     - hold buffers
   * - ``hl_ctl``
     - 0
     -
     - 0
   * - ``hl_csi``
     - 18
     - +26.8 ps
     - 18
   * - ``hl_out``
     - 260
     - -40.5 ps
     - 863
   * - ``hl_rot``
     - 492 (and 1 after global routing)
     - -12.4 ps
     - 678 (and 1)
   * - ``hl_lin``
     - 219 (and 21 after global routing)
     - -49.5 ps
     - 549 (and 21)
   * - ``hl_tbuf``
     - 1,112 (and 48 after global routing)
     - -142.6 ps
     - 4,744 (and 48)

With the fixed launch of the earlier SDC the repair of ``hl_rot`` stopped
at its limit after 4,683 buffers, and ``hl_tbuf`` needed 9,209. Most hold
endpoints of ``hl_tbuf`` are inside the unit, from the staged flops to the
write pins of its macros, whose clock pins sit up to 165 ps (WC) later in
the tree than the flops, and the new launch does not change them. With the
margin of 30 ps the routed partitions keep 12.7 to 53.6 ps of BC hold slack
on the extracted routing.

The interface clock line of the report compares the figures of the SDC
with the routed clock tree of each partition:

.. list-table::
   :header-rows: 1

   * - partition
     - clock tree after CTS, WC / BC
     - routed clock tree, WC / BC
     - hold launch behind the earliest pin, WC / BC
     - output capture behind the earliest pin, WC / BC
   * - ``hl_ctl``
     - 123.1-138.5 / 66.5-77.2 ps
     - 117.1-131.4 / 62.4-71.4 ps
     - 0.0 / 0.0 ps
     - -51.1 / +3.6 ps
   * - ``hl_csi``
     - 143.8-173.0 / 87.4-110.6 ps
     - 122.0-148.9 / 71.6-89.5 ps
     - 1.1 / 1.1 ps
     - -35.0 / +15.4 ps
   * - ``hl_out``
     - 171.0-225.7 / 105.8-162.6 ps
     - 142.8-184.2 / 85.1-115.7 ps
     - 10.9 / 6.0 ps
     - -37.8 / +19.9 ps
   * - ``hl_rot``
     - 202.4-294.3 / 133.0-215.4 ps
     - 160.8-204.6 / 99.3-137.1 ps
     - 3.9 / 3.4 ps
     - -28.8 / +32.7 ps
   * - ``hl_lin``
     - 303.4-354.9 / 206.2-265.6 ps
     - 224.7-272.5 / 147.0-183.1 ps
     - 17.7 / 2.8 ps
     - -18.7 / +59.0 ps
   * - ``hl_tbuf``
     - 259.6-494.2 / 184.3-399.3 ps
     - 180.5-345.1 / 118.5-270.5 ps
     - 0.0 / 0.0 ps
     - +3.5 / +65.5 ps

The routed trees are 5 to 36 % shorter than the placement estimate after
clock tree synthesis. The launch follows the reference pin, so it moves
with the tree, and the setup launch stays 2 to 75 ps behind the latest pin.
Two parts of the model are off on the routed layout:

* The reference pin is not always the earliest pin of the routed tree. The
  hold launch lies up to 17.7 ps (WC) and 6.0 ps (BC) behind the earliest
  pin, which is optimistic for hold at the registers clocked earliest. The
  30 ps margin of the repair is larger, but it is there for the extraction.
* The output capture is a fixed figure from the placement estimate, so on
  the routed tree it lies up to 65.5 ps behind the earliest pin at BC,
  which is optimistic for setup at BC, where every partition has more than
  800 ps of slack. At WC it lies up to 51.1 ps ahead of the earliest pin,
  except in ``hl_tbuf``, where it lies 3.5 ps behind.

The blocks of the hierarchical units are laid out alone
(``make pnr-block PNR_UNIT=<unit> PNR_BLOCK=<block>``), with the interface
clock of the current SDC and the hold margin of 30 ps. Every block below
has every net routed and no DRC violation. The run times and memory peaks
are those of the steps of the finished run, two threads each, beside two or
three other layout runs.

.. list-table::
   :header-rows: 1

   * - block
     - instances
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - run time
     - peak
   * - ``hl_qrd_post_smat``
     - 36,748
     - +423.5 ps
     - +81.5 ps
     - +1,362.9 ps
     - +44.1 ps
     - 0
     - 22 min
     - 4.5 GB
   * - ``hl_qrd_post_solve``
     - 64,902
     - +406.1 ps
     - +63.0 ps
     - +1,357.8 ps
     - +31.3 ps
     - 0
     - 39 min
     - 7.7 GB
   * - ``hl_qrd_post_snr``
     - 71,735
     - +1,359.5 ps
     - +65.2 ps
     - +1,796.2 ps
     - +31.0 ps
     - 0
     - 42 min
     - 8.4 GB
   * - ``hl_llr_axis``
     - 85,164
     - +735.7 ps
     - +34.8 ps
     - +1,514.4 ps
     - +31.9 ps
     - 0
     - 50 min
     - 9.8 GB
   * - ``hl_llr_bias``
     - 49,009
     - +502.6 ps
     - +45.7 ps
     - +1,405.5 ps
     - +29.7 ps
     - 0
     - 31 min
     - 5.8 GB
   * - ``hl_enum_window``
     - 10,212
     - +838.5 ps
     - +39.5 ps
     - +1,561.0 ps
     - +44.7 ps
     - 0
     - 8 min
     - 1.9 GB
   * - ``hl_kbest_resid``
     - 12,936
     - +743.5 ps
     - +31.8 ps
     - +1,518.3 ps
     - +36.8 ps
     - 0
     - 10 min
     - 3.5 GB
   * - ``hl_kbest_merge``
     - 25,070
     - +784.4 ps
     - +50.8 ps
     - +1,501.6 ps
     - +29.3 ps
     - 0
     - 18 min
     - 3.6 GB
   * - ``hl_enum_child``
     - 52,385
     - +1,434.9 ps
     - +38.7 ps
     - +2,140.3 ps
     - +30.8 ps
     - 0
     - 37 min
     - 6.3 GB
   * - ``hl_cordic_rot``
     - 39,006
     - +555.9 ps
     - +36.5 ps
     - +1,419.0 ps
     - +39.7 ps
     - 0
     - 24 min
     - 4.7 GB
   * - ``hl_cordic_vec``
     - 37,216
     - +204.9 ps
     - +95.9 ps
     - +816.9 ps
     - +46.2 ps
     - 0
     - 23 min
     - 4.6 GB

The interface clock line of the blocks, as in the table of the flat units
above:

.. list-table::
   :header-rows: 1

   * - block
     - clock tree after CTS, WC / BC
     - routed clock tree, WC / BC
     - hold launch behind the earliest pin, WC / BC
     - output capture behind the earliest pin, WC / BC
   * - ``hl_qrd_post_smat`` (block)
     - 120.1-143.5 / 72.9-91.2 ps
     - 103.9-123.5 / 61.2-73.9 ps
     - 5.1 / 2.7 ps
     - -31.9 / +10.8 ps
   * - ``hl_qrd_post_solve`` (block)
     - 210.9-262.9 / 137.1-179.9 ps
     - 160.0-196.7 / 97.0-124.7 ps
     - 0.9 / 0.3 ps
     - -23.0 / +40.0 ps
   * - ``hl_qrd_post_snr`` (block)
     - 213.4-262.1 / 141.2-179.1 ps
     - 160.4-194.3 / 98.5-122.8 ps
     - 1.7 / 1.8 ps
     - -19.4 / +42.5 ps
   * - ``hl_llr_axis`` (block)
     - 241.2-287.4 / 162.6-202.9 ps
     - 169.7-202.2 / 106.0-130.1 ps
     - 0.6 / 0.7 ps
     - -7.7 / +56.0 ps
   * - ``hl_llr_bias`` (block)
     - 192.1-228.1 / 121.0-152.0 ps
     - 149.4-171.4 / 89.7-104.2 ps
     - 7.3 / 3.3 ps
     - -28.4 / +31.3 ps
   * - ``hl_enum_window`` (block)
     - 137.7-166.7 / 73.0-96.1 ps
     - 129.0-149.6 / 68.5-80.9 ps
     - 0.1 / 0.1 ps
     - -57.0 / +3.5 ps
   * - ``hl_kbest_resid`` (block)
     - 126.1-162.5 / 78.9-107.5 ps
     - 108.2-132.4 / 59.2-77.1 ps
     - 0.1 / 0.0 ps
     - -30.2 / +18.8 ps
   * - ``hl_kbest_merge`` (block)
     - 147.7-179.2 / 93.0-120.4 ps
     - 123.0-152.6 / 72.8-96.8 ps
     - 0.8 / 1.0 ps
     - -30.0 / +20.2 ps
   * - ``hl_enum_child`` (block)
     - 198.6-232.7 / 129.1-155.5 ps
     - 159.0-180.9 / 96.6-113.7 ps
     - 0.2 / 0.2 ps
     - -30.0 / +32.4 ps
   * - ``hl_cordic_rot`` (block)
     - 163.2-210.0 / 105.2-143.9 ps
     - 126.3-157.1 / 76.3-98.9 ps
     - 0.2 / 0.4 ps
     - -21.3 / +28.7 ps
   * - ``hl_cordic_vec`` (block)
     - 159.3-190.9 / 103.5-130.6 ps
     - 120.0-139.4 / 72.7-87.4 ps
     - 2.3 / 2.1 ps
     - -17.0 / +30.3 ps

Unit notes
----------

``hl_rot``
~~~~~~~~~~

We laid out ``hl_rot`` twice with the fixed launch of the earlier SDC. The
first run, on the
RTL before the prefix-tree wait compare of ``hl_rot_admit``, routed with DRC
0 and missed WC setup by 19.0 ps (66,725 instances, WC hold +36.4 ps, BC
setup +500.5 ps, BC hold +19.5 ps, 92 min). The failing path was the ripple
chain of the compare from ``swap_wait_i`` to ``swap_o`` and five other
admission outputs, timed with the budgets of the SDC at both ends. The
second run, with the tree compare, routed clean.

With the interface clock of the current SDC the hold repair inserted 1,085
buffers on the RTL before the registered read side and 678 on the current
RTL (the row of the table), where the repair against the fixed launch had
stopped at the default limit of 20 % after 4,683.

``hl_lin``
~~~~~~~~~~

With the earlier SDC and a hold margin of 10 ps, ``hl_lin`` missed BC hold
by 0.6 ps at one endpoint, a data pin of a register file in
``hl_lin_rdelay``, on the extracted routing, and took 164 minutes. With the
interface clock and a margin of 30 ps it keeps +27.9 ps of BC hold, and its
worst hold endpoint before repair is again a register-file write address
(``u_bsub.u_level1_rdelay``, -49.5 ps). Its reference pin is the earliest at
BC after clock tree synthesis and 9.1 ps behind the earliest at WC, the
nearest of any pin.

``hl_tbuf``
~~~~~~~~~~~

The two runs of ``hl_tbuf`` before the current one stopped in clock tree
synthesis. The unit now has three layout settings of its own. To find them
we ran clock tree synthesis by hand in
OpenROAD on the placed design of ``make pnr PARTS=hl_tbuf``, with the options
of the other units, and read the tree at BC on the placement estimate. The
pin placer had put ``clk`` near a corner of the die, about 170 um of wire
from the roots of the macro and register trees at the centre of the core,
and that wire alone took 126 ps. The flops sat 298 to 332 ps and the macro
clock pins 269 to 476 ps into the tree, and hold failed on every path class
that ends at a flop or a macro:

.. list-table::
   :header-rows: 1

   * - path
     - failing endpoints
     - worst hold slack
   * - input port to flop
     - 1,140
     - -222 ps
   * - input port to macro read pins
     - 302
     - -239 ps
   * - staged flop to macro write pins
     - 790
     - -138 ps
   * - flop to flop
     - 0
     -

The settings are:

* ``syn/io_clk_left.tcl`` fixes ``clk`` at the middle of the left edge. On
  the same placement this brings the flops to 213 to 248 ps and the macros
  to 184 to 390 ps, and 713, 227 and 764 endpoints of the three classes
  fail by up to 135, 150 and 134 ps. Placed again with the fixed pin, the
  unit has its flops at 197 to 262 ps and its macros at 183 to 386 ps after
  clock tree synthesis, and 1,965 endpoints fail hold.
* A repair buffer limit of 100 %. The hold repair after clock tree
  synthesis inserted 9,024 buffers and met hold with its 10 ps margin.
  After global routing it repaired 101 more endpoints with 185 buffers.
* A legalizer window of 60 um in both timing steps
  (``HL_DPL_MAX_DISPLACEMENT_hl_tbuf``, since widened to 150 um). Clock tree synthesis placed two
  leaf buffers inside macro rows, up to 35 um from a free site, and the
  default window stopped the run with DPL-0036.

The clock tree options we tried on the placed design did not shorten the
trees. One tree for macros and flops (``-no_insertion_delay``) put flops at
up to 412 ps. Smaller macro clusters lowered the earliest macro pin but not
the latest, larger register clusters gained about 10 ps, and
``-delay_buffer_derate 0`` changed nothing, because the balancer had
inserted a single delay buffer. The register tree has five levels of
BUFx24 over a sink region of 120 um, at about 30 ps each, and a macro leaf
drives four clock pins of 25 fF up to 84 um apart. A run that left hold to
the repair after global routing (``SKIP_CTS_REPAIR_TIMING``) ended that
repair at -74.6 ps of BC hold slack (RSZ-0064), and we stopped it.

With these settings and the earlier SDC the unit routed every net with no
DRC violation and met setup at both corners and hold at WC. It missed BC
hold by 15.6 ps (hold TNS -25.0 ps) from the staged flops to the macro write
pins (``wr_r_reg[295]`` to ``wd_in[23]`` of a bank 0 record macro) on the
extracted routing. Of its 58,590 instances, 37,610 were fill cells and 9,209
hold buffers. On the routed layout (``report_clock_latency``, one corner
loaded at a time) its flops sat 155 to 202 ps and its macro clock pins 129
to 255 ps into the tree at BC, and 250 to 311 ps and 197 to 326 ps at WC.

The row of the table is of the RTL with the registered read side, the
interface clock and the hold margin of 30 ps. Its reference pin is the
clock pin of a record macro. The first run stopped in clock tree synthesis
after the hold repair: 132 of its 4,744 buffers, on the staged write data
of the macros, found no site within the 60 um window of the legalizer
(DPL-0036). The second run, with a window of 150 um, routed clean and keeps
+12.7 ps of BC hold, again from a staged flop (``wr_r_reg[167]``) to a
record macro.

``hl_qrd_post``
~~~~~~~~~~~~~~~

The three blocks are laid out clean under the current SDC (see
`Layout results`_), and their routed clock trees are 104 to 197 ps deep at
WC and 61 to 125 ps at BC.

The unit runs at 60 % utilization with ``clk`` at the middle of the left
edge. Its first clock measurement (``make pnr-clock PNR_UNIT=hl_qrd_post``)
found the six clock pins of the three register files 884 to 990 ps into the
tree (BC to WC), against 311 to 612 ps for the glue flops. Clock tree
synthesis had left them on one unbuffered net of about 150 um from a branch
buffer of the macro tree, with 1.8 ns of slew at BC, because the long-wire
repair inside ``clock_tree_synthesis`` takes its length limit from the slow
corner. With the clock nets repaired again to 80 um right after the tree is
built (``HL_CLOCK_MAX_WIRE_hl_qrd_post``, in ``syn/repair_limit.tcl``) the
unit's clock pins, with the registers behind the block clock pins, sit at
243.5 to 395.5 ps (BC) and 365.2 to 604.2 ps (WC). No glue pin lies within
67 ps of the earliest, so the reference pin is the clock pin of
``hl_qrd_post_smat`` with an offset of 61 ps, which puts the hold launch
0.2 ps (BC) and 42.9 ps (WC) ahead of the earliest register.

In the layout run the hold repair after clock tree synthesis found 1,409
endpoints and inserted 2,634 buffers, and after global routing 6 endpoints
and 6 buffers, with no setup violation and no congestion. The unit routed
clean: its glue of 88,819 instances has WC setup +794.4 ps and hold
+9.4 ps, and BC setup +1,527.0 ps and hold +24.6 ps, with no DRC violation.
Its detailed routing took 81 minutes, of which about 27 were held back for
memory beside the ``hl_llr`` unit, and peaked at 11.1 GB. On the routed
tree (198.2 to 329.4 ps at BC, 311.2 to 567.1 ps at WC) the hold launch
lies 0.2 ps (BC) and 42.9 ps (WC) ahead of the earliest register, and the
setup launch 20.7 ps ahead of the latest at WC, which is optimistic for
setup at the unit inputs by that much against a WC setup slack of
+794.4 ps. The output capture lies 44.8 ps behind the earliest pin at BC.

The two runs below were made under the earlier SDC, at 45 %.

``make pnr PARTS=hl_qrd_post`` did not finish in those two attempts. At 45 %
utilization the die is 258 um wide and its standard cells fill 6 % of the
core. The pin placer put ``clk`` near a corner, 163 ps of wire at BC from
the root of the tree. After clock tree synthesis the glue flops sit 291 to
526 ps into the tree at BC and the block clock pins 338 to 420 ps. The
clock pins of the three register files sit at up to 526 ps, 238 ps of it on
one unbuffered net from a branch buffer to the six pins. Against the 95 ps
hold launch of the SDC, 1,693 endpoints failed hold before repair:

.. list-table::
   :header-rows: 1

   * - path
     - endpoints at BC
     - worst BC hold
     - worst WC hold
   * - input port to glue flop
     - 1,456
     - -207.5 ps
     - -313.5 ps
   * - input port to register-file write data, through the input rounding
     - 185
     - -454.7 ps
     - -545.5 ps
   * - ``rst_n`` and ``in_valid_i`` to the blocks
     - 6
     - -244.3 ps
     - -323.7 ps
   * - glue flop to register-file read enable
     - 11
     - -140.8 ps
     - -28.3 ps
   * - glue flop to block
     - 16
     - -9.8 ps
     - met
   * - block to glue flop
     - 0
     -
     -

The first run stopped at the repair limit (RSZ-0060) after 4,241 hold
buffers, with -397.8 ps left at the register-file data pins. The second
run, with a limit of 100 % (``HL_MAX_BUFFER_PERCENT_hl_qrd_post``), met hold
after clock tree synthesis with 10,106 buffers, 6,588 of them around the
register files in one corner of the die, and global routing failed there
with congestion (GRT-0116, overflow 3,884). Outside the flow, on the placed
design, the clock pin at the middle of the left edge moved every sink about
60 ps earlier, and the repair with the 100 % limit still left global
routing congested in the same corner.

``hl_kbest``
~~~~~~~~~~~~

Under the interface clock of the current SDC, ``hl_enum_window``,
``hl_kbest_resid``, ``hl_kbest_merge`` and ``hl_enum_child`` are laid out
clean (see `Layout results`_). ``hl_kbest_const`` reads most inputs of
``hl_kbest`` straight from the ports. Under the earlier SDC its hold repair
inserted 4,128 buffers. Under the current one the repair after clock tree
synthesis found 109 hold endpoints and inserted 138 buffers, and the run
reached detailed routing after 13 minutes. We stopped that detailed routing
for memory, beside the routing of the ``hl_llr`` unit at 14 GB, so the
block has no layout under the current SDC yet, and neither has the unit.

The runs below were made under the earlier SDC, with a hold launch fixed at
95 ps.

``make pnr PARTS=hl_kbest`` has not finished in two attempts. Both runs
stopped in clock tree synthesis at the buffer limit of the hold repair
(RSZ-0060). In the first run ``clk`` sat in a corner of the 339 um die, and
its wire to the tree root took 277 ps at BC on the placement estimate, of
605 ps at the clock pin of ``hl_kbest_const``. Its inputs failed hold at 750
endpoints by up to 497 ps (BC), and the repair stopped after 9,685 buffers
at -299 ps. With ``clk`` at the middle of the left edge
(``HL_IO_CONSTRAINTS_hl_kbest``) that wire takes 117 ps, but the tree below
it still has 8 to 9 levels, with the glue flops 356 to 532 ps and the block
clock pins 380 to 559 ps deep at BC. Against the 95 ps hold launch of the
SDC, 748 input endpoints failed before repair:

.. list-table::
   :header-rows: 1

   * - path
     - endpoints at BC
     - worst BC hold
     - worst WC hold
   * - input port to ``hl_kbest_const``
     - 491
     - -319 ps
     - -406 ps
   * - input port to register-file write data
     - 110
     - -415 ps
     - -553 ps
   * - input port to glue flop
     - 147
     - -367 ps
     - -534 ps
   * - glue flop to register file
     - 243
     - -78 ps
     - not read

The repair went from -553 ps to -256 ps with 9,915 buffers (hold TNS from
-239 ns to -66 ns). At about 27 ps per buffer the rest would need about
2,400 more, a limit of 25 to 30 %, which has not been run.

``hl_qrd_core``
~~~~~~~~~~~~~~~

``hl_cordic_rot`` and ``hl_cordic_vec`` are laid out clean. The step blocks
register about 2,100 input bits each straight off their ports (2,231 loaded
input bits in ``hl_qrd_step0``), behind a clock tree of 269 to 340 ps at WC
and 177 to 234 ps at BC (``hl_qrd_step0`` after global routing) that clock
tree synthesis balanced against their three register files. Against the
95 ps hold launch of the SDC, the repair after clock tree synthesis found
2,117 hold endpoints in ``hl_qrd_step0`` (worst -317 ps, TNS -280 ns) and
2,085 in ``hl_qrd_step1`` (worst -265 ps, TNS -295 ns).

At the default buffer limit of 20 % the repair of ``hl_qrd_step0`` stopped
(RSZ-0060) at 6,729 buffers with -159 ps left. At 35 %
(``HL_MAX_BUFFER_PERCENT_hl_qrd_step0``) it met hold with 9,784 buffers,
and global routing then stopped on a router fault in its incremental
routing after the hold repair (GRT-0183, a heap underflow in 3D maze
routing, of which the OpenROAD project has open reports). That repair had
put a buffer on the read address of a register file (17 endpoints, worst
-15.2 ps). With the repairs after global routing skipped for this block
(``HL_SKIP_INCREMENTAL_REPAIR_hl_qrd_step0``) global routing passed. Its
detailed routing was stopped once at 12.3 GB beside other runs and then ran
alone to no violation in 31 minutes.

The routed ``hl_qrd_step0`` has 99,680 instances, every net routed, WC setup
+186.9 ps and hold +69.8 ps, and BC setup +544.1 ps and hold -8.3 ps (TNS
-27.7 ps). The BC hold misses are at the read address pins of a register
file, the endpoints whose repair after global routing was skipped. Its
final report stopped on the power grid (PSM-0069). The block grid of
``syn/block.mk`` ends at M5 and has no connection to the M4 power pins of
the three register files inside the block, which is the first block with
macros of its own. We read these figures with ``syn/sta.tcl`` on the final
database, and the block has no abstract.

Blocks now get their grid from ``syn/pdn_block.tcl``, which connects the M4
power pins of the macros to the M5 straps. ``make pnr-pdn PNR_UNIT=hl_qrd_core
PNR_BLOCK=hl_qrd_step0`` builds the floorplan and grid of the block and runs
``check_power_grid`` on ``VDD`` and ``VSS`` over its three register files
and 1,980 tap cells, with the standard cells, which are not placed yet,
left out. Both nets pass (PSM-0040). The block has not been laid out again.

``hl_qrd_step1`` stopped at the 35 % limit with 9,930 buffers and -100 ps
left. The unit over its blocks has not run. Its 22 blocks have footprints of
147,290 um2 against 4,205 um2 of glue cells, which gives a die of about
500 um at the 60 % utilization set for it.

``hl_llr``
~~~~~~~~~~

Both blocks are laid out clean under the current SDC (see
`Layout results`_). ``make pnr-clock PNR_UNIT=hl_llr`` measured the unit at
60 % utilization with the flow's default balance, where the glue flops sit
at 367.8 to 584.0 ps (BC) and 523.8 to 774.8 ps (WC) and the registers
behind the block clock pins within that range. Its first clock tree
synthesis did not finish the H-tree of the 11 macro clock pins in
15 minutes, and the unit now clusters them by two within 50 um
(``HL_CTS_ARGS_hl_llr``). The reference pin is a glue flop
(``on_q_reg[5]``), the earliest pin at both corners.

In the layout run the hold repair after clock tree synthesis found 819
endpoints and inserted 3,016 buffers, and after global routing 79 endpoints
and 201 buffers, with no setup violation. The unit routed clean, see the
table below. Its detailed routing took 54 minutes and peaked at 14.9 GB,
beside two other runs, and we held the detailed routing of the
``hl_qrd_post`` unit back until it had finished.

.. list-table::
   :header-rows: 1

   * - run
     - instances
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - run time
     - peak
   * - ``hl_llr`` glue
     - 115,915
     - +81.5 ps
     - +46.8 ps
     - +1,068.0 ps
     - +26.3 ps
     - 0
     - 69 min
     - 14.9 GB

The routed tree of the glue is much shorter than the estimate after clock
tree synthesis, 270.5 to 495.0 ps at WC and 195.7 to 353.7 ps at BC against
523.8 to 774.8 ps and 367.8 to 584.0 ps. The reference pin follows it, but
it is no longer the earliest pin: the hold launch lies 67.3 ps (WC) and
18.7 ps (BC) behind the earliest pin, and the fixed output capture
96.5 ps (WC) and 171.3 ps (BC) behind it. Both are optimistic, the first
for hold at the unit inputs and the second for setup at its outputs.

Two earlier runs of the unit, under the earlier SDC and against block
models written after clock tree synthesis, stopped in clock tree synthesis.
At 45 % utilization the glue registers were balanced against the trees
inside the blocks, behind 180 ps of wire from the clock pin, so hold at the
unit inputs started at -779 ps and the repair buffers could not be placed
(DPL-0036). At 60 % with the tree balanced to the block clock pins only
(``-no_insertion_delay``), hold started at -717 ps and the repair stopped at
its buffer limit at -587 ps (RSZ-0060).

Hold at unit and block ports
----------------------------

The earlier runs of the hierarchical units and their blocks described in
`Unit notes`_ were timed with the earlier SDC, whose inputs launched at
45 + 50 ps for hold, while the registers behind their ports sat 177 to
747 ps into their own clock trees. Those units balanced their glue to the
clock pins of their blocks, whose own trees are 113 to 300 ps deep at WC,
and a block registers its inputs behind a tree of its own. The hold repair
at the ports then needed thousands of buffers:

* in ``hl_llr`` it stopped at the limit or could not be placed, in both
  runs,
* in ``hl_qrd_post`` it congested global routing, because its inputs reach
  three register files through the input rounding, with about 450 ps of
  hold delay per data pin at BC,
* in the ``hl_qrd_core`` step blocks it took 9,784 to 9,930 buffers for
  about 2,100 input bits each,
* in ``hl_kbest`` it stopped at the limit with -256 ps left and the clock
  pin at the middle of an edge.

The SDC now launches the inputs of every partition at its own clock tree
(see `Constraints`_), and a unit with blocks balances its glue to the trees
inside the blocks again. With both, the hold repair after clock tree
synthesis of ``hl_qrd_post`` and ``hl_llr`` inserted 2,634 and 3,016
buffers, and that of ``hl_kbest_const`` 138 where it had inserted 4,128
(see `Unit notes`_).

Block models
------------

A block model is written per corner, in a run that loads only that corner,
with its library named ``<block>_<corner>``. With both corners loaded, the
BC model of ``hl_llr_bias`` took its clock-to-output delays from the WC
tree (362 ps instead of 213 ps on ``cm_o[0]``), which hides hold violations
of the unit at BC. The flow also names a ``<block>_typ.lib``, which is a
copy of the WC model.

The models leave out the paths inside a block, the input and clock slew
(setup and hold at a block input are scalars), slew and load limits at the
block pins, crosstalk and any variation of the block tree beyond its
corner. The block abstract blocks M1 to M5 over the whole block.

Flow settings
-------------

Most settings are those of the flow with the ASAP7 platform. The ones we
changed for every run are:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - setting
     - value
     - reason
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - The generic ABC pass of yosys ran scorr and fraig on the whole flat
       netlist and did not finish on the wide datapath units. The ABC
       mapping to the cell library still runs.
   * - ``ADDER_MAP_FILE``
     - empty
     - Full-adder extraction took half the synthesis time of the datapath
       units and mapped to the weak HAxp5 and FAx1 cells.
   * - ``CORE_UTILIZATION``
     - 45 % (35 % for a block)
     - The figure counts the macro area too, and the core is square. A
       block has four routing layers instead of six.
   * - ``HOLD_SLACK_MARGIN``
     - 30 ps
     - The flow repairs hold on estimated parasitics and not after detailed
       routing. With a margin of 10 ps the extracted routing of ``hl_lin``
       and ``hl_tbuf`` came out 10.6 and 25.6 ps below that margin at BC.
   * - ``CTS_ARGS`` of a unit with blocks
     - the flow's default
     - The glue registers are balanced to the clock trees inside the blocks,
       where the block input registers sit. Two runs of ``hl_llr`` with
       ``-no_insertion_delay`` and the fixed launch of the earlier SDC both
       stopped in the hold repair. ``hl_llr`` and ``hl_qrd_post`` run with
       the default balance now, ``hl_llr`` with smaller macro clusters.
   * - ``PDN_TCL`` of a block
     - ``syn/pdn_block.tcl``
     - The grid of the platform's ``BLOCK_grid_strategy.tcl`` (M1 and M2
       rails, M5 straps, M4 and M5 ring) with the M4 power pins of the
       register files and RAMs inside a block connected to the M5 straps.
       The platform grid left them open (PSM-0069 on ``hl_qrd_step0``).

The settings of single units, as ``HL_<setting>_<unit>`` in
``syn/config.mk``, are:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - unit
     - setting
     - reason
   * - ``hl_out``
     - utilization 35 %
     - Its four 8.36 x 28 um register files are 49.4 um in a row with their
       halos and do not fit the 48.7 um core at 45 % (MPL-0004).
   * - ``hl_out``
     - repair buffer limit 80 %
     - The unit writes ``llr_data_i`` and ``llr_ctx_i`` into its register
       files (228 hold endpoints, 50 ps hold time behind about 130 ps of
       insertion delay), which needed 1,037 hold buffers where the default
       limit of 20 % stopped at 433. A later run with its register stage
       and the default limit stopped in clock tree synthesis after 657 hold
       buffers, with 23 ps of hold still missing from the staged flops to
       the register-file data pins, whose clock pins sit later in the tree
       than the flops.
   * - ``hl_rot``
     - utilization 30 %
     - 3,460 pins against 3,412 pin positions on the 334 um die edge at
       45 % (PPL-0024). At 30 % the edge has about 4,100.
   * - ``hl_rot``
     - repair buffer limit 35 %
     - About 750 input bits are registered behind about 280 ps (WC) and
       200 ps (BC) of insertion delay. The default limit stopped the repair
       at 4,683 buffers with 19.5 ns of its 110.6 ns hold TNS left.
   * - ``hl_tbuf``
     - clock pin left, limit 100 %, legalizer window 150 um
     - See `hl_tbuf`_. The unit registers its write ports in 588 flops that
       each feed a macro of both banks.
   * - ``hl_llr``
     - utilization 60 %
     - At 45 % its glue was spread thin and its register tree ran 440 ps
       deep behind 180 ps of wire from the clock pin.
   * - ``hl_llr``
     - macro clock clusters of at most 2 pins within 50 um
       (``HL_CTS_ARGS_hl_llr``)
     - With the automatic clustering (groups of 4 within 224 um) clock tree
       synthesis did not finish the H-tree of its 11 macro clock pins in
       15 minutes. The OpenROAD project has since fixed a bisection without
       end in that H-tree. With the smaller clusters the tree took seconds
       on the same placement.
   * - ``hl_qrd_post``
     - utilization 60 %, clock pin left
     - At 45 % the die was 258 um wide with its cells covering 6 % of the
       core, and the pin placer put ``clk`` near a corner.
   * - ``hl_qrd_post``
     - clock nets repaired again to 80 um (``HL_CLOCK_MAX_WIRE_hl_qrd_post``)
     - Clock tree synthesis left the six clock pins of the register files
       on one unbuffered net of about 150 um, see `hl_qrd_post`_.
   * - ``hl_qrd_post``
     - repair buffer limit 100 %
     - Set for the runs under the earlier SDC, see `hl_qrd_post`_. It is a
       ceiling only.
   * - ``hl_kbest``
     - clock pin left
     - See `hl_kbest`_.
   * - ``hl_qrd_core``
     - utilization 60 %
     - Following ``hl_llr``. The unit has not been laid out.
   * - ``hl_qrd_step0``, ``hl_qrd_step1``
     - repair buffer limit 35 %
     - See `hl_qrd_core`_.
   * - ``hl_qrd_step0``
     - skip the repairs after global routing
     - Around the router fault GRT-0183, see `hl_qrd_core`_.

``syn/repair_limit.tcl`` passes the limit of a unit to both timing repairs,
after clock tree synthesis and after global routing. ``repair_timing``
accepts at most 100 %.

Gate-level checks
-----------------

``make gls`` runs the joined netlist of ``make synth SYN_SIZE=reduced``
under Icarus Verilog with zero-delay cell models, so it checks function and
reset and not timing, and not the full-size or the layout netlists. Its
steps, results and limits are in ``doc/verification.rst``, section
"Gate-level checks".
