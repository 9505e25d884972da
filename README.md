# halite-mimo

halite-mimo is a soft-output MIMO detector for the receive path of a Wi-Fi
client modem. It sits between the channel estimator and the LDPC decoder and
detects up to four spatial streams per OFDM tone from up to four receive
chains, BPSK to 4096-QAM, with one received vector accepted every two cycles
and a constant latency per detector class. The RTL is Verilog-2005 for one
320 MHz clock on ASAP7.

```
 s_csi -> hl_csi -> hl_qrd -> hl_tbuf (bank 0 | bank 1)
                                  |  Q^H, R, per-tone values
 s_rx  -> hl_rot (admission, y' = Q^H y) -> hl_lin (MMSE, MMSE-SIC, yt signs)
                                  |                 |
                                  +----> hl_kbest (hl_enum per parent, merge)
                                                    |
                                            hl_llr -> hl_out -> m_llr
 s_apb -> hl_ctl (pending and active mode, status, irq)
```

## Features

- `s_csi` channel ingest, one H column per 128-bit beat, with block floating
  point per tone and the noise variance as a 16-bit float sideband.
- Sorted QR of the MMSE-extended matrix [H; sigma I] by pipelined CORDIC
  Givens rotations, one tone every four cycles, with a back end that stores
  1/r_ii, the normalized R, 1/sigma^2 and the per-stream SINR and unbias
  factors so that the receive path needs no divider. Q^H, the diagonal
  of R, 1/r_ii, the normalized R and the off-diagonal R never saturate for
  channels with condition numbers up to 1,000. The SINR field caps at about
  42 dB.
- Two channel banks of 2,048 tones in single-port SRAM macros, swapped by set
  id at symbol boundaries, with a written map per bank.
- `s_rx` admission with credits, per-class outstanding limits and the bank
  rules, and y' = Q^H y with eight complex multipliers of three real
  products each.
- MMSE and MMSE-SIC detection for one to four streams and mixed modulations
  from BPSK to 4096-QAM, with max-log LLRs scaled by SINR, rounded and clipped
  to 8 bits.
- K-best list detection with K of 4, 8, 12 or 16 (up to the `K_MAX`
  parameter) on the MMSE-extended R, for one to four streams and mixed
  modulations. Each parent's children come from sign decisions on the
  multilevel quadrant partition and a ranked neighbourhood of the sliced
  point, never from every point's distance. The root keeps its K nearest
  children, every later level four per parent, and a pipelined bitonic merge
  keeps the K smallest metrics. Optional MMSE-guided preselection at the root
  keeps three of its four quadrants. List max-log LLRs after removal of the
  sigma^2 |x|^2 bias, with the clip value for a bit without counter-hypothesis.
- `m_llr` with 48 LLRs per 384-bit beat from a 64-entry buffer sized to the
  credits, so a stalled decoder stops `s_rx` and never stretches latency.
- APB4 registers with a shadowed mode set applied at packet boundaries, sticky
  status, saturation and error counters and one interrupt. The C header is
  `sw/hl_mimo_regs.h`.
- Parameters `MAX_STREAMS` (2 to 4), `MAX_RX`, `K_MAX` and `BANK_TONES` size
  every datapath unit with the same latencies. A channel set larger than the
  build sets `CSI_GEOM` and its vectors leave as error vectors. The full size
  and the reduced layout build (two streams, two receive chains, `K_MAX` 4,
  256-tone banks) are both linted, elaborated and tested at the top level.

The interface, the register map and the arithmetic to the bit are in
`doc/interface.rst`. `doc/architecture.rst` describes the units and
`doc/design_review.rst` the design review.

## Running the checks

```
make lint test elab
```

`make test` builds every unit testbench and the top-level testbench with
Verilator 5.052 from random initial state with assertions on, runs the test
list `dv/tests.txt`, prints every measured figure and ends with a
`N passed, N failed` line. `.ci/run` installs what is missing, starts
`make formal` and, at the lowest CPU priority, `make lint` and `make elab`
in the background, and runs `make test COVERAGE=1 PRUNE=1`, `make coverage`
and `make mutants COVERAGE=1`. It prints the combined count. With
`COVERAGE=1` the measured tests run once, on coverage builds, and
`make coverage` reports the data of that run. `PRUNE=1` keeps only the
simulator of each build and deletes it once its tests have run, to keep the
disk use of a full run small. Unit testbenches compile their C++ at `-O0`,
where most of the code is testbench tasks that Verilator has inlined at
every call, and the top-level builds at `-O1`. `.ci/run` prints its own wall
time.

Clean runs of `.ci/run` on fresh clones with an empty HOME, each pinned to
its cores with `taskset` on an 8-core machine shared with layout and test
jobs:

| tree | cores | wall time | result |
|---|---|---|---|
| before the unit builds at `-O0`, the register stage and the new proofs and tests | 2 | 105 min 29 s | 112 passed, 0 failed |
| with the unit builds at `-O0` and the register stage, before the unbounded merge proof and the new top-level tests | 2 (beside the run below on the other 6 for 47 min) | 100 min 55 s | 112 passed, 0 failed |
| before the smaller enumerator, the tree compare of `hl_rot_admit` and the edge tests | 6 (beside the run above on the other 2) | 47 min 43 s | 116 passed, 0 failed |
| this tree but for the mutant rows of the new compare | 7, beside layout and gate-level runs | 23 min 26 s | 119 passed, 1 failed (two mutant rows whose lines the compare had moved) |
| before the `hl_qrd_core` partition and the SINR and divider checks | 8, with no other job | 19 min 45 s | 120 passed, 0 failed |
| this tree, but for the last layout notes of the README and `syn/config.mk` | 8, beside a three-minute timing run at its start | 18 min 54 s | 123 passed, 0 failed |

