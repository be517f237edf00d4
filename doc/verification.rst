Verification
============

The block is verified at three levels. A Python reference model gives the
expected lines and the float64 figures, unit testbenches check the hardest
units against models of their own, and a top-level testbench plays whole
cases from the AFE lanes to published lines. SymbiYosys proves six properties
at small sizes, and planted faults show that the tests catch what they should.
You run everything from the repository root through these targets:

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
     - in CI
   * - ``make lint``
     - ``scripts/lint.sh``: Verilator ``-Wall`` and slang on ``szb_top`` and ``szb_top_reduced``, with ``SYNCASYNCNET`` as the one waiver
     - yes
   * - ``make test``
     - every test of ``dv/tests/tests.list`` through ``dv/run_tests.py``, ``JOBS`` at a time (4 by default), with one log per test in ``build/test_logs``, and with ``COVERAGE=1`` every build instrumented for coverage. The two top-level testbenches build in the same pool (the full one first, ``BUILD_JOBS`` compile jobs each) while the unit tests run, and each case starts once its testbench is built. A case whose testbench fails to build fails.
     - yes, with ``COVERAGE=1``
   * - ``make elab``
     - ``scripts/elab.sh``: Yosys ``read_slang`` of both tops, then ``hierarchy -check``, no latch after ``proc``, and ``check -assert`` after ``flatten``
     - yes
   * - ``make formal``
     - ``scripts/formal.py`` on every task of ``dv/formal``
     - yes
   * - ``make mutants``
     - ``scripts/mutants.py run`` on the rows of ``dv/mutants/mutants.tsv``, which are deliberate test bugs applied to copies, and their equivalence proofs
     - yes
   * - ``make coverage``
     - ``scripts/coverage.py``, see Coverage
     - yes, with ``COVERAGE_FROM=test``
   * - ``make gls``
     - ``dv/gls/gls.sh``, see Gate-level simulation
     - no

``.ci/run`` installs what it needs and runs the six CI targets with
``JOBS`` set to half the cores, and to two on four cores or fewer. Lint and
elaboration are single-threaded, so they run in the background beside
``make test`` and are reported after ``make coverage``. To run some
tests of the list, give ``dv/run_tests.py`` parts of their names, for example
``python3 dv/run_tests.py top_tx``. A test gets 1,800 s before it is stopped
and counted as failed.

Reference model
---------------

The reference model in ``dv/model`` is a Python package (NumPy only) written
from the interface specification and the delay arithmetic, without reference
to the RTL. It gives the expected RF data of every line that the block
publishes, bit-exact, and the float64 geometry that the delay and beamforming
targets are measured against.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``szb_image``
     - bank image and firing list builder and decoder, both CRC-32 sums, hex files
   * - ``szb_geometry``
     - float64 delay ``delta(m)`` with the transmit term of each wave kind, wave arrival times, aperture rule and delay-and-sum
   * - ``szb_dgen_model``
     - integer delay generator: scale, CORDIC, transmit term of the focused, plane and diverging kinds, exact points, interpolation, weights
   * - ``szb_rx_model``
     - DC removal, mask and map, coarse-delay position and good rule, coefficient page parser, fine delay, sums, gain, flags
   * - ``szb_iqd_model``
     - NCO, mixer, FIR, decimation and sample counts of the demodulator, fixed point and float64
   * - ``szb_budget``
     - error budget of the receive path, step by step, against the float64 delay-and-sum
   * - ``szb_stimulus``
     - point-target echoes per physical channel as an analytic function, and the geometry file of the AFE model
   * - ``szb_afe_log``
     - reader of the AFE model's sample log, and the comparison of the two echo generators
   * - ``szb_group_rules``
     - validator rules of compounding: compound shift, BAD_GROUP, BAD_WAVE with the virtual-source bound, and the ring bounds of each transmit and receive pair
   * - ``szb_cmp_model``
     - compounding of the lines: sums with rounding and saturation, flags, group size, cuts, ``DROP_COMPOUND`` and ``CMP_SAT_COUNT``, and which firings each published line holds
   * - ``build_case``, ``check_lines``, ``szb_check``
     - case builder and top-level line checker
   * - ``check_commit``
     - commit timing checker (see Commit timing)
   * - ``szb_tx_model``
     - transmit requests after the element map, HV request, safety gate with the burst, duty, HV, code and watchdog checks, fault latch and clear
   * - ``check_pulser``
     - pulser trace checker, cycle by cycle against ``szb_tx_model``
   * - ``szb_verdict``
     - error list, verdict and command line shared by the checkers
   * - ``szb_casc_model``, ``casc_case``, ``check_casc``
     - the root's lines of a two-chip pair, the two-chip case builder and its line, cause, lockstep and commit check (see Two-chip testbench)

A case in ``dv/tests/cases`` is a JSON file. Its ``model`` section describes
the probe, the images in commit order (receive profiles, list entries, the
expected validator code), the stimulus and the figures that the case must
meet. Its ``tb`` section belongs to the testbench and is passed on unchanged as
plusargs. Because the echoes follow the transmits, the builder adds
``+tx_enable=1`` to a case that does not set ``tx_enable`` itself.

To build the inputs of a case, run::

    python3 dv/model/build_case.py dv/tests/cases/linear16.json build/model/linear16

This writes ``image<i>.hex`` and ``list<i>.hex`` for every image,
``afe_geometry.txt`` and ``plusargs.txt``. The builder also evaluates the validator
checks that the model covers (format, map, masked element, speed, F-number,
ring range, PRI, probe and unsupported, the transmit limits, transmit end
and duty walk against the case's ``safe_*`` limits, compound groups and
transmit waves), and it fails when an
image would not give its expected code. The duty check across a swap depends
on the live estimate at the pass, which the builder takes as 0. An image
marked ``"duty_used": "live"`` is committed while running, and its code is
decided by the pulser check from the model's estimate in the run, so the
builder accepts either its code with no estimate or its code with a full one.

The ring bounds follow the validator's fixed-point evaluation bit for bit,
with the transmit additions of every transmit and receive pair that the list
names. The model also has the exact float64 rule of each pair, without
margins, from which the builder takes the latency of a profile that a plane
or diverging wave or a nonzero ``t_w`` pairs with. The fixed-point check
rejects up to about one sample of latency earlier than the exact rule, so the
builder's margin of two samples keeps such a profile inside both. The DUTY
check across a swap counts two old firings, or 17 for an image committed with
the GROUP bit.

An image can give its own element map, channel mask and probe ID (``map``,
``mask`` and ``probe_id``), which the builder checks against the probe ID of
the case, the one that the testbench puts on ``probe_id_i``. An image with
``corrupt`` set is written with a fault that a host can commit: ``magic``,
``image_crc`` or ``list_crc`` flips bit 8 of word 0, 4 or 5, and ``fetch``
makes the host-memory model answer the image's table fetch with SLVERR. The
builder then expects the lowest code of the table checks (FETCH_ERROR,
BAD_MAGIC, BAD_IMAGE_CRC and BAD_LIST_CRC, in the bank image specification)
and of the validator checks.

The image holds element positions in whole micrometres, so a pitch with an
odd number of micrometres puts the elements of an even-sized array between
two values the image can hold. The builder rounds each position on the pitch
to the nearest micrometre with ties to even, which alternates the
half-micrometre error from element to element. With ``position_rounding`` set
to ``away`` in the probe, ties go away from zero instead, so the array stays
symmetric about its centre. The echoes and the float64 reference use the
rounded positions of the image as well. A probe with ``exact_positions`` set
places its elements exactly on the pitch for the echoes of the AFE model and
the float64 delay-and-sum of the checker and of the budget, while the image
keeps the rounded positions. The delay and exact-point figures use the
rounded ones, because they measure the delay generator against what it is
programmed with. In the budget the rounding of the positions then falls into
the fixed-point arithmetic row. A probe that lists ``positions_um`` can take
neither key.

The builder writes no samples. ``afe_geometry.txt`` holds the echo geometry
that the AFE model of the testbench generates its samples from (see AFE and
pulser models), and the model reads back the samples that were actually sent.

Compound cases
~~~~~~~~~~~~~~

These keys describe transmit waves and compound groups. Everything else of a
case is as above, and Doppler ensembles and B-mode entries mix freely with
compound groups in one list.

.. list-table::
   :header-rows: 1

   * - key
     - meaning
   * - ``wave`` of a transmit profile
     - ``kind`` (``focused``, ``plane`` or ``diverging``), ``angle_deg`` of a plane wave, ``source_um`` (``[x_v, z_v]``) of a diverging wave
   * - ``delays: "wave"`` of a transmit profile
     - element delays that launch the wave at the sound speed of the image's first receive profile (or the profile's own ``speed``), the earliest enabled element at delay 0
   * - ``t_w`` of a transmit profile
     - wave time offset in samples; ``auto`` (the default with ``delays: "wave"``) puts the wave on the origin at ``(8 + lead) / 10`` samples after ``T_k`` less the earliest element's travel, ``lead`` being the waveform's cycles before its first pulse
   * - ``shift`` of a receive profile
     - the compound shift ``S``
   * - ``position`` of a list item
     - ``single``, ``first``, ``middle`` or ``last`` (or 0 to 3)
   * - ``compound`` of a list item
     - a group per receive profile: ``tx`` the transmit profiles of the group in order, ``rx`` one profile or a list of them, ``lines`` their line indices (0 up by default), and any other entry key (``beams``, ``pri``); ``repeat`` repeats the whole set
   * - ``group`` of an image
     - commit the image with the GROUP bit (plusarg ``group<i>``), which the DUTY check across the swap also follows
   * - ``waves`` of the model
     - write the wave table even when every transmit is focused with ``t_w = 0``

Receive profiles with ``latency: "auto"`` take their latency from the exact
ring bounds of every transmit profile that the list pairs with them, when one
of those is not focused with ``t_w = 0``.

After a run, check the lines with::

    python3 dv/model/check_lines.py dv/tests/cases/linear16.json <run_dir>

The checker reads ``lines.txt`` from the run folder and splits it into
sessions at each ``LOCK`` record. It follows the active bank through the
passed commits, rebuilds the firing sequence from the list (start frames,
line indices, receive profiles and beam counts), computes every published
line from the samples in the AFE model's log and compares the data, the header and the RX_ERROR,
DELAY_RANGE and SUM_SAT flags. Missing lines must be matched by the drop
counters. Any mismatch, a missing record or a line that cannot be parsed fails
the check.

A ``HANDBACK`` record places its firing as a line does. Its words 4 to 6 must
fit the firing's entry and start frame, word 7 must carry the sample count,
format and decimation of the entry's profile, and words 2 and 3 must be zero.
Its flags may not hold one that the model's line lacks. A line dropped at its
start may carry fewer flags than the whole line would, which the checker
prints as a note. ``DROP_SIZE`` at the end must equal the hand-backs of the
last session. A case whose ``lines`` section gives ``"drops": "size"`` also
requires every other drop counter at 0 and every missing line to be one that
was handed back. In a case with ``stop_after_lines``, a firing that starts later than
the list's PRIs give is taken as the first firing after the STOP and RUN, and it
must carry entry 0 of the active list.

For every profile the checker also prints the worst delay error of an active
tap against the float64 delay, the largest ring distance of an active tap and
of any tap, and the RF error against a float64 delay-and-sum of the same
analytic echoes, timed by the transmits in the AFE model's log, with the effective channel count of the deepest aperture.
The delay-and-sum uses the generated weights and the exact delays, so it
measures the delay, interpolation and rounding errors together. The RF error
of a profile is the error energy of all its lines over the energy of their
float64 lines, whichever beam they belong to, because each line is compared
with the float64 delay-and-sum of the echoes it actually received. The checker
also prints the lowest figure of a single line, which has no target. A line or
profile counts as holding an echo only when its float64 energy exceeds that of
the output rounding (1/12 per sample, and 1/6 per IQ sample), and a figure is
printed only then, because below it the ratio says nothing about the receive
path. A figure below its target is printed as ``MISS``, and it fails the check
only when the case lists it as required.

The checker also prints where each target within 50 um of a beam axis peaks
against its round trip ``2 k R``, with ``R`` its distance from the beam
origin. It takes only the beams with the sound speed of the echoes and, where
a focused transmit serves them, the origin and ``t0`` of the stimulus beam, or
``t0 = 0`` under a plane or diverging wave. It takes the largest sample of
the line's envelope (the magnitude of the analytic signal) within 24 samples of
``2 k R`` and refines it with a parabola through its neighbours, in the
published lines and in the float64 delay-and-sum. The two agree when the delays are right. Both sit a little
deeper than ``2 k R`` where the aperture grows with depth, because the growing
gain skews the envelope, and a saturated line says nothing about timing.

An IQ line is compared bit for bit with the model's demodulation of the model's
RF line, and its header must carry format 1, the decimation and the IQ sample
count. IQ lines do not carry the RF samples, so for an IQ profile the checker
prints the error of the published IQ samples against the float64 demodulation
of the model's RF (the accuracy formula of IQ demodulation in the interface
specification) in place of the RF figure. It also prints the error of the
published IQ samples against the float64 demodulation of the float64
delay-and-sum, which covers the receive path and the demodulator together.
Neither IQ figure has a target. Both are ratios to the energy of the line, so
a line that holds only side-lobe echoes of targets off its axis reads low,
because the rounding of I and Q does not shrink with the echo. A case with ``identical_lines`` also
requires every line of one line index, receive profile, bank and beam to carry
the same data in every firing.

A case with ``forbid_flags`` fails on a line that carries one of the named
flags, and with DELAY_RANGE among them also when ``STICKY.DELAY_RANGE`` is set
at the end of the run, which the testbench logs in its ``COUNTERS`` record. In
every case the sticky bit must be set when the model flags DELAY_RANGE on a
line of the last session. A case with ``falling_delay`` proves on the model
alone that it exercises the coarse delay's fall. For every transmit and
receive pair of its lists the checker counts the (element, beam) taps whose
delay falls while their weight is 0 and that get a weight inside the line,
the taps among them that an echo of the stimulus reaches after their entry
(arrival within one envelope width of the delay), and the active taps that
would not be good if ``q`` could not fall. It prints the counts and fails
unless the first reaches ``min_taps`` and the other two are above zero.

The cases below come with the model. The testbench's own cases (``tb_*``) use
the same format.

.. list-table::
   :header-rows: 1

   * - case
     - build
     - what it exercises
   * - ``full128_linear``
     - full
     - 128-element linear array, four beams, beam counts 4 to 1, start 512
   * - ``phased45_full``
     - full
     - 128-element phased array at plus and minus 45 and 20 degrees, f_s/8
   * - ``linear16``
     - reduced
     - 16-element linear array, start 37, two beams, element map across lanes, APB loading
   * - ``rf38_linear16``
     - reduced
     - ``linear16`` with its RF figure required at 38.4 dB or more
   * - ``phased45``
     - reduced
     - phased array steered to plus and minus 45 degrees
   * - ``beam_counts``
     - reduced
     - beam counts 1 and 2 alternating in one list
   * - ``one_element_depth0``
     - reduced
     - beam origins on elements, start 0, one active element in the first two segments
   * - ``doppler_mixed``
     - reduced
     - B-mode lines and a four-firing Doppler ensemble with another PRI and profile
   * - ``min_pri``
     - reduced
     - PRI of exactly ``L + start + count + 160``
   * - ``ring_limit``
     - reduced
     - ``L`` at the validator's bound, an active tap (the element at the beam origin) and inactive taps at ring distance 1,023, then a profile one sample over that must fail with RING_RANGE
   * - ``one_element_min_latency``
     - reduced
     - one-element aperture at depth zero with ``L`` at the validator's smallest accepted value, then ``L`` one smaller that must fail with RING_RANGE (DR-12)
   * - ``speed_alternate``
     - reduced
     - sound speeds of 1,400 and 1,650 m/s alternating firing by firing in one list
   * - ``iq_decimation_full``
     - full
     - IQ at decimations 1, 2, 4 and 8 with four beams, four NCO frequencies, counts that are not multiples of the decimation
   * - ``beams_three_full``
     - full
     - three beams per firing in RF and in IQ at decimations 1, 2, 4 and 8 (the three-beam bins of ``cg_format``)
   * - ``rf48_beams_three_late_full``
     - full
     - ``beams_three_full`` with the echoes 4.9 samples later (``phase``), the RF figure of profile 4 required at 48 dB
   * - ``iq_doppler_interleave``
     - reduced
     - B-mode RF lines interleaved with a four-firing Doppler IQ ensemble on another receive profile and PRI
   * - ``iq_doppler_coherent``
     - reduced
     - Doppler IQ ensemble on still targets with an NCO frequency that is not commensurate with the PRI, identical IQ lines in every firing
   * - ``iq_backpressure_full``
     - full
     - four beams of IQ at decimation 1 with AW, W and B channels too slow for the line rate, lines dropped whole for overflow and counted, every published line whole
   * - ``iq_rf_swap``
     - reduced
     - bank swap from an RF profile to an IQ profile while running, every line checked against its own bank's profile
   * - ``iq_saturation``
     - reduced
     - IQ samples clipped by a filter with a gain of about 9 while the RF is not, SUM_SAT flag
   * - ``speed_change``
     - reduced
     - second image at another sound speed committed while running
   * - ``commit_line_end``
     - reduced
     - the same commit requested in the cycle a line ends
   * - ``commit_reject_queued``
     - reduced
     - a commit that fails with BAD_SPEED while running, a second commit queued behind it that passes and swaps at its boundary, and a third refused because the queue is full
   * - ``host_backpressure``
     - reduced
     - slow AW, W and B channels with no line lost
   * - ``host_stall_frame``
     - reduced
     - AXI4 writes stalled for 50,000 cycles, lines dropped whole and counted
   * - ``dc_tracking``
     - reduced
     - DC offsets on four channels removed by the tracking estimate
   * - ``sum_saturation``
     - reduced
     - beam sum and gain saturation, SUM_SAT flag
   * - ``lane_drop``
     - reduced
     - one lane loses an unmarked group, which a filler group replaces, RX_ERROR flag

A second set of reduced cases reaches validator codes, lane faults, drops and
line formats that the cases above leave out:

.. list-table::
   :header-rows: 1

   * - case
     - what it exercises
   * - ``commit_reject_format``
     - a second image whose list entry names a transmit profile that does not exist, rejected with BAD_FORMAT while running
   * - ``commit_reject_fnumber``
     - a second image with F-number 0.5, rejected with BAD_FNUMBER
   * - ``commit_reject_angle``
     - a second image steered to 50 degrees, rejected with UNSUPPORTED, its commit written as a line ends
   * - ``commit_reject_segment``
     - a second image with a 4-cycle transmit segment, rejected with TX_LIMIT
   * - ``commit_reject_magic``, ``commit_reject_image_crc``, ``commit_reject_list_crc``
     - a second image with its magic word, image CRC or list CRC corrupted, committed with fetch while running and rejected with BAD_MAGIC, BAD_IMAGE_CRC or BAD_LIST_CRC, then a third image queued behind it that passes and swaps at its first boundary
   * - ``commit_reject_map``, ``commit_reject_mask``, ``commit_reject_probe``
     - the same with a second image whose element map maps two elements to channel 0 (BAD_MAP), whose mask leaves out an element of its aperture (MASKED_ELEMENT) or whose probe ID is 2 (BAD_PROBE)
   * - ``commit_reject_fetch``
     - the same with the table fetch of the second image answered with SLVERR (FETCH_ERROR)
   * - ``host_stall_full_frame``
     - a linear frame of 128 lines at a depth of 64 samples, two beams, with AXI4 writes stalled for 330,240 cycles (129 PRIs) after the fourth line, every firing's lines published whole or counted once, no lane error, then 40 lines published after the stall
   * - ``ring_range_entry_bound``
     - a second image whose short line lies at the entry-range bound, rejected with RING_RANGE
   * - ``commit_line_end_long_pri``
     - the commit of ``commit_line_end`` with a PRI of 2,048 frames
   * - ``lane_tlast_before_run``, ``lane_tuser_before_run``, ``lane_stop_before_run``, ``lane_overflow_before_run``
     - a misplaced ``tlast`` or ``tuser`` on lane 1, every lane stopped for 20 samples, or lane 1 sending regardless of ``tready`` for 64 samples, from AFE sample 300 before RUN, then every line checked and accounted for. ``RX_STATUS`` must show lane 1 out of sync in ``lane_tlast_before_run`` and the receiver unlocked in ``lane_stop_before_run``
   * - ``format_ensemble_mix``
     - RF and IQ ensembles of 2, 3, 4, 5, 9 and 17 firings, then one and two beams of RF and of IQ at every decimation, 95 lines
   * - ``drop_size_short_buffer``
     - buffers of 512 bytes, lines dropped with DROP_SIZE and counted
   * - ``drop_nobuf_host_lag``
     - a ring of two descriptors and a host that waits 20,000 cycles after each line, lines dropped with DROP_NOBUF and counted
   * - ``drop_size_handback_swap``
     - a ring of 32 buffers of 64 bytes under 32-sample RF lines, then a swap to 200-sample lines with 4 KB buffers given from the commit on: every line that finds a small buffer is dropped with DROP_SIZE and its buffer handed back, and every later line is published
   * - ``drop_size_handback_mixed``
     - 200-sample and 32-sample RF lines on a ring of 16 in which every fourth buffer given holds 64 bytes, the small buffers handed back for the long lines, given again and published with the short ones

