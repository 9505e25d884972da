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

- Channel ingest on `s_csi`, one H column per 128-bit beat, block floating
  point per tone and the noise variance as a 16-bit float sideband.
- Sorted QR of [H; sigma I] by pipelined CORDIC Givens rotations, one tone
  every four cycles, and a back end that stores every per-tone value the
  receive path needs, so that the receive path has no divider.
- Two channel banks of 2,048 tones in SRAM macros, swapped by set id at
  symbol boundaries.
- Credit-based admission on `s_rx` and y' = Q^H y.
- MMSE and MMSE-SIC detection, one to four streams, mixed modulations, max-log
  LLRs scaled by SINR and clipped to 8 bits.
- K-best detection with K of 4, 8, 12 or 16, children by quadrant decisions
  on the multilevel partition, a pipelined bitonic merge and optional
  MMSE-guided preselection at the root. The search runs in noise units: a
  per-tone noise shift scales y' and the R values of the search so that one
  unit lies between half a sigma and one sigma, which keeps 4096-QAM LLRs at
  the scale of float max-log up to 60 dB per receive chain on channels of
  condition number up to 100.
- `m_llr` with 48 LLRs per 384-bit beat from a 64-entry buffer sized to the
  credits, so a stalled decoder stops `s_rx` and never stretches latency.
- APB4 registers with a shadowed mode set applied at packet boundaries,
  status, counters and one interrupt. The C header is `sw/hl_mimo_regs.h`.
- Parameters `MAX_STREAMS`, `MAX_RX`, `K_MAX` and `BANK_TONES` size every
  unit with the same latencies. The full size and the reduced layout build
  (two streams, two receive chains, `K_MAX` 4, 256-tone banks) are both
  linted, elaborated and tested at the top level.

## Running the checks

```
make lint test elab
```

`make test` builds every testbench with Verilator 5.052 from random initial
state with assertions on, runs `dv/tests.txt`, prints every measured figure
and ends with an `N passed, N failed` line. `.ci/run` runs the CI set
(`make test`, `make coverage` and `make mutants`, with `make formal`,
`make lint` and `make elab` beside them) and ends with
the combined `N passed, N failed` line.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size, 256-tone and reduced builds |
| `make elab` | Yosys elaboration, fails on a latch, a combinational loop, an undriven or multiply driven net, or a divide on signals |
| `make test` | unit and top-level tests, measured figures |
| `make formal` | SymbiYosys proofs of admission, bank ownership, output order, registers and the merge |
| `make mutants` | the planted test bugs of `dv/mutants.tsv`, each on a copy of the tree, and the eqy proofs of the waived ones |
| `make coverage` | line, branch and cover-point coverage of `rtl/` from the last `make test COVERAGE=1` |
| `make study` | float study of the K-best search |
| `make synth`, `make synth SYN_SIZE=reduced` | every unit through synthesis and timing, at full or reduced size |
| `make synth-unit UNIT=<module>` | one module through synthesis and timing at full size |
| `make synth-join` | the top level timed against the timing models of the unit runs |
| `make pnr`, `make pnr-block`, `make pnr-report` | layout of the units at the reduced size, of one block, and the table of results |
| `make pnr-synth PNR_UNIT=<unit>` | the synthesis of a hierarchical unit with its blocks as black boxes, and the check that every block instance has the parameters and port widths of its block |
| `make pnr-clock PNR_UNIT=<unit> [PNR_BLOCK=<block>]` | a partition through clock tree synthesis, and the clock figures of its interface for `syn/config.mk` |
| `make gls`, `make gls-top`, `make gls-reset` | the reduced netlist under Icarus Verilog, replaying a top-level test and starting from X |

