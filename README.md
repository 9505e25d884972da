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
  factors so that the receive path needs no divider.
- Two channel banks of 2,048 tones in single-port SRAM macros, swapped by set
  id at symbol boundaries, with a written map per bank.
- `s_rx` admission with credits, per-class outstanding limits and the bank
  rules, and y' = Q^H y with eight complex multipliers.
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
`N passed, N failed` line. `.ci/run` installs what is missing and runs
`make lint elab formal mutants coverage` and then `make test`, and prints
the combined count.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 2,048-tone and 256-tone builds |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | unit and top-level tests, measured figures |
| `make formal` | SymbiYosys proofs of admission, bank ownership, output order and registers |
| `make mutants` | the 30 planted test bugs of `dv/mutants.tsv`, each applied to a copy of the tree |
| `make coverage` | line, branch and cover-point coverage of `rtl/` over every test |
| `make synth-unit UNIT=<module>` | one unit through synthesis and timing on ASAP7 |
| `make synth`, `make pnr` | the full design and the layout partitions, see below |
| `make study` | float study of the K-best search, `doc/kbest_study.rst` |

`make synth`, `make synth-unit` and `make pnr` need the OpenROAD flow scripts
with `FLOW_HOME` set and are not part of CI.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| latency, MMSE and MMSE-SIC | at most 48 cycles, constant | 44 cycles over 100,000 vectors, no variation | `make test` (`top_latency`) |
| latency, K-best, 4x4 4096-QAM, K = 16 | at most 128 cycles, constant | 127 cycles over 100,000 vectors, no variation | `make test` (`top_latency_tree`) |
| throughput, linear and tree modes | one vector every two cycles | 0.5000 vectors per cycle in both classes and across a linear-to-tree change | `make test` (`top_latency`, `top_latency_tree`, `top_throughput_tree`) |
| BER of K-best at K = 16 over exhaustive max-log, preselection off | at most 1.3 | 4x4 16-QAM 1.023 at 1e-2 and 1.025 at 1e-3, 3x3 64-QAM 1.095 at 1e-2 and 1.051 at 1e-3 | `make test` (`top_ber_*`) |
| the same, preselection on | at most 1.3 | 1.062, 1.050, 1.095 and 1.074 | `make test` (`top_ber_*`) |
| QR element error | at most 2^-12 up to condition number 1,000 | 3.4e-5 | `make test` (`unit_qrd`) |
| QR rate | one tone every four cycles | 4.00 cycles per tone | `make test` (`unit_qrd`) |
| line and branch coverage of `rtl/` | 90 % | 95.3 % and 95.9 %, every cover point hit | `make coverage` |
| planted faults | every one caught or proved equivalent | 36 of 38 caught, 2 equivalent and waived | `make mutants` |

The accuracy points use one seed each and at least 200 bit errors of the
exhaustive detector, see `doc/verification.rst` for the SNRs, vector counts
and spread.

Synthesis of each unit alone on ASAP7 at 320 MHz, slow corner (WC), before
placement (`make synth-unit`). The rows for `hl_qrd_post`, `hl_lin` and
`hl_llr` were measured before the tree search changed those units (raw R in
the record, yt signs, list LLRs) and have not been run again.

| unit | cells | worst setup slack |
|---|---|---|
| `hl_csi` | 18,567 | +646.9 ps |
| `hl_qrd_post` (before the raw R field) | 134,141 | +1,066.7 ps |
| `hl_tbuf` (256 tones) | 6,495 | +384.8 ps |
| `hl_rot` | 83,936 | +306.7 ps |
| `hl_lin` (before the yt signs) | 104,433 | +407.3 ps |
| `hl_enum` (4 children, preselection hardware) | 55,417 | +1,589.5 ps |
| `hl_kbest_merge` (merge of one level, `K_MAX` 16) | 80,645 | +1,018.0 ps |
| `hl_llr` (before the list LLRs) | 261,956 | +1,401.8 ps |
| `hl_out` | 976 | +1,172.0 ps |
| `hl_ctl` | 2,124 | +801.3 ps |

`make pnr PARTS=hl_ctl` takes the `hl_ctl` partition at 256-tone banks
through the whole flow: every net routed, no router DRC violation, setup
+568.0 ps and hold +4.6 ps at WC, setup +931.7 ps and hold +21.1 ps at BC.

## Known issues

- The tree-to-linear gap: the first linear vector after a tree packet waits
  until 85 cycles after the last tree admission, so one vector every two
  cycles is not met across that mode change.
- `make synth` of the full design has not completed, and `hl_kbest`,
  `hl_qrd_core` and the reworked `hl_llr` have no synthesis figure. `make pnr`
  has run only the `hl_ctl` partition. The partition list splits `hl_rot`,
  `hl_lin`, `hl_llr` and `hl_qrd` into submodules, which leaves their glue
  logic out of every partition, and it has no partition for `hl_enum` or
  `hl_kbest` yet.
- The top-level parameters `MAX_STREAMS` and `MAX_RX` do not size the
  datapath units. `K_MAX` sizes `hl_kbest`, `hl_enum` and the list LLRs, and
  their unit tests run at `K_MAX` 4, but the top level is tested only at
  `K_MAX` 16.
- No gate-level simulation of a synthesized netlist has run.
- Units larger than the plan's budgets: `hl_rot` 83,936 cells (45,000),
  `hl_lin` 104,433 (30,000), `hl_llr` 261,956 (50,000) before the list LLRs.
  Generic Yosys counts, not ASAP7 cells, put the reworked `hl_llr` at about
  490,000 and the root enumerator with 16 children at about 380,000, so
  `hl_kbest` with `hl_enum` (budget 500,000) and `hl_llr` are expected to be
  over budget as well. The enumerator's squarers and the list LLR
  multipliers are the largest parts.
- `hl_qrd_core` does not skip rotations of known zeros. It shares 78 CORDIC
  units over the four cycles of a tone.
- The normalized R (`rtil`, Q4.16) saturates at 8 for strongly coupled
  columns. The QR test saw it on 6 parts out of 1,230 tones at condition
  numbers of 30 and above, and none over 2,000 i.i.d. Rayleigh tones. The
  linear estimates of such tones lose accuracy. The tree search uses the raw
  R field `roff`, which cannot saturate, and its preselection signs come from
  yt, which does not depend on `rtil`.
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
