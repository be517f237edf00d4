Bank images and firing lists
----------------------------

The block holds two banks. Each bank is an image RAM of 32-bit words
(16,384 words in the full build, 4,096 in the reduced build) and a firing list
of 4,096 entries of 64 bits. One bank is *active*: the sequencer plays its list
and every firing loads its parameters from it. The other is *inactive*, and it
is the only one that you can write, through the APB windows or by a table
fetch. Neither RAM is cleared by reset.

Image layout
~~~~~~~~~~~~

Word offsets in the image. Multi-field words are listed from bit 0 up. Two
16-bit entries in one word have the lower index in bits 15:0. Reserved bits
must be zero.

.. list-table::
   :header-rows: 1

   * - words
     - contents
   * - 0
     - magic, ``0x535A4246``
   * - 1
     - bits 7:0 probe ID
   * - 2
     - bits 7:0 transmit profile count, bits 15:8 receive profile count
   * - 3
     - bits 12:0 list length (1 to 4,096)
   * - 4
     - image CRC-32
   * - 5
     - list CRC-32
   * - 6 to 15
     - reserved
   * - 16 to 47
     - element map: byte ``e`` (byte ``e mod 4`` of word ``16 + e / 4``) is the physical channel of element ``e``
   * - 48 to 51
     - channel mask: bit ``c mod 32`` of word ``48 + c / 32`` enables physical channel ``c``
   * - 52 to 63
     - reserved
   * - 64 to 95
     - window table ``W[0..63]``, unsigned 16-bit, two per word
   * - 96 to 127
     - reserved
   * - 128 to 255
     - element positions: word ``128 + e`` holds ``x`` in bits 15:0 and ``z`` in bits 31:16, signed micrometres
   * - 256 on
     - transmit profiles, 128 words each
   * - ``256 + 128 T`` on
     - receive profiles, 64 words each, where ``T`` is the build's transmit profile capacity (64 full, 16 reduced)

The *used* image is words 0 to ``256 + 128 T + 64 R - 1`` (12,544 words in the
full build, 3,328 in the reduced build), where ``R`` is the receive profile
capacity. Entries beyond the build's channel count are ignored but are covered
by the CRC.

Receive profile
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 0
     - bits 15:0 sound speed in 1/32 m/s (1,400 to 1,650 m/s is 44,800 to 52,800); bits 23:16 F-number in 1/16 (at least 16)
   * - 1
     - bits 15:0 start depth ``start``; bits 31:16 sample count ``count`` (1 to 16,383, and ``start + count <= 16,384``)
   * - 2
     - bits 15:0 line latency ``L`` in frames; bits 17:16 format (0 RF, 1 IQ); bits 19:18 decimation, log2; bits 22:20 compound shift (0 to 4, see :doc:`compounding`)
   * - 3
     - NCO phase increment per depth sample, in turns x 2^32
   * - 4 + 3b
     - beam ``b`` origin: ``x`` in bits 15:0, ``z`` in bits 31:16, signed micrometres
   * - 5 + 3b
     - beam ``b`` steering angle, bits 15:0 signed, in units of 2 pi / 65,536 rad (at most 8,192 in magnitude, which is 45 degrees)
   * - 6 + 3b
     - beam ``b`` time offset ``t0``, signed, in samples with 8 fraction bits
   * - 16 to 19
     - receive aperture: bit ``e mod 32`` of word ``16 + e / 32`` enables element ``e``
   * - 20 to 27
     - low-pass FIR half ``h[0..15]``, signed 16-bit, two per word
   * - 28 to 59
     - gain breakpoints ``G[0..63]``, unsigned 16-bit with 12 fraction bits, two per word
   * - 60 to 63
     - reserved

Transmit profile
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 0 to 63
     - transmit delay of element ``e`` in cycles, 14 bits, two per word
   * - 64 to 67
     - transmit enable, bit ``e mod 32`` of word ``64 + e / 32``
   * - 68 to 99
     - waveform segments ``S[0..63]``, 16 bits each, two per word: bits 13:0 duration in cycles (at least 8, or 0 to end the waveform), bits 15:14 level (0 zero, 1 positive, 2 negative)
   * - 100
     - bits 1:0 high-voltage level
   * - 101 to 104
     - transmit wave: kind, plane-wave angle, virtual source and wave time offset (see :doc:`compounding`)
   * - 105 to 127
     - reserved