The synthesis, layout and gate-level targets need the OpenROAD flow scripts
(`FLOW_HOME`) and are not part of CI. The whole design is far past 40,000
cells, so `make pnr` lays it out at the reduced size (two streams, two
receive chains, `K_MAX` 4, 256-tone banks) and unit by unit. Six units
(`hl_ctl`, `hl_csi`, `hl_out`, `hl_tbuf`, `hl_rot`, `hl_lin`) are laid out
whole. `hl_llr`, `hl_qrd_post`, `hl_kbest` and `hl_qrd_core` are too large
for one run, so their blocks (`HL_BLOCKS_<unit>` in `syn/config.mk`) are
laid out first and the unit then places each block instance as a macro.
`make pnr` runs every unit even when one fails, prints the table of every
partition and block, and fails on any net not routed, any router DRC
violation, any negative setup or hold slack at WC or BC, and any missing,
stale or unparsed report. Each partition times its ports against its own
clock tree, from the figures that `make pnr-clock` measured
(`doc/physical.rst`, sections "Constraints" and "Layout checks"). Start it
from an empty build folder after a change of `syn/config.mk`.

## Acceptance

Release 1.0 is tagged `v1.0`. Since then the tree search works in noise
units. The table gives the acceptance of the requirements on the current
main: every CI target, `make synth` and `make pnr` at 320 MHz on ASAP7, and
the four targets that `make test` prints.

| acceptance item | state | make target |
|---|---|---|
| lint, full size, 256-tone and reduced builds | passes | `make lint` |
| elaboration without latch, loop or divider | passes | `make elab` |
| tests | 158 passed, 0 failed, 14 listed known failures (`dv/known_failures.txt`) | `make test` |
| coverage, 90 % of lines and branches | 93.3 % and 92.4 %, every cover point hit | `make coverage` |
| proofs | 13 of 13 | `make formal` |
| planted faults | 35 of 38 caught, 3 proved equivalent by eqy and waived, one waiver over the limit of two (known issues) | `make mutants` |
| CI on a clean clone with an empty HOME | 163 passed, 0 failed in 55 min 29 s on four cores beside two layout runs | `.ci/run` |
| target: latency | met, 44 and 127 cycles at both sizes, constant | `make test` |
| target: throughput | missed across a change from a tree packet to a linear one (known issues), one vector every two cycles otherwise | `make test` |
| target: accuracy | met at SCALE 8.0, worst BER ratio 1.104 against 1.3 | `make test` |
| target: QR error | met, worst 3.34e-5 against 2^-12 | `make test` |
| synthesis at 320 MHz, full size | met at WC in every unit and in the joined top (+745.1 ps), with every path from `rst_n` timed, 3,854,897 cells | `make synth` |
| synthesis at 320 MHz, reduced size | of the release 1.0 RTL, timed without the paths from `rst_n`; not run on the current RTL | `make synth SYN_SIZE=reduced` |
| layout at 320 MHz, reduced size | nine of ten units routed clean, of the release 1.0 RTL; the six blocks of `hl_kbest` routed clean on the current RTL, the `hl_kbest` unit not routed after three attempts (known issues) | `make pnr`, `make pnr-report` |
| gate-level checks of the reduced netlist | not run on the current RTL | `make gls` |