The six-core run used 220 minutes of CPU time, so a two-core machine needs
about 110 minutes for it, against the aim of half an hour and the limit of
two hours, see the known issues. The later runs had the machine more to
themselves; no two-core run was made of the later trees.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size, 256-tone and reduced builds |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net, or a divide, modulo or power cell with an operand that is not constant |
| `make test` | unit and top-level tests, measured figures |
| `make formal` | SymbiYosys proofs of admission, bank ownership, output order and registers |
| `make mutants` | the planted test bugs of `dv/mutants.tsv`, each applied to a copy of the tree |
| `make coverage` | line, branch and cover-point coverage of `rtl/` from the data of the last `make test COVERAGE=1` |
| `make synth-unit UNIT=<module>` | one unit through synthesis and timing on ASAP7 |
| `make synth`, `make synth SYN_SIZE=reduced`, `make pnr` | the design at full or reduced size, and the layout partitions, see below |
| `make synth-join` | the top level timed against the timing models of the unit runs of `make synth` |
| `make pnr-block PNR_UNIT=<unit> PNR_BLOCK=<leaf>` | one block of a hierarchical unit through layout and its abstract |
| `make study` | float study of the K-best search, `doc/kbest_study.rst` |
| `make gls` | the reduced netlist of `make synth SYN_SIZE=reduced` with the cell and macro models under Icarus Verilog: a top-level test replayed from the RTL run and a start from X, `doc/verification.rst` |

`make synth`, `make synth-unit`, `make pnr` and `make gls` need the OpenROAD
flow scripts with `FLOW_HOME` set and are not part of CI.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| latency, MMSE and MMSE-SIC | at most 48 cycles, constant | 44 cycles over 100,000 vectors, no variation | `make test` (`top_latency`) |
| latency, K-best, 4x4 4096-QAM, K = 16 | at most 128 cycles, constant | 127 cycles over 100,000 vectors, no variation | `make test` (`top_latency_tree`) |
| throughput, linear and tree modes | one vector every two cycles | 0.5000 vectors per cycle in both classes and across a linear-to-tree change | `make test` (`top_latency`, `top_latency_tree`, `top_throughput_tree`) |
| BER of K-best at K = 16 over exhaustive max-log, preselection off | at most 1.3 | 4x4 16-QAM 1.023 at 1e-2 and 1.025 at 1e-3, 3x3 64-QAM 1.095 at 1e-2 and 1.051 at 1e-3 | `make test` (`top_ber_*`) |
| the same, preselection on | at most 1.3 | 1.062, 1.050, 1.095 and 1.074 | `make test` (`top_ber_*`) |
| QR element error | at most 2^-12 up to condition number 1,000 | 3.3e-5, and 2.9e-5 on directed worst couplings at condition 1,000; missed with a pivot of 40 to 60 LSB, 1.65e-3 in the sigma rows at condition 943 | `make test` (`unit_qrd`, `unit_qrd_rank`) |
| record fields at condition numbers 100, 300, 1,000 | none saturated | none saturated, largest rtil 500.0 of 1,024 | `make test` (`unit_qrd`, `unit_qrd_small`) |
| latency and throughput of the reduced build | as at full size | 44 and 127 cycles, 0.5 vectors per cycle | `make test` (`top_latency_small`, `top_latency_tree_small`) |
| QR rate | one tone every four cycles | 4.00 cycles per tone | `make test` (`unit_qrd`) |
| line and branch coverage of `rtl/` | 90 % | 92.9 % and 91.9 %, every cover point hit | `make coverage` |
| planted faults | every one caught or proved equivalent | 31 of 33 caught, 2 equivalent and waived | `make mutants` |
| LLR scale of 4096-QAM above the SINR cap | none in the specification (reported) | MMSE at min(1, 16,384/SINR) of float max-log, 0.652 at 44 dB, 0.259 at 48 dB and 0.017 at 60 dB; K-best 0.999 to 1.000 up to 44 dB, then by the isig2 cap, 0.826 at 48 dB and 0.054 at 60 dB, on unitary 4x4 channels | `make test` (`top_sinr_cap`) |
| divide and modulo cells in the receive path | none | none in 731 (full size) and 192 (reduced) module instances of `hl_rot`, `hl_lin`, `hl_kbest`, `hl_llr`, `hl_out` after elaboration | `make test` (`unit_rx_divider`) |
| reduced netlist in a top-level test | matches | 1,897 cycles after reset compared at every output port, 136 LLR beats, 35 MMSE, 8 MMSE-SIC and 91 K-best vectors, no mismatch | `make gls-top` |
| reduced netlist started from X | every control output known after reset | 138 checked bits known for 300 cycles after a 1-cycle and an 8-cycle reset | `make gls-reset` |

The accuracy points use one seed each and at least 200 bit errors of the
exhaustive detector, see `doc/verification.rst` for the SNRs, vector counts
and spread. The reduced build runs 29 of the top-level tests in `make test`
(those ending in `_small`, among them `top_smoke_small`,
`top_random_mixed_small`, `top_limits_small` for channel sets and register
values beyond the build, the stress and register race tests, and
`top_edges_tree_ties_small` and `top_edges_tree_far_small` for residuals
between, on and beyond the constellation levels), each comparing every
`m_llr` beat with the reference model.

Synthesis on ASAP7 at 320 MHz, slow corner (WC), before placement, by
`make synth` (full size) and `make synth SYN_SIZE=reduced`. Each unit is
synthesized and timed alone with its input and output budgets from
`syn/constraints.sdc`, with its module hierarchy kept and identical instances
merged into one module before mapping. The timing script buffers high-fanout
nets the way the floorplan step does. Cells are the instances of the linked
netlist. The full size is `K_MAX` 16, four streams, four receive chains and
2,048-tone banks; the reduced size is `K_MAX` 4, two streams, two receive
chains and 256-tone banks. Every measured path meets 320 MHz.

