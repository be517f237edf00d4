Internal interfaces
===================

This is the design guide for the units inside ``szb_top``. The types are in
``rtl/pkg/szb_pkg.sv``. Every receive interface carries one record per frame,
and none of them has back-pressure.

Time base
---------

``szb_seq`` drives ``szb_time_t`` (slot 0 to 9 and the frame count) to every
unit from reset. The frame count increments when the slot wraps from 9 to 0.
All fixed-slot rules below use this slot number.

Receiver to coarse delay
------------------------

``szb_rxin`` drives, in slot 0 of every frame, ``elem_valid``, the element
vector ``elem_sample[e]`` (14-bit signed, indexed by element), ``elem_index``
(the global sample index of the vector, equal to the current frame count) and
``elem_error``. Before lock ``elem_valid`` is still pulsed with zero samples and
``elem_error`` set, so the rings are written in every frame.

Delay generator to coarse delay
-------------------------------

``szb_dgen`` drives, in slot 0 of every frame, one record: ``dly_kind``
(``szb_rec_e``), ``dly_line`` (``szb_line_t``) and ``dly_tap[e][b]``
(``szb_tap_t``). For a line with first depth ``m0`` the records are:

.. list-table::
   :header-rows: 1

   * - frame
     - kind
     - taps for depth
   * - ``T_k + L + m0 - 4`` to ``T_k + L + m0 - 1``
     - ``RecPrime0`` to ``RecPrime3``
     - ``m0``
   * - ``T_k + L + m``
     - ``RecSample``
     - ``m``, for ``m`` from ``m0`` to ``m0 + count - 1``

``dly_line.newest`` is the absolute index ``T_k + L + m`` of the record's
depth, ``first`` marks ``m0`` and ``last`` marks the last depth. Beams at or
above the firing's beam count carry zero weight. In other frames the kind is
``RecIdle``.

Coarse delay to interpolators
-----------------------------

``szb_cdly`` writes the element vector into each ring in slot 0 and reads the
new window samples in slots 1 to 8. In slot 0 of the next frame it drives
``win_valid``, ``win_line`` and ``win[e][b]`` (``szb_win_t``), with the weight
already forced to zero for a tap that is not good, and ``win_delay_range[b]``
for the depth. The window registers hold for the whole frame.

The controls of the elements are decoded one cycle ahead and registered once
per group of four elements, so no control net of the unit reaches more than
its own group. The ring write is decoded from slot 9 of the time base, in the
same way as ``szb_rxin`` registers ``elem_valid`` and ``elem_index``, and the
unit asserts that the two agree. The first read of a record is issued in slot
0, the cycle in which the record arrives, so that read is predicted from the
previous record. After ``RecPrime0`` to ``RecPrime2`` the next priming record
is expected, and after ``RecSample`` the next depth. A prediction that the new
record does not confirm, as after the last depth of a line, reads the ring in
slot 1 and its sample is never loaded.

Interpolators to summation
--------------------------

Slice ``s`` of ``szb_fdly`` handles element ``8s + j`` in slot ``j``. Once per
frame it drives ``part_valid``, ``part_line``, ``part_delay_range[b]`` and
``part_sum[s][b]`` (20-bit signed) for all slices together.

Summation to DMA
----------------

``szb_sum`` drives one ``szb_beam_t`` per beam to ``szb_iqd``, at most one
sample per frame, with the RF sample in ``data[15:0]``. ``tag`` is valid with
``first`` and ``flags`` with ``last``.

Demodulator to DMA
------------------

``szb_iqd`` takes the beam streams of ``szb_sum`` and the receive profile from
the load bus (format, decimation, NCO increment, FIR half). It drives one
``szb_beam_t`` per beam to ``szb_dma`` with the same rules: ``tag`` valid with
``first`` and ``flags`` with ``last``, at most one sample per frame and beam.
In RF format the stream passes with a fixed delay. In IQ format ``data`` holds
I in bits 15:0 and Q in bits 31:16, ``tag.format`` is ``FmtIq``,
``tag.decim`` is the decimation (log2) and ``tag.count`` is the number of IQ
samples of the line. ``sat_o`` pulses for every saturation of the mixer or
the FIR.