The layout figures, the reduced-size synthesis and the gate-level checks are
of the release 1.0 RTL, except the blocks of `hl_kbest`, which were laid out
again on the current RTL. The other partitions that the noise-unit change
touched (`hl_csi`, `hl_qrd_core`, `hl_qrd_post`, `hl_tbuf`, `hl_rot`,
`hl_lin`, `hl_llr`) have not been laid out again, and the reduced netlist
has not been synthesized or simulated again.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| latency, MMSE and MMSE-SIC | at most 48 cycles, constant | 44 cycles over 100,000 vectors, no variation | `make test` (`top_latency`) |
| latency, K-best, 4x4 4096-QAM, K = 16 | at most 128 cycles, constant | 127 cycles over 100,000 vectors, no variation | `make test` (`top_latency_tree`) |
| throughput | one vector every two cycles in every mode, including across mode changes | 0.5000 vectors per cycle in both classes and across a linear-to-tree change; 85 cycles between the last tree and the first linear admission (known issues) | `make test` (`top_latency`, `top_latency_tree`, `top_throughput_tree`) |
| BER at K = 16 and SCALE 8.0 (`LLR` 0x7F80) over exhaustive max-log, preselection off | at most 1.3 | 4x4 16-QAM 1.023 (1e-2) and 1.025 (1e-3), 3x3 64-QAM 1.104 (1e-2) and 1.037 (1e-3) | `make test` (`top_ber_*`) |
| the same, preselection on | at most 1.3 | 1.069, 1.050, 1.104 and 1.060 | `make test` (`top_ber_*`) |
| QR element error, the block's own Q times its own R against the permuted extended matrix, every row | at most 2^-12 (2.4e-4) up to condition number 1,000 | 2.87e-5 over 1,599 tones (`unit_qrd`), 1.91e-5 over the 61 of 432 small-pivot cases at condition 1,000 or less (`unit_qrd_rank`); forward error of the sigma rows with numpy's Q, reported with no limit, up to 1.65e-3 | `make test` (`unit_qrd`, `unit_qrd_rank`) |
| QR rate | one tone every four cycles | 4.00 cycles per tone | `make test` (`unit_qrd`) |
| record fields at condition numbers 100, 300 and 1,000 | none saturated | none saturated, largest rtil 500.0 of 1,024 | `make test` (`unit_qrd`, `unit_qrd_small`) |
| reduced build | as at full size | 44 and 127 cycles, 0.5 vectors per cycle | `make test` (`top_latency_small`, `top_latency_tree_small`) |
| LLR gain of 4096-QAM against float max-log of the same detector, fitted over the lanes that do not clip, 40 to 60 dB | 1 +- 1/16, and no opposite sign where float is 1 LSB or more (a zero block LLR is not one) | K-best 0.999 to 1.001 with no opposite sign at condition number 10 and on unitary channels, 0.939 to 1.010 with up to 15 opposite signs per point at 100, 0.890 to 0.994 with up to 47 at 1,000; MMSE 0.987 to 1.001 with no opposite sign everywhere; MMSE-SIC 0.974 to 1.002 except 0.924 at one point at 1,000, with up to 26 opposite signs per point on conditioned channels (known issues) | `make test` (`top_sinr_cap*`) |
| the same, 20 to 60 dB sweep at condition number 10 | printed | K-best 0.999 to 1.001 from 36 dB, MMSE and MMSE-SIC 0.998 to 1.002 from 20 dB | `make test` (`top_sinr_cap_sweep`) |
| divide and modulo cells in the receive path | none | none in 731 (full size) and 192 (reduced) module instances | `make test` (`unit_rx_divider`) |
| line and branch coverage of `rtl/` | 90 % | 93.3 % and 92.4 %, every cover point hit | `make coverage` |
| planted faults | every one caught or proved equivalent, at most two waived | 35 of 38 caught, 3 (M17, M32, M43) proved equivalent by eqy and waived | `make mutants` |
| synthesis at 320 MHz, full size | every path met | every unit met at WC, the joined top +745.1 ps of setup (worst path from `rst_n` through `hl_ctl` to `s_apb_prdata`) and +2.4 ps of BC hold before clock tree synthesis, 3,854,897 cells | `make synth` |
| layout at 320 MHz, reduced size | every net routed, no DRC violation, no negative slack | the six flat units (`hl_ctl`, `hl_csi`, `hl_out`, `hl_tbuf`, `hl_rot`, `hl_lin`), and `hl_llr` and `hl_qrd_post` with their blocks, routed with DRC 0 and positive setup and hold slack at WC and BC; `hl_qrd_core` with its blocks and every block of `hl_kbest` routed clean in the same way; the `hl_kbest` unit not routed in three attempts (known issues) | `make pnr`, `make pnr-report` |
| reduced netlist in a top-level test | matches | 1,897 cycles compared at every output port, 136 LLR beats, no mismatch | `make gls-top` |
| reduced netlist started from X | every control output known after reset | 138 checked bits known for 300 cycles after a 1-cycle and an 8-cycle reset | `make gls-reset` |
| CI wall time | half an hour (aim) | 55 min 29 s on four cores beside two layout runs, 163 passed, 0 failed; missed on four shared cores (known issues) | `.ci/run` |