Firing list entry
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 7:0
     - transmit profile
   * - 0
     - 15:8
     - receive profile
   * - 0
     - 31:16
     - line index (copied to the line header)
   * - 1
     - 19:0
     - PRI in frames
   * - 1
     - 22:20
     - beam count, 1 to the build's beam count
   * - 1
     - 24:23
     - compound position: 0 single, 1 first, 2 middle, 3 last (see :doc:`compounding`)
   * - 1
     - 31:25
     - reserved

The list plays entries 0 to length - 1 and wraps to entry 0.

CRC
~~~

Both checksums are the CRC-32 of IEEE 802.3 (reflected polynomial
``0xEDB88320``, initial value and final XOR ``0xFFFFFFFF``), the same as
``zlib.crc32``, taken over the little-endian bytes of each word. The image CRC
covers the used image with words 4 and 5 taken as zero. The list CRC covers
entries 0 to length - 1, word 0 then word 1 of each.

Commit
~~~~~~

A commit command is written to ``COMMIT`` with an 8-bit tag and two optional
fetches. The fetch parameters are taken from the ``COMMIT_IMAGE_*`` and
``COMMIT_LIST_*`` registers at the moment of the write. A command runs in this
order:

#. if requested, the image fetch copies ``COMMIT_IMAGE_WORDS`` words from host
   memory into words 0 on of the inactive image;
#. if requested, the list fetch copies ``COMMIT_LIST_ENTRIES`` entries into
   entries 0 on of the inactive list;
#. the validator checks the inactive bank;
#. on a pass, the bank swap is pending. It is applied at the next firing
   boundary, or, with the command's GROUP bit set, at the first boundary at
   which no compound group is open (see :doc:`compounding`), or at once if
   the sequencer is idle. The active-bank bit toggles and the result is
   posted;
#. on a fail, the error code is posted with the tag, the active bank is
   untouched and the command ends.

The queue holds the executing command and one waiting command. The waiting
command starts when the executing one has swapped or failed. A ``COMMIT`` write
that finds both places taken gets PSLVERR and increments
``COMMIT_FULL_COUNT``. The write is judged two cycles before the end of its
access phase, like the transmit registers, and a command that ends in that
cycle still holds its place. While ``STATUS.COMMIT_BUSY`` is set, from the
``COMMIT`` write until the last queued command has swapped or failed, every
APB access to the image or list window gets PSLVERR, reads included (the bank
being checked is locked, and the validator needs the RAM ports). APB carries
one access at a time, so no window access is in progress when a command is
queued. The active bank is never reachable through the windows.

Host addresses of fetches are 16-byte aligned, and bits 3:0 of the
addresses in the ``COMMIT_*_ADDR_LO`` registers are ignored. A fetch reads with INCR bursts
of up to 16 beats that never cross a 4 KB boundary. An RRESP error, or a fetch
that is too long for the RAM (more image words than the RAM holds, more than
4,096 list entries), fails the command with FETCH_ERROR.

Validation
~~~~~~~~~~

The validator reads the inactive bank and reports the lowest code among the
checks that fail. A full bank and list validate in at most 262,144 cycles.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - check
   * - 0
     - PASS
     - every check passed
   * - 1
     - FETCH_ERROR
     - a requested fetch failed
   * - 2
     - BAD_MAGIC
     - word 0 is not the magic
   * - 3
     - BAD_IMAGE_CRC
     - image CRC mismatch
   * - 4
     - BAD_LIST_CRC
     - list CRC mismatch
   * - 5
     - BAD_FORMAT
     - a profile count is 0 or above the build's capacity; list length is 0 or above 4,096; an entry names a profile at or above its count; a beam count is 0 or above the build's beam count; a used receive profile has ``count`` 0, ``start + count`` above 16,384, ``L + start`` below 2 or a compound shift above 4
   * - 6
     - BAD_MAP
     - the element map is not a permutation of the build's channels
   * - 7
     - MASKED_ELEMENT
     - an element enabled in a used receive aperture or transmit enable sits on a masked channel
   * - 8
     - BAD_SPEED
     - a used receive profile's sound speed is outside 1,400 to 1,650 m/s
   * - 9
     - BAD_FNUMBER
     - a used receive profile's F-number is below 1.0
   * - 10
     - RING_RANGE
     - a used receive profile can bring an active tap outside the ring (see below)
   * - 11
     - BAD_PRI
     - an entry's PRI is below ``L + start + count + 160`` frames of its receive profile, or its transmit ends after the start of the next setup window
   * - 12
     - BAD_PROBE
     - the image probe ID differs from the synchronized ``probe_id_i``
   * - 13
     - UNSUPPORTED
     - a used receive profile asks for format 2 or 3, or a beam's steering angle exceeds 45 degrees
   * - 14
     - TX_LIMIT
     - a used transmit profile has a segment shorter than 8 cycles or with level 3, a burst above ``burst_max`` or an HV level above ``hv_max``
   * - 15
     - DUTY
     - the list can exceed ``duty_max`` as it plays, or across the swap
   * - 16
     - BAD_GROUP
     - a compound group is malformed, longer than 16, crosses the list's wrap, mixes receive profiles, line indices or beam counts, or exceeds the accumulator depth (see :doc:`compounding`)
   * - 17
     - BAD_WAVE
     - a used transmit profile has wave kind 3, a plane-wave angle above 45 degrees, or a virtual source at or in front of the array or inside the virtual-source bound