| unit | budget | cells, full size | WC slack | cells, reduced | WC slack |
|---|---|---|---|---|---|
| `hl_csi` | | 19,055 | +592.8 ps | 7,880 | +586.3 ps |
| `hl_qrd_core` | 300,000 with `hl_qrd_post` | 1,443,471 (1) | +1,394.3 ps | 370,449 | +1,414.0 ps |
| `hl_qrd_post` | | 152,900 | +1,027.8 ps | 82,913 | +1,439.0 ps |
| `hl_tbuf` | | 32,863 | +1,307.6 ps | 7,630 | +1,438.0 ps |
| `hl_rot` | 45,000 | 78,018 | +22.3 ps | 23,072 | +452.1 ps |
| `hl_lin` | 30,000 | 131,614 | +645.6 ps | 41,466 | +645.6 ps |
| `hl_kbest` with `hl_enum` | 500,000 | 1,871,550 (1) | +1,382.0 ps | 201,189 | +1,539.4 ps |
| `hl_llr` | 50,000 | 333,691 | +140.2 ps | 109,667 | +328.3 ps |
| `hl_out` | | 3,166 | +879.5 ps | 2,087 | +889.3 ps |
| `hl_ctl` | | 2,034 | +505.2 ps | 1,965 | +505.3 ps |
| `hl_mimo`, blocks joined | about 1,000,000 | 4,068,378 | +494.5 ps (2) | 848,334 | +505.3 ps |

Both runs were made on the RTL before three later changes, so the `hl_kbest`
and `hl_rot` rows are of the earlier RTL. `hl_enum` now squares only the
entries it keeps, which took it from 55,417 to 40,750 cells with four
children and preselection, and from 34,275 to 18,881 without preselection
(`make synth-unit UNIT=hl_enum`, full size, the second figure with
`HL_EXTRA_PARAMS="PRESEL 0"`); `hl_kbest` has not been synthesized whole
since. `hl_rot_admit` now compares the wait count against `swap_wait_i` with
a prefix tree instead of the ripple chain that mapping made of it, which was
the worst path of `hl_rot` (`swap_wait_i` to `ev_flag_o` and `swap_o`,
+22.3 ps here). The layout of `hl_rot` below is of the new RTL. `hl_qrd_core`
now holds its CORDIC units itself, with each column step a module per step
value, so that the steps can be layout blocks. That changes its hierarchy
and not its function (the outputs of `unit_qrd` and its sibling tests are
the same to the bit), and the unit has not been synthesized whole since.

(1) Without buffering. The buffering runs of `hl_qrd_core` and `hl_kbest`
were stopped by the kernel for memory on the shared machine, so their
figures and timing models come from the netlists before buffering
(`make synth-model UNIT=<unit>`, OpenSTA alone).

(2) The top level timed against timing models of the ten units, see below.

The reduced run synthesized the top level with the blocks as black boxes and
timed the joined netlist of the whole block. At the slow corner before clock
tree synthesis its worst hold slack is +47.3 ps; at the fast corner it is
-2.3 ps, see the known issues. Its worst setup path is the APB read from
`s_apb_paddr` to `s_apb_prdata` through `hl_ctl`.

At full size the top level is timed against timing models of the units,
because the joined netlist does not fit in memory with its buffering. The
timing run of each unit writes an OpenSTA timing model per corner after its
buffering. A model holds only the late delay of each arc, even at BC, so the
run also writes the earliest BC arrival at each output. The top-level run
(`syn/sta_join.tcl`) sets that arrival as the early delay of the arcs to the
output, less the minimum input delay of the SDC for arcs from an input, and
both are lower bounds. The top netlist, with the units as the cells of their
models, is then timed with `syn/constraints.sdc` at its ports, by
`make synth-join` after the unit runs of `make synth`.

| paths | WC setup | BC hold |
|---|---|---|
| all | +494.5 ps | +2.4 ps |
| unit to unit | +1,139.7 ps (`hl_kbest` to `hl_llr`) | +2.4 ps (`hl_rot` to `hl_lin` and to `hl_kbest` on `vec_ctx`) |
| block input to unit | +1,015.8 ps | +89.7 ps |
| unit to block output | +1,320.3 ps | +45.2 ps |
| block input to block output | +494.5 ps (`s_apb_paddr` to `s_apb_prdata` through `hl_ctl`) | +95.9 ps |

The worst path of the joined design is the APB read through `hl_ctl`,
which spends the input and output budgets of the SDC on both ends. A path
between units is the whole path from a register of one unit to a register
of another, and the worst of them has 1,140 ps of WC slack, so the 30 %
budgets of the unit runs are far from binding at full size. The models
leave out the following:

- Paths inside a unit. Each is covered by the unit's own run.
- Buffering in `hl_qrd_core` and `hl_kbest`, whose models were written from
  the unbuffered netlists (note 1).
- The input slew at a unit. Setup and hold values at a model input are
  scalars for the slew of the driving cell of the SDC.
- WC hold. The early delays are set at BC only, so the run gives no WC hold
  figure.
- Wires and the clock tree. Every net has no wire load and every clock is
  ideal, as in the unit runs. The top level has 16 cells and is not
  buffered.

The joined netlist of the buffered unit netlists, timed without buffering of
its own (`make synth-join-buffered`), has not run: `hl_qrd_core` and
`hl_kbest` have no buffered netlist.

The layout partitions of `make pnr` are units in the reduced configuration,
chosen from the reduced `make synth` counts. A unit under 50,000 cells is
laid out whole (flat): `hl_ctl`, `hl_out`, `hl_csi`, `hl_tbuf`, `hl_rot`
and `hl_lin`. A larger unit is laid out hierarchically. The leaf modules
that `syn/config.mk` lists for it (`HL_BLOCKS_<unit>`) are laid out first,
each once, from `syn/block.mk`, and their abstracts (LEF and a timing model
per corner) go into the layout of the unit, where every instance of a leaf
is a macro. The remaining logic of the unit (its glue) is laid out in that
last run. The leaves are chosen so that every layout run stays under about
40,000 cells of synthesis. Blocks route up to M5 only, and the unit runs its
M6 power straps over them. `hl_llr` is split into `hl_llr_axis` (two
instances), `hl_llr_bias` and a glue, which holds the rest of
`hl_llr_tree`, `hl_llr_pack` and the delay lines. The synthesis of each run
gave 33,738 cells for `hl_llr_axis`, 18,351 for `hl_llr_bias` and 22,134 for
the glue with its block instances.