The accuracy points use one seed each and at least 200 bit errors of the
exhaustive detector. At the reset SCALE of 1.0 one LLR unit is one
natural-log unit, so more small LLRs are zero than at SCALE 8.0, and the test
counts each as a wrong bit (known issues).
The reduced build runs 59 top-level test lines (`_small` in the name).
Every synthesis and layout figure is in `doc/physical.rst`.

## Documents

- `doc/interface.rst`: ports, register map and the arithmetic to the bit
- `doc/architecture.rst`: units, build sizes and memories
- `doc/verification.rst`: testbench, tests, proofs, coverage, gate-level checks and CI run times
- `doc/design_review.rst`: the design review
- `doc/kbest_study.rst`: float study of the K-best search
- `doc/physical.rst`: synthesis, timing and layout

## Known issues

- One vector every two cycles is not met from a tree packet to a linear one,
  because a linear vector waits until 85 cycles after the last tree
  admission so that it is never due before the tree vector ahead of it.
- The full-size netlist is not timed whole, because its buffering needs more
  than 10 GB. It is timed against unit models, and `make
  synth-join-buffered` (the top with the buffered unit netlists) has not
  run.
- `hl_qrd`, `hl_kbest`, `hl_llr`, `hl_lin` and `hl_rot` are over their cell
  budgets, because of their multipliers, CORDIC gain compensation and
  comparators. A cut needs an architectural change.
- `hl_qrd_core` keeps 73 CORDIC units (65 rotation, 8 vectoring) at full
  size. Merging Givens steps m and m + 2 would save three rotation units
  (about 3 %), and is not built.
- The `hl_kbest` unit is not routed after three attempts under the current
  constraints, so `make pnr-report` fails on its row. The first stopped in
  clock tree synthesis, where 121 of 4,162 hold buffers found no site
  (DPL-0036). The second, with a 150 um legalizer window, stopped in
  global routing with congestion (GRT-0116, total overflow 3,368) near the
  left edge, on input port nets and hold buffers. The third, on the
  current RTL with its six blocks laid out again and the pins 0.5 um
  apart, passed clock tree synthesis and stopped in global routing with a
  total overflow of 2,422, all of it between `hl_kbest_const` and the
  corner of the die, on the R-group input nets, buffer nets and a delay
  line. Every block is routed clean. A run with the pins kept off the edge
  stretches that face a block, or with the blocks away from the die edge,
  has not been made.
- The `hl_qrd_core` unit is routed clean in its second run, with a hold
  margin of 70 ps (`HL_HOLD_SLACK_MARGIN_hl_qrd_core`). Its first run, at
  30 ps, missed hold after routing (-18.4 ps WC, -3.9 ps BC). Its routed
  tree is 35 to 45 % shorter than the estimate of its SDC figures, so its
  output capture is optimistic by up to 258.1 ps (BC) and its BC hold
  launch by 27.3 ps, against +352.2 ps of WC setup and +45.9 ps of BC hold
  slack on the glue.
- `make pnr-report` needs the build folder of the layout runs. Its last run
  had those of `hl_qrd_core` and the nine blocks of `hl_kbest` and `hl_qrd_core` only, so it
  printed the flat units, `hl_llr` and `hl_qrd_post` as missing. Their
  figures in `doc/physical.rst` come from the reports of their own runs.
- The block `hl_qrd_step0` skips the hold repair after global routing,
  around a router fault (GRT-0183) seen under the earlier constraints. Its
  routed BC hold slack is +11.7 ps.
- In a unit with blocks the interface clock counts a block clock pin with
  the earliest and latest arrival inside the block's routed layout, and
  the reference pin of `hl_qrd_post` is such a pin, with the hold launch
  moved by that earliest arrival (`HL_CLOCK_OFFSET`). The block trees are
  taken from the routed blocks and the unit tree from the placement
  estimate, and the routed tree of the `hl_llr` glue came out about 40 %
  shorter than its estimate, so its hold launch lies 67.3 ps (WC) behind
  the earliest routed pin and its output capture 171.3 ps (BC) behind it.
  `make pnr-report` names such a part and does not fail on it.
