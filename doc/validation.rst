Profile validation
==================

The validator checks the inactive bank before a swap. It reads the image and
the firing list once, keeps no RAM of its own, and reports the lowest code
among the checks that fail. The codes and their meaning are those of the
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
     - safety limits, unused until the transmit checks exist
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
     - an entry's PRI is below ``L + start + count + 160`` of its receive profile
   * - BAD_PROBE
     - image word 1 bits 7:0 differ from ``probe_id_i``
   * - UNSUPPORTED
     - a used receive profile's format field is not 0 (RF), or the angle of a beam below its beam count exceeds 8,192 in magnitude

TX_LIMIT and DUTY are not implemented. The transmit units that define them do
not exist yet, so the validator never reports codes 14 and 15 and ignores
``safe_limits_i``. The transmit end check of the design review (transmit delay
and waveform length against the next setup window) is not implemented either.
FETCH_ERROR is posted by the commit logic, not by the validator.

Ring bounds
-----------

For each used receive profile, each beam ``b`` below its beam count and each
element ``e`` enabled in its aperture, with ``k = 1360 / c`` samples per
micrometre, ``u = (sin theta, cos theta)``, ``t0`` in samples and
``F# = Fq / 16``, the exact bounds are::

    lead:  L + k (e - o) . u - t0 + 2 <= 1022
    lag:   |F - k e| - r + t0 + 4 <= L,    F = k o + r u

The lag bound is taken at the range where the element enters the aperture::

    r = start / 2                              if x_e = ox
    r = max(start / 2, 2 F# k |x_e - ox| + 8)  otherwise

The lag value does not grow with range, so the entry range is its worst case.
An element whose entry range lies beyond ``(start + count - 1) / 2`` never
becomes active, and its lag bound does not apply. The lead bound applies to
every enabled element.

Fixed-point evaluation
~~~~~~~~~~~~~~~~~~~~~~

The validator evaluates both bounds in integers, in the rotated frame of the
beam, where ``|F - k e|^2 = (r - p)^2 + q^2`` with ``p = v . u``,
``q = v x u`` and ``v = k (e - o)``. No square root is taken. ``>>>`` is an
arithmetic shift, and every value below has 8 fraction bits of a sample
unless stated otherwise.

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

    VX    = (dx * K + 2**21) >>> 22
    VZ    = (dz * K + 2**21) >>> 22
    P     = (VX * S + VZ * C + 2**19) >>> 20
    Q     = (VX * C - VZ * S + 2**19) >>> 20
    A     = max(|VX| - 1, 0)
    R     = 128 * start                                  if x_e = ox
    R     = min(max(128 * start, ((A * Fq) >> 3) + 2048), 2**22 - 1)   otherwise
    lead  = P > (1020 - L) * 256 + T - 16
    skip  = R > 128 * (start + count + 1)
    G     = R - P
    D     = R + 256 * L - T - 1024 - 16
    lag   = not skip and (D < 0 or |G| >= 2**23 or |Q| >= 2**23
                          or G**2 + Q**2 > min(D, 2**23 - 1)**2)

The profile fails RING_RANGE when ``lead`` or ``lag`` is true for any element
and beam.

Margins
~~~~~~~

Both bounds carry a margin of 1/16 sample (the 16 in ``lead`` and ``D``). The
rounding of ``K`` and of ``VX`` and ``VZ`` moves ``v`` by at most 0.002 sample
per component, and with the CORDIC error ``P / 256`` and ``Q / 256`` are
within 0.0075 sample of ``p`` and ``q``. The margin covers this, so the check never
accepts a profile that violates the exact bounds. ``A`` takes 1/256 sample off
``|VX|``, which keeps ``R`` at or below the exact entry range. A lower range
can only raise the lag value, so the check stays on the safe side. The
``skip`` test leaves one sample of range beyond the line end, so elements that
enter within that sample are still checked.

The check can reject a profile early by at most the margin and rounding
(0.08 sample) plus twice the amount by which ``R`` lies below the exact entry
range, ``2 (0.0118 F# + 0.004)`` samples, because the lag value falls by at
most two samples per sample of range. That is 0.11 sample at F-number 1.0 and
at most 0.47 sample at the largest F-number. An element that would enter
within one sample of range beyond the line end is checked as well.

Order and time
--------------

The validator first streams the used image into the image CRC, capturing the
header and the channel mask, while it walks the list at one entry per three
cycles (list CRC, entry format, used profiles, largest beam count and smallest
PRI per receive profile). It then reads the element map, the enables of each
used transmit profile and, for each used receive profile, words 0 to 15 and
the aperture words. It runs the reciprocal and one CORDIC per beam in
parallel and streams one element and beam per cycle through a 13-stage ring
pipeline.

.. list-table::
   :header-rows: 1

   * - bank
     - cycles
   * - full build, 64 transmit and 64 receive profiles used, 4 beams, 128 elements, 4,096 entries
     - 49,892
   * - reduced build, 16 and 16 profiles used, 2 beams, 16 elements, 4,096 entries
     - 13,854

Both figures were measured by ``make -C dv/unit/valid test`` (case
``pass_worst_case``). The limit is 65,536 cycles.
