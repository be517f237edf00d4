Coherent compounding
====================

A compound group is a run of ``K`` consecutive firing-list entries (``K`` from
2 to 16) whose lines are summed sample by sample, per beam, into one published
line. The firings of a group differ only in their transmit wave, for example
plane waves at several angles or diverging waves from several virtual sources.
They share one receive profile, so sample ``i`` of every firing's line is the
same point of the image, and the sum is a coherent compound. Entries outside
groups, such as B-mode lines and Doppler ensembles, behave as before and can
be interleaved with groups in one list.

The transmit wave is a property of the transmit profile. The delay generator
adds the wave's transmit term to every receive delay, and ``szb_cmp``, between
the demodulator and the DMA, accumulates the lines of a group in one RAM per
beam and emits the compound line when the group's last line ends. A group that
cannot finish, because the sequencer stops or the banks swap in its middle, is
never published. It is counted instead, so every line is still published whole
or counted as dropped.

Transmit wave
-------------

Words 101 to 104 of a transmit profile describe its wave. A profile whose four
words are zero is a focused transmit, which is the meaning of every image
written for an earlier version of the block.

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 101
     - bits 1:0 kind: 0 focused, 1 plane, 2 diverging (3 is rejected); bits 31:2 reserved
   * - 102
     - plane-wave angle ``alpha``, bits 15:0 signed, in units of 2 pi / 65,536 rad, at most 8,192 in magnitude; bits 31:16 reserved
   * - 103
     - virtual source ``v = (x_v, z_v)``: ``x_v`` in bits 15:0 and ``z_v`` in bits 31:16, signed micrometres, ``z_v`` below 0
   * - 104
     - wave time offset ``t_w``, signed, in samples with 8 fraction bits
   * - 105 to 127
     - reserved

The angle word is read only for a plane wave and the virtual source only for a
diverging wave. ``t_w`` applies to every kind. The element delays and the
waveform of the profile are ordinary transmit delays, so the transmit path and
the safety unit treat every kind alike. You program the element delays that
launch the wave, and the receive path assumes that the wave passes the
coordinate origin (the point ``x = 0``, ``z = 0`` of the element positions) at
``t0_b + t_w`` after ``T_k``, or, for the focused kind, that it leaves the beam
origin at ``t0_b + t_w``. The beam's ``t0_b`` is added for every kind, so a
receive profile that you pair with a plane or diverging wave normally has
``t0_b = 0`` and carries the whole offset in ``t_w``.

Delay of each kind
------------------

With ``F = k o_b + r u_b`` the focal point of beam ``b`` at one-way range
``r = m / 2`` (Delay generation in the interface specification), the exact
delay of element ``e`` is::

    delta = tau_b(r) + |F - k e| + t0_b + t_w

where the transmit term ``tau`` is

* focused: ``tau = r``;
* plane: ``tau = F . n``, with ``n = (sin alpha, cos alpha)``. This is
  ``k o_b . n + r cos(theta_b - alpha)``, linear in depth;
* diverging: ``tau = |F - k v| - k |v|``.

``tau`` depends on the beam and the depth, not on the element. The float64
reference of the delay is that of the Accuracy section of :doc:`delay_arithmetic`
with ``m / 2`` replaced by ``tau`` and ``t0_b / 256`` by ``(t0_b + t_w) / 256``.

Fixed-point rules
~~~~~~~~~~~~~~~~~

The notation, ``K``, ``FX``, ``FZ``, ``R`` and the CORDIC are those of
:doc:`delay_arithmetic`. The transmit term is formed with 12 fraction bits and
rounded together with the receive distance, so the exact point is rounded
once::

    TAU = 2048 * m                                            # focused

    SA, CA = CORDIC(alpha)                                    # plane, 30 fraction bits
    SD, CD = CORDIC(theta_b - alpha)
    OX  = (K * ox_b) >>> 20                                   # k o_b, 12 fraction bits
    OZ  = (K * oz_b) >>> 20
    A_b = (OX * SA + OZ * CA + 2**29) >>> 30                  # k o_b . n
    TAU = A_b + ((m * CD + 2**18) >>> 19)

    VX  = (K * x_v) >>> 20                                    # diverging, 12 fraction bits
    VZ  = (K * z_v) >>> 20
    V   = isqrt(VX * VX + VZ * VZ)                            # k |v|
    GX  = (FX >>> 20) - VX
    GZ  = (FZ >>> 20) - VZ
    TAU = isqrt(GX * GX + GZ * GZ) - V                        # |F - k v| - k |v|

    D   = ((TAU + R + 8) >>> 4) + t0_b + t_w                  # 8 fraction bits, modulo 2**24