- In `hl_qrd_post` the setup launch lies 20.7 ps (WC) ahead of the latest
  routed pin. `make pnr-report` compares only the hold launch and the
  output capture with the routed tree, so it does not show the setup
  launch.
- Clock tree synthesis needed help in two units: in `hl_qrd_post` it left
  the register-file clock pins on one unbuffered 150 um net (repaired to
  80 um afterwards, `HL_CLOCK_MAX_WIRE_hl_qrd_post`), and in `hl_llr` it
  did not finish the macro H-tree with automatic clustering (clusters of
  two within 50 um, `HL_CTS_ARGS_hl_llr`).
- The layout constraints time each partition's ports against its own clock
  tree (`syn/constraints.sdc`), so a boundary between two partitions whose
  trees spread differently can be optimistic in setup and hold by the
  difference of the spreads. A joined timing run of routed neighbours, the
  check that would show it, is not built.
- The 30 % port budgets let each side of a boundary spend 70 % of the cycle,
  because each side assumes the other spends only 30 %. Joined paths are
  timed only by `make synth-join`, against unit models.
- The 50 ps minimum input delay is above the fastest clock-to-output of the
  library at BC (33 to 45 ps), so a boundary endpoint signed off with less
  than about 17 ps of hold slack can fail once the partitions are joined.
- The clock figures of each partition come from its `make pnr-clock` run
  on the placement estimate, and the routed trees of the flat units are 5
  to 36 % shorter.
  The reference pin then lies up to 17.7 ps behind the earliest routed
  clock pin (hold) and the output capture up to 65.5 ps behind it at BC
  (setup). Of the blocks, `hl_qrd_step1` has its reference pin 37.3 ps
  (WC) behind the earliest routed pin, against 83.4 ps of input hold
  slack. `make pnr-report` names such a part and does not fail on it.
- The block timing models leave out paths inside a block, slew, pin limits,
  crosstalk and tree variation, so the timing of a unit at its block pins
  is approximate.
- `hl_out`, `hl_rot`, `hl_tbuf`, `hl_llr`, `hl_qrd_post`, `hl_kbest`,
  `hl_qrd_core` and the step blocks have layout settings of their own
  (repair limits, utilizations, the clock pin at the left edge, a 150 um
  legalizer window, the clock settings above), because the default limits
  stopped their hold repair, the pins or macros did not fit the default
  core, hold buffers found no site or the clock tree was too deep
  (`syn/config.mk`, `doc/physical.rst`).
- `unit_qrd_worst` fails (listed in `dv/known_failures.txt`), because near
  the coupling bound the block's R differs from the R of `numpy.linalg.qr`
  by up to 1.08e-3, above the 2^-11 limit of that forward check. Q R with
  the block's own factors stays within 2.87e-5 in every row.
- On channels of condition number 10 to 1,000 MMSE-SIC has 1 to 26 lanes
  per point whose sign differs from float MMSE-SIC where the float LLR is
  1 LSB or more, and K-best has up to 15 such lanes per point at condition
  number 100, 40 to 54 dB, and one on the reduced build with mixed
  modulations. A decision or a list choice that float max-log makes by less
  than one LSB can go the other way in the block and move the LLRs of later
  streams by far more. The float study (`make study`) shows float K-best
  itself changing up to 51 signs when the received vector moves by 10^-3
  sigma at condition number 100 and 1,000.
- At condition number 1,000 K-best also misses the gain rule at some
  points, with gains down to 0.890 and up to 47 opposite signs per point
  from 40 to 60 dB, as the float study of the formats predicts
  (`doc/kbest_study.rst`). MMSE-SIC misses it at one point, 0.924 at 60 dB
  on the reduced build.
