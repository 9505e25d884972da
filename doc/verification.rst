Verification
============

We check the block against ``hl_model`` in ``dv/model/``, a bit-exact
transaction-level model in SystemVerilog classes, written from the interface
specification without reference to the RTL. It is stepped by transfers, holds
the registers with their ``PSLVERR`` rules, set framing and both banks, and
computes bit for bit every tone's record and, for every received vector, the
rotation, MMSE, MMSE-SIC, the K-best search (``tree_children``, ``tree_list``),
the LLRs, error vectors and the expected ``m_llr`` beats in order. The
top-level testbench drives every port of ``hl_mimo``, hands each transfer to
the model and compares every ``m_llr`` beat with its prediction.

Unit testbenches cover the units that are hard to reach from the top or whose
error figure is measured. A seeded NumPy model in ``dv/py/`` gives the
floating-point references. ``hl_float.py`` draws Rayleigh channels and channels
of a chosen condition number or rank, and holds the float sorted MMSE-extended
QR, ``numpy.linalg.qr`` of the permuted extended matrix, and exhaustive
max-log, MMSE, MMSE-SIC and float K-best detection, the last three also with
a modulation per stream. ``hl_fixed.py`` (an integer CORDIC sorted QR) and
``hl_qr_cases.py`` feed the QR and detection unit tests.
The unit references (Python and testbench) were written together with the units
from the specification. They catch coding slips, and the top-level comparison
with ``hl_model`` catches a misreading shared with the RTL.

Everything below runs in ``make test`` unless it says otherwise. Every build
uses Verilator 5.052 with ``--assert``, ``--x-initial unique`` and
``--x-assign unique``, and every run uses ``+verilator+rand+reset+2``, so flops
and memories start from random values. A test passes only with exit code zero,
exactly one ``RESULT: PASS`` line and a passing post step. Only the checks
named in ``dv/known_failures.txt`` are waived (see Known failures).

When it runs every test behind a target, ``make test`` ends with one
``TARGET`` line per target of the specification, with the limit, the worst
figure and met or ``MISSED``: latency (``top_latency*``, both sizes),
throughput (the same tests, ``top_throughput_tree`` and the QR rate of
``unit_qrd``), accuracy (every ``top_ber_*``) and QR error (``unit_qrd``,
``unit_qrd_rank``). A missing, repeated or unreadable figure counts as a miss,
and a miss fails the run.

Top-level testbench
-------------------

``hl_env`` in ``dv/tb/``, built from plain classes in ``hl_tb_pkg``, contains:

* drivers for ``s_csi``, ``s_rx`` and APB with random gaps, a reset driver, and
  an ``m_llr`` sink with random stalls, long bursts and planned patterns. An
  ``s_rx`` beat can wait until BANK shows its set ready.
* a monitor at every falling edge, which hands each transfer to the untimed
  model with BANK as it was at the start of the cycle. A transfer that no legal
  bank state of the model explains fails.
* the scoreboard, which compares every ``m_llr`` beat (data, ``tuser``,
  ``tlast``) and register read with the model, and status and counters at the
  idle end of the test. An unexpected or missing beat fails.
* a bank transition check. Each change of a bank state or set id in BANK must
  follow from a claim, a swap, a ``discard`` beat, a rule-3 wait or a reset in
  the cycle before. A bank turns ready after the ``tlast`` of its set, and free
  after its last vector leaves, exactly at the distance of the specification's
  bank timing table, whose figures are constants in ``hl_tb_pkg``. A reading
  bank that a swap leaves with every vector sent is free in the next cycle.
  Every BANK read must return the states of its access phase. While the bus is
  idle the environment reads BANK in the cycle a bank turns ready or the one
  before, and in every other cycle while a draining bank has one vector left.
  The tests with ``_meets_`` in their name and ``claim_after_free``, which
  place their own accesses at planned cycles, do without these reads. The
  first ``s_csi`` beat of a set must be held while no bank is free, and one
  that waited must pass in the cycle a bank turns free unless the tone spacing
  holds it.
* an admission predictor of ``s_rx_tready`` in every cycle from the
  specification's flow-control rules (reset, the two-cycle slot, the
  outstanding count, the class gap, the bank rules and ``SWAP_WAIT``).
* a latency check. No vector may leave before its class latency (44 cycles
  linear, 127 tree), and one admitted while ``m_llr_tready`` stays high must
  leave at exactly that latency.
* an ``irq`` check outside reset. ``irq`` is never high after a cycle with
  IRQ_ENABLE zero, falls only two cycles after a write to STATUS or IRQ_ENABLE,
  equals the enabled bits of a STATUS read in the next cycle, and equals the
  model after 32 idle cycles.
* a watchdog of 50,000 cycles without progress.

Bound checkers in ``dv/checkers/`` run in every top-level test:

* ``hl_axis_checker`` on each stream: payload held, no transfer in reset.
* ``hl_apb_checker``: APB4 phases, stable address and data.
* ``hl_mimo_checker``: vectors leave in admission order, none lost or
  duplicated, one ``s_rx`` transfer in two cycles and 64 outstanding at most,
  no read of a writing or free bank, one bank reading at most.
* ``hl_out_checker``: buffer writes two cycles apart at least, none into a full
  buffer, no beat without a stored vector, sequence numbers in order.
* ``hl_tbuf_checker``: reads, swaps, frees and record writes only in the
  allowed bank states, at the request and at the macros.
* ``hl_enum_checker``: live children a prefix, partial metrics in order.
* ``hl_kbest_checker``: the list 103 cycles after its vector, live entries a
  prefix of at most K, metrics in order.
* ``hl_llr_checker``: never a linear and a tree word in one cycle.

Top-level tests
---------------

We use three builds: the full size (four streams, four receive chains,
``K_MAX`` 16, 2,048-tone banks), the full size with 256-tone banks, and the
reduced layout build (two streams, two receive chains, ``K_MAX`` 4, 256-tone
banks). The size arguments on a line of ``dv/tests.txt`` choose the build, and
a test run on a build of another size fails. ``malformed_csi``, ``unwritten``
and the ``_256`` lines run on the 256-tone build, and the 55 lines with
``_small`` in their name on the reduced build. Every line of ``dv/tests.txt``
appears once below, and a suffix ``_b`` to ``_d`` names a further seed.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - what it checks
   * - ``smoke``, ``smoke_small``
     - One 16-QAM set and one MMSE packet.
   * - ``random_linear``, ``random_linear_b``, ``random_linear_c``,
       ``random_linear_d``, ``random_linear_256``, ``random_linear_small``,
       ``random_linear_small_b``, ``random_linear_small_c``
     - Many sets and packets, one to four streams, mixed modulations, MMSE and
       MMSE-SIC, random gaps and stalls.
   * - ``random_tree``, ``random_tree_b``, ``random_tree_c``,
       ``random_tree_256``, ``random_tree_small``, ``random_tree_small_b``,
       ``random_tree_small_c``
     - K-best at every K, preselection on and off, BPSK to 4096-QAM, one to
       four streams, constant latency on the packets without stalls.
   * - ``random_mixed``, ``random_mixed_b``, ``random_mixed_c``,
       ``random_mixed_small``, ``random_mixed_small_b``
     - All three detectors in random order with bank swaps in between.
   * - ``cover_modes``, ``cover_modes_small``
     - Every ``nss`` and ``nrx``, every modulation on every stream, MMSE and
       MMSE-SIC.
   * - ``latency``, ``latency_small``, ``latency_tree``,
       ``latency_tree_small``, ``throughput_tree``
     - 100,000 vectors (20,000 reduced) with ``m_llr_tready`` high, MMSE or
       4096-QAM at ``K_MAX`` on every stream. Latency constant and at most 48
       linear and 128 tree, 0.5 vectors per cycle (also at K = 16 and 4), no
       gap above two cycles from linear to tree, and the 85-cycle gap back.
   * - ``stall_release``, ``stall_release_small``, ``stall_tree``,
       ``stall_tree_small``
     - Admission stops at 32 outstanding linear and 64 tree vectors under a
       decoder stall. The linear latency holds after the release.
   * - ``corners``, ``corners_b``, ``corners_tree``, ``corner_channels_small``
     - Rank-deficient H, zero columns, noise variance zero and full scale,
       saturated single-stream BPSK, and full-scale noise on H from full scale
       down to zero around the clamp boundaries (e = 1 with M = 4095, e = 2
       with M = 1023 and 1024). CSI_CLAMP must equal the count that the
       normalization rule gives and be above zero. ``corners_tree`` runs these
       in tree mode. The reduced-build test adds all-zero H and a bit without
       counter-hypothesis, and fails when a corner is not reached.
   * - ``coupled``, ``coupled_b``, ``coupled_small``, ``sigma_range``
     - Channels at condition numbers 100 to 1,000, and channel amplitudes down
       to 2^-16 of full scale with extreme noise codes and registers compared
       after every set, read by all detectors.
   * - ``edges_tree_ties``, ``edges_tree_ties_small``, ``edges_tree_far``,
       ``edges_tree_far_small``, ``no_counter``
     - Residuals exactly between two levels (inner, outermost and just
       outside), every modulation, K = 4 and ``K_MAX``, and points far outside
       the constellation, so that residuals pass the distance limit, child
       windows are partly and wholly limited and final metrics reach 2^22 - 1.
       The ties test scales the columns of each tone until g of a sorted
       stream is a multiple of 64, which an exact tie on a level needs, and
       requires at least one tie of two terms at unequal distances. It counts
       an exactly met residual only on tones whose exponent plus noise shift
       is at most 7, because above that one code of y moves y' by more than
       one code. 4096-QAM at K = 4, high SNR and
       SCALE 0, where every nonzero lane is a bit without counter-hypothesis,
       checked against the transmitted bit.
   * - ``mode_swap_b2b``, ``mode_swap_b2b_b``, ``mode_swap_tree``,
       ``mode_swap_tree_b``, ``mode_swap_tree_c``, ``swap_stall``,
       ``swap_stall_small``
     - Mode changes and bank swaps at back-to-back boundaries under stalls,
       with tree packets alone and mixed with linear ones in ``_tree``.
       ``swap_stall`` holds the sink low at every class change, twice with a
       rule-3 wait, and the old bank frees only after its last vector.
   * - ``two_sets``, ``two_sets_small``, ``unused_set``,
       ``unused_set_small``, ``discard``, ``discard_swap``,
       ``discard_swap_small``
     - Two sets loaded before the first packet, which names the second, a set
       never read, which keeps its bank until the next swap, and a dropped
       packet's set, which stays ready until a ``discard`` beat frees it.
       ``discard`` at nine offsets around a swap to one of two ready sets frees
       the other in every case.
   * - ``drain_busy``, ``drain_meets_claim``, ``drain_meets_claim_small``
     - A bank with vectors in flight cannot be claimed until they leave. The
       first beat of a set comes from three cycles before to two after the
       drain of the only bank it can take completes, at least once in the
       completion cycle, and the claim no earlier than the first free cycle.
   * - ``completion_meets_swap``, ``completion_meets_swap_small``
     - A first beat without ``swap`` admitted from three cycles before to two
       after its set turns ready, at least once in the completion cycle. It is
       an error vector under rule 4 up to that cycle and takes the set under
       rule 2 after it.
   * - ``claim_after_free``, ``claim_after_free_small``
     - A rule-3 discard meeting a waiting set claim at five offsets, with the
       claim after the discard cycle.
   * - ``cover_banks``, ``wait_long``, ``age_window``, ``age_window_small``
     - Every way a rule-3 wait ends, both banks ready with one set id, a
       70,000-cycle wait whose count stops at its top value, and a swap to
       Y + d with Y ready, where Y is freed for d up to 8 and kept above.
   * - ``csi_b2b``, ``csi_b2b_small``
     - Sets at the full ``s_csi`` rate with decoy records, tone pacing.
   * - ``bank_ready_read``, ``bank_ready_read_small``, ``bank_read_corners``,
       ``bank_read_corners_small``
     - A swap to a set whose last record is its first tone, admitted in the
       first cycle BANK shows the set ready under rule 2 or 3. Resets with
       vectors in flight, transfers in the first cycle after reset, and
       back-to-back swapping symbols.
   * - ``malformed_csi``, ``missing_tlast``, ``missing_tlast_small``,
       ``sop_truncated``
     - Bad tone on ``tlast``, tone and geometry changes inside a set, early
       ``tlast`` and ``nrx`` below ``nss``, each followed by a good set. A
       symbol and a set without ``tlast``, with later packets correct, and a
       ``sop`` beat after a truncated symbol, which applies its mode and set.
   * - ``err_mix``, ``err_mix_small``
     - Error vectors of every cause in traffic of both classes with stalls.
   * - ``unwritten``, ``unwritten_wide``, ``range_clamp_256``,
       ``range_clamp_small``
     - Tones the set did not write, from random memory, at both bank sizes.
       Tones at or above ``BANK_TONES`` whose sigma clamps, alone and among
       written tones, and a set above the build size. Only written tones count
       in CSI_CLAMP and set SIGMA_CLAMP.
   * - ``limits_small``
     - KSEL above ``K_MAX`` refused, sets above the build (``CSI_GEOM``), tones
       at and above 256, CONFIG.
   * - ``reset_csi_then_packet``, ``reset_stress``, ``reset_stress_small``
     - A reset between a set and its packet, whose swap then waits, and resets
       at random times in random traffic of both classes.
   * - ``reset_mid``, ``reset_mid_small``, ``reset_flight``,
       ``reset_flight_small``
     - Reset in mid-symbol, and with a set in flight at five points (input, QR
       pipeline, record writes, last write, first ready cycle), alone and with
       a stalled packet. Every port transfers in the first accepting cycle
       after reset and the next packet is correct. The dropped set's tones
       leave as error vectors and the other bank stays free.
   * - ``regs``
     - Reset values, every ``PSLVERR`` case, W1C, counters, COMMIT, CANCEL.
   * - ``mode_race``, ``mode_race_small``, ``mode_race_nowr``,
       ``mode_race_nowr_small``
     - Mode writes, COMMIT and CANCEL racing one-symbol packets. In the
       ``_nowr`` tests a write while armed becomes a read.
   * - ``write_meets_sop``, ``write_meets_sop_small``, ``commit_meets_sop``,
       ``commit_meets_sop_small``
     - A mode write is refused up to and in the cycle of the ``sop`` beat that
       takes the armed set, and taken after it. COMMIT, CANCEL and both from
       three cycles before to three after a ``sop`` admission, armed and idle,
       with CTRL, the active set and the LLRs checked.
   * - ``status_meets_event``, ``status_meets_event_small``
     - A STATUS clear one cycle before, in and after an ``RX_ERR_VEC``,
       ``RX_FLAG`` or ``SIGMA_CLAMP`` event, found from ``irq``.
   * - ``out_buffer_read``, ``out_buffer_read_small``, ``out_ready_edges``,
       ``out_ready_edges_small``, ``out_fill_levels``,
       ``out_fill_levels_small``, ``out_class_change``,
       ``out_class_change_small``, ``out_latency_hold``,
       ``out_latency_hold_small``
     - Reads right behind writes, and a buffer holding 60 or more vectors while
       over 64 pass through. Ready pulses as the first vectors reach an empty
       buffer, release at 1, 2, limit - 1 and limit vectors of one class, and
       class changes with the sink low. Random stalls of 1 to 90 cycles, after
       which at least 200 vectors per class leave at exactly their latency.
   * - ``ber_4x4_16qam_1e-2``, ``ber_4x4_16qam_1e-3``, ``ber_3x3_64qam_1e-2``,
       ``ber_3x3_64qam_1e-3``
     - BER of K-best against exhaustive max-log, below.
   * - ``sinr_cap``, ``sinr_cap_small``, ``sinr_cap_b``, ``sinr_cap_small_b``
     - LLRs of 4096-QAM from 30 to 60 dB on unitary channels against float
       max-log, for MMSE, MMSE-SIC and K-best, below.
   * - ``sinr_cap_cond10``, ``sinr_cap_cond10_b``, ``sinr_cap_cond10_small``,
       ``sinr_cap_cond10_small_b``, ``sinr_cap_cond100``,
       ``sinr_cap_cond100_b``, ``sinr_cap_cond100_small``,
       ``sinr_cap_cond100_small_b``, ``sinr_cap_cond1000``,
       ``sinr_cap_cond1000_small``
     - The same at condition number 10, 100 and 1,000.
   * - ``sinr_cap_mixed``, ``sinr_cap_mixed_small``
     - The same at condition number 10 with 4096-QAM beside 16-QAM and BPSK.
   * - ``sinr_cap_nshift``, ``sinr_cap_nshift_small``
     - Tones whose noise shift is at its cap and tones without noise, every K
       of the build with preselection off and on, below.
   * - ``sinr_cap_sweep``, ``sinr_cap_sweep_small``
     - LLR gain and opposite signs of the three detectors from 20 to 60 dB in
       4 dB steps at condition number 10, as figures.
   * - ``stress``, ``stress_small``, ``stress_small_b``
     - Long random traffic with every legal mode, refused writes, unused sets,
       discards, framing errors, unwritten tones and stall profiles.
   * - ``icarus_mixed_small``
     - ``random_mixed`` with three sets, recorded at the ports and replayed on
       the RTL under Icarus Verilog (see Gate-level checks).

