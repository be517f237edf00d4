Profile validation
==================

The validator checks the inactive bank before a swap. It reads the used image
once and the firing list in four passes (formats, the list's lap, and the head
and tail of the duty window), keeps no RAM of its own, and reports the lowest
code among the checks that fail. The codes and their meaning are those of the
Validation table in :doc:`image`. This document gives the exact evaluation of
each check, so that you can model the result bit for bit.

Ports and handshake
-------------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``start_i``
     - in
     - one-cycle pulse that starts a validation, accepted while ``busy_o`` is low
   * - ``probe_id_i``
     - in
     - synchronized probe ID, compared with image word 1 when the result is taken
   * - ``safe_limits_i``
     - in
     - safety limits, the same static values that the safety unit uses
   * - ``duty_used_i``
     - in
     - live duty estimate of the safety unit (24 bits), sampled two cycles before ``done_o``
   * - ``img_req_o``, ``img_addr_o``, ``img_rdata_i``
     - out, out, in
     - image read port, data one cycle after the request
   * - ``list_req_o``, ``list_index_o``, ``list_rdata_i``
     - out, out, in
     - list read port, data one cycle after the request
   * - ``busy_o``
     - out
     - high from the cycle after ``start_i`` until the result
   * - ``done_o``
     - out
     - one-cycle pulse, with ``code_o`` valid from then on
   * - ``code_o``
     - out
     - ``szb_val_code_e``, held until the next result

The bank must not change while ``busy_o`` is high. The validator reads only
the used image (words 0 to 12,543 in the full build, 0 to 3,327 in the reduced
build) and list entries 0 to ``min(length, 4096) - 1``.

Checks
------

A receive or transmit profile is *used* when one of the entries read names it
and its index is below the build's capacity. The *beam count* of a used
receive profile is the largest beam count of the entries that name it, taken
as the build's beam count when an entry asks for more. Unused profiles are not
checked, and entries of the element map, channel mask, apertures and transmit
enables beyond the build's channel count are ignored.

.. list-table::
   :header-rows: 1

   * - code
     - fails when
   * - BAD_MAGIC
     - word 0 differs from ``0x535A4246``
   * - BAD_IMAGE_CRC
     - word 4 differs from the CRC of the used image with words 4 and 5 taken as zero
   * - BAD_LIST_CRC
     - word 5 differs from the CRC of entries 0 to ``min(length, 4096) - 1``, which is 0 for a length of 0
   * - BAD_FORMAT
     - a profile count is 0 or above the capacity, the length is 0 or above 4,096, an entry's transmit or receive index is at or above its count, an entry's beam count is 0 or above the build's, or a used receive profile has ``count = 0``, ``start + count > 16,384`` or ``L + start < 2``
   * - BAD_MAP
     - an element's channel is at or above the channel count, or a channel is named by no element
   * - MASKED_ELEMENT
     - an element enabled in a used receive aperture or a used transmit enable has its channel's mask bit clear, or has a channel at or above the channel count
   * - BAD_SPEED
     - a used receive profile's sound speed is below 44,800 or above 52,800
   * - BAD_FNUMBER
     - a used receive profile's F-number field is below 16
   * - RING_RANGE
     - the ring bounds below fail for an element and beam of a used receive profile
   * - BAD_PRI
     - an entry's PRI is below ``L + start + count + 160`` of its receive profile, or the transmit of its transmit profile ends after the start of the next setup window (see Transmit checks)
   * - BAD_PROBE
     - image word 1 bits 7:0 differ from ``probe_id_i``
   * - UNSUPPORTED
     - a used receive profile's format field is 2 or 3, or the angle of a beam below its beam count exceeds 8,192 in magnitude
   * - TX_LIMIT
     - a used transmit profile has a segment shorter than 8 cycles or with level 3 before its end, a burst longer than ``burst_max`` or an HV level above ``hv_max``
   * - DUTY
     - the list's duty bound as it plays, or the bound across a swap, exceeds ``duty_max`` (see Duty walk)

The IQ format (1) is accepted with any decimation field (1, 2, 4 or 8). The
demodulator takes any ``count``, so the validator adds no count rule for it.
FETCH_ERROR is posted by the commit logic, not by the validator.