Compounding
-----------

``szb_cmp`` sits between ``szb_iqd`` and ``szb_dma`` and follows the same
stream rules in and out. It has no load bus port. ``szb_sum`` latches
``tag.cpos`` from ``firing.cpos`` and ``tag.shift`` from bits 22:20 of receive
profile word 2 at setup, and drives ``tag.group_size`` as 1. ``szb_iqd`` passes
these three fields through. ``szb_cmp`` rewrites ``tag.group_size`` and
``flags`` of every line it emits, and delays every sample by the same fixed
number of cycles (``CmpLatency``, less than one frame).

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``group_cut``
     - ``szb_seq`` to ``szb_cmp``
     - one-cycle pulse with ``boundary`` when the open group is cut (stop, fault, holdoff or swap at that boundary)
   * - ``group_open``
     - ``szb_seq`` to ``szb_cfg``
     - level: the latest firing announced is a first or middle entry and the sequencer runs; cleared in the cycle after a cut
   * - ``cmp_drop[b]``
     - ``szb_cmp`` to ``szb_dma``
     - one-cycle pulse per beam for each ``DROP_COMPOUND`` event; several beams can pulse in one cycle, and the DMA adds them all and raises LINE_DROP
   * - ``cmp_sat[b]``
     - ``szb_cmp`` to ``szb_cfg``
     - one-cycle pulse per beam for each output sample with a clipped half, added to ``CMP_SAT_COUNT`` and setting ``STICKY.CMP_SAT``

The commit logic passes the GROUP bit of the executing command to the
validator as ``group_swap`` with ``start``, so that the DUTY check across the
swap counts the old firings of that mode, and swaps a GROUP command only at a
boundary with ``group_open`` low. ``szb_dgen`` takes the wave words from load
addresses ``256 + 101`` to ``256 + 104``.

``szb_cmp`` has one pipeline and one accumulator per beam
(``szb_cmp_beam``). The accumulator is a ``szb_ram_1p`` of ``Cfg.AccDepth``
words of 40 bits, I in bits 19:0 and Q (or the upper RF half) in bits 39:20.
A sample moves through the stages below, one per cycle, whatever its line, so
``CmpLatency`` is 7 cycles for single and compound lines alike.

.. list-table::
   :header-rows: 1

   * - cycle after ``beam_i``
     - stage
   * - 1
     - input register with ``group_cut`` beside it; at a first sample the line's handling is chosen from ``tag.cpos`` and the open group, drops are decided, and the tag is kept with ``group_size`` set
   * - 2
     - accumulator read of a middle or last sample, addressed by the sample index
   * - 3
     - read data out of the RAM
   * - 4
     - read data registered (zero for a first line) and added to the sample, 20 bits per half
   * - 5
     - sum registered and written back for a first or middle line, half of ``2^S`` added
   * - 6
     - shift by ``S`` and saturation to 16 bits
   * - 7
     - ``beam_o`` and ``sat_o`` registered

The read in cycle 2 and the write in cycle 5 are three cycles apart, so two
samples of a beam would meet on the one RAM port only if they arrived three
cycles apart, and the unit asserts that samples of a beam are a frame apart.
The tag, shift and format of a line are kept in one register each from the line's
first sample, which is safe because the next line of the beam starts at least
a frame later. A cut in the same cycle as a first sample is applied before it.
``drop_o`` pulses once per event from a small backlog, so a cut and a
discarded line in one cycle give two pulses in consecutive cycles. In an RF
line only a clip of the low half sets CMP_SAT and pulses ``sat_o``, because
only that half is written to the host. The validator keeps the lines of a
group within the accumulator depth, and the unit asserts every accumulator
address against it.

The full build has four accumulators of 16,384 x 40 bits, which the RAM
wrapper builds from 16 ``fakeram7_2048x39`` macros each (eight rows of two
macros, because a word is one bit wider than the macro), 64 in all. The
reduced build has two accumulators of 4,096 x 40 bits, 8 macros in all. Both
counts follow from the tiling of ``szb_ram_1p_tiled``.

