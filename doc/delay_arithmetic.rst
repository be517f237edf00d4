Delay arithmetic
================

The delay generator converts the geometry of a receive profile into sample
units once per firing, computes an exact delay for every element and beam at
the start of every 16-sample segment of the line, and interpolates linearly
between these exact points in every frame. The same segment start also sets
each element's apodization weight for the segment. Everything below uses
integers only, so you can write a bit-exact model from it.

Notation
--------

``>>>`` is an arithmetic right shift, which rounds toward minus infinity.
``//`` is an exact floor division of non-negative integers. ``isqrt(n)`` is the
exact integer square root ``floor(sqrt(n))``. Products and sums are exact
unless a width is given. Unless stated otherwise, a value is an unbounded
integer, and the hardware widths in `Widths`_ hold every value that a
validated profile can produce.

The inputs come from the firing's bank image and receive profile:

.. list-table::
   :header-rows: 1

   * - symbol
     - source
     - meaning
   * - ``c``
     - profile word 0, bits 15:0, unsigned
     - sound speed in 1/32 m/s
   * - ``Fq``
     - profile word 0, bits 23:16, unsigned
     - F-number in 1/16
   * - ``m0``, ``count``
     - profile word 1, bits 15:0 and 31:16
     - start depth and sample count
   * - ``ox_b``, ``oz_b``
     - profile word ``4 + 3b``, bits 15:0 and 31:16, signed
     - beam origin in micrometres
   * - ``theta_b``
     - profile word ``5 + 3b``, bits 15:0, signed
     - steering angle in units of 2 pi / 65,536 rad
   * - ``t0_b``
     - profile word ``6 + 3b``, bits 31:0, signed
     - time offset in samples with 8 fraction bits
   * - ``en_e``
     - profile word ``16 + e // 32``, bit ``e mod 32``
     - receive aperture enable of element ``e``
   * - ``x_e``, ``z_e``
     - image word ``128 + e``, bits 15:0 and 31:16, signed
     - element position in micrometres
   * - ``W[i]``
     - image word ``64 + i // 2``, bits 15:0 for even ``i`` and 31:16 for odd ``i``
     - window table entry ``i``, unsigned 16-bit
   * - ``nb``
     - firing, ``beam_count``
     - number of beams in use

Sound speed scale
-----------------

The scale ``k = f_s / c`` is 1,360 / ``c`` samples per micrometre for
f_s = 42.5 MHz. It is held with 32 fraction bits::

    K = (1360 * 2**32) // c

The division is a bit-serial restoring division at setup. For the sound
speeds that the validator admits (44,800 to 52,800) ``K`` lies between
110,627,945 and 130,382,935 and needs 27 bits. Outside that range the
delays are not specified.

Steering direction
------------------

The direction ``u_b = (sin theta_b, cos theta_b)`` comes from a CORDIC in
rotation mode with 30 iterations. Angles are in turns times 2^32, and
``x`` and ``y`` have 30 fraction bits::

    x = 652032874            # round(Kc * 2**30), Kc = prod 1/sqrt(1 + 2**(-2i)), i = 0..29
    y = 0
    z = theta_b * 2**16
    for i in 0 .. 29:
        if z >= 0:
            x, y, z = x - (y >>> i), y + (x >>> i), z - A[i]
        else:
            x, y, z = x + (y >>> i), y - (x >>> i), z + A[i]
    COS_b = x
    SIN_b = y

The updates of ``x`` and ``y`` in one iteration both use the values from
before that iteration. ``A[i] = round(atan(2**-i) / (2 pi) * 2**32)``:

.. list-table::
   :header-rows: 1

   * - i
     - A[i]
   * - 0 to 4
     - 536870912, 316933406, 167458907, 85004756, 42667331
   * - 5 to 9
     - 21354465, 10679838, 5340245, 2670163, 1335087
   * - 10 to 14
     - 667544, 333772, 166886, 83443, 41722
   * - 15 to 19
     - 20861, 10430, 5215, 2608, 1304
   * - 20 to 24
     - 652, 326, 163, 81, 41
   * - 25 to 29
     - 20, 10, 5, 3, 1

The iteration converges for angles up to 16,384 in magnitude (90 degrees).
The validator admits 8,192 (45 degrees). ``COS_b`` and ``SIN_b`` are within
2e-8 of the exact values over that range.

Exact points
------------