Ring bounds
-----------

For each used receive profile, each beam ``b`` below its beam count and each
element ``e`` enabled in its aperture, with ``k = 1360 / c`` samples per
micrometre, ``u = (sin theta, cos theta)``, ``t0`` in samples and
``F# = Fq / 16``, the exact bounds are::

    oldest:  L + k (e - o) . u - t0 + 3 <= 1023
    newest:  |F - k e| - r + t0 + 5 <= L,      F = k o + r u

Both follow the eight-sample window ``[p-3, p+4]`` and the ring distance of
the Coarse delay section, ``N(m) - (p - 3)`` with ``N(m) = L + m``. The oldest
sample stays in the ring when the distance is at most 1,023. Because
``r - |F - k e|`` never exceeds ``k (e - o) . u``, the oldest-sample bound
holds at every depth, and a profile at the bound brings a tap to distance
exactly 1,023 (an element on an unsteered beam axis with ``t0 = L - 1020``
does so at every depth). The newest sample ``p + 4`` must be written before
the frame that reads it, including the last priming frame, which is
``p <= N(m) - 5``.

The newest-sample bound is taken at the range where the element enters the
aperture::

    r = start / 2                              if x_e = ox
    r = max(start / 2, 2 F# k |x_e - ox| + 8)  otherwise

Its value does not grow with range, so the entry range is its worst case. An
element whose entry range lies beyond ``(start + count - 1) / 2`` never
becomes active, and the newest-sample bound does not apply to it. The
oldest-sample bound applies to every enabled element.

Fixed-point evaluation
~~~~~~~~~~~~~~~~~~~~~~

The validator evaluates both bounds in integers, in the rotated frame of the
beam, where ``|F - k e|^2 = (r - p)^2 + q^2`` with ``p = v . u``,
``q = v x u`` and ``v = k (e - o)``. No square root is taken. ``>>>`` is an
arithmetic shift. Offsets carry 12 fraction bits of a sample and the other
values 8, unless stated otherwise.

The scale and the direction are computed once per profile and beam::

    K = ((1360 * 2**31) // c + 1) >> 1         # k with 30 fraction bits
    S, C = CORDIC(theta)                       # 20 fraction bits

The CORDIC folds an angle above 16,384 in magnitude by half a turn, runs 24
rotation-mode iterations from ``x = 40752055``, ``y = 0``, ``z = theta * 2**16``
with 26 fraction bits and the angle table ``A[0..23]`` of :doc:`delay_arithmetic`,
rounds ``x`` and ``y`` as ``(w + 32) >>> 6``, and negates both when it folded.
Over all 65,536 angles, ``S`` and ``C`` are within ``0.69 * 2**-20`` of the
exact values, as measured by ``make -C dv/unit/valid test``.

For each element and beam, with ``dx = x_e - ox``, ``dz = z_e - oz`` in
micrometres, ``T`` the offset ``t0`` clamped to ``-2**25`` to ``2**25 - 1``
and ``start`` clamped to 32,767::

    VX     = (dx * K + 2**17) >>> 18                        # 12 fraction bits
    VZ     = (dz * K + 2**17) >>> 18
    PF     = (VX * S + VZ * C) >>> 20                       # 12 fraction bits
    P      = (VX * S + VZ * C + 2**23) >>> 24
    Q      = (VX * C - VZ * S + 2**23) >>> 24
    A      = max(|VX| - 1, 0)                               # 12 fraction bits
    R      = 128 * start                                    if x_e = ox
    R      = min(max(128 * start, ((A * Fq) >> 7) + 2048), 2**22 - 1)   otherwise
    oldest = PF > 16 * ((1020 - L) * 256 + T)
    skip   = R > 128 * (start + count + 1)
    G      = R - P
    D      = R + 256 * L - T - 1280
    newest = not skip and (D < 0 or |G| >= 2**23 or |Q| >= 2**23
                           or G**2 + Q**2 > min(D, 2**23 - 1)**2)

The profile fails RING_RANGE when ``oldest`` or ``newest`` is true for any
element and beam.

Margins
~~~~~~~

Neither bound carries a margin. The oldest-sample bound decides whether a
delay of exactly 1,023 samples is legal, so its arithmetic is kept finer than
the rounding of the delay itself. ``PF`` is within 0.8/256 sample of
``256 k (e - o) . u``: the offsets are rounded to 1/8,192 sample, the CORDIC
error is at most 0.002 sample for offsets up to 2,800 samples, and ``PF`` is
rounded down. The delay generator keeps its exact points within 1/256 sample
of the exact delay, its interpolation lies on or above the exact delay (the
delay is convex in depth), and ``q`` lies on a grid of 1/64 sample, so a tap
stays inside the ring whenever the exact oldest-sample value exceeds 1,023 by
less than 1/256 sample. A profile that passes therefore never reaches the
guard of the coarse delay, and the check rejects a profile early by less than
1/256 sample.

The newest-sample bound keeps the full sample of the window rule. The guard
needs only ``|F - k e| - r + t0 + 4 + 3/256 <= L``, because ``p`` is rounded
down, while ``P`` and ``Q`` move the evaluated distance by less than 2/256
sample in either direction. A profile that passes can exceed the exact
newest-sample value by at most 2/256 sample, which the guard still accepts.
The check can reject a profile early by up to one sample plus twice the amount
by which ``R`` lies below the exact entry range, ``2 (0.0008 F# + 0.004)``
samples, because the newest-sample value falls by at most two samples per
sample of range. That is one sample plus 0.01 sample at F-number 1.0 and
plus 0.03 sample at the largest F-number. An element that would enter within
one sample of range beyond the line end is checked as well.

Transmit checks
---------------

For each used transmit profile the validator reads the enables, the delays of
the build's elements, the 64 segments and the HV level. The waveform is the
list of segments up to the first one with duration 0, at most all 64, as in
the Transmit profile load section. Over that list:

* the *length* ``len`` is the sum of the durations;
* the *burst* is the sum of the durations of the segments with a nonzero level,
  which is the number of pulse cycles of each active channel in one firing;
* a duration below 8 or a level of 3 fails TX_LIMIT.

The profile also fails TX_LIMIT when its burst exceeds ``burst_max`` or its HV
level exceeds ``hv_max``. Segments after the end of the waveform are not
checked.

The transmit *end* of a profile is ``TxLatency + E`` cycles (``TxLatency``
is 8) after slot 0 of ``T_k``, where ``E`` is the largest ``d + len`` over its
enabled elements, or 0 when no element is enabled or ``len`` is 0. The next
setup window starts ``10 (PRI - 128)`` cycles after the same slot, so an entry
passes when::

    8 + E <= 10 (PRI - 128)

An entry that fails this rule is reported as BAD_PRI, because a longer PRI is
the remedy and the transmit path cuts any transmit at the next setup window.
The validator compares each profile with the smallest PRI among the entries
that name it.

Duty walk
---------

The safety unit trips DUTY on a pulse cycle when ``H + on_c + 1`` exceeds
``duty_max`` (Duty bound section). ``H + on_c`` counts the block values of at
most ``N + 1`` consecutive blocks of ``B`` cycles, ``N = duty_blocks`` and
``B = 2**L`` with ``L`` clipped to 4 to 24, so it never exceeds the sum of
``M_i`` over a window of ``W = (N + 1) B`` cycles. The validator bounds that
sum for every alignment of the window against the list.

*Upper bound.* A block's value ``M_i`` is the largest pulse-cycle count of one
channel in the block, which is at most the sum of the bursts of the firings
whose transmit overlaps the block. A firing whose transmit crosses a block
boundary can count in both blocks, on two different channels, so the sum of
``N + 1`` block values is at most the sum of the bursts of the firings that
overlap the window plus one burst for each of the ``N`` boundaries inside it.
The transmit end rule keeps every firing's pulses inside its own PRI, so at
most one firing crosses each boundary. A window that starts within the PRI of
entry ``t`` overlaps entry ``t`` and the following firings that start less
than ``W`` cycles after ``T_{t+1}``, that is, less than ``Wf = ceil(W / 10)``
frames after it.

*Walk.* The list plays in a cycle of ``Lf`` frames (the sum of the PRIs) with
``Lb`` burst cycles (the sum of the entries' bursts). With
``Wf = n Lf + Wr`` and ``0 <= Wr < Lf``, the validator computes for every
entry ``t`` of the list::

    S(t) = burst(t) + n Lb + sum of burst(f) over f = t+1 .. t+length
           with T(f) - T(t+1) < Wr

where ``length`` is the list length, ``f`` runs on past the end of the list
from entry 0 again, and ``T(f)`` is the start frame of firing ``f``. The list
fails DUTY when::

    max over t of S(t) + N * peak > duty_max

where ``peak`` is the largest burst of a used transmit profile. The walk
divides bit by bit (``Wf`` by 10, then by ``Lf``) and keeps a window of
entries with a head and a tail that each read the list once per lap, so it
takes about three list reads per entry.

*How early it rejects.* The bound counts one burst of the largest profile per
block boundary, whether or not a firing crosses it, and the whole bursts of
the firings at both ends of the window, of which the safety unit may see only
a part. It therefore exceeds the largest estimate that the safety unit can
reach by at most ``N * peak`` plus the bursts of the two end firings, and the
rounding of ``W`` up to whole frames adds at most one frame to the window.

Duty across a swap
------------------

A bank that passes swaps at the next firing boundary, but the firings of the
old list that transmit until then, and the safety unit's history, count
together with the new list's opening windows. Before the result is taken, the
validator therefore also requires::

    duty_used + 4 * burst_max + O + n Lb + N * peak <= duty_max

``duty_used`` is ``duty_used_i``, the safety unit's live estimate
``H + max_c on_c``, sampled two cycles before ``done_o``. ``O`` is the sum of
the bursts of the new list's entries ``f = 0 .. length - 1`` with
``T(f) - T(0) < Wr``. The old bank can still transmit the firing in progress and, when the pass
falls inside a setup window or in the cycles before a boundary, the firing
after it. The check does not know their profiles, so it counts each of the two
as ``2 * burst_max``, a burst that may fall into two blocks. This is
conservative by up to ``4 * burst_max`` minus the old firings' real bursts.

The check names the second boundary after its sample as the latest swap. The
commit logic takes the boundaries from the sequencer's ``boundary`` pulse and
counts them from the cycle of the safety unit state that the sampled estimate
reflects, four cycles before ``done_o`` (the safety unit's output register and
three validator registers). When a second one passes without the swap, the
commit logic does not swap on the old result but runs the validation again,
which takes a fresh ``duty_used_i``.

A RUN starts the active list at entry 0 again, so the sequencer holds its
first boundary until ``10 (F - S) >= W`` (Firing timeline in the
specification). The last pulse of the stopped run comes before its stop
boundary ``S``, so every block that the safety unit counts from the first new
pulse on lies after it, and the estimate holds only the new run. A window of
the new run that starts in the silence before entry 0 holds no more than the
window of the walk that starts in the PRI of the last entry, so the walk
bounds it and no check is repeated at RUN.

Order and time
--------------

The validator first streams the used image into the image CRC, capturing the
header and the channel mask, while it walks the list at one entry per three
cycles (list CRC, entry format, used profiles, largest beam count and smallest
PRI per receive and per transmit profile). It then reads the element map and,
for each used transmit profile, 101 words in the full build (enables, delays,
waveform, HV level). When the transmit profiles are done the duty walk starts
on the list port, in parallel with the receive checks. For each used receive
profile the validator reads words 0 to 15 and the aperture words, runs the
reciprocal and one CORDIC per beam in parallel and streams one element and
beam per cycle through a 13-stage ring pipeline.

.. list-table::
   :header-rows: 1

   * - bank
     - cycles
   * - full build, 64 transmit and 64 receive profiles used, 4 beams, 128 elements, 4,096 entries
     - 56,100
   * - reduced build, 16 and 16 profiles used, 2 beams, 16 elements, 4,096 entries
     - 25,351

Both figures were measured by ``make -C dv/unit/valid test`` (case
``pass_worst_case``). The limit is 65,536 cycles.
