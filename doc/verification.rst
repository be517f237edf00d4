Verification
============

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
     - float64 delay ``delta(m)``, aperture rule and delay-and-sum
   * - ``szb_dgen_model``
     - integer delay generator: scale, CORDIC, exact points, interpolation, weights
   * - ``szb_rx_model``
     - DC removal, mask and map, coarse-delay position and good rule, fine delay, sums, gain, flags
   * - ``szb_stimulus``
     - point-target echoes per physical channel as an analytic function
   * - ``build_case``, ``check_lines``
     - case builder and top-level line checker

A case in ``dv/tests/cases`` is a JSON file. Its ``model`` section describes
the probe, the images in commit order (receive profiles, list entries, the
expected validator code), the stimulus and the figures that the case must
meet. Its ``tb`` section belongs to the testbench and is passed on unchanged as
plusargs.

To build the inputs of a case, run::

    python3 dv/model/build_case.py dv/tests/cases/linear16.json build/model/linear16

This writes ``image<i>.hex`` and ``list<i>.hex`` for every image,
``stim.hex`` and ``plusargs.txt``. The builder also evaluates the validator
checks that the model covers (format, map, masked element, speed, F-number,
ring range, PRI, probe and unsupported), and it fails when an image would not
give its expected code.

The AFE stimulus holds one line per AFE sample with the 16-bit lane words of
every physical channel. Past its last line the AFE model sends zeros, and the
model does the same. The echoes repeat with the stimulus period, so every list
PRI is a multiple of it and every firing sees the same pattern.

After a run, check the lines with::

    python3 dv/model/check_lines.py dv/tests/cases/linear16.json <run_dir>

The checker reads ``lines.txt`` from the run folder and splits it into
sessions at each ``LOCK`` record. It follows the active bank through the
passed commits, rebuilds the firing sequence from the list (start frames,
line indices, receive profiles and beam counts), computes every published
line from the stimulus and compares the data, the header and the RX_ERROR,
DELAY_RANGE and SUM_SAT flags. Missing lines must be matched by the drop
counters. Any mismatch, a missing record or a line that cannot be parsed fails
the check.

For every profile the checker also prints the worst delay error of an active
tap against the float64 delay, the largest ring distance of an active tap and
of any tap, and the RF error against a float64 delay-and-sum of the same
analytic echoes, with the effective channel count of the deepest aperture.
The delay-and-sum uses the generated weights and the exact delays, so it
measures the delay, interpolation and rounding errors together. A figure below
its target is printed as ``MISS``, and it fails the check only when the case
lists it as required.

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
     - ``L`` at the validator's lead bound, inactive taps at ring distance 1,023, then a profile one sample over that must fail with RING_RANGE
   * - ``speed_change``
     - reduced
     - second image at another sound speed committed while running
   * - ``commit_line_end``
     - reduced
     - the same commit requested in the cycle a line ends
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
     - one lane drops a group, runs one group ahead until its next marked group and is then resynchronized, RX_ERROR flag

The model reads a lane fault as follows. A lane that drops group ``s`` runs one
group ahead until its next marked group ``M`` reaches the head one frame early.
The lane holds it for that frame, so it is zero for AFE sample ``M - 1`` only
and used again from ``M``.

A delay of exactly 1,023 samples cannot be reached by an active tap of a
profile that passes validation, because the ring check keeps a margin of one
sample. ``ring_limit`` therefore brings inactive taps to 1,023 and active taps
to the validator's bound.

The self-tests of the model run with ``python3 -m pytest dv/model/test_model.py``
or ``python3 dv/model/test_model.py``. They cover the CRC, the image layout,
the geometry and delay generator against hand-computed values, the fine delay
and the coarse-delay rules. They also run the checker on lines produced by the
model itself and check that a changed sample, flag, start frame, bank or a
missing line makes it fail.

Top-level testbench
-------------------

The testbench in ``dv/tb`` drives ``szb_top`` as a host system would. An AFE
model plays the stimulus onto the lanes, an APB4 driver carries the host
software's register accesses and a host-memory model answers the AXI4 port.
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
     - lane driver with skew, jitter and injected lane faults
   * - ``szb_apb_driver.sv``
     - APB4 read and write tasks, with and without expected PSLVERR
   * - ``szb_axi_mem.sv``
     - sparse host memory, back-pressure, latency, write stall and error responses
   * - ``szb_axi_checker.sv``
     - AXI4 manager protocol assertions
   * - ``szb_tb_pkg.sv``
     - register offsets and fields, seeded generator, error count

To build the testbench for one configuration, run::

    make -C dv/tb BUILD=reduced

The executable is ``build/tb_reduced/szb_tb`` (``build/tb_full/szb_tb`` for
``BUILD=full``). To run a case end to end, from its inputs through the
simulation to the model's line check, run::

    python3 dv/tests/run_case.py dv/tests/cases/tb_drain_reset.json

