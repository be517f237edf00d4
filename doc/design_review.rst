Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through the plan and
reported the faults they could show. The change of the fine delay to eight
taps was reviewed in the same way, a second review of the plan raised five
more cases, the compounding extension raised five, and the two-chip cascade
with the area budget of the reduced build five. The code review table keeps
faults found in the RTL and its tests. Each row gives the case, its severity, the fix taken (or the reason for
none) and the test or run that covers it. Tests are named as in
``dv/tests/tests.list``. A test named here that is listed in
``dv/tests/known_failures.txt`` does not yet cover its case.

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
     - ``dma_unit`` (every header field of every line); ``top_tb_min_pri_swap``
       (lines at the shortest PRI with slow write responses across a swap)
   * - DR-03
     - A Doppler entry at exactly the duty limit passed a per-entry check but
       tripped the safety unit's block estimate on every clear.
     - high
     - The validator walks the list with the safety unit's own block bound.
     - ``valid_unit`` (list at the duty limit, one entry over);
       ``top_tx_duty_limit`` (list at the limit played for at least 60
       firings, more than four duty windows, with no fault, and the list with
       one entry more rejected with DUTY)
   * - DR-04
     - The window index was taken against the full aperture, so the edge
       element got the window's middle entry.
     - medium
     - Index ``64 |x| / h_s`` clipped to 63.
     - ``dgen_unit`` (center, edge and just beyond)
   * - DR-05
     - The receiver paused during map loading and overflowed its lane FIFOs, a
       one-group start left no slack, and a resynchronized lane came back one
       sample late without a flag.
     - high
     - The receiver never pauses, map and mask go through a shadow copy, lock
       needs two groups and a marker, and a resynchronized lane waits for the
       marker phase. Affected lines carry RX_ERROR.
     - ``rxin_unit`` (map and mask loaded every firing under traffic, lock
       after two groups, jitter, skew, dropped group, misplaced ``tlast``)
   * - DR-06
     - The 4-tap, 1/16-phase interpolator reaches about -29.5 dB per channel at
       f_s/4, so 48 dB needs about 90 equally weighted channels.
     - high
     - First kept, and measured at 38.9 dB. The interpolator is now 8 taps at
       1/64 sample (see the fine-delay review below), and the figure is
       measured per profile with its effective channel count.
     - ``top_rf48_linear_full``, ``top_rf48_phased_fs4``,
       ``top_rf48_phased_fs8`` and, with echoes of 50% bandwidth at f_s/4,
       ``top_rf48_wideband_a_fs4``, ``top_rf48_wideband_b_fs4``,
       ``top_rf48_wideband_c_fs4`` and ``top_rf48_wideband_d_fs4`` (figure
       required), ``top_rf48_beams_three_late_full`` (figure of its RF profile
       required), ``top_rf38_linear16`` (figure required at 38.4 dB), and the
       figure reported by every other top-level case
   * - DR-07
     - The lead bound omitted ``t0`` and the lag bound ignored the dynamic
       aperture, so phased and linear edge lines were rejected.
     - high
     - Lead ``k (e - o).u - t0``, lag at the aperture entry depth, and inactive
       taps clamped without an error.
     - ``valid_unit`` (phased 45 degrees, linear edge line, one over each
       bound); ``cdly_unit`` (active tap at distance 1,023);
       ``top_ring_limit``
   * - DR-08
     - A long transmit delay outlasted a short PRI and the transmit unit was
       reloaded mid-burst.
     - medium
     - The validator checks the transmit end against the next setup window.
     - ``valid_unit`` (boundary value and one cycle over);
       ``top_tx_end_limit`` (a transmit that ends in the last cycle before
       the next setup window played, one cycle longer rejected with
       BAD_PRI)
   * - DR-09
     - The host rewrote the committing bank's list after its CRC was taken and
       an unvalidated entry went live.
     - high
     - The inactive bank and list are locked from a command's start to its
       swap or fail.
     - ``cfg_unit`` (list and image writes refused during validation and
       while the swap is pending)
   * - DR-10
     - A descriptor error halted the whole DMA, and a later commit with a table
       fetch hung.
     - high
     - A descriptor error halts only the line writer and prefetch. Table
       fetches go on, and a restart bit resumes the writer.
     - ``dma_unit`` (fetch error and write-back error: halt, table fetch
       served, restart); ``top_tb_descriptor_error`` (write-back error, then an
       image fetched and committed before the restart)
   * - DR-11
     - After a reset of the block alone, old W beats and B responses paired
       with a new line's bursts.
     - high
     - ``rst_ni`` also resets the interconnect port, the DMA takes no B or R
       beat while it is in reset, and a drain control with an IDLE status
       precedes a planned reset.
     - ``dma_unit`` (reset in a burst with the memory model reset alongside,
       drain); ``top_tb_reset_traffic``, ``top_tb_drain_reset`` and
       ``top_tb_reset_ports`` (BREADY and RREADY low in reset)

