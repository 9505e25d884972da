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

Two builds are used, with 2,048-tone banks and with 256-tone banks. Tests
whose line in ``dv/tests.txt`` has ``+BANK_TONES=256`` run on the second.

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
       CANCEL, the interrupt, and the K-best detector refused.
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
  most one bank reading, swaps and rule-3 frees only of ready banks.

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
       written map after claim and reset, drain to free, both sizes.
   * - ``unit_qrd_core``
     - The CORDIC QR against an independent Python implementation of the
       specification, every output bit, 724 tones with corner cases, and the
       rate.
   * - ``unit_recip``
     - The reciprocal against integer division, exhaustive over the widths
       used.
   * - ``unit_qrd_post``
     - The record back end against an independent Python implementation,
       every record bit.
   * - ``unit_qrd``
     - The whole QR unit on 1,230 tones up to condition number 1,000: the
       largest element error of Q R against the permuted extended matrix,
       agreement with ``numpy.linalg.qr``, pivot order, rank flags and the
       rate.
   * - ``unit_rot``
     - Admission, bank rules and rotation against a cycle model in the
       testbench.
   * - ``unit_lin``, ``unit_llr``
     - Both detectors and the LLRs of every modulation against an
       independent Python implementation, every output bit.
   * - ``unit_out``
     - Exact latency of both classes under random ready, stall and release
       with 64 held, reset in flight.
   * - ``unit_ctl``
     - Every register, PSLVERR case, strobe and meeting of the specification
       against a register model in the testbench.
   * - ``unit_model``
     - The reference model against hand-computed cases and against QR
       reconstruction in real arithmetic.

The unit models in these testbenches were written by the unit's designer
from the specification. They catch coding slips, not a misreading shared
with the RTL, which the top-level comparison with ``hl_model`` covers.

Planted faults
--------------

``dv/mutants.tsv`` lists 30 deliberate test bugs, one line each, drawn with
``shuf`` across the units by ``scripts/mutants.py``, half of them in control
logic. Each row gives the old text, the new text and the test that must catch
it. ``make mutants`` applies each to a copy of the tree, never to the tree
itself, and runs its test. A build error or a wall-clock time-out is not a
kill. One survivor, M17, is an equivalent mutant and is waived in
``dv/mutants_waived.tsv`` with its reason.

Formal proofs
-------------

``make formal`` runs SymbiYosys on four units at 256-tone banks. Each proved
property is also written as a concurrent assertion in ``dv/formal/*_sva.sv``
and bound into every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - proof
     - properties
     - result
   * - ``hl_rot_admit`` prove
     - ``s_rx_tready`` low in reset, in the cycle after reset and after a
       handshake, outstanding count within 32 and 64, no linear beat within
       82 cycles of a tree beat
     - unbounded (abc pdr)
   * - ``hl_tbuf`` prove, with ``hl_rot``
     - no Q read of a free or writing bank, at most one bank reading, a claim
       takes only a free bank
     - unbounded (abc pdr)
   * - ``hl_tbuf`` count, with ``hl_rot``
     - no R read of a free or writing bank, a draining bank frees only with
       no vector in flight, no claim of a bank with vectors in flight
     - bounded, depth 60
   * - ``hl_out`` order and data
     - every written vector presented once and in order, never before it is
       due, presented at t0 + 44 once every earlier vector has left, payload
       held until the handshake
     - bounded, depth 56 (order) and 46 (with the 384-bit data)
   * - ``hl_ctl`` prove
     - an access that ends with ``PSLVERR`` changes no output or later read,
       the pending set holds while armed
     - unbounded (abc pdr)

Each proof has a cover task that reaches the interesting cases, so the
proofs are not vacuous. The bounded proofs cover few drain transitions and
never wrap the 64-entry output buffer.

Coverage
--------

``make coverage`` builds every unit testbench and both top-level builds with
line and user coverage, runs the whole list and merges the results. It fails
below 90 percent line or branch coverage of ``rtl/``, on a cover point that
is never hit, or on an exclusion without a reason. The cover points are in
``dv/tb/hl_cover.sv``: each bank rule, each way a rule-3 wait ends, discard,
drain and admission limits, every modulation on every stream, both linear
detectors, every ``nss`` and ``nrx``, each cause of an error vector, each
counter, the interrupt and each cause of ``PSLVERR``. Verilator measures
procedural code only, so continuous assignments are not part of the figure.

Not run yet
-----------

* The K-best detector is not built, so its tests, the merge-network proof and
  the accuracy target wait for it.
* No gate-level simulation has been run.