``dv/tests/random_cases.py`` draws further cases from a theme, a build and a
seed: a probe, often with dead elements masked, receive profiles with latencies
inside the validator's ring bounds, transmit profiles, a list, point targets,
lane skew and jitter, back-pressure, safety limits that the lists pass with
room to spare, and often a second image committed at a random cycle. The
``stall`` theme also stalls writes long enough to overflow the output buffer.
The generator draws again until the model's validator accepts every image. The committed cases
``random_<theme>_<seed>`` (``linear``, ``phased_iq``, ``doppler``, ``stall``,
``backpressure``, ``swap`` and ``full``) run with ``run_tx_case.py``, so their
lines and their pulser trace are both checked. ``random_cases_current`` runs
the generator with ``--check`` and fails when a committed case differs from
what the generator writes for its seed.

The model reads a lane fault as follows. A lane that loses the unmarked group
of AFE sample ``s`` queues a filler in its place, so its channels are zero, with
the error bit, in the vector of sample ``s`` only. The model also sets the error
bit in every vector of the first marker period after the lock.

``ring_limit`` reaches a ring distance of exactly 1,023 on an active tap as
follows. Both beams start on an element and are steered away from the enabled
elements, so the largest ``k (e - o) . u - t0`` over the aperture is 0, at the
origin element. The validator's bound then admits an ``L`` of 1,020, and the
origin element, whose delay equals its depth, sits at ``q = N - 1020`` at every
depth.

The self-tests of the model run with ``python3 -m pytest dv/model/test_model.py``
or ``python3 dv/model/test_model.py``. They cover the CRC, the image layout,
the geometry and delay generator against hand-computed values, the fine delay
on a table of their own, the parsing and mirroring of the coefficient page
(which fails on a missing or doubled row and on a listed row that is not the
mirror), the shape of the committed table, the coarse-delay rules and the
demodulator (NCO table and rounding, a hand-computed filter, the window
position at each decimation, the sample counts, clipping and the float64
accuracy). They also run the checker on lines produced by the
model itself and check that a changed sample, flag, start frame, bank or a
missing line makes it fail.

Error budget
------------

The RF target of 48 dB is measured end to end by the ``rf48`` cases. To see
where the error comes from, the budget runs the receive path of the model one
step at a time on the lines of one firing of each case, without a simulation.
It takes the first RF profile of the case's list (the first entry if the list
has none), or the profile that ``--profile`` names::

    python3 dv/tests/run_rf_case.py --budget dv/tests/cases/rf48_linear_full.json \
        dv/tests/cases/rf48_phased_fs4.json dv/tests/cases/rf48_phased_fs8.json

Each step replaces an ideal operation with the real one, in signal order, and
its row is the energy of the change that it makes to the beam output, in dB
below the energy of the float64 delay-and-sum. The float64 reference uses the
generated weights and good flags and the exact delays, so the window
quantization is not an error by this measure. The rows are:

.. list-table::
   :header-rows: 1

   * - step
     - what changes
   * - 16-sample chord
     - the exact delay becomes the float64 line between the exact delays at the segment starts
   * - fixed-point arithmetic
     - the float64 chord becomes the generated delay ``D(m) / 256``
   * - phase rounding
     - ``D(m)`` is rounded to the table's phase step, ``p + ph / 64``
   * - interpolator response
     - the ideal fractional delay becomes the table row applied to the analytic echo at the sample times
   * - ADC quantization
     - the analytic samples become the AFE stimulus integers
   * - DC removal
     - the samples pass through the DC removal of the case
   * - interpolator output rounding
     - ``y`` is rounded at bit 14
   * - apodization product rounding
     - ``c`` is rounded at bit 16
   * - gain, saturation and output rounding
     - the beam sum is saturated, and the gain product is rounded and saturated

After the last step the output equals the model's lines bit for bit, and the
command fails if it does not. The rows add up in amplitude to the total, not in
power. The floor in ``D(m) = E >>> 4`` lowers the delay by 0.43/256 sample on
average, and the half-up rounding to 1/64 raises it by 0.5/256, so these two
rows largely cancel, and their sum is given as a row of its own. Together they
round ``E`` half up to the phase step. At a segment start ``E`` holds only
multiples of 16 of its 4,096ths, and a few depths after it only coarse ones,
so ties are frequent and the rounded delay is late on average. The interpolator
response of a table averaged over its phases is the same on every channel, so it
adds coherently over the aperture. That average is printed for each case. A row
gives the four linear steps (chord to interpolator response) together, and
the on-axis and off-axis rows split them by the targets on each beam's axis
and the others.

The budget then gives the total of each line alone, and splits the total and
the delay rows by depth: the samples within four standard deviations of the
echo envelope of a target on the line's own axis, those near an echo of
another target, and the rest. An echo off the axis adds its rounding errors to the line at nearly the
full level of an on-axis echo, while its own energy is small, so these samples
can carry a large part of a line's error. Each step is also estimated
independently of the chained model. The delay steps are estimated from the
echo's slope times the change of delay, and the interpolator response from the
error of each row and its slope over frequency at the echo frequency. The
rounding steps are estimated as a uniform error of one step wherever the
rounded value exceeds one step, with the elements that see the same echo with
the same delay and weight (mirrored about the origin of an unsteered beam)
rounding alike. The last line gives the delay error averaged over the aperture
at the on-axis echoes, with its mean and its spread against the spread that
independent roundings would give. A mean that is not zero is common to every
element and does not average out. ``--ties even`` rounds the phase with ties
to even instead of up, which is not the specification and shows what the bias
of the ties costs. ``--beam`` budgets the line of one beam alone.

With the committed table of 8 taps at 1/64 sample, the command above gives
these rows, in dB below signal:

.. list-table::
   :header-rows: 1

   * - step, 8 taps at 1/64 sample
     - ``rf48_linear_full``
     - ``rf48_phased_fs4``
     - ``rf48_phased_fs8``
   * - 16-sample chord
     - 68.4
     - 65.7
     - 71.7
   * - fixed-point arithmetic
     - 52.1
     - 52.0
     - 57.6
   * - phase rounding
     - 49.3
     - 49.4
     - 55.5
   * - arithmetic and phase rounding together
     - 53.2
     - 53.7
     - 60.1
   * - interpolator response
     - 58.2
     - 57.8
     - 56.6
   * - ADC quantization
     - 66.6
     - 68.2
     - 68.8
   * - DC removal
     - exact
     - exact
     - exact
   * - interpolator output rounding
     - 68.6
     - 69.6
     - 70.4
   * - apodization product rounding
     - 63.9
     - 66.0
     - 66.6
   * - gain, saturation and output rounding
     - 66.3
     - 63.9
     - 66.7
   * - linear steps together
     - 51.8
     - 51.7
     - 54.7
   * - linear steps, on-axis targets
     - 54.8
     - 54.3
     - 55.9
   * - linear steps, off-axis targets
     - 54.9
     - 55.4
     - 60.5
   * - total
     - 51.4
     - 51.2
     - 53.9

The cases ``rf48_wideband_a_fs4``, ``rf48_wideband_b_fs4`` and
``rf48_wideband_c_fs4`` each have one steered beam with three targets on its
axis, on probes of 177, 258 and 158 um pitch, and the probe of the first sets
``exact_positions``. Their echoes have a Gaussian envelope with a standard
deviation of 0.75 periods, which gives 50% bandwidth at -6 dB, while those of
the three cases above have 2 periods. ``rf48_wideband_d_fs4`` has a beam of
the same kind on a probe of 287 um pitch whose positions are rounded away
from zero (``position_rounding``), at 1,559.84 m/s, F-number 1.625 and -18.35
degrees, with 64 channels weighted at mid-line. To budget them, run::

    python3 dv/tests/run_rf_case.py --budget dv/tests/cases/rf48_wideband_a_fs4.json \
        dv/tests/cases/rf48_wideband_b_fs4.json dv/tests/cases/rf48_wideband_c_fs4.json \
        dv/tests/cases/rf48_wideband_d_fs4.json

Every target lies on the beam's axis, so the linear steps are given only
together, and the total is that of the one line:

.. list-table::
   :header-rows: 1

   * - step, 8 taps at 1/64 sample
     - ``rf48_wideband_a_fs4``
     - ``rf48_wideband_b_fs4``
     - ``rf48_wideband_c_fs4``
     - ``rf48_wideband_d_fs4``
   * - 16-sample chord
     - 78.4
     - 85.6
     - 72.1
     - 79.3
   * - fixed-point arithmetic
     - 52.1
     - 53.7
     - 52.2
     - 51.3
   * - phase rounding
     - 49.6
     - 48.0
     - 50.7
     - 46.4
   * - arithmetic and phase rounding together
     - 54.6
     - 53.4
     - 54.9
     - 51.6
   * - interpolator response
     - 51.9
     - 52.5
     - 52.5
     - 51.4
   * - ADC quantization
     - 77.9
     - 77.1
     - 79.5
     - 77.3
   * - DC removal
     - exact
     - exact
     - exact
     - exact
   * - interpolator output rounding
     - 76.2
     - 77.3
     - 78.5
     - 76.4
   * - apodization product rounding
     - 77.1
     - 77.7
     - 80.4
     - 77.4
   * - gain, saturation and output rounding
     - 71.4
     - 73.7
     - 78.6
     - 70.6
   * - linear steps together
     - 49.9
     - 49.5
     - 50.0
     - 47.6
   * - total
     - 49.8
     - 49.4
     - 50.0
     - 47.7

The model meets the 48 dB target on the first six cases and misses it on
``rf48_wideband_d_fs4``. On the cases with echoes of
2 periods the largest part left is the rounding of the delay to 1/64 sample,
with the delay generator's arithmetic, at -53.2 and -53.7 dB at f_s/4. It is
partly coherent because neighboring elements near the aperture center have
nearly the same delay and round alike. Averaged over the aperture at the
on-axis echoes, the rounded delay is 0.18/256, 0.21/256 and 0.21/256 sample
late on these cases, the chord included. On the wideband cases the interpolator
response is the largest part, at -51.9 to -52.5 dB. The table's error per
channel at f_s/4 is -39.6 dB over a pulse of 50% bandwidth, against -42.5 dB
for a sinusoid (see Interpolator coefficients, Accuracy). The rounded delay of
these cases is 0.13/256, 0.31/256 and 0.13/256 sample late. On
``rf48_wideband_d_fs4`` the interpolator response gives -51.4 dB and the delay
arithmetic and phase rounding together -51.6 dB, and the rounded delay is
0.42/256 sample late. The linear steps together give -47.6 dB. The interpolator
response averaged over the 64 phases, as the budget prints it for a sinusoid at
the echo frequency, is -65.0 dB at f_s/4 and -58.7 dB at f_s/8. Over the
spectrum of a pulse of 50% bandwidth at f_s/4 it is -55.0 dB (see Interpolator
coefficients, Accuracy). The options ``--coefficients``, ``--taps``,
``--phases`` and ``--all-rows`` run the budget on another table.

The top-level runs of these seven cases (their ``top_rf48_*`` tests in
``make test``) are
bit-exact against the model on the samples that the testbench's AFE model sent.
The budget aligns its echoes with the firing, and so does the AFE model, from
the transmits of the run and the sample indices (see AFE and pulser models).
The top-level runs measure 51.4, 51.2 and 53.9 dB over the 8 lines of each
case with 2-period echoes, with lowest single lines of 50.2, 49.9 and 53.2 dB,
and 49.8, 49.4, 50.0 and 47.7 dB over the one line of each wideband case. The
budget gives the same totals and lowest lines. ``top_rf48_wideband_d_fs4``
requires 48 dB and fails (see the README, Known issues).

Three-beam profile
~~~~~~~~~~~~~~~~~~

Profile 4 of ``beams_three_full`` (RF, three beams with origins at -450, -150
and 150 um on elements, 44 effective channels at the deepest aperture) meets 48
dB over its three lines with 49.5 dB, in the top-level run (``make test``,
``top_beams_three_full``) and in the error budget alike (``python3
dv/tests/run_rf_case.py --budget dv/tests/cases/beams_three_full.json``). The
line of beam 0 alone gives 46.5 dB, which the line check prints as the lowest
line, and beams 1 and 2 give 50.8 and 50.2 dB. The requirements do not say
whether the 48 dB holds per profile or per line, and the design review measures
it per profile. The line check of ``beams_three_full`` prints the figure of
the profile without requiring it. The margin of the profile depends on where
the echoes fall. ``rf48_beams_three_late_full`` is the same case with the
echoes 4.9 samples later (the stimulus key ``phase`` set to 4.9), and it
requires the figure. Its top-level run (``make test``,
``top_rf48_beams_three_late_full``) and the budget give 49.2 dB for the profile
and 46.2 dB for beam 0. Every one of its 15 lines is bit-exact against the
model.

The line of beam 0 misses because it has the least to average and the most error
without signal. The budget of that line (``--beam 0``) gives 49.3 dB for the
delay arithmetic and phase rounding together, 56.0 dB for the interpolator
response, 58.2 dB for the output rounding, 59.6 dB for the apodization rounding,
60.2 dB for the 16-sample chord, 62.8 dB for the ADC and 64.3 dB for the
interpolator rounding. The budget's independent estimate is within 1 dB of each
of them except the interpolator rounding, which it puts at 62.6 dB. Its own
target is the shallowest (an echo at depth 662, where the aperture has 26
effective channels), and the echoes of the two deeper targets, 300 and 600 um
off its axis, bring 38 % of its error with 0.1 % of its signal. At its on-axis
echo the delay error averaged over the aperture is 0.36/256 sample late, with
an rms of 0.46/256 against 0.23/256 for independent roundings. The elements
mirrored about the beam origin have equal delays and round alike (0.32/256),
and the central elements, whose delay grows by almost exactly one sample per
depth, keep the same rounding error over the whole echo. Of the lateness,
0.11/256 comes from the chord of the convex delay curve and 0.24/256 from the
delay arithmetic and the phase rounding. Ties of ``E`` that round up bring
0.08/256 of it (the line is 0.28/256 late with ``--ties even``), and the origin
element and its two neighbors, with 15 % of the weight, bring 0.15/256. The
chord, the delay arithmetic, the phase rounding and the interpolator response
together give 47.6 dB on that line, so no change of the roundings after the
interpolator (ADC, interpolator output, apodization, output) can bring it to 48
dB.

A phase step of 1/128 sample would bring the line of beam 0 to 48 dB. A
128-phase table (65 stored rows instead of 33 in the constant lookup of every
interpolator, 64 in the full build, and a 7-bit phase in the delay records,
with ``E`` unchanged) gives 48.6 dB for the line and 50.7 dB for the profile.
On that line it lowers the delay arithmetic and phase rounding to 53.8 dB, and
the interpolator response, at 55.9 dB, is then the second part. The
coefficient generator gives that table -47.4 dB per channel for a sinusoid at
f_s/4 with rounded delays, against -42.5 dB at 64 phases. Rounding ties of the
phase to even instead of up gives 46.9 and 49.8 dB at 64 phases. The 128-phase
table for these figures is made by the coefficient generator with its phase
count set to 128 and every other setting as for the committed table, and is
not committed. The budget takes it with ``--coefficients <page> --phases
128``, and the ties with ``--ties even``. The specification keeps 64 phases and
ties up.

Sixteen-element profile
~~~~~~~~~~~~~~~~~~~~~~~

The RF profile of ``linear16`` (16 elements, two beams, 15.2 effective
channels at the deepest aperture) gives 38.7 dB over its 8 lines in the
top-level run (``make test``, ``top_linear16``), with a lowest line of 38.5 dB.
Its line check prints the figure against the 48 dB target without requiring
it. ``rf38_linear16`` is the same case with the figure required at 38.4 dB or
more (``top_rf38_linear16``), and its 8 lines are bit-exact against the model.

Top-level testbench
-------------------

The testbench in ``dv/tb`` drives ``szb_top`` as a host system would. An AFE
model generates point-target echoes and sends them on the lanes, a pulser
model takes ``pulser_o`` and ``hv_sel_o``, checks them and tells the AFE model
when each transmit starts, an APB4 driver carries the host software's register
accesses and a host-memory model answers the AXI4 port.
Host software in ``szb_tb_top`` loads and commits the banks, gives the
descriptor ring, writes RUN and collects every published line by polling the
DONE bit in host memory. Expected line data comes from the reference model.
The testbench itself checks only what needs no model.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``szb_tb_top.sv``
     - clock, reset, host software, scenario control, line log, watchdog
   * - ``szb_afe_model.sv``
     - echo generator from the case's geometry, lane driver with skew, jitter and injected lane faults, sample log
   * - ``szb_pulser_model.sv``
     - three-level pulser, pin checks of code, HV change, burst and duty, transmit start for the AFE model
   * - ``szb_apb_driver.sv``
     - APB4 read and write tasks, with and without expected PSLVERR
   * - ``szb_axi_mem.sv``
     - sparse host memory behind one or more AXI4 ports, back-pressure, latency, write stall and error responses
   * - ``szb_axi_checker.sv``
     - AXI4 manager protocol assertions
   * - ``szb_tb_pulser_trace.sv``
     - the pulser trace ``pulser.txt`` of one block
   * - ``szb_tb_pkg.sv``
     - register offsets and fields, seeded generator, error count

To build the testbench for one configuration, run::

    make -C dv/tb BUILD=reduced

The executable is ``build/tb_reduced/szb_tb`` (``build/tb_full/szb_tb`` for
``BUILD=full``). To run a case end to end, from its inputs through the
simulation to the model's line check, run::

    python3 dv/tests/run_case.py dv/tests/cases/tb_drain_reset.json

The runner writes the case's inputs, ``sim.log``, ``lines.txt`` and ``afe.txt``
to ``build/tb_runs/<case>``. It prints each step and ends with PASS or FAIL. It
fails when any step fails, when the simulation does not end with its own PASS
line or when ``lines.txt`` or ``afe.txt`` lacks its END record.

AFE and pulser models
~~~~~~~~~~~~~~~~~~~~~

The AFE model generates every sample itself from ``afe_geometry.txt`` (plusarg
``afe_geometry``), which holds the sound speed ``c``, the beam origin ``o`` and
time offset ``t0`` of the stimulus profile, the point targets ``p_i`` with their
gains ``g_i``, the position of every element with the physical channel that the
image's element map gives it, the pulse's center frequency ``f`` in cycles per
sample, the standard deviation ``sigma`` of its Gaussian envelope in samples
(the bandwidth), the amplitude ``A``, the echo period ``P``, the echo delay
``phi`` in samples (the stimulus key ``phase``, 0 unless the case gives it), DC
offsets and forced full-scale samples. The echo of target ``i`` reaches element
``e`` at::

    a_i(e) = k (|p_i - o| + |p_i - e|) + t0,       k = 42.5 MHz / c

samples after the start frame ``T_k`` of its firing, counted on the global
sample indices. This is where the receive delays of the interface
specification expect it, so a target at range ``R`` on a beam axis peaks at
depth ``2 k R`` of the line. AFE sample ``s`` of the channel of element ``e``,
owned by a transmit whose start frame is carried by AFE sample ``o_j``
(below), is::

    u_i  = s - o_j - phi - a_i(e),   then  u_i - P round(u_i / P)
    x(s) = sum over i of A g_i exp(-u_i**2 / (2 sigma**2)) cos(2 pi f u_i)

The delay ``phi`` moves every echo of every transmit by the same time, which
the receive delays do not follow. The value is rounded to an integer, the
channel's DC is added, and the result is clipped to -8,192 to 8,191 and sent
in ``tdata`` as a 14-bit sample with bits 15 and 14 equal to the sign. A
channel that no element maps to carries its DC only, and so does every channel
before the first transmit. The period ``P`` repeats the echoes of a transmit
every ``P`` samples, so every line holds echoes whatever its depth range. It is the PRI of the first list entry unless the
case gives another.