Fine-delay review
-----------------

The 4-tap interpolator measured 38.9 dB against the 48 dB target, so the plan
moved to 8-tap interpolators at 1/64 sample with an eight-sample window in the
coarse delay. The change was reviewed in the same way before design work.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-12
     - With the old lead bound, an unsteered line with the origin on an
       element, ``t0 = 0`` and start 0 passed at ``L = 2``, but the window
       ``[p - 3, p + 4]`` of depth 0 needs sample ``T_k + 4`` in the last
       priming frame. The only active element was zeroed.
     - high
     - ``L >= (|F - k e| - r) + t0 + 5`` on the delay after rounding to 1/64,
       with one definition of ring distance for the guard, the validator and
       the ring property.
     - ``valid_unit`` (smallest accepted ``L`` and one less);
       ``top_one_element_min_latency`` (one-element aperture at depth zero at
       the smallest accepted ``L``, bit-exact, no DELAY_RANGE, one less
       rejected with RING_RANGE)
   * - DR-13
     - With the old lag bound, a profile accepted at ``L = 1,022`` ran at ring
       distance 1,025 and the guard zeroed every active tap.
     - high
     - ``L + k (e - o).u - t0 + 3 <= 1,023`` with the smallest margin the
       arithmetic needs, so that ring distance 1,023 is reachable on an active
       tap.
     - ``valid_unit`` (distance 1,023 accepted, 1,024 rejected); ``cdly_unit``
       (active taps at distance 1,023); ``top_ring_limit`` (active tap at
       distance 1,023, bit-exact)
   * - DR-14
     - A commit that passed inside firing ``k + 1``'s setup window swapped one
       boundary later, so the old bank's Doppler firing transmitted in a
       window that the duty check had not counted.
     - high
     - The check names the boundary of the swap and counts every old-bank
       firing up to it. If the swap slips past that boundary, the bank is
       validated again.
     - ``valid_unit`` (duty across a swap, at the limit and one over);
       ``cfg_unit`` commit test (a swap that slips is validated again);
       ``top_tx_commit_before_doppler`` (a pass in the setup window of a
       Doppler firing near the duty limit, swap one boundary later, no fault
       and no skipped firing)
   * - DR-15
     - A mirrored coefficient table of 32 sets loses one phase, and a 6-bit
       mirror of phase 0 puts the unit tap one sample off.
     - medium
     - Phases 0 to 32 (33 sets) are stored and only 33 to 63 are mirrored.
     - ``fdly_unit`` (all 64 phases, mirrored and not, bit-exact)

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
     - Before a pass, the validator adds the new list's opening window to
       the safety unit's live duty history and the rest of the current
       firing. A RUN after a STOP holds its first boundary until a whole duty
       window has passed since the stop, so the history of the stopped run
       has left the estimate and the list's own walk bounds the new run.
     - ``valid_unit`` (duty across a swap); ``top_tx_commit_before_doppler``,
       ``top_duty_across_swap``, ``top_duty_across_swap_pass`` and
       ``top_tx_duty_run_wait``
   * - SR-3
     - Sixteen transmit and sixteen receive profiles cannot hold one sector or
       linear frame, so the host would have to commit every 16 firings.
     - medium
     - The full build holds 64 transmit and 64 receive profiles per bank, in a
       16,384-word image, with the validation budget raised to 65,536 cycles.
     - ``valid_unit`` (64 profiles used with every beam and a full list,
       cycle count against the budget)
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

Compounding review
------------------

