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
 s_rx  -> hl_rot (admission, y' = Q^H y) -> hl_lin (MMSE, MMSE-SIC)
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
| throughput | one vector every two cycles | 0.5000 vectors per cycle | `make test` (`top_latency`) |
| QR element error | at most 2^-12 up to condition number 1,000 | 3.4e-5 | `make test` (`unit_qrd`) |
| QR rate | one tone every four cycles | 4.00 cycles per tone | `make test` (`unit_qrd`) |
| BER against exhaustive max-log at K = 16 | at most 1.3 | not measured, K-best not built | |
| line and branch coverage of `rtl/` | 90 % | 100 % and 100 %, every cover point hit | `make coverage` |
| planted faults | every one caught or proved equivalent | 29 caught, 1 equivalent and waived | `make mutants` |

Synthesis of each unit alone on ASAP7 at 320 MHz, slow corner (WC), before
placement (`make synth-unit`):

| unit | cells | worst setup slack |
|---|---|---|
| `hl_csi` | 18,567 | +646.9 ps |
| `hl_qrd_post` | 134,141 | +1,066.7 ps |
| `hl_tbuf` (256 tones) | 6,495 | +384.8 ps |
| `hl_rot` | 83,936 | +306.7 ps |
| `hl_lin` | 104,433 | +407.3 ps |
| `hl_llr` | 261,956 | +1,401.8 ps |
| `hl_out` | 976 | +1,172.0 ps |
| `hl_ctl` | 2,124 | +801.3 ps |

`make pnr PARTS=hl_ctl` takes the `hl_ctl` partition at 256-tone banks
through the whole flow: every net routed, no router DRC violation, setup
+568.0 ps and hold +4.6 ps at WC, setup +931.7 ps and hold +21.1 ps at BC.

## Known issues

- The K-best detector (`hl_enum`, `hl_kbest`, list LLRs) is not built. MODE
  DET = 2 is refused with PSLVERR, so the tree latency, the accuracy target
  and the tree-to-linear gap are not measured.
- The tree-to-linear gap: the first linear vector after a tree packet waits
  until 82 cycles after the last tree admission, so one vector every two
  cycles is not met across that mode change.
- `make synth` of the full design has not run, and `hl_qrd_core` has no
  synthesis figure yet. `make pnr` has run only the `hl_ctl` partition. The
  partition list splits `hl_rot`, `hl_lin`, `hl_llr` and `hl_qrd` into
  submodules, which leaves their glue logic out of every partition.
- No gate-level simulation of a synthesized netlist has run.
- Several units are larger than the plan's budgets: `hl_rot` 83,936 cells
  (45,000), `hl_lin` 104,433 (30,000), `hl_llr` 261,956 (50,000).
- `hl_qrd_core` does not skip rotations of known zeros. It shares 78 CORDIC
  units over the four cycles of a tone.
- The normalized R (`rtil`, Q4.16) saturates at 8 for strongly coupled
  columns. The QR test saw it on 6 parts out of 1,230 tones at condition
  numbers of 30 and above, and none over 2,000 i.i.d. Rayleigh tones. The
  linear estimates of such tones lose accuracy.
- The bounded formal proofs (bank drain count to depth 60, output order to
  depth 56) cover few drain transitions and never wrap the output buffer.
