Verification
============

The block is checked against one bit-exact transaction-level model,
``hl_model`` in ``dv/model/``, written in SystemVerilog classes from
``doc/interface.rst`` without reference to the RTL. The top-level testbench
drives every port of ``hl_mimo``, hands each transfer to the model and
compares every ``m_llr`` beat with the model's prediction. Unit testbenches
exist where a unit is hard to reach from the top or where an error figure is
measured. A seeded NumPy model in ``dv/py/`` gives channels with chosen
condition numbers, ``numpy.linalg.qr`` references, exhaustive max-log
detection and the float study of the K-best search.

Everything below runs in ``make test`` unless it says otherwise. Every build
uses Verilator 5.052 with ``--assert``, ``--x-initial unique`` and
``--x-assign unique``, and every run uses ``+verilator+rand+reset+2``, so
flops and memories start from random values.

Top-level testbench
-------------------

The testbench in ``dv/tb/`` is built from plain classes: drivers for
``s_csi``, ``s_rx`` and APB with random gaps, an ``m_llr`` sink with random
and long stalls, a channel generator, the scoreboard, a cycle watchdog and a
per-cycle admission predictor. The predictor computes ``s_rx_tready`` from
the flow-control rules of the specification (reset, the two-cycle slot, the
outstanding count, the class gap, the bank rules and ``SWAP_WAIT``) and flags
every cycle in which the design differs. Latency is measured from handshake
to handshake for every vector admitted while ``m_llr_tready`` stays high.

The model is untimed, so the testbench passes it the BANK register content
at the start of the cycle of each transfer. Status bits and counters are
compared with the model once the block is idle, at the end of every test.
Other registers are compared on every read.

``irq`` is checked in every cycle outside reset. It must never be high when
IRQ_ENABLE was zero in the cycle before, it may fall only two cycles after a
write to STATUS or IRQ_ENABLE, in the cycle after a STATUS read it must equal
the enabled bits of the value read, and after 32 idle cycles it must equal
the model's enabled STATUS bits.