`hl_qrd_post` and `hl_kbest` are split as well, from the per-module counts of
the reduced `make synth` with the hierarchy kept, before the smaller
`hl_enum`. `hl_qrd_post` (82,913 cells) has three blocks of one instance
each, `hl_qrd_post_solve` (25,425), `hl_qrd_post_smat` (14,037) and
`hl_qrd_post_snr` (28,088), and a glue of 15,363 cells. In `hl_kbest`
(201,189 cells before the smaller `hl_enum`) the enumerators below the root
are a module of their own, `hl_enum_child`, because a block stands for every
instance of its module and the root `hl_enum` has other parameters. Its
blocks are two `hl_enum_child`, `hl_kbest_const`, the two `hl_enum_window` of
the root enumerator, `hl_kbest_merge` and two `hl_kbest_resid`, of 19,578,
37,910, 3,366, 8,775 and 4,843 cells in the syntheses of their layout runs
on the current RTL, and its glue is 39,502 cells and 13 register files. In `hl_qrd_core`
the CORDIC units are instances of the unit itself, and each column step is
a module of its own per step value (`hl_qrd_step0` to `hl_qrd_step3`),
because the steps differ by their `STEP` parameter. Its blocks are the 16
`hl_cordic_rot` (14,893 cells each), the 4 `hl_cordic_vec` (12,883) and the
two steps of the reduced build, `hl_qrd_step0` and `hl_qrd_step1`, of 31,380
and 26,214 cells in the synthesis of their layout runs. Its glue keeps the
input norms, the output assembly and the delay lines, 21,134 cells.
Every partition is laid out from `syn/config.mk` and
`syn/constraints.sdc`. The SDC gives every port 30 % of the cycle on the
neighbouring side, and moves every input launch by the clock insertion delay
of the neighbouring unit: 45 ps for hold, the smallest measured (the
register-file clock pins of `hl_out` at BC after clock tree synthesis, in a
run before its register stage), and
280 ps for setup, the largest (the flops of `hl_rot` at WC in its routed
layout). The partitions routed with this SDC show 59 to 139 ps at BC and
133 to 268 ps at WC at their own clock pins (`hl_ctl`, `hl_csi`, `hl_out`,
`hl_lin`, read with `report_clock_latency` on the routed layouts), inside
those two figures. The routed `hl_tbuf` reaches 311 ps at its flops and
326 ps at its macro clock pins at WC, past the setup launch (see the known
issues).

`make pnr-report` prints the table below from the reports of the last runs.
Instances after layout include buffers and tap cells. Every listed run has
every net routed and no router DRC violation. The run times are those of a
machine shared with other layout, synthesis and test jobs.

| partition | instances | WC setup | WC hold | BC setup | BC hold | DRC | run time | layout |
|---|---|---|---|---|---|---|---|---|
| `hl_ctl` | 5,053 | +252.0 ps | +16.7 ps | +648.5 ps | +51.2 ps | 0 | 69 min | flat |
| `hl_csi` | 19,160 | +129.3 ps | +34.4 ps | +590.0 ps | +30.9 ps | 0 | 98 min | flat |
| `hl_out` | 11,905 | +521.2 ps | +26.7 ps | +705.9 ps | +8.3 ps | 0 | 70 min | flat |
| `hl_lin` | 92,775 | +36.9 ps | +55.6 ps | +1,075.8 ps | -0.6 ps | 0 | 164 min | flat |
| `hl_tbuf` | 58,590 | +1,042.3 ps | +16.5 ps | +1,562.4 ps | -15.6 ps | 0 | 89 min | flat |
| `hl_rot` | 66,733 | +148.7 ps | +49.5 ps | +584.4 ps | +16.9 ps | 0 | 32 min | flat |

`hl_rot` was laid out twice with this SDC. The first run, on the RTL
before the prefix-tree wait compare of `hl_rot_admit`, routed with DRC 0 and
missed WC setup by 19.0 ps (66,725 instances, WC hold +36.4 ps, BC setup
+500.5 ps, BC hold +19.5 ps, 92 min), on the ripple chain of the compare
from `swap_wait_i` to `swap_o` and five other admission outputs, timed with
the input and output budgets of the SDC on both ends. The row above is the
second run, with the tree compare.

`hl_lin` misses hold at BC by 0.6 ps at one endpoint, a data pin of a
register file in `hl_lin_rdelay`, on the extracted routing. The flow repairs
hold to a 10 ps margin on estimated parasitics before routing and not after
it.

`hl_tbuf` has three layout settings of its own in `syn/config.mk`. We ran
clock tree synthesis by hand in OpenROAD on the placed design of
`make pnr PARTS=hl_tbuf`, with the options of the other units, and read the
tree at BC on the placement estimate. The pin placer had put `clk` near a corner of
the die, about 170 um of wire from the roots of the macro and register trees
at the centre of the core, and that wire alone took 126 ps. The flops sat
298 to 332 ps and the macro clock pins 269 to 476 ps into the tree, and hold
failed on every path class that ends at a flop or a macro:

| path | failing endpoints | worst hold slack |
|---|---|---|
| input port to flop | 1,140 | -222 ps |
| input port to macro read pins | 302 | -239 ps |
| staged flop to macro write pins | 790 | -138 ps |
| flop to flop | 0 | |

The settings are:

- `syn/io_clk_left.tcl` fixes `clk` at the middle of the left edge. On the
  same placement this brings the flops to 213 to 248 ps and the macros to
  184 to 390 ps, and 713, 227 and 764 endpoints of the three classes fail by
  up to 135, 150 and 134 ps. Placed again with the fixed pin, the unit has
  its flops at 197 to 262 ps and its macros at 183 to 386 ps after clock
  tree synthesis, and 1,965 endpoints fail hold.
- A repair buffer limit of 100 %. The hold repair after clock tree synthesis
  inserted 9,024 buffers and met hold with its 10 ps margin. After global
  routing it repaired 101 more endpoints with 185 buffers.