The unit asserts the frame spacing of its input, the group order (a single or
first line finds no open group and a middle or last line finds one), at most
16 lines per group, one bank per group, one accumulator read and one write per
sample on distinct cycles, each at most once per frame and within the depth,
the fixed latency, and one bank per emitted line. The two group order
assertions are left out when ``SZB_CMP_ORDER_EXPECTED`` is defined, which only
the unit test does, because it feeds such lines on purpose and counts them
against its reference model.

Transmit
--------

``szb_txbf`` takes ``firing`` and the transmit profile from the load bus and
drives the raw pulser codes ``code[c]`` and the HV request ``hv`` to
``szb_safe``. Both are registers, and their value in cycle ``t`` is the
request ``r_c(t + 1)`` and ``h(t + 1)`` of the specification, because
``szb_safe`` adds its output register. Delays arrive before the enables, so
txbf scatters each delay word through its copy of the element map as it
arrives and walks the element enables two per cycle after the HV word.
Channels are built in groups of eight (``szb_txbf_group``). Each group has one
read port into the 64-entry waveform table and gives it to its channels in
turn, one per cycle, and every channel fetches its next segment while the
current one plays. A segment lasts at least 8 cycles, so the fetch always
lands in time, with a bypass for a fetch in the segment's last cycle. The
announcement of the next firing cuts every channel.

``szb_safe`` holds the output registers of ``pulser_o`` and ``hv_sel_o``. Its
inputs are the raw codes, ``hv``, the firing announcement (``firing.valid``,
which restarts the burst counts), the holdoff from ``szb_cfg``, the static
limits port and three controls from the ``szb_cfg`` registers: transmit
enable, a kick pulse and a clear pulse, both in the cycle of the register
access. It drives ``fault`` (latched) to ``szb_cfg`` and ``szb_seq``,
``cause`` (``szb_safe_cause_t``) and ``violation`` (the persisting violation
of the previous cycle, which ``szb_cfg`` uses to refuse a clear) to
``szb_cfg``, and ``duty_used`` to the validator.

Every check and the gate act in the cycle before the output register, so a
violating request never reaches a pin. The block maximum is kept exactly
without a 128-input comparator tree: it grows by one in a cycle in which a
channel at the maximum pulses. The next block's threshold (``duty_max``
minus the history sum) is prepared one cycle ahead with and without that
increment, so the block end only selects between the two. This is why the
block length is at least 16 cycles. In the first cycle after reset the
threshold register is not yet loaded, so the gate stays closed in that
cycle.

Firing and load bus
-------------------

At the boundary ``szb_seq`` applies a pending swap (``swap_req`` from
``szb_cfg``, answered by ``swap_ack`` in the cycle after the boundary cycle
when it was high in the boundary cycle), reads the next
list entry and then drives ``firing`` (``szb_firing_t``) with ``valid`` high for
one cycle. ``szb_cfg`` then streams the load bus: image words 16 to 255, the
transmit profile to load addresses 256 to 383 and the receive profile to 384
to 447, one word per cycle at most, and pulses ``load_done`` after the last
word, at most 64 frames after the boundary. The receive units capture
``firing`` and the words they need and start the line's own setup after
``load_done``.

Register bus
------------

``szb_cfg`` forwards APB accesses to the DMA region (``0x100``) and the receiver
region (``0x800``) as ``szb_reg_req_t`` with the 12-bit register offset. The
unit answers with ``szb_reg_rsp_t``: ``ready`` for one cycle, with ``rdata`` and
``error``. A request is held until ``ready``.

Configuration and sequencer
---------------------------

``szb_cfg`` owns both banks (image RAMs and list RAMs). ``szb_seq`` reads the
active list through ``list_rd_req`` (valid, index) and ``list_rd_rsp`` (valid,
``szb_list_entry_t`` entry) with a fixed latency of two cycles, and takes the active list
length from ``list_length``. ``szb_cfg`` drives ``run_req`` and ``stop_req``
pulses and ``holdoff``. ``szb_seq`` reports ``seq_idle``, ``boundary`` (one
cycle) and ``firing_count``. The commit logic in ``szb_cfg`` counts the
boundaries for its check across a swap from ``boundary``. ``szb_seq`` also
reads ``duty_block_log2`` and ``duty_blocks`` from ``safe_limits_i`` and
counts the cycles since it last stopped, a frame at a time, to hold the first
boundary after a RUN for the duty window.

