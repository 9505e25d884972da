Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and got only the requirements and the plan. They worked concrete cases
through it and recomputed its budgets. A second reading of the plan added the
cases DR13 to DR16. The tree search specification got the same review before
its RTL was written, which added DR17 to DR24. The build-size parameters and
the wider record added DR25 to DR30, the synthesis runs of both sizes added
DR31 to DR33, and the layout and closing checks added DR34 to DR37. The
registered macro pins and the interface clock of the layout constraints
added DR38 to DR40, and a review of both, from the requirements and the
changed notes only, added DR41 to DR47. Each row gives the failing case, its
severity, the fix that went into the plan and the specification, and the
test or run that covers it. Test names are those printed by ``make test``,
and formal jobs are named by their proof file and task in ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR1
     - MMSE stream with the decoder stalled until 64 vectors are buffered,
       then ``m_llr_tready`` high. A vector admitted at once finds about 28
       beats ahead of it and leaves about 63 cycles after admission.
     - high
     - Admission limit per class on vectors in the pipe and the buffer, 32
       for the linear class and 64 for the tree class.
     - ``top_stall_release`` (linear class, 32 vectors held) and
       ``top_stall_tree`` (tree class, 64 held). Every top-level test fails a
       vector that sees ``m_llr_tready`` high from its admission on and does
       not leave at exactly its class latency. ``make formal``
       (``hl_rot_admit`` prove) proves both limits.
   * - DR2
     - Tree packet followed by a linear packet. With a gap of exactly the
       latency difference the last tree vector and the first linear vector
       reach the ``hl_out`` write port in one cycle and one is lost.
     - high
     - Gap of L_tree - L_lin + 2 cycles after the last tree admission (85
       with the tree latency of 127). Checker on the ``hl_out`` write
       spacing.
     - ``hl_out_checker`` in every top-level test, and
       ``top_mode_swap_tree`` with tree and linear packets back to back
       under decoder stall. ``make formal`` (``hl_rot_admit`` prove) proves
       the gap, and ``top_throughput_tree`` prints it. The gap is on the
       known-issues list.
   * - DR3
     - The linear and tree LLRs need 1/sigma^2, the unbias factor and the
       SINR per stream, which would need dividers in the receive path.
     - medium
     - The QR back end stores 1/sigma^2 and per-stream SINR and unbias
       factors for MMSE and MMSE-SIC. Reciprocals use a table, a Newton step
       and a remainder correction.
     - ``unit_qrd_post``, ``unit_recip``. ``make elab`` fails on a divide,
       modulo or power cell with an operand that is not constant, in every
       build. The divides in the RTL are all in parameter and index
       expressions.
   * - DR4
     - Two channel sets arrive after reset before any data. The first
       packet's swap took an arbitrary ready bank.
     - high
     - Set id on every ``s_csi`` and ``s_rx`` beat. A swap takes the ready
       bank whose id matches.
     - ``top_two_sets``
   * - DR5
     - The ``s_rx`` beat was registered before the admission check, so a
       beat held for the class gap or a bank wait was already accepted and
       its wait counted in its latency.
     - medium
     - ``s_rx_tready`` is the admission decision and may depend on the
       presented beat.
     - Every top-level test measures latency from the handshake, among
       them ``top_latency``, ``top_two_sets``, ``top_stall_release`` and
       ``top_throughput_tree``, where a linear beat waits for the class gap.
   * - DR6
     - Reset in mid-symbol while the upstream carries on. The beat waited
       for a swap that sits behind it and ``s_rx`` hung.
     - high
     - Only a first-of-symbol beat with ``swap`` waits. Other beats naming a
       set that is not reading leave as error vectors.
     - ``top_reset_mid``
   * - DR7
     - An ``s_csi`` beat with a bad tone index also carries ``tlast``. It
       was dropped with its ``tlast`` and the bank stayed in writing.
     - high
     - ``tlast`` always closes the set. A tone-index change drops the
       unfinished tone.
     - ``top_malformed_csi``, ``unit_csi``
   * - DR8
     - Swaps were paired with sets by position. A missing ``s_rx_tlast`` or
       a dropped packet shifted every later packet onto the wrong set.
     - high
     - Set ids with the four bank rules. A ready set that a swap does not
       name is discarded with a status bit.
     - ``top_missing_tlast``, ``top_unused_set``
   * - DR9
     - A per-record tag matched records that were never written, after
       reset, from random initial memory or after tag wrap.
     - high
     - Written map of one bit per tone and bank in flops, cleared on reset
       and on claim.
     - ``top_unwritten``, ``unit_tbuf``
   * - DR10
     - The layout partitions as planned were 170,000 and 180,000 cells, far
       past what routes on a 24 GB machine.
     - high
     - Partitions of whole units in the reduced build (two streams, two
       receive chains, ``K_MAX`` 4, 256-tone banks), each under 50,000 cells
       by the reduced ``make synth`` count.
     - ``make synth SYN_SIZE=reduced`` and ``make synth`` give these cells
       per unit, reduced and full size:

       * ``hl_ctl`` 1,965 and 2,034
       * ``hl_out`` 942 and 996
       * ``hl_csi`` 7,880 and 19,055
       * ``hl_tbuf`` 5,744 and 27,144
       * ``hl_rot`` 23,072 and 78,018
       * ``hl_lin`` 41,347 and 131,616
       * ``hl_qrd_core`` 367,981 and 1,443,235
       * ``hl_qrd_post`` 82,697 and 155,844
       * ``hl_kbest`` with ``hl_enum`` 199,793 and 1,871,899
       * ``hl_llr`` 109,667 and 332,460

       The first six are flat partitions. With the current SDC ``make pnr``
       has routed ``hl_ctl``, ``hl_csi``, ``hl_out`` and ``hl_rot`` with no
       router DRC violation, meeting setup and hold at both corners.
       ``hl_lin`` and ``hl_tbuf`` route with DRC 0 and miss BC hold by 0.6
       and 15.6 ps at macro data pins. ``hl_llr``, ``hl_qrd_post`` and
       ``hl_kbest`` are split into blocks, of which only
       ``hl_qrd_post_smat`` has been laid out, and ``hl_qrd_core`` has no
       partition. All of this is on the known-issues list.
   * - DR11
     - The QR needs 448 CORDIC operations per tone, not 320, and a
       14-iteration unit is larger than planned.
     - medium
     - Skipping rotations of known zeros. Iteration count and widths fixed in
       the specification (18 iterations, 26-bit words). Budget of 300,000
       cells for ``hl_qrd``.
     - ``unit_qrd_core`` and ``unit_qrd``, with a QR element error of 3.3e-5
       and 2.9e-5 on directed worst couplings at condition number 1,000.
       The forward check of R on those couplings (``unit_qrd_worst``) fails
       and is listed as a known failure. Units whose inputs are always zero
       are not built (73 CORDIC units at full size instead of 78, 20 at the
       reduced size), and known-zero entries are not stored. ``make synth``
       gives ``hl_qrd_core`` 1,443,235 and ``hl_qrd_post`` 155,844 cells at
       full size, and 367,981 and 82,697 at the reduced size. The excess
       over the budget is on the known-issues list, as is the merge of
       half-used Givens steps, which is not built.
   * - DR12
     - ``hl_kbest`` at K = 16 came to 0.8 to 1.0 million cells.
     - medium
     - Per-level products formed once per vector and shared by all parents,
       narrow error squares, RAM delay lines instead of flop chains. Budget
       of 500,000 cells.
     - ``unit_kbest`` and ``unit_enum``. ``make synth`` gives 1,871,899
       cells for ``hl_kbest`` with ``hl_enum`` at full size (WC slack
       +1,382.1 ps), and ``make synth SYN_SIZE=reduced`` 199,793
       (+1,630.0 ps). The full size is far over the budget, which is on the
       known-issues list.
   * - DR13
     - A reset between a channel set and its packet clears the banks. The
       packet's first beat names the lost set with ``swap`` and waits under
       rule 3, and every later set is discarded because its id differs, so
       ``s_rx`` stays blocked.
     - high
     - Rule 3 discards only ready sets older than the one it waits for. A
       ready newer set, or the ``SWAP_WAIT`` limit, ends the wait with an
       error vector and status bit ``SWAP_GIVEUP``.
     - ``top_reset_csi_then_packet``
   * - DR14
     - A dropped packet leaves its set ready while the other bank is reading
       the finished packet. The next set waits on ``s_csi`` for a free bank
       and its packet never comes, so both ports wait forever.
     - high
     - ``discard`` bit on the first beat of a set frees every ready bank. A
       swap in the same cycle keeps its bank.
     - ``top_discard``, and ``top_discard_swap`` for the swap in the same
       cycle
   * - DR15
     - A symbol truncated without ``tlast`` makes the next packet's ``sop``
       beat not first of its symbol. Its mode and swap were ignored and the
       packet was detected in the old mode with ``err`` clear.
     - high
     - Every ``sop`` beat is first of its symbol. Its mode and swap apply and
       status bit ``RX_FLAG`` is set.
     - ``top_sop_truncated``
   * - DR16
     - A draining bank became free after the last bank read, early in the
       tree pipe, so a new set could claim it and change the stream count
       under vectors still in flight.
     - high
     - Every vector carries ``nss`` and ``nrx`` from admission. A draining
       bank is freed only when every vector admitted against it has left on
       ``m_llr``.
     - ``top_drain_busy``. ``make formal`` (``hl_tbuf`` count, bounded at
       depth 60) checks that a bank leaves draining only with no vector in
       flight.
   * - DR17
     - Tree traffic at one beat every two cycles with ``m_llr_tready`` high
       and a tree latency of 128. At cycle t the vectors of t - 2 to
       t - 128 are outstanding, 64 of them, so the limit of 64 holds
       ``s_rx_tready`` low for one slot every 129 cycles.
     - high
     - Tree latency 127, so at most 63 tree vectors are outstanding at full
       rate. Gap 85.
     - ``top_throughput_tree`` (0.5000 vectors per cycle in tree mode) and
       ``top_latency_tree`` (127 cycles)
   * - DR18
     - Preselection at every level, each stream keeping three quadrants of
       its MMSE estimate. The float study (``make study``) gave a BER ratio
       of 3.80 against exhaustive max-log at the 4x4 16-QAM 1e-3 point and
       1.49 at the 3x3 64-QAM 1e-3 point, against a limit of 1.3.
     - high
     - Preselection at the root level only, on the signs of yt of the root
       stream, which equal its MMSE estimate. The float study had measured
       this rule.
     - ``top_ber_*`` with preselection on, ratios of 1.062, 1.050, 1.095
       and 1.074 against the limit of 1.3
   * - DR19
     - Children ordered by (partial metric, LI, LQ). When the distance cap or
       the rounding of t makes two metrics equal, a far level with a lower
       code comes before a near one (16-QAM with every I distance above the
       cap, or 4096-QAM with g = 1 where many Q levels have t = 0), so an
       enumerator that walks out from the sliced point disagrees with the
       model.
     - medium
     - Levels of an axis are ranked by exact distance and then level, and
       children are ordered by (partial metric, rectangle, I rank, Q rank).
     - ``unit_enum`` directed cases at the cap and with g of 1
   * - DR20
     - Root at K = 16 with 4096-QAM and a residual 1.9 beyond the edge. The
       16 nearest points reach eight levels either side of the slice on the
       Q axis, so a fixed window around the slice is either huge or wrong.
     - medium
     - Enumeration by ranks per axis, taking the rank pairs with
       (i + 1)(j + 1) at most the child count, 50 pairs at K = 16 and 8 at
       four children.
     - ``unit_enum`` residuals outside the constellation
   * - DR21
     - Preselection with the residual inside the excluded quadrant. The
       nearest allowed points form two groups on either side of it, up to 62
       levels apart in 4096-QAM.
     - medium
     - The allowed points are split into two rectangles, each enumerated by
       ranks, and the two child lists are merged. With root-only
       preselection the case is rare but still defined.
     - ``unit_enum`` with every sign pair and residuals in every quadrant
   * - DR22
     - Zero column with zero noise variance. The column is pivoted first,
       its g is 0, every point ties, the final list holds one I level only,
       and both I bits got the clip value although exhaustive max-log gives
       0.
     - medium
     - Every bit of a stream whose g is 0 gets LLR 0.
     - ``top_corners_tree`` (zero columns with zero noise)
   * - DR23
     - The raw R field of 6 x 40 bits made the R group 1,094 bits, two bits
       past 28 macros of 39 bits.
     - low
     - ``roff`` in Q3.16 (19 bits per part), which holds every R entry of a
       normalized channel. The R group is 1,082 bits in 28 macros.
     - ``unit_qrd_post``, and ``unit_tbuf`` for the macro tiling
   * - DR24
     - A BPSK point decoded by L = 2m - P + 1 with its Q index 0 gives
       LQ = -1, so the next residual is off by one column of R.
     - low
     - The BPSK Q level is 0 with level index 0, stated in the
       specification.
     - ``unit_kbest`` and ``top_random_tree``, whose random modulations
       include BPSK
   * - DR25
     - Two streams on two receive chains in a build with ``MAX_RX`` 2 and in
       the full build. The full build runs Givens steps against the zero H
       rows 2 and 3, and a CORDIC vectoring on (x, 0) is not the identity
       (x comes out one code high, a rotated (u, 0) leaks -9 into the zero
       row), so rdiag[0] is 57,293 in one build and 57,292 in the other.
     - high
     - Every build runs the Givens and phase steps on the zero H rows too,
       and drops only the B columns of absent receive chains, which never
       mix with the others. Records are the same in every build.
     - ``unit_qrd_core_small`` and the top-level tests ending in ``_small``
   * - DR26
     - Condition number 70, QPSK at 45 dB, with ``rtil`` widened to Q11.16.
       yt = yr / r_ii still holds the coupling term and saturates at 8 on
       every vector, and MMSE makes 1,494 wrong axis decisions out of
       8,000.
     - high
     - yt is kept in Q17.16 and never saturates. The back-substitution
       subtracts from the wide yt and saturates only x. ``SAT_ROT`` no
       longer counts yt.
     - ``top_coupled`` (condition numbers 100 to 1,000 in every detector)
   * - DR27
     - One pipelined rotation unit maps to about 8,400 ASAP7 cells, so the
       78 units of ``hl_qrd_core`` come to about 650,000 cells against
       300,000. Only about 24 of the 296 operations per tone have both
       inputs zero, so skipping them saves at most 8 %.
     - high
     - Units whose inputs are always zero are not built. The 20 known-zero
       or empty slots of 260 left in shared units could save three rotation
       units by merging Givens steps m and m + 2, which is not built.
       ``hl_qrd`` stays far over its budget either way, and the excess is on
       the known-issues list.
     - ``make synth`` (both sizes). One rotation unit is 15,192 cells, and
       the 65 rotation and 8 vectoring units make up 1,096,752 of the
       1,443,235 cells of ``hl_qrd_core``.
   * - DR28
     - ``hl_rot`` already shares eight complex multipliers over the two
       cycles of a vector and ``hl_lin`` works one part per cycle, so
       sharing alone cannot bring them to their budgets.
     - medium
     - Complex products with three real multiplies, which are exact and
       give the same codes. What remains is listed with its figure.
     - ``make synth``: ``hl_rot`` 78,018 cells (its eight multipliers
       52,928) and ``hl_lin`` 131,616 (six pair units 75,561), on the
       known-issues list
   * - DR29
     - The reduced layout build still needs the root enumerator with four
       children and preselection, measured at 55,417 cells, over the
       50,000-cell partition limit.
     - medium
     - Area reduction of ``hl_enum``. If it stays over, the partition is
       listed with its count.
     - ``make synth SYN_SIZE=reduced``: ``hl_kbest`` with its enumerators is
       201,189 cells, split into blocks for layout. ``hl_enum`` now selects the kept
       entries of each axis list before squaring them, with a squarer of
       half the partial products: ``make synth-unit UNIT=hl_enum`` gives
       40,750 cells (was 55,417) with preselection and 18,881 (was 34,275)
       without, at full size, with ``unit_enum`` sending every distance up
       to the cap through both axis terms
   * - DR30
     - The R group grows to 1,182 bits with the wider ``rinv`` and
       ``rtil``, 31 macros of 39 bits per bank instead of 28.
     - low
     - Accepted; the memory table gives the new width. A reduced build
       stores only its own streams' fields.
     - ``unit_tbuf`` and ``unit_tbuf_small`` print the macros per bank and
       check the tiling. ``make synth`` does not count macros.
   * - DR31
     - A pair of columns at condition number 1,000. ``rtil`` reaches about
       500, (cond + 1/cond) / 2, where Q4.16 saturates at 8.
     - high
     - ``rtil`` in Q11.16 (27 bits) and ``rinv`` in Q12.16 (28 bits). The
       rank flag is set at ``rdiag`` of 16 or less, so that 1/rdiag fits
       ``rinv``. The R group grows as in DR30.
     - ``unit_qrd`` and ``unit_qrd_small``: no field saturated at condition
       numbers 100, 300 and 1,000, largest ``rtil`` 500.0 of 1,024
   * - DR32
     - A build with ``MAX_STREAMS`` 2 receives a channel set with ``nss`` 4
       or ``nrx`` 4. Its record has no room for the other streams and
       receive chains.
     - medium
     - The set is framed and checked as usual, no tone is written, and
       ``CSI_GEOM`` is set, so every vector that reads the set is an error
       vector.
     - ``top_limits_small``
   * - DR33
     - ``hl_llr`` had bias and LLR gain products for the whole list in every
       cycle, although a list arrives at most every other cycle.
     - medium
     - The multipliers take half of the list in one cycle and the rest in
       the next, with hardware only for the streams of the build.
     - ``unit_llr`` and ``top_random_tree``. ``make synth`` gives 332,460
       cells at full size and 109,667 at the reduced size, still over the
       budget of 50,000.
   * - DR34
     - ``hl_tbuf`` writes its record ports (1,762 bits at full size) and
       ``hl_out`` its LLR ports straight into their macros. The macros'
       clock pins sit 190 to 440 ps into the clock tree, so 2,051 endpoints
       of ``hl_tbuf`` failed hold by up to 334 ps and its layout stopped at
       the repair buffer limit.
     - high
     - A register stage in front of the macros of both units. The bank
       turns ready on the staged completion, so a vector admitted in the
       first ready cycle reads the new record. ``hl_out`` returns the staged
       entry when its beat reads the address being written, which relies on
       LLR writes never coming in adjacent cycles. No latency changes.
     - ``top_bank_ready_read``, ``top_out_buffer_read`` (both sizes),
       ``unit_tbuf``, ``unit_out``, ``make pnr PARTS="hl_tbuf hl_out"``
   * - DR35
     - The port constraints launched every input 50 ps after an ideal clock
       edge, while the flops of the partitions sit 59 to 150 ps into their
       own clock trees. Setup across a unit boundary was checked against a
       launch earlier than the real one, and hold against a launch that
       ignores the clock tree of the driving unit.
     - medium
     - A fixed neighbouring launch (45 ps for hold, 280 ps for setup) was
       tried first and stopped the larger units in their hold repair, with
       the registers behind an input up to 747 ps into the tree. Now
       ``syn/constraints.sdc`` launches every input at the clock arrival at
       one register clock pin of the partition's own tree, at each corner,
       50 ps later for hold and 30 % of the cycle plus the spread of the tree
       later for setup. Outputs are captured for setup at the earliest
       arrival. The pin and figures of each partition come from
       ``make pnr-clock`` and are kept in ``syn/config.mk``.
     - ``make pnr``, and ``make pnr-report``, which compares the figures
       with the clock tree of each routed partition
   * - DR36
     - A pivot 40 to 60 LSB above the rank threshold, at condition numbers
       of 640 to 943. The Q R error of the sigma rows, taken with the
       float Q of those rows, reaches 1.65e-3 against the 2^-12 target.
     - high
     - No change to the arithmetic. The figure was a forward error of R,
       because it took the block's R with the Q2 of ``numpy.linalg.qr``.
       With Q rebuilt from the CORDIC directions of the block, Q R is within
       1.5e-5 in every row at condition numbers up to 1,000.
     - ``unit_qrd_rank``
   * - DR37
     - With the neighbouring launch of DR35, the admission outputs of
       ``hl_rot`` (``swap_o``, ``ev_flag_o``, ``sop_admit_o`` and three
       more) depend on ``swap_wait_i`` through the wait compare, which
       mapping made a ripple chain of 16 majority cells. The routed
       ``hl_rot`` missed WC setup by 19.0 ps on it.
     - medium
     - The compare is a prefix tree of greater and equal flags, proved equal
       to ``>=`` for every 16-bit pair by a SAT check in yosys.
     - ``unit_rot``, ``unit_rot_small``, ``top_age_window_small``,
       ``top_mode_race_small``, ``make pnr PARTS=hl_rot``
   * - DR38
     - Macro pins driven from unit ports through logic: the read enables,
       bank and tone of ``hl_tbuf`` from ``hl_rot_admit``, the read enable
       and address of the ``hl_out`` buffer from ``m_llr_tready``, and the
       write side of the ``hl_qrd_post`` register file from its inputs
       through the input rounding. Their setup and hold then rest on the port
       budgets, and the layout needs hold buffers in front of the macros.
     - medium
     - Every pin of these macros comes from a flop of its unit. ``hl_tbuf``
       registers the read request, so a group arrives two cycles after its
       request, and ``hl_rot`` holds the samples a cycle longer. ``hl_out``
       reads into three slots that act as the registered output of a FIFO,
       taking the newest entry from its write stage or write port, which
       replaces the staged-entry return of DR34. ``hl_qrd_post`` registers
       the word, address and enable of its register-file write. Latencies
       stay 44 and 127.
     - ``top_out_ready_edges``, ``top_out_fill_levels``,
       ``top_out_class_change``, ``top_out_latency_hold``,
       ``top_bank_read_corners`` (both sizes), ``unit_out``, ``unit_tbuf``,
       ``unit_rot``, ``unit_qrd_post``, ``make formal`` (``hl_tbuf`` prove,
       ``hl_out`` late), mutants M49 and M50
   * - DR39
     - A block with macros of its own (``hl_qrd_step0``) stopped in its
       final report on the power grid (PSM-0069). The block grid ends at M5
       and does not reach the M4 power pins of its register files.
     - medium
     - The block grid connects every macro inside a block from M4 to M5.
     - ``make pnr-block`` of ``hl_qrd_step0`` with the grid check of
       ``syn/pdn_check.tcl``
   * - DR40
     - Hold was repaired to a 10 ps margin on estimated parasitics, and the
       extracted routing of ``hl_lin``, ``hl_tbuf`` and ``hl_qrd_step0``
       then missed BC hold by 0.6, 15.6 and 8.3 ps.
     - medium
     - The hold repair works to a 30 ps margin in every partition, above
       the larger of the two differences between estimate and extraction
       seen (10.6 ps in ``hl_lin``, 25.6 ps in ``hl_tbuf``).
     - ``make pnr``
   * - DR41
     - The interface clock of DR35 places every input launch inside the
       receiving partition's own clock window. A driver whose window is wider
       (``hl_tbuf`` had macro clock pins up to 390 ps into its tree at BC on
       the placement estimate and flops well before them, against a spread
       of 61 ps in ``hl_rot``) cannot be placed by any top-level delay so
       that both its setup and its hold across the boundary are covered.
       Setup and hold together can be optimistic by the difference of the
       two spreads.
     - high
     - None in the constraints, which keep the interface clock model of
       DR35. The check that shows it is a joined timing run of routed
       neighbours, which has not been built. Listed as a known issue.
     - none yet
   * - DR42
     - The 30 % port budgets of the SDC let a driver spend 70 % of the
       cycle from its flop to its output and the receiver 70 % from its
       input to its flop, so a joined path can take 1.4 cycles and pass
       in both partitions.
     - medium
     - None in the layout constraints, whose budgets stay as they are. The
       joined timing of ``make synth-join`` times the unit-to-unit paths
       of the full-size design against unit models (worst +1,139.7 ps
       unit to unit). Listed as a known issue.
     - ``make synth-join``
   * - DR43
     - The minimum input delay of 50 ps is above the fastest clock-to-output
       of the library at BC (33 to 45 ps for DFFHQNx1 to DFFHQx4 at a 2 fF
       load), so a boundary endpoint signed off with less than about 17 ps
       of hold slack can fail when the partitions are joined.
     - low
     - None, the 50 ps stays as the constraints set it. Listed as a known
       issue.
     - none yet
   * - DR44
     - The clock figures of a partition come from its ``make pnr-clock``
       run, and the sign-off run builds its own clock tree, so the
       reference pin may no longer be the earliest and the spread may have
       grown.
     - low
     - ``make pnr-report`` prints, per corner, the earliest and latest clock
       arrival of the routed tree against the hold launch and the output
       capture of the SDC, so that a figure that has become optimistic
       shows as a negative offset. It reports and does not fail on one.
     - ``make pnr-report``
   * - DR45
     - The notes on the ``hl_out`` slots said that an entry written while
       the slots have room goes from the write port into them. Read that
       way, an entry can pass an older one still in the memory after a
       stall.
     - low
     - The notes state the condition of the RTL: every older entry has been
       fetched and the slots have room counting a word that lands in the
       same cycle.
     - ``top_out_fill_levels``, ``top_out_latency_hold``, ``unit_out``,
       ``make formal`` (``hl_out`` order and late)
   * - DR46
     - The specification gave no cycle in which an event of a vector in
       flight (an error vector, a saturation) reaches its status bit and
       counter, so a clear that meets it had no defined outcome. The
       registered bank read moved the error-vector event a cycle later.
     - low
     - The specification makes the outcome free while the vector or tone
       is in flight, and every event has landed once nothing is in flight
       and no bank is writing.
     - every top-level test compares the registers with the model when the
       block is idle, and ``irq`` after quiet periods
   * - DR47
     - The specification did not say whether a reset ends the
       tree-to-linear gap, and the testbench predictor kept it across the
       reset.
     - low
     - Reset ends the gap, as the admission counter is cleared. The
       predictor follows.
     - ``top_bank_read_corners`` (both sizes), which resets inside the gap
       and admits a linear beat in the first accepting cycle
