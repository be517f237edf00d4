Receiver
========

``szb_rxin`` turns the AFE lanes into one element vector per frame. Each lane
has its own framing logic and a FIFO of eight groups. The lanes are popped
together in slot 0 of every frame, one group per lane. A DC unit per lane then
works through the lane's eight channels in slots 1 to 8 and writes the results
into a channel vector. In the next frame one selector per slice reads that
vector through the element map and mask, and the finished element vector is
presented in slot 0 of the frame after that.

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - function
     - storage
   * - ``szb_rxin``
     - lock and alignment control, instances
     - lock index and marker phase
   * - ``szb_rxin_lane``
     - word framing, group FIFO, pop and resynchronization
     - ``szb_fifo`` of 8 groups of 113 bits, 7 staging words
   * - ``szb_rxin_dc``
     - DC removal and saturation counts for one lane, one channel per cycle
     - 8 estimates of 31 bits, 8 counters of 16 bits, in flops
   * - ``szb_rxin_map``
     - shadow and active map and mask, channel vector, selectors, presentation
     - two channel vectors, two maps and masks, element register
   * - ``szb_rxin_regs``
     - receiver registers ``0x800`` to ``0xFFF`` and the lane error count
     - control fields and counter

Pipeline
--------

The schedule is fixed to the slot number of ``time_i``. For a group popped
in frame ``F`` it is as follows, with ``j`` the channel within the lane and
``k`` the element within the slice.

.. list-table::
   :header-rows: 1

   * - frame and slot
     - step
   * - ``F``, slot 0
     - pop one group from every lane in sync, capture it for the frame
   * - ``F``, slot ``j + 1``
     - read the sample, the estimate and the saturation count of channel ``j``
   * - ``F``, slot ``j + 2``
     - subtract the integer estimate, form the tracking error, increment the count
   * - ``F``, slot ``j + 3``
     - clip to 14 bits and write the channel vector, scale the error by the shift
   * - ``F``, slot ``j + 4``
     - add the scaled error to the estimate
   * - ``F + 1``, slot ``k``
     - read the map entry of element ``k`` of every slice
   * - ``F + 1``, slot ``k + 1``
     - select and mask within each group of 16 channels
   * - ``F + 1``, slot ``k + 2``
     - select the group and write the element register
   * - ``F + 2``, slot 0
     - present the vector with ``elem_index_o = F + 2``

Slot numbers past 9 fall into the next frame, so channel 7 reaches the
channel vector in slot 0 of frame ``F + 1``. Each step holds one add, one
subtract or one multiplexer level of at most 16 inputs, so the 128:1 selector
takes two stages. The channel vector is double-buffered by frame parity
because the DC units write frame ``F + 1`` while the selectors read frame
``F``. The element samples are valid while
``elem_valid_o`` is high. They change from slot 3 on as the next vector is
built. The first vector after reset is presented in frame 1, with zero samples
and the error bit set.

Lock and resynchronization
--------------------------

A lane frames words from its first ``tuser`` word and counts groups from
that marker. A word is out of place when ``tlast`` is not on the eighth word,
or ``tuser`` is high on another word than the first of every 64th group. A
dropped group therefore shows up at the latest when the next marker arrives
one group early. A marker word that ends a framing error starts the next group
at once, so the dropped group counts as one event. On a lane in sync, such an
early marker keeps the FIFO. The lane pops the groups ahead of it, then finds
the marked group at its head in slot 0 of a frame with ``frame mod 64`` not
equal to the lock phase. It pops nothing in that frame and rejoins in the next
frame with the lock phase, so it is zero for exactly one frame, whatever its
FIFO fill.

.. list-table::
   :header-rows: 1

   * - lane state
     - leaves on
     - next state
   * - wait
     - start-up alignment, or a marked head in a frame with ``frame mod 64`` equal to the lock phase
     - sync
   * - sync
     - underrun in slot 0, overflow, ``tlast`` or ``tuser`` out of place, or a marked head in slot 0 of a frame with ``frame mod 64`` not equal to the lock phase
     - wait

