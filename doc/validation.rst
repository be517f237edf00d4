Profile validation
==================

The validator checks the inactive bank before a swap. It reads the used image
once and the firing list in four passes (formats and compound groups, the
list's lap, and the head and tail of the duty window), and reports the lowest
code among the checks that fail. The codes and their meaning are those of the
Validation table in :doc:`image`. This document gives the exact evaluation of
each check, so that you can model the result bit for bit.

The validator is one sequential engine. A sequencer steps through the checks in
a fixed order (see Order and time). The ring bounds take 4 cycles per element
and beam on seven multipliers, and the transmit terms 7 cycles per pair and
beam on seven, each multiplier taking the products of one pipeline stage in
turn. One square root, one reciprocal and one CORDIC serve every check. Its
working tables are kept in RAMs, one row per receive profile (pairs, smallest
PRI, beam count, grouping) and one row per transmit profile (wave kind,
direction or source, source distance, time offset). Both tables are
register-file macros in either build, also in the reduced build, where they
hold fewer than 4,096 bits and a RAM would otherwise be built from flops. The
result does not depend on this order, only the time does.

The validator is laid out by its parts (the header, list, receive, transmit,
duty, ring and transmit-wave units and its own sequencing logic). Every signal
that passes from one part to another goes through a register of the
sequencing logic, and so does every port of the validator, in both
directions. Inside the validator an image or list read therefore takes three
cycles from the request to the word (the request register, the bank RAM and
the register that takes the word), while the ports keep the one-cycle read of
the table below. The list pass asks for each entry two cycles ahead, so it
keeps its three cycles per entry.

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
   * - ``group_swap_i``
     - in
     - the GROUP bit of the command, sampled with ``start_i``. It selects the swap boundary that the duty check across a swap assumes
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
   * - ``swap_ok_o``
     - out
     - after a pass, high while the bound across a swap holds for the ``duty_used_i`` of two cycles before, low from ``start_i`` until the next pass (see Duty across a swap on a leaf)

The bank must not change while ``busy_o`` is high. The validator reads only
the used image (words 0 to 12,543 in the full build, 0 to 3,327 in the reduced
build) and list entries 0 to ``min(length, 4096) - 1``. The commit logic drives
``group_swap_i`` from the command that it validates.

Checks
------

A receive or transmit profile is *used* when one of the entries read names it
and its index is below the build's capacity. The *beam count* of a used
receive profile is the largest beam count of the entries that name it, taken
as the build's beam count when an entry asks for more. A *pair* is a transmit
and a receive profile that one entry read names, both below the build's
capacity. Unused profiles and pairs are not checked, and entries of the element
map, channel mask, apertures and transmit enables beyond the build's channel
count are ignored.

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
     - a profile count is 0 or above the capacity, the length is 0 or above 4,096, an entry's transmit or receive index is at or above its count, an entry's beam count is 0 or above the build's, or a used receive profile has ``count = 0``, ``start + count > 16,384``, ``L + start < 2`` or a compound shift above 4
   * - BAD_MAP
     - an element's channel is at or above the channel count, or a channel is named by no element
   * - MASKED_ELEMENT
     - an element enabled in a used receive aperture or a used transmit enable has its channel's mask bit clear, or has a channel at or above the channel count
   * - BAD_SPEED
     - a used receive profile's sound speed is below 44,800 or above 52,800
   * - BAD_FNUMBER
     - a used receive profile's F-number field is below 16
   * - RING_RANGE
     - the ring bounds below, with the transmit term of every pair, fail for an element and beam of a used receive profile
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
   * - BAD_GROUP
     - the compound positions of the entries read break a group rule, or a group names a receive profile whose ``count`` exceeds the accumulator depth (see Compound groups)
   * - BAD_WAVE
     - a used transmit profile has wave kind 3, a plane-wave angle above 8,192 in magnitude or a diverging source with ``z_v >= 0``, or a diverging pair fails the virtual-source bound (see Transmit waves)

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

A transmit wave adds the transmit term of the pair (Ring bounds with a
transmit term in :doc:`compounding`) to both bounds::

    oldest:  L + k (e - o) . u - t0 - t_w - T_last + 3 <= 1023
    newest:  |F - k e| - r + t0 + t_w + T_first + 5 <= L

The element part and the pair part are separate sums. The validator therefore
takes, for each beam, the largest additions over the pairs that name the
receive profile, ``X_b = max(-t_w - T_last)`` and ``Y_b = max(t_w + T_first)``,
and checks every element once against them. A focused transmit with ``t_w = 0``
adds 0 to both bounds.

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
``q = v x u`` and ``v = k (e - o)``. The element terms take no square root.
``>>>`` is an arithmetic shift. Offsets carry 12 fraction bits of a sample and
the other values 8, unless stated otherwise.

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
    oldest = PF > 16 * ((1020 - L) * 256 + T - X_b)
    skip   = R > 128 * (start + count + 1)
    G      = R - P
    D      = R + 256 * L - T - 1280 - Y_b
    newest = not skip and (D < 0 or |G| >= 2**23 or |Q| >= 2**23
                           or G**2 + Q**2 > min(D, 2**23 - 1)**2)

The profile fails RING_RANGE when ``oldest`` or ``newest`` is true for any
element and beam. ``X_b`` and ``Y_b`` are the transmit additions below, in
1/256 sample.

Transmit terms
~~~~~~~~~~~~~~

For each pair and each beam below the receive profile's beam count, the
validator evaluates the additions ``Y`` (newest) and ``X`` (oldest) with its own
pipeline, using ``K``, ``S`` and ``C`` of the receive profile and beam from
above and ``SA``, ``CA`` = CORDIC(``alpha``) of the transmit profile. ``isqrt``
rounds down. ``x_v``, ``z_v``, ``ox`` and ``oz`` are in micrometres and ``c``
in 1/32 m/s::

    M_F  = min(start, 16383)                                  # first depth sample
    M_L  = min(start + count - 1, 16383)                      # last one, M_F if count = 0
    W    = t_w clamped to -2**25 .. 2**25 - 1
    RS(m, w) = (m * w + 2**12) >>> 13                         # m / 2 times a unit value

    # focused (and kind 3)
    Y = W
    X = -W

    # plane
    WX = (K * ox + 2**21) >>> 22                              # 8 fraction bits
    WZ = (K * oz + 2**21) >>> 22
    CD = (C * CA + S * SA + 2**19) >>> 20                     # cos(theta - alpha)
    A  = (WX * SA + WZ * CA + 2**19) >>> 20                   # k o . n
    Y  = W + A + RS(M_F, CD - 2**20) + 8
    X  = 8 - W - A - RS(M_L, CD - 2**20)

    # diverging
    U  = isqrt((x_v**2 + z_v**2) * 2**8)                      # |v| with 4 fraction bits
    V  = (K * U + 2**25) >>> 26                               # k |v|
    WX = (K * (ox - x_v) + 2**21) >>> 22
    WZ = (K * (oz - z_v) + 2**21) >>> 22
    GF = isqrt((WX + RS(M_F, S))**2 + (WZ + RS(M_F, C))**2)   # |F - k v| at M_F
    GL = isqrt((WX + RS(M_L, S))**2 + (WZ + RS(M_L, C))**2)
    Y  = W - V - 128 * M_F + GF + 8
    X  = V + 128 * M_L - W - GL + 8

``X_b`` and ``Y_b`` are the largest ``X`` and ``Y`` of the beam over the pairs,
and 0 for a beam that no pair reaches. Every value fits its register for
steering and plane-wave angles within 8,192 in magnitude. A bank with a larger
angle fails UNSUPPORTED or BAD_WAVE, and whether it also fails RING_RANGE is
not specified.

``make -C dv/unit/valid test`` runs the pipeline of the transmit terms on 3,000
random pairs and beams, with random transmit profiles that the walk must skip,
and compares ``X``, ``Y`` and the virtual-source bound with this evaluation
bit for bit.

Margins
~~~~~~~

The element terms of neither bound carry a margin. The oldest-sample bound
decides whether a delay of exactly 1,023 samples is legal, so its arithmetic
is kept finer than the rounding of the delay itself. ``PF`` is within 0.8/256 sample of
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

The focused additions are exact. The plane and diverging additions carry a
margin of 8/256 sample, which covers the error of their arithmetic. ``WX`` and
``WZ`` are within 0.5/256 sample of their exact values, ``RS`` adds 0.5/256
and the CORDIC error of ``S`` and ``C`` (at most 1.4/256 sample at the deepest
range), and ``CD`` is within ``2.5 * 2**-20``, which is at most 4.9/256 sample
over a line's range. A plane addition is therefore within 7.3/256 sample of its
exact value and a diverging one within 5.4/256 sample. A bank that passes
never exceeds the exact bound of a pair, and the transmit term makes the check
reject at most 16/256 sample earlier than the exact bound. The delay
generator's interpolation of the diverging term lies up to 1/40 sample above
it (Accuracy and the virtual-source bound in :doc:`compounding`). That moves
the oldest sample away from its bound, and the full sample of the
newest-sample bound covers it. The newest-sample
bound also takes ``T_first`` for every element, which rejects early by
``T_first`` minus the transmit term at the element's entry depth, as
:doc:`compounding` states. The group, wave field, virtual-source and shift
checks are exact integer comparisons and carry no margin. Over the pairs and
beams of the unit test, the additions less their margin lie within
2.43/256 sample of float64 in the full build and 1.99/256 sample in
the reduced build, as measured by ``make -C dv/unit/valid test``.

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

Transmit waves
--------------

The validator reads words 101 to 104 of each used transmit profile after its
HV level (the transmit wave of :doc:`compounding`). The profile fails BAD_WAVE
when

* its kind is 3;
* it is a plane wave with ``alpha`` above 8,192 in magnitude;
* it is a diverging wave with ``z_v >= 0``.

The angle is checked only for a plane wave and the virtual source only for a
diverging wave. A profile of kind 3 adds the focused terms to the ring bounds.
For every pair whose transmit profile is a diverging wave, and every beam
``b`` below the receive profile's beam count, the validator also requires the
virtual-source bound, in exact integers::

    17 * (oz_b - z_v) >= 4 * c

and fails BAD_WAVE otherwise. The bound keeps the chord error of the diverging
term within 1/40 sample, as :doc:`compounding` explains.

Compound groups
---------------

The list pass follows the compound position of each entry read (word 1, bits
24:23) with one open group. A first entry opens a group, and a last entry
closes it. The list fails BAD_GROUP when

* a middle or last entry finds no open group, which includes entry 0;
* a single or first entry finds a group open;
* a middle or last entry would make the group longer than 16 entries;
* a middle or last entry names a receive profile, line index or beam count
  (the field as written, before it is limited to the build's beam count) other
  than that of the group's first entry;
* the last entry read, ``min(length, 4096) - 1``, is a first or middle entry,
  so that a group would cross the wrap.

A receive profile is *grouped* when an entry with a position other than single
names it. A grouped used receive profile with ``count`` above the accumulator
depth (16,384 in the full build, 4,096 in the reduced build) fails BAD_GROUP.
In the full build that depth is the largest ``count`` that BAD_FORMAT admits,
so there the rule never fails on its own. A used receive profile with a
compound shift (word 2, bits 22:20) above 4 fails BAD_FORMAT, whether or not
it is grouped.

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

A bank that passes swaps at the next firing boundary, or in group mode at the
first boundary with no compound group open, but the firings of the old list
that transmit until then, and the safety unit's history, count together with
the new list's opening windows. Before the result is taken, the validator
therefore also requires::

    duty_used + 2 * G * burst_max + O + n Lb + N * peak <= duty_max

where ``G`` is 2 with ``group_swap_i`` clear and 17 with it set.

``duty_used`` is ``duty_used_i``, the safety unit's live estimate
``H + max_c on_c``, sampled two cycles before ``done_o``. ``O`` is the sum of
the bursts of the new list's entries ``f = 0 .. length - 1`` with
``T(f) - T(0) < Wr``. The old bank can still transmit the firing in progress and, when the pass
falls inside a setup window or in the cycles before a boundary, the firing
after it. In group mode the swap can wait for up to 15 more firings, the rest
of a group of 16. The check does not know their profiles, so it counts each of
the ``G`` firings as ``2 * burst_max``, a burst that may fall into two blocks.
This is conservative by up to ``2 * G * burst_max`` minus the old firings'
real bursts.

On a single chip or a root, the check names the second boundary after its
sample as the latest swap, or the 17th in group mode. The
commit logic takes the boundaries from the sequencer's ``boundary`` pulse and
counts them from the cycle of the safety unit state that the sampled estimate
reflects, four cycles before ``done_o`` (the safety unit's output register and
three validator registers). When that boundary passes without the swap, the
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

Duty across a swap on a leaf
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A leaf in a running cascade does not choose its swap boundary. The root swaps
both chips at the first of its boundaries at which it holds its own pass and
sees the leaf's tag pending, so the leaf's check must hold at whichever
boundary that turns out to be. The validator therefore keeps the swap term of
a pass, ``K = 2 G burst_max + O + n Lb + N peak``, until its next start, and
adds the live estimate to it in every cycle. ``swap_ok_o`` is high while::

    duty_used + K <= duty_max

holds for the ``duty_used_i`` of two cycles before, and only after a pass. The
commit logic gives a leaf's command ``group_swap_i`` clear, so a leaf always
takes ``G = 2``, because it ignores the GROUP bit.

While a leaf's passed command waits for its swap, the commit logic takes a
*check* at each of the leaf's own boundaries. It reads ``swap_ok_o`` four
cycles after the boundary pulse, when the value reflects the safety unit's
state of the cycle after the boundary. The firing before the boundary has
ended by then (Transmit checks), so its pulses are in the estimate. The pass is a check as
well, taken at its own estimate. The rule is:

* every check covers the first two boundaries after the cycle of the estimate
  that it takes, counted as for a single chip, because ``G = 2`` counts the
  firing in progress and the next one;
* the leaf shows PENDING_VALID with its pending tag, and its sequencer takes an
  announcement of that tag, only while its latest check holds and covers its
  next boundary;
* an announcement of the pending tag at any other time fails the tag check
  (ANNOUNCE_TAG), and the leaf does not play that firing.

A check at boundary ``j`` therefore covers a swap at ``j + 1`` or ``j + 2``, and
the check at ``j + 1`` replaces it before the leaf could reach ``j + 3``. A
failing check drops PENDING_VALID until the check of a later boundary holds
again. No new validation is needed, because ``K`` does not change while the
command waits and the estimate carries what the old list has transmitted.

The root decides its swap on a leaf status that is at most ``CascLossCycles``
plus one frame and the link delay old, because the leaf sends a status word in
every frame and the root stops on LINK_LOSS when they stop. The leaf's boundary
follows the root's by at most the announcement deadline of 15 frames, and a
PRI is at least 163 frames (BAD_PRI). The status that the root sees at its
boundary ``k`` therefore shows the check of the leaf's boundary ``k - 1``, and
the root swaps only on the leaf's latest check. An announcement of the pending
tag without a holding check can come only from a root that broke these bounds.
The leaf then refuses it as a cascade error rather than swap at a boundary
that no check covers.

The leaf does not evaluate a static bound over every split of the duty window
(the old list's largest on-time before the boundary plus the new list's
opening after it). Such a bound would take a second walk of the old list for
each split and would hold against firings that never transmit. The check at
each boundary costs one comparison of a sum that the validator already forms,
and it keeps the guarantee that no old-bank firing transmits after a check
without being counted in it. It is the single chip's bound, with the whole
live estimate and the whole opening of the new list, so a list that uses more
than about half of ``duty_max`` in a window cannot swap while it runs, on a
leaf as on a single chip. The split bound would admit some of those lists.

Order and time
--------------

The validator first streams the used image into the image CRC, capturing the
header and the channel mask, while it walks the list at one entry per three
cycles (list CRC, entry format, compound groups, used profiles and pairs,
largest beam count and smallest PRI per receive and per transmit profile). It
then reads the element map and, for each used transmit profile, 105 words in
the full build and 46 in the reduced build (enables, delays, waveform, HV level
and wave). The wave words of a plane wave start the CORDIC on its angle, and
those of a diverging wave the square root of its source distance, each done
before the next profile's wave words arrive. When the transmit profiles are
done the duty walk starts on the list port, in parallel with the receive
checks.

For each used receive profile the validator reads words 0 to 15 and the
aperture words, then runs the reciprocal and, on the same CORDIC, the
direction of each beam in turn (26 cycles per beam). It then walks every
transmit profile for each beam below the beam count, one per 7 cycles, through
the pipeline of the transmit terms. A transmit profile that no entry pairs with
the receive profile passes as a bubble, so the walk takes the same time for any
list. The walk starts one cycle after the setup of the receive profile ends.
The elements follow one element and beam per 4 cycles through the ring
pipeline. The elements of a beam start when that beam's additions are final, 61
cycles after the walk of the beam ends, and the walk of the next beam runs
alongside them. With ``T`` transmit profiles, ``E`` elements and ``B`` beams,
one receive profile therefore takes::

    62 + 7 T + 4 E + (B - 1) max(7 T, 4 E)

cycles of transmit terms and element checks, which is 2,558 cycles in the full
build (64 transmit profiles, 128 elements, 4 beams) and 350 cycles in the
reduced build (16, 16 and 2).

The budget of 262,144 cycles for a full bank and list is the sum of these
steps, each at its largest count. The figures below are those of the case
``pass_compound_worst_case`` (every transmit profile a diverging wave, every
receive profile used with every element in its aperture, 4,096 entries in
groups of 16 that use every pair, the build's beam count), which takes as long
as ``pass_worst_case`` with focused transmits.

.. list-table::
   :header-rows: 1

   * - step
     - cycles each
     - full build
     - reduced build
   * - image scan (12,544 and 3,328 words), with the list pass of 3 cycles per entry alongside
     - 1 per word, 3 per entry
     - 12,548
     - 12,301
   * - element map
     - 1 per word
     - 32
     - 4
   * - transmit profiles
     - 105 and 46
     - 64 x 105 = 6,720
     - 16 x 46 = 736
   * - receive profiles: select, head words, launch, reciprocal and one CORDIC per beam
     - 130 and 75
     - 8,325
     - 1,208
   * - receive profiles: transmit terms and element checks, as above
     - 2,558 and 350
     - 163,712
     - 5,584
   * - receive profiles: drain of the ring pipeline
     - 40
     - 2,560
     - 640
   * - end of the duty walk and the result
     -
     - 1
     - 4,951
   * - start cycle
     -
     - 1
     - 1
   * - total
     -
     - 193,899
     - 25,425

The last two columns are the cycles that ``make -C dv/unit/valid test``
counts in each state of the walk for this case. The column of cycles each
gives the time of one word, profile or entry. The launches of this case wait
5 cycles more in all than those of ``pass_worst_case``, whose transmits are
focused, because the wave unit is still busy with the last diverging wave. In
the reduced build the transmit terms and element checks take one cycle per
receive profile less than the formula above. The duty
walk reads the list about three times per entry after the transmit profiles.
In the full build it ends during the receive checks, and in the reduced build
the result waits for it. The test prints the cycles of each step for the two
worst cases and the total of the worst-case bank and list, which it fails
above 262,144 cycles. It measured 193,899 cycles in the full build and 25,425
cycles in the reduced build.