Segment ``s`` of the line starts at depth ``m_s = m0 + 16 s`` and covers depths
``m_s`` to ``m_s + 15``. The exact point of element ``e`` and beam ``b`` at a
depth ``m`` (``m = m_s``) is the delay ``D`` with 8 fraction bits::

    FX   = K * ox_b + 2 * m * SIN_b            # k o_b + (m / 2) u_b, 32 fraction bits
    FZ   = K * oz_b + 2 * m * COS_b
    PX_e = (K * x_e) >>> 20                    # k e, 12 fraction bits
    PZ_e = (K * z_e) >>> 20
    dx   = (FX >>> 20) - PX_e                  # F - k e, 12 fraction bits
    dz   = (FZ >>> 20) - PZ_e
    R    = isqrt(dx * dx + dz * dz)            # |F - k e|, 12 fraction bits
    D    = 128 * m + ((R + 8) >>> 4) + t0_b    # r + |F - k e| + t0, 8 fraction bits

``128 * m`` is the one-way range ``r = m / 2`` with 8 fraction bits, so it is
exact. The distance is rounded to 8 fraction bits, half up. The focal point
advances by ``32 * SIN_b`` and ``32 * COS_b`` from one segment to the next,
which the hardware adds instead of multiplying.

This is the exact point of a focused transmit. For a plane or diverging
transmit wave, :doc:`compounding` replaces the range ``r`` by the wave's
transmit term, rounded together with the distance, and adds the wave's time
offset ``t_w``. For the focused kind its rule gives the exact point above bit
for bit.

The exact points are computed for ``s = 0`` to ``S``, where
``S = (count + 15) // 16`` is the number of segments of the line, so the last
exact point lies at most 16 depths beyond the last depth of the line.

Interpolation
-------------

Between exact points the delay is linear in depth. For depth
``m = m_s + j`` (``0 <= j <= 15``) of segment ``s``, with
``Delta_s = D_{s+1} - D_s``::

    E    = 16 * D_s + j * Delta_s
    D(m) = E >>> 4
    q    = (D(m) + 2) >>> 2                    # delay in 1/64 sample
    p    = q >>> 6                             # integer delay relative to T_k
    ph   = q & 63                              # phase

``p`` is carried as a 16-bit two's complement value (the low 16 bits of
``q >>> 6``). ``D(m_s)`` equals ``D_s``. The hardware keeps ``E + 32`` per
element and beam, which folds the rounding of ``q`` into the sum, and adds
``Delta_s`` once per frame. ``p`` and ``ph`` are then bits 27:12 and 11:6 of
that value. After 16 additions ``E`` equals ``16 * D_{s+1}`` exactly, so only
``Delta`` changes at a segment boundary.

Dynamic aperture
----------------

