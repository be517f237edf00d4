Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through the plan and
reported the faults they could show. A second review of the plan raised five
more cases. The table keeps each case, its severity, the fix taken (or the
reason for none) and the test or run that covers it. A test named here that is
listed as a known failure in the README does not yet cover its case.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - Near the surface, with the origin between elements and F-number 1.0, an
       element 3.86 samples off the origin is active in the second segment and
       the 16-sample chord misses the exact delay by 0.067 to 0.089 samples.
     - high
     - The aperture test is applied one segment late,
       ``h_s = max(0, r_s - 8) / (2 F#)``, which bounds the chord error at 0.026
       samples over the sound speed, pitch, steering and start ranges.
     - ``dgen_unit`` (DR-01 corners, first segments included)
   * - DR-02
     - A line's header was latched at setup, so a line finishing after the next
       boundary was published with the next firing's tag.
     - high
     - The tag travels with the samples, and the DMA captures it from the
       line's first sample into a per-beam header FIFO.
     - ``dma_unit`` (header per line); top case ``tb_min_pri_swap``
   * - DR-03
     - A Doppler entry at exactly the duty limit passed a per-entry check but
       tripped the safety unit's block estimate on every clear.
     - high
     - The validator walks the list with the safety unit's own block bound.
     - not built yet: the transmit and safety units and the duty check are
       open work (README, known issues)
   * - DR-04
     - The window index was taken against the full aperture, so the edge
       element got the window's middle entry.
     - medium
     - Index ``64 |x| / h_s`` clipped to 63.
     - ``dgen_unit`` (centre, edge and just beyond)
   * - DR-05
     - The receiver paused during map loading and overflowed its lane FIFOs, a
       one-group start left no slack, and a resynchronized lane came back one
       sample late without a flag.
     - high
     - The receiver never pauses, map and mask go through a shadow copy, lock
       needs two groups and a marker, and a resynchronized lane waits for the
       marker phase. Affected lines carry RX_ERROR.
     - ``rxin_unit`` (jitter, skew, dropped group, misplaced ``tlast``)
   * - DR-06
     - The 4-tap, 1/16-phase interpolator reaches about -29.5 dB per channel at
       f_s/4, so 48 dB needs about 90 equally weighted channels.
     - high
     - Kept, because the requirements specify this interpolator. The table is
       a least-squares design and the figure is measured per profile with its
       effective channel count.
     - top cases ``rf48_linear_full``, ``rf48_phased_fs4`` and
       ``rf48_phased_fs8`` (figure required), and the figure reported by every
       other case
   * - DR-07
     - The lead bound omitted ``t0`` and the lag bound ignored the dynamic
       aperture, so phased and linear edge lines were rejected.
     - high
     - Lead ``k (e - o).u - t0``, lag at the aperture entry depth, and inactive
       taps clamped without an error.
     - ``valid_unit`` (phased 45 degrees, linear edge line, one over each
       bound); ``cdly_unit`` (active tap at distance 1,023) and top case
       ``ring_limit``
   * - DR-08
     - A long transmit delay outlasted a short PRI and the transmit unit was
       reloaded mid-burst.
     - medium
     - The validator checks the transmit end against the next setup window.
     - not built yet (transmit units)
   * - DR-09
     - The host rewrote the committing bank's list after its CRC was taken and
       an unvalidated entry went live.
     - high
     - The inactive bank and list are locked from a command's start to its
       swap or fail.
     - ``cfg_unit`` (list write during validation refused)
   * - DR-10
     - A descriptor error halted the whole DMA, and a later commit with a table
       fetch hung.
     - high
     - A descriptor error halts only the line writer and prefetch. Table
       fetches go on, and a restart bit resumes the writer.
     - ``dma_unit`` (halt, fetch served, restart); top case
       ``tb_descriptor_error``
   * - DR-11
     - After a reset of the block alone, old W beats and B responses paired
       with a new line's bursts.
     - high
     - ``rst_ni`` also resets the interconnect port, and a drain control with
       an IDLE status precedes a planned reset.
     - ``dma_unit`` (reset in traffic, drain); top cases
       ``tb_reset_traffic`` and ``tb_drain_reset``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - With one list RAM shared by both banks, a committed list of 4,096
       entries made the whole RAM active and no new list could be written
       until reset.
     - high
     - Each bank has its own list RAM of 4,096 entries, and the active one is
       locked as a whole.
     - ``cfg_unit`` (full-length list replaced)
   * - SR-2
     - Two lists that each pass the duty check alone can exceed the duty
       limit across a swap, because the new list's opening ensemble follows
       the old list's ensemble.
     - high
     - Specified: before a pass, the validator adds the new list's opening
       window to the safety unit's live duty history and the rest of the
       current firing, and RUN applies the same check. Not built yet, because
       the duty check belongs to the transmit and safety work.
     - test plan entry ``duty_across_swap`` (not built yet)
   * - SR-3
     - Sixteen transmit and sixteen receive profiles cannot hold one sector or
       linear frame, so the host would have to commit every 16 firings.
     - medium
     - The full build holds 64 transmit and 64 receive profiles per bank, in a
       16,384-word image, with the validation budget raised to 65,536 cycles.
     - ``valid_unit`` (worst-case cycle count at 64 profiles)
   * - SR-4
     - When every lane loses data at once, no lane keeps the marker phase and
       the resynchronization never ends.
     - high
     - When every lane is out of sync, the receiver repeats the start-up
       alignment and reports the new lock index.
     - ``rxin_unit`` (all lanes stopped and restarted at another phase)
   * - SR-5
     - With one fetch per command, loading an image and a list took two
       commands, and the first validated a stale image and swapped.
     - high
     - One command carries an image fetch and a list fetch, and validation
       runs after both.
     - ``cfg_unit`` (image and list fetch in one command)