The pulser model reports the cycle ``u_j`` of the first pulse cycle of each
transmit. With ``b`` the cycle of AFE sample 0 (the first release of reset
plus ``afe_start``), the transmit owns the samples from
``floor((u_j - b) / 10) + 4`` up to the first sample of the next transmit. The
four samples give every lane time to learn of a transmit before it computes a
sample that the transmit owns, and the model fails the run if it had already
computed such a sample.

The echoes are timed on the indices that the block gives the samples, so
neither the transmit latency nor the lanes' delay moves them. Block cycle 0 is
taken as the first cycle in which lane 0 shows ``tready`` high after a reset
(cycle ``z``), because ``tready`` stays low while the internal reset lasts. The
first pulse of a firing comes ``TxLatency + lead + d_min`` cycles after
``10 T_k``, where ``lead`` is the waveform's cycles before its first pulse and
``d_min`` the smallest delay of a pulsing channel. The builder gives this
*launch* ``g`` for each transmit profile in the wave table and, for the
transmits that no wave names, from the transmit profile of the stimulus
image's first list entry. The model takes the nearest frame::

    T_k = floor((u_j - z - g + 5) / 10)
    o_j = T_k - (RX_LOCK_INDEX - m)

where ``m`` is the AFE sample of the aligning marker, which the testbench
passes to the model with the register's value when it logs the lock. Every
reset starts a new ``z`` and a new alignment. A transmit before the first
alignment after a reset would be timed with ``o_j = T_k``, and the testbench
and the line check report it. The frame is rounded, so an error of up to four
cycles in ``z`` does not move the echoes, while a pulse that comes five or more
cycles late or early for its firing moves them by one sample, which the echo
timing figure of the line check shows. In the cases run so far the first pulse
comes ``TxLatency - 1`` cycles after ``10 T_k`` counted from ``z``, so
``tready`` rises one cycle after block cycle 0. The interface specification
does not say in which cycle it rises.

A case whose lists use plane or diverging waves, a ``t_w`` other than 0 or
transmit profiles with different launches gives the AFE model a wave table: one
``wave`` line per used transmit profile with its kind, angle, virtual source,
``t_w``, launch and the pulses that identify it. The echo of target ``i`` then reaches
element ``e`` at::

    focused:    a_i(e) + t_w
    plane:      t_w + k p_i . n + k |p_i - e|,              n = (sin alpha, cos alpha)
    diverging:  t_w + k (|p_i - v| - |v|) + k |p_i - e|

samples after ``T_k``, with ``t_w`` in samples. The receive delay of a beam
adds its ``t0`` for every kind, so a beam that a plane or diverging wave
serves is on its targets only with ``t0 = 0``. A receive profile that the list
pairs with such a wave therefore takes ``t0 = 0`` where the case gives
``"auto"``. The AFE model
takes the wave of each transmit from the pulses of that transmit itself. It
records the first pulse cycle of every channel within 20 cycles of the
transmit's first pulse and looks the pattern up in the table, whose entries
the builder computes from each profile's enables, delays and element map. The
20 cycles end before the lanes compute the first sample that the transmit owns,
and the model fails the run if a lane computed such a sample first. Because it
follows the pins, the choice holds across swaps, STOP and RUN, group cuts,
holdoffs and firings whose transmit was cut, which a count of firings along the
list would not. Two profiles with the same pattern must have the same wave, and
the builder refuses a case where they do not (a plane wave at 0 degrees and a
focused profile with zero delays pulse alike, for example). A transmit that
matches no profile keeps the focused arrival and the launch of the stimulus
image and is reported by the testbench. It fails the line check unless every
profile of the table is focused with ``t_w = 0``, where the table only gives
the launches. Focused profiles that pulse alike with different launches get
no table. Without a wave table nothing of this runs, and every
transmit is focused as before.

The model writes ``afe.txt`` in the run folder, with numbers in decimal and the
lane words in 4-digit hex.

.. list-table::
   :header-rows: 1

   * - record
     - contents
   * - ``BASE <cycle>``
     - the cycle of AFE sample 0
   * - ``FIRE <cycle> <sample>``
     - the first pulse cycle of a transmit and the first sample that it owns
   * - ``READY <cycle>``
     - the cycle ``z`` taken as block cycle 0, after each reset
   * - ``INDEX <index> <sample>``
     - ``RX_LOCK_INDEX`` and the AFE sample of the aligning marker, after each lock
   * - ``REF <cycle> <frame> <sample>``
     - the start frame ``T_k`` of the transmit whose first pulse was at that cycle and its AFE sample ``o_j``
   * - ``G <lane> <sample> <w0> ... <w7>``
     - a group whose last word left the lane (accepted, or sent by the overflow fault)
   * - ``WAVE <cycle> <ident>``
     - the wave of the transmit whose first pulse was at that cycle, as image index times 256 plus transmit profile, or -1 when no profile matches (only with a wave table)
   * - ``SKIP <lane> <sample>``
     - a group that the drop or stop fault does not send
   * - ``END``
     - the end of the simulation

The line checker takes the samples from the ``G`` records, with zero for a
group that was not sent, and checks the lines bit for bit against them. It
computes ``T_k`` and ``o_j`` of every transmit from the ``FIRE``, ``READY``,
``INDEX`` and ``WAVE`` records itself, fails the run where a ``REF`` record
differs, evaluates the echo formula with NumPy at those ``o_j``
(``szb_stimulus``) and compares every sent sample. Both generators evaluate the
same float64 expression, so their values differ by a few units in the last
place, far below one LSB, and the rounded samples can differ by one step only
where a value lies next to a rounding boundary. The bound is therefore 1 LSB,
any sent sample further away fails the check, and the checker prints the
largest difference. The float64 delay-and-sum of the RF figure uses the same
analytic echoes.

The pulser model drives each channel at +1 to +4 for code 01, at the negative
of that for code 10 and at 0 for clamp, in units of the HV rail that
``hv_sel_o`` selects (``hv_sel_o + 1``). It checks the pins on its own, cycle by
cycle, and every failure counts as a testbench error in the final verdict.

.. list-table::
   :header-rows: 1

   * - check
     - fails when
   * - code
     - a channel shows 11, in reset or out of it
   * - HV change
     - ``hv_sel_o`` takes a new value in a cycle in which a channel drives 01 or 10
   * - burst
     - a channel has more than ``burst_max`` pulse cycles in one transmit
   * - duty
     - a channel has more than ``duty_max`` pulse cycles in ``N B + 1`` consecutive cycles that end with one of them, ``B`` and ``N`` as in the duty bound

The pins do not show the firing announcements, so a transmit starts with the
first pulse cycle after at least 1,270 cycles with every channel at clamp.
The pulses of two firings are always at least 1,278 cycles apart (the setup
window less its first frame, plus ``TxLatency``), so a transmit never spans an
announcement and the burst check cannot fail a correct block. A firing whose
transmit pauses for 1,270 cycles or more (long delays) counts as two
transmits. Its burst is then checked in parts, and its echoes start again with
the second part. The duty check follows from the duty bound. The gate passes a
pulse in cycle ``u`` only if ``H(u) + on_c(u) + 1 <= duty_max``, and
``H(u) + on_c(u)`` counts at least the channel's pulses in the ``N B`` cycles
before ``u``. The pin check is looser than the gate's rule, but it does not
depend on where the blocks start, which the pins do not show. The transmit
cases still compare every output change with the transmit model
(``check_pulser``).

Both models have self-tests. ``make -C dv/unit/pulser test`` plays a legal
firing and each kind of violation into the pulser model and checks the count
of errors and the transmit cycle that it reports, and
``python3 -m pytest dv/model/test_afe_log.py`` checks the log reader, the
ownership of samples by transmits and that a sample 2 LSB away from the Python
generator fails the comparison.

Lanes and host memory
~~~~~~~~~~~~~~~~~~~~~

Each lane sends one group per AFE sample, eight words on consecutive cycles,
starting at ten cycles per sample after the first release of reset plus the
lane's skew and a jitter drawn per group. A lane holds a word while ``tready``
is low, and a late lane catches up at one word per cycle. Only the overflow
fault sends words regardless of ``tready``. The AFE sample of the aligning
marker in the ``LOCK`` record is the latest first marked group accepted on
any lane since the last reset.

The host-memory model pairs W beats with AW bursts in order and writes memory
only for bursts that get an OKAY response. It answers with SLVERR on an address
range, on the Nth descriptor write-back, descriptor fetch or data write burst,
and on every read of one image's table, which the host software sets when it
places that image. With ``hold_descriptor`` it holds WREADY low for
``hold_cycles`` after it accepts the AW of the Nth descriptor write-back, and
it reports when the held burst is written and when its B response is taken.
Once a DMA restart has taken effect, the host software gives it the address
range of the buffers of the earlier rings, and a data write into that range
fails the run. Each port has its own reset, queues and random draws
over the one store, and a reset of a block resets its port, which drops every
burst of that port in flight. A table fetch reads the image as
consecutive little-endian words and each list entry as word 0 followed by
word 1.

Checks without a model
~~~~~~~~~~~~~~~~~~~~~~

* AXI4: valid and payload held until ready, WLAST at the burst length, at
  most 16 beats of 16 bytes, INCR, ID 0, full strobes, no 4 KB crossing, at
  most eight write bursts outstanding, no valid in reset. ``RREADY`` must be
  high at most 17 cycles after the release of ``rst_ni`` (the reset
  synchronizer is taken as at most 16 cycles, as in the pulser check) and
  must stay high until the next reset.
* Ports in reset: no ``tready``, ``pready``, ``irq_o`` or pulser drive, and
  no pulser code 11 at any time. For a reset that the testbench asserts in
  mid-run, every ``tready``, ``pready``, AXI4 valid, ``BREADY``, ``RREADY``,
  ``irq_o``, pulser output and ``hv_sel_o`` is checked at both clock edges
  from the assertion on, and no pulser output or ``hv_sel_o`` may drive after
  the release until transmit is enabled again.
* With ``holdoff_check``, no interrupt event right after a release: the
  first accesses after every reset read ``IRQ_STATUS`` as 0, HOLDOFF stays
  clear until the probe changes, and ``irq_o`` stays low with only HOLDOFF
  enabled. After the last reset the probe ID changes once, and HOLDOFF must
  then be set in ``IRQ_STATUS`` and ``irq_o`` must rise.
* Registers after reset: ID, BUILD, STATUS, RING_DONE, LINES_PUBLISHED and
  DMA_STATUS, the refusals of RUN in holdoff, of unlisted addresses and of a
  window access beyond the image RAM, REFUSED_COUNT, and a strobed write.
* Transmit registers before the first transmit: TX_LIMITS, TX_DUTY_MAX,
  TX_WATCHDOG_TIMEOUT, TX_CTRL and TX_STATUS, and a clear key written to
  TX_CLEAR with no fault latched, which must leave TX_STATUS at zero.
* Every published descriptor: the buffer address given, bytes written equal
  to the sample count times the sample size rounded up to 16 and within the
  buffer's capacity, zero padding, zero reserved bits, and no firing and beam
  published twice.
* Every descriptor written back with bytes written 0, which is a buffer
  handed back: a buffer that the block holds, with a capacity below the bytes
  of the line that words 6 and 7 name, word 3 zero, nothing written into it,
  and a line that is neither published nor handed back again. The host gives
  the buffer again while the case still gives buffers of its capacity. After
  a hand-back the host waits until no descriptor transfer is open and
  requires LINE_DONE clear in IRQ_STATUS, unless a line taken since the last
  clear or a later write-back may have set it, and then clears the event.
* Counters: LINES_PUBLISHED and RING_DONE against the lines that the host
  took, DROP_SIZE against the buffers handed back, drops only where the case
  allows them, and with ``check_total`` the published and dropped lines
  against the firings counted by FIRING_COUNT.
* The ring at the end: ``RING_PROD`` equal to the descriptors given,
  ``RING_FETCH`` between ``RING_DONE`` and ``RING_PROD``, and every buffer
  given either taken back from a written-back descriptor or still with the
  block.
* A DMA restart: the host writes RESTART with ENABLE, waits until
  ``DMA_STATUS.RESTARTING`` reads 0, checks HALTED clear and ``RING_DONE`` at
  0, and then rebuilds the ring from slot 0 with new buffers.
* LANE_ERROR_COUNT at the end, zero without an injected lane fault and
  nonzero with one.
* ``irq_o`` against IRQ_STATUS and IRQ_ENABLE in quiet moments, and after
  clearing.
* With ``drain_reset``, DMA IDLE after the drain with no transfer left in host
  memory, and the register values again after the planned reset.

Case settings
~~~~~~~~~~~~~

The ``tb`` section of a case holds plusargs of the testbench.

.. list-table::
   :header-rows: 1

   * - plusarg
     - default
     - meaning
   * - ``load``
     - ``apb``
     - ``apb`` writes the banks through the windows, ``fetch`` commits with image and list fetch
   * - ``lines``
     - 4
     - lines to collect before STOP
   * - ``ring_log2``, ``buf_bytes``
     - 4, 4096
     - ring size and buffer capacity
   * - ``buf_bytes_after``
     - off
     - capacity of the buffers given from the second commit on, with the buffers of other capacities retired as they come back
   * - ``small_every``, ``small_bytes``
     - off, 64
     - make every that many buffers given a small one of ``small_bytes``
   * - ``hold_descriptor``, ``hold_cycles``, ``hold_restart``
     - off, 100, off
     - hold WREADY after the AW of the Nth descriptor write-back, and restart the DMA in the hold, rebuilding the ring once RESTARTING reads 0 (``wait``) or right after the restart write (``at_once``). With ``at_once`` the host takes a written-back descriptor only once ``RING_DONE`` has passed it, expects the halt on the stale slot and then restarts as with ``wait``
   * - ``seed``, ``random_init``
     - 1, 0
     - seed of every random stream, random initial state of the simulation
   * - ``max_cycles``
     - 2,000,000
     - cycle watchdog
   * - ``lane_skew``, ``lane_jitter``, ``afe_start``
     - 0
     - largest lane skew in cycles (at most 20), group jitter in cycles, delay of the first group
   * - ``fault``, ``fault_sample``, ``fault_lane``, ``fault_len``
     - ``none``
     - ``drop``, ``tlast``, ``tuser``, ``stop`` (all lanes, ``fault_len`` samples) or ``overflow`` at an AFE sample
   * - ``aw_ready_pct``, ``w_ready_pct``, ``ar_ready_pct``, ``b_valid_pct``, ``r_valid_pct``
     - 100
     - chance per cycle of the ready or valid of each channel
   * - ``b_latency_min``, ``b_latency_max``, ``r_latency_min``, ``r_latency_max``
     - 1
     - response latency in cycles
   * - ``stall_after_lines``, ``stall_start``, ``stall_length``
     - off
     - no AWREADY or WREADY for ``stall_length`` cycles
   * - ``error_low``, ``error_high``, ``error_descriptor``
     - off
     - SLVERR for an address range (hex), or for the Nth descriptor write-back
   * - ``error_descriptor_fetch``, ``error_data_write``
     - off
     - SLVERR for the Nth descriptor fetch, or for the Nth data write burst
   * - ``fetch_error_image``
     - off
     - SLVERR for every read of that image's table in host memory
   * - ``rx_status_watch``, ``rx_status_expect``
     - off
     - read ``RX_STATUS`` every that many cycles from 16 samples before the lane fault to 256 samples after it, and require a lane ``out_of_sync`` (with the receiver locked throughout) or the receiver ``unlocked``
   * - ``commit2_after_lines``, ``commit2_cycle``
     - off
     - commit the second image while running
   * - ``commit2_on_line_end``, ``line_end_delay``, ``line_bytes``
     - off
     - issue that commit when the last data beat of a line is written
   * - ``stop_after_lines``, ``restart_gap``
     - off, 100
     - STOP, wait for the lines, then RUN again after ``restart_gap`` cycles
   * - ``reset_after_lines``, ``reset_delay``, ``reset_length``
     - off, 0, 4
     - reset during a data burst, ``reset_length`` cycles long, then bring the block up again
   * - ``error_descriptor`` with ``halt_recover``, ``halt_image``
     - off
     - after the halt, fetch and commit another image, then restart the DMA
   * - ``drain_reset``
     - off
     - at the end, drain, check IDLE and reset
   * - ``check_total``, ``beams_per_firing``
     - off
     - check published and dropped lines against the firings
   * - ``expect_drops``, ``expect_overflow``, ``expect_code<i>``
     - off
     - drops allowed, overflow drops required, validator code of image ``i``
   * - ``safe_burst_max``, ``safe_duty_block_log2``, ``safe_duty_blocks``, ``safe_duty_max``, ``safe_hv_max``, ``safe_watchdog_timeout``
     - FFFF, A, 8, FFFFFF, 3, FFFFFF
     - fields of ``safe_limits_i`` (hex), held for the whole run
   * - ``tx_enable``, ``kick_period``
     - 1 from the case builder, off
     - set ``TX_CTRL.ENABLE`` before RUN, and write the kick key every ``kick_period`` cycles
   * - ``watchdog_after_lines``
     - off
     - after that many lines, kick once in a burst and stop kicking, then check the fault, the refused RUN and clear, and the clear after a kick
   * - ``sync_hv``, ``sync_offset``
     - off
     - write the second commit so that it passes ``sync_offset`` cycles after the HV rise of the first firing at level ``sync_hv`` that follows one at another level
   * - ``duty_restart``, ``force_length``
     - off, 0
     - with ``stop_after_lines``, after the RUN force bursts of ``force_length`` pulse cycles until DUTY trips, check the refused clear and RUN, the clear after the release and RUN again (see Forced transmit faults)
   * - ``probe_after_lines``, ``probe_delay``, ``probe_new``
     - off
     - after that many lines, change ``probe_id_i`` to ``probe_new`` (hex) ``probe_delay`` cycles into a burst, then check the holdoff and the refused RUN
   * - ``force_after_lines``, ``force_fault``, ``force_offset``, ``force_lead``
     - off, ``none``, 200, 20
     - after that many lines, force a ``burst``, ``hv`` or ``code`` fault at the safety unit's inputs (see Forced transmit faults)
   * - ``queue_reject``
     - off
     - at the second commit, commit image 1, queue image 2 behind it and check that a third ``COMMIT`` is refused
   * - ``reset_mode``
     - ``write``
     - ``ports`` resets with a burst, a table fetch, line writes and an APB read in flight (see Reset under traffic)
   * - ``commit_watch``
     - 1
     - follow every commit written while running at ``STATUS`` (see Commit timing)
   * - ``force_clear_early``
     - off
     - with a forced BURST fault, clear it as soon as the force is released (see Forced transmit faults)
   * - ``holdoff_check``
     - off
     - check ``IRQ_STATUS`` and ``irq_o`` after every reset with ``probe_id_i`` held, then change it to ``probe_new`` after the reset of ``drain_reset`` (``irq_enable`` must be HOLDOFF alone)
   * - ``irq_enable``
     - COMMIT_DONE, COMMIT_FAIL, LINE_DONE and DMA_HALT
     - value written to ``IRQ_ENABLE`` after each reset
   * - ``rx_ctrl``
     - not written
     - value written to ``RX_CTRL`` after each reset (hex)
   * - ``probe_id``
     - from image 0
     - ``probe_id_i`` at the start (hex)
   * - ``ring_base``, ``buf_base``
     - 80_0000_1000, 80_1000_0000
     - host addresses of the descriptor ring and of the first buffer (hex)
   * - ``host_lag``
     - 0
     - cycles that the host software waits after taking each line
   * - ``dump_after``
     - 100,000
     - cycles without a new line, while running, after which the testbench prints its state once
   * - ``apb_trace``, ``apb_monitor``, ``apb_idle``
     - off
     - print every APB access, print the bus in every selected cycle, leave the bus idle for a cycle between accesses