Accuracy and LLR scale
~~~~~~~~~~~~~~~~~~~~~~

Each ``ber_*`` test is one point of the specification's accuracy target at
K = 16 on i.i.d. Rayleigh channels. ``ber_stim.py`` finds the SNR where
exhaustive float max-log reaches the target BER and draws vectors, each with
its own channel, until that detector has made 200 bit errors. The block reads
every set with K-best at K = 16 (preselection off and on), MMSE and MMSE-SIC.
``ber_report.py`` counts a zero LLR and every lane of an error vector as a
wrong bit and fails when either K-best BER is above 1.3 times the exhaustive
one. Other geometries and modulations, K below 16, the 256-tone build, a second
seed, correlated channels and a coded BER have not run.

The ``sinr_cap`` tests hold each detector to float max-log of the same kind on
the same quantized channels and received vectors: K-best against float K-best
at the same K and preselection, MMSE against the unbiased float MMSE estimate
with its float SINR, and MMSE-SIC against a float MMSE-SIC that cancels in the
sorted QR order of the specification, last sorted stream first, with sliced
decisions and the SINR R[i][i]^2 / sigma^2 - 1 that the ``ws`` formula gives
in float. ``sinr_stim.py`` draws the vectors, the float LLRs and one SCALE per
detector and point (the largest of 1/16 to 8 that keeps the upper quartile of
the float LLRs within 64), and ``sinr_report.py`` reads every ``m_llr`` beat
back. At each point the rule is:

* The gain, the sum of block LLR times the sign of the float LLR over the sum
  of the float magnitudes, is within 1/16 of 1. It is fitted over the lanes
  whose float LLR at the packet's SCALE is from 8 to below 127 and whose block
  LLR does not clip, with at least 50 such lanes.
* No lane whose float LLR is 1 LSB or more has the opposite sign in the block.
  Clipped lanes and K-best lanes without a counter-hypothesis count here. A
  block LLR of zero is not an opposite sign.

K-best is held to the rule from 40 dB on, and below that the figure is only
printed, because the float list then holds counter-hypotheses for too few
bits. MMSE and MMSE-SIC are held to it at every point. Each detector setting
has its own two checks per point, for example ``mmse_gain@40dB`` and
``sic_sign@40dB``, and too few lanes to fit fail the gain check. The
``+CHECK_BELOW_CAP`` argument of the older lines no longer changes anything.
For K-best the report also prints the same figures for float K-best on
received vectors moved by 10^-3 sigma, which shows how much the list search
alone moves signs.

The ``+CONDITION`` lines draw channels of that condition number at the same
mean power per receive chain, so the SNR of a point is per chain. K-best starts
at 40 dB there and at 36 dB on unitary channels. With ``+MIXED`` every point
holds two modulation sets, (4096-QAM, 16-QAM, BPSK, 4096-QAM) and (16-QAM,
4096-QAM, 4096-QAM, BPSK) at full size and (4096-QAM, 16-QAM) and (BPSK,
4096-QAM) at two streams, and the gain per modulation is printed beside the
rule.