The aperture half-width of segment ``s`` is ``h_s = max(0, r_s - 8) / (2 F#)``
with ``r_s = m_s / 2``, which is the F-number rule applied one segment late.
The aperture test uses the lateral distance only, and ``z`` is not used. With
the lateral distance ``a = |x_e - ox_b|`` in micrometres, ``k a <= h_s``
becomes ``K a Fq <= (m_s - 16) 2^34``, and the window position
``64 k a / h_s`` becomes ``K a Fq / ((m_s - 16) 2^28)``::

    P = K * Fq * a
    if m_s > 16:
        active = P <= (m_s - 16) * 2**34
        idx    = min(63, P // ((m_s - 16) * 2**28))
    else:
        active = (a == 0)
        idx    = 0
    w = W[idx]  if en_e and active and b < nb  else 0

Entry 0 is at the aperture centre and entry 63 at its edge (``P`` equal to the
bound gives 64, clipped to 63). For the admitted sound speeds and F-numbers,
``P`` never equals the bound at any 16-bit depth, so the edge element in
practice is the last one with ``P`` below the bound. The weight is evaluated
at the segment's exact point and held for depths ``m_s`` to ``m_s + 15``. While ``m_s <= 16`` the
half-width is 0, so only an element exactly at the beam origin is active, and
it takes entry 0 (the one-element aperture at depth zero). Below the bound
the quotient is at most 63, so the floor division is built from six
compare-and-subtract steps, one per pipeline stage.

The priming records ``RecPrime0`` to ``RecPrime3`` carry the taps of depth ``m0``,
so they carry the weights of segment 0.

Widths
------

.. list-table::
   :header-rows: 1

   * - value
     - format
     - note
   * - ``K``
     - unsigned 27 bits
     - 32 fraction bits
   * - ``COS_b``, ``SIN_b``
     - signed 32 bits
     - 30 fraction bits
   * - ``FX``, ``FZ``
     - signed 48 bits
     - 32 fraction bits
   * - ``PX_e``, ``PZ_e``, ``dx``, ``dz``
     - signed 28 bits
     - 12 fraction bits
   * - ``dx * dx + dz * dz``
     - unsigned 54 bits
     -
   * - ``R``
     - unsigned 27 bits
     - 12 fraction bits
   * - ``SA``, ``CA``, ``CD``
     - signed 32 bits
     - 30 fraction bits
   * - ``OX``, ``OZ``
     - signed 24 bits
     - 12 fraction bits, because ``|K * ox_b|`` stays below 2^42
   * - ``OX * SA + OZ * CA``
     - signed 56 bits
     - 42 fraction bits
   * - ``A_b``
     - signed 24 bits
     - 12 fraction bits
   * - ``m * CD``
     - signed 47 bits
     - 31 fraction bits
   * - ``VX``, ``VZ``, ``GX``, ``GZ``
     - signed 28 bits
     - 12 fraction bits
   * - ``V``, ``isqrt(GX * GX + GZ * GZ)``
     - unsigned 27 bits
     - 12 fraction bits
   * - ``TAU``, ``TAU + R + 8``
     - 28 bits, modulo 2^28
     - 12 fraction bits, of which bits 27:4 reach ``D``
   * - ``D``
     - 24 bits, modulo 2^24
     - 8 fraction bits, so bits 31:24 of ``t0_b`` and ``t_w`` have no effect
   * - ``Delta_s``
     - signed 16 bits
     - between -2 and 4,098 for a focused transmit, -2,050 and 4,098 for a
       plane wave, and -4,098 and 4,098 for a diverging wave
   * - ``E``
     - 28 bits, modulo 2^28
     - only ``p`` and ``ph`` are taken from it
   * - ``K * Fq``
     - unsigned 35 bits
     -
   * - ``P``
     - unsigned 51 bits
     - ``a`` is at most 65,535

``D`` wraps modulo 2^24 and ``E`` modulo 2^28. Because ``p`` is taken modulo
2^16, the wrap never changes ``p`` or ``ph``, and a model with unbounded
integers gives the same outputs. ``Delta_s`` is small because the receive
distance changes by at most one sample per sample of range. The transmit term
grows by one sample per sample of range for a focused transmit, by 0 to 1
sample for a plane wave and by -1 to 1 sample for a diverging wave. A focused
delay therefore never decreases with depth, while the delay of a plane or
diverging wave can, and every delay changes by at most one sample per depth
sample. The coarse delay follows a fall as it follows a rise (:doc:`interface`,
Coarse delay).

Accuracy
--------

The float64 reference of the same geometry, with ``k = 42.5e6 / c_mps`` per
metre and ``c_mps = c / 32``, is::

    delta(m) = m / 2 + |k o_b + (m / 2) u_b - k e| + t0_b / 256

with ``u_b = (sin, cos)`` of ``theta_b * 2 pi / 65536``, all positions in
metres and ``delta`` in samples. The targets are:

.. list-table::
   :header-rows: 1

   * - quantity
     - target
   * - exact point ``D_s / 256`` against ``delta(m_s)``
     - below 1/256 sample
   * - every generated delay ``D(m) / 256`` of an active tap against ``delta(m)``
     - at most 1/16 sample

The second target includes the error of the 16-sample chord. It applies to
taps that are active in their segment, because the chord of an element far
outside the aperture in the near field can miss by more than 1/16 sample, and
such a tap carries zero weight. The phase rounding to 1/64 sample belongs to
the beamforming error budget, not to the delay target.

The corners that bound the chord error are 1,400 and 1,650 m/s, pitches of
0.1 and 0.3 mm, steering of 0 and plus or minus 45 degrees, beam origins on
and between elements, start depths that are not multiples of 16 and F-number
1.0, including the first segments of the line.

The same targets hold for a plane or diverging transmit wave, against the
float64 reference of :doc:`compounding`.

The unit test runs these corners with a focused transmit. At each of the
eight corner profiles it also runs plane waves at 0 and plus or minus 2,731
units (15 degrees) and at the largest angle that the ring bounds of
:doc:`compounding` allow for the profile, which is 8,192 units (45 degrees)
at every corner. It runs diverging waves with the virtual source at the bound
``17 (oz_b - z_v) = 4 c``, placed 30 degrees to the side opposite the most
steered beam, and far away at ``(9,000, -32,768)`` micrometres. Each wave
profile has the largest ``t_w`` that the ring bounds allow. The test compares
every tap of every record bit for bit with a fixed-point model written from
this specification and :doc:`compounding`, and with the project's delay
generator model, and it measures every delay against the float64 reference.
The largest errors, in samples, are:

.. list-table::
   :header-rows: 1

   * - build and transmit
     - profiles
     - exact points
     - active taps
     - inactive taps
   * - reduced, focused
     - 12
     - 0.00220
     - 0.0234
     - 1.40
   * - reduced, plane
     - 32
     - 0.00237
     - 0.0243
     - 1.31
   * - reduced, diverging
     - 16
     - 0.00260
     - 0.0332
     - 1.31
   * - full, focused
     - 12
     - 0.00222
     - 0.0236
     - 1.40
   * - full, plane
     - 32
     - 0.00241
     - 0.0243
     - 1.31
   * - full, diverging
     - 16
     - 0.00265
     - 0.0411
     - 1.33

``make -C dv/unit/dgen test`` measures the reduced rows and
``make -C dv/unit/dgen test-full`` measures both builds. The largest error of
a diverging wave comes at the virtual-source bound, where the chords of the
transmit term and of the receive distance add.

Setup timing
------------

The reciprocal, two CORDICs, the focal points, the transmit constants, the
exact points ``D_0`` and ``D_1`` and the weights of segment 0 are computed after
``load_done``. The steering CORDIC takes the beams one after the other. The
second CORDIC takes ``alpha`` and then ``theta_b - alpha`` for each beam, so it
runs one angle longer, for every kind alike. Beside the focal points, each
beam then forms ``A_b`` and ``m0 * CD`` by serial multiplication in 41 cycles.
Segment 0 is in place 503 cycles after ``load_done`` in the full build and
249 cycles after it in the reduced build, for every transmit kind, as
``make -C dv/unit/dgen test-full`` reports for every firing.

The first priming record of a line is loaded into the output registers in
slot 9 of frame ``T_k + L + m0 - 5``. The latest ``load_done`` comes 640 cycles
before ``T_k``, so the setup has ``599 + 10 (L + m0)`` cycles, which is enough
for every ``L`` and ``m0`` that the validator admits (``L + m0`` at least 2).
The tightest case in the unit test is the one-element aperture at depth
zero with the smallest line latency that the validator accepts for it
(``L = 5``, ``m0 = 0`` and ``t0 = 0``). Its first priming record is loaded in
slot 9 of frame ``T_k``, 649 cycles after ``load_done``, and appears at the
output in slot 0 of frame ``T_k + 1``. An assertion checks in every firing
that segment 0 is in place before the first priming record is loaded.

After the setup, the exact points ``D_{s+1}`` and the weights of segment
``s`` are computed in one pass, which starts in slot 1 of the frame two frames
before segment ``s - 1`` starts. The delay generator has as many square-root
lanes as a segment needs for ``N B`` exact points and ``B`` transmit roots in
160 cycles, rounded up to a divisor of ``B``: 4 lanes in the full build and 1
in the reduced build. Lane ``l`` serves beams ``l``, ``l`` plus the lane count
and so on, one group of beams after the other, and takes one element per
cycle. The results leave the 39-stage pipeline during segment ``s - 1`` into
the second of two banks per element and beam, so they are in place before
segment ``s`` starts and never overwrite the bank in use.

Transmit term
-------------

Each group of a pass starts with one wave slot, ahead of its first element,
and the first group's wave slot takes slot 1. In a wave slot every
square-root lane takes the virtual source instead of an element, so it
computes ``isqrt(GX * GX + GZ * GZ)`` for the group's beam at the pass's
depth with the same multipliers and root. The lane's transmit term is latched
as the wave slot leaves the root, one cycle before the group's first element
arrives there, and is held for the whole group. A diverging wave takes the
root less ``V``. The other kinds take ``A_b + ((m * CD + 2**18) >>> 19)``
from a per-beam accumulator of ``m * CD`` that steps by ``16 * CD`` per pass.
The focused kind uses the same path with ``A_b = 0`` and ``CD = 2**30``, which
gives ``2048 * m`` exactly. Before the first pass, one source slot computes
``V`` in the same lanes with the focal point replaced by zero.

A pass therefore keeps each lane busy for ``G (N + 1)`` of the 160 cycles of
a segment, where ``G`` is the number of beams per lane: 129 cycles in the full
build and 34 in the reduced build. With the pipeline latency its last result
is written 167 and 72 cycles after its first wave slot. The first record of
its segment is loaded 178 cycles after that wave slot, so the pass is complete
at least 11 cycles before it in the full build and 106 cycles before it in the
reduced build, as ``make -C dv/unit/dgen test-full`` reports. An elaboration
check requires the pass and the latency to fit in those 178 cycles in every
configuration. The two setup passes and the source slot take
``2 G (N + 1) + 1`` cycles. Assertions check that a wave slot never shares a
cycle with an element, that each group's first element follows its wave slot,
that the transmit term changes only between groups, and that a slice loads or
advances from a bank only once the pass of that bank's segment has filled all
of it.