- Twelve `top_sinr_cap*` lines waive exactly these checks in
  `dv/known_failures.txt`, with their figures: the MMSE-SIC sign rule, the
  one MMSE-SIC gain, and the K-best checks at the listed points. Every other
  check of those lines, including every MMSE check, fails the test as
  anywhere else. K-best and MMSE hold the rule at condition number 10 and on
  unitary channels from 40 to 60 dB, and MMSE everywhere.
- The QR takes sigma of the tone into its sigma rows with 16 fractional bits
  of full scale, so from 50 dB on that sigma has five to seven significant
  bits. The float study attributes most of the opposite signs at condition
  number 1,000 to it. A more precise sigma for the QR (from the noise-unit
  sigma) is not built.
- The edge tests of the tree search count an exactly met residual only on
  tones where the tone exponent plus the noise shift is at most 7, because
  above that one code of y moves the noise-unit y' by more than one code and
  no stimulus can meet every residual exactly.
- The duplicates tool still reports repeated code, because what is left
  pairs by shape (port lists, test set-up blocks, STA loops in two tools,
  the Q and R read-request registers of `hl_tbuf`, the global power
  connections of the unit and block grid scripts, the two window instances
  of `hl_enum_axis` and the port list of `hl_enum_window_nofar`, which
  differ only in the module they name). The noise-shift hold
  chain is written twice, in `hl_qrd_post_smat` and `hl_qrd_post_snr`, with
  a last tap one cycle apart, where one chain with two taps would do.
- `.ci/run` has not run on two cores with the current tests. Its steps
  took 11,555 s of CPU time on four cores beside two layout runs (55 min
  29 s of wall time, above the half-hour aim), so on two cores it is
  expected at well over an hour and a half, and has not been shown to stay
  under the two-hour limit.
- Coverage is measured on the full-size builds and the unit testbenches,
  so the tests of the reduced build add nothing to it.
- BC hold is up to -2.3 ps before clock tree synthesis in `make synth`,
  because hold is repaired in layout only.
- The top of the joined timing is not buffered, so `rst_n` drives the reset
  pins of the ten unit models from the port (70.7 fF, 505.8 ps of slew
  against a limit of 320 ps, the only slew violation of the join). The
  reset figures of `make synth-join` are therefore pessimistic by up to
  about 229 ps, the delay of that net.
- The accuracy test counts a zero LLR as a wrong bit, so the 6 to 37 zero
  LLRs per K-best point give the gap of 1.02 to 1.07 to the float K-best.
- The bank drain and output order proofs are bounded (depths 60 and 53,
  where a wrap of the output buffer needs 174), because deeper runs and pdr
  did not finish and the induction invariants are not written.
- The merge proof assumes the child order of the enumerator and models the
  gather, so the KSEL cut, the path gather and
  `K_MAX` 8 and 16 are checked in simulation only.
- The gate-level checks run with zero delays on the reduced synthesis
  netlist and one short test, so they check function and reset and not
  timing or the layout netlists.
- Three planted faults (M17, M32, M43) are waived as equivalent, one more
  than the limit of two. Each has a passing eqy proof, so no test can catch
  any of them. M17 is listed on the `mutants_waived` line of
  `dv/known_failures.txt`, and `make mutants` fails when a waiver past the
  limit is not listed there.
- The eqy proofs of the waived planted faults cover the parameter sets
  that the three builds of `syn/elab.tcl` give the instances, so another
  `K_MAX` (8) or stream count is not proved.
- About 100 port and signal widths are still written as numbers (for example
  the pointers of `hl_qrd_post`).
- Seventeen test programs of `dv/tests.txt` run on the full-size builds
  only, among them `regs`, `throughput_tree`, `mode_swap_b2b`,
  `mode_swap_tree`, `sop_truncated`, `wait_long`, `cover_banks`, `no_counter`
  and the BER points. On the reduced build `unused_set` has two sets of the
  same geometry (2x2), so a swap to the wrong bank shows there only through
  the channel contents.
- A unit timing model left over from an earlier `make synth` passes the
  report if the STA log beside it is from that run too, because nothing
  compares the model with the unit netlist beyond the make stamps.
