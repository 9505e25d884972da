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
disk use of a full run small.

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
| `make study` | float study of the K-best search, `doc/kbest_study.rst` |
| `make gls` | the reduced netlist of `make synth SYN_SIZE=reduced` with the cell and macro models: one top-level test under Verilator and a start from X under Icarus Verilog, `doc/verification.rst` |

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
| line and branch coverage of `rtl/` | 90 % | 93.1 % and 92.3 %, every cover point hit | `make coverage` |
| planted faults | every one caught or proved equivalent | 30 of 32 caught, 2 equivalent and waived | `make mutants` |

The accuracy points use one seed each and at least 200 bit errors of the
exhaustive detector, see `doc/verification.rst` for the SNRs, vector counts
and spread. The reduced build runs 25 of the top-level tests in `make test`
(those ending in `_small`, among them `top_smoke_small`,
`top_random_mixed_small`, `top_limits_small` for channel sets and register
values beyond the build, and the stress and register race tests), each
comparing every `m_llr` beat with the reference model.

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
| `hl_csi` | | 19,055 | +872.8 ps | 7,880 | +866.3 ps |
| `hl_qrd_core` | 300,000 with `hl_qrd_post` | 1,443,235 | +1,394.3 ps | 367,981 | +1,464.9 ps |
| `hl_qrd_post` | | 155,844 | +1,145.2 ps | 82,697 | +1,589.4 ps |
| `hl_tbuf` | | 27,144 | +1,036.5 ps | 5,744 | +1,591.1 ps |
| `hl_rot` | 45,000 | 78,018 | +302.3 ps | 23,072 | +732.1 ps |
| `hl_lin` | 30,000 | 131,616 | +925.6 ps | 41,347 | +925.6 ps |
| `hl_kbest` with `hl_enum` | 500,000 | 1,871,899 | +1,382.1 ps | 199,793 | +1,630.0 ps |
| `hl_llr` | 50,000 | 332,460 | +486.8 ps | 109,667 | +608.3 ps |
| `hl_out` | | 996 | +1,180.2 ps | 942 | +1,181.9 ps |
| `hl_ctl` | | 2,034 | +785.2 ps | 1,965 | +785.3 ps |
| `hl_mimo`, blocks joined | about 1,000,000 | 4,062,301 (1) | not timed | 841,104 | +785.3 ps |

The reduced run synthesized the top level with the blocks as black boxes and
timed the joined netlist of the whole block. At the slow corner before clock
tree synthesis its worst hold slack is +35.9 ps; at the fast corner it is
-2.3 ps, see the known issues.

(1) The sum of the unit figures above. The joined full-size netlist has no
timing figure, see the known issues.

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
the glue with its block instances. `hl_qrd_core`, `hl_qrd_post` and `hl_kbest` have no partition yet.
`make pnr-report` prints the table below from the reports of the last runs
(every net routed, no router DRC violation; instances after layout include
buffers and tap cells):

| partition | instances | WC setup | WC hold | BC setup | BC hold | DRC | run time | layout |
|---|---|---|---|---|---|---|---|---|
| `hl_ctl` | 5,107 | +551.1 ps | +14.9 ps | +937.6 ps | +24.8 ps | 0 | 27 min | flat |
| `hl_out` | 8,586 | +778.8 ps | +30.5 ps | +1,028.3 ps | +6.4 ps | 0 | 19 min | flat |
| `hl_csi` | 19,278 | +329.6 ps | +45.4 ps | +839.7 ps | +29.5 ps | 0 | 55 min | flat |
| `hl_rot` | 68,919 | +105.2 ps | +57.3 ps | +717.7 ps | +23.4 ps | 0 | 120 min | flat |

`make pnr PARTS=hl_llr` has not finished. Its `hl_llr_bias` block reached
detailed routing: after global routing, on estimated parasitics, it had
19,622 instances, +379.7 ps of WC setup slack and +25.2 ps of BC hold slack.
`hl_llr_axis` and the glue of `hl_llr` have not been laid out, so the unit
has no row in the table.

`hl_rot` needs 7,361 hold buffers after clock tree synthesis, and its run
time includes about 11 minutes in which it was paused for memory.
`make pnr PARTS=hl_tbuf` stops in clock tree synthesis, where hold repair
reaches the flow's buffer limit (RSZ-0060). `make pnr PARTS=hl_lin` has no
result, see the known issues.

## Known issues

- The tree-to-linear gap: the first linear vector after a tree packet waits
  until 85 cycles after the last tree admission, so one vector every two
  cycles is not met across that mode change.
- The joined full-size netlist has no timing figure, after two runs of
  `make synth` at full size. The first stopped after three hours in
  `hl_qrd_core`. The second synthesized and timed every unit (the figures
  above) and joined the top level with the blocks, and the timing run of
  the joined netlist was stopped by a restart of the machine, after it had
  grown past 10 GB of memory in its buffering step. The best figures are
  those of the units alone at full size and the joined reduced netlist,
  which meet 320 MHz at WC.
