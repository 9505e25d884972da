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
                                    |                  |
                                    +--> hl_kbest (hl_enum per parent, merge)
                                                       |
                                               hl_llr (axis and list LLRs) -> hl_out -> m_llr
   s_apb -> hl_ctl (pending and active mode, status, counters, irq)

Channel path
------------

``hl_csi`` frames channel sets and tones, claims a bank at the first beat of
a set and holds ``s_csi_tready`` low while no bank is free. It normalizes each
tone to a shared exponent and takes the square root of the scaled noise
variance with a digit-recurrence unit (``hl_isqrt``). The radicand is
shifted left by two bits per step of the noise shift n, which comes from the
leading one of the mantissa and the shift amount in the exponent stage, so one
root gives both the noise-unit sigma sn and sigma = sn >> n. A tone leaves at
most once every four cycles, and ``tlast`` closes the set also when its beat is
dropped. The noise shift and sn ride beside sigma through the QR core.

``hl_qrd`` is two pipelines. ``hl_qrd_core`` runs the four column steps of the
sorted CORDIC QR, one pipeline section (``hl_qrd_step``) per step. Each step
has a module name of its own (``hl_qrd_step0`` to ``hl_qrd_step3``), and its
CORDIC units (``hl_cordic_vec`` and ``hl_cordic_rot``) are instantiated in
``hl_qrd_core`` and wired to the step, so that the layout can place every step
and every CORDIC unit as a block. A vectoring unit hands its flip and
direction bits to the rotation units of its row, so no angle is formed. Each
step has one vectoring unit for its phase steps and one for its Givens steps,
whose four Givens operations are spaced 13 cycles apart so that they fall on
different cycles of the tone. Every rotation unit handles one real pair per
cycle over the four cycles of a tone, which makes 73 CORDIC units in all (8
vectoring, 65 rotation), because a unit whose inputs are always zero (the
identity block of B in the first steps) is not built. Columns stay in slots in
index order, the pivot moves to slot 0 and R is reordered by column at the
output. The core has a fixed latency of 328 cycles and the back end 37
(``unit_qrd_core`` and ``unit_qrd_post`` in ``make test``).

``hl_qrd_post`` forms the record values that the receive path needs without a
divider: 1/r_ii, the normalized R, the R values of the tree search scaled by
2^n, the scaled S = sn R^-1, the SINR and unbias factors of both linear
detectors and the noise factor ninv. The scaled S keeps the SINR precise at
high signal-to-noise ratios, where S itself would be a few codes. The
reciprocals of the two SINRs take the scaled error variance shifted left by
24 - 2n, so that they are fixed reciprocals of a 58-bit power of two. Every
reciprocal comes from
``hl_recip``: a seed interpolated from a 64-entry table, one Newton step and a
remainder correction that makes the result exact, in ten pipeline stages
(``unit_recip``). Above 25 quotient bits (``rinv`` has 28) the correction may
add up to three, and above 28 (the SINR reciprocals have 34) the remainder is
divided once more by the seed, which leaves at most one to add. The three
small arrays of the back end sit behind ``hl_ram_1r1w`` in flops. The rounded ``qh`` and ``roff`` of a tone wait for the record
in a register file. Their word, address and write enable are registered in the
glue before it, so every pin of its macros comes straight from a flop. The
write lands in cycle 1 of the tone and the read is in cycle 36, so the stage
costs no latency and needs no bypass.

``hl_tbuf`` keeps the two banks, their states, set ids, stream and chain
counts, written maps and drain counts. Each bank stores the Q group and the
R group of a record in separate single-port memories, so a vector reads each
group once and a bank is never read and written in one cycle.

Record writes pass one register stage before the memories, so no memory pin
is driven from a port through logic alone. The set completion from
``hl_qrd`` passes the same stage, so a bank never turns ready before its
last record is in the memories, and a vector admitted in the first ready
cycle reads the new record. The written map is set by the staged write
together with the record.

Read requests from ``hl_rot`` are registered in the same way. The macros
see the enable, bank and tone one cycle after the request, and the group
arrives one cycle later, two cycles after the request. The written bit of
the tone is read from the map with the registered tone, so it arrives
together with the Q group.

Receive path
------------

``hl_rot`` is the admission point. ``s_rx_tready`` is computed from
registered state and the presented beat: the two-cycle slot, the outstanding
count against the class limit, the tree-to-linear gap and the bank rules.
An admitted vector requests its Q group in the handshake cycle and gets it
two cycles later, while its samples wait in a register stage. It is then
normalized and rotated by eight complex multipliers of three real products
each over its two cycles, and requests its R group so that the record
arrives together with y'. The rounding of y' is where the two classes part.
A linear vector keeps y' in Q4.16, and a tree vector takes it in noise units,
rounded 24 - n bits down from the exact sum and saturated to 24 bits, so the
noise shift costs a shifter in the saturation stage and no cycle. The
vector leaves ``hl_rot`` at cycle 9.