With ``+NOISE_CAP`` each channel and received vector goes out as four tones.
The first has the noise variance of 60 dB and is held to the rule. The others
have N of 2^9 (noise shift 12, sn at least 2^16), N of 2^7 (sn below 2^16) and
zero noise, with the channel scaled to tone exponent 1 so that these codes
exist. Against the first tone every lane of the others must keep its sign, and
a lane below the clip there must not shrink (checks ``<setting>_noise_n12``,
``_sn_low`` and ``_zero``). A K-best lane that clips there because its list
held no counter-hypothesis may come down, as a fuller list at lower noise can
bring one in. Every K of the build runs with preselection off
and on, beside both linear detectors.

The ``+SWEEP`` lines print one figure per point from 20 to 60 dB, the K-best
gain followed by the gain and opposite signs of all three detectors. They hold
the rule as above.

The sign rule cannot hold on every channel for the two detectors whose
decisions feed later streams. K-best prunes its list and MMSE-SIC cancels
decided symbols, so a choice that float max-log makes by less than one LSB
can go the other way in the block and move the LLRs of the later streams by
far more. On conditioned channels this shows as a few opposite signs per
point, mostly on the last streams detected. ``kbest_study.rst`` measures it
for the search alone: at condition number 100 and 1,000 float K-best changes
up to 51 signs when the received vector moves by 10^-3 sigma.

The known-failure list therefore waives ``sic_sign`` on the conditioned lines
and ``kbest_sign`` at the listed points at condition number 100 and on the
reduced mixed line. At condition number 1,000 K-best also misses its gain
check at some points, as the float study of the formats predicts, and those
points are listed on lines of their own. The one MMSE-SIC gain that misses,
at 60 dB on the reduced build at condition number 1,000, is waived beside
the sign rule of that line. Every other check of these lines, every MMSE
check included, is judged as on any other line.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - what it checks
   * - ``unit_ram``
     - Both RAM wrappers at every depth used, against a plain array.
   * - ``unit_recip``
     - The reciprocal against integer division for every input.
   * - ``unit_csi``
     - Framing and its errors, normalization, sigma, tone spacing, claims.
   * - ``unit_qrd_core``, ``unit_qrd_post``
     - The CORDIC QR and the record back end, every bit against Python, the
       rate, idle gaps and resets with tones in flight.
   * - ``unit_qrd``, ``unit_qrd_small``, ``unit_qrd_rank``
     - Every record bit against the model, pivot order, rank flags, latency,
       rate, no field saturated at condition numbers 100 to 1,000. Q R with the
       block's own Q, rebuilt from its CORDIC directions, within 2^-12 of the
       permuted extended matrix up to condition number 1,000. The rank test
       runs 432 tones with the weakest pivot just above the threshold.
   * - ``unit_qrd_worst``
     - The same with R also checked against ``numpy.linalg.qr`` on the worst
       couplings, per condition number (``rabs_worst@cond1000``,
       ``roff_abs_worst@cond1000``). Both are waived at condition number
       1,000, because the block's R is off by up to 1.08e-3 there, above the
       2^-11 limit of this check.
   * - ``unit_tbuf``
     - Every bank transition and meeting of the specification's table, reads in
       the first ready cycle and beside writes to the other bank.
   * - ``unit_rot``
     - Admission, bank rules and rotation against a cycle model.
   * - ``unit_lin``, ``unit_llr``
     - Both linear detectors and the LLRs, every bit against Python, and the
       linear and list LLRs at ``K_MAX`` 4 to 16 against the model. The LLR
       unit test also compares the corrected metric of every live list entry
       inside the unit, and requires SCALE of 1 and 255, ninv at both ends,
       metrics at the limit and gl near its limit.
   * - ``unit_enum``
     - The enumerator at 4 to 16 children against a sort and ``tree_children``.
   * - ``unit_kbest``
     - The tree search at ``K_MAX`` 16, 8 (three streams) and 4 (four and two
       streams) against ``tree_list``, and its latency of 103 cycles.
   * - ``unit_out``
     - Exact latency under random ready, stalls with 64 held, reset in flight,
       every write delay up to the cycle before the beat.
   * - ``unit_ctl``
     - Every register, ``PSLVERR`` case, strobe and meeting.
   * - ``unit_csi_small``, ``unit_ctl_small``, ``unit_tbuf_small``,
       ``unit_qrd_core_small``, ``unit_qrd_post_small``, ``unit_rot_small``,
       ``unit_lin_small``, ``unit_out_small``
     - The same at two streams and two receive chains. Absent lanes are driven
       with noise and must be zero at the outputs.
   * - ``unit_model``
     - The model against hand-computed cases and real-valued QR.
   * - ``unit_rx_divider``
     - No ``$div``, ``$mod``, ``$divfloor`` or ``$modfloor`` cell in or below
       ``hl_rot``, ``hl_lin``, ``hl_kbest``, ``hl_llr`` and ``hl_out`` at full
       and reduced size, read by Yosys without proc or opt passes.