A profile is *used* when a list entry names it. The ring check takes, for each
used receive profile, each beam below the largest beam count that names it and
each element enabled in its aperture, the depths in which the element is
active (from its aperture entry depth to ``start + count - 1``). It rejects the
profile if a tap's window ``[p-3, p+4]`` could leave the ring, which is the
ring distance rule of the Coarse delay section::

    L + k (e - o) . u - t0 + 3 <= 1,023    (the oldest sample is not yet overwritten)
    |F - k e| - r + t0 + 5 <= L            (the newest sample is already written)

The first bound admits a ring distance of exactly 1,023. The second is taken
at the depth where the element enters the aperture. Both are evaluated with
squares instead of square roots, on the delay after rounding to 1/64 sample,
and a profile that passes never reaches the guard of the coarse delay at an
active tap. :doc:`validation` gives the exact arithmetic and how early each
bound can reject.

A transmit profile is checked against ``safe_limits_i``: every segment before
the end of the waveform lasts at least 8 cycles and has a level from 0 to 2,
the burst (the cycles of nonzero level) is at most ``burst_max`` and the HV
level at most ``hv_max``. The transmit of every entry, ``8 + E`` cycles after
slot 0 of its firing with ``E`` the largest delay plus waveform length of an
enabled element, must end by ``10 (PRI - 128)``, the start of the next setup
window.

The DUTY check walks the list as it plays and wraps with the safety unit's
block bound, for every alignment of the blocks against the firings. Before a
pass it also adds the new list's opening windows to the safety unit's live
estimate (``TX_DUTY_USED``) and to the firing in progress and the next one,
each counted at twice ``burst_max``. If the swap has not happened when a
second boundary passes, or the 17th for a command with the GROUP bit, the
commit runs the validation again. A RUN soon
after a STOP waits until a whole duty window has passed since the stop (see
Firing timeline), so a list that passed never trips DUTY after a RUN.

Probe change and holdoff
~~~~~~~~~~~~~~~~~~~~~~~~

After reset no bank is valid and the transmit holdoff is set. A write of RUN
while the holdoff is set gets PSLVERR. When the synchronized ``probe_id_i``
changes, the holdoff is set again and the sequencer stops after the current
firing. The holdoff is released by the swap of a bank whose image probe ID
matches the synchronized probe ID at validation, and the list then starts from
entry 0 at the next RUN.

Firing boundary and swap
~~~~~~~~~~~~~~~~~~~~~~~~

At a boundary the sequencer applies a pending swap first, then reads the next
entry from the (possibly new) active list: the next entry in order, or entry 0
of the new list after a swap. The new list therefore starts at the firing time
the old list would have used, and no firing is skipped. The first firing after
reset has number 1, and the number increments by one at every firing.

The swap of a command is ready three cycles after the validator passes it,
and the sequencer takes it at the first boundary whose boundary cycle is that
cycle or a later one. A boundary cycle in the cycle of the pass or in the two
cycles after it is missed, and the swap takes the following boundary. The
length of a validation is not given here, so the order of a pass and a nearby
boundary is free. A model cannot predict which boundary takes the swap, and it checks instead that the
swap falls on a boundary (or while the sequencer is idle) and that every line
carries the bank of its firing. When the sequencer stops at a boundary (STOP, holdoff or
transmit fault) with a swap pending, the swap is applied a few cycles later,
while the sequencer is idle. A swap is never applied in the last two cycles
of the access phase of a RUN write, and while a RUN waits for its first boundary
(Firing timeline) the swap waits for that boundary. When the probe changes
between the start of a validation and its swap, the bank is still swapped in
and the holdoff stays set.

A RUN always starts the active list at entry 0, also after a STOP. Every line
is tagged with the bank that its firing was loaded from.
