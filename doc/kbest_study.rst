K-best float study
==================

Before ``hl_kbest`` is written, a floating-point model of the planned search
fixes the number of children C that each parent enumerates below the root.
The model (``dv/py/hl_float.py``) uses the sorted QR of the MMSE-extended
matrix, a root level that keeps the K nearest children of its one parent, C
nearest children per parent on every further level, a merge that keeps the K
smallest accumulated metrics, removal of the sigma^2 |x|^2 bias from the
final list and list max-log LLRs. Preselection removes, at the root level
only, the quadrant opposite to the MMSE estimate of that stream. The
reference is the exhaustive max-log detector over every transmit vector.

Channels are i.i.d. Rayleigh, symbols uniform and noise complex Gaussian,
seeded with 2026. The SNR of each point is interpolated from a sweep of the
exhaustive detector at the target BER. Each point then compares the hard
decisions of both detectors on the same 12,000 vectors. The figures come
from ``make study``.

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

C = 2 misses the 1.3 limit at the 4x4 1e-3 point. C = 4 meets it at every
point with and without preselection, and C = 8 gains little for twice the
enumeration work and a tree latency past 128 cycles. The tree search is
therefore built with C = 4.

Note that the sweep interpolation put the 1e-3 points at an SNR where the
exhaustive detector measured 4.8e-4 and 7.8e-4 on the comparison vectors, so
those ratios are taken slightly below the target BER. At about 100 to 200
bit errors per point the ratios carry a statistical spread of roughly 10 to
15 percent. The fixed-point tree search is measured against the same target
in ``make test`` once it is built.