``hl_lin`` scales y' by 1/r_ii into a 33-bit yt that cannot overflow and
runs the back-substitution from the last sorted stream, one pipeline section
per level, so only the estimates saturate. Every multiplier serves the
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

``hl_kbest`` searches the sorted streams from the last one down, one
pipeline slot per stream. Slot j takes stream ``nss - 1 - j`` and slots at
or above ``nss`` pass the list on with the same delay, so only slot 0 needs
the root logic and every stream count has the same latency. The search runs
in noise units, where one unit of y' and of the R values is 2^-n of full
scale, between half a sigma and one sigma, so every field that decides a
candidate has a fixed precision against the noise and a range set by the
largest supported signal-to-noise ratio (60 dB per receive chain on channels
of condition number up to 100, ``doc/kbest_study.rst``). A constant unit forms
g once per vector from ``rdiag`` and the constellation constant at 24
fractional bits. ``roff`` waits for its level in RAM delay lines, and each
slot forms its pj in the cycle before its level. The root slot
feeds the one root parent to an ``hl_enum`` with ``K_MAX`` children. Every
later slot holds ``K_MAX/2`` enumerators with four children each and handles
half of the parents in each cycle of the vector slot. A parent's residual
needs the points of its path, which are gathered by parent index after each
merge, so the merge itself carries only the metric, parent index, child rank
and point. The merge is a pipelined bitonic network on the key (metric,
parent index, child rank) with two compare stages per cycle. Metrics are
limited to 2^22 - 1 before the network, and an empty entry carries a flag of
its own, so a limited metric never looks like an empty entry. The
preselection signs are those of the root residual, which is y' of the root
stream. The root takes 20 cycles after the root residual is ready, and each
later slot
25 cycles (residual 2, enumeration 12, merge 10, gather 1).

``hl_enum`` slices the residual of one parent by sign decisions against the
mean symbols of the multilevel partition, two decisions per cycle. Around the
sliced level it ranks the levels of each axis by distance, which for a
uniform axis is a zig-zag that continues on one side at an edge, and squares
only those distances. The first n children of a product of two ranked lists
are among the rank pairs with (i + 1)(j + 1) at most n, which are summed and
sorted exactly. With preselection the allowed points are two such
rectangles, and their sorted lists are merged.

``hl_llr`` takes the final list at cycle 112. It removes the bias of the
extended metric with one product per entry and stream, orders the entries
pairwise, and finds for every label bit the best entry and the first entry
with the other bit value. One product with the LLR gain per bit, rounding and
clipping follow, and the lanes are packed by the same packer as the linear
modes. The linear datapath handles the I axes in the first cycle of the
vector slot and the Q axes in the second.

Both classes write the output buffer in the cycle before their beat is due,
linear vectors at cycle 43 and tree vectors at cycle 126. The class gap
keeps the two write streams apart.

``hl_out`` holds up to 64 vectors in a 1R1W memory. Its output timing comes
from a one-bit delay line per class fed at admission, so a vector leaves
exactly the class latency after its handshake whatever the fill level, and
the decoder stalls ``s_rx`` through the credit count instead of stretching
latency.

The LLR write is registered before the memory as well, and the beat comes
from a head register, the first of three slots that act as the registered
output of a FIFO. The read enable and address of the memory are flops or a
decode of flops. A word is read while the next entry for the slots has a
newer entry behind it and the slots can take the word even if no beat
leaves, and it lands in the slots one cycle later. The newest entry is
taken from the write stage instead, and an entry written while every older
entry has been fetched and the slots have room (counting a word that lands
in the same cycle) goes from the write port straight into them, so a vector
written in the cycle before its beat still leaves on time and no entry can
pass an older one. A word and a captured
entry can land in the same cycle, which keeps the fetch from falling behind
the writes. With three slots the buffer drains one beat per cycle after a
stall, as the admission limits assume.

Build sizes
-----------

``MAX_STREAMS``, ``MAX_RX``, ``K_MAX`` and ``BANK_TONES`` size every datapath
unit. The buses between units keep the full-size field layout, and a unit
drives the fields of streams and lanes that its build lacks with constant
zero, so synthesis removes them together with the logic that would have fed
them. Inside the units the hardware follows the parameters:

* ``hl_csi`` normalizes only the lanes and columns of the build.
* ``hl_qrd_core`` instantiates one column step per stream of the build and
  keeps the B columns of its receive chains. The zero H rows of absent chains
  still take part in the rotations, because a CORDIC operation on (x, 0) is
  not exactly the identity and the records must not depend on the build. A
  delay line in place of the missing steps keeps the latency.
* ``hl_qrd_post`` computes the values of present streams only.
* ``hl_tbuf`` packs the fields of the build into its bank words, so a build
  with two streams and two chains stores 148 and 428 bits per tone.
* ``hl_rot`` has one complex multiplier per chain for half of the streams in
  each cycle, and ``hl_lin`` one back-substitution pair per stream pair.
* ``hl_kbest`` has one level per stream of the build and a delay for the
  others, ``hl_llr`` LLR hardware per present stream, and ``hl_out`` stores
  only the LLR lanes that the build can produce.

Every latency is the same in every build. A channel set whose geometry is
larger than the build is framed as usual, writes no tone and sets
``CSI_GEOM``, so its vectors leave as error vectors.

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
     - 2 x 2,048 x 584 bits
     - 15 ``fakeram7_2048x39`` per bank
   * - channel banks, R group
     - 2 x 2,048 x 1,319 bits
     - 34 ``fakeram7_2048x39`` per bank
   * - written maps
     - 2 x 2,048 bits
     - flops
   * - output buffer
     - 64 x 400 bits
     - 7 ``fakeregfile_64x64``
   * - QR core delay lines
     - register file delay lines
     - 31 ``fakeregfile_64x64``
   * - QR back end record wait
     - register file delay line
     - 14 ``fakeregfile_64x64``
   * - linear detector delay lines
     - register file delay lines
     - 5 ``fakeregfile_64x64``
   * - tree search constants, parent metrics and paths
     - register file delay lines, ``K_MAX`` = 16
     - 38 ``fakeregfile_64x64``
   * - LLR stage delay lines
     - register file delay lines
     - 5 ``fakeregfile_64x64``

The counts are of the full-size build. The wrappers ``hl_ram_sp`` and
``hl_ram_1r1w`` tile the macros, and the 256-tone layout build uses
``fakeram7_256x34``. ``unit_tbuf`` in ``make test`` prints
the bank macro counts of every build. Behavioural models of the three macros,
written from their pin lists, are used in simulation only.

Repeated code
-------------

The saturation functions, the strobe, the repeated runs of
``hl_qrd_post_smat``, the RAM padding, the macro models, the repeated test
blocks, and the port lists of the output checker and of the ``hl_rot`` port
map are shared. The duplicates tool still reports code that pairs by shape,
and this is kept:

* In the RTL, ``hl_rot`` and ``hl_rot_admit`` share only the port
  declarations that ``hl_rot`` passes through to its ``hl_rot_admit``
  instance. The ``hl_strobe`` instances of three ``hl_qrd_post`` submodules,
  the register hold chains of ``hl_qrd_post_smat`` and
  ``hl_qrd_post_solve``, the two- and four-lane branches of
  ``hl_qrd_post_solve`` and the parameter and port lists of parents and
  children pair by shape.
* The four column-step modules ``hl_qrd_step0`` to ``hl_qrd_step3`` repeat
  the port list of ``hl_qrd_step``, which they wrap under a name per step
  value so that each step can be a layout block. ``hl_qrd_core`` connects
  each of them with the same port map, because Verilog-2005 cannot pick a
  module name from a parameter.
* In the testbench, the "set, load, wait for the bank, commit, packet"
  pattern of ``hl_tests.sv``, the declaration blocks of tests that differ in
  their stimulus, and the net declarations of ``hl_tbuf_props.sv`` and
  ``tb_rot.sv``. The two edge tests of ``hl_tests_edges.sv`` repeat their
  set-up block, and the BER and SINR tests repeat the declarations of their
  stimulus readers.
* The unit test lanes take their clock, done and error ports from
  ``dv/unit/common/tb_lane_ports.svh`` (all but the ``hl_tbuf`` and
  ``hl_recip`` lanes), and their parameter lists still pair by shape.
* The merge proof repeats the network shape function of the RTL, and two
  loops of ``hl_kbest_topk_check`` and the helper-check instances of the
  property file and its SVA twin pair by shape.
* The gate-level wrapper ``dv/gls/hl_mimo.v`` repeats the port list of
  ``hl_mimo``, which it stands in for.
* The slack and early-arrival loops of ``syn/sta.tcl``,
  ``syn/sta_model.tcl`` and ``syn/sta_join.tcl`` pair by shape, because the
  first runs in OpenROAD and the others in OpenSTA alone, with different
  corner options.
