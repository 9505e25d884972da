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

`.ci/run` installs what is missing and runs the same three targets. `make
test` builds every unit testbench and the top-level testbench with Verilator
5.052 from random initial state with assertions on, runs the test list
`dv/tests.txt`, prints every measured figure and ends with a
`N passed, N failed` line.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| latency, MMSE and MMSE-SIC | at most 48 cycles, constant | 44 cycles over 100,000 vectors, no variation | `make test` (`top_latency`) |
| throughput | one vector every two cycles | 0.5000 vectors per cycle | `make test` (`top_latency`) |
| QR element error | at most 2^-12 up to condition number 1,000 | 3.4e-5 | `make test` (`unit_qrd`) |
| QR rate | one tone every four cycles | 4.00 cycles per tone | `make test` (`unit_qrd`) |
| BER against exhaustive max-log at K = 16 | at most 1.3 | not measured, K-best not built | |

## Known issues

- The K-best detector (`hl_enum`, `hl_kbest`, list LLRs) is not built. MODE
  DET = 2 is refused with PSLVERR, so the tree latency, the accuracy target
  and the tree-to-linear gap cannot be measured yet.
- The tree-to-linear gap: the first linear vector after a tree packet waits
  82 cycles after the last tree admission, so one vector every two cycles is
  not met across that mode change.
- `make synth`, `make pnr`, `make coverage`, `make formal` and `make mutants`
  results are not yet part of CI.