- A legalizer window of 60 um in both timing steps
  (`HL_DPL_MAX_DISPLACEMENT_hl_tbuf`). Clock tree synthesis placed two leaf
  buffers inside macro rows, up to 35 um from a free site, and the default
  window stopped the run with DPL-0036.

The clock tree options we tried on the placed design did not shorten the
trees. One tree for macros and flops (`-no_insertion_delay`) put flops at up
to 412 ps, smaller macro clusters lowered the earliest macro pin but not the
latest, larger register clusters gained about 10 ps, and
`-delay_buffer_derate 0` changed nothing, because the balancer had inserted
a single delay buffer. The register tree has five levels of BUFx24 over a
sink region of 120 um, at about 30 ps each, and a macro leaf drives four
clock pins of 25 fF up to 84 um apart. A run that left hold to the repair
after global routing (`SKIP_CTS_REPAIR_TIMING`) ended that repair at
-74.6 ps of BC hold slack (RSZ-0064) and was stopped.

`make pnr PARTS=hl_tbuf` with these settings routes every net with no DRC
violation and meets setup at both corners and hold at WC, but misses hold at
BC by 15.6 ps (hold TNS -25.0 ps), from the staged flops to macro write pins
(`wr_r_reg[295]` to `wd_in[23]` of a bank 0 record macro), on the extracted
routing. As in `hl_lin`, hold was repaired to the 10 ps margin on estimated
parasitics and not after routing. Of its 58,590 instances 37,610 are fill
cells and 9,209 hold buffers. On the routed layout (`report_clock_latency`, one
corner loaded at a time) its flops sit 155 to 202 ps and its macro clock pins
129 to 255 ps into the tree at BC, and 250 to 311 ps and 197 to 326 ps at WC.

The blocks of the hierarchical units are laid out alone
(`make pnr-block PNR_UNIT=<unit> PNR_BLOCK=<block>`), and each block below
has every net routed and no DRC violation. The run times are those of the
steps of the finished run; the first detailed routing runs of
`hl_qrd_post_smat` and `hl_qrd_post_solve` were stopped by the kernel for
memory.

| block | instances | WC setup | WC hold | BC setup | BC hold | DRC | run time |
|---|---|---|---|---|---|---|---|
| `hl_qrd_post_smat` | 36,756 | +340.6 ps | +29.9 ps | +1,183.5 ps | +41.0 ps | 0 | 44 min |
| `hl_qrd_post_solve` | 65,370 | +388.8 ps | +61.9 ps | +1,236.7 ps | +30.7 ps | 0 | 41 min |
| `hl_qrd_post_snr` | 71,786 | +1,294.1 ps | +50.9 ps | +1,656.1 ps | +22.9 ps | 0 | 46 min |
| `hl_cordic_rot` | 39,048 | +432.3 ps | +59.1 ps | +1,249.4 ps | +42.4 ps | 0 | 32 min |
| `hl_cordic_vec` | 37,352 | +122.8 ps | +56.6 ps | +585.0 ps | +46.9 ps | 0 | 21 min |
| `hl_enum_window` | 10,191 | +716.4 ps | +23.3 ps | +1,373.4 ps | +51.0 ps | 0 | 8 min |
| `hl_kbest_resid` | 13,112 | +617.6 ps | +25.0 ps | +1,325.5 ps | +55.2 ps | 0 | 11 min |
| `hl_kbest_merge` | 24,946 | +630.0 ps | +41.8 ps | +1,320.8 ps | +27.3 ps | 0 | 23 min |
| `hl_enum_child` | 52,615 | +1,440.7 ps | +57.2 ps | +1,913.0 ps | +28.7 ps | 0 | 34 min |
| `hl_kbest_const` | 97,558 | +937.3 ps | +58.2 ps | +1,459.2 ps | +28.3 ps | 0 | 95 min |
The detailed routing of the three `hl_qrd_post` blocks peaked at 4.6, 7.9
and 8.3 GB. The clock trees inside them (the longest clock path of each
block model) are 113 to 220 ps deep at WC and 64 to 131 ps at BC.

`make pnr PARTS=hl_qrd_post` has not finished in two attempts. At 45 %
utilization the die is 258 um wide and its standard cells fill 6 % of the
core. The pin placer put `clk` near a corner, 163 ps of wire at BC from the
root of the tree. After clock tree synthesis the glue flops sit 291 to
526 ps into the tree at BC and the block clock pins 338 to 420 ps. The
clock pins of the three register files sit at up to 526 ps, 238 ps of it on
one unbuffered net from a branch buffer to the six pins. Against the 95 ps
hold launch of the SDC, 1,693 endpoints failed hold before repair:

| path | endpoints at BC | worst BC hold | worst WC hold |
|---|---|---|---|
| input port to glue flop | 1,456 | -207.5 ps | -313.5 ps |
| input port to register-file write data, through the input rounding | 185 | -454.7 ps | -545.5 ps |
| `rst_n` and `in_valid_i` to the blocks | 6 | -244.3 ps | -323.7 ps |
| glue flop to register-file read enable | 11 | -140.8 ps | -28.3 ps |
| glue flop to block | 16 | -9.8 ps | met |
| block to glue flop | 0 | | |

The first run stopped at the repair limit (RSZ-0060) after 4,241 hold
buffers, with -397.8 ps left at the register-file data pins. The second
run, with a limit of 100 % (`HL_MAX_BUFFER_PERCENT_hl_qrd_post`), met hold
after clock tree synthesis with 10,106 buffers, 6,588 of them around the
register files in one corner of the die, and global routing failed there
with congestion (GRT-0116, overflow 3,884). Outside the flow, on the placed
design, the clock pin at the middle of the left edge moved every sink about
60 ps earlier, and the repair with the 100 % limit still left global
routing congested in the same corner. The unit has no row in the table.