``theta_b - alpha`` is formed exactly and lies within 16,384 in magnitude, where
the CORDIC converges. For the focused kind ``D`` equals the exact point of
:doc:`delay_arithmetic` bit for bit, which is why every existing profile keeps
its delays. ``D`` is computed at every segment start ``m = m_s`` and
interpolated as before. ``V``, ``A_b`` and ``CD`` are set-up constants of the
firing. The diverging term needs one square root per beam and segment.

Accuracy and the virtual-source bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The delay target of 1/16 sample holds for every kind. The plane term is
linear in depth, so the interpolation adds no error to it. The diverging term,
like the receive distance, is convex in depth, and the two chord errors add.
Over a segment (8 samples of one-way range) the chord error of
``|F - k v|`` is at most ``8 / |F - k v|`` samples. Because the focal point
never lies above the beam origin (steering is within 45 degrees),
``|F - k v|`` is at least ``k (oz_b - z_v)``. The validator therefore requires,
for every beam of every receive profile that the list pairs with a diverging
transmit profile::

    17 (oz_b - z_v) >= 4 c          (k (oz_b - z_v) >= 320 samples)

with ``oz_b`` and ``z_v`` in micrometres and ``c`` in 1/32 m/s. The diverging
chord error is then at most 1/40 sample, and with the receive term's 0.026
sample and the fixed-point error below 1/256 sample the sum stays below 1/16.
At 1,540 m/s the bound puts the virtual source at least 11.6 mm behind the
beam origin.

Compound groups
---------------

A list entry carries its compound position in word 1, bits 24:23.

.. list-table::
   :header-rows: 1

   * - value
     - position
     - meaning
   * - 0
     - single
     - an ordinary line, published as it is
   * - 1
     - first
     - starts a group
   * - 2
     - middle
     - continues a group
   * - 3
     - last
     - ends a group, whose compound line is then published

The compound shift ``S`` of a receive profile is word 2, bits 22:20. It is 0
to 4 and divides the sum of the group by ``2^S``.

A group is first, any number of middles, and last, ``K`` entries in all. The
validator fails the bank with BAD_GROUP (code 16) when

* an entry's position breaks that order (a middle or last that does not follow
  a first or middle, or a single or first that follows a first or middle);
* a group has more than 16 entries;
* a group crosses the wrap of the list, which means entry 0 is a middle or last,
  or the last entry is a first or middle;
* an entry of a group names a receive profile, line index or beam count other
  than those of the group's first entry;
* the receive profile of a group has ``count`` above the accumulator depth
  (16,384 samples in the full build, 4,096 in the reduced build).

A used receive profile with ``S`` above 4 fails BAD_FORMAT. A used transmit
profile fails BAD_WAVE (code 17) when its kind is 3, when it is a plane wave
with ``alpha`` above 8,192 in magnitude, or when it is a diverging wave with
``z_v`` at or above 0 or closer than the virtual-source bound to a beam of a
receive profile that an entry pairs with it. As for the other codes, the
lowest code among the checks that fail is reported, so BAD_GROUP and BAD_WAVE
are reported only when every older check passes.

Ring bounds with a transmit term
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transmit term ``T = tau - r`` is 0 for the focused kind and never
increases with depth for the other two, because ``tau`` grows by at most one
sample per sample of range. The ring bounds of :doc:`validation` become, for
each (transmit, receive) pair that an entry names, each beam below the receive
profile's beam count and each element enabled in the receive aperture::

    oldest:  L + k (e - o) . u - t0 - t_w - T_last + 3 <= 1023
    newest:  |F - k e| - r + t0 + t_w + T_first + 5 <= L

``T_first`` is ``T`` at the line's first depth ``start`` and ``T_last`` at its
last depth ``start + count - 1``. Both bounds are exact for the focused kind.
The oldest bound is exact for the other kinds, because ``T`` is smallest at
the last depth. The newest bound is conservative by ``T_first`` minus ``T`` at
the element's aperture entry depth. :doc:`validation` gives the fixed-point
evaluation, which has its own pipelined square root for the diverging term.

The PRI rule is unchanged: ``L + start + count + 160`` frames. ``szb_cmp``
delays every sample by a fixed number of cycles, less than one frame, which
the 33 frames between a line's last depth sample and the next boundary cover.

Compounding of the lines
------------------------