Three builds are used: the full size with 2,048-tone banks, the full size
with 256-tone banks, and the reduced layout build (two streams, two receive
chains, ``K_MAX`` 4, 256-tone banks). The size arguments on a line of
``dv/tests.txt`` (``+MAX_STREAMS``, ``+MAX_RX``, ``+K_MAX``, ``+BANK_TONES``)
choose the build, and the stimulus stays within the build's limits unless a
test goes past them on purpose. Tests ending in ``_small`` run on the reduced
build.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - content
   * - ``smoke``
     - One 4x4 16-QAM set and one MMSE packet.
   * - ``random_linear``
     - Many sets and packets, one to four streams, ``nrx`` at least ``nss``,
       mixed modulations, MMSE and MMSE-SIC, random gaps and stalls, four
       seeds, one on the 256-tone build.
   * - ``latency``
     - 100,000 MMSE vectors with ``m_llr_tready`` high. Prints the latency
       (constant, at most 48) and the throughput.
   * - ``stall_release``
     - The decoder stalls until admission stops at 32 outstanding vectors and
       then releases. Every vector admitted while ready stays high has the
       class latency.
   * - ``mode_swap_b2b``
     - Mode changes and bank swaps at back-to-back packet boundaries while the
       decoder stalls, two seeds.
   * - ``two_sets``
     - Two sets loaded before the first packet, which names the second.
   * - ``reset_mid``
     - Reset in mid-symbol with the upstream continuing. Beats leave as error
       vectors until the next packet, which is detected correctly. A transfer
       is made on ``s_csi``, ``s_rx`` and APB in the first accepting cycle
       after reset, and ``m_llr_tvalid`` stays low until then.
   * - ``malformed_csi``
     - Bad tone index on the ``tlast`` beat followed by a good set and packet,
       a tone change inside a tone, a geometry change and ``nrx`` below
       ``nss``.
   * - ``unwritten``
     - A narrow set after a wide one and after reset, asking for tones the
       reading set did not write, from random initial memory. Both builds.
   * - ``missing_tlast``
     - A symbol without ``s_rx_tlast``. One symbol is lost, later packets are
       correct.
   * - ``unused_set``
     - A set whose packet never comes is discarded by the next swap.
   * - ``corners``
     - Rank-deficient H, zero columns, noise variance zero and full scale,
       saturated samples with single-stream BPSK, two seeds.
   * - ``regs``
     - Register reset values, every PSLVERR case, W1C, counters, COMMIT and
       CANCEL, the interrupt, and KSEL and PRESEL kept whatever DET is.
   * - ``reset_csi_then_packet``
     - A reset between a set and its packet. The packet's swap waits, and a
       newer set becoming ready ends the wait with an error vector.
   * - ``discard``
     - A dropped packet leaves its set ready. The next set's first beat with
       ``discard`` frees it.
   * - ``sop_truncated``
     - A symbol aborted without ``tlast``, then a ``sop`` beat with a new mode
       and set. The new mode and set apply.
   * - ``drain_busy``
     - A swap while the old bank still has vectors in flight under a decoder
       stall. A waiting set cannot claim that bank until they have all left.
   * - ``cover_modes``
     - Every pair of ``nss`` and ``nrx`` with ``nrx`` at least ``nss``, seven
       modes each, so that every modulation lands on every stream under both
       detectors.
   * - ``cover_banks``
     - Rule-3 waits that free an older set and end when their set arrives,
       that end at once on a newer set, and that give up after ``SWAP_WAIT``,
       and both banks ready with one set id after a reset.
   * - ``wait_long``
     - A rule-3 wait of 70,000 cycles with ``SWAP_WAIT`` at 0, then a write
       of 0xFFFF. The wait count stops at its top value, so the beat gives up
       at once.
   * - ``random_tree``
     - K-best traffic with every K, preselection on and off, one to four
       streams and mixed modulations from BPSK to 4096-QAM, random gaps, and
       decoder stalls on every other packet so that the others show the
       constant latency. Three seeds, one on the 256-tone build.
   * - ``random_mixed``
     - MMSE, MMSE-SIC and K-best packets in random order with bank swaps in
       between, two seeds.
   * - ``latency_tree``
     - 100,000 vectors of 4x4 4096-QAM at K = 16 with ``m_llr_tready`` high.
       Prints the tree latency (constant, at most 128) and the throughput.
   * - ``throughput_tree``
     - Rate in tree mode at K = 16 and K = 4, across a linear-to-tree and a
       tree-to-tree change, and the gap back to a linear packet.
   * - ``stall_tree``
     - The decoder stalls until tree admission stops at 64 outstanding
       vectors, then releases.
   * - ``no_counter``
     - K = 4 with 4096-QAM at high SNR and SCALE 0, so every nonzero lane is a
       bit without counter-hypothesis. Checks the clip value and its sign
       against the transmitted bit, independently of the model.
   * - ``mode_swap_tree``
     - Mode changes and bank swaps at back-to-back packet boundaries while the
       decoder stalls, with tree packets on both sides and mixed with linear
       ones, two seeds.
   * - ``corners_tree``
     - Rank-deficient H, zero columns, noise variance zero and full scale, and
       saturated single-stream BPSK, in tree mode.
   * - ``coupled``
     - Channels built as U diag V^H with condition numbers from 100 to 1,000,
       each set read by MMSE, MMSE-SIC and K-best.
   * - ``limits_small``
     - At the reduced size: CONFIG, every KSEL above ``K_MAX`` refused for
       every DET and through a byte-strobe merge, nine sets with ``nss`` or
       ``nrx`` above the build (``CSI_GEOM``, error vectors in order), correct
       sets before and after, tones at and above 256.
   * - ``smoke_small``, ``random_linear_small``, ``random_tree_small``,
       ``random_mixed_small``, ``cover_modes_small``, ``coupled_small``,
       ``latency_small``, ``latency_tree_small``, ``stall_tree_small``
     - The tests of the same name at the reduced size. The tree latency test
       runs 20,000 vectors.
   * - ``ber_*``
     - The accuracy points, below.
   * - ``stress``, ``stress_small``, ``stress_small_b``
     - Long random traffic from ``dv/tb/hl_tests_stress.sv``. Linear and
       tree packets in random order with every modulation, every legal
       KSEL and preselection on and off, refused MODE, MODULATION and LLR
       writes (DET 3, code 7, CLIP 0, and KSEL above ``K_MAX`` on the
       reduced build), ``nrx`` below ``nss``, sets that are never read,
       discards, framing errors, tones not written, saturated samples, four
       decoder stall profiles and IRQ_ENABLE changed during traffic. On the
       reduced build also sets above its size (``CSI_GEOM``) and tones at
       or above ``BANK_TONES``.
   * - ``mode_race``, ``mode_race_small``
     - Writes to MODE, MODULATION and LLR (legal and illegal, random
       strobes), COMMIT, CANCEL and both, and reads of CTRL, MODE, STATUS
       and the active set, issued without waiting for the pending set to be
       taken, against one-symbol packets, some without ``tlast``. Every
       ``PSLVERR`` and every read but STATUS is compared with the model.
   * - ``mode_race_nowr``, ``mode_race_nowr_small``
     - The same with ``+NO_WRITE_RACE``, where a write to MODE, MODULATION
       or LLR becomes a read while the set is armed.
   * - ``write_meets_sop``, ``write_meets_sop_small``
     - A write to MODE, MODULATION or LLR a few cycles before, in and after
       the cycle of a ``sop`` beat that takes the armed set. The write must
       be refused up to and in the ``sop`` cycle and taken after it. Checks
       ``PSLVERR``, the register read back and the active set, and fails
       when no write to a register lands in the ``sop`` cycle.
   * - ``sigma_range``
     - Channel amplitudes from near full scale down to 2^-16 of it, columns
       of unequal power, degenerate channels and noise variance codes at
       their extremes (zero with any exponent, the smallest, full scale,
       codes that clamp sigma). Each set is read by all three detectors and
       the registers are compared with the model after every set. Prints
       the ``CSI_CLAMP`` and ``RANK`` counts.
   * - ``csi_b2b``, ``csi_b2b_small``
     - Channel sets queued back to back at the full ``s_csi`` rate, each
       packet swapping to the next set. Some sets first write decoy records
       that a repeated tone overwrites, and later beats carry random noise
       variance and ``discard``, which are ignored. Checks the four-cycle
       tone pacing and prints the tone spacing.
   * - ``err_mix``, ``err_mix_small``
     - Error vectors of every cause in linear and tree traffic with stalls:
       tones not written, tones at or above ``BANK_TONES`` (reduced build),
       rule-4 beats first in and inside a symbol, rule-3 waits given up at
       once on a newer set and after ``SWAP_WAIT``, ``sop`` error vectors
       that apply the armed set, ``sop`` and ``swap`` not on the first beat,
       symbols without ``tlast`` and saturated samples on error vectors.
   * - ``discard_swap``, ``discard_swap_small``
     - Two ready sets after a reset, and a third set with ``discard`` on
       its first beat presented at nine offsets around a swap to one of
       them, one offset in the same cycle. Checks that the other ready set
       is freed in every case, and fails when no offset meets the swap.
   * - ``reset_stress``, ``reset_stress_small``
     - Random traffic of both classes with resets at random times while
       vectors are in flight, sets are written and the decoder stalls.
   * - ``age_window``, ``age_window_small``
     - One ready set Y and a rule-3 swap to Y + d for d = 1 to 15 with
       ``SWAP_WAIT`` 40. Checks that Y is freed with ``SET_DISCARD`` for d
       up to 8 and kept for d of 9 and above, and that ``SWAP_GIVEUP`` is
       set in every case.
   * - ``bank_ready_read``, ``bank_ready_read_small``
     - 24 channel sets of one to eight tones, each followed by a swap beat
       whose first tone is the last record the set writes, under MMSE,
       MMSE-SIC and K-best in turn. In half the cases the beat is presented
       while the set is written and waits under rule 3. In the others the
       driver holds it back until the first cycle in which BANK shows the
       set ready, where rule 2 takes it. Every beat must be admitted in that
       first ready cycle. Six sets first write a decoy record of their last
       tone, which the last record overwrites. Prints the number of cases
       of each kind.
   * - ``out_buffer_read``, ``out_buffer_read_small``
     - Full-rate linear and then tree traffic under 300 and 100 short
       ``m_llr_tready`` stalls, each followed by enough ready cycles to
       clear the backlog. The last late beat then leaves in the cycle before
       the next vector is due, and that vector leaves at exactly its
       latency. A tree phase then fills the output buffer to 64 vectors and
       releases one beat, now and then two, every 40 to 56 cycles, so that
       the buffer holds 60 or more while well over 64 vectors pass through
       it. The test fails below 150 linear and 50 tree beats that leave at
       their latency right behind the beat before, and when fewer than 129
       beats in a row leave with 60 or more vectors in the buffer. Prints
       both counts.
   * - ``out_ready_edges``, ``out_ready_edges_small``
     - Ready patterns on an empty or nearly empty output buffer, for both
       classes. ``m_llr_tready`` is low for one or two cycles in exactly the
       cycle the first of one to six vectors arrives. One-cycle ready pulses
       every two, three and five cycles run at two phases over 40 vectors
       at full rate and at one vector every three cycles, period two being
       the toggle of every cycle. Eight patterns of one-cycle pulses fall
       before, at and after the arrival of a single vector. Every departure
       is compared with the cycle the ready log gives, and the test fails
       when a pattern misses its corner.
   * - ``out_fill_levels``, ``out_fill_levels_small``
     - The sink stays low until the buffer holds 1, 2, limit - 1 and limit
       vectors of one class (31 and 32 linear, 63 and 64 tree), then opens
       for good in the cycle the last of them arrives or in the one after.
       Admission must stop at the class limit, and every vector admitted
       after the release must leave at exactly its latency.
   * - ``out_class_change``, ``out_class_change_small``
     - Class changes while the sink is low. A tree packet past the tree
       limit with a linear packet waiting behind it for credits and the
       class gap, released when the buffer is full or 100 cycles later, at
       full rate or with a ready pulse every three cycles. A short tree
       burst with a linear packet admitted behind it during the stall,
       released with none, one, two or five linear vectors in the buffer,
       ready high or toggling. A linear packet with tree vectors behind it.
       Where both classes are in the buffer at the release, the first beat
       of the new class must leave in the next ready cycle after the last
       beat of the old.
   * - ``out_latency_hold``, ``out_latency_hold_small``
     - 4,000 vectors in linear and tree packets at full rate under random
       sink stalls of 1 to 90 cycles. Every vector whose ``m_llr_tready``
       stayed high from its admission to its due cycle must leave at
       exactly its latency, and at least 200 of each class must do so.
       Prints the count and latency range per class.
   * - ``bank_read_corners``, ``bank_read_corners_small``
     - Six rounds. Each leaves vectors in the output buffer or in flight
       and resets. A beat and a set are presented in the first cycle after
       the reset, which must take both, and the beat leaves as an error
       vector with the sink low in its arrival cycle. The swap beat to the
       set, whose first tone is the last record the set writes, is held
       back to the first cycle BANK shows the set ready and must be
       admitted there. After a second reset two ready sets are read by
       back-to-back symbols that each swap, the second swap two cycles
       after the last beat before it. Six more sets follow, each read by a
       symbol that swaps to it and either waits under rule 3 or is held
       back, and must be admitted in the first ready cycle of its set.
       Every third set first writes a decoy record of its last tone.
   * - ``edges_tree_ties``, ``edges_tree_ties_small``
     - K-best vectors aimed with the model's record of their tone, so that
       for one path of the tree the residual at every level lies exactly
       between two levels, on an inner or the outermost level, at zero, or
       half or one spacing outside the outermost level. The aim solves the
       rotation for the wanted yr and then searches the last codes of the
       samples. Every modulation on every stream count of the build, K = 4
       and ``K_MAX``, preselection on and off, well-conditioned,
       near-singular, rank-deficient and weak-column channels, low and high
       noise. The test runs the model's search once more for each vector
       and counts the residual of every parent of the final list by class.
       It fails when a modulation never has a residual between two levels,
       on an inner level (where the axis has one), on the outermost level or
       outside it, and when fewer than a quarter of the aimed vectors meet
       every residual exactly. Prints the counts.
   * - ``edges_tree_far``, ``edges_tree_far_small``
     - K-best vectors from points outside the constellation on every axis
       or on one stream, from opposite edges, from full-scale samples, and
       aimed below the root past the distance cap, by the sum of an
       outermost path on the opposite side. Channels are those of
       ``edges_tree_ties``, scaled down by 2^-3 to 2^-6 with their noise, so
       that the rotated vector can reach its limit. Counted as in
       ``edges_tree_ties``. Fails when a modulation never has a residual
       outside the outermost level, and when no residual passes the cap, no
       child window is partly capped or none is wholly capped.
   * - ``sinr_cap``, ``sinr_cap_small``
     - 4096-QAM vectors on scaled unitary channels at nine SNRs from 30 to
       60 dB, read by MMSE and by K-best at ``K_MAX``, each compared with
       the model and with a float max-log LLR. See the LLR scale section
       below.
   * - ``random_linear_d``, ``random_tree_c``, ``random_mixed_c``,
       ``mode_swap_tree_c``, ``coupled_b``, ``random_linear_small_c``,
       ``random_tree_small_c``, ``random_mixed_small_b``
     - The tests of the same name without the suffix, with further seeds.