- `make synth` takes far longer than the plan's well under an hour. On this
  8-core machine, shared with other jobs, the yosys runs alone took 46
  minutes for `hl_qrd_core`, 71 for `hl_llr` and 84 for `hl_kbest` at full
  size, three at a time, before timing. Without the merge of identical
  instances `hl_qrd_core` mapped each of its 73 rotation units on its own,
  and such a run had mapped 35 of its modules after about an hour of mapping
  when it was stopped.
- Units over their budgets, by `make synth` at full size: `hl_qrd`
  (`hl_qrd_core` alone 1,443,235 cells against 300,000 for the whole of
  `hl_qrd`), `hl_kbest` with `hl_enum` (1,871,899 against 500,000),
  `hl_llr` (332,460 against 50,000), `hl_lin` (131,616 against 30,000) and
  `hl_rot` (78,018 against 45,000). The whole block is several times the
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
- `make pnr` has routed `hl_ctl`, `hl_out`, `hl_csi` and `hl_rot`, and not
  `hl_tbuf`, `hl_lin` and `hl_llr`. `hl_qrd_core`, `hl_qrd_post` and
  `hl_kbest` exceed 50,000 cells even at the reduced size and have no
  partition. `hl_llr` is split into blocks, and only its `hl_llr_bias`
  block has reached detailed routing. The layout runs one at a time on
  two threads beside other jobs, and global routing of that block took
  19 minutes.
- A hierarchical unit is timed against the models of its blocks. The flow
  writes the WC and BC models of a block with one library name, so STA
  warns (STA-1140) when the unit reads both. A check of the `hl_llr_bias`
  models, made from the block after global routing, found the BC setup
  times at its inputs well apart from the WC ones, but its clock-to-output
  delays within 1 % of them (362 and 365 ps on `cm_o[0]`). No hold or setup
  figure of a whole hierarchical unit exists yet.
- `hl_tbuf` writes `wr_qgrp_i` and `wr_rgrp_i` (1,762 bits) straight into
  its 36 RAM macros, whose clock arrives 190 to 440 ps after the port, so
  2,051 endpoints fail hold by up to 334 ps before repair. Two runs of
  `make pnr PARTS=hl_tbuf` stopped in clock tree synthesis at the buffer
  limit (RSZ-0060). The best run timed the ports against a launch 150 ps
  late, for the clock tree of the writing unit, with a 60 % buffer limit,
  and stopped after 6,003 buffers with 1.7 ns of hold TNS left and -85 ps
  worst. Neither setting is kept in `syn/`. A register stage in front of
  the macros is the fix, as for `hl_out`.
- `make pnr PARTS=hl_lin` has no result after two runs. The first was
  stopped by the kernel for lack of memory in detailed routing (8.4 GB,
  beside other jobs on the machine). The second was still in detailed
  routing, with about 2,800 violations left in its second iteration, when
  these figures were taken.
- `hl_out` writes its input ports straight into its register-file macros, so
  its layout needs about a thousand hold buffers at the fast corner, with
  the 50 ps minimum input delay against the macros' hold time
  (`make pnr PARTS=hl_out`). `syn/config.mk` raises the
  repair buffer limit and lowers the core utilization for that unit only;
  a register stage in front of the macros would remove the need.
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
  SNR come out low. No test measures the loss. unb and isig2 cap only where
  the LLRs are near zero or at the clip.
- The duplicates tool still reports repeated code. In the RTL: the
  saturation functions of `hl_qrd_post` and `hl_qrd_post_solve`, repeated
  runs inside `hl_qrd_post_smat`, the cycle strobe of three `hl_qrd_post`
  submodules, lines that `hl_rot` and `hl_rot_admit` share, the two behavioural RAM wrappers and the two macro models. In the
  testbench: two blocks of `hl_tests_stress.sv`, a block of `hl_tests.sv`
  and `hl_tests_tree.sv`, the output checker and its formal property file,
  the `hl_rot_admit` port maps of a formal and a unit testbench, and the
  module headers of the unit test lanes. The lanes take their clock, done
  and error ports from `dv/unit/common/tb_lane_ports.svh` (all but the
  `hl_tbuf` and `hl_recip` lanes), and their parameter lists still pair
  by shape.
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
- The bounded formal proofs (bank drain count to depth 60, output order to
  depth 56) cover few drain transitions and never wrap the output buffer.
- The proof that every list holds the K smallest metrics of its children
  (`hl_kbest_merge` at `K_MAX` 4 over two levels) is bounded at depth 24,
  which covers two vectors back to back, and lets the metrics vary only in
  their low four bits. k-induction did not close.
- No gate-level simulation of a synthesized netlist has run.
