Design review
=============

We reviewed the architecture, the tree search, the build sizes and the
physical implementation against the requirements, working concrete cases
through the design and recomputing its budgets. Every fault found is a row
below, with the fix that went into the design and the specification and the
check that shows it.

Test names are those printed by ``make test``, and proofs are named by their
proof file and task in ``make formal``. Cell counts and timing figures are
given in the physical notes. A row whose fix leaves a figure short of its
target, or whose check is missing, is also on the known-issues list of the
README.

.. list-table::
   :header-rows: 1
   :widths: 5 6 30 30 29

   * - id
     - severity
     - failing case
     - fix
     - check
   * - DR1
     - high
     - MMSE stream with the decoder stalled until 64 vectors are buffered,
       then ``m_llr_tready`` high. A vector admitted at once leaves about 63
       cycles after admission.
     - Admission limit on vectors in the pipe and the buffer, 32 in the
       linear class and 64 in the tree class.
     - ``top_stall_release``, ``top_stall_tree`` and their ``_small``
       lines stall until admission stops at the limit.
       The testbench fails every vector that sees ``m_llr_tready`` high from
       its admission on and does not leave at exactly its class latency.
       ``make formal`` (``hl_rot_admit`` prove) proves both limits.
   * - DR2
     - high
     - Tree packet followed by a linear packet after exactly the latency
       difference. The last tree vector and the first linear vector reach
       the ``hl_out`` write port in one cycle and one is lost.
     - A linear vector waits L_tree - L_lin + 2 cycles after the last tree
       admission.
     - ``hl_out_checker``, bound in every top-level test, fails LLR writes
       in adjacent cycles and a missing write. ``top_mode_swap_tree`` changes
       class in both directions back to back under decoder stall.
       ``make formal`` (``hl_rot_admit`` prove) proves the gap. The
       throughput lost at the change is a known issue.
   * - DR3
     - medium
     - The linear and tree LLRs need 1/sigma^2, the unbias factor and the
       SINR per stream, which would put dividers in the receive path.
     - The QR back end stores 1/sigma^2 and the per-stream SINR and unbias
       factors of MMSE and MMSE-SIC.
     - ``unit_qrd_post`` and ``unit_recip`` against the model. ``make elab``
       fails on a divide, modulo or power cell with an operand that is not
       constant, in every build.
   * - DR4
     - high
     - Two channel sets arrive after reset before any ``s_rx`` data, and the
       first packet's swap takes either ready bank.
     - Set id on every ``s_csi`` and ``s_rx`` beat. A swap takes the ready
       bank whose id matches.
     - ``top_two_sets`` (both sizes) loads two sets before the first packet, which names
       the second set.
   * - DR5
     - medium
     - The ``s_rx`` beat was registered before the admission check, so its
       wait for the class gap or for a bank counted in its latency.
     - ``s_rx_tready`` is the admission decision and may depend on the
       presented beat.
     - The testbench predicts ``s_rx_tready`` in every cycle and measures
       latency from the handshake. Beats wait for the class gap in
       ``top_throughput_tree`` and ``top_mode_swap_tree``, and for their
       set under rule 3 in ``top_cover_banks`` and
       ``top_reset_csi_then_packet``.
   * - DR6
     - high
     - ``rst_n`` pulsed in mid-symbol while the upstream carries on. The beat
       waited for a swap that sits behind it and ``s_rx`` hung.
     - Only a first-of-symbol beat with ``swap`` waits. Other beats naming a
       set that is not reading leave as error vectors.
     - ``top_reset_mid`` (both sizes), which also checks that the ``s_rx``, ``s_csi`` and
       APB transfers held through the reset complete in the first accepting
       cycle
   * - DR7
     - high
     - An ``s_csi`` beat with a bad tone index also carries ``tlast``. It was
       dropped with its ``tlast`` and the bank stayed in writing.
     - ``tlast`` always closes the set. A tone-index change drops the
       unfinished tone.
     - ``top_malformed_csi`` (bad index on the ``tlast`` beat, then a good
       set and packet), ``unit_csi``
   * - DR8
     - high
     - Swaps were paired with sets by position. A missing ``s_rx_tlast`` or
       a dropped packet moved every later packet onto the wrong set.
     - Set ids with the four bank rules. A ready set that a swap does not
       name is discarded with a status bit.
     - ``top_missing_tlast``, ``top_unused_set``, both sizes
   * - DR9
     - high
     - A per-record set tag matched records that were never written, after
       reset, from random initial memory or after the tag wrapped.
     - Written map of one bit per tone and bank in flops, cleared on reset
       and on claim.
     - ``top_unwritten`` and ``top_unwritten_wide`` (random initial state,
       unwritten tones asked for after a wide set and after reset),
       ``unit_tbuf``
   * - DR10
     - high
     - The layout partitions as planned were 170,000 and 180,000 cells, far
       past what routes on a 24 GB machine.
     - The reduced build is laid out one unit at a time, a unit under 50,000
       cells flat and a larger one as blocks.
     - ``make synth SYN_SIZE=reduced`` (cells per unit), ``make pnr`` and
       ``make pnr-report``. The ``hl_kbest`` unit is not routed and
       ``hl_qrd_core`` is not laid out whole (known issues).
   * - DR11
     - medium
     - The QR needs 448 CORDIC operations per tone, not 320, and a
       14-iteration unit is larger than planned.
     - Rotations of known zeros are skipped and units whose inputs are
       always zero are not built. 18 iterations and 26-bit words, fixed in
       the specification.
     - ``unit_qrd_core`` and ``unit_qrd`` hold the QR error to 2^-12 up to
       condition number 1,000. ``unit_qrd_worst``, a forward check of R on
       worst couplings, is a known failure. ``make synth`` (``hl_qrd`` over
       its budget, known issue).
   * - DR12
     - medium
     - ``hl_kbest`` at K = 16 came to 0.8 to 1.0 million cells against
       200,000.
     - Per-level products shared by all parents, narrow error squares, RAM
       delay lines instead of flop chains.
     - ``unit_kbest``, ``unit_enum``. ``make synth`` (over its budget, known
       issue).
   * - DR13
     - high
     - Reset between a channel set and its packet. The swap waits for the
       lost set under rule 3, every later set is discarded and ``s_rx``
       stays blocked.
     - Rule 3 discards only ready sets older than the one it waits for. A
       newer ready set or the ``SWAP_WAIT`` limit ends the wait with an error
       vector and ``SWAP_GIVEUP``.
     - ``top_reset_csi_then_packet``, and ``top_cover_banks`` for the
       ``SWAP_WAIT`` limit
   * - DR14
     - high
     - A dropped packet leaves its set ready while the other bank reads. The
       next set waits for a free bank and both ports wait forever.
     - ``discard`` on the first beat of a set frees every ready bank. A swap
       in the same cycle keeps its bank.
     - ``top_discard``, ``top_discard_swap``
   * - DR15
     - high
     - A symbol truncated without ``tlast`` makes the next ``sop`` beat not
       first of its symbol, and the packet ran in the old mode.
     - Every ``sop`` beat is first of its symbol. Its mode and swap apply
       and ``RX_FLAG`` is set.
     - ``top_sop_truncated``
   * - DR16
     - high
     - A draining bank became free after its last read, so a new set could
       change the stream count under vectors still in flight.
     - Every vector carries ``nss`` and ``nrx`` from admission. A draining
       bank is freed when every vector admitted against it has left.
     - ``top_drain_busy``. ``make formal`` (``hl_tbuf`` count, bounded at
       depth 60).
   * - DR17
     - high
     - Full-rate tree traffic with a tree latency of 128 keeps 64 vectors
       outstanding, so the limit drops one admission slot in 129 cycles.
     - Tree latency 127, so at most 63 are outstanding at full rate. Gap 85.
     - ``top_throughput_tree`` (0.5 vectors per cycle), ``top_latency_tree``
   * - DR18
     - high
     - Preselection at every level gave BER ratios of 3.80 and 1.49 against
       exhaustive max-log in the float study (``make study``), over 1.3.
     - Preselection at the root level only, on the signs of yt of the root
       stream.
     - ``top_ber_*`` with preselection, each held to the ratio of 1.3
   * - DR19
     - medium
     - Two children tie under the distance cap or the rounding of t, and an
       enumerator that walks out from the slice disagrees with the model.
     - Levels ranked by exact distance, then level. Children ordered by
       (partial metric, rectangle, I rank, Q rank).
     - ``unit_enum``, directed cases at the cap and with g of 1 to 3
   * - DR20
     - medium
     - Root at K = 16 in 4096-QAM with the residual far beyond the edge. The
       16 nearest points span eight levels either side of the slice.
     - Enumeration by ranks per axis, over the rank pairs with
       (i + 1)(j + 1) at most the child count.
     - ``unit_enum``, residuals outside the constellation
   * - DR21
     - medium
     - Preselection with the residual inside the excluded quadrant. The
       allowed points form two groups up to 62 levels apart.
     - Two rectangles, each enumerated by ranks, with their child lists
       merged.
     - ``unit_enum``, every sign pair and residuals in every quadrant
   * - DR22
     - medium
     - Zero column with zero noise variance. Every point ties and both I
       bits got the clip value where max-log gives 0.
     - Every bit of a stream whose g is 0 gets LLR 0.
     - ``top_corners_tree`` (zero columns with zero noise)
   * - DR23
     - low
     - The raw R field put the R group two bits past 28 macros.
     - ``roff`` in Q3.16, which holds every R entry of a normalized channel.
     - ``unit_qrd_post``, and ``unit_tbuf`` for the macro tiling
   * - DR24
     - low
     - A BPSK point with Q index 0 decoded to LQ = -1, so the next residual
       was off by one column of R.
     - The BPSK Q level is 0 with level index 0.
     - ``unit_kbest``, ``top_random_tree`` (random modulations include BPSK)
   * - DR25
     - high
     - A CORDIC vectoring on (x, 0) is not the identity, so Givens steps on
       the zero H rows of absent receive chains gave records that differ
       between builds by one code.
     - Every build runs the Givens and phase steps on the zero rows and drops
       only the B columns of absent receive chains.
     - ``unit_qrd_core_small`` against the same model as ``unit_qrd_core``,
       and the top-level tests ending in ``_small``
   * - DR26
     - high
     - Condition number 70, QPSK at 45 dB. yt held the coupling term,
       saturated on every vector and MMSE made 1,494 wrong axis decisions in
       8,000.
     - yt in Q17.16, never saturated. The back-substitution saturates only
       x, and ``SAT_ROT`` no longer counts yt.
     - ``top_coupled``, ``top_coupled_b`` and ``top_coupled_small``
       (condition numbers 100 to 1,000 in every detector)
   * - DR27
     - high
     - One rotation unit maps to about 8,400 cells, so the 78 units of
       ``hl_qrd_core`` exceed 300,000. Skipping zero operations saves at most
       8 %.
     - Units whose inputs are always zero are not built. Merging Givens
       steps m and m + 2 is not built.
     - ``make synth`` (over the budget, known issue)
   * - DR28
     - medium
     - ``hl_rot`` and ``hl_lin`` already share their multipliers, so sharing
       alone cannot reach their budgets.
     - Complex products with three real multiplies, which give the same
       codes.
     - ``unit_rot``, ``unit_lin``. ``make synth`` (over the budgets, known
       issue).
   * - DR29
     - medium
     - The root enumerator of the reduced build, with four children and
       preselection, was over the 50,000-cell partition limit.
     - ``hl_enum`` selects the kept entries of each axis before squaring
       them, and ``hl_kbest`` is laid out as blocks.
     - ``make synth-unit UNIT=hl_enum``, ``make synth SYN_SIZE=reduced``, and
       ``unit_enum`` with every distance up to the cap through both axis
       terms
   * - DR30
     - low
     - The wider ``rinv`` and ``rtil`` grow the R group from 28 to 31 macros
       per bank.
     - Accepted. A reduced build stores only its own streams' fields.
     - ``unit_tbuf`` and ``unit_tbuf_small`` check the tiling and print the
       macros per bank
   * - DR31
     - high
     - A column pair at condition number 1,000 gives ``rtil`` of about 500,
       where Q4.16 saturates at 8.
     - ``rtil`` in Q11.16 and ``rinv`` in Q12.16. The rank flag is set at
       ``rdiag`` of 16 or less.
     - ``unit_qrd`` and ``unit_qrd_small``, no field saturated at condition
       numbers 100, 300 and 1,000
   * - DR32
     - medium
     - A build with ``MAX_STREAMS`` 2 receives a set with ``nss`` 4 or
       ``nrx`` 4.
     - The set is framed and checked, no tone is written and ``CSI_GEOM`` is
       set, so every vector that reads it is an error vector.
     - ``top_limits_small``
   * - DR33
     - medium
     - ``hl_llr`` formed the bias and gain products of the whole list in
       every cycle, though a list arrives at most every other cycle.
     - Half of the list in each of two cycles, with hardware only for the
       streams of the build.
     - ``unit_llr``, ``top_random_tree``. ``make synth`` (over the budget,
       known issue).
   * - DR34
     - high
     - ``hl_tbuf`` and ``hl_out`` wrote straight into their macros, whose
       clock pins sit deep in the clock tree, and ``hl_tbuf`` failed hold
       on 2,051 endpoints.
     - A register stage in front of the macros of both units, with no
       latency change.
     - ``top_bank_ready_read`` and ``top_out_buffer_read`` (both sizes),
       ``unit_tbuf``, ``unit_out``, ``make pnr PARTS="hl_tbuf hl_out"``
   * - DR35
     - medium
     - Inputs were launched 50 ps after an ideal clock edge, while the flops
       of a partition sit 59 to 150 ps into its own clock tree.
     - ``syn/constraints.sdc`` launches every input at the clock arrival at
       a reference pin of the partition, per corner, with the figures of
       ``make pnr-clock`` kept in ``syn/config.mk``.
     - ``make pnr``, ``make pnr-report``
   * - DR36
     - high
     - A pivot just above the rank threshold at condition numbers of 640 to
       943 gave a Q R error of 1.65e-3, taken with the float Q of numpy.
     - None in the arithmetic. The figure was a forward error of R. With Q
       rebuilt from the CORDIC directions of the block, Q R meets 2^-12.
     - ``unit_qrd_rank``
   * - DR37
     - medium
     - The admission outputs of ``hl_rot`` depend on ``swap_wait_i``
       through the wait compare, which mapped to a ripple chain, and the
       routed ``hl_rot`` missed WC setup by 19.0 ps.
     - The compare is a prefix tree of greater and equal flags.
     - ``unit_rot``, ``unit_rot_small``, ``top_age_window_small``,
       ``top_mode_race_small``, ``make pnr PARTS=hl_rot``
   * - DR38
     - medium
     - Macro pins driven from unit ports through logic: the read request of
       ``hl_tbuf``, the ``hl_out`` read from ``m_llr_tready`` and the
       register-file write of ``hl_qrd_post``.
     - Every pin of these macros comes from a flop of its unit. Latencies
       stay 44 and 127.
     - ``top_out_ready_edges``, ``top_out_fill_levels``,
       ``top_out_class_change``, ``top_out_latency_hold``,
       ``top_bank_read_corners`` (both sizes), ``unit_out``, ``unit_tbuf``,
       ``unit_rot``, ``unit_qrd_post``, ``make formal`` (``hl_tbuf`` prove,
       ``hl_out`` late), ``make mutants ONLY='M49|M50'``
   * - DR39
     - medium
     - The layout of the block ``hl_qrd_step0`` stopped in its final power
       grid report (PSM-0069). The block grid ends at M5 and misses the M4
       power pins of its register files.
     - The block grid connects every macro inside a block from M4 to M5.
     - ``make pnr-pdn PNR_UNIT=hl_qrd_core PNR_BLOCK=hl_qrd_step0`` (grid
       check of ``syn/pdn_check.tcl``), and ``make pnr-block`` of that block
   * - DR40
     - medium
     - Hold repaired to a 10 ps margin on estimated parasitics. The extracted
       routing of ``hl_lin``, ``hl_tbuf`` and ``hl_qrd_step0`` then missed
       BC hold.
     - Hold repair to a 30 ps margin in every partition.
     - ``make pnr``, ``make pnr-report``
   * - DR41
     - high
     - The interface clock places every input launch inside the receiving
       partition's own clock window, so setup and hold across a boundary
       can be optimistic by the difference of the two spreads.
     - None in the constraints.
     - None. A joined timing run of routed neighbours is not built (known
       issue).
   * - DR42
     - medium
     - The 30 % port budgets let a joined path take 1.4 cycles and still
       pass in both partitions.
     - None in the layout constraints.
     - ``make synth-join`` times the unit-to-unit paths at full size against
       unit models (known issue)
   * - DR43
     - low
     - The 50 ps minimum input delay is above the fastest clock-to-output of
       the library at BC (33 to 45 ps).
     - None.
     - None (known issue)
   * - DR44
     - low
     - The sign-off run builds its own clock tree, so the reference pin may
       no longer be the earliest and the spread may have grown.
     - ``make pnr-report`` prints the earliest and latest routed clock
       arrival of each corner against the hold launch and output capture.
     - ``make pnr-report``, which names such a part and does not fail on it
       (known issue)
   * - DR45
     - low
     - The notes on the ``hl_out`` slots let an entry pass an older one still
       in the memory after a stall.
     - The notes state the condition of the RTL. Every older entry has been
       fetched and the slots have room, counting a word that lands in the
       same cycle.
     - ``top_out_fill_levels``, ``top_out_latency_hold``, ``unit_out``,
       ``make formal`` (``hl_out`` order and late)
   * - DR46
     - low
     - The specification gave no cycle in which an event of a vector in
       flight reaches its status bit and counter, so a clear that meets it
       had no defined outcome.
     - The outcome is free while the vector or tone is in flight, and every
       event has landed once nothing is in flight and no bank is writing.
     - Every top-level test compares the registers and ``irq`` with the model
       when idle. ``top_status_meets_event`` (both sizes).
   * - DR47
     - low
     - The specification did not say whether a reset ends the tree-to-linear
       gap.
     - Reset ends the gap, as the admission counter is cleared.
     - ``top_bank_read_corners`` (both sizes) resets inside the gap and
       admits a linear beat in the first accepting cycle

Noise-unit tree search
----------------------

A later review read the requirements, the plan of the noise-unit tree search
and of eight receive chains, and the specification of the built arithmetic.
Its finding on the tree search is below. Its findings on eight receive
chains are taken up with that feature.

.. list-table::
   :header-rows: 1
   :widths: 5 6 30 30 29

   * - id
     - severity
     - failing case
     - fix
     - check
   * - NR5
     - medium
     - An acceptance of each lane within 1 +- 1/16 of float K-best max-log
       cannot hold. A float LLR of 2.4 gives at best 2, a ratio of 0.83, and
       every lane below 8 in magnitude is off by rounding alone.
     - The LLR gain is fitted over the lanes that do not clip and must lie
       within 1 +- 1/16, and no lane whose float LLR is at least one LSB may
       have the other sign.
     - ``top_sinr_cap_cond10``, ``top_sinr_cap_cond100``, their ``_b`` seeds
       and ``_small`` lines apply the rule to K-best, MMSE and MMSE-SIC from
       40 to 60 dB. Condition 1,000 is measured and reported
       (``top_sinr_cap_cond1000``, both sizes).