LLR scale above the SINR cap
----------------------------

The SINR field of the record is Q14.10 and stops at 2^24 - 1, about
42.1 dB, and isig2 stops at 2^24 - 1 in Q16.8, which caps 1/sigma^2 of the
normalized channel at 65,536. Above either cap the LLRs of the detector
that uses it come out smaller than max-log gives. The specification
defines both formats and sets no bound on the LLR error against a float
detector, so ``sinr_cap`` measures the loss and fails only on what the
specification requires: every beat equal to the model, no lost or error
vector, and enough lanes to form each figure.

A pre step (``dv/py/sinr_stim.py``) draws 4x4 channels (2x2 at the reduced
size) as a random unitary matrix times a fixed gain, so every stream has
the same post-detection SINR, equal to the SNR. Each point has 48 vectors
(96 at the reduced size) of uniform 4096-QAM symbols, and each tone carries
its own noise variance code. The float references are the max-log LLR of
the unbiased MMSE estimate with its float SINR, and the float K-best of
``dv/py/hl_float.py`` at the same K without preselection, both on the
quantized channels and vectors. Every point is a packet per detector with
the largest SCALE from 1.0 to 8.0 that keeps most of its LLRs below the
clip. K-best starts at 36 dB, because at 30 dB its list holds a
counter-hypothesis only for bits whose float LLR is below about 1.5, too
small for a ratio after rounding.

The post step (``dv/py/sinr_report.py``) prints per detector and point the
gain, the sum of the block LLRs over the sum of the float LLRs at the
packet's SCALE, over the lanes the block did not clip and where the float
LLR is at least 8. Beside it stand the gain that the field caps alone
predict (the SINR cap for MMSE, the isig2 code of the quantized sigma for
K-best) and the residual of the block against the float LLR times that
prediction. Measured at full size (``make test``, ``top_sinr_cap``):

.. list-table::
   :header-rows: 1

   * - SNR
     - MMSE gain
     - MMSE from the caps
     - K-best gain
     - K-best from the caps
   * - 30 dB
     - 1.000
     - 1.000
     - not sent
     -
   * - 36 dB
     - 1.000
     - 1.000
     - 0.996
     - 1.000
   * - 40 dB
     - 1.001
     - 1.000
     - 0.992
     - 1.000
   * - 42 dB
     - 1.001
     - 1.000
     - 0.999
     - 1.002
   * - 44 dB
     - 0.652
     - 0.652
     - 1.000
     - 1.004
   * - 46 dB
     - 0.413
     - 0.413
     - 0.996
     - 1.001
   * - 48 dB
     - 0.259
     - 0.259
     - 0.826
     - 0.828
   * - 54 dB
     - 0.066
     - 0.066
     - 0.209
     - 0.211
   * - 60 dB
     - 0.017
     - 0.017
     - 0.054
     - 0.055

The MMSE LLRs follow min(1, 16,384 / SINR) to the third decimal, with a
residual of 0.3 LSB rms and at most 0.7 LSB, which is the rounding of the
LLR. At 60 dB they are 17.7 dB low. The K-best LLRs lose nothing up to
46 dB on these channels, where the tone exponent puts the isig2 cap near
47 dB, and follow the isig2 code above it, 12.7 dB low at 60 dB. Their
residual is 2.3 to 4.6 LSB rms and at most 9.3 LSB, from the fixed-point
metrics and from lists that differ from the float search. The block wrote
5 zero LLRs and one of opposite sign at 36 dB and two of opposite sign at
40 dB where the float K-best LLR is at least 1. The reduced build gives the
same MMSE gains within 0.001, and K-best gains of 0.986 to 0.993 up to
46 dB, 0.812 at 48 dB and 0.052 at 60 dB. Only one seed, one channel power
and well-conditioned channels have run. With Rayleigh channels the SINR
differs per stream and the isig2 cap moves with the tone exponent.

Accuracy
--------

The requirement is that at K = 16 the uncoded BER of the block is at most
1.3 times that of an exhaustive floating-point max-log detector, on i.i.d.
Rayleigh channels, at the SNRs where that detector reaches 1e-2 and 1e-3.
Each point is one top-level test, ``ber_<geometry>_<target>``, with its own
seed, run on the 2,048-tone build.