Testbench cases
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - what it exercises
   * - ``tb_host_backpressure``
     - random ready and valid on every AXI4 channel, response latency up to 80 cycles, lane skew and jitter, every firing's lines accounted for
   * - ``tb_write_stall``
     - no AWREADY or WREADY for 60,000 cycles, lines dropped whole and counted as overflow
   * - ``tb_reset_traffic``
     - reset in the cycle after a data beat, an APB access in the first cycle after reset, a second session
   * - ``tb_random_init``
     - random initial state of every variable, banks loaded through the APB windows
   * - ``tb_commit_line_end``
     - a commit written when the last beat of a line reaches host memory
   * - ``tb_min_pri_swap``
     - minimum PRI with slow host responses across a bank swap, every header checked against its data
   * - ``tb_descriptor_error``
     - an error response on a descriptor write-back, then a fetch-and-commit while halted and a restart
   * - ``tb_descriptor_fetch_error``
     - the same with an error response on the third descriptor fetch
   * - ``tb_restart_held_writeback``
     - a ring of 8, WREADY held for 120 cycles after the AW of the write-back of slot 4, a restart in the hold, and the ring rebuilt once RESTARTING reads 0, which it must read 1 while the beats wait: the held write-back lands in the old ring, and every later line goes into a buffer of the new ring
   * - ``tb_restart_held_at_once``
     - the same restart with the ring rebuilt and ``RING_PROD`` written right after the restart write, so that the held write-back lands in slot 4 of the new ring: no line goes into a buffer of the old ring, the DMA halts with DONE_FETCHED and ``RING_FETCH`` at 4, and a restart that waits for RESTARTING brings the lines back
   * - ``tb_data_write_error``
     - an error response on the fifth data write burst, its line dropped whole and counted as DROP_BRESP
   * - ``tb_drain_reset``
     - STOP, drain and DMA IDLE with nothing outstanding in host memory, then a planned reset
   * - ``tb_reset_ports``
     - reset with a transmit burst, a table fetch, line writes and an APB read in flight, every port checked in reset, an APB write and read in the first cycle after it, a second session
   * - ``holdoff_reset``, ``holdoff_reset_full``
     - probe ID 0x69 on ``probe_id_i`` from before the first reset, ``IRQ_STATUS`` read in the first accesses after each reset and ``irq_o`` watched with only HOLDOFF enabled, then one probe change after the last reset that must set HOLDOFF and raise ``irq_o``. The reduced case has three resets (the first, one under traffic and a planned one), and the full case has two
   * - ``fetch_prefetch_full``
     - full build, a ring of 64 descriptors, all given, reads answered after 4 cycles with no stall, four beams per firing at start 0 with counts of 3 to 8 samples at the validator's shortest PRIs (176 to 181 frames), and a commit with a fetch of the 12,544-word image and its list after 16 lines. All 96 lines must be published with no drop, bit-exact, and the swap is checked by the commit timing check
   * - ``fetch_prefetch_jitter_full``
     - the same with the commit after 21 lines, B responses after 1 to 8 cycles, lane skew and jitter, drawn from seed 3

Two-chip testbench
~~~~~~~~~~~~~~~~~~

``szb_tb_casc_top`` plays a root and a leaf of the same build as a board
would wire them (see Two-chip cascade). The leaf's ``casc_out`` reaches the
root's ``casc_in`` through one link model and the root's ``casc_out`` reaches
the leaf through another, and both chips see the same ``sync_i``. Each chip
has its own AFE model, which sends the echoes of its own elements at their
places in the whole array, its own pulser model, pulser trace and APB driver.
Both chips share one host-memory model, the root on port 0 and the leaf on
port 1, and each chip places its tables, ring and buffers in its own range
(the leaf's 0x4000_0000 above the root's). The root's range holds the
descriptor ring. Both chips load their first bank through the APB windows,
and every later commit fetches its tables from the chip's own range.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``szb_tb_casc_top.sv``
     - clock, the resets of either chip, sync edges, the scenario, the lockstep check of the pulsers, ``casc.txt``
   * - ``szb_tb_casc_chip.sv``
     - one block with its models, and the host software of one chip: role, lock, load, commit, ring and line log
   * - ``szb_tb_casc_link.sv``
     - one direction of the link: latency, jitter, a stall of ``tready``, a lost or broken frame, a cut, a rewritten announcement tag, noise

To build it and run a two-chip case, run::

    make -C dv/tb TB=casc BUILD=reduced
    python3 dv/tests/run_casc_case.py dv/tests/cases/casc_linear32.json

``make test`` builds it when the list holds a two-chip case, and the runner
writes ``casc.txt`` and one folder per chip (``root`` and ``leaf``, each with
the inputs, ``lines.txt``, ``afe.txt`` and ``commits.txt`` of that chip) to
``build/tb_runs/<case>``, with ``pulser.txt`` in each chip's folder.

A two-chip case describes the whole array of twice the build's channels in
its ``model`` section, as a single-chip case describes its probe, and gives
every ``t0``. ``dv/model/casc_case.py`` splits it into the two chips' cases.
The root takes the lower half of the elements (``root_first``), and each chip's
image holds the positions of its own elements. Each profile gets the leaf
latency that keeps both halves inside the ring bounds and a root latency
larger by ``cascade.lead`` frames (10 by default), unless the case gives
``leaf_latency`` or ``root_latency``. Both lists take the root's PRIs, so the
leaf's entries equal the announced ones. Settings under ``tb`` go to both
chips, those under ``root_tb`` and ``leaf_tb`` to one, and those under
``link`` to the link models (``link_up_<name>`` for the leaf-to-root direction
alone, ``link_down_<name>`` for the other).

The host software resets both chips, sets the roles, gives one sync edge that
restarts both time bases, waits for lock on both and logs it, loads and
commits the first image on both chips with the same tag, checks that RUN on
the leaf gets PSLVERR, waits until the root's ``CASC_STATUS`` shows the leaf
synced, healthy, start-ready and active with the root's own tag, and writes
RUN to the root. Every sync edge that restarts the time bases also restarts
the AFE models' block cycle 0 at the edge plus ``SyncLatency``. At the end it
stops the root and logs the counters of both chips and their cascade
registers.

.. list-table::
   :header-rows: 1

   * - plusarg
     - meaning
   * - ``link_latency``, ``link_jitter``
     - delay of each word in cycles, and a random addition of up to ``jitter``, at most 64 together (8 and 0 by default)
   * - ``link_up_stall_length``
     - cycles of ``tready`` low in a ``stall`` of the fault plan
   * - ``link_noise``
     - random words on the receiver's input while the link carries none
   * - ``fault_after_lines``, ``fault_plan``, ``fault_delay``
     - after that many lines, one link fault per firing, ``fault_delay`` cycles (3,000) after its transmit starts: ``lose`` (a whole leaf frame), ``break`` (word 1 of a leaf frame), ``stall``, ``cut`` (every later leaf word) or ``retag`` (the tag of the next announcement)
   * - ``commit2_after_lines``, ``commit2_order``, ``commit2_gap``
     - commit image 1 on both chips while running, ``leaf_first`` or ``root_first``, the second ``commit2_gap`` cycles after the first
   * - ``reject_after_lines``
     - commit image 1 on the leaf, which is rejected, with image 2 queued behind it, and image 2 on the root
   * - ``reset_after_lines``, ``reset_chip``, ``lines_after_reset``, ``recommit_image``
     - reset one chip alone, access it in the first cycle after the release, wait for the root to stop, require PSLVERR on RUN before the sync edge after a leaf reset, clear both chips' causes, sync, commit the image on both and run again
   * - ``sync_period``
     - a sync edge on the time base every that many frames while running
   * - ``misplaced_after_lines``
     - one sync edge five frames off the time base
   * - ``role_write_after_lines``
     - a ``CASC_CTRL`` write on both chips while running, which must get PSLVERR
   * - ``stop_after_lines``, ``lines_after_restart``
     - STOP the root, require PSLVERR on RUN while the leaf is not start-ready, wait for it and RUN again
   * - ``probe_after_lines``, ``probe_delay``, ``probe_new``, ``resume_image``
     - change ``probe_id_i`` of both chips ``probe_delay`` cycles into a burst, require the holdoff on both and RUN refused, commit the new probe's image on both, require the holdoff released and RUN with no other commit
   * - ``expect_stop``
     - wait for the root to stop on its own instead of writing STOP
   * - ``lockstep_skips``
     - transmits that the root may start alone (firings that the leaf refuses)
   * - ``single``, ``sync_noise``
     - leave both chips in SINGLE role, and drive ``sync_i`` at random

``dv/model/check_casc.py`` checks a run. Every root line must equal the
cascade model bit for bit (the sum of both chips' exact tree sums of the
samples that each AFE model sent, one saturation, the gain), carry CASCADED,
and carry the leaf's RX_ERROR and DELAY_RANGE. Where the case allows misses, a
line with CASCADE_ERROR is split sample by sample into samples equal to the
whole sum and samples equal to the root's sum alone, and must then match the
model with those samples missed. ``CASC_MISS_COUNT`` must be at least the
number of missed samples, and the case's ``cascade`` policy says whether
misses are forbidden, allowed or required, which causes each chip must hold at
the end or at an event, whether the leaf must have dropped frames, and whether
the last firing must be whole. Both pulser models must report every transmit
start in the same cycle. The RF error is measured against the float64
delay-and-sum over both chips' elements, and the delay error over both chips'
delay generators. The commit timing check of the root takes the pass as the
later of both chips' passes, with the leaf's plus 84 cycles for its status
word to reach the root. A SINGLE-role case is checked as a block without the
cascade, with ``check_lines`` and ``check_commit`` on the root.

``dv/model/check_casc_pulser.py`` compares each chip's ``pulser.txt`` with the
transmit model of ``check_pulser``, in every two-chip case (the root alone in a
SINGLE-role case). The firings of both chips come from the root's lines,
because the leaf publishes none. Each time base, from a RELEASE record of the
chip's ``commits.txt`` to the next, is checked as its own run. The leaf takes
the root's accepted RUN writes as its own, and a firing that the root played
alone (up to ``lockstep_skips``) is not expected on the leaf. A probe change
holds HOLDOFF until the next RUN that the root accepts, because the commits
that release it complete before that RUN and no firing starts in between.
Where the case requires the delay target, ``dv/model/casc_delay.py`` gives
each chip's worst delay error of its own delay generator model against float64
geometry, and the fewest elements active at the last depth.

``python3 -m pytest dv/model/test_casc_model.py dv/model/test_casc_checks.py``
(``casc_model_selftest``) compares two 16-element halves with one 32-element
model of the same geometry, checks a missed sample, the one saturation after
the sum and the leaf's flags, and runs the checker on runs that the model
writes, with a wrong sample, the root's sum alone, a missing CASCADED flag and
missed samples, each of which must fail or be counted, and the lockstep check.

.. list-table::
   :header-rows: 1

   * - case
     - what it exercises
   * - ``casc_linear32``
     - a 32-element linear array, every element active at depth, three point targets at f_s/4, link latency 30 to 60 cycles, the 48 dB target and the delay target on both chips
   * - ``casc_beams_iq_compound``
     - two beams at full rate in RF and IQ and a compound group of two firings, link jitter of 40 cycles, no dropped line
   * - ``casc_commit_running``
     - a commit on both chips while running, the leaf's first, swapped at the first boundary after the root holds both passes
   * - ``casc_commit_reject_queued``
     - a rejected leaf commit with a second queued behind it, then the second on the root
   * - ``casc_duty_restart``
     - transmits of 1,000 pulse cycles per firing, duty blocks of 4,096 cycles with 15 in the window and a duty limit of 37,000 (the list's duty walk is 25,000 and its check across a swap 28,000 plus the live estimate), the leaf's commit one PRI before the root's, no fault, then STOP and a RUN refused until the leaf is start-ready
   * - ``casc_probe_change``
     - a probe change 100 cycles into a burst on both chips, TX_ABORTED, the new probe's image committed on both, RUN with no other commit
   * - ``casc_reset_root``
     - the root reset alone mid-run with a PRI after which the leaf finishes its last firing before the role writes, LINK_LOSS on the leaf, both roles written again with no LEAF_DROP on the root, both recommitted after a sync edge, a second session
   * - ``casc_reset_leaf``
     - the leaf reset alone mid-run, LINK_LOSS on the root, RUN refused until the sync edge, a second session
   * - ``casc_announce_tag``
     - an announcement with a tag that the leaf does not hold, ANNOUNCE_TAG on the leaf, PEER_UNHEALTHY and a stop on the root
   * - ``casc_sync_periodic``
     - sync edges every 64 frames while running with no error, and ``CASC_CTRL`` writes refused while running
   * - ``casc_sync_misplaced``
     - a sync edge off the time base, SYNC_ERROR and a stop of the root
   * - ``casc_link_faults``
     - a lost leaf frame, a stall of 60 cycles and a broken frame mid-line, each line flagged and counted, dropped frames on the leaf, LEAF_DROP, the last firing whole
   * - ``casc_link_loss``
     - the leaf's link cut mid-line, LINK_LOSS and a stop of the root
   * - ``casc_single_noise``
     - both chips SINGLE with random words on both links and random sync edges, the root's lines bit-exact as without the cascade

No case yet covers a leaf fault cleared before RUN.

``make test-casc-full`` runs ``casc_full256`` outside CI, because it needs the
full two-chip testbench build. Two full blocks play a 256-element linear array
at a pitch of 150 um with four beams per firing and two firings, eight point
targets at f_s/4, half of them deeper than the depth from which every element
of both chips is active (depth sample 2,176 of 512 to 3,071). The case passed
in one call of ``make test-casc-full`` that also built the testbench, on a
shared machine:

.. list-table::
   :header-rows: 1

   * - figure
     - result
     - target
   * - RF error against the float64 delay-and-sum over 256 elements
     - 52.9 dB below signal over 8 lines, 51.8 dB for the worst line
     - 48 dB
   * - lines bit-exact against the cascade model
     - 8 of 8
     - every line
   * - worst delay error, root and leaf
     - 0.0063 and 0.0063 samples
     - 1/16 sample
   * - pulser outputs against the transmit model, root and leaf
     - 7 of 7 and 7 of 7 output changes
     - every change
   * - simulation
     - 158,948 cycles in 142 s
     -
   * - build of the full two-chip testbench (``make -C dv/tb TB=casc BUILD=full``)
     - 404 s of wall time
     -
   * - whole call, build, run and checks
     - 565 s of wall time, 14.2 min of user CPU time
     -

Line log
~~~~~~~~

The testbench writes ``lines.txt`` in the run folder. Numbers are decimal,
except the descriptor words and the data, which are 8-digit hex.

.. list-table::
   :header-rows: 1

   * - record
     - contents
   * - ``LOCK <index> <afe_sample>``
     - RX_LOCK_INDEX after lock and the AFE sample of the aligning marker
   * - ``COMMIT <tag> <code> <bank>``
     - a posted commit result and the active bank after it
   * - ``LINE <number> <w0> ... <w7>``
     - a published descriptor
   * - ``DATA <words>``
     - the buffer, bytes written divided by four words
   * - ``HANDBACK <number> <w0> ... <w7>``
     - a descriptor written back with bytes written 0, a buffer handed back for a line that it could not hold
   * - ``COUNTERS nobuf= overflow= bresp= halted= size= published= compound= cmp_sat= firing= sticky= unseen=``
     - the drop counters, LINES_PUBLISHED, DROP_COMPOUND, CMP_SAT_COUNT, FIRING_COUNT and STICKY at the end, and the lines whose write-back the host could not see because it landed in a slot already given again (only with ``hold_restart=at_once``)
   * - ``END``
     - the end of a complete run

After a reset the log continues with a new ``LOCK`` record, the new commits
and descriptor numbers from 0. After a DMA restart the descriptor numbers also
start again from 0. The counters cover the time since the last reset.

Pulser trace
~~~~~~~~~~~~

The testbench also writes ``pulser.txt``, a record of every change of
``pulser_o`` and ``hv_sel_o`` and of every register write. Cycles count the
rising edges of the clock from the start of the simulation. An output
registered at an edge and a write that completes at that edge carry the same
cycle.

.. list-table::
   :header-rows: 1

   * - record
     - contents
   * - ``RESET <cycle> <level>``
     - a change of ``rst_ni``
   * - ``PROBE <cycle> <id>``
     - the value of ``probe_id_i`` at the start and at each change
   * - ``P <cycle> <hv_sel> <pulser>``
     - ``hv_sel_o`` and ``pulser_o`` in hex after a change, channel 0 in bits 1:0
   * - ``W <cycle> <address> <data> <pslverr>``
     - a completed register write below the bank windows, in hex, and its response
   * - ``PENDING <cycle> <pending>``
     - the first poll after a timed commit that shows the swap pending (1) or the commit finished (0)
   * - ``FORCE <cycle> <hv> <codes>``
     - the requests that the testbench forces from this cycle on, in hex as in ``P``, ``-`` for a request left to the transmit path
   * - ``RELEASE <cycle>``
     - the end of every force
   * - ``END <cycle>``
     - the end of a complete run

A transmit case describes its profiles and its expectations in the ``model``
section.

.. list-table::
   :header-rows: 1

   * - key
     - meaning
   * - ``tx_profiles`` of an image
     - a count of default profiles, or a list of profiles with ``delays`` (a list per element, or ``offset`` and ``step``), ``enable``, ``segments`` (``[duration, level]`` pairs, or a ``pattern`` and its ``repeat``) and ``hv``
   * - ``transmit.faults``
     - the cause of every fault that the model must see, in order
   * - ``transmit.min_pulse_changes``
     - the fewest output changes with a pulse that the trace must hold
   * - ``transmit.burst_at_probe_change``
     - an output must be driving when the probe changes
   * - ``transmit.pass_before_hv``
     - the timed commit must pass in the setup window of a firing at this HV level
   * - ``transmit.restarts``
     - take each firing's entry from its line index (see below)
   * - ``transmit_flags``
     - let ``check_lines`` pass lines with TX_FAULT or TX_ABORTED, which the pulser checker judges

To run a transmit case, from its inputs through the line check to the pulser
check, run::

    python3 dv/tests/run_tx_case.py dv/tests/cases/tx_playback.json

The pulser checker rebuilds the firings from the published lines, takes each
firing's transmit profile from its bank and computes every channel's requests
and the HV request. It then runs the safety gate of the model with the
register writes of the trace (``TX_CTRL``, ``TX_KICK``, ``TX_CLEAR`` and
``CTRL``) and compares every output change, cycle by cycle.

The specification counts cycles from the release of the internal reset but
does not give the length of the reset synchronizer. The checker therefore
takes the offset between the two cycle counts from the first driven output and
requires the block's cycle 0 to lie at most 16 cycles after the release of
``rst_ni``. Every other change is compared exactly at that offset. After a
probe change the checker takes the holdoff 1 to 4 cycles after the change,
whichever explains the trace, and prints the value. The gate follows the
holdoff by one cycle, so a trace that clamps later than the five cycles of the
specification matches no holdoff and fails.

For every fault of the model the checker prints the violating cycle, the
number of outputs driving just before it and the cycles until every output is
at clamp, and it fails above the limit of 4. It also checks the TX_FAULT and
TX_ABORTED flags of every line, that no firing starts after the one at which
the sequencer must stop, and the PSLVERR of every write whose response the
model decides. Without the model it checks that no output shows code 11 and
that no burst between two firing announcements exceeds ``burst_max``.

A write logged at cycle ``P`` ends its access phase in cycle ``P - 1``, which
is cycle ``E`` of the write timing rule in the specification's Watchdog
section. The checker therefore applies every write to ``TX_CTRL``, ``TX_KICK``,
``TX_CLEAR`` and ``CTRL`` from cycle ``P - 2``, so a kick gives a watchdog
count of 0 in cycle ``P - 2``, and WATCHDOG fails ``watchdog_timeout`` cycles
later. A fault or holdoff that comes
after the last sample of the current firing's line cannot reach that line's
header, so the checker does not require the flag in that case. A case that
sets ``restarts`` in its ``transmit`` section has a line index for every
entry, and the checker takes each firing's entry from its line header instead
of following the list's PRIs, which lets it follow a STOP and RUN. For every
accepted RUN that comes after the sequencer stopped, the checker takes the
stop boundary ``S`` from the last firing's PRI and requires the first boundary
after the RUN to lie between frame ``S + ceil(W / 10)`` and the latest frame
that the RUN rule allows (Firing timeline in the specification), and a case
that sets ``runs_after_stop`` fails unless that many RUNs were checked.

The validator rejects any profile over the burst and HV limits, and
``safe_limits_i`` may not change out of reset, so the BURST, HV and CODE
causes cannot be reached from the ports. The testbench of ``szb_safe`` and
the ``tx_force_*`` cases, which force the transmit path's outputs (Forced
transmit faults), exercise them. From the ports, the watchdog trips the gate.
A RUN that follows a STOP closely waits for the duty window, so a validated
list cannot trip DUTY, and ``tx_duty_restart`` reaches it with forced bursts.

Test plan
---------