`hl_kbest_const` reads most inputs of `hl_kbest` straight from the ports,
and its own hold repair inserted 4,128 buffers. Its detailed routing started
at 12,480 violations, took 75 minutes and peaked at 12.1 GB. The run time of
`hl_enum_child` leaves out 60 minutes in which its detailed routing was held
back for memory. The `hl_kbest` rows were read with the `Run` class of
`syn/report.py`, because `make pnr-report` stops at the missing report of
the unit.

`make pnr PARTS=hl_kbest` has not finished in two attempts. Both runs
stopped in clock tree synthesis at the buffer limit of the hold repair
(RSZ-0060). In the first run `clk` sat in a corner of the 339 um die, and
its wire to the tree root took 277 ps at BC on the placement estimate. With
`clk` at the middle of the left edge (`HL_IO_CONSTRAINTS_hl_kbest`) that wire
takes 117 ps, but the tree below it still has 8 to 9 levels, with the glue
flops 356 to 532 ps and the block clock pins 380 to 559 ps deep at BC.
Against the 95 ps hold launch of the SDC, 748 input endpoints failed before
repair:

| path | endpoints at BC | worst BC hold | worst WC hold |
|---|---|---|---|
| input port to `hl_kbest_const` | 491 | -319 ps | -406 ps |
| input port to register-file write data | 110 | -415 ps | -553 ps |
| input port to glue flop | 147 | -367 ps | -534 ps |
| glue flop to register file | 243 | -78 ps | not read |

The repair went from -553 ps to -256 ps with 9,915 buffers (hold TNS from
-239 ns to -66 ns). At about 27 ps per buffer the rest would need about
2,400 more, a limit of 25 to 30 %, which has not been run. The unit has no
row in the table.

The step blocks of `hl_qrd_core` register about 2,100 input bits each
straight off their ports, behind a clock tree of 269 to 340 ps at WC and
177 to 234 ps at BC (`hl_qrd_step0` after global routing). Against the
95 ps hold launch of the SDC the repair after clock tree synthesis found
2,117 hold endpoints in `hl_qrd_step0` (worst -317 ps) and 2,085 in
`hl_qrd_step1` (worst -265 ps). At the default buffer limit of 20 % the
repair of `hl_qrd_step0` stopped (RSZ-0060) with -159 ps left. At 35 %
(`HL_MAX_BUFFER_PERCENT_hl_qrd_step0`) it met hold with 9,784 buffers, and
global routing then stopped on a router fault in its incremental routing
after the hold repair (GRT-0183, a heap underflow that the OpenROAD
project has open reports of). With the repairs after global routing
skipped for this block (`HL_SKIP_INCREMENTAL_REPAIR_hl_qrd_step0`; that
repair had found 17 endpoints, worst -15.2 ps) global routing passed. Detailed
routing was stopped once at 12.3 GB beside other runs and then ran alone to
no violation in 31 minutes. The routed block has 99,680 instances, every
net routed, WC setup +186.9 ps and hold +69.8 ps, BC setup +544.1 ps and
BC hold -8.3 ps (TNS -27.7 ps), at the read address pins of a register
file, the endpoints whose repair after global routing was skipped. Its
final report stopped on the power grid (PSM-0069): the block grid of
`syn/block.mk` ends at M5 and has no connection to the M4 power pins of
the three register files inside the block, the first block with macros of
its own. The figures above were read with `syn/sta.tcl` on the final
database, and the block has no abstract. `hl_qrd_step1` stopped at the 35 % limit with
9,930 buffers and -100 ps left. The unit over its blocks has not run.

`make pnr PARTS=hl_llr` has not finished. Both blocks were placed,
clock-tree synthesized and globally routed, and each of the two detailed
routing runs of each block was stopped by the kernel for lack of memory on
the shared machine (`hl_llr_axis` at 5.2 and 8.2 GB, `hl_llr_bias` at 3.3
and 5.7 GB). After global routing, on estimated parasitics and read with a
timing script outside the flow, `hl_llr_axis` has 34,747 instances and
+460.9, +65.6, +1,269.3 and +30.9 ps of WC setup, WC hold, BC setup and BC
hold slack, and `hl_llr_bias` 19,622 instances and +379.7, +37.1,
+1,191.2 and +25.2 ps. The unit was laid out against models written from
the blocks after clock tree synthesis, and both of its runs stopped in
clock tree synthesis. At 45 % utilization CTS balanced the glue registers
against the 280 to 300 ps clock trees inside the blocks, behind 180 ps of
wire from the clock pin, so hold at the unit inputs started at -779 ps, and
the repair buffers could not be placed (DPL-0036). At 60 % utilization,
with the tree balanced to the block clock pins only
(`-no_insertion_delay`, now in `syn/config.mk` for every unit with blocks),
hold started at -717 ps and the repair stopped at its buffer limit at
-587 ps (RSZ-0060). The unit has no row in the table.

## Known issues

- The tree-to-linear gap: the first linear vector after a tree packet waits
  until 85 cycles after the last tree admission, so one vector every two
  cycles is not met across that mode change.
- The joined full-size netlist has not been timed whole. Its buffering
  step grew past 10 GB of memory, so the top level is timed against timing
  models of the ten units instead (`make synth-join`), which leaves out
  wires, the clock tree, the slew at unit inputs and WC hold (see the
  synthesis section). In the last run of `make synth` the kernel stopped
  the loading of `hl_qrd_core` (at 3.3 GB) and the buffering of `hl_kbest`
  (at 6.0 GB) for memory on the shared machine, so both are modelled from
  their unbuffered netlists, and their hold values may differ from those of
  the buffered units. Its BC hold slack is +2.4 ps before clock tree
  synthesis, on `vec_ctx` from `hl_rot` to `hl_lin` and to `hl_kbest`.
  The joined timing of the buffered unit netlists (`make synth-join-buffered`)
  has not run.
- `make synth` takes longer than the plan's well under an hour. On this
  8-core machine, shared with layout and test jobs, the yosys runs alone
  took 39 minutes for `hl_qrd_core`, 67 for `hl_kbest`, 25 for
  `hl_qrd_post` and 12 for `hl_llr` at full size, two at a time, before
  timing, and the reduced `make synth` took 64 minutes. Without the merge of
  identical instances `hl_qrd_core` mapped each of its 73 rotation units on
  its own, and such a run had mapped 35 of its modules after about an hour
  of mapping when it was stopped.