A pre step (``dv/py/ber_stim.py``) writes the stimulus into the run folder
from the seed. It sweeps the exhaustive detector in 1 dB steps with at least
100 bit errors per step and interpolates the SNR of the target BER, which
puts the point within about 0.2 dB of it. It then draws vectors in chunks of
500 until the exhaustive detector has made 200 bit errors. Every vector has
its own channel, with uniform symbols and complex Gaussian noise, and the SNR
is the symbol energy of one stream over the noise variance of one receive
chain. Channel entries have a power of 0.06 / ``nss`` of full scale, so the
received samples almost never clip. The channels go in on ``s_csi`` with
their noise variance, so the block's own normalization and QR are measured
too. The exhaustive, float K-best, MMSE and MMSE-SIC decisions of
``dv/py/hl_float.py`` are computed on the same quantized channels and
vectors. The float K-best search applies preselection at the root level
only, as the block does.

The test sends every channel set once per detector: K-best at K = 16 without
and with preselection, then MMSE and MMSE-SIC, all with SCALE 8.0 and
CLIP 127. It writes the sign of every LLR lane, and a post step
(``dv/py/ber_report.py``) counts the bit errors. A negative LLR decides 1
and a positive one 0. A zero LLR counts as a wrong bit, and so does every
lane of an error vector, so the figure can only err against the block. Per
detector the post step prints a ``FIGURE`` line with the ratio to the
exhaustive BER, the bit-error and zero-LLR counts, and the BER of the same
detector in the float model with the ratio of block to float. The test fails
when either K-best ratio is above 1.3. The linear detectors are there for
information.

Measured on the current block, bit errors with the ratio to the exhaustive
detector in parentheses:

.. list-table::
   :header-rows: 1

   * - point
     - SNR
     - vectors
     - exhaustive
     - block K-best
     - block K-best, presel.
     - float K-best
     - float K-best, presel.
   * - 4x4 16-QAM, 1e-2
     - 12.59 dB
     - 1,500
     - 260
     - 266 (1.023)
     - 276 (1.062)
     - 254 (0.977)
     - 264 (1.015)
   * - 4x4 16-QAM, 1e-3
     - 16.18 dB
     - 11,500
     - 201
     - 206 (1.025)
     - 211 (1.050)
     - 193 (0.960)
     - 198 (0.985)
   * - 3x3 64-QAM, 1e-2
     - 21.42 dB
     - 1,000
     - 201
     - 220 (1.095)
     - 220 (1.095)
     - 215 (1.070)
     - 215 (1.070)
   * - 3x3 64-QAM, 1e-3
     - 25.88 dB
     - 12,500
     - 215
     - 226 (1.051)
     - 231 (1.074)
     - 222 (1.033)
     - 227 (1.056)

All four points pass. The exhaustive BER on the test vectors is 1.08e-2,
1.09e-3, 1.12e-2 and 9.6e-4. The linear detectors reach 3.4 to 27.8 times
the exhaustive BER (MMSE) and 2.2 to 9.6 times (MMSE-SIC), within 1.08 of
their float models.

The bit errors of a point fall into 65 to 99 vectors, so the exhaustive BER
itself carries a spread of about 15 percent. Both detectors see the same
vectors, which makes the ratio much steadier. Resampling the vectors of each
point 2,000 times gives a standard deviation of 0.014 to 0.061 for the block
K-best ratio.

The block and the float search take the same sign on every bit except 4 to
13 per point, and on each of those the block is wrong. Apart from one bit at
the 3x3 64-QAM 1e-3 point, they are all zero LLRs on which the float model
happened to be right. The block writes 7 to 37 zero LLRs per K-best point,
the same lanes with and without preselection, and on every one of them the
float LLR is below 0.2 in magnitude. The gap of block to float is therefore
1.02 to 1.07, which is 0.019 to 0.065 of the exhaustive count. Resampling
gives it a standard deviation of 0.010 to 0.035, so the gap stays within two
standard deviations at every point. We take it as the fixed-point loss of
the LLR rounding, and it is included in the ratios above.

The following has not run:

* the accuracy points on the 256-tone build, other geometries and
  modulations (BPSK, QPSK and 256-QAM to 4096-QAM), and K below 16;
* a second seed per point, or correlated channels;
* a coded BER, since zero LLRs and the clip level matter more to a decoder
  than to the sign count used here.

Checkers
--------

Bound checkers with concurrent assertions run in every top-level test.

* ``hl_axis_checker`` on ``s_csi``, ``s_rx`` and ``m_llr``: payload held
  until the handshake on the master side, no transfer in reset or the cycle
  after.
* ``hl_apb_checker`` on ``hl_ctl``: APB4 setup and access phases, stable
  address and data, ``PSLVERR`` only with ``PREADY``.
* ``hl_mimo_checker``: vectors leave in admission order with none lost or
  duplicated, at most one ``s_rx`` transfer every two cycles, at most 64
  outstanding vectors, no read of a bank that is writing or free, at most one
  bank reading.
* ``hl_out_checker`` on ``hl_out``: buffer writes at least two cycles apart,
  no write into a full buffer, no beat without a stored vector, sequence
  numbers in order.
* ``hl_tbuf_checker`` on ``hl_tbuf``: no read of a writing or free bank, at
  most one bank reading, swaps and rule-3 frees only of ready banks, record
  writes and set completions only on writing banks, no record write in the
  cycle after its set completed, no macro read of a free or writing bank
  one cycle after its request, no read of a bank while its staged record
  write lands.
* ``hl_enum_checker`` on every enumerator: live children form a prefix, the
  partial metric never decreases, absent children have zero fields.
* ``hl_kbest_checker`` on ``hl_kbest``: vectors at least two cycles apart,
  the list exactly 103 cycles after its vector, live entries a prefix of at
  most K, metrics in order.