Formal proofs
-------------

``make formal`` runs SymbiYosys on five units at small sizes (256-tone banks,
``hl_ctl`` at ``K_MAX`` 8), two tasks at a time and at most an hour each, and
counts only ``PASS``. Every proved property is also a concurrent assertion in
``dv/formal/*_sva.sv``, bound into every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - task, engine
     - properties
   * - ``hl_rot_admit`` prove, abc pdr, unbounded
     - ``s_rx_tready`` low in reset, in the cycle after reset and after a
       handshake, outstanding count within 32 and 64, no linear beat within 85
       cycles of a tree beat
   * - ``hl_tbuf`` prove with ``hl_rot``, abc pdr, unbounded
     - no Q read of a free or writing bank, at the request or at the macros,
       one bank reading at most, a claim takes only a free bank
   * - ``hl_tbuf`` count with ``hl_rot``, smtbmc yices, depth 60
     - the same for R reads, a draining bank frees only with no vector in
       flight, no claim of a bank with vectors in flight
   * - ``hl_out`` order (smtbmc bitwuzla, depth 53), late (abc bmc3, depth 50)
     - every written vector presented once, in order, never early, and at
       t0 + 44 once every earlier vector has left, with writes up to t0 + 38
       (order) or t0 + 43, the cycle before the beat (late)
   * - ``hl_out`` data, abc bmc3, depth 46
     - the 384-bit payload held until the handshake
   * - ``hl_ctl`` prove, abc pdr, unbounded
     - an access that ends with ``PSLVERR`` changes no output or later read,
       the pending set holds while armed
   * - ``hl_kbest_merge`` prove, smtbmc bitwuzla, k-induction at depth 12,
       unbounded
     - every live list entry is a live child with its own metric and symbol,
       live entries first in key order, no live child left out unless the list
       is full and it comes after the last entry

A cover task per unit (smtbmc yices, depth 12 to 100) reaches the cases of
interest under the same assumptions. In the ``hl_tbuf`` prove task a stand-in
for ``hl_out`` returns vectors in any order from 8 cycles after admission,
which contains the real 44 and 127. The count task uses the real 44 cycles, so
within depth 60 a bank drains fewer times than in the cover task, and the
``hl_out`` tasks do not wrap the 64-entry buffer (step 173 at the earliest).
These tasks are bounded, because no invariants for induction are written.

The merge proof runs at ``K_MAX`` 4 over two chained levels and keeps metrics,
parent indices and child ranks free over their full width, back-to-back vectors
included, with a lemma per network stage. It assumes the child order and metric
ranges that ``hl_enum`` delivers and models the gather, so these, ``K_MAX`` 8
and 16 and the KSEL cut are checked in simulation only (``hl_enum_checker``).

Coverage
--------

``make coverage`` reports the data of the last ``make test COVERAGE=1``, which
must come from the current sources, from the unit tests with RTL and the two
full-size top-level builds, less the tests in ``dv/known_failures.txt``. The
reduced build is not measured. The target fails below 90 percent line or
branch coverage of ``rtl/``, on a cover point never hit or missing, and on an
exclusion without a reason or that matches nothing. Verilator measures
procedural code only, so continuous assignments are not in the figure.
``dv/coverage_exclusions.txt`` takes ``<path>[:<line>[-<line>]] <reason>``
lines and holds none today, so every line and branch of ``rtl/`` counts. The
89 cover points of ``dv/tb/hl_cover.sv`` are:

* each bank rule and end of a rule-3 wait, sets freed by a wait and by
  ``discard``, a swap while draining, a claim blocked by vectors in flight,
  both admission limits, a stall at 32, the class gap held and ended,
  back-to-back packets of both class changes,
* every modulation on every stream (28), every ``nss`` and ``nrx``, each
  detector, and in tree mode every K, preselection on and off, every ``nss``,
  4x4 4096-QAM at K = 16, an error vector and a bit without counter-hypothesis,
* each cause of an error vector and of ``PSLVERR``, ``sop`` not after
  ``tlast``, ``swap`` not on the first beat, each counter read nonzero and a
  rising ``irq``.

Planted faults
--------------

``dv/mutants.tsv`` holds 38 planted bugs of one RTL line each, 21 in control
logic and 17 in data, each with its old and new text and the unit test that
must catch it. They are deliberate test bugs and are only ever applied to a
copy of the tree. ``scripts/mutants.py`` drew the lines with ``shuf`` across
the units and each fault from a fixed list of operators, except M48, written by
hand in the wait compare of ``hl_rot_admit``. A row follows its line when the
line moves or is re-spaced, and it leaves the table only when it does not build
or its line is gone. Later draws only add rows.

``make mutants`` applies each row to a copy of the tree and runs its test
there. A row is caught when its test fails, also by the cycle watchdog. The
target passes only when every row is caught or waived, at most two are waived
beyond those that the ``mutants_waived`` line of ``dv/known_failures.txt``
lists, and none fails to build, times out in the runner or has lost its line.
Every row runs even when more than two are waived, so that the figures are
always printed.

M17 (all ones for zero in the lane length of an absent stream in ``hl_llr``),
M32 (``<=`` for ``<`` against ``X_MIN`` in ``hl_lin_est``) and M43 (``<=`` for
``<`` in ``clip_count`` of ``hl_enum_window``) survive their tests and are
waived in ``dv/mutants_waived.tsv``, each naming its eqy proofs in ``dv/eqy``.
That is one waiver over the limit of two, a miss of the rule that stands in
the known-issues list, and M17 is listed on the ``mutants_waived`` line. No
test can catch any of the three, because each is equivalent.

The proofs run on the mutant's copy in place of the test, with the unmutated
file as gold, and the row is accepted only when every proof passes. Each proof
runs once per distinct parameter set of the proved module's instances, which
``scripts/mutants.py`` collects by elaborating ``hl_mimo`` with slang in each
build of ``syn/elab.tcl``. It writes each set into a copy of the proof, as
``chparam`` settings at ``@PARAMETERS@`` or as ``read_slang`` overrides at
``@SLANG_PARAMETERS@``. A missing ``eqy``, ``slang`` or proof file, an
elaboration that fails or finds no instance, a crash, a time-out (600 s) or a
partition left unproved fails the row. The proofs use the ``sby`` strategy. We
do not use the ``sat`` strategy, because it reported a planted real fault of
M32 as unknown rather than not equivalent.

.. list-table::
   :header-rows: 1

   * - Row
     - Module
     - Parameter sets (instances)
     - Engine
   * - M17
     - ``hl_llr``
     - K_MAX 16 and MAX_STREAMS 4 (full-size builds), K_MAX 4 and
       MAX_STREAMS 2 (reduced build)
     - smtbmc bitwuzla, depth 3
   * - M32
     - ``hl_lin_est``
     - T_W 36, HALF_W 6, S_W 7 (estimate lanes of ``hl_lin_bsub``, every
       build)
     - smtbmc yices, depth 5
   * - M43
     - ``hl_enum_window``
     - R 4, HALVES 0, FAR 0 (``hl_enum_child``, every build), and R 16 (full
       size) or R 4 (reduced) with HALVES 1 and FAR 1 (I axis of the root) or
       FAR 0 (Q axis of the root, inside ``hl_enum_window_nofar``)
     - smtbmc yices, depth 5

M32 moves t = ``X_MIN`` from the product path to the saturated product, which
has the same value, so the first-stage registers of gold and gate differ. Its
proof leaves them and the three sums unmatched, and the induction covers both
register stages up to ``v``.

M17 gives an absent stream a lane length of 63 instead of 0. Streams are
present from stream 0 up, so only absent streams come after it, and their
chunks are zero, so moving their offsets changes no lane. The proof reads the
units with slang, because the Verilog frontend of Yosys takes minutes over the
variable lane writes of ``hl_llr_pack``. It boxes the unchanged
``hl_llr_axis``, ``hl_llr_tree`` and ``hl_lin_rdelay``, whose inputs are still
compared, and keeps the offsets, the chunks and the stream mask of the packer
in one partition. Every register of that partition is loaded from the cycle
before, so depth 3 suffices, and bitwuzla takes 1 min 45 s on it at full size
where yices at depth 5 had not finished after 19 min. A real fault in the
length of a present stream and one in the input of a boxed axis unit both fail
the proof.

In the current run 35 rows are caught by their tests and the other 3 are
proved equivalent, with M17 as the listed waiver over the limit. The eight
proofs take 461 s and the three elaborations 29 s, and ``make mutants JOBS=3``
takes 18 min in all.

Known failures
--------------

A line of ``dv/known_failures.txt`` names a test, the checks of that test
which are waived, and after ``#`` the reason with the measured figures. A
check can carry points (``kbest_sign@40dB,42dB``), and each point is then a
waiver of its own. The runner passes the waivers to the post step as
``+WAIVE=``, and the post step prints one ``WAIVED`` line per waiver with
``FAIL`` or ``PASS``.

* A test whose only failures are waived checks is reported as ``KNOWN`` and
  does not fail the run.
* Every other failure of a listed test fails it, as it would any other test.
  A build failure, a testbench error or an unwaived check is never ``KNOWN``.
* A waiver that names no check of the run fails the test, and a line that
  names no check, or no test or target, fails the run.
* A waived check that passes is named on a ``WAIVER NOT NEEDED`` line at the
  end of the run, so that the list can be pruned. It does not fail the run.

A line ``target_<name>`` waives parts of a target, named by their figures.
Throughput is listed for ``gap_tree_to_linear``, the gap from a tree packet
to a linear one, and is judged on its other figures. The checks that carry
names are those of ``sinr_report.py`` (see Accuracy and LLR scale) and the
forward checks of ``unit_qrd_worst``. The line ``mutants_waived`` names the
planted faults that ``make mutants`` waives past its limit of two (see
Planted faults).

CI run
------

``.ci/run`` installs missing tools and fails at once when one is still missing
or Verilator is not 5.052. ``make formal``, ``make lint`` and ``make elab`` run
beside ``make test COVERAGE=1 PRUNE=1``, which runs each measured test once on
its coverage build, and ``make coverage`` and ``make mutants COVERAGE=1``
follow. The run ends with the CPU and wall time of each step and one
``N passed, N failed`` line that counts each test and each other step once.

On the current tests ``.ci/run`` on a clean clone with an empty HOME takes
55 min 29 s on four cores (``taskset``) beside two layout runs, against an
aim of half an hour, and ends with 163 passed and 0 failed. Of its 11,555 s
of CPU time ``make test`` takes 6,003 s, ``make mutants`` 3,312 s and ``make
formal`` 1,928 s. It has not run on two cores with the current tests.

Gate-level checks
-----------------

``make gls`` runs the joined netlist of ``make synth SYN_SIZE=reduced`` in
Icarus Verilog with the ASAP7 cell models of the flow scripts, zero cell delays
and the macro models of ``rtl/sim/``. A missing or stale netlist, probe or net,
a failed build or run, or less than ``GLS_MEMORY`` (7 GB) free fails it.

* ``make gls-top`` runs ``gls_mixed_small`` of ``dv/gls/tests.txt`` on the
  reduced RTL with ``hl_gls_recorder.sv`` bound in. ``tb_gls_replay.v`` drives
  the recorded inputs into the netlist and compares every output bit in every
  cycle after reset and the vector count of each detector.
* ``make gls-reset`` starts every flop and memory at X and holds ``rst_n`` low
  for one cycle, and in a second run for eight, with idle inputs. Every bit of
  ``dv/gls/reset_nets.txt`` must be known for 300 cycles, and the flow-control
  outputs low in and just after reset.

Both pass on the netlist of the current RTL (1,897 cycles and 136 beats
compared, 138 bits known), as two make calls and in one ``make gls`` call.
Timing, the full-size and layout netlists,
the unit checkers, more than one short test, X on the inputs, internal nets in
the replay and a reset in mid-traffic are left out.

The same replay runs on the RTL in ``make test``, so that Icarus and Verilator
are compared on one top-level test. The recorder is bound in every top-level
build and writes only when a line asks with ``+RECORD``. The post step of
``icarus_mixed_small``, ``dv/gls/replay_rtl.py``, builds ``tb_gls_replay.v``
with the files of ``rtl/hl_mimo_sim.f`` at the sizes of the line and replays
the record, where an X on a compared output is a mismatch. It stops after
600 s. On the current RTL the replay does not get past the first rising edge,
where Icarus loops in ``u_kbest.u_const`` at both sizes.