The extension for coherent compounding (groups of list entries summed per beam
in ``szb_cmp``, transmit waves in the transmit profile, the swap mode of a
commit) was reviewed in the same way, by one reviewer with only the
requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-16
     - With the transmit wave in the receive profile and one pixel grid per
       group, a 128-line linear frame at four beams and eight plane waves
       needs 256 receive profiles against 64.
     - high
     - The wave (kind, angle, virtual source, time offset) is in the transmit
       profile, and the entries of a group share one receive profile, so a
       frame needs one receive profile per line position and one transmit
       profile per wave.
     - ``top_cmp_plane_linear_full`` (one receive profile per line position,
       one transmit profile per angle)
   * - DR-17
     - With a swap at the first boundary, a pass lands on a group's last
       firing one time in ``K``, so nearly every commit of a compound list
       cuts a group, and a host that commits often gets no compound line.
     - high
     - The GROUP bit of a commit makes the swap wait for the first boundary
       with no open group. Without it the swap stays at the first boundary
       and the cut group is counted.
     - ``top_cmp_commit_cut``, ``top_cmp_commit_group``,
       ``top_cmp_commit_repeat``; ``cfg_unit`` (``tb_seq_commit``)
   * - DR-18
     - A STOP inside a group followed by a RUN that resumes at the next entry
       adds new lines to a stale accumulator and publishes a line mixed from
       two runs.
     - high
     - RUN, a swap and a holdoff release start the list at entry 0, which is
       a single or first entry. ``szb_cmp`` discards and counts a middle or
       last line that finds no open group, and asserts that it never sees
       one.
     - ``top_cmp_stop_run``, ``top_cmp_fault_run``, ``top_cmp_probe_run``;
       ``cmp_unit`` (middle and last lines with no open group)
   * - DR-19
     - Comparing pixel grids per entry and the diverging term at every
       element's entry depth cost about 82,000 bank reads and 32,768 square
       roots against 65,536 cycles.
     - medium
     - Groups share one receive profile, which is an index compare. The
       transmit term is taken per (transmit, receive) pair and beam at the
       line's first and last depth with the validator's own pipelined square
       root, and the budget is given as the sum of its checks.
     - ``valid_unit`` (worst-case compound bank with diverging waves, cycles
       against 65,536)
   * - DR-20
     - After a swap from a compound list to a list of singles no group ever
       starts again, so a cut that waits for the next group is never counted.
     - low
     - The sequencer signals the cut at the boundary where it happens, and
       ``szb_cmp`` counts it there.
     - ``top_cmp_swap_to_singles``

Cascade review
--------------