* ``hl_llr_checker`` on ``hl_llr``: a linear and a tree word never in one
  cycle, no word lost.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - content
   * - ``unit_ram``
     - Both RAM wrappers at every depth used, against a plain array.
   * - ``unit_csi``
     - Framing, every framing error, normalization, sigma against an
       independent integer square root, the four-cycle spacing and claims.
   * - ``unit_tbuf``
     - Every bank transition, the meetings of the specification's table, the
       written map after claim and reset, drain to free, a read of the last
       record in the first ready cycle, reads in the cycle of a swap and the
       two after it while the other bank takes record writes of the same
       tones, both sizes. Every group is checked two cycles after its
       request.
   * - ``unit_qrd_core``
     - The CORDIC QR against an independent Python implementation of the
       specification, every output bit, 724 tones with corner cases, and the
       rate.
   * - ``unit_recip``
     - The reciprocal against integer division, exhaustive over the widths
       used.
   * - ``unit_qrd_post``
     - The record back end against an independent Python implementation,
       every record bit. Every hundredth tone is followed by 40 idle cycles,
       so its record is read before the next tone arrives. Two resets drop
       tones in flight, one of them in the cycle in which the staged ``qh``
       word of the last tone is written, followed by a tone in the first
       cycle after reset.
   * - ``unit_qrd``, ``unit_qrd_small``
     - The whole QR unit at full and reduced size, every record bit against
       the model, and against ``numpy.linalg.qr``: the largest element error
       of Q R against the permuted extended matrix, pivot order, rank flags,
       latency and rate. Random channels and directed worst couplings at
       condition numbers 100, 300 and 1,000 must leave every record field
       below its saturation code and no rank flag set. Q R is judged in every
       row with the block's own factors (below), at extended condition
       numbers of 1,000 or less, and the H rows also with the record's Q1.
       The sigma rows taken with numpy's Q2 are printed as a forward error
       without a limit.
   * - ``unit_qrd_worst``
     - The same run with the forward check of R (magnitudes of R and roff
       within 2^-11 of those of numpy's R) also judged on the directed worst
       couplings. It fails and is a listed known issue. Near the coupling
       bound R moves by up to 1.08e-3 from numpy's R, while Q R with the
       block's own factors stays within 2.9e-5 in every row.
   * - ``unit_qrd_rank``
     - The ``unit_qrd`` testbench on 432 tones whose weakest pivot is 17 to
       60 LSB of rdiag, just above the rank threshold. The pivot comes from a
       zero H column and sigma, from a weak H column with sigma taking half
       its power, 4 LSB or none of it, or from a cancelling pair at the
       second step, beside strong columns near the axes or Rayleigh, in 4x4,
       3x3, 2x2 and 4x2. Every record bit is compared with the model, and the run log
       gives per case the condition number of [H; sigma I] (numpy) and the
       largest element error of Q R against the permuted extended matrix
       with the block's own factors, in every row. A case at condition
       number 1,000 or less must be within 2^-12. The sigma rows taken with
       numpy's Q2 are printed as a forward error with no limit. That figure
       reaches 1.65e-3 at condition 943 (a 4x4 weak column, pivot 56, sigma
       40), because the coarse R of the small pivot's row is set against a
       different factorization.
   * - ``unit_rot``
     - Admission, bank rules and rotation against a cycle model in the
       testbench.
   * - ``unit_csi_small``, ``unit_ctl_small``, ``unit_tbuf_small``,
       ``unit_qrd_core_small``, ``unit_qrd_post_small``, ``unit_rot_small``,
       ``unit_lin_small``, ``unit_out_small``
     - The unit testbenches at two streams and two receive chains (with
       256-tone banks where it applies): the same checks, fields of absent
       streams and lanes driven with noise at the inputs and required to be
       zero at the outputs, and the latency of the full build.
       ``unit_kbest`` and ``unit_llr`` have lanes at two streams and
       ``K_MAX`` 4 in their own testbenches.
   * - ``unit_lin``, ``unit_llr``
     - Both detectors and the LLRs of every modulation against an
       independent Python implementation, every output bit. ``unit_llr`` also
       checks the list LLRs of every K, stream count and modulation mix at
       ``K_MAX`` 4, 8, 12 and 16, and compares them with the model.
   * - ``unit_enum``
     - The enumerator at 4, 8, 12 and 16 children, with and without the
       preselection hardware, one new parent per cycle, every modulation and
       sign pair, residuals on thresholds, midpoints, the distance cap and
       far outside the constellation, against a full sort of every point in
       the testbench and against the model's ``tree_children``.
   * - ``unit_kbest``
     - The tree search at ``K_MAX`` 16 and 4 against the model's
       ``tree_list``: every stream count, K and modulation mix, preselection,
       error and non-tree vectors, back-to-back vectors.
   * - ``unit_out``
     - Exact latency of both classes under random ready, stall and release
       with 64 held, reset in flight, writes early and at the pipe schedule
       of one cycle before the beat. One vector at a time into the empty
       buffer with every write delay from the cycle after the admission to
       the cycle before the beat, ready low for up to three cycles at the
       due cycle. Full-rate admission with ready low for one to four cycles
       in periods of up to ten. A full buffer that releases one beat every
       48 cycles while tree vectors refill it, so it wraps with 63 or 64
       held. Fails when no beat leaves at its latency right behind a late
       beat in the cycle before.
   * - ``unit_ctl``
     - Every register, PSLVERR case, strobe and meeting of the specification
       against a register model in the testbench.
   * - ``unit_model``
     - The reference model against hand-computed cases and against QR
       reconstruction in real arithmetic.

The unit models in these testbenches were written by the unit's designer
from the specification. They catch coding slips, not a misreading shared
with the RTL, which the top-level comparison with ``hl_model`` covers.

QR error with the block's own factors
-------------------------------------

The QR unit testbench rebuilds the block's own Q. It logs the flip and the
18 direction bits of every vectoring operation in ``hl_qrd_core``, four
phase steps and four Givens steps per column step, with the tone and the
operation they belong to. The post step turns each into the exact rotation
its micro-rotations make, an angle of pi for the flip plus the sum of
+-atan(2^-i), with the gain left out. The phase steps turn single rows and
the Givens steps turn row k and its partner as a real pair. Their product,
in the order applied and on all eight rows of the extended matrix, is Q^H.
Q R is then formed with R from the record (rdiag with roff, or with rtil
where it gives every entry of a column back). The test fails when an
operation is missing, when the operands logged for the phase steps of step
0 and for the sigma row of each step differ from the tone, or when the
rebuilt Q^H is more than four LSB of ``qh`` from the record.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - test
     - own Q R, every row
     - H rows, record Q1
     - sigma rows, own Q
     - sigma rows, numpy Q2
     - rebuilt Q^H against ``qh``
   * - ``unit_qrd`` (1,599 tones)
     - 2.9e-5
     - 3.3e-5
     - 2.4e-5
     - 4.5e-4
     - 1.5e-5
   * - ``unit_qrd_small`` (392 tones)
     - 2.0e-5
     - 2.8e-5
     - 2.0e-5
     - 2.7e-4
     - 1.3e-5
   * - ``unit_qrd_rank`` (61 cases)
     - 1.5e-5
     - 1.9e-5
     - 1.3e-5
     - 1.65e-3
     - 1.5e-5

The table gives the largest element errors at extended condition numbers of
1,000 or less, from ``make test ONLY=unit_qrd``. Above that condition
number the own Q R stays within 2.8e-5 in all three tests, while the numpy
figure reaches 1.5e-2 in ``unit_qrd_rank`` and 0.1 on the singular channels
of ``unit_qrd``.

Elaboration
-----------

``make elab`` reads the design into Yosys at full size, with 256-tone banks
and at the reduced size. Each build fails on a latch, a combinational loop,
an undriven or a multiply driven net, and on a divide, modulo or power cell
(``$div``, ``$mod``, ``$divfloor``, ``$modfloor``, ``$pow``) with an operand
that is not constant after ``opt_clean``. The message names the cell, the
module and the source line. Divides of parameters and in ``$clog2`` widths
fold away during elaboration and do not count. A scratch copy with a divide
of two signals added to ``hl_ctl`` failed the check, and the tree passes.

``make elab`` runs in CI beside ``make test`` and not as a test of it.
``unit_rx_divider`` checks the receive path in ``make test``. Its pre step
(``dv/unit/rx_divider/pre.py``) reads the design into Yosys with
``read_slang --keep-hierarchy`` at full and reduced size, where every
instance becomes a module named by its hierarchical path, and lists every
``$div``, ``$mod``, ``$divfloor`` and ``$modfloor`` cell. No proc or opt
pass runs, so every divide or modulo that elaboration did not fold counts,
whether its operands are constant or not. The check fails on such a cell in
the instances of ``hl_rot``, ``hl_lin``, ``hl_kbest``, ``hl_llr`` and
``hl_out`` or below them, naming the build, the cell, the module, the
instance and the source line. It also fails when Yosys fails or times out,
when a receive unit is missing, and when the module list or a cell list
does not match its count. The testbench of the test only turns the verdict
of the pre step into a result line. The pre step takes about 20 s for both
builds on the loaded machine. The tree
has no such cell anywhere in ``hl_mimo``. In scratch copies of ``rtl/``,
a divide of two signals in ``hl_out`` and a modulo in ``hl_llr`` failed the
check in both builds, as did a divide by 3 in ``hl_kbest_merge`` (once per
merge instance), and a syntax error failed it as a Yosys failure. The same
divide in ``hl_qrd`` passed and was counted as outside the receive path.

Planted faults
--------------

``dv/mutants.tsv`` lists deliberate test bugs, one line each, drawn with
``shuf`` across the units by ``scripts/mutants.py``, about half of them in
control logic. The first 30 were drawn for the linear path. A row whose line
was rewritten leaves the table, and the enumerator, the tree search and the
reworked LLR unit added ten rows, of which one did not build and left the
table. The build-size parameters and the wider record rewrote the lines of
M11, M20, M21, M31, M33 and M38, which left the table with 32 rows. The
prefix-tree wait compare of ``hl_rot_admit`` moved M09 and rewrote the line
of M10, which now inverts the zero test in front of the new compare, and
M48 was added by hand in the compare tree itself (``>=`` made ``>``), so the
table had 33 rows. The registered read side added M49, a read of the
``hl_out`` memory that fills a fourth slot, and M50, a Q read request
decoded for the wrong bank of ``hl_tbuf``, which makes 35 rows. Each
row gives the old text, the new text and the test that must catch it. ``make mutants`` applies each to a copy of the tree, never to the
tree itself, and runs its test. A build error or a wall-clock time-out is not
a kill. Two survivors, M32 and M43, are equivalent mutants and are waived in
``dv/mutants_waived.tsv`` with their reasons. M43 is shown equivalent by a
short argument in that file, not by eqy.

To see what the edge tests add, two faults were planted by hand in a
scratch copy of the reference model, never in the tree, and the 29 tests of
the reduced build were run against the RTL with each. With the distance cap
of the partial metric removed, only ``edges_tree_far_small`` failed. With
the upper of two equally distant levels ranked first, 10 tests failed,
``edges_tree_ties_small`` and ``edges_tree_far_small`` among them. These
faults were not run at full size, and they are not rows of
``dv/mutants.tsv``.

Formal proofs
-------------

``make formal`` runs SymbiYosys on five units, with 256-tone banks where the
unit has a bank parameter. Each proved property is also written as a
concurrent assertion in ``dv/formal/*_sva.sv`` and bound into every
top-level test.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - proof
     - properties
     - result
   * - ``hl_rot_admit`` prove
     - ``s_rx_tready`` low in reset, in the cycle after reset and after a
       handshake, outstanding count within 32 and 64, no linear beat within
       85 cycles of a tree beat
     - unbounded (abc pdr)
   * - ``hl_tbuf`` prove, with ``hl_rot``
     - no Q read of a free or writing bank, at the request or at the macros
       a cycle later, at most one bank reading, a claim takes only a free
       bank
     - unbounded (abc pdr)
   * - ``hl_tbuf`` count, with ``hl_rot``
     - no R read of a free or writing bank, at the request or at the macros
       a cycle later, a draining bank frees only with no vector in flight,
       no claim of a bank with vectors in flight
     - bounded, depth 60
   * - ``hl_out`` order, late and data
     - every written vector presented once and in order, never before it is
       due, presented at t0 + 44 once every earlier vector has left, payload
       held until the handshake, with each vector written from t0 + 1 to
       t0 + 38 (order) or to t0 + 43, the cycle before its beat (late, data)
     - bounded, depth 53 (order), 50 (late) and 46 (with the 384-bit data)
   * - ``hl_ctl`` prove
     - an access that ends with ``PSLVERR`` changes no output or later read,
       the pending set holds while armed
     - unbounded (abc pdr)
   * - ``hl_kbest_merge`` prove, two chained levels
     - every live list entry is a live child with its own metric and symbol,
       live entries first in ascending key order, no live child left out
       unless the list is full and it comes after the last entry
     - unbounded (k-induction, smtbmc bitwuzla, depth 12)

In the ``hl_tbuf`` prove and cover tasks a stand-in for ``hl_out`` returns
each vector 8 cycles after its admission at the earliest and in any order,
which contains the 44 and 127 cycles of the real buffer. The count task uses
44 cycles. Both banks go from draining to free twice by step 34 of the cover
task (``cp_two_drains``), but the count task at 44 cycles and depth 60 sees
fewer drains than that. The ``hl_out`` order task does not wrap the 64-entry
buffer either: with one admission every two cycles the 65th vector leaves at
step 173 at the earliest. These two proofs stay bounded because every
attempt to go further ran out of time:

* ``hl_tbuf`` count with the 8-cycle stand-in, smtbmc yices: steps 0 to 25
  passed in 24 minutes, and step 24 alone took 6 minutes. abc bmc3 reached
  step 21, and abc pdr did not converge in 15 minutes (on the RTL before
  the registered macro writes).
* ``hl_out`` order to depth 180: abc bmc3 reached step 49 at 36 seconds a
  step and growing, smtbmc yices spent more than 4 minutes on step 46, and
  abc pdr did not converge in 11 minutes.

The output slots of the registered ``hl_out`` read made the order task
slower. abc bmc3 reached step 52 after 713 s on the loaded machine, and
smtbmc bitwuzla took 2.5 minutes for step 53 and more than 5 minutes for
step 54. The order task therefore runs on bitwuzla to depth 53, down from
56 before the change, and passed in 237 s. With writes up to t0 + 43 abc
bmc3 spent more than 15 minutes on step 52, which is why the late task
covers those writes at depth 50 (55 s). The data task took 34 s.

An induction proof of either unit needs invariants that tie the counters and
the buffer contents of the RTL to the reference state of the property file,
which have not been written.

On the RTL with the registered macro writes, every task of ``make formal``
passes, the ``hl_tbuf`` count task at depth 60 included (1,087 s in a run of
``.ci/run`` on six cores). Two earlier runs of that task ended without a
verdict at steps 54 and 58 while the machine was short of memory.

The merge proof chains two ``hl_kbest_merge`` instances at K_MAX = 4, the
list of the first (registered as the gather does) being the parent list of
the second. Metrics, parent indices and child ranks are free over their full
width. It shows that every list of both levels holds the first min(K, c)
children by key (accumulated metric, parent index, child rank), in order,
for every vector, back-to-back vectors included. The induction is helped by
lemmas that are proved with it, one per network stage of each merge:

* the children of each parent reach the network sorted by key,
* each half list holds exactly the KP smallest children of its half, in
  order, dead children included with metric NONE,
* the cross merge holds exactly the KP smallest entries of the two half
  lists.

The same lemmas run as concurrent assertions in ``hl_kbest_merge_sva``. The
prove task took 24 minutes of wall time on a loaded machine, and the cover
task 3 minutes. The proof leaves out the following:

* K_MAX = 8 and 16, which only the simulation twin checks.
* The children order and the metric ranges are assumed: partial metrics at
  most 2^23, parent metrics of the first level at most 2^24, live children
  first and sorted by partial metric, as ``hl_enum`` delivers them. The
  ``hl_enum_checker`` checks that order in simulation only.
* The gather is a model of the one in ``hl_kbest_level``. It keeps every
  entry of the list, so the KSEL cut and the path gather are not part of
  the proof.

To show that the proof is not vacuous, a fault was planted by hand in a
scratch copy of ``hl_kbest_mlevel.v``, never in the tree: every comparator
ignores metric bit 24. The proof then fails at step 3, in the half list
lemma (``ap_top_kept``, ``ap_top_order``). A comparator that ignores the top
metric bit was not run. Below 2^25 that bit is set only for NONE and for a
second-level metric of exactly 2^25, so only that corner would show it.

Each proof has a cover task that reaches the interesting cases, so the
proofs are not vacuous.

Coverage
--------

``make coverage`` builds every unit testbench and the two full-size
top-level builds with line and user coverage, runs every test on them and
merges the results. The tests of the reduced build run in ``make test`` but
not under coverage. It fails
below 90 percent line or branch coverage of ``rtl/``, on a cover point that
is never hit, or on an exclusion without a reason. The cover points are in
``dv/tb/hl_cover.sv``: each bank rule, each way a rule-3 wait ends, discard,
drain and admission limits, every modulation on every stream, both linear
detectors, every ``nss`` and ``nrx``, each cause of an error vector, each
counter, the interrupt and each cause of ``PSLVERR``. Verilator measures
procedural code only, so continuous assignments are not part of the figure.

CI run
------

``.ci/run`` installs what is missing, starts ``make formal`` and, at the
lowest CPU priority, ``make lint`` and ``make elab`` in the background, and
runs ``make test COVERAGE=1 PRUNE=1``, ``make coverage``,
``make mutants COVERAGE=1`` and ``make syn-selftest``. The last is a test
of the layout report script (``syn/test_report.py``) on made-up run
folders, which checks that a clean run passes and that every bad figure,
missing report or section, unparsed line and stale view fails. It ends with the combined
``N passed, N failed`` line and prints its own wall time. With
``COVERAGE=1`` the measured tests run once, on the coverage builds, and
``make coverage`` reports the data of that run. ``PRUNE=1`` keeps only the
simulator of each build and deletes it once its tests have run, to keep the
disk use of a full run small. The unit testbenches compile their C++ at
``-O0``, because most of that code is testbench tasks that Verilator has
inlined at every call. The top-level builds compile their fast code at
``-Og`` and their slow code at ``-O0``. At ``-O1`` the RTL combiner of GCC 12
took most of the time on the long functions that the bound checkers
become (79 s for one such file, against 17.5 s at ``-Og``), and the
full-size tests run about as fast at ``-Og`` as at ``-O1``. The runner
records the CPU seconds of every build and run, orders the work by them
(``scripts/durations.json``), and ``.ci/run`` prints the CPU time of each
step with its wall time.

The runs below are clean runs on fresh clones with an empty HOME, each
pinned to its cores with ``taskset`` on an 8-core machine shared with
layout and test jobs.

.. list-table::
   :header-rows: 1
   :widths: 45 25 12 18

   * - tree
     - cores
     - wall time
     - result
   * - before the unit builds at ``-O0``, the register stage and the new
       proofs and tests
     - 2
     - 105 min 29 s
     - 112 passed, 0 failed
   * - with the unit builds at ``-O0`` and the register stage, before the
       unbounded merge proof and the new top-level tests
     - 2 (beside the next run on the other 6 for 47 min)
     - 100 min 55 s
     - 112 passed, 0 failed
   * - before the smaller enumerator, the tree compare of ``hl_rot_admit``
       and the edge tests
     - 6 (beside the run above on the other 2)
     - 47 min 43 s
     - 116 passed, 0 failed
   * - before the mutant rows of the new compare
     - 7, beside layout and gate-level runs
     - 23 min 26 s
     - 119 passed, 1 failed (two mutant rows whose lines the compare had
       moved)
   * - before the ``hl_qrd_core`` partition and the SINR and divider checks
     - 8, with no other job
     - 19 min 45 s
     - 120 passed, 0 failed
   * - before the registered read side of ``hl_out`` and ``hl_tbuf``
     - 8, beside a three-minute timing run at its start
     - 18 min 54 s
     - 123 passed, 0 failed
   * - the top-level builds at ``-Og``, before the registered read side and
       the corner tests
     - 2, beside layout and test jobs on the other 6
     - 58 min 30 s (6,970 s of CPU time)
     - 123 passed, 0 failed
   * - the registered read side and the corner tests, before the
       ``unit_tbuf`` stimulus fix (three failures, stopped in
       ``make mutants``)
     - 2, beside layout jobs on the other 6
     - stopped after 54 min, ``make test`` had taken 49 min
     - 130 tests, ``unit_tbuf``, ``unit_tbuf_small`` and coverage failed
   * - the registered read side, the corner tests and the ``unit_tbuf``
       stimulus fix
     - 8, beside layout runs of 2 and 3 threads
     - 25 min 22 s (8,064 s of CPU time)
     - 134 passed, 0 failed
   * - the same RTL and tests, with the CPU time of each step printed
     - 2, with the other 6 idle
     - 59 min 40 s (7,128 s of CPU time in the steps)
     - 134 passed, 0 failed

The six-core run used 220 minutes of CPU time, so a two-core machine
needed about 110 minutes for it. Much of that came from a machine shared
with many other jobs: the clean two-core run of the tree with the top-level
builds at ``-Og`` took 58 min 30 s, while the compile levels alone saved
only about 6 to 7 CPU minutes (``make test COVERAGE=1`` took 3,726 s of CPU
before and about 3,350 s after, measured on the shared cores). Of the CPU
time of a run, ``make test`` takes about half, ``make mutants`` about a
third and ``make formal`` most of the rest. A mutant costs about 20 s of
verilation even when the compiler cache serves its C++, because the unit
testbenches expand into large C++ models (46 MB for ``hl_ctl``). Every
check and measurement of the run is kept.

Gate-level checks
-----------------

``make gls`` runs the joined netlist of ``make synth SYN_SIZE=reduced`` in
simulation, with the ASAP7 cell models of the flow scripts (the RVT files and
``empty.v``) and the macro models of ``rtl/sim/`` in place of the SRAM and
register-file macros. It makes the netlist first when the netlist is missing
or older than a source, and it is not part of CI. The cell models have zero
delays, so the checks are of function and of X after reset, not of timing.

* Top-level test, by replay. The testbench of ``dv/tb/`` cannot run on the
  whole netlist, because Verilator would need about 17 GB to build it (see
  below). The test is therefore run on the RTL and replayed on the netlist.
  The runner builds the testbench at the reduced size with the flags of
  ``make test`` and adds ``dv/gls/hl_gls_recorder.sv``, which is bound to
  ``hl_mimo`` in this build only. It runs the lines of ``dv/gls/tests.txt``,
  whose arguments have the form of ``dv/tests.txt``. ``gls_mixed_small`` is
  ``random_mixed`` with seed 87 and three channel sets: MMSE, MMSE-SIC and
  K-best packets with stalls, every ``m_llr`` beat compared with the model,
  the admission predictor and the interrupt checks on. At every falling
  edge the recorder writes one line with every input port of ``hl_mimo`` and
  every output port. The testbench drives just after the rising edge, so
  these are the values the next rising edge samples. A passing RTL run
  means that the recorded ``m_llr`` beats are those of the model.
  The recorder also counts the vectors that leave ``hl_llr`` by the detector
  of their packet and writes the count and the number of cycles on a last
  line.

  ``dv/gls/tb_gls_replay.v`` then runs under Icarus Verilog on the netlist,
  with the combinational cells inlined as for the start from X. It applies
  the inputs of each line at the falling edge and, 1 ns later, compares
  every bit of every output port with the line, in every cycle from the
  first one after reset. The first mismatch or X stops the run with the
  cycle, the port, the expected and the seen value. The replay also fails
  when the record has no last line or a different number of cycles than
  that line gives, when the record lacks one of the three detectors, and
  when the counts of ``dv/gls/hl_mimo.v`` on the netlist differ from those
  of the record. A missing record, a failed RTL run and a failed build fail
  the step. The runner starts no build or run when less than ``GLS_MEMORY``
  (7 GB) is free.
* Start from X. ``dv/gls/tb_gls_reset.v`` runs under Icarus Verilog, where
  every flop and memory starts at X. With the cell models as modules,
  Icarus needs about 10 KB per cell instance. It had reached 8.1 GB on the
  whole reduced netlist when it was stopped for lack of memory, so the
  runner copies the gate primitives of each combinational cell model into
  the netlist in place of its instances. The primitives are those of the
  model, so X propagates as through the model, and the flops keep their
  models. The testbench holds ``rst_n`` low for one cycle
  (the minimum of ``doc/interface.rst``) and, in a second run, for eight,
  with every input idle (no valid, no select, data zero, ``m_llr_tready``
  high). For 300 cycles after reset it checks every bit of the nets of
  ``dv/gls/reset_nets.txt`` for X and Z: the six control outputs
  ``s_csi_tready``, ``s_rx_tready``, ``m_llr_tvalid``, ``s_apb_pready``,
  ``s_apb_pslverr`` and ``irq``, and the valids, strobes, bank state and mode
  registers between the units. It also checks that the four flow-control
  outputs are low in reset and in the first cycle after it. A failing run
  prints the name of each net that was X or Z and the cycle it was first seen.

The netlist keeps the nets between the blocks, but Yosys splits every
vector among them into one net per bit (``\bank_state[0]`` and so on), so
``dut.bank_state`` is not in it. ``dv/gls/hl_mimo.v`` puts the netlist
under the RTL name and parameters and rebuilds each probed vector
(``dv/gls/probes.txt``) from its bits. ``dv/gls/renamed.txt`` maps the nets
that the netlist knows under another name (``wr_en`` is
``u_qrd.wr_en_o``). A probe or a checked net that is missing, or a vector
with a missing bit, fails the run, as do a missing netlist, a netlist older
than the RTL, a failed build and a missing ``RESULT`` line.

Runs on the whole reduced netlist (848,334 cells and macros, as the runner
counts them):

* Start from X, ``make gls-reset``: passed. Every one of the 138 checked
  net bits was known in each of the 300 cycles after a one-cycle and after
  an eight-cycle reset, and the four flow-control outputs were low in reset
  and in the first cycle after it. On the loaded machine the target took
  7 min 12 s: 18 s to inline the 396,201 combinational cell instances of
  the module definitions, 145 s for Icarus to build, and 154 s and 110 s
  for the two runs. In a later ``make gls`` the same step took 2 min 53 s
  (5 s, 44 s, 60 s and 61 s). Icarus peaked at 5.2 GB. With the Icarus
  build shared with the replay, ``make gls-reset`` passed again in
  2 min 42 s (5 s, 40 s, 55 s and 59 s), also at 5.2 GB. Run by hand with no
  reset edge (``+RESET_CYCLES=0``), the same image reported 117 of the 138
  net bits at X and failed.
* Top-level test by replay, ``make gls-top``: passed. The RTL run of
  ``gls_mixed_small`` passed and recorded 1,900 cycles with 136 ``m_llr``
  beats (2 of them error vectors) and 35 MMSE, 8 MMSE-SIC and 91 K-best
  vectors. On the netlist every output port matched the record in each of
  the 1,897 cycles after the three reset cycles, with no X, and the
  netlist counted the same 35, 8 and 91 vectors. The target took
  28 min 22 s on the loaded machine: 7 s to inline, 59 s for Icarus to
  build and 27 min 12 s for the replay (about 1.2 cycles per second). The
  recorder build took 85 s when first made and the RTL run under a second.
  The Icarus build peaked at 5.2 GB and the replay ran at 1.8 GB.
* The testbench of ``dv/tb/`` was not built on the netlist. Verilator does
  not fit the shared machine (24 GB) for it. On the ``hl_qrd_core`` netlist
  alone (370,449 cells) Verilator spent more than five minutes in module
  inlining and was stopped, and with the cells kept as modules it spent
  more than three minutes in scope creation and was stopped. The ``hl_rot``
  netlist (23,072 cells) took 56 s and 467 MB to verilate and gave 24 MB of
  C++. In proportion, the whole netlist would need about 17 GB to verilate
  and give about 850 MB of C++ to compile. A ``--lint-only`` run of that
  build on the whole netlist was stopped for lack of memory after
  13 minutes at 5.6 GB.

Earlier tries on smaller mixes, which test the flow and not the netlist:

* The reduced ``hl_ctl`` netlist alone, with the cell models, matched the
  RTL ``hl_ctl`` on every output over 20,000 cycles of random APB and event
  inputs under Verilator and under Icarus. With its combinational cells
  inlined as the runner does it, it matched the same netlist with the cells
  as modules bit for bit, X included, from the start from X through reset
  (a scratch testbench, run by hand).

* The RTL top with the ``hl_ctl`` netlist in place of ``hl_ctl`` passed
  ``smoke_small`` (896 cycles) and ``gls_mixed_small`` (1,835 cycles, 82
  vectors of which 55 K-best) under Verilator. The wrapper, the probes and
  the kept binds were built against the synthesized top only with
  ``--lint-only``.
* Under Icarus, the synthesized top with the ``hl_ctl`` netlist, RTL for the
  other units and an empty ``hl_kbest`` kept every checked net known for 200
  cycles after a one-cycle reset, except ``list_valid``, which the empty unit
  does not drive, and ``llr_valid`` and ``ev_sat_llr``, which follow it.
* Icarus needs much memory for the cell models. The elaboration of the
  ``hl_qrd_core``, ``hl_kbest``, ``hl_csi``, ``hl_out`` and ``hl_ctl``
  netlists (about 580,000 cells) with RTL for the rest grew past 3.4 GB and
  was stopped by the kernel for lack of memory on the shared machine.

What the checks leave out:

* timing, because the cells have no delays and no SDF is read,
* the full-size netlist and the layout netlists (clock tree, hold and
  repair buffers),
* the unit checkers and assertions bound inside the units,
* more than one short top-level test,
* X on the inputs, which the start from X holds at zero and the replay
  takes from a two-state RTL run,
* internal nets in the replay, which compares the ports only,
* a reset in the middle of traffic, which only the RTL tests make.

Not run yet
-----------

* ``make gls`` with both steps in one run. The start from X
  (``make gls-reset``) and the replay (``make gls-top``) were run as
  separate targets.