An error other than an early marker clears the lane FIFO, drops the partial
group and counts one event. The lane is zero from the next pop on. While the receiver is unlocked, all
lanes are in the wait state, and the receiver aligns in the first slot 0 in
which every lane has a marked head and at least two groups. ``RX_LOCK_INDEX``
is the pop frame plus two, which is the index of the aligning vector. When no
lane is left in sync the receiver drops the lock and aligns again from the
start. Errors are counted in every state, so overflows of a lane that waits
too long for alignment are counted too.

A dropped group on a lane that holds a spare group in its FIFO causes no
underrun. That lane then delivers each sample one index early, without the
error bit, until its next marker reaches the head one frame early and
resynchronizes it, which can take up to 63 frames. The rules of the interface specification
give no earlier signal for this case.

``tready`` is registered and is low only while the FIFO holds eight groups,
during reset and in the first cycle after it. A word sent while the FIFO is
full is lost and resynchronizes the lane. A word offered while ``tready`` is
low for reset waits and is not counted.

DC removal
----------

The DC units follow the arithmetic of the interface specification. A lane
that is not in sync in a frame passes zeros and leaves its estimates and
counters unchanged, so an estimate tracks only the samples that reach the
element vector. A write of ``RX_DC[c]`` takes effect at once and cancels the
estimate update of any sample of that channel still in the pipeline. A write
of ``RX_SAT_CLEAR`` likewise drops the counts of samples in the pipeline.

Map and mask
------------

Load words 16 to 47 and 48 to 51 go into the shadow map and mask whenever
they appear on the load bus. The firing's ``start_frame`` is captured with
``firing_i.valid``, and after ``load_done_i`` the shadow copy is armed. It
replaces the active copy at the end of slot 9 of frame ``start_frame - 2``,
so the vector with index ``start_frame`` is the first that uses it. Map
entries keep their low ``log2(channels)`` bits. After reset the active map is
the identity and every channel is masked.

Interrupt and counter
---------------------

``lane_error_o`` is high for one cycle after any cycle with a resynchronization
event. Events of several lanes in the same cycle give one pulse, and
``LANE_ERROR_COUNT`` adds all of them. The count wraps at 2\ :sup:`32`, and
events in the cycle of a clearing write are kept.

Registers
---------

The register map is the Receiver table of the specification. Writes to
``RX_STATUS``, ``RX_LOCK_INDEX`` and ``RX_SAT[c]``, unaligned offsets and
channels beyond the build get ``error``. ``RX_SAT_CLEAR`` reads as zero. A
read of ``RX_DC[c]`` returns bits 29 to 16 of the estimate. Every access is
answered four cycles after it is taken.

Verification
------------

``make -C dv/unit/rxin test`` lints both builds with Verilator and slang
and runs the unit testbench for the full and the reduced build. The
testbench drives every lane from a per-channel table of AFE samples with skew
of up to two groups and jitter of up to two cycles, and injects a dropped
group, a misplaced ``tlast``, a misplaced ``tuser`` and an overflow. It stops
every lane five times for at least 100 frames and restarts them at another
marker phase. The first run uses frozen estimates and the next three track
with shifts of 3, 0 and 9. The last run sends 65,712 full-scale samples on
two channels and expects their counters to stop at 65,535. With shift 0 the testbench also writes ``RX_DC`` twelve
times while the lanes run. A reference model in the testbench predicts every
element vector from ``RX_LOCK_INDEX``, the DC arithmetic and the map and mask
of each firing, and compares the saturation counts and DC estimates read at
the first four stops. Around each injected fault a lane may be either aligned or zero,
and everywhere else it must be aligned. The testbench also checks that
``locked_o`` rises within 14 cycles after every lane has received its second
group, and never before.

The dropped group of the testbench is the one just ahead of a marker, which
the marker check catches at once. The receiver's share of the
project's mutants runs against this testbench.