``make test`` runs every test of ``dv/tests/tests.list``. The unit testbenches
are self-checking against models of their own, written from this
specification. The testbenches of ``cdly``, ``fdly``, ``sum``, ``rxin``,
``safe``, ``txbf``, ``valid``, ``dma``, ``cmp``, ``cfg`` and the pulser model
count their errors and give their verdict through
``dv/unit/szb_unit_check.svh``, which passes a run only when it checked
something and counted no error. The ``cfg`` testbenches have no count of their
own and give their verdict on the number of checks made. The testbenches of
``dgen`` and ``iqd`` stop through it on a fault that leaves nothing to check,
and their Python checkers give the verdict. The top-level cases are checked
against the reference model.
A test in ``dv/tests/known_failures.txt`` still runs, and its failure is
reported without failing the target.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``model_selftest``
     - ``test_model.py`` and ``test_afe_log.py``: CRC vectors, image layout, geometry, fixed-point fine delay, the coefficient page parser, the coarse-delay position with falling delays, the demodulator, the checker's own failure paths on RF and IQ lines and those of its STICKY and falling-delay checks, the AFE log reader
   * - ``pulser_model_unit``
     - the testbench's pulser model against a legal firing and each kind of violation
   * - ``dgen_unit``
     - delay accuracy at the DR-01 corners with a focused transmit, and with plane waves at 0, plus or minus 15 and 45 degrees and diverging waves at the virtual-source bound and far away, bit for bit against two fixed-point models; window weights at the aperture center, edge and beyond (DR-04), a sound speed change between firings, a one-element aperture at depth zero
   * - ``valid_unit``
     - one case per validation code, the phased 45-degree and linear edge profiles (DR-07), each ring bound one sample over, the PRI limit, the duty walk and the duty across a swap at the limit and one over in both swap modes, random lists near the duty bound, compound groups of 16 and 17, across the wrap and mixing receive profiles, line indices or beam counts, random group lists with one position changed, the accumulator depth, the compound shift at 4 and 5, the wave fields at their limits, the virtual-source bound exactly met and one micrometre over, plane, diverging and offset waves a quarter sample inside and one sample over each ring bound, random geometries and waves near the ring bounds, the transmit term pipeline against the fixed-point evaluation on 3,000 random pairs, the worst-case cycle count with and without compound groups (DR-19)
   * - ``cdly_unit``
     - ring distance 1,023 on active taps, the guard on active and inactive taps, priming, advances of two, steps back and jumps, falls by one, two and three or more samples per depth, falls below ``lo``, taps that fall while inactive and are good when active, reset in a line
   * - ``fdly_unit``
     - the committed coefficient table against its generator, then the interpolator and apodization arithmetic on every phase and on random windows
   * - ``sum_unit``
     - the adder tree, saturation at both ends, gain interpolation, tags and flags, reset in a line and in an overload
   * - ``casc_unit``
     - two ``szb_casc`` units in the ROOT and LEAF roles joined by a link model with the latency bound, jitter, stalls and lost and malformed frames (a wrong type, no ``tlast``, an early ``tlast``, a missing word), in both builds, against a reference of the frame rules and the FIFO in the testbench: matches and misses, a short lead, stale entries discarded, another bank or firing refused, FIFO overflow, whole frames dropped by a backed-up sender, the frame window, link loss, reset in mid-traffic with a frame in the first cycle after it, and the SINGLE role before and after
   * - ``cfg_unit``
     - windows and strobes, the commit queue, pass and fail, swap at a boundary and while idle, list writes locked during validation (DR-09), a full-length list replaced, image and list fetch in one command, holdoff on a probe change, reset in a command, RUN with STOP and RUN while a STOP waits, a GROUP commit, compound saturation counts, the commit test with a swap that slips and the GROUP swap mode (swap held while a group is open, the 17th boundary), and the sequencer test (refused RUN, entry order and wrap, swap at a boundary, the duty wait of a RUN after a STOP, stops after a holdoff, a fault or a lost bank, compound positions, ``group_open`` and a cut at each cause), and the sequencer with the commit logic (a default swap that cuts a group, GROUP swaps that wait for the group's end, no skipped firing), and the cascade test ``tb_casc`` (role register, sync, tags and swaps, leaf announcements, the root's RUN rule and announcements, cascade stops, counters and reset)
   * - ``rxin_unit``
     - lane skew and jitter, a dropped group, misplaced ``tlast`` and ``tuser``, overflow, every lane stopped and restarted at another marker phase, DC removal in both modes, saturation counters, map and mask switching at the start frame
   * - ``dma_unit``
     - host back-pressure and stalls, queue overflow, no free buffer, small buffers, BRESP errors, descriptor errors with table fetch and restart (DR-10), drain and reset in traffic (DR-11), the group size in descriptor word 3, compound drops of several beams in one cycle
   * - ``iqd_unit``
     - RF bypass and IQ at every decimation against its own model, an impulse and a step, the NCO phase, saturation, latency and the error against float64
   * - ``cmp_unit``
     - the compounding rules against a reference in the testbench: random groups of 2 to 16 lines with singles between them, every shift, IQ and RF, saturation of both halves, cuts, lines that break the group order, the fixed latency of every sample, reset inside a line and between the lines of a group with a line in the first cycle after it, four beams of IQ at full line length and one sample per frame with 16 lines per group, from random initial state
   * - ``safe_unit``
     - random requests against its own model, each violation with every channel pulsing, clamp time, holdoff, clears, reset in a burst
   * - ``txbf_unit``
     - delays, maps, 64 segments, minimum durations, the largest delay, the HV request window, a firing announced in a burst with its HV request one cycle past the cut, reset in a burst
   * - ``top_*``
     - the top-level cases of the list, end to end from the AFE lanes to published lines, bit-exact against the model
   * - ``tx_model_selftest``
     - the transmit model's playback, HV window, burst, duty, HV, code and watchdog checks against hand-computed cycles, and the pulser checker's own failure paths
   * - ``top_tx_*``
     - the transmit cases, with every change of ``pulser_o`` and ``hv_sel_o`` compared with the model cycle by cycle
   * - ``random_cases_current``
     - the committed random cases against their generator and seeds
   * - ``top_random_*``
     - the seeded random cases, lines and pulser trace checked against the model
   * - ``compound_check_selftest``
     - the compound line, count and swap-mode checks on runs that the model writes, each with its failing variants
   * - ``handback_check_selftest``
     - the hand-back checks on a run that the model writes with three lines handed back, and its failing variants: a wrong count or word 3, a line both published and handed back, ``DROP_SIZE`` off by one, a line dropped for another cause and a line neither published nor handed back
   * - ``casc_model_selftest``
     - the cascade model against one model of the whole array, and the two-chip checks on runs that the model writes, each with its failing variants
   * - ``top_casc_*``
     - the two-chip cases of Two-chip testbench, end to end on both chips

The transmit cases run with ``run_tx_case.py``, which adds the pulser check
to the line check.

.. list-table::
   :header-rows: 1

   * - case
     - what it exercises
   * - ``tx_playback``
     - delays 0, 1 and 16,383, one segment and 64 segments with every level, enables, the element map across lanes, HV levels 1 to 3, and the profiles of the other bank after a swap
   * - ``tx_playback_full``
     - the full build, delays from 16,383 down, 64 segments on 96 enabled elements of 128, the element map across 16 lanes
   * - ``tx_watchdog_fault``
     - the watchdog running out 2,048 cycles after a kick written in a burst, every output at clamp, TX_FAULT on the firing's line and the sequencer stopped, RUN, the clear and wrong keys refused while the violation persists, the clear accepted after a kick
   * - ``tx_probe_abort``
     - a probe change 100 cycles into a burst, every output at clamp, TX_ABORTED on the firing's line, holdoff and the sequencer stopped, RUN refused
   * - ``tx_duty_restart``
     - STOP and RUN, then every code forced to 01 for 960 pulse cycles in each firing, under ``burst_max``, until DUTY trips in the sixth burst, the clear refused while the force holds, the clear accepted after the release, and RUN again after the duty window
   * - ``tx_duty_run_wait``
     - a list in which every seven bursts of 1,000 pulse cycles are followed by one long PRI, whose check across a swap equals ``duty_max``, stopped after a dense run of bursts and run again at once, with no fault and the first boundary at the first frame start one duty window (131,072 cycles) after the stop boundary
   * - ``tx_duty_limit``
     - a list whose duty walk equals ``duty_max`` exactly, played for more than four duty windows with no fault, and the same list with one more dense entry rejected with DUTY (DR-03)
   * - ``tx_end_limit``
     - a transmit that ends in the last cycle before the next setup window accepted and played, and one cycle longer rejected with BAD_PRI (DR-08)
   * - ``tx_commit_before_doppler``
     - a commit timed to pass in the setup window of a Doppler firing near the duty limit, with no fault, no skipped firing and the swap one boundary later (DR-14)
   * - ``duty_across_swap``
     - two lists that pass alone, the second committed at the end of the first one's Doppler ensemble and rejected with DUTY by the check across a swap, with the first list firing on with no fault, no skipped firing and no line of the second (SR-2)
   * - ``duty_across_swap_pass``
     - the same commit written in the first list's B-mode firings, where the estimate is low, passed and swapped at the first boundary (SR-2)
   * - ``tx_force_burst``
     - every transmit code forced to 01 in the testbench for longer than ``burst_max``, clamp, BURST, interrupt, clear refused while forced and with a wrong key, clear accepted after the release
   * - ``tx_force_hv``
     - the HV level forced to ``hv_max`` and then one above it while every code is forced to 01, the same checks with HV
   * - ``tx_force_code``
     - every code forced to 01 and then channel 0 to 11, the same checks with CODE
   * - ``tx_force_clear_early``
     - the BURST fault of ``tx_force_burst`` cleared before the next boundary, with the sequencer still stopped at that boundary

The testbench writes the commit of ``tx_commit_before_doppler`` early by the
validation time of its first commit, which it measures, and logs a
``PENDING`` record when it sees the swap pending, at most one poll (about ten
cycles) after the pass. The checker requires that cycle to fall in the setup
window of a Doppler firing and prints the model's duty estimate there.

In ``duty_across_swap`` the first list plays six B-mode firings (burst 200)
and four Doppler firings (burst 1,000, PRI 768), and the second list the same
firings in the opposite order. With ``burst_max`` 1,000, ``duty_max`` 12,500
and a window of 20,480 cycles, the second list's duty walk gives 8,000 and
its check across a swap 11,000 with no estimate, so it passes alone and fails
on any estimate above 1,500. The commit is timed to finish about 2,000 cycles
into the last Doppler firing, where the model's estimate is 2,000 to 3,000.
``duty_across_swap_pass`` times the same commit to finish in the fourth B-mode
firing of the next lap, where the estimate is 600 to 800. The testbench writes
one commit while running, so the two sides are two cases. The pulser check
takes the model's estimate at every cycle from the COMMIT write to the read
that showed the result, because the validator samples it somewhere in
between. It fails unless the model gives the same code at the lowest and the
highest estimate, and that code is both the case's and the one seen.

Forced transmit faults
~~~~~~~~~~~~~~~~~~~~~~