The two-chip cascade (:doc:`cascade`) and the area budget of the reduced build
were reviewed in the same way, by one reviewer with only the requirements and
the plan. DR-21 to DR-24 concern the cascade and DR-25 the validation budget.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-21
     - The leaf passes 200 us into firing ``j`` and checks the duty up to
       boundary ``j + 1``, but the root passes at 220 us and swaps at
       ``j + 2``, so the old firing ``j + 1`` transmits on the leaf unchecked
       and can trip its limiter. A leaf never sees RUN, so the duty wait of a
       RUN has the same gap.
     - medium
     - A running leaf takes its duty check across a swap again at each of its
       boundaries while the command waits: the safety unit's live estimate
       plus the swap term of the pass, each check covering the next two
       boundaries. The leaf shows its pending tag, and takes an announcement
       of it, only while the latest check covers its next boundary. This is
       the single chip's bound, not the split bound of the review, because the
       split bound needs a walk of the old list per split. A leaf is
       START_READY once a whole duty window has passed, while it is idle,
       since the boundary after its last played firing, and the root accepts
       RUN only while the leaf shows START_READY. The root swaps at the first
       boundary after it holds both passes.
     - ``cfg_unit`` (``tb_leaf_duty``: a pass while running, the estimate
       pushed past the margin and back, an announcement refused while no
       check covers its boundary, the review's timing with the root's swap at
       ``j + 2``; ``tb_casc``, START_READY); ``valid_unit`` (the swap bound
       against the estimate); ``top_casc_duty_limit_restart`` (RUN after a
       long transmit on the leaf near its limit); ``top_casc_duty_restart``;
       ``top_casc_duty_limit`` (the leaf's list near its limit with the
       root's pass one PRI later, a known failure, because the leaf's bound
       refuses a list that the split bound admits)
   * - DR-22
     - The root alone is reset, so its bank bit returns to 0 while the leaf's
       stays 1. After both chips are committed again the bank numbers match,
       but the leaf's half of every line is one commit behind, with no flag.
     - high
     - The chips are paired by the commit tag, never by the bank bit. The
       leaf's status word carries its active and pending tags, the root swaps
       only when the leaf's pending tag equals its own, and every announcement
       names the active tag. A leaf refuses an announcement whose tag is
       neither its active nor its pending tag (ANNOUNCE_TAG). A reset, a
       ``CASC_CTRL`` write or a failed command clears the leaf's pending
       state.
     - ``top_casc_reset_root`` (the root reset alone mid-run, both committed
       again, every line bit-exact); ``top_casc_reset_leaf``;
       ``top_casc_announce_tag`` (an announcement retagged on the link);
       ``top_casc_commit_running``; ``top_casc_commit_reject_queued``;
       ``cfg_unit`` (``tb_casc``, tags and swaps, an unknown tag);
       ``make formal`` (``bank_swap/prove_leaf`` and ``bank_swap/prove_root``)
   * - DR-23
     - The leaf leaves its holdoff only through an announced swap, and the
       root announces only while it runs, but it refuses RUN while the leaf is
       held off, so after a probe change the pair never starts again.
     - high
     - The leaf's status word gives its health (FAULT, HOLDOFF, CASC_ERROR,
       SYNCED) apart from its commit state (tags, START_READY). While the root
       is not running, each chip swaps at once on its own pass. The root
       accepts RUN, and its restart after a holdoff release, when the leaf is
       healthy, SYNCED and START_READY with an active tag equal to the
       root's.
     - ``top_casc_probe_change`` (a probe change in a burst on both chips,
       the new probe's image committed on both, RUN with no other commit);
       ``top_casc_leaf_fault`` (a leaf fault mid-firing, the root stopped,
       RUN refused, the fault and causes cleared, RUN);
       ``cfg_unit`` (``tb_casc``, idle swaps of a leaf and a root, RUN
       refused for each unmet condition)
   * - DR-24
     - A leaf reset alone at root frame 5,000,000 restarts its frame count at
       0, so it either waits 118 ms for the announced start frame or finds
       every announcement late, while the root publishes lines of half the
       aperture. A restart two cycles after each sync edge makes every later
       periodic edge meet frame ``64 j - 1``, slot 8, and flag an error.
     - medium
     - Each chip has a SYNCED bit, set by a restart edge and cleared by reset,
       a ``CASC_CTRL`` write or SYNC_ERROR, and both status words carry it
       with the low bits of the frame count. RUN on the root needs both chips
       SYNCED, and a frame count outside the window sets FRAME_WINDOW. A sync
       edge while running is checked in the cycle in which a restart from it
       would start frame 0.
     - ``top_casc_reset_leaf`` (RUN refused until the sync edge);
       ``top_casc_sync_periodic``; ``top_casc_sync_misplaced``;
       ``casc_unit`` (frame counts outside the window, none checked while not
       synced); ``cfg_unit`` (``tb_casc``, restart in cycle ``e + 4``,
       periodic and misplaced edges)
   * - DR-25
     - A validator with one sequential engine cannot meet 65,536 cycles: a
       full bank needs 32,768 element-beam ring checks of about seven
       products and 16,384 pair-beams of two square roots, plus the CRC and
       the list walks, about 150,000 cycles in all.
     - medium
     - The validation budget is 262,144 cycles (617 us), given in
       :doc:`validation` as the sum of its checks at the engine's rate. The
       commit target counts from the pass, so nothing else moves.
     - ``valid_unit`` (``pass_compound_worst_case``, every check at its
       largest count in the full build, cycles against 262,144, and a reset
       in the middle of a ring check with a start in the first cycle after
       it)

Code review
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR-1
     - A lane that loses one unmarked group while it holds a spare one
       delivers each sample one index early, without the error bit, until its
       next marker, up to 63 frames. A line published in that span carries
       wrong data and no RX_ERROR.
     - high
     - A group that has not ended 15 cycles after the previous one is
       replaced by a filler group, so the lane stays aligned and only the
       lost sample is zero, with the error bit. A second loss in a row or a
       lost marked group resynchronizes the lane.
     - ``rxin_unit`` (single drops at marker phases 63, 1, 32 and 62, a
       dropped marked group, two drops in a row)
   * - CR-2
     - A stray ``tuser`` on the first word of an unmarked group, while a lane
       resynchronizes, becomes the lane's marker, and the lane rejoins one or
       more samples off without the error bit.
     - high
     - While the receiver is locked, a resynchronizing lane rejoins only on a
       marker that follows the previous one by exactly 64 groups. After a
       start-up alignment, which trusts one marker, the vectors of the first
       marker period carry the error bit.
     - ``rxin_unit`` (stray ``tuser`` during a resynchronization, error bit
       after every lock)
   * - CR-3
     - A reset in the middle of a line followed by a line with another tag
       was not in the summation test, so a wrong reset value of the line's
       saturation flag (mutant 17) went unseen.
     - low
     - The case is added. The mutant is not killed by it, because the first
       sample of every line after a reset ignores the stored flag, and it is
       proved equivalent from reset on the summation's beam output.
     - ``sum_unit`` (reset in an overload, then a quiet line); ``make
       mutants`` row 17 (proof from reset)
   * - CR-4
     - A 400-sample IQ line is open when a DMA restart is written. The host
       waits for RESTARTING to clear and gives the same buffers again, and a
       new line is published into the old line's buffer. The old line goes on
       writing its later bursts into that buffer after the publication.
     - high
     - A halt or a restart cuts every open line as an overflow does (no new
       burst, the rest of its samples discarded, counted once), and the
       restart waits for the B response of every burst issued before it.
     - ``dma_cases_unit`` (``old_line_after_restart``,
       ``old_line_after_halt``)
   * - CR-5
     - A line waits behind a write-back held on W. The host clears ENABLE and
       moves ``RING_BASE_LO``, and the queued write-back lands in a slot of
       the moved ring that the host never gave.
     - medium
     - The ring registers take a write only while ENABLE is clear and
       ``DMA_STATUS.IDLE`` is set. Otherwise the write gets PSLVERR.
     - ``dma_cases_unit`` (``ring_moved_while_disabled``)