The runner writes the case's inputs, ``sim.log`` and ``lines.txt`` to
``build/tb_runs/<case>``. It prints each step and ends with PASS or FAIL. It fails when any step
fails, when the simulation does not end with its own PASS line or when
``lines.txt`` lacks its END record.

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
only for bursts that get an OKAY response. A reset of the block also resets
the model, which drops every burst in flight. A table fetch reads the image as
consecutive little-endian words and each list entry as word 0 followed by
word 1.

Checks without a model
~~~~~~~~~~~~~~~~~~~~~~

* AXI4: valid and payload held until ready, WLAST at the burst length, at
  most 16 beats of 16 bytes, INCR, ID 0, full strobes, no 4 KB crossing, at
  most eight write bursts outstanding, no valid in reset.
* Ports in reset: no ``tready``, ``pready``, ``irq_o`` or pulser drive, and
  no pulser code 11 at any time.
* Registers after reset: ID, BUILD, STATUS, RING_DONE, LINES_PUBLISHED and
  DMA_STATUS, the refusals of RUN in holdoff, of unlisted addresses and of a
  window access beyond the image RAM, REFUSED_COUNT, and a strobed write.
* Every published descriptor: the buffer address given, bytes written equal
  to the sample count times the sample size rounded up to 16, zero padding,
  zero reserved bits, and no firing and beam published twice.
* Counters: LINES_PUBLISHED and RING_DONE against the lines that the host
  took, drops only where the case allows them, and with ``check_total`` the
  published and dropped lines against the firings counted by FIRING_COUNT.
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
   * - ``commit2_after_lines``, ``commit2_cycle``
     - off
     - commit the second image while running
   * - ``commit2_on_line_end``, ``line_end_delay``, ``line_bytes``
     - off
     - issue that commit when the last data beat of a line is written
   * - ``stop_after_lines``, ``restart_gap``
     - off
     - STOP, wait for the lines, then RUN again
   * - ``reset_after_lines``, ``reset_delay``, ``reset_length``
     - off
     - reset during a data burst, then bring the block up again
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
   * - ``tb_drain_reset``
     - STOP, drain and DMA IDLE with nothing outstanding in host memory, then a planned reset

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
   * - ``COUNTERS nobuf= overflow= bresp= halted= size= published=``
     - the drop counters and LINES_PUBLISHED at the end
   * - ``END``
     - the end of a complete run

After a reset the log continues with a new ``LOCK`` record, the new commits
and descriptor numbers from 0. After a DMA restart the descriptor numbers also
start again from 0. The counters cover the time since the last reset.

Test plan
---------

``make test`` runs every test of ``dv/tests/tests.list``. The unit testbenches
are self-checking against models of their own, written from this
specification. The top-level cases are checked against the reference model.
A test in ``dv/tests/known_failures.txt`` still runs, and its failure is
reported without failing the target.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``model_selftest``
     - CRC vectors, image layout, geometry, fixed-point fine delay and the checker's own failure paths
   * - ``dgen_unit``
     - delay accuracy at the DR-01 corners, window weights at the aperture centre, edge and beyond (DR-04), a sound speed change between firings, a one-element aperture at depth zero
   * - ``rxin_unit``
     - lane skew and jitter, a dropped group, misplaced ``tlast`` and ``tuser``, overflow, every lane stopped and restarted at another marker phase, DC removal in both modes, saturation counters, map and mask switching at the start frame
   * - ``cdly_unit``
     - ring distance 1,023 on active taps, the guard on active and inactive taps, priming, advances of two, steps back and jumps
   * - ``fdly_unit``
     - the interpolator and apodization arithmetic on random windows, and the committed coefficient table against its generator
   * - ``sum_unit``
     - the adder tree, saturation at both ends, gain interpolation, tags and flags
   * - ``cfg_unit``
     - windows and strobes, the commit queue, pass and fail, swap at a boundary and while idle, list writes locked during validation (DR-09), a full-length list replaced, image and list fetch in one command, holdoff on a probe change, reset in a command
   * - ``valid_unit``
     - one case per validation code, the phased 45-degree and linear edge profiles (DR-07), each ring bound one sample over, the PRI limit, the worst-case cycle count
   * - ``dma_unit``
     - host back-pressure and stalls, queue overflow, no free buffer, BRESP errors, descriptor errors with table fetch and restart (DR-10), drain and reset in traffic (DR-11)
   * - ``top_*``
     - the cases in ``dv/tests/cases``, end to end from the AFE lanes to published lines, bit-exact against the model

The following entries of the plan wait for the transmit units and are not
built yet:

.. list-table::
   :header-rows: 1

   * - entry
     - case
   * - ``duty_list_limit``
     - a list at the duty limit played for several duty windows with no fault, and one entry over the limit rejected (DR-03)
   * - ``duty_across_swap``
     - two lists that pass alone, with the second committed at the end of the first one's Doppler ensemble, rejected when their combined window exceeds the limit (second review, case 2)
   * - ``tx_end_limit``
     - a transmit delay and waveform ending exactly at the next setup window accepted, and one cycle over rejected (DR-08)
   * - ``probe_change_burst``
     - a probe change with a burst in flight, clamping every output within four cycles
