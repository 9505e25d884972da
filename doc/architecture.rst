Microarchitecture
=================

halite-mimo has a channel path and a receive path that meet in the channel
banks. The channel path turns channel estimates into one record per tone. The
receive path rotates each received vector by the Q^H of its tone, detects it
and writes its LLRs to the output buffer. The whole block runs on one clock
and one synchronous reset.

.. code-block:: text

   s_csi -> hl_csi -> hl_qrd -> hl_tbuf (bank 0 | bank 1)
                                    |  Q group at admission, R group later
   s_rx  -> hl_rot (admission, y' = Q^H y) -> hl_lin (MMSE, MMSE-SIC)
                                                   |
                                               hl_llr -> hl_out -> m_llr
   s_apb -> hl_ctl (pending and active mode, status, counters, irq)

The K-best detector (``hl_enum`` and ``hl_kbest``) is not built yet. It will
take the rotated vector from ``hl_rot`` and the MMSE estimates from
``hl_lin``, and hand its list LLRs to ``hl_out`` through the same lane
format.

Channel path
------------

``hl_csi`` frames channel sets and tones, claims a bank at the first beat of
a set and holds ``s_csi_tready`` low while no bank is free. It normalizes each
tone to a shared exponent and takes the square root of the scaled noise
variance with a digit-recurrence unit (``hl_isqrt``). A tone leaves at most
once every four cycles, and ``tlast`` closes the set also when its beat is
dropped.

``hl_qrd`` is two pipelines. ``hl_qrd_core`` runs the four column steps of
the sorted CORDIC QR, one pipeline section (``hl_qrd_step``) per step. A
vectoring unit hands its flip and direction bits to the rotation units of its
row, so no angle is formed. Each step has one vectoring unit for its phase
steps and one for its Givens steps, whose four Givens operations are spaced
13 cycles apart so that they fall on different cycles of the tone. Every
rotation unit handles one real pair per cycle over the four cycles of a tone,
which makes 78 CORDIC units in all. Columns stay in slots in index order, the
pivot moves to slot 0 and R is reordered by column at the output. The core
has a fixed latency of 328 cycles and the back end 37.
``hl_qrd_post`` forms the record values that the receive path needs without
a divider: 1/r_ii, the normalized R, S = sigma R^-1, the SINR and unbias
factors of both linear detectors and 1/sigma^2. Every reciprocal comes from
``hl_recip``: a seed interpolated from a 64-entry table, one Newton step and
a remainder correction that makes the result exact, in ten pipeline stages.

``hl_tbuf`` keeps the two banks, their states, set ids, stream and chain
counts, written maps and drain counts. Each bank stores the Q group and the
R group of a record in separate single-port memories, so a vector reads each
group once and a bank is never read and written in one cycle.

Receive path
------------

``hl_rot`` is the admission point. ``s_rx_tready`` is computed from
registered state and the presented beat: the two-cycle slot, the outstanding
count against the class limit, the tree-to-linear gap and the bank rules.
An admitted vector reads its Q group in the handshake cycle, is normalized
and rotated by eight complex multipliers over its two cycles, and reads its
R group so that the record arrives together with y'.

``hl_lin`` scales y' by 1/r_ii and runs the back-substitution from the last
sorted stream, one pipeline section per level. Every multiplier serves the
real part in one cycle and the imaginary part in the next, and MMSE and
MMSE-SIC share the level multipliers. MMSE uses the unsliced
estimates. MMSE-SIC slices each level on the lattice of odd integers and
cancels it through precomputed products of the normalized R and the
constellation scale. Every mode and stream count takes the same number of
cycles.

``hl_llr`` computes the max-log LLR of every label bit per axis from the
nearest levels with the bit at 0 and at 1, scales, rounds and clips it, and
packs the lanes in original stream order. For a binary-reflected Gray code
the nearest level with the other value of bit b keeps the index bits above b,
flips bit b and sets the bits below it to the old bit b, so no search over
levels is needed.

The receive path takes 8 cycles in ``hl_rot``, 18 in ``hl_lin`` and 9 in
``hl_llr``, so every vector is in the output buffer well before it is due.

``hl_out`` holds up to 64 vectors in a 1R1W memory. Its output timing comes
from a one-bit delay line per class fed at admission, so a vector leaves
exactly the class latency after its handshake whatever the fill level, and
the decoder stalls ``s_rx`` through the credit count instead of stretching
latency.

Registers
---------

``hl_ctl`` is a zero-wait-state APB4 slave. Software writes the pending mode
set and arms it with ``COMMIT``. ``hl_rot`` takes the armed set with the next
admitted ``sop`` beat, and every vector then carries its packet's mode word
down the pipe, so no unit reads a global mode register for a vector in
flight.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - size
     - macro on ASAP7
   * - channel banks, Q group
     - 2 x 2,048 x 580 bits
     - 15 ``fakeram7_2048x39`` per bank
   * - channel banks, R group
     - 2 x 2,048 x 854 bits
     - 22 ``fakeram7_2048x39`` per bank
   * - written maps
     - 2 x 2,048 bits
     - flops
   * - output buffer
     - 64 x 400 bits
     - 7 ``fakeregfile_64x64``

The wrappers ``hl_ram_sp`` and ``hl_ram_1r1w`` tile the macros. The 256-tone
layout build uses ``fakeram7_256x34``. Behavioural models of the three macros,
written from their pin lists, are used in simulation only.