In the ROOT and LEAF roles the two units also exchange the cascade state.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - description
   * - ``role``, ``role_write``
     - ``szb_cfg``
     - ``CASC_CTRL.ROLE``, and a one-cycle pulse after an accepted write of it
   * - ``synced``
     - ``szb_seq``
     - SYNCED, set by a restart and cleared by reset, ``role_write`` and SYNC_ERROR
   * - ``seq_cause``
     - ``szb_seq``
     - one-cycle events of SYNC_ERROR, ANNOUNCE_LATE, ANNOUNCE_ENTRY and ANNOUNCE_TAG
   * - ``quiet``
     - ``szb_seq``
     - a whole duty window has passed since the sequencer stopped, or on a leaf since the boundary that would have followed its last played firing
   * - ``active_tag``, ``active_valid``, ``pending_tag``, ``pending_valid``, ``pending_length``
     - ``szb_cfg``
     - the commit tags, and the list length of the passed command
   * - ``list_rd_pending``
     - ``szb_seq``
     - with ``list_rd_req``, read the pending list instead of the active one (a leaf's check of an announcement of its pending tag)
   * - ``casc_stop``, ``casc_abort``, ``casc_fault``
     - ``szb_cfg``
     - a root's stopping cause is set, with the leaf's holdoff or fault

``szb_seq`` drives ``restart_o`` for one cycle in slot 0 of frame 0 after a
restart, for ``szb_rxin`` to relock, and ``casc_flag_o`` for the summation's
CASCADE_ERROR flag with the same timing as ``tx_flags``. It drives
``restart_req_o`` from a register two cycles before ``restart_o``. The reset
synchronizer ``szb_rst_sync`` then clears its second output ``restart_rst_no``
for the next cycle, which is the reset of ``szb_dgen``, ``szb_cdly``,
``szb_fdly``, ``szb_sum`` and ``szb_txbf``. That output is released by the
same first stage as the block reset, so that no asynchronous reset of the block
is made from logic.

Configuration and DMA
---------------------

Table fetches use ``fetch_req`` (valid, host address, beat count, target image
or list, held until acknowledged) with ``fetch_ack``, which answers at the
earliest in the cycle after the request rises, then ``fetch_beat`` (valid, 128-bit data) with
``fetch_beat_ready`` from ``szb_cfg``, and ``fetch_done`` with ``fetch_error``.
The DMA register block is inside ``szb_dma``.

Cascade link
------------

``szb_casc`` sits between the link ports of the top and the sequencer, the
configuration unit and the summation. In SINGLE role every signal below stays
idle.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``role``
     - ``szb_cfg`` to ``szb_casc`` and ``szb_sum``
     - ``CASC_CTRL.ROLE``
   * - ``synced``, ``casc_running``
     - ``szb_seq`` to ``szb_casc`` (``synced`` also to ``szb_cfg``)
     - own SYNCED, and the running state that the link unit's loss check uses
   * - ``announce_out``, ``announce_in``
     - ``szb_seq`` to ``szb_casc``, and back
     - a root's announcement of a boundary, and a leaf's decoded one, each valid for one cycle
   * - ``leaf_status``, ``root_status``
     - ``szb_cfg`` to ``szb_casc``
     - the chip's own status word fields
   * - ``peer_leaf``, ``peer_root``, ``link_up``
     - ``szb_casc`` to ``szb_cfg`` (``peer_root.running`` also to ``szb_seq``)
     - the latest status of the other chip, and the link state
   * - ``casc_cause``, ``casc_miss``, ``casc_drop``
     - ``szb_casc`` to ``szb_cfg``
     - one-cycle cause events, missed beams and dropped frames for ``CASC_CAUSE`` and the counters
   * - ``casc_sum``
     - ``szb_sum`` to ``szb_casc``
     - a leaf's exact beam sums of one depth sample, valid for one cycle
   * - ``casc_key``, ``casc_leaf``
     - ``szb_sum`` to ``szb_casc``, and back
     - a root's key of its own sample, and the matched leaf sums ``CascMatchLatency`` cycles later