- Units over their budgets, by `make synth` at full size: `hl_qrd`
  (`hl_qrd_core` alone 1,443,471 cells against 300,000 for the whole of
  `hl_qrd`), `hl_kbest` with `hl_enum` (1,871,550 against 500,000, before
  the smaller `hl_enum`), `hl_llr` (333,691 against 50,000), `hl_lin`
  (131,614 against 30,000) and `hl_rot` (78,018 against 45,000). The whole block is several times the
  plan's million cells. Their work is already shared over the cycles of a
  vector or tone; the remaining cost is in the multipliers, the CORDIC gain
  compensation and the enumerator and merge comparators, and a cut needs an
  architectural change. In `hl_rot` the eight complex multipliers take
  52,928 of 78,018 cells, and in `hl_lin` the six pair units 75,561 of
  131,616 (`make synth`).
- `hl_qrd_core` skips only the rotation units whose inputs are always zero
  (73 CORDIC units at full size instead of 78). The other known-zero pairs
  share a unit with live work. Merging the half-used Givens steps m and
  m + 2 would save three rotation units at full size and two at the reduced
  size, at 15,192 cells each by `make synth` about 3 % and 8 % of
  `hl_qrd_core`. It is not built, and `hl_qrd` stays far over its budget
  either way.
- `make pnr` has laid out `hl_ctl`, `hl_csi`, `hl_out`, `hl_rot`, `hl_lin`
  and `hl_tbuf` with the current SDC, every net routed with DRC 0. Two of
  them miss BC hold on the extracted routing, both at data pins of macros,
  where the flow repaired hold to its 10 ps margin on estimated parasitics
  and does not repair after routing: `hl_lin` by 0.6 ps at one
  register-file data pin, after two earlier runs without a result, and
  `hl_tbuf` by 15.6 ps (TNS -25.0 ps) from its staged flops to the write
  pins of its record macros, after two runs that stopped in clock tree
  synthesis. `hl_llr` is split into blocks, and neither its blocks nor the
  unit over their models finished in two attempts (blocks killed in
  detailed routing for memory, the unit stopped in clock tree synthesis
  with -587 ps of hold at its inputs). `hl_qrd_post` has its three blocks laid
  out clean, and the unit over them did not finish in two attempts
  (stopped at the repair limit in clock tree synthesis, then congested in
  global routing by 10,106 hold buffers around its register files).
  `hl_qrd_core` is split, and of its blocks only `hl_cordic_rot` and
  `hl_cordic_vec` are laid out (both clean): `hl_qrd_step1` stopped at its
  hold repair limit in one run, and `hl_qrd_step0` routed with no violation
  after three runs, with the repairs after global routing skipped around a
  router fault (GRT-0183), but misses BC hold by 8.3 ps and has its three
  register files off the power grid, which the block grid of
  `syn/block.mk` does not connect (PSM-0069). The unit
  has not run. `hl_kbest` has its five blocks laid out clean,
  and the unit stopped in clock tree synthesis at the hold repair limit in
  both runs (-256 ps left with the clock pin at the middle of an edge).
- Every partition, block or unit, is timed with the one SDC, whose inputs
  launch at 45 + 50 ps for hold, while the registers behind its ports sit
  177 to 747 ps into its clock tree. A hierarchical unit balances its glue
  to the clock pins of its blocks, whose own trees are 113 to 300 ps deep
  at WC, and a block registers its inputs behind a tree of its own. The
  hold repair at the ports then needs thousands of buffers: it stopped at
  the limit or could not be placed in both runs of `hl_llr`, congested the
  global routing of `hl_qrd_post` (whose inputs reach three register files
  through the input rounding, about 450 ps of hold delay per data pin at
  BC), and took 9,784 to 9,930 buffers in the `hl_qrd_core` step blocks,
  about 2,100 input bits each. A register stage in front of the
  `hl_qrd_post` register files, as `hl_out` and `hl_tbuf` have, and a clock
  pin placed by the unit's centre are the next steps we see; neither has
  been tried in the flow.
- The SDC launches every input at 280 ps for setup, the largest insertion
  delay measured when it was set. The routed `hl_tbuf` has its flops up to
  311 ps and its macro clock pins up to 326 ps (345 ps on the falling edge)
  into its tree at WC, so the units that read its outputs are checked
  against a launch up to about 65 ps early.
- A block model is written per corner in a run that loads only that corner,
  with the library named `<block>_<corner>`. With both corners loaded, the
  BC model of `hl_llr_bias` took its clock-to-output delays from the WC
  tree (362 ps instead of 213 ps on `cm_o[0]`). The models leave out the
  paths inside a block, the input and clock slew (setup and hold at a block
  input are scalars), slew and load limits at the block pins, crosstalk and
  any variation of the block tree beyond its corner, and the block abstract
  blocks M1 to M5 over the whole block.
- `syn/config.mk` keeps a repair buffer limit of 80 % and a core
  utilization of 35 % for `hl_out` only. A run of `hl_out` with its register
  stage and the default limit of 20 % stopped in clock tree synthesis after
  657 hold buffers, with 23 ps of hold still missing from the staged flops
  to the register-file data pins, whose clock pins sit later in the tree
  than the flops. The lower utilization is for the four register files,
  which do not fit a row of the core at 45 %.
- The read pins of the macros of `hl_tbuf` are driven from its ports through
  logic without a register (`q_rd_i`, `q_tone_i`, `r_rd_i`, `r_tone_i`,
  from `s_rx` through `hl_rot_admit`), and so are the read enable and
  address of the `hl_out` buffer, which depend on `m_llr_tready`.
- `unit_qrd_worst` fails and is listed in `dv/known_failures.txt`. On the
  directed worst couplings at condition number 1,000 (rtil near 500), R
  differs from `numpy.linalg.qr` by up to about 1e-3, above the 2^-11 limit
  of that forward check, while Q R stays within 2^-12 of the permuted
  extended matrix and no field saturates.
