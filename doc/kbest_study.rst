K-best float study
==================

A floating-point model of the tree search fixes the number of children C
that each parent enumerates below the root and shows what preselection
costs. The model (``dv/py/hl_float.py``) follows the search of the interface
specification, section "K-best detection", in real arithmetic:

* sorted QR of the MMSE-extended matrix, smallest remaining norm first;
* a root level that keeps the K nearest children of its one parent, and C
  nearest children per parent on every further level, ordered by partial
  metric, then by the rank of the I level and of the Q level, each ranked
  by distance and then level;
* a merge that keeps the K smallest accumulated metrics, ties broken by
  parent index and child rank;
* with preselection, at the root level only, the points whose I and Q signs
  are both opposite to those of yt of the root stream (its MMSE estimate)
  are excluded, and the remaining points of the other I sign come after
  those of the same I sign when metrics tie;
* removal of the sigma^2 \|x\|^2 bias from the final list, list max-log LLRs
  and the clip value for a bit without a counter-hypothesis.

Fixed-point effects are left out (rounding, saturation and the clamp of the
partial metric), so a gap between this model and the block is a fixed-point
loss. The reference is the exhaustive max-log detector over every transmit
vector.

Channels are i.i.d. Rayleigh with unit-variance entries, symbols uniform and
noise complex Gaussian, seeded with 2026. The SNR is the symbol energy of one
stream over the noise variance of one receive chain. The SNR of each point
is interpolated from a sweep of the exhaustive detector at the target BER.
Each point then compares the hard decisions of both detectors on the same
12,000 vectors. The figures come from ``make study``, run with two
processes.

K = 16, BER ratio of the K-best search to the exhaustive detector:

.. list-table::
   :header-rows: 1

   * - geometry
     - target
     - SNR
     - exhaustive BER
     - C = 2
     - C = 2, presel.
     - C = 4
     - C = 4, presel.
     - C = 8
     - C = 8, presel.
   * - 4x4 16-QAM
     - 1e-2
     - 13.00 dB
     - 8.57e-3
     - 1.061
     - 1.069
     - 1.002
     - 1.010
     - 1.000
     - 1.008
   * - 4x4 16-QAM
     - 1e-3
     - 16.66 dB
     - 4.79e-4
     - 1.663
     - 1.793
     - 1.087
     - 1.217
     - 1.000
     - 1.130
   * - 3x3 64-QAM
     - 1e-2
     - 21.59 dB
     - 8.87e-3
     - 1.031
     - 1.041
     - 1.010
     - 1.020
     - 1.006
     - 1.016
   * - 3x3 64-QAM
     - 1e-3
     - 26.35 dB
     - 7.82e-4
     - 1.083
     - 1.083
     - 1.000
     - 1.000
     - 1.000
     - 1.000

Without preselection, C = 2 misses the 1.3 limit at the 4x4 1e-3 point.
C = 4 meets it at every point, and C = 8 gains little for twice the
enumeration work and a tree latency past 128 cycles. The tree search is
therefore built with C = 4.

Preselection acts at the root level only. It costs about 0.01 at the 1e-2
points and 0.13 at the 4x4 1e-3 point, and nothing at the 3x3 64-QAM 1e-3
point, so every C of at least 4 stays within the limit. Applied on every
level, with every stream keeping three quadrants of its own MMSE estimate,
it had measured 1.246, 3.804, 1.065 and 1.485 at C = 4 on the same vectors,
which led to the root-only rule.

The sweep interpolation put the 1e-3 points at an SNR where the exhaustive
detector measured 4.8e-4 and 7.8e-4 on the comparison vectors, so those
ratios are taken slightly below the target BER. The exhaustive detector makes
92 bit errors at the 4x4 1e-3 point and 169 to 1,916 at the others. Because
both detectors see the same vectors, the spread of a ratio comes from the
bits on which they differ. Counted that way, the standard deviation at C = 4
is about 0.05 at the 4x4 1e-3 point with preselection, 0.03 without it, and
below 0.01 at the other points. The fixed-point tree search is measured
against the same limit in ``make test``.