The validator keeps every profile within the limits, so the ``tx_force_*``
cases reach BURST, HV and CODE by forcing the nets ``tx_code`` and ``tx_hv``
of ``szb_top`` (the transmit beamformer's outputs into the safety unit) from
the testbench. The product has no switch for it. Only the reduced testbench
contains the force, because Verilator reads a net that is forced anywhere
through a slower path in every cycle, so a case that forces must use the
reduced build, and the full testbench fails it. The case's profile enables no
channel and requests HV level 1, so the firing's HV rise marks its start, and
the force begins ``force_offset`` cycles later, far from the next announcement,
so every burst count is 0. From cycle ``F`` every code is forced to 01. The
violation comes in cycle ``F + burst_max`` for BURST, and ``force_lead`` cycles
after ``F`` for HV (level ``hv_max + 1``, after four cycles at ``hv_max``
before the pulses) and CODE (channel 0 at 11). The testbench prints::

    clamp: cause=<cause> violation=<cycle> clamp=<cycle> latency=<cycles> limit=4 first_drive=<cycles> pulse_cycles=<count>

where the latency counts from the cycle whose request violates to the first
cycle with every output at clamp, and it fails above 4. It also requires
``burst_max`` or ``force_lead`` pulse cycles before the clamp, no drive after
it, the cause bit alone with FAULT and VIOLATION in ``TX_STATUS``,
``STATUS.TX_FAULT``, ``IRQ_STATUS.TX_FAULT`` and ``irq_o``, the clear key and a
wrong key refused while the force holds, RUN refused, then after the release
VIOLATION clear, a wrong key refused, the clear accepted, ``TX_STATUS`` zero
and ``irq_o`` low. ``pulser.txt`` carries the forces, so the pulser checker
replaces the transmit path's requests with them and compares every output
change, the fault cycle and every write response with the model. In all three
cases every output is at clamp in the violating cycle itself (a latency of 0
cycles) and ``irq_o`` rises 2 cycles later.

DUTY needs more pulse cycles in the duty window than one firing may drive, so
``tx_duty_restart`` (``duty_restart``) forces every code to 01 for
``force_length`` cycles from ``force_offset`` cycles after the HV rise of each
firing, after the RUN that follows its STOP. Each burst ends before the next
announcement and stays under ``burst_max``. The testbench repeats the burst in
every firing until ``irq_o`` rises and then holds the force, so the duty
estimate stays at the limit. With blocks of 2,048 cycles, 12 blocks of history
and ``duty_max`` 5,120 (the list's check across a swap gives 4,920), DUTY
trips 320 cycles into the sixth burst, with every output at clamp in that
cycle, as ``top_tx_duty_restart`` of ``make test`` shows. The first forced
block is then still in the history, so the violation persists for several
blocks. While it persists, the testbench checks the cause bit alone with FAULT
and VIOLATION, ``TX_DUTY_USED`` at or above ``duty_max`` (it reads 5,120), and
a refused clear and RUN. After the release it requires VIOLATION clear, waits for the sequencer
to stop, clears the fault and the interrupt, and writes RUN again. The pulser
checker compares every output change, the fault cycle and every write response
with the model, allows the firings after the accepted RUN, and checks the
first boundary after both RUNs against the RUN rule.

The clear comes after the sequencer has stopped. ``tx_force_clear_early``
(``force_clear_early``) clears the BURST fault as soon as the force is
released, before the next boundary, and still expects the sequencer to stop
at that boundary.

Reset under traffic
~~~~~~~~~~~~~~~~~~~

With ``reset_mode`` set to ``ports``, the testbench waits for a firing, writes a
commit with image and list fetch and waits until a pulser output drives while
host memory holds both reads and writes in flight. It then starts an APB read
of ``STATUS`` and asserts ``rst_ni`` in its access phase. The lanes keep
offering words throughout. The read must end with an error and no
completion. From the assertion on, the checks of Ports in reset run at both
edges. In the first cycle after the release the testbench writes
``IRQ_ENABLE`` and reads it back, then reads ``ID``, and it prints how many
lanes offer a word at the release and after how many cycles ``tready`` rises.
The second session loads its bank by fetch again, so its first AXI4 transfers
follow the reset, and every line is checked against the model.

Commit timing
~~~~~~~~~~~~~

The commit target is measured in every top-level case that writes a commit
while the sequencer runs. From the ``COMMIT`` write on, the testbench reads
``STATUS`` in a loop, one read every nine cycles or so, and writes
``commits.txt``.

.. list-table::
   :header-rows: 1

   * - record
     - contents
   * - ``ISSUE <tag> <cycle>``
     - a ``COMMIT`` write while running
   * - ``PENDING <tag> <low> <high>``
     - the first read with SWAP_PENDING set or the bank swapped, so the pass came after the start of the read at ``low`` and at or before the end of the read at ``high``
   * - ``SWAP <tag> <low> <high> <bank>``
     - the first read with ACTIVE_BANK toggled, in the same form, and the new bank
   * - ``RESULT <tag> <code> <cycle> <bank>``
     - the posted result and the active bank
   * - ``RELEASE <cycle>``
     - a release of ``rst_ni``
   * - ``END <cycle>``
     - the end of a complete run

After the line check, ``run_case.py`` runs ``check_commit``, which takes the
firings from the line check's reconstruction. Where a write stall drops the
lines of the first firings after a swap, the reconstruction infers those
firings from the list, and the list cannot tell which of them swapped. The
first new-bank firing is then the inferred one whose boundary lies in the SWAP
window, or the first published one when none does. For each passed commit,
with ``f`` the first firing from the new bank:

* the boundary of ``f``, ``10 (T_f - 128)`` cycles after the release of reset
  plus 0 to 16 cycles for the reset synchronizer, must lie in the SWAP window;
* ``T_f - T_(f-1)`` must equal the list PRI of firing ``f - 1``, and a larger gap
  counts as skipped firings;
* the pass must come at or after the boundary of firing ``f - 1``, ten times
  that PRI before the swap, so that the swap comes at the first boundary after
  the pass and within one PRI of it. When the windows cannot decide this, the
  check fails;
* lines of one firing with different bank tags, and lines from ``f`` on with
  the old bank, count as mixed-bank lines. The line check compares every line
  with the model of the bank in its header.

It prints one line per commit::

    commit: case=<case> tag=<tag> pass_to_swap=<cycles> first_boundary=<yes|no|unknown> pri=<cycles> mixed_lines=<count> skipped=<count> swap_firing=<firing> resolution=<cycles>

and fails the case unless ``first_boundary`` is yes and both counts are 0.
``pass_to_swap`` runs from the end of the read that showed the pass to the end
of the read that showed the swap, and ``resolution`` is the width of the two
windows together. A rejected commit prints its code and must not swap. The
pass is seen as SWAP_PENDING, which follows the validator's own pass by a few
cycles that the specification does not give, so a pass within those cycles
before a boundary is not told apart from one at the boundary.

The ``top_*`` cases of ``make test`` measured these figures on the reduced
build, in the 16 cases that commit while running. Every commit swapped at the
first boundary after its pass, with no mixed-bank line and no skipped firing.

.. list-table::
   :header-rows: 1

   * - case
     - pass to swap (cycles)
     - PRI (cycles)
     - share of the PRI
   * - ``commit_reject_queued``
     - 10,201
     - 10,240
     - 99.6 %
   * - ``random_backpressure_5501``
     - 70,207
     - 74,490
     - 94.3 %
   * - ``tx_commit_before_doppler``
     - 7,055
     - 7,680
     - 91.9 %
   * - ``random_linear_1101``
     - 45,164
     - 53,490
     - 84.4 %
   * - ``tb_min_pri_swap``
     - 5,844
     - 6,940
     - 84.2 %
   * - ``tx_playback``
     - 16,564
     - 20,480
     - 80.9 %
   * - ``commit_line_end``
     - 6,872
     - 10,240
     - 67.1 %
   * - ``speed_change``
     - 6,815
     - 10,240
     - 66.6 %
   * - ``iq_rf_swap``
     - 6,803
     - 10,240
     - 66.4 %
   * - ``random_swap_6607``
     - 21,176
     - 41,260
     - 51.3 %
   * - ``duty_across_swap_pass``
     - 1,865
     - 5,120
     - 36.4 %
   * - ``random_phased_iq_2203``
     - 5,733
     - 15,810
     - 36.3 %
   * - ``commit_line_end_long_pri``
     - 6,873
     - 20,480
     - 33.6 %
   * - ``tb_commit_line_end``
     - 1,837
     - 7,680
     - 23.9 %
   * - ``tb_descriptor_error``
     - 751
     - 7,680
     - 9.8 %
   * - ``random_stall_4409``
     - 317
     - 13,980
     - 2.3 %

The worst case is ``commit_reject_queued``, whose queued command passes about
40 cycles after a boundary and so waits almost a whole PRI. The rejected
commits of ``commit_reject_queued`` (BAD_SPEED), ``ring_limit`` and
``one_element_min_latency`` (RING_RANGE), ``tx_duty_limit`` (DUTY) and
``tx_end_limit`` (BAD_PRI) and ``duty_across_swap`` (DUTY across a swap)
left the active bank in place.

Compounding cases
~~~~~~~~~~~~~~~~~

The compounding cases (``cmp_*``) play lists with compound groups and check
every published line against the model. The checker rebuilds the firings from
the list as for any case, infers the first and middle firings of a group,
which publish nothing, from the PRIs, and extends the firings after the last
published line up to ``FIRING_COUNT``. A line is expected only for a single
entry, with ``K = 1``, and for the last entry of a whole group, with the
group size in descriptor word 3, the tag of the last firing, the OR of the
flags of the group's lines and CMP_SAT when a half was clipped. Its data are
the model's compound of the group's lines, bit for bit. A line published for
a first or middle entry, or for the last entry of a cut group, fails the
check.

A group is cut at the boundary of a firing that does not continue it: a
single or first entry, a swap, a RUN after a stop or a gap in the firing
numbers. The case ends with STOP, which cuts a group still open. Each cut
counts once per beam in ``DROP_COMPOUND``. The testbench reads
``DROP_COMPOUND`` after every line with ``drop_watch``, and the checker
requires it to hold at least every cut up to that line's firing, so a count
that comes later than its boundary fails. At the end ``DROP_COMPOUND`` and
``CMP_SAT_COUNT`` must equal the model's counts. The RF figure of a compound
line is taken against the sum of the float64 delay-and-sums of its firings,
each with its own transmit wave, divided by ``2^S``.

The testbench options of these cases are in the table below.

.. list-table::
   :header-rows: 1

   * - option
     - effect
   * - ``commit_repeat``, ``commit_every``
     - writes images 1 to ``commit_repeat`` while running, the first after ``commit2_after_lines`` lines and each next one ``commit_every`` lines later, once the previous one has ended
   * - ``drop_watch``
     - reads ``DROP_COMPOUND`` after every line and logs a ``DROPS`` record
   * - ``resume_image``
     - after a forced fault or a probe change, waits for the stop, commits that image if it is not negative, enables transmit and writes RUN again

The commit check takes the swap mode of each commit from its image's ``group`` key, which sets the GROUP bit of its ``COMMIT`` write. With GROUP clear
the swap must come at the first boundary after the pass, as for any case, and
the check prints whether a group was open there and was cut. With GROUP set
no group may be open at the swap boundary, and every boundary between the
pass and the swap must have had a group open, at most 15 of them. A case can
require a cut or a wait, so that it cannot pass without exercising its
corner. ``compound_check_selftest`` runs both checkers on runs that the model
writes itself, with a swap, a stop and RUN, clipped compounds and singles
after a cut, and on the same runs with a wrong sample, group size, published
middle line, late count and final count, each of which must fail.

.. list-table::
   :header-rows: 1

   * - case
     - build
     - what it exercises
   * - ``cmp_plane_linear_full``
     - full
     - five plane waves from -8 to 8 degrees on the 128-element linear array, four beams, one receive profile per line position (RF at line 0, IQ at line 1) and one transmit profile per angle (DR-16), RF error against the compounded float64 delay-and-sum
   * - ``cmp_diverging_phased_full``
     - full
     - three virtual sources 15 mm behind a 64-element phased array, two steered beams with ``t0 = 0``, IQ at decimation 4 over 13,312 samples, one point target on the axis of each beam and two off both
   * - ``cmp_diverging_phased_rf_full``
     - full
     - the same array and virtual sources in RF at f_s/4, four beams steered from -40 to 30 degrees with ``t0 = 0``, two point targets on the axis of each beam, RF error against the compounded float64 delay-and-sum
   * - ``cmp_k16_iq_full``
     - full
     - ``K = 16`` plane waves, IQ at decimation 1, 16,383 samples and four beams, no dropped line; in ``dv/tests/long.list``, run by ``make test-long`` outside CI because it simulates 2,735,609 cycles of the full build
   * - ``cmp_interleave``
     - reduced
     - groups of 3 and 4 between B-mode lines and a four-firing Doppler IQ ensemble, one group clipped with ``S = 0`` (CMP_SAT and ``CMP_SAT_COUNT``)
   * - ``cmp_commit_cut``
     - reduced
     - a commit with GROUP clear passing mid-group, the group cut and counted at the first boundary (DR-17)
   * - ``cmp_commit_group``
     - reduced
     - the same commit with GROUP set, the swap at the first boundary with no group open (DR-17)
   * - ``cmp_commit_repeat``
     - reduced
     - three GROUP commits while running, with no group cut and every compound line published
   * - ``cmp_swap_to_singles``
     - reduced
     - a swap from a compound list to a list of singles, the cut counted by the first line after the swap (DR-20)
   * - ``cmp_stop_run``
     - reduced
     - STOP in mid-group and RUN, the cut group counted once and the next group whole (DR-18); a host lag of 6,000 cycles per line puts the STOP after the next group's first boundary
   * - ``cmp_fault_run``
     - reduced
     - a forced BURST fault in mid-group, clear and RUN (DR-18)
   * - ``cmp_probe_run``
     - reduced
     - a probe change in a burst in mid-group, a commit for the new probe and RUN (DR-18)
   * - ``cmp_host_stall``
     - reduced
     - AXI4 writes stalled for 400,000 cycles from the middle of a group, with lines of 2,048 samples, compound lines dropped whole and counted
   * - ``cmp_reset_mid_group``
     - reduced
     - reset 15,000 cycles after the first data write of a compound line, which by the list's PRIs falls in the next group's first firing, an access in the first cycle after it, and a second session with whole groups
   * - ``cmp_plane_max_latency``
     - reduced
     - plane waves at ``L = 1,021``, the largest latency that the validator accepts for the pairs, bit-exact with no DELAY_RANGE, then ``L = 1,022`` rejected with RING_RANGE
   * - ``falling_delay_plane``
     - reduced
     - delays that fall before their element enters the aperture: a group of plane waves at plus and minus 15 degrees with beams steered to plus and minus 45 degrees from origins 12 mm behind the array, and a diverging wave from a virtual source at (32, -12) mm with beams steered to 45 degrees from the array, bit-exact with no DELAY_RANGE on a line or in ``STICKY`` (``falling_delay`` check)

The figures below come from the design of commit 860dc0c, run with
``python3 dv/run_tests.py --jobs 3`` and the case names (``cmp_reset_mid_group``
on its own, with the reset moved into the next group). Every line matched the
model bit for bit, and every commit figure, cut and count below is the one
the model gives. The wall times are those of the three-job run on a shared
machine. Every unit but ``szb_cmp``, ``szb_fdly`` and ``szb_safe`` has changed
since, and the figures were not taken again, although every case runs in
``make test``.

.. list-table::
   :header-rows: 1

   * - case
     - result
     - what the run showed
     - wall time
   * - ``cmp_interleave``
     - pass
     - 16 lines, ``CMP_SAT_COUNT`` 36, CMP_SAT on the clipped group's lines
     - 13 s
   * - ``cmp_commit_cut``
     - pass
     - swap at the first boundary (firing 6), group cut, ``DROP_COMPOUND`` 2 by the first line after it, no mixed-bank line, no skipped firing
     - 20 s
   * - ``cmp_commit_group``
     - pass
     - swap at firing 9 after waiting three boundaries with a group open, ``DROP_COMPOUND`` 0
     - 16 s
   * - ``cmp_commit_repeat``
     - pass
     - three GROUP swaps, 20 compound lines and no group cut while running
     - 32 s
   * - ``cmp_swap_to_singles``
     - pass
     - group cut at the swap (firing 6), ``DROP_COMPOUND`` 2 read after the first single line
     - 11 s
   * - ``cmp_stop_run``
     - pass
     - group cut by the STOP at firing 6 and counted once, next group whole, final STOP cut counted, ``DROP_COMPOUND`` 4
     - 18 s
   * - ``cmp_fault_run``
     - pass
     - group cut by the BURST fault at firing 6, next group whole, ``DROP_COMPOUND`` 2
     - 18 s
   * - ``cmp_probe_run``
     - pass
     - group cut by the holdoff at firing 6, new probe's list from entry 0, ``DROP_COMPOUND`` 2
     - 18 s
   * - ``cmp_host_stall``
     - pass
     - 10 lines published and 6 dropped and counted
     - 53 s
   * - ``cmp_reset_mid_group``
     - pass
     - 2 lines before the reset, 6 after it, ``DROP_COMPOUND`` 0 after the reset
     - 16 s
   * - ``cmp_plane_max_latency``
     - pass
     - ring distance 1,023 on an active tap, no DELAY_RANGE, ``L = 1,022`` rejected with RING_RANGE
     - 19 s

``falling_delay_plane`` was run on its own, 5 s of wall time with the
testbench built. On the design whose coarse delay follows a falling delay,
all 8 lines matched the model bit for bit, with no DELAY_RANGE on a line or in
``STICKY``. The model counts 36 taps that fall before they enter the aperture
(11 for each plane wave, 14 for the diverging wave), each reached by an echo
after its entry, and 3,714 active taps that would not be good if ``q`` could
not fall. With a window that never moves back the same case fails, with
DELAY_RANGE on every line and in ``STICKY`` and 40 and 41 samples that differ
on the two lines of each diverging firing. A plane wave needs the beam
origins behind the array, because with origins on a flat array the delay at
an element's aperture entry is at least its delay at depth 0 for any
F-number of 1.0 or more, so a window that never moves back leaves no active tap behind
there, in the analysis and in every such profile tried with the model. The origins
are 12 mm behind, where the delays still meet the 1/16-sample target (0.038
samples worst), while at 3 mm behind the 16-sample chord of an element that
the beam passes closely misses by up to 2.5 samples.

The RF figures of the reduced cases are printed but not required, because a
16-element aperture cannot reach 48 dB. The full-build cases are in the test
list but were not run here (see the known issues).

Cascade cases
~~~~~~~~~~~~~

The two-chip cases (``top_casc_*``) run on the two-chip testbench and are
checked by ``check_casc`` (see Two-chip testbench). Every case also checks the
rules that hold in every run: each root line bit-exact against the cascade
model with CASCADED set, both chips' transmits starting in the same cycle, the
causes that each chip may hold and the commit timing of the root. The table
gives the requirement of the cascade that each test covers.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requirement
     - covered by
   * - the root's line equals one 256-channel tree, 48 dB and the delay target
       over both chips
     - ``top_casc_linear32``; ``casc_model_selftest`` (two halves against one
       model of the whole array)
   * - every beam at full rate in RF and IQ, and compound groups, with no
       dropped sample
     - ``top_casc_beams_iq_compound``
   * - a leaf sum is added only to the root's sample of the same firing, bank,
       beam and depth
     - ``casc_align`` of ``make formal``; ``casc_unit`` (other bank, other
       firing, stale entries, a short lead)
   * - link frames, the FIFO, lost and malformed frames, sender drops and the
       miss count
     - ``casc_unit``; ``top_casc_link_faults`` (a lost frame, a stall and a
       broken frame, LEAF_DROP and dropped frames on the leaf)
   * - link loss stops the root after the line
     - ``top_casc_link_loss``; ``casc_unit``
   * - commits paired by tag, the swap at the first boundary after the root
       holds both passes (DR-22)
     - ``top_casc_commit_running``; ``top_casc_commit_reject_queued``;
       ``cfg_unit`` (``tb_casc``); ``bank_swap/prove_leaf`` and
       ``bank_swap/prove_root`` of ``make formal``
   * - announcements checked on the leaf: deadline, entry and tag
     - ``top_casc_announce_tag`` (tag); ``cfg_unit`` (``tb_casc``, all three)
   * - duty across a swap on a leaf and START_READY before RUN (DR-21)
     - ``top_casc_duty_restart``; ``cfg_unit`` (``tb_casc``, START_READY)
   * - holdoff on both chips and RUN after the new probe's commits (DR-23)
     - ``top_casc_probe_change``
   * - sync restart, SYNCED, periodic and misplaced sync edges, the frame
       window (DR-24)
     - ``top_casc_sync_periodic``; ``top_casc_sync_misplaced``;
       ``cfg_unit`` (``tb_casc``, sync); ``casc_unit`` (frame window)
   * - reset of one chip alone, and an access in the first cycle after it
     - ``top_casc_reset_root``; ``top_casc_reset_leaf``; ``casc_unit``
       (reset in mid-traffic); ``cfg_unit`` (``tb_casc``, counters and reset)
   * - ``CASC_CTRL`` refused while running
     - ``top_casc_sync_periodic``; ``cfg_unit`` (``tb_casc``, role register)
   * - SINGLE role ignores the link and ``sync_i``
     - ``top_casc_single_noise``; ``casc_unit`` (single role)

``top_casc_duty_limit`` is listed in ``dv/tests/known_failures.txt``, so it
does not cover its row. The leaf's duty check at every boundary is tested at
the unit level (``cfg_unit``, ``tb_leaf_duty``), and the leaf fault cleared
before RUN by ``top_casc_leaf_fault``. A ``CASC_CTRL`` write on a leaf between
two announced firings has no test.

Proofs of the bank and line properties
--------------------------------------

Three files of ``dv/formal`` prove that a bank swaps only at a firing boundary
after a validator pass (``bank_swap``), that no line carries two bank tags
(``line_bank``) and that every line is written whole or counted as dropped
(``line_whole``). The last two include ``szb_cmp``, so they cover compound
lines and cut groups. A fourth file, ``casc_align``, extends the second
property to the leaf sums that a cascade root adds. ``make formal`` runs them
with the other proofs, and you run one file with ``python3 scripts/formal.py
line_whole``. Each harness
instantiates the units unchanged in a small configuration built from
``szb_cfg_t``, drives their other ports from free inputs, and states each
property as a clocked assertion of one expression. The concurrent form of each
property sits at the end of the unit and runs under Verilator in the unit and
top-level tests.

.. list-table:: Results of ``make formal JOBS=2`` on two cores
   :header-rows: 1

   * - task
     - method and depth
     - result
     - wall time
     - CPU time
   * - ``bank_swap/prove``
     - abc pdr, unbounded
     - PASS
     - 3.8 s
     - 3.7 s
   * - ``bank_swap/cover``
     - cover, 30 cycles
     - PASS
     - 7.8 s
     - 7.7 s
   * - ``bank_swap/prove_leaf``
     - k-induction, unbounded, depth 20
     - PASS
     - 4.8 s
     - 4.7 s
   * - ``bank_swap/cover_leaf``
     - cover, 40 cycles
     - PASS
     - 9.4 s
     - 9.3 s
   * - ``bank_swap/prove_root``
     - abc pdr, unbounded
     - PASS
     - 5.4 s
     - 5.2 s
   * - ``line_bank/chain``
     - k-induction, unbounded, depth 14
     - PASS
     - 37.0 s
     - 35.6 s
   * - ``line_bank/chain_cover``
     - cover, cycles 190 to 199
     - PASS
     - 81.3 s
     - 81.2 s
   * - ``line_bank/cmp``
     - abc pdr, unbounded
     - PASS
     - 9.8 s
     - 9.5 s
   * - ``line_bank/cmp_cover``
     - cover, 30 cycles
     - PASS
     - 6.2 s
     - 6.2 s
   * - ``line_bank/dma``
     - bounded, 20 cycles
     - PASS
     - 29.6 s
     - 29.6 s
   * - ``line_bank/dma_cover``
     - cover, 20 cycles
     - PASS
     - 16.2 s
     - 16.0 s
   * - ``line_whole/cmp``
     - abc pdr, unbounded
     - PASS
     - 6.2 s
     - 6.0 s
   * - ``line_whole/cmp_cover``
     - cover, 30 cycles
     - PASS
     - 9.6 s
     - 9.5 s
   * - ``line_whole/bmc``
     - bounded, 21 cycles
     - PASS
     - 73.5 s
     - 72.8 s
   * - ``line_whole/cover``
     - cover, 21 cycles
     - PASS
     - 107.9 s
     - 107.2 s

The wall times come from ``make formal JOBS=2`` in the run of ``.ci/run`` on
a clean clone of e1fae91, pinned to two cores with ``taskset`` while another
run of ``.ci/run`` used the other six cores of the machine. All 22 tasks took
324 s (593 s CPU). The CPU times are those that ``scripts/formal.py`` reports
for the task. ``prove_leaf`` runs by k-induction with the auxiliary invariants
below, with the validator's swap bound of the leaf's duty check free.

Bank swap
~~~~~~~~~

``szb_bank_swap_formal`` connects ``szb_cfg_commit`` to ``szb_seq`` as
``szb_cfg`` and ``szb_top`` do, with a 16-entry list. The commit requests and
their fields, the probe identifier, RUN and STOP, the transmit fault, the
loader's busy flag, the list entries, the table fetch handshake and data, the
list length read from the image and the validator's done and result code are
free. The safety limits are free but held out of reset. The assumptions follow
the interfaces:

* a commit is pushed only while the queue has room;
* the list read answers two cycles after its request;
* a table fetch gives beats and done only after its acknowledge, its error only
  with done, and a beat holds until taken;
* the validator answers once per start, a cycle or more after it.

The assertions say that ``active_bank`` changes only in the cycle after a
boundary of the sequencer that acknowledged the swap, or while the sequencer
is idle in both cycles, and only after a validator pass that came after the
last validator start. abc pdr proves them without a bound. The concurrent forms
are ``a_swap_after_pass`` and ``a_swap_request_after_pass`` in
``szb_cfg_commit`` and ``a_swap_at_boundary`` in ``szb_seq``. The same proof
holds two compounding properties. A command with the GROUP bit never swaps
while the sequencer shows a group open (``a_group_swap_closed``, also in
``szb_cfg_commit``), and ``group_cut`` comes only with ``group_open`` and a
boundary (``a_cut_with_group``, in ``szb_seq`` with ``boundary_o``). The cover
task also reaches a cut. The harness does not check that a swap comes within
two (or 17) boundaries of the validator's duty sample, nor the contents that
the swap makes active. The ``dv/unit/cfg`` tests
and the top-level commit cases cover them.

The tasks ``prove`` and ``cover`` hold the role at SINGLE. The leaf tasks
(``prove_leaf`` and ``cover_leaf``) hold it at LEAF and make the leaf's inputs
free as well: the role write (only while the sequencer is idle), sync, the
announcements from the link (at least 31 cycles apart, the shortest gap of two
link frames with an announcement), the root's RUNNING and the leaf status of
the other chip. They add property 1 on a leaf: the bank swaps at a boundary
only after an announcement of the pending tag, or while the leaf is idle and
the root's status showed RUNNING clear in the cycle of the decision. The tag is
watched through a free input held constant from reset, so the check holds for
every tag. An announcement answers at the next boundary, except one that
arrives while the leaf checks another, which waits for the boundary after it,
so the watch survives a boundary that comes less than eight cycles after the
announcement. k-induction with yices proves this and every assertion of the
SINGLE tasks that applies to a leaf without a bound, at depth 20, together
with eight auxiliary invariants of the harness, each an assertion of one
expression:

* ``a_leaf_never_armed``: a leaf never arms on its own;
* ``a_leaf_read_answered``: a list read of the check is in flight exactly
  while the sequencer waits for it;
* ``a_leaf_play_announced``: an announcement of the watched tag that the leaf
  checks or swaps on has set the watch;
* ``a_leaf_held_announced``: so has a held announcement of the watched tag,
  and one that arrived during a check is no older than the check;
* ``a_leaf_pending_kept``: from the check of the pending tag to the boundary,
  the commit logic keeps that tag pending;
* ``a_valid_open``, ``a_exec_held`` and ``a_pass_kept``: the validator is
  answered only while the commit logic validates, a command is held in every
  state but idle, and a pass stays recorded from the validator's answer to the
  swap.

The harness repeats the codes of the sequencer's and the commit logic's
states, which it cannot name, so a changed code fails these invariants. The
depth of 20 lets the base case reach an announced swap (step 16 for the test
bug below), so such a fault gives a trace from reset. abc pdr needed 683.9 s
for the same task without the invariants, and runs that cut the frame
arithmetic, the quiet window and the entry check to free values, or left the
announcement spacing free, had not finished after 11 and 15 minutes. ``cover_leaf`` reaches an idle swap of
the leaf, an announced swap and a firing after it in steps 9, 19 and 15. The concurrent forms are ``a_leaf_swap_announced``,
``a_leaf_pending_held`` and ``a_leaf_loads_tag`` in ``szb_seq`` and
``a_leaf_swap_own`` in ``szb_cfg_commit``, which the cascade testbench of
``dv/unit/cfg`` runs.

``prove_root`` holds the role at ROOT with the leaf's status free and proves,
besides the assertions of the SINGLE tasks, that the bank swaps at a boundary
only when the leaf's status showed PENDING_VALID with the tag of the passed
command two cycles before the acknowledge, the cycle whose status the boundary
took with the swap request. The concurrent form is
``a_root_swap_equal_tags`` in ``szb_cfg_commit``.

Line bank
~~~~~~~~~

The path from the firing announcement to the descriptor is proved in three
parts joined by interface invariants. At the output of ``szb_iqd`` the first
sample of a line carries the bank of the last firing announcement, and every
later sample of the line carries the same bank. At the output of ``szb_cmp``
every sample of a line carries one bank, which for a compound line is the bank
of every firing of its group.

The ``chain`` task states the invariant on ``szb_sum`` and ``szb_iqd`` with two
beams and two slices. The firing announcement, the load bus, the partial sums
with their line records and flags, and the time base are free, and a line
chosen freely on a beam chosen freely is followed at the demodulator output.
The assumptions follow the receive chain:

* a partial comes at most once per frame and never while the profile loads;
* a line starts after the previous one ended, and a firing has one line;
* a firing is announced only when no line is in the summation or the
  demodulator, because a line is complete before the next boundary (Line
  output in the specification).

The multipliers and RAM reads are cut to free values, which only adds
behaviour, because no tag or control bit depends on them. k-induction proves
the invariant without a bound, at depth 14, together with three auxiliary
invariants of the harness, each an assertion of one expression:

* ``a_flight``: a sample in flight is the only one in the pipeline, reaches
  the summation output 6 cycles after its partial, the demodulator input
  after 7 and, in an RF line, the demodulator output after 8, and carries
  the line record that ``szb_sum`` holds. While a followed RF line is open,
  its beam is counted and a later sample of the line is still to come.
* ``a_bank``: ``szb_sum`` holds the bank of the last firing, and every sample
  and output carries it. So does every tag that ``szb_iqd`` keeps for an IQ
  line while the line can still give output, that is, while a sample of the
  line is to come, the filter flushes or an output is due in the filter
  pipeline.
* ``a_numbers``: every due output in the filter pipeline and every IQ output
  carries the first and last marks of its number in the line, which is
  counted back from the outputs issued. A followed IQ line that is open has
  given at least one and fewer than all of its outputs.

The depth of 14 lets the base case take a firing, its profile load and a
line's first sample to the demodulator output in cycle 12, so a fault on that
path gives a trace from reset. The cover task reaches an RF line of two
samples and the first and the last sample of an IQ line of two samples. An IQ
line's first output leaves the demodulator 172 cycles after its first partial,
15 frames of them while the filter history fills, so the last sample of a
two-sample IQ line cannot come before cycle 186. A cover run that started at
cycle 185 found no trace there and reached it in cycle 186. Each step without
a trace costs the solver minutes at that depth, so the cover task looks for
its covers in cycles 190 to 199 only (``skip 190``). The concurrent forms are
the bank checks at the end of ``szb_sum`` (every sample carries the bank of
the last firing) and of ``szb_iqd`` (every sample of a line carries the bank
of its first sample), and the check in ``szb_iqd`` that every due output
carries the marks of its number (``g_due_check``). They run in ``make -C
dv/unit/iqd test`` and the top-level IQ cases.

The ``cmp`` task states the second invariant on ``szb_cmp`` with two beams and
an accumulator of two entries (``szb_line_cmp_formal``). The samples with
every tag field and the cut are free. It assumes the first invariant in the
form that matters here, together with the sequencer's rule that a swap inside
a group cuts it: the bank of a beam's lines changes only where no group is
open. A reference of the compounding rules in the harness decides, per beam,
which lines are published and which firings form each compound line, and
delays that decision by the unit's latency. The assertions say that a sample
leaves the unit exactly when the reference publishes it, with the bank of its
line's last firing, and that every firing of a compound line has that bank.
abc pdr proves them without a bound. The cover task reaches the end of a compound
IQ line of bank 1 in step 19. The concurrent forms are ``a_group_bank`` and
``a_out_bank`` in ``szb_cmp_beam``.

The ``dma`` task uses the line output harness with ``LINE_BANK`` defined. It
assumes the invariant at the port of ``szb_dma`` and asserts that the
descriptor written back for the chosen line carries the bank of its first
sample. The bound is 20 cycles, which holds the first publication, and the
``dma_cover`` task reaches the descriptor of an IQ line of bank 1 within it. Its concurrent form is ``a_bank_kept`` in ``szb_dma_linebuf``.

Line output
~~~~~~~~~~~

The property is proved in two parts joined at the port between ``szb_cmp`` and
``szb_dma``, where a compound line is an ordinary line whose header carries
its group size.

The ``cmp`` task of ``line_whole`` uses the harness of the ``cmp`` task of
``line_bank`` without ``LINE_BANK``. Its assumptions are the frame spacing and
framing of each beam's lines, and a cut only between lines. The reference of
the compounding rules counts, per beam, the drops that the rules owe: a cut
group, a group cut by a single or first line, and a discarded middle or last
line, with the cut of a boundary applied before a line that starts in the same
cycle. The assertions say that:

* every sample of a published line, single or compound, leaves the unit after
  the fixed latency with its first and last marks, and no other sample leaves,
  so a line is published whole;
* ``drop_o`` never pulses without a drop owed, so no drop is counted twice;
* every owed drop has been counted within three cycles of its cause.

abc pdr proves them without a bound. The cover task reaches a cut group's
count in step 5, two counts owed at once (a cut and a discarded line in one
cycle) in step 13 and the end of a compound line of three firings in step 29. The
concurrent forms are ``a_fixed_latency``, ``a_pending_bound`` and the group
order assertions in ``szb_cmp_beam`` and the line accounting of the unit
test.

``szb_line_whole_formal`` instantiates ``szb_dma`` with one beam, a 2-beat
output buffer and no table fetch. It enables the writer and gives two
descriptors through the register bus. The samples with every header field,
AWREADY, WREADY, ARREADY, the B and R responses and the descriptor contents are
free. The assumptions follow AXI4 and the DMA's ports:

* a B response follows the address and the last beat of its burst, and an R
  beat follows its read;
* a valid response holds until taken, and every ID is 0;
* reads are descriptor reads of two beats, which an assertion checks;
* a line of a beam starts after the previous one ended.

The input rate is left free, which includes the one sample in ten cycles that
the specification allows. A monitor follows a freely chosen line from its first
sample at the port. It takes the line's record index and the burst tags from
the DMA's own signals, counts the samples at the port and the bursts and
responses at the AXI port, and asserts that:

* the line is queued for write-back only when it has ended, with every beat
  issued and every burst answered OKAY, and its descriptor address follows
  the last response;
* a drop comes only after every issued burst has its response, and no burst
  follows the decision;
* the descriptor gives the bytes written, the group size of the line's header
  in word 3, and the samples written, and sets DONE;
* the line is resolved by exactly one event, and it is resolved whenever the
  unit is idle;
* a drop names exactly one cause, and each drop counter and
  ``LINES_PUBLISHED`` hold exactly their events;
* ``DROP_COMPOUND`` holds exactly the compound drops of ``cmp_drop_i``, which
  is free, and each of them raises LINE_DROP in the next cycle;
* lines resolved never pass lines started, and equal them when the unit is
  idle.

The shortest path from reset to a published line takes 19 cycles: ENABLE and
RING_PROD are written, one descriptor is fetched, a one-beat line is written
and answered, and its descriptor is written back and answered. The bound of 21
cycles is the smallest at which the cover task reaches a drop of every cause.
It reaches a compound drop in step 2, DROP_NOBUF in 3, DROP_HALTED and
DROP_SIZE in 9, DROP_BRESP in 18, a published RF line, a published IQ line, a
published line of a 16-firing group and a failed write-back in 19, and
DROP_OVERFLOW in 20, when a line overflows its 2-beat queue. The output buffer
has 2 beats rather than 4 so that the overflow falls within the bound, and
with 4 beats it is reached only in step 28, where the bounded proof had not
passed step 26 after 7 minutes on the shared machine. The proof therefore covers every
interleaving of the first lines up to their publication or drop of any cause.
Longer lines, several beams, drain, halt and restart, and long write stalls lie
beyond the bound. A run with two beams did not reach 20 cycles in the time
budget. Steps count cycles from reset, which is step 0. They are left to ``make -C dv/unit/dma test``, whose
accounting assertions (``a_never_twice``, ``a_all_resolved``,
``a_publish_whole`` and ``a_event_exclusive``) are the concurrent forms.

Cascade alignment
~~~~~~~~~~~~~~~~~

On a root, property 2 extends to the leaf sums: the root adds a leaf sum only
when its firing number, bank, beam and depth index are those of the root's own
sample. ``casc_align`` proves it on ``szb_casc`` in the ROOT role joined to
the root's ``szb_sum``, as in ``szb_top``, with two beams and two slices
(``szb_casc_align_formal``). The link input, the partials with their line
records, the firing announcement, the load bus, the time base and the other
inputs of the link unit are free. The assumptions are those of the ``chain``
task for the partials, and one on the link. Both harnesses take the
configuration, the reset in the first cycle and the framing of the partials
and the load bus from one include, ``szb_formal_sum_env.svh``. The beam words
of a frame that follows the leaf frame format carry, in bits 22:0, the beam,
the four firing bits, the bank and the depth of the frame's sample word. No
decision of either unit reads a sum, so these marks only name each sum, and
the headers, types, ``tlast`` and the order of words stay free, malformed
frames included.

The assertions say that ``szb_sum`` keys its own sample, with the firing
number, bank and depth of the last announcement and partial and the beams of
its beam count, and that a matched sum comes back only ``CascMatchLatency``
cycles after such a key and only on a beam of that sample whose mark carries
the beam, the firing bits, the bank and the depth of that sample. The firing
number is compared in the four bits that the link carries. At this size a root
holds its partials for three cycles, so that the matched sums pass a register
before the saturation stage adds them. k-induction proves them without a bound, at depth
16, together with five auxiliary invariants of the harness:

* ``a_parse``: the receiver's word index and skip state are those of the frame
  format applied to the link, and it holds the frame's sample word;
* ``a_words``: the beam words of the frame so far and the frame handed to the
  FIFO carry the marks of their sample word;
* ``a_fifo``: the FIFO count is the distance from head to tail, and every held
  entry carries the marks of its own firing bits, bank and depth;
* ``a_hits``: an entry found in the compare cycle has the key of that cycle;
* ``a_firing``: ``szb_sum`` holds the firing number, bank, beam count and depth
  of the last announcement and partial.

The cover task reaches a match on each beam in step 10, a match behind
discarded stale entries in step 14 and a missed beam in step 7. The concurrent
forms are the match check at the end of ``szb_casc_align`` (the picked entry
has the key's firing bits, bank and depth and a valid beam) and
``a_casc_match_keyed`` in ``szb_top`` (a match comes only for a valid beam of
the key raised ``CascMatchLatency`` cycles before). They run in the two-chip
tests.

.. list-table:: Results of ``make formal JOBS=2``
   :header-rows: 1

   * - task
     - method and depth
     - result
     - wall time
   * - ``casc_align/prove``
     - k-induction, unbounded, depth 16
     - PASS
     - 27.8 s
   * - ``casc_align/cover``
     - cover, 40 cycles
     - PASS
     - 8.8 s

The wall times come from the same run of all 22 tasks of ``make formal``
described above.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each proof was shown to fail on deliberate test bugs, each a one-line change
applied to a copy of the repository and never to the product. The rows of the
cascade tasks are rows 101 to 103 of the mutant table, so ``make mutants``
repeats them.

.. list-table::
   :header-rows: 1

   * - file and line
     - old text
     - new text
     - task
     - result
   * - ``rtl/cfg/szb_cfg_commit.sv`` 320
     - ``if (valid_code_i == ValPass) begin``
     - ``if (valid_code_i != ValFetchError) begin``
     - ``bank_swap/prove``
     - fails, ``a_swap_after_pass`` in step 11
   * - ``rtl/seq/szb_seq.sv`` 480
     - ``assign swap_ack_o = (state_q == StSwap) && swap_req_q ...``
     - ``assign swap_ack_o = (state_q == StRead) && swap_req_q ...``
     - ``bank_swap/prove``
     - fails, ``a_swap_at_boundary`` in step 25
   * - ``rtl/cfg/szb_cfg_commit.sv`` 568
     - ``assign swap_ready = swap_pending && (leaf || !(exec_q.group && group_open_q));``
     - ``assign swap_ready = swap_pending;``
     - ``bank_swap/prove``
     - fails, ``a_group_swap_closed`` in step 24
   * - ``rtl/seq/szb_seq.sv`` 480
     - ``assign swap_ack_o = ... && !stopping && (!leaf || tag_pending_q);``
     - ``assign swap_ack_o = ... && !stopping;``
     - ``bank_swap/prove_leaf``
     - fails with a trace from reset (``make mutants``, row 101)
   * - ``rtl/cfg/szb_cfg_commit.sv`` 569
     - ``assign swap_req_o = swap_ready && (!root || peer_match_q) && leaf_covered;``
     - ``assign swap_req_o = swap_ready && leaf_covered;``
     - ``bank_swap/prove_root``
     - fails with a trace from reset (``make mutants``, row 103)
   * - ``rtl/casc/szb_casc_align.sv`` 92
     - ``same_firing = (behind == '0) && (entry_q[i].bank == key_i.bank);``
     - ``same_firing = (behind == '0);``
     - ``casc_align/prove``
     - fails with a trace from reset (``make mutants``, row 102)
   * - ``rtl/sum/szb_sum.sv`` 144
     - ``bank_q <= firing_i.bank;``
     - ``bank_q <= !firing_i.bank;``
     - ``line_bank/chain``
     - fails, ``a_bank`` in step 3
   * - ``rtl/sum/szb_sum.sv`` 292
     - ``beam_q[b].first <= line_first_q;``
     - ``beam_q[b].first <= line_last_q;``
     - ``line_bank/chain``
     - fails, ``a_flight`` in step 10
   * - ``rtl/iqd/szb_iqd.sv`` 269
     - ``if (in_iq && in_first) begin``
     - ``if (in_iq && in_last) begin``
     - ``line_bank/chain``
     - fails, ``a_bank`` in step 12
   * - ``rtl/iqd/szb_iqd.sv`` 152
     - ``assign step_index = (in_iq && in_first) ? '0 : index_q;``
     - ``assign step_index = (in_iq && in_first) ? '1 : index_q;``
     - ``line_bank/chain``
     - fails, ``a_numbers`` in step 12
   * - ``rtl/dma/szb_dma_linebuf.sv`` 647
     - ``rec_tag_q[desc_beam_i][head].bank,``
     - ``rec_tag_q[desc_beam_i][rec_index(tail_q[desc_beam_i] - 1'b1)].bank,``
     - ``line_bank/dma``
     - fails, ``a_desc_bank`` in step 16
   * - ``rtl/dma/szb_dma_linebuf.sv`` 260
     - ``end else if (rec_error_q[comp_beam][comp_rec]) begin``
     - ``end else if (1'b0) begin``
     - ``line_whole/bmc``
     - fails, ``a_queue_whole`` in step 18
   * - ``rtl/dma/szb_dma_linebuf.sv`` 639
     - ``desc_o[96+:32] = {27'b0, rec_tag_q[desc_beam_i][head].group_size};``
     - ``desc_o[96+:32] = '0;``
     - ``line_whole/bmc``
     - fails, ``a_desc_fields`` in step 16
   * - ``rtl/cmp/szb_cmp_beam.sv`` 103
     - ``assign open_now = open_q && !cut_q;``
     - ``assign open_now = open_q;``
     - ``line_whole/cmp``
     - fails, ``a_counted_once`` in step 6
   * - ``rtl/cmp/szb_cmp_beam.sv`` 103
     - ``assign open_now = open_q && !cut_q;``
     - ``assign open_now = open_q;``
     - ``line_bank/cmp``
     - fails, ``a_published_only`` and ``a_group_bank`` in step 19
   * - ``rtl/cmp/szb_cmp_beam.sv`` 340
     - ``if (round_q.first) begin``
     - ``if (round_q.last) begin``
     - ``line_bank/cmp``
     - fails, ``a_line_bank`` in step 9

Proofs of the safety and ring properties
----------------------------------------

Three more files of ``dv/formal`` prove that no pulser output is nonzero while
a fault is latched or transmit is held off (``pulser_clamp``), that a burst
never exceeds its limit (``burst_limit``) and that a coarse-delay read never
overtakes the write (``ring_read``). They follow the rules of the bank and line
proofs above. Each assumption in a harness names the rule of the specification
that it rests on.

``make formal`` runs ``scripts/formal.py`` on every file of ``dv/formal``,
``JOBS`` tasks at a time. Each task runs in its own folder under
``build/formal`` (``--build-root`` moves them), and the script prints the
result, method, depth and wall time of each. A failed, undecided or timed-out
proof, a cover statement that is not reached, or a missing tool fails the run.
A cover task shows that the harness reaches the case that its property is
about, so that no assumption can pass the proof by ruling that case out. It
keeps its witness files and leaves out the VCD traces, which take most of its
time. Some units carry simulation checks written as implications, which Yosys
cannot read. A harness reads such files between ``szb_formal_hide_begin.svh``
and ``szb_formal_hide_end.svh``, which elaborate them as for synthesis. Their
checks belong to the unit tests, not to the property.

.. list-table:: Results of ``make formal JOBS=2``
   :header-rows: 1

   * - task
     - method and depth
     - result
     - wall time
     - CPU time
   * - ``pulser_clamp/prove``
     - k-induction, unbounded, depth 14
     - PASS
     - 17.2 s
     - 16.7 s
   * - ``pulser_clamp/cover``
     - cover, 14 cycles
     - PASS
     - 12.2 s
     - 11.9 s
   * - ``burst_limit``
     - k-induction, unbounded, depth 8
     - PASS
     - 2.2 s
     - 2.0 s
   * - ``ring_read/prove``
     - k-induction, unbounded, depth 2
     - PASS
     - 39.5 s
     - 39.1 s
   * - ``ring_read/cover``
     - cover, 64 cycles
     - PASS
     - 81.3 s
     - 81.3 s

The wall times come from the same run of all 22 tasks of ``make formal``
described above.

Pulser clamp
~~~~~~~~~~~~

``szb_pulser_clamp_formal`` connects ``szb_txbf`` to ``szb_safe`` as
``szb_top`` does, at eight channels (one transmit group). The codes and the HV
request of txbf feed the safety gate, and the firing announcement restarts the
burst counts. The load bus, the firing announcement, the time base, the
limits, the holdoff, ENABLE, kick, clear and the reset after the first cycle
are free, so a holdoff or a fault can arrive in the middle of a burst. The
limits are held while out of reset (Top-level ports).

The assertions say that every pulser output is 00 and ``hv_sel_o`` is 0 in
each cycle in which the fault is latched, and in each cycle after one with the
holdoff set, which is the registered gate of the Safety gate section. The
proof is by k-induction at a depth of 14. The gate alone makes it inductive at
depth 1, and the depth of 14 lets the base case reach a transmit start, so a
broken gate fails with a trace from reset. The cover task reaches a holdoff
while a pulse is driven (step 11) and a latched fault while txbf still
requests a pulse (step 10). The concurrent forms are ``a_clamp_under_fault``
and ``a_clamp_under_holdoff`` in ``szb_safe`` and ``a_clamp_under_holdoff`` in
``szb_top``. The time from a violation to clamp, the fault causes and the
clear are left to ``safe_unit``, and the transmit timing to ``txbf_unit`` and
the top-level transmit cases.

Burst limit
~~~~~~~~~~~

``szb_burst_limit_formal`` holds ``szb_safe`` alone at four channels, because
every check is per channel or global. Every code (11 included), the HV
request, the firing start, the holdoff, ENABLE, kick, clear and the limits are
free. The limits port is static in the product (Top-level ports), so the
harness holds it while out of reset and lets it change only in reset. A limit
lowered below a burst in progress would break the property without any fault
in the unit.

``szb_safe`` counts the pulse cycles at ``pulser_o`` of each channel from the
first output decided after a firing start and asserts that the count never
exceeds ``burst_max`` (``a_burst_limit_formal``). A second assertion ties that
count to the burst counter of the gate (``a_burst_count_formal``), which makes
the limit inductive. The proof is by k-induction at a depth of 8, enough for
the base case to drive past a limit of a few cycles. The same task proves the
clamp assertions of ``szb_safe`` with free codes. The concurrent form is
``a_burst_limit`` in ``szb_safe``. The duty bound and the watchdog are left to
``safe_unit``.

Ring read
~~~~~~~~~

``szb_ring_read_formal`` holds ``szb_cdly`` with one element, the full
1,024-sample ring and four beams, which is one ``szb_cdly_elem`` with its four
taps and the read schedule of the unit. The array behind ``szb_ram_1p`` is cut:
the wrapper is read as a black box and its read data is free, because the
property is about read indices and the guard, not about the samples. The
sample values, the error bits, the delay, phase and weight of every tap, the
last flag, the announced ``T_k`` and the time at the release of reset are free.
A requested delay may therefore rise or fall by any amount from one depth to
the next. The assumptions are these:

* the time base counts slots 0 to 9 and frames without a gap (Internal
  interfaces, Time base);
* the ring is written in slot 0 of every frame at the frame's index (Internal
  interfaces, Receiver to coarse delay);
* records come after an announcement, priming in order after a frame without
  a record, depths in consecutive frames, with the newest index at the record's depth and ``N - T_k = L + m``
  at most 2 x 65,535 (Internal interfaces, Delay generator to coarse delay);
* a firing is announced only in a frame without a record, because a line ends
  before the setup window of the next firing (Firing timeline).

Every read of the ring is checked, the speculative ones and the reads before
a window included. The
element's assertion ``a_read_behind_write_expr`` says that each read is of a
sample already written and at most 1,023 samples older than the newest written
one, and a second assertion ties the RAM address to that index. The harness
asserts that every window presented with a nonzero weight has a ring distance
(the newest written index minus ``T_k + p - 3``) from 8 to 1,023, and that
every window outside that range gets weight 0 and its DELAY_RANGE flag exactly
when its record's weight is not 0. The tap states the guard as
``a_guard_outside_expr``, and the element asserts ``a_two_reads``, at most two
reads per tap and frame. The proof is by k-induction at a depth of 2. Helper
assertions at the end of the harness, proved with the rest, relate the
registers of the unit to the records and the time base, and make that depth
enough. The cover task reaches an active window at ring distance exactly 1,023
and a weighted window outside the ring with its flag, both in step 53 (four
priming frames and the first depth), and a read before a window at ring
distance exactly 1,023 in step 54. The concurrent forms are
``a_read_behind_write`` in ``szb_cdly_elem`` and ``a_guard_outside`` in
``szb_cdly_tap``. The samples in the windows and the position rule are left to
``cdly_unit`` and the top-level cases. The assertion bounds a read against
the newest written sample only, so a line within the first 1,024 frames after
reset can still read a ring entry not written since reset.

The deliberate test bugs of these proofs, each applied to a copy of the
repository and never to the product:

.. list-table::
   :header-rows: 1

   * - file and line
     - old text
     - new text
     - task
     - result
   * - ``rtl/safe/szb_safe.sv`` 122
     - ``assign open = ready_q && enable_i && !holdoff_i && !fault_q;``
     - ``assign open = ready_q && enable_i && !fault_q;``
     - ``pulser_clamp/prove``
     - fails in the base case, ``a_clamp_under_holdoff``
   * - ``rtl/safe/szb_safe.sv`` 114
     - ``assign burst_full = (burst_q[c] >= limits_i.burst_max);``
     - ``assign burst_full = (burst_q[c] > limits_i.burst_max);``
     - ``burst_limit``
     - fails in the base case, ``a_burst_limit_formal``
   * - ``rtl/cdly/szb_cdly.sv`` 107
     - ``RecSample: first_offset = addr_t'(WindowTaps - 1);``
     - ``RecSample: first_offset = addr_t'(WindowTaps);``
     - ``ring_read/prove``
     - undecided: the induction step fails on ``a_read_behind_write_expr``, which fails the run. A cover of the overtaking read, added to the copy, is reached in step 55 from reset.
   * - ``rtl/cdly/szb_cdly_tap.sv`` 129
     - ``assign back_second_o = follow_i && !gap[PosWidth-1] && distance_q <= dist_t'(MaxDistance - 3);``
     - ``assign back_second_o = follow_i && !gap[PosWidth-1] && distance_q <= dist_t'(MaxDistance - 2);``
     - ``ring_read/prove``
     - undecided: the induction step fails on ``a_read_behind_write_expr``, which fails the run. A cover of the overtaking read, added to the copy, was not reached within 11 steps in 12 minutes and was stopped. ``cdly_unit`` on the same copy fails on ``a_read_behind_write``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 43 deliberate test bugs, each a one-line
change that ``make mutants`` applies to a copy of the repository, never to the
product. 38 rows were drawn across the units with ``scripts/mutants.py draw``
(23 in control logic and 15 in data paths), and 5 were written for the proofs.
Each drawn row runs the test named beside it, and a row proved equivalent
repeats its proof instead. Of the drawn rows, 30 are killed, 6 are proved
equivalent (3 with eqy and 3 from reset) and 2 are waived with their reasons.
The 5 proof rows are killed by a trace from reset of their formal task. The
note beside the table (Mutants) gives the outcome of every row.

Coverage
--------

Coverage is measured on the runs of ``make test``, so CI runs the test list
once. ``make test COVERAGE=1`` first runs ``scripts/coverage.py --prepare``,
which puts a ``verilator`` of its own first on the path in
``build/coverage/bin``. That wrapper adds the coverage options to every
Verilator build of the tests and gives every run its own data file in
``build/coverage/data``, so the test list and the unit Makefiles run
unchanged. The reduced top-level testbench and the unit testbenches count
lines, branches and covergroups. The full top-level testbench counts
covergroups only, because its line instrumentation does not build in the time
of a CI run (a build had not finished after 48 minutes). The
full-build cases therefore add covergroup bins but no line or branch figures.
Testbench code counts no lines but keeps its covergroups. Toggles are counted
only with ``--toggle``. ``dv/run_tests.py`` writes the verdict of every test
to ``build/coverage/tests.txt``.

``make coverage COVERAGE_FROM=test`` then reports the data that
``make test COVERAGE=1`` left. It fails when a simulated test of the list was
not run, failed or left no data file, when a unit is below 90% of its lines
or branches without a reason, when a covergroup bin is neither hit nor
excluded with a reason, or when a line of a data file cannot be parsed. Tests
that build no RTL are not measured, and the report names them.

Without ``COVERAGE_FROM=test``, ``make coverage`` builds and runs the tests
itself in ``build/coverage`` and reports them in the same way. To run a
subset, name tests by part of their name, for example::

    make coverage COVERAGE_TESTS="safe_unit top_tx"

When ``COVERAGE_BIG_LOCK`` names a lock file, the build of the full top-level
testbench waits for it. The data of tests that were not selected is kept, so
runs of subsets add up. Remove ``build/coverage`` for a fresh start.

Lines and branches count once per source position, summed over every
instance, both builds and every test. A source line counts as covered when
every line point that spans it was hit. Branches are the arms of ``if``,
``case`` and ``?:`` that Verilator marks. The target is 90% of the lines and
of the branches of each unit. ``dv/tests/coverage_exclusions.txt`` holds every
exclusion with its reason, and the script reports a rule that matches
nothing:

.. list-table::
   :header-rows: 1

   * - excluded
     - reason
   * - code between ```ifndef SYNTHESIS`` and its ```endif``
     - assertions and their messages, which are not synthesized
   * - ``default: state_q <= ...`` of a state machine
     - recovery arm that only a corrupted state register reaches, because every state is named
   * - the arctangent table of ``szb_dgen_cordic.sv``, and ``if`` arms that return from a function (``szb_fifo.sv``, ``szb_dma_pool.sv``, ``szb_txbf_group.sv``, ``szb_valid_rx.sv``)
     - Verilator 5.052 does not count these points, so they read 0 although they run
   * - covergroup bins: the 16-bit descriptor count wrap, four crosses of ``cg_commit`` that cannot occur
     - each with its reason in the file

Covergroups
~~~~~~~~~~~

``dv/tb/szb_tb_cover.sv`` is bound into ``szb_tb_top``. It watches only the
ports of the block: the APB accesses that the host software makes, the AXI4
writes and the lanes. A register value counts only when the testbench reads it.
The firing timeline is rebuilt from the written-back descriptors (firing
number, start frame ``T_k``, bank and line index), with cycles counted from the
release of reset, so that the commits and ensembles are classified in its
``final`` block.

.. list-table::
   :header-rows: 1

   * - covergroup
     - bins
     - sampled from
   * - ``cg_commit``
     - position of the COMMIT write: before any firing (``idle``), in a firing before the next setup window (``before_window``), within 16 cycles after the last data beat of a published line (``line_end``), in a setup window (``setup_window``), after the start of the last firing (``after_last_firing``), crossed with the boundary of its swap: the first boundary after the write (``first``), a later one (``later``, the pass came after that boundary) or none
     - accepted ``COMMIT`` writes, descriptors
   * - ``cg_result``
     - the validator codes 0 to 15 of the Validation table
     - ``COMMIT_RESULT`` reads whose completed count changed
   * - ``cg_fault``
     - cause bits BURST, DUTY, HV, CODE, WATCHDOG
     - ``TX_STATUS`` reads with FAULT set, each cause once until a clear
   * - ``cg_clear``
     - ``TX_CLEAR`` accepted with a fault latched, refused while a violation persists, wrong key, key with no fault latched
     - ``TX_CLEAR`` writes, with the fault state of the latest ``TX_STATUS`` or ``STATUS`` read
   * - ``cg_format``
     - RF and IQ at decimation 1, 2, 4 and 8, crossed with one to four beams
     - every firing with a published line, its beam count taken from the highest beam published
   * - ``cg_drop``
     - ``DROP_NOBUF``, ``DROP_OVERFLOW``, ``DROP_BRESP``, ``DROP_HALTED``, ``DROP_SIZE``
     - drop counter reads that rose
   * - ``cg_ring``
     - descriptor slot wrap, 16-bit count wrap, fetch error, write-back error
     - descriptor write-backs, ``DMA_STATUS`` reads
   * - ``cg_lane``
     - a lost group (more than 15 cycles between group ends), ``tlast`` or ``tuser`` out of place, a stray marker, an overflow (a word offered with ``tready`` low), every lane stopped, and as status a rise of ``LANE_ERROR_COUNT``, a lane out of sync and a realignment in ``RX_STATUS``
     - lane ports, ``LANE_ERROR_COUNT`` and ``RX_STATUS`` reads
   * - ``cg_ensemble``
     - run of consecutive firings with one line index: 1, 2, 3, 4, 5 to 8, 9 to 16, longer, crossed with RF and IQ
     - descriptors, the last run of a reset epoch left out because it is cut

Results
~~~~~~~

The figures below come from ``make coverage COVERAGE_FROM=test`` in the run of
``.ci/run`` on a clean clone of e1fae91 on two cores. It reported the data of
144 of the 145 tests of the list that build RTL, 193 data files in all: the
unit tests, the reduced and two-chip cases with lines, branches and
covergroups, and the 15 full-build cases with covergroups only. The known
failure ``top_casc_duty_limit`` leaves no data file. Toggles were not counted.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - ``rxin``
     - 180 of 180 (100.0%)
     - 105 of 106 (99.1%)
   * - ``cdly``
     - 154 of 154 (100.0%)
     - 66 of 66 (100.0%)
   * - ``dgen``
     - 252 of 255 (98.8%)
     - 188 of 190 (98.9%)
   * - ``fdly``
     - 23 of 23 (100.0%)
     - 44 of 44 (100.0%)
   * - ``sum``
     - 83 of 83 (100.0%)
     - 74 of 74 (100.0%)
   * - ``iqd``
     - 78 of 78 (100.0%)
     - 94 of 94 (100.0%)
   * - ``txbf``
     - 97 of 97 (100.0%)
     - 40 of 40 (100.0%)
   * - ``safe``
     - 54 of 56 (96.4%)
     - 32 of 32 (100.0%)
   * - ``seq``
     - 100 of 100 (100.0%)
     - 58 of 58 (100.0%)
   * - ``cfg``
     - 335 of 350 (95.7%)
     - 191 of 198 (96.5%)
   * - ``valid``
     - 671 of 671 (100.0%)
     - 420 of 426 (98.6%)
   * - ``dma``
     - 345 of 345 (100.0%)
     - 255 of 260 (98.1%)
   * - ``prim``
     - 26 of 26 (100.0%)
     - 22 of 22 (100.0%)
   * - ``top``
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
   * - ``casc``
     - 140 of 140 (100.0%)
     - 80 of 80 (100.0%)
   * - ``cmp``
     - 59 of 59 (100.0%)
     - 60 of 60 (100.0%)

Every unit meets the target of 90% of lines and of branches.

The covergroups hit 113 of their 118 bins. The five bins not hit are all
excluded with the reasons above: the 16-bit descriptor count wrap and the four
crosses of ``cg_commit`` that cannot occur. The exclusion rule of line 17 of
``dv/tests/coverage_exclusions.txt`` (a range compare of ``szb_valid_rx.sv``)
matched nothing in this run, and the script reported it.

Seven validator codes and eleven other bins are reached by these cases:

.. list-table::
   :header-rows: 1

   * - bins
     - reached by
   * - ``cg_result.cp_code``: ``fetch_error``, ``bad_magic``, ``bad_image_crc``, ``bad_list_crc``, ``bad_map``, ``masked_element``, ``bad_probe``
     - ``commit_reject_fetch``, ``commit_reject_magic``, ``commit_reject_image_crc``, ``commit_reject_list_crc``, ``commit_reject_map``, ``commit_reject_mask``, ``commit_reject_probe``
   * - ``cg_clear.cp_outcome.no_fault``
     - the clear written with no fault latched before the first transmit of every transmitting case
   * - ``cg_lane.cp_event.lane_out_of_sync`` and ``cg_lane.cp_event.realigned``
     - the ``RX_STATUS`` reads of ``lane_tlast_before_run`` and ``lane_stop_before_run``
   * - ``cg_drop.cp_reason.bresp``
     - ``tb_data_write_error``
   * - ``cg_ring.cp_event.fetch_error``
     - ``tb_descriptor_fetch_error``
   * - ``cg_format.cp_beams.four`` and the five crosses ``cg_format.x_shape_beams.*_x_four``
     - the full-build cases, ``full128_linear`` for RF and ``iq_decimation_full`` for IQ

The report of this run did not list the lines and branches that were not hit
(``--missed`` was not given), so their positions and reasons are not
established here.

Run time
~~~~~~~~

In that run of ``.ci/run``, ``make test COVERAGE=1`` took 2,587 s of wall time
and 4,709 s of CPU time on two cores, with its testbench builds among the
tests and lint and elaboration beside them, while another run of ``.ci/run``
used the other six cores. ``make coverage COVERAGE_FROM=test`` took 4 s, 3 s
of it to merge the 193 data files.

Gate-level simulation
---------------------

``make gls`` runs ``dv/gls/gls.sh`` outside CI on the reduced netlist that
``make pnr`` synthesizes (``GLS_NETLIST`` names another), with the case
``linear16`` unless ``GLS_CASE`` names another reduced case. It needs
``FLOW_HOME`` for the ASAP7 cell models and liberty files, and works in
``build/gls``. It first runs the case on the RTL and records the ports, then
compares the netlist with that recording in two runs, and fails when either
fails or was not run:

* the RTL run builds the top-level testbench in Verilator with
  ``szb_gls_record`` bound to ``szb_top``, runs the case, checks its lines
  against the model and writes every input and output of every cycle to a
  trace, whose first two lines name each port with its width;
* Icarus replays the recorded inputs on the netlist, started from X, and
  checks that every control output is known after reset and that the
  outputs of the first ``GLS_X_CYCLES`` cycles after the release (200 by
  default) match the RTL run;
* Verilator runs the whole case on the netlist through ``run_case.py``,
  which checks every published line bit-exact against the model and every
  commit against the commit target, while the testbench wrapper
  ``szb_gls_top`` compares every port with the recording in every cycle.

The RTL run takes the RTL that the netlist was synthesized from, which
``make pnr`` names in ``rtl.txt`` beside its flow folder. When the RTL of
your worktree differs, the script takes the RTL of that commit from git into
``build/gls/rtl/<commit>`` and builds it with the testbench of the worktree.
``GLS_RTL`` names another commit, or ``worktree``. A netlist without a
recorded commit is compared with the RTL of the worktree, and the script
says so.

Every port of ``szb_top_reduced`` but the clock is driven from the trace or
compared with it. Before either run, ``dv/gls/check_ports.py`` reads the
ports of the netlist and fails unless the trace names each of them with its
width and the replay and the testbench wrapper connect each of them. The
replay and the wrapper also check the two named lines of the trace against
their own layout, and a trace line that cannot be read fails them. An output
is compared in one of two ways.

.. list-table::
   :header-rows: 1

   * - outputs
     - compared
   * - ``lane_rsp_o`` (``tready``), ``pulser_o``, ``hv_sel_o``, ``pready``
       and ``pslverr`` of ``apb_rsp_o``, ``aw_valid``, ``w_valid``,
       ``b_ready``, ``ar_valid`` and ``r_ready`` of ``axi_req_o``,
       ``casc_in_rsp_o.tready``, ``casc_out_req_o.tvalid``, ``irq_o``
     - control outputs, in every cycle after reset; in Icarus each must also
       be known (46 bits)
   * - the AW, W and AR payloads of ``axi_req_o``
     - while the recording shows their valid
   * - ``prdata``
     - while the recording shows ``pready``
   * - ``tdata`` and ``tlast`` of ``casc_out_req_o``
     - while the recording shows ``tvalid``

The RTL run takes the plusargs, the seed and the random start of the case as
``run_case.py`` does. The Verilator run also compares the inputs that the
testbench gives the netlist with the recorded ones, because the two runs stay
in step only while the netlist behaves as the RTL does. It passes only when every recorded cycle
was compared and the run neither ends early nor goes on past the recording.

The top-level testbench ties the cascade inputs of ``szb_top`` idle:
``casc_in_req_i`` and ``sync_i`` to 0 and the ``tready`` of
``casc_out_rsp_i`` to 1. The trace records these values and the Icarus replay
drives them, so no port of the netlist floats, but no case of ``make gls``
moves them. A
single-role case never sends on the link, so ``casc_out_req_o`` is compared
as idle.

Icarus reads a copy of the sequential cell models without their specify
blocks, because it rejects their edge-sensitive paths and the run has no
delays.

Verilator does not read the cell models, because the library's sequential
primitives race in Verilator. The netlist is simulated in this form:

* ``dv/gls/split_netlist.py`` cuts the netlist into one file per unit below
  ``szb_top``, with the modules kept inside each unit, and gives each unit a plain
  module name (``szb_cdly`` becomes ``gls_szb_cdly``). The validator inside
  ``szb_cfg`` is cut apart as a unit of its own (``GLS_NESTED_UNITS``). The
  logic above the units stays in the top file.
* Yosys reads each file with the cell functions of the ASAP7 liberty files
  (RVT, typical corner), flattens it and writes it as plain Verilog
  (``dv/gls/map_unit.tcl``). Each cell becomes the logic function or flop
  that its liberty file gives. Yosys removes the names of the cell pins and
  the nets and gates that drive nothing, and nothing else. The RAM macros
  and the units inside a unit stay instances. A cell left without a
  function fails the mapping, because it would simulate as an empty box.
* Verilator converts and compiles each unit alone into a library
  (``--lib-create``), whose generated wrapper module stands in for the unit.
  The testbench is then built around the top level logic, the wrappers and
  the libraries.

The wrapper evaluates its unit on every edge of the clock or reset and on
every change of the other inputs. After a clock edge its outputs change in
the nonblocking-assignment region, as the outputs of flops do, so a unit
never sees the new state of another unit at the same edge. The whole netlist
does not fit in one Verilator build or one Yosys run within 5 GB, and this
split keeps every step to one unit. The C++ of the units is compiled at
``-O0`` (``GLS_UNIT_OPT`` chooses another level), because the gate-level
code takes several times longer to compile at ``-O1``. The RAM macros have
simulation models of their own in ``dv/gls``, used by both runs.

``GLS_STEPS`` selects the runs (``icarus verilator`` by default), and a run
that is not selected fails the target. With ``GLS_PARALLEL=1`` the Icarus run
goes on in the background beside the Verilator run, which saves the time of
the replay when the memory allows both. Its lines are then marked
``[gls icarus]``. ``GLS_TIMEOUT`` (3,600 s) limits each simulation, and a run
stopped by it fails.

On the reduced netlist of 8d56616, which has the RTL of this version
(506,234 cells, 99 RAM macros), one call of ``make gls`` recorded the RTL of
the same commit and passed both runs in 32.6 min of wall time on a shared
machine. The runs follow one another, so the peak of the call is that of the
Icarus compile.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - time and peak memory
   * - RTL run with the recorder
     - ``linear16`` passed, 53,804 cycles recorded, 8 lines checked against
       the model
     - 6 s
   * - Icarus, from X
     - reset (7 cycles) and 200 cycles after it replayed, with 367 input bits
       driven and 384 output bits compared; all 46 control output bits known
       in every cycle, reset included; every compared output equal to the RTL
       run, with no AXI write or link transfer in those cycles
     - compile 97 s at 5.9 GB, replay 166 s at 2.2 GB
   * - Verilator, whole case
     - 53,805 cycles, 8 of 8 published lines bit-exact against the model,
       0 lane errors, 4 transmits with 0 pulser violations, commit check
       passed (no commit is written while running, so the case times no
       swap); every port equal to the RTL run in all 53,804 recorded cycles,
       inputs and outputs alike, and no link beat
     - libraries 1,118 s, testbench build 64 s, simulation 329 s (164 cycles
       per second) at 0.4 GB

Split into 14 units and the top level logic, the netlist became 1,417,546
cells of the liberty functions, 245,109 of them in the validator. Mapping
took 357 s and conversion 607 s of the library stage, beside the compiles.
The largest of these steps were the mapping of the validator at 2.0 GB and of
the fine delay at 1.9 GB. The times are wall times on a shared machine.
