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
     - word framing, arrival timing and fillers, group FIFO, pop and resynchronization
     - ``szb_fifo`` of 8 groups of 114 bits, 7 staging words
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
``tuser`` on the first word of another group is out of place, but the lane
starts its framing from that word at once, so groups lost before a marker
count as one event. A stray ``tuser`` on the first word of an unmarked group
therefore counts two, itself and the true marker after it, which is out of
place in the new framing. A lane that meets a stray ``tuser`` while it hunts
for a marker after an error takes it as its marker and counts only the true
marker after it.

.. list-table::
   :header-rows: 1

   * - lane state
     - leaves on
     - next state
   * - wait
     - start-up alignment, or a marked head in a frame with ``frame mod 64`` equal to the lock phase
     - sync
   * - sync
     - underrun in slot 0, overflow, ``tlast`` or ``tuser`` out of place, a lost marked group, a second lost group in a row, or a marked head in slot 0 of a frame with ``frame mod 64`` not equal to the lock phase
     - wait

An error clears the lane FIFO, drops the partial group and counts one event.
The lane is zero from the next pop on. While the receiver is unlocked, all
lanes are in the wait state, and the receiver aligns in the first slot 0 in
which every lane has a marked head and at least two groups. ``RX_LOCK_INDEX``
is the pop frame plus two, which is the index of the aligning vector. When no
lane is left in sync the receiver drops the lock and aligns again from the
start. Errors are counted in every state, so overflows of a lane that waits
too long for alignment are counted too.

A lane that restarts its framing while the receiver is locked queues nothing
until a second marker arrives exactly 64 groups after the first. A stray
``tuser`` on the first word of an unmarked group therefore costs the lane one
more marker period of zeros instead of a misaligned rejoin. At start-up the
first marker is trusted, and the receiver sets the error bit on the 64 vectors
from ``RX_LOCK_INDEX`` on, the period in which a lane aligned on a stray
marker finds its true one.

Restart
-------

``restart_i`` is a one-cycle pulse from the sequencer in the first cycle of
frame 0 after a sync restart of the time base, which happens only in the ROOT
or LEAF role. The receiver then drops its lock and clears
``RX_LOCK_INDEX``, and every lane empties its FIFO, returns to the wait state
and hunts for its next marker as after reset. The word offered in the restart
cycle is dropped, ``tready`` stays high, and the restart itself counts no lane
error. The receiver aligns again on the next marked groups with the rule
above, so after a marker period or less ``RX_LOCK_INDEX`` holds an index of the
restarted frame count. As after reset, a restart that falls between the
markers of two lanes of the same group sends the earlier lane on to the
marker after it, and the other lane's FIFO overflows while it waits, which is
counted.

A restart can come in any slot, so the slot schedule is cut short. The DC
units end their pass, and the channels already read still update their
estimates and counts but are not written into the channel vector. No DC pass
runs in frame 0. A vector that is due in the restart cycle, after slot 9, is
still presented with its index in the old frame count, because the coarse
delay decodes its ring write from the time base of the cycle before. The
vectors of frames 1 and 2 carry the error bit, as do all vectors up to the new
lock, and from frame 3 on they are zero until the lock. The estimates, counters
and the map are kept.

``tready`` is registered and is low only while the FIFO holds eight groups,
during reset and in the first cycle after it. A word sent while the FIFO is
full is lost and resynchronizes the lane. A word offered while ``tready`` is
low for reset waits and is not counted.

Lost groups
-----------

A counter per lane holds the cycles since the last word of the previous group.
When it reaches 15 without the next group ending, the lane pushes a filler
group into its FIFO, advances its marker count and sets the counter as if the
lost group had ended ten cycles after the one before it. A marker word
that arrives one group early (count 63) pushes a filler for that group in the
same way. The filler pops like a group but clears the lane's valid bit, so the
DC unit passes zeros and keeps its state, and the vector's error bit is set.
With the jitter of the specification, the last words of two groups in a row
are at most 14 cycles apart, and with one group lost they are at least 16
apart. The filler is therefore queued before the group behind the lost one,
and the lane delivers nothing at a wrong index. A lost group is counted as one
event. A second lost group before the next real one, a lost marked group, or a
filler that finds the FIFO full resynchronizes the lane. A lane whose AFE
stops therefore counts one lost group and one resynchronization, or only an
underrun if its FIFO runs empty first.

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
of up to two groups and jitter of up to three cycles on the last word of a
group. The first run injects a misplaced ``tlast``, a misplaced ``tuser``, an
overflow, single dropped groups at marker phases 63, 1, 32 and 62, a dropped
marked group, two dropped groups in a row, and a stray ``tuser`` on the first
word of an unmarked group while a lane resynchronizes. It stops every lane
five times for at least 100 frames and restarts them at another marker phase.
The first run uses frozen estimates and the next three track with shifts of
3, 0 and 9. The last run sends 65,712 full-scale samples on two channels and
expects their counters to stop at 65,535. With shift 0 the testbench also
writes ``RX_DC`` twelve times while the lanes run. A last run with frozen
estimates restarts the time base twice while the lanes run, once in the cycle
after slot 9 and once in the cycle after slot 1, both in the middle of a
marker period.

A reference model in the testbench predicts every element vector from
``RX_LOCK_INDEX``, the DC arithmetic and the map and mask of each firing, and
compares the saturation counts and DC estimates read at the first four stops.
A single dropped unmarked group must zero its lane in exactly the vector of
the lost sample, with the error bit. Around every other fault, and in the last
eight samples before a stop, a lane may be either aligned or zero, with the
error bit when zero, and everywhere else it must be aligned. The vectors of
the first marker period after each lock must carry the error bit. The lane
error count must lie between the events of the faults plus one per lane and
stop, and that plus a second event per lane and stop. The testbench also
checks that ``locked_o`` rises within 14 cycles after every lane has received
its second group, and never before. After each restart it expects
``locked_o`` low in the next cycle, ``RX_STATUS`` with no lock and no lane in
sync, a relock on the next marked group with ``RX_LOCK_INDEX`` equal to the
frame in which the lock rose plus two, no lane error pulse and an unchanged
``LANE_ERROR_COUNT``, and every other vector index equal to its frame. Up to the
relock every vector must carry the error bit and be zero from frame 3 on, a
vector in the restart cycle must come only after slot 9 and with the old frame
plus one as its index, and
from ``RX_LOCK_INDEX`` on every vector must hold the samples of that marker on,
with the error bit through the first marker period. The receiver's share of
the project's mutants runs against this testbench.