``szb_cmp`` sees every beam's samples with their line tag and flags, and it
takes the compound position and shift from the tag, so it loads nothing from
the bank. Each beam has an accumulator of ``AccDepth`` entries of two signed
20-bit halves (I and Q, or the RF sample in the low half), in a one-port RAM
that is read once and written once per sample. The sample index ``i`` of a
line (0 to ``N - 1``, where ``N`` is the line's sample count) addresses it.

.. list-table::
   :header-rows: 1

   * - line
     - with a group open on its beam
     - with no group open
   * - single
     - cuts the open group (counted), then passes through
     - passes through unchanged, with ``K = 1``
   * - first
     - cuts the open group (counted), then opens a new one
     - ``acc[i] = x[i]``; opens the group; not published
   * - middle
     - ``acc[i] = acc[i] + x[i]``; not published
     - discarded and counted in ``DROP_COMPOUND``
   * - last
     - publishes ``y[i]`` below; closes the group
     - discarded and counted in ``DROP_COMPOUND``

The sequencer's cuts keep the first two cases of the middle column from
occurring, and an assertion flags them. Each half is summed exactly: 16 samples of 16 bits fit in 20 bits. The last
line's output sample is, for each half::

    s    = acc[i] + x[i]
    y[i] = sat16((s + 2**(S-1)) >>> S)     if S > 0
    y[i] = sat16(s)                        if S = 0

where ``sat16`` clips to -32,768 and 32,767, so the rounding is half up. An
output sample with a clipped half sets the CMP_SAT flag of its line and counts
once in ``CMP_SAT_COUNT``. Bits 31:16 of an RF sample are summed like the Q
half but are not written to the host.

The published line carries the tag of the group's last firing (firing number,
start frame, line index, beam, bank, receive profile, format, decimation and
sample count), the OR of the flags of every line of the group, and the group
size ``K``, which the DMA writes into descriptor word 3. A single line has
``K = 1``. Every sample, single or compound, leaves ``szb_cmp`` the same fixed
number of cycles after it enters, so the line timing seen by the DMA is that
of a single line.

Cuts and the swap mode
----------------------

A group is *open* from the boundary that announces its first firing until the
boundary that announces its last. The sequencer cuts the open group at a
boundary when the next firing does not continue it:

* STOP, a transmit fault or the holdoff stops the sequencer at that boundary;
* a bank swap is applied at that boundary, and the new list starts at entry 0.

The cut is signalled at that boundary, when the group's latest line has
already passed ``szb_cmp``. A cut group is not published. It counts once per
beam of the group in ``DROP_COMPOUND`` and raises LINE_DROP. A group is never
finished with lines of another bank, so no line carries two bank tags and no
firing is skipped. RUN, a swap and the release of the holdoff start the list at
entry 0, which is a single or a first entry, so a run never resumes inside a
group.

Bit 2 of ``COMMIT`` (GROUP) selects the swap mode of a command. With the bit
clear a passed command swaps at the first firing boundary after the pass, as
before, which meets the commit target for every list, and cuts a group that
is open there. With the bit set the swap waits for the first boundary at which
no group is open, which is at most 16 boundaries after the pass, so no
compound line is lost. While the sequencer is idle no group is open, and a
passed command swaps at once in either mode. ``STATUS.GROUP_OPEN`` shows
whether a group is open.

The DUTY check across a swap (:doc:`validation`) counts the old bank's
firings up to the boundary that the mode gives, each as twice ``burst_max``:
two firings with GROUP clear, and 17 with GROUP set (the firing in progress,
the next one and up to 15 more of a group). The check names the second or the
17th boundary after its sample as the latest swap, and the commit logic runs
the validation again when that boundary passes without the swap.

Registers and descriptor
------------------------

.. list-table::
   :header-rows: 1

   * - register
     - change
   * - ``COMMIT`` (``0x020``)
     - bit 2 GROUP, the swap mode of the command
   * - ``COMMIT_RESULT`` (``0x03C``)
     - result codes 16 BAD_GROUP and 17 BAD_WAVE
   * - ``STATUS`` (``0x00C``)
     - bit 12 GROUP_OPEN
   * - ``STICKY`` (``0x010``)
     - bit 3 CMP_SAT
   * - ``CMP_SAT_COUNT`` (``0x058``)
     - RO, write clears: compound output samples with a clipped half
   * - ``DROP_COMPOUND`` (``0x138``)
     - RO, write clears: cut groups (once per beam) and discarded middle or last lines

Descriptor word 3, as written back, holds ``K`` in bits 4:0 (1 for a single
line). The flags of word 7 gain CMP_SAT in bit 21.

Reset
-----

Reset closes every open group without counting it, and clears
``DROP_COMPOUND`` and ``CMP_SAT_COUNT``. The accumulator RAMs are not cleared,
and nothing reads an entry before a first line has written it. After reset the
first RUN starts the list at entry 0, so the first line that reaches
``szb_cmp`` is a single or a first line.
