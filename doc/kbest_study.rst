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

Noise-unit formats
------------------

The tree search runs in noise units, and the widths of its fields were chosen
on paper. ``kbest_study.py`` checks them with an integer NumPy emulation of the
specification's formats for the tree class: tone exponent, sigma, the noise
shift n and sn, ``rdiag``, ``roff`` and ``ninv``, qh in Q2.16 and yr in Q16.8,
then g and pj from AT, the residual b, d, dq, t, the metric limit, bias
removal, gt, LLR rounding and the clip. The QR is the float sorted QR of the
normalized extended matrix with the record's sigma, rounded to the record
formats, so the CORDIC error of the block is left out. The reference is float
K-best max-log at the same K on the same quantized inputs, with the exact noise
variance. From the record fields on, the emulation gives the lanes of
``tree_list`` and ``tree_llrs`` in ``hl_model`` bit for bit: ``kbest_study.py
--check-model`` builds both on 10,240 random vectors (condition number 1 to
1,000, 30 dB to zero noise, four modulation sets, K of 4 and 16, preselection
off and on, four SCALE values) and finds no lane that differs.

Channels, symbols and noise are drawn as in the ``sinr_cap`` tests: 4x4
4096-QAM, 0.05 of full-scale power per receive chain, scaled unitary channels
at condition number 1 and channels of condition number 10, 100 and 1,000
otherwise, 600 vectors per point, seed 2026, preselection off. Each point takes
the SCALE and the rule of the tests. The gain is fitted over the lanes whose
float LLR is from 8 to below 127 and that do not clip in the block (a dash
marks fewer than 50 such lanes), and opposite signs are counted over the
about 28,000 lanes per point whose float LLR is 1 LSB or more. The figures come
from ``make study``.

.. list-table::
   :header-rows: 1

   * - condition
     - SNR
     - n max
     - n at cap
     - K = 16 gain
     - K = 16 opposite
     - K = 4 gain
     - K = 4 opposite
   * - 1
     - 30 dB
     - 6
     - 0
     - 0.997
     - 0
     - \-
     - 0
   * - 1
     - 40 dB
     - 7
     - 0
     - 1.000
     - 0
     - 1.000
     - 0
   * - 1
     - 50 dB
     - 9
     - 0
     - 1.000
     - 0
     - 1.000
     - 0
   * - 1
     - 60 dB
     - 11
     - 0
     - 1.000
     - 0
     - 1.000
     - 0
   * - 10
     - 30 dB
     - 7
     - 0
     - \-
     - 0
     - \-
     - 3
   * - 10
     - 40 dB
     - 8
     - 0
     - 1.000
     - 0
     - 1.000
     - 0
   * - 10
     - 50 dB
     - 10
     - 0
     - 1.000
     - 0
     - 1.000
     - 0
   * - 10
     - 60 dB
     - 12
     - 7 %
     - 1.000
     - 0
     - 1.000
     - 0
   * - 100
     - 30 dB
     - 7
     - 0
     - 0.948
     - 21
     - \-
     - 43
   * - 100
     - 40 dB
     - 8
     - 0
     - 0.997
     - 47
     - 0.986
     - 84
   * - 100
     - 50 dB
     - 10
     - 0
     - 0.998
     - 8
     - 0.994
     - 49
   * - 100
     - 60 dB
     - 12
     - 13 %
     - 1.000
     - 0
     - 0.999
     - 0
   * - 1,000
     - 40 dB
     - 8
     - 0
     - 0.952
     - 148
     - 0.905
     - 472
   * - 1,000
     - 50 dB
     - 10
     - 0
     - 0.976
     - 274
     - 0.960
     - 257
   * - 1,000
     - 60 dB
     - 12
     - 15 %
     - 0.973
     - 372
     - 0.934
     - 434

At 20 dB no point has 50 lanes to fit, and 0 to 47 lanes have the opposite
sign. At condition number 1 and 10 the formats meet the rule from 40 dB on,
with gains within 0.1 % of 1. At 100 and 1,000 they do not.

The residual b and yr never saturate. The noise shift reaches its cap of 12 at
60 dB on channels with a large entry, where N is still above 2^8, so sn stays
in [2^16, 2^17). The distance limit of dq acts on far children in every
vector at condition number 1, 60 dB, K = 16 and in up to 10 % of the vectors
at 60 dB otherwise, and those children have metrics past the limit anyway.
The best final entry reaches 2^21 - 2^14, above which the metric limit can
change LLRs, in 0.2 to 1.8 % of the vectors at condition number 1,000 from
50 dB on, and never elsewhere.

To find where the differences come from, the study runs three more searches
on the same vectors: the float search on the record's own sigma and QR, the
float search on received vectors moved by 10^-3 sigma, and the emulation with
the Q1.16 constant A in place of AT for g and pj. It also counts the vectors
whose final list equals the float one and measures those alone.

.. list-table::
   :header-rows: 1

   * - condition, SNR, K
     - same list
     - gain, same list
     - opposite, same list
     - record sigma opposite
     - moved opposite
     - A gain
     - A opposite
   * - 100, 40 dB, 16
     - 75 %
     - 1.001
     - 0
     - 0
     - 5
     - 0.951
     - 95
   * - 100, 40 dB, 4
     - 92 %
     - 1.000
     - 0
     - 0
     - 9
     - 0.958
     - 139
   * - 100, 50 dB, 16
     - 92 %
     - 1.000
     - 0
     - 8
     - 8
     - 0.994
     - 104
   * - 100, 50 dB, 4
     - 97 %
     - 1.000
     - 0
     - 11
     - 0
     - 0.976
     - 155
   * - 1,000, 40 dB, 16
     - 35 %
     - 0.998
     - 0
     - 0
     - 6
     - 0.968
     - 155
   * - 1,000, 50 dB, 16
     - 63 %
     - 1.000
     - 0
     - 40
     - 34
     - 0.961
     - 534
   * - 1,000, 60 dB, 16
     - 60 %
     - 1.000
     - 0
     - 317
     - 30
     - 0.944
     - 907
   * - 1,000, 60 dB, 4
     - 81 %
     - 1.000
     - 0
     - 226
     - 42
     - 0.888
     - 682

Where the final list equals the float one the gain is within 0.2 % of 1 and
no sign is opposite, so the metric formats are fine grained enough. The
losses come from lists that part from the float ones, which the search
amplifies on ill-conditioned channels. We draw three conclusions.

* AT is needed. With the Q1.16 constant A, whose 4096-QAM code 1254 is
  2.3 * 10^-4 below 2^16 / sqrt(2730), an outer level of a strong stream at
  60 dB lands about 0.3 sigma off. Fewer lists then match the float ones (30
  to 79 % with K = 16 from 40 dB on at condition number 1 and 10, against 94
  to 98 % with AT), and 13 signs turn at condition number 10, 40 dB, K = 4.
* The record's sigma, which the QR uses in the extended rows, has five to
  seven significant bits from 50 dB on. At condition number 1,000 and 60 dB
  the float search on it alone has 317 opposite signs.
* At condition number 100 and 1,000 the float search itself changes up to 51
  signs when the received vector moves by 10^-3 sigma. No fixed-point search
  can promise to meet a rule of no opposite sign there, and the tests at those
  condition numbers measure the list search as much as the formats.