- `unit_qrd_rank` fails and is listed in `dv/known_failures.txt`. A pivot
  just above the rank threshold (17 to about 60 LSB of rdiag) leaves the
  off-diagonal R of its row coarse. At condition numbers of 640 to 943,
  with pivots of 40 to 60 LSB, 14 of 61 cases miss the 2^-12 target in the
  sigma rows of Q R (with numpy's Q2), by up to 1.65e-3, while the H rows
  stay within 1.9e-5. A zero H column with sigma 17 gives 3.9e-4 at
  condition 2,554. Only that stream's back-substitution row uses the coarse
  values.
- The SINR field caps at about 42 dB, from its format in the specification
  (every tone with sigma 0 reaches the cap), so LLRs of 4096-QAM above that
  SNR come out low. `top_sinr_cap` measures the loss on unitary channels
  with one seed: the MMSE LLRs follow min(1, 16,384/SINR), 17.7 dB low at
  60 dB, and the K-best LLRs follow the 1/sigma^2 (isig2) cap above about
  47 dB, 12.7 dB low at 60 dB. Other seeds and coupled channels have not
  run. The unb field caps only where the LLRs are near zero or at the
  clip.
- The duplicates tool still reports repeated code, after the saturation
  functions, the strobe, the repeated runs of `hl_qrd_post_smat`, the RAM
  padding, the macro models, the repeated test blocks and the port lists of
  the output checker and the `hl_rot` port map were factored. In the RTL, `hl_rot` and `hl_rot_admit`
  share only the port declarations that `hl_rot` passes through to its
  `hl_rot_admit` instance. The `hl_strobe` instances of three
  `hl_qrd_post` submodules, the register hold chains of
  `hl_qrd_post_smat` and `hl_qrd_post_solve`, the two- and four-lane
  branches of `hl_qrd_post_solve` and the parameter and port lists of
  parents and children pair by shape. In the testbench, the
  "set, load, wait for the bank, commit, packet" pattern of `hl_tests.sv`,
  declaration blocks of tests that differ in their stimulus, the net
  declarations of `hl_tbuf_props.sv` and `tb_rot.sv`, and in the merge
  proof the network shape function, which repeats that of the RTL, two
  loops of `hl_kbest_topk_check` and the helper-check instances of the
  property file and its SVA twin. The gate-level wrapper `dv/gls/hl_mimo.v`
  repeats the port list of `hl_mimo`, which it stands in for. The unit test lanes take their clock,
  done and error ports from `dv/unit/common/tb_lane_ports.svh` (all but
  the `hl_tbuf` and `hl_recip` lanes), and their parameter lists still
  pair by shape. The two edge tests of `hl_tests_edges.sv` repeat their
  set-up block, and the slack and early-arrival loops of `syn/sta.tcl`,
  `syn/sta_model.tcl` and `syn/sta_join.tcl` pair by shape (the first runs
  in OpenROAD, the others in OpenSTA alone, with different corner options).
  The four column-step modules `hl_qrd_step0` to `hl_qrd_step3` repeat the
  port list of `hl_qrd_step`, which they wrap under a name per step value
  so that each step can be a layout block, and `hl_qrd_core` connects each
  of them with the same port map, because Verilog-2005 cannot pick a module
  name from a parameter. The BER and SINR tests repeat the declarations of
  their stimulus readers.
- `.ci/run` takes about 110 minutes on two cores (220 minutes of CPU time),
  far above the aim of half an hour and close to CI's limit of two hours.
  In the first two-core run the two full-size top-level coverage builds
  took 85 minutes of compile slots and the unit builds 59; the formal
  proofs of the last run took 56 minutes of CPU time. Compiling the unit
  testbenches at `-O0` took the two-core run from 105 min 29 s to
  100 min 55 s. Every
  check and measurement of the run is kept.
- Coverage is measured on the two full-size top-level builds and the unit
  testbenches. The tests of the reduced build run in `make test` only.
- Before clock tree synthesis the fast corner shows up to -2.3 ps of hold
  slack in `hl_qrd_core`, `hl_lin`, `hl_kbest`, `hl_llr` and the joined
  reduced netlist (`make synth` at both sizes). The layout flow repairs hold after clock tree synthesis;
  the routed partitions meet hold at both corners.
- The accuracy test counts a zero LLR as a wrong bit. The block writes 7 to
  37 zero LLRs per K-best point where the float search has small nonzero
  values, which accounts for the gap of 1.02 to 1.07 between the block and
  the float K-best.
- The proofs of bank drain and output order stay bounded (bank drain count
  to depth 60, output order to depth 56). The drain count at that depth
  passes fewer than two drain transitions of each bank, and no proof wraps
  the 64-entry output buffer, which needs a depth of at least 174. Deeper
  runs and pdr did not finish (`doc/verification.rst`). An induction proof
  needs invariants that tie the counters, pointers and buffer contents to
  the reference state, which are not written.
- The merge proof (`hl_kbest_merge` prove) is unbounded, by k-induction at
  depth 12, with full-width metrics, parent indices and child ranks, over
  two levels at `K_MAX` 4. It assumes the child order and the metric ranges
  that the enumerator and the level give (partial metrics up to 2^23,
  level-a parents up to 2^24), and the gather between the levels is a model,
  so the KSEL cut and the path gather are checked only in simulation, as is
  the merge at `K_MAX` 8 and 16.
- The gate-level checks (`make gls`) run on the joined netlist of
  `make synth SYN_SIZE=reduced` with zero delays, so they check function
  and reset and not timing, and not the full-size or layout netlists. The
  top-level test replays one short test (`gls_mixed_small`, 1,900 cycles)
  recorded on the RTL and compares the output ports only, with the inputs
  two-state as recorded. Both steps passed as their own targets
  (`make gls-top` in 28 min, `make gls-reset` in under 3 min, 5.2 GB);
  a single `make gls` of both has not run.
