Szolnok-BF interface specification
==================================

Szolnok-BF is a synchronous block. Every port is sampled on the rising edge of
``clk_i`` (425 MHz) and the whole block is reset by ``rst_ni``, which is asserted
asynchronously and released synchronously inside the block. This document
gives everything that can be seen at the ports and in host memory, with the
arithmetic that the receive path applies, so that you can build a bit-exact
model of the block from it.

Two builds come from the same RTL and differ only in the configuration value
``szb_cfg_t`` of ``szb_pkg``:

.. list-table::
   :header-rows: 1

   * - field
     - full build
     - reduced build
   * - channels (elements)
     - 128
     - 16
   * - AXI4-Stream lanes
     - 16
     - 2
   * - receive beams
     - 4
     - 2
   * - slices of eight elements
     - 16
     - 2
   * - transmit and receive profiles per bank
     - 64 each
     - 16 each
   * - bank image RAM
     - 16,384 words
     - 4,096 words
   * - firing-list entries per bank
     - 4,096
     - 4,096
   * - DMA output buffer
     - 16 KB
     - 8 KB

Time base
---------

The ADC sample period is exactly ten clock cycles. The block divides time into
frames of ten cycles (slots 0 to 9) and counts frames from the end of the
internal reset. Cycle 0, the first cycle of frame 0, is the first cycle after
the reset synchronizer releases the block, and the lanes' ``tready`` first
rises one cycle later. The frame count is the *global sample index* ``n`` (32
bits, wrapping).
Every receive unit works once per frame, and the receive path from the lanes
to the DMA output buffer never stalls.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width or type
     - reset value
     - description
   * - ``clk_i``
     - in
     - 1
     - --
     - 425 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - --
     - active-low asynchronous reset
   * - ``lane_req_i``
     - in
     - ``axis_req_t`` x lanes
     - --
     - AXI4-Stream lanes from the AFEs (``tvalid``, ``tdata[15:0]``, ``tuser``, ``tlast``)
   * - ``lane_rsp_o``
     - out
     - ``axis_rsp_t`` x lanes
     - ``tready`` = 0
     - ``tready`` per lane
   * - ``pulser_o``
     - out
     - 2 bits x channels
     - 00 (clamp)
     - pulser code per channel: 00 clamp, 01 +HV, 10 -HV, 11 never driven
   * - ``hv_sel_o``
     - out
     - 2
     - 0
     - high-voltage level select
   * - ``safe_limits_i``
     - in
     - ``szb_safe_limits_t``
     - --
     - static safety limits from fuses or straps, held constant while out of reset, registered once inside the block
   * - ``probe_id_i``
     - in
     - 8
     - --
     - probe identifier, asynchronous and synchronized inside the block. A change closes the gate within five cycles
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - --
     - APB4 subordinate request (18-bit ``paddr``)
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - ``pready`` = 0
     - APB4 response
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - every valid 0
     - AXI4 manager, 128-bit data, 40-bit address, 4-bit ID
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - --
     - AXI4 responses
   * - ``casc_in_req_i``
     - in
     - ``casc_req_t``
     - --
     - cascade link from the other chip, 32-bit AXI4-Stream (see Two-chip cascade)
   * - ``casc_in_rsp_o``
     - out
     - ``casc_rsp_t``
     - ``tready`` = 0
     - ``tready`` of the cascade link, low in reset and in the first cycle after it and high otherwise, in every role
   * - ``casc_out_req_o``
     - out
     - ``casc_req_t``
     - ``tvalid`` = 0
     - cascade link to the other chip, idle in SINGLE role
   * - ``casc_out_rsp_i``
     - in
     - ``casc_rsp_t``
     - --
     - ``tready`` of the outgoing cascade link
   * - ``sync_i``
     - in
     - 1
     - --
     - board sync, synchronous to ``clk_i`` and seen by both chips of a pair in the same cycle, ignored in SINGLE role
   * - ``irq_o``
     - out
     - 1
     - 0
     - level interrupt, the OR of the enabled interrupt status bits

The full build is ``szb_top`` with its default ``Cfg`` of ``SzbCfgFull``. The
reduced build is ``szb_top_reduced``, a wrapper with the same ports that sets
``Cfg`` to ``SzbCfgReduced`` and uses the default structs. In ``szb_top`` the
bus ports take their request and response structs as type parameters, and the
defaults are the structs of ``szb_pkg``:

.. list-table::
   :header-rows: 1

   * - struct
     - fields
   * - ``szb_axis_req_t``
     - ``tvalid``, ``tdata[15:0]``, ``tuser``, ``tlast``
   * - ``szb_axis_rsp_t``
     - ``tready``
   * - ``szb_apb_req_t``
     - ``psel``, ``penable``, ``pwrite``, ``paddr[17:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]`` (ignored)
   * - ``szb_apb_rsp_t``
     - ``pready``, ``prdata[31:0]``, ``pslverr``
   * - ``szb_axi_req_t``
     - ``aw_valid``, ``aw``, ``w_valid``, ``w`` (``data[127:0]``, ``strb[15:0]``, ``last``), ``b_ready``, ``ar_valid``, ``ar``, ``r_ready``
   * - ``szb_axi_rsp_t``
     - ``aw_ready``, ``w_ready``, ``b_valid``, ``b`` (``id[3:0]``, ``resp[1:0]``), ``ar_ready``, ``r_valid``, ``r`` (``id[3:0]``, ``data[127:0]``, ``resp[1:0]``, ``last``)
   * - ``szb_axi_ax_t`` (``aw`` and ``ar``)
     - ``id[3:0]``, ``addr[39:0]``, ``len[7:0]``, ``size[2:0]``, ``burst[1:0]``, ``cache[3:0]``, ``prot[2:0]``
   * - ``szb_casc_req_t``
     - ``tvalid``, ``tdata[31:0]``, ``tlast``
   * - ``szb_casc_rsp_t``
     - ``tready``

The AXI4 manager drives ID 0, ``size`` 4 (16 bytes), INCR bursts, ``cache``
``0b0010`` and ``prot`` 0 on every request. It has no lock, QoS, region or
user signals.

``safe_limits_i`` is the struct ``szb_safe_limits_t``:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``burst_max``
     - 16
     - pulse cycles per channel between two firing announcements (see Safety gate)
   * - ``duty_block_log2``
     - 8
     - duty block length ``L``, clipped to 4 to 24 (see Duty bound)
   * - ``duty_blocks``
     - 4
     - duty history length ``N`` in blocks
   * - ``duty_max``
     - 24
     - duty limit in pulse cycles
   * - ``hv_max``
     - 2
     - highest HV level
   * - ``watchdog_timeout``
     - 24
     - watchdog limit in cycles

The block registers ``safe_limits_i`` once and gives the registered value to
the safety gate, the sequencer, the validator and the limit registers
(``TX_LIMITS``, ``TX_DUTY_MAX`` and ``TX_WATCHDOG_TIMEOUT``). A change of
the limits therefore takes effect one cycle later. While the block is in
reset the register holds zero.

Reset
-----

``rst_ni`` clears every control register. RAM contents (bank images, lists,
rings, the DMA buffer) are not cleared and are never used before they are
written. While ``rst_ni`` is low and for the cycles of the internal reset
synchronizer after it rises:

* every ``tready`` is low, every AXI4 valid is low, ``bready`` and
  ``rready`` are low and ``pready`` is low, so no port accepts a transfer
  (``bready`` and ``rready`` rise one cycle after the internal reset ends);
* every pulser output is 00 and ``hv_sel_o`` is 0;
* no bank is valid, so the transmit holdoff is set and RUN is refused;
* ``casc_out`` offers no word, and the role returns to SINGLE.

An APB access in progress when ``rst_ni`` falls gets no response before the
reset. If the manager still holds it when the internal reset ends, it is
carried out again from its start and completes then. A commit in
progress is lost without a result, and the sequencer, the DMA and the lanes
start again as after power-up. The first APB access after reset completes
normally. The other chip of a cascade pair sees a reset of this chip as a loss
of the link (see Requests that meet in a cascade). AXI4 has no way to cancel
a burst in flight, so ``rst_ni`` must also reset the interconnect port that the
AXI4 manager drives. For a reset that software plans, write STOP, wait for the
sequencer to be idle, set the DMA drain bit and wait for DMA IDLE (no AW, W, B,
AR or R outstanding) before asserting ``rst_ni``.

AFE lanes
---------

Each lane carries eight physical channels round-robin in 16-bit words. Lane
``l`` carries channels ``8l`` to ``8l + 7``. A *group* is eight words, one per
channel in channel order, holding the same AFE sample of the eight channels.
The sample is the 14-bit two's complement value in ``tdata[13:0]``; bits 15 and
14 are ignored.

* ``tlast`` is high on the eighth word of every group and low elsewhere.
* ``tuser`` is high on the first word of a group whose AFE sample number is a
  multiple of 64 (a *marked* group) and low elsewhere. The AFEs mark the same
  sample on every lane.
* A lane delivers one group per ADC sample, eight words in every ten cycles on
  average. The last words of a lane's groups follow a fixed schedule of one in
  every ten cycles, each delayed by 0 to 4 cycles (jitter), and lanes may be
  skewed against each other by up to two groups.

``tready`` is high whenever the lane FIFO has room. The FIFO holds eight
groups. As everywhere in AXI4-Stream, a word moves only in a cycle with both
``tvalid`` and ``tready`` high. The AFEs cannot be held off, so a lane that
offers a word while its FIFO is full overflows. The word is lost and the lane
is resynchronized. ``tready`` is also low during reset and for the cycles of
the reset synchronizer after it. A word offered then waits for ``tready``, and
nothing is lost or counted.

Lock and alignment
~~~~~~~~~~~~~~~~~~

After reset the receiver discards groups ahead of the first marked group of
each lane. Once every lane holds at least two groups and a marked group at its
head, all lanes pop their marked groups in the same frame, and from then on
each lane pops one group in every frame, with no pause. The element vector
built from the groups popped together is presented to the coarse delay with one
global sample index. The index of the vector built from the aligning marked
groups is stored in the register ``RX_LOCK_INDEX``. From it you can map AFE
sample numbers to global sample indices: the AFE sample ``a`` of the aligning
marked group has index ``RX_LOCK_INDEX``, sample ``a + 1`` has the next index,
and so on.

A sync restart of the time base in the ROOT or LEAF role drops the lock as a
reset does. The lanes empty their FIFOs and discard words up to their next
marked group, ``RX_STATUS.LOCKED`` is low until the receiver aligns again, and
``RX_LOCK_INDEX`` then holds the index of the new aligning vector in the
restarted frame count. The restart itself counts no lane error.

A lane is resynchronized when, at the frame that needs its group, it holds no
complete group (underrun), when its FIFO overflows, when ``tlast`` or ``tuser``
is out of place, or when it loses a marked group or two groups in a row (see
below). The lane error counter increments once per event. A stray ``tuser``
on the first word of an unmarked group counts two events, itself and the true
marker after it. The lane's channels are zero from that frame on. The lane
empties its FIFO, discards words up to its next marked group and holds that
group at its head until the frame in which the other lanes pop a marked group
(a *marker frame*, whose index is ``RX_LOCK_INDEX`` plus a multiple of 64).
From that frame on, its samples are used again.

While the receiver is locked, a resynchronizing lane trusts a marked group
only when the next marked group arrives exactly 64 groups after it. It discards
the groups up to that second marked group and rejoins with it, so a stray
``tuser`` on an unmarked group cannot make it rejoin off by one or more
samples. A resynchronization therefore zeroes a lane for up to two marker
periods, and for one more for each stray ``tuser`` it meets.

A lane loses a group when 15 cycles pass after the last word of one group
without the last word of the next. The lane then queues a filler group in
place of the lost one and counts one event. A marked group that arrives one
group early is the same loss seen at the marker, and the lane queues a filler
for the group ahead of it. The filler keeps the lane aligned. In the vector of
the lost sample the lane's channels are zero and the error bit is set, and
every other vector is unaffected. Within the jitter given above, the loss is
found before the next group has ended, so a lane never delivers a sample at
the wrong index. If the frame that needs the lost group comes before the
filler is queued, the lane underruns and is resynchronized instead. A lane
that loses a marked group, or loses the group after a filler, is
resynchronized.

When every lane is resynchronizing at once (the AFEs stopped, for example), no
lane keeps the marker phase. The receiver then repeats the start-up alignment
and stores the new index in ``RX_LOCK_INDEX``. ``RX_STATUS.LOCKED`` is low from
the moment the last lane drops out until the new alignment.

An alignment trusts the first marked group of every lane. A lane that aligned
on a stray ``tuser`` shows it at its next marked group, within one marker
period, and is then resynchronized or realigned by a filler. Every vector of
the first marker period after an alignment (indices ``RX_LOCK_INDEX`` to
``RX_LOCK_INDEX + 63``) therefore carries the error bit.

Every element vector carries an error bit that is set when any of its channels
was zeroed by a resynchronization or a filler, while the receiver is not
locked, and in the first marker period after an alignment. A line
whose span (defined below) contains a vector with the error bit set carries
the RX_ERROR flag.

DC removal and saturation counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each physical channel ``c`` has a DC estimate ``est[c]``, a signed number with
16 fraction bits in a 31-bit register. For each input sample ``x`` (14-bit
signed) the output is::

    y = sat14(x - (est >>> 16))
    if tracking:  est = est + ((x <<< 16) - est) >>> shift

where ``>>>`` is an arithmetic right shift (a floor), ``sat14`` clips to
-8,192 to 8,191, and ``shift`` (0 to 15) and the tracking mode are common to
all channels (register ``RX_CTRL``). In frozen mode the estimate is held.
Writing ``RX_DC[c]`` sets the integer part of ``est[c]`` and clears its
fraction. A tracking update of the channel that meets the write is discarded,
and the first sample to use the written estimate is free within a few frames
of the access. Reset clears every estimate.

A sample equal to -8,192 or 8,191 at the input increments the channel's
saturation counter (16 bits, saturating, cleared by a write of ``RX_SAT_CLEAR``).

Channel mask and element map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After DC removal a channel whose mask bit is zero gives zero. Then element
``e`` takes the sample of physical channel ``map[e]``. Map and mask are bank
data (see the image layout). They are loaded at each firing boundary and take
effect at the firing's start frame: the vector with index ``n`` uses the map and
mask of the firing ``k`` with ``T_k <= n < T_{k+1}``. Before the first firing
after reset the map is the identity and every channel is masked, so every
element is zero.

Firing timeline
---------------

Firing ``k`` starts at frame ``T_k``. The next firing starts at
``T_{k+1} = T_k + PRI_k``, the PRI counted in frames. The 128 frames before
``T_{k+1}`` are the *setup window* of firing ``k + 1``, and its first cycle
(slot 0 of frame ``T_{k+1} - 128``) is the *firing boundary*. A pending bank
swap is applied at the boundary, and the units then load the parameters of the
next firing from the active bank.

The sequencer decides at a boundary on the swap request, the holdoff, the
transmit checks and ``BANK_VALID`` as they stand in the boundary cycle, so a
check that fails in the boundary cycle or before it stops the sequencer there.
A swap requested, a holdoff set or a check that fails after the boundary cycle
takes effect at the following boundary.

When the sequencer is idle and RUN is written, the first boundary is the next
frame start ``F`` with ``10 (F - S) >= W``, and the first firing starts 128
frames later. ``S`` is the frame of the boundary at which the sequencer last
stopped, and ``W = (duty_blocks + 1) B`` is the duty window of the safety unit
in cycles (see Duty bound). The first firing after RUN therefore starts no
later than frame ``128 + max(R, S + ceil(W / 10))``, where frame ``R`` is the
first to start at or after the last cycle of the RUN write's access phase.
Every transmit ends before the next boundary, so from the first pulse after
RUN on the duty estimate holds nothing of the stopped run, and a list that
passed its DUTY check cannot trip DUTY after a RUN. The wait is at most
``W`` plus one frame (``W`` is ``2**28`` cycles at the largest limits). It
does not apply to the first RUN after reset, and a RUN
that comes a whole window after the stop starts at the next frame start.
During the wait ``STATUS.RUNNING`` is set, a pending swap is applied at the
first boundary, and a STOP, the holdoff or a transmit fault cancels the RUN.

STOP takes effect at the next boundary: no further firing starts, and the
current firing's lines complete. A STOP while the sequencer is idle does
nothing. A write with RUN and STOP both set is a STOP, so it stops a running
sequencer and never starts an idle one. A STOP written while RUNNING is set
waits for its boundary until RUNNING clears. A RUN in that time is refused
with PSLVERR and counted in ``REFUSED_COUNT``, so you must wait for RUNNING to
clear before you write RUN again. Any other RUN while ``STATUS.RUNNING`` is
set is ignored.

Receive line
~~~~~~~~~~~~

A receive profile gives the start depth ``start``, the sample count ``count``
(at least 1) and the line latency ``L`` in frames. Depth sample ``m`` of the line
runs from ``start`` to ``start + count - 1`` in round-trip samples. For depth
``m`` the newest ring sample is ``N(m) = L + m``, relative to ``T_k``, so the
absolute index is ``T_k + L + m``.

The *span* of a line is the set of global sample indices from ``T_k`` to
``T_k + L + start + count - 1``.

Delay generation
~~~~~~~~~~~~~~~~

For every element ``e``, beam ``b`` and depth ``m``, the delay generator
produces an integer delay ``p`` (samples relative to ``T_k``, signed 16 bits),
a phase ``ph`` (0 to 63, in 64ths of a sample) and an apodization weight
``w`` (unsigned 16 bits). The exact fixed-point algorithm is specified in
:doc:`delay_arithmetic`, which is part of this specification.

Coarse delay
~~~~~~~~~~~~

Each element has a ring of 1,024 samples. The tap of element ``e`` and beam
``b`` holds the eight-sample window ``x[T_k + q - 3]`` to ``x[T_k + q + 4]``
around its effective position ``q``, where ``x`` is the element's sample at a
global index. The effective position follows the requested delay ``p`` within
the limits of the ring and of the window mechanism. For the first depth of a
line::

    q(start) = clamp(p(start), lo(start), hi(start))

and for every later depth::

    q(m) = clamp(clamp(p(m), q(m-1) - 2, q(m-1) + 2), lo(m), hi(m))

with ``lo(m) = N(m) - 1020`` and ``hi(m) = N(m) - 5``. ``clamp(v, a, b)`` is
``min(max(v, a), b)``. The *ring distance* of a tap is the newest written
index minus the oldest sample of its window, ``N(m) - (q(m) - 3)``. It
therefore stays between 8 and 1,023, and 1,023 (``q = lo``) is a legal
distance with correct output. The coarse delay guard, the validator's
RING_RANGE check and the ring property all use this one definition.

The window thus moves by at most two samples per depth, forward or back, and a
tap follows a delay that rises or falls by at most two samples per depth for
as long as the delay stays between ``lo`` and ``hi``. A focused delay never
decreases with depth. With a plane or diverging wave the delay of an element
outside the receive aperture can fall, by at most one sample per depth in the
geometry of :doc:`delay_arithmetic`. Its tap follows it while it is inactive,
so the tap is good when the element enters the aperture.

A tap is *good* at depth ``m`` when ``q(m) = p(m)``. A good tap contributes its
window. A tap that is not good contributes zero, and if its weight is nonzero
the sticky ``DELAY_RANGE`` status bit and the line's DELAY_RANGE flag are set.
A tap with zero weight never sets them.

The window of the first depth is read over the four frames before the line's
first output (priming), two samples per frame. A later depth reads at most two
samples per tap. A move forward by one or two reads the samples that enter
the window at its newest end, from ``x[T_k + q(m-1) + 5]``, and a move back
by one or two reads those that enter it at its oldest end, from
``x[T_k + q(m-1) - 4]`` down to ``x[T_k + q(m) - 3]``.

Fine delay and apodization
~~~~~~~~~~~~~~~~~~~~~~~~~~

For a good tap with window ``s0..s7`` (oldest first, ``s0 = x[T_k + q - 3]``),
phase ``ph`` and weight ``w``::

    acc  = sum over j = 0..7 of C[ph][j] * s_j
    y    = (acc + 2**13) >>> 14                 (16-bit signed)
    v    = y * w                                (w unsigned)
    c    = (v + 2**15) >>> 16                   (16-bit signed)

``C`` is a constant table of 64 phases by eight taps of signed 16-bit
coefficients (14 fraction bits). Row ``ph`` interpolates at ``q + ph/64``.
Rows 0 to 32 are stored and listed in :doc:`coefficients`, generated by
``scripts/gen_coefficients.py``. Rows 33 to 63 are their mirror images,
``C[ph][j] = C[64 - ph][7 - j]``. Row 0 has no mirror, because ``64 - 0`` is the
next sample, and row 32 is its own mirror. The generator checks that no
intermediate value can overflow.

The slice partial sum of beam ``b`` is the exact sum of the contributions of its
eight elements.

Summation and gain
~~~~~~~~~~~~~~~~~~

The beam sum ``S`` is the exact sum of all slice partials, then saturated to 20
bits (-524,288 to 524,287). The gain at depth ``m`` comes from the profile's 64
breakpoints ``G[0..63]`` (unsigned, 12 fraction bits), one every 256 depth
samples::

    i = m >> 8,  f = m & 255
    g = G[i] + (((G[min(i+1, 63)] - G[i]) * f) >>> 8)
    rf = sat16((S * g + 2**11) >>> 12)

A saturation of ``S`` or of ``rf`` increments the summation saturation counter
(``SUM_SAT_COUNT``) and sets the line's SUM_SAT flag.

IQ demodulation
~~~~~~~~~~~~~~~

The demodulator takes the RF samples ``rf[m]`` of each beam line, with ``m``
from ``start`` to ``start + count - 1``, and either passes them on (RF format)
or mixes them to baseband and low-pass filters and decimates them (IQ format).
The receive profile controls it with these fields:

.. list-table::
   :header-rows: 1

   * - field
     - profile word
     - meaning
   * - format
     - 2, bits 17:16
     - 0 RF, 1 IQ. The values 2 and 3 are reserved, and the demodulator treats them as RF.
   * - ``d``
     - 2, bits 19:18
     - decimation ``D = 2**d`` (1, 2, 4 or 8), IQ format only
   * - ``f``
     - 3
     - NCO phase increment per depth sample, in turns x 2**32
   * - ``h[0..15]``
     - 20 to 27
     - FIR half, signed 16-bit with 15 fraction bits

In RF format every sample passes unchanged, with its tag and flags, and the
other fields are ignored.

In IQ format the NCO phase is a function of the depth index, not of time, so
every firing of a Doppler ensemble sees the same phase at the same depth::

    phase(m) = (f * m) mod 2**32
    k(m)     = ((phase(m) + 2**19) >> 20) mod 4096
    c(m)     = T[(k(m) + 1024) mod 4096]            (cosine)
    s(m)     = T[(4096 - k(m)) mod 4096]            (minus sine)

``T`` is a sine table of 4,096 entries with 15 fraction bits,
``T[i] = round(32767 * sin(2 pi i / 4096))``. No entry lies at a rounding tie.
The block stores the quarter wave ``T[0..1024]``, generated by
``scripts/gen_iqd_sine.py``, and derives the other entries by symmetry, which
gives exactly the formula above.

For ``n = m - start`` the mixer gives the complex sample ``u[n] = ui[n] + j uq[n]``::

    ui[n] = (rf[m] * c(m) + 2**14) >>> 15
    uq[n] = (rf[m] * s(m) + 2**14) >>> 15

Both lie between -32,767 and 32,767, so the mixer never saturates.

The low-pass filter has 32 symmetric taps ``c32[j] = h[j]`` and
``c32[31 - j] = h[j]`` for ``j`` from 0 to 15. The history before the line and
the samples after it are zero, ``u[n] = 0`` for ``n < 0`` and for
``n >= count``. IQ sample ``i`` of the line, for ``i`` from 0 to ``N - 1``, is::

    acc_i = sum over j = 0..31 of c32[j] * u[D*i + 15 - j]     (exact)
    I_i   = sat16((re(acc_i) + 2**14) >>> 15)
    Q_i   = sat16((im(acc_i) + 2**14) >>> 15)

where ``sat16`` clips to -32,768 to 32,767 and ``re`` and ``im`` take the sums
over ``ui`` and ``uq``. The window of sample ``i`` is centred half a sample
before depth ``start + D i``. The line has ``N = ceil(count / D)`` IQ samples,
so a count that is not a multiple of ``D`` gives a last sample whose window
reaches further into the zeros after the line.

.. list-table::
   :header-rows: 1

   * - ``d``
     - ``D``
     - newest ``n`` in the window of sample ``i``
     - ``N`` for ``count`` = 1,000
     - ``N`` for ``count`` = 1,001
   * - 0
     - 1
     - ``i + 15``
     - 1,000
     - 1,001
   * - 1
     - 2
     - ``2i + 15``
     - 500
     - 501
   * - 2
     - 4
     - ``4i + 15``
     - 250
     - 251
   * - 3
     - 8
     - ``8i + 15``
     - 125
     - 126

The gain of the filter at zero frequency is the sum of ``c32`` divided by
``2**15``. The mixer halves the amplitude of a real tone, so a filter with
``h[0] + ... + h[15] = 32,768`` (a passband gain of 2) keeps it.

An IQ sample whose ``I`` or ``Q`` (or both) is clipped increments
``SUM_SAT_COUNT`` once and sets the line's SUM_SAT flag, in addition to the
saturations of the summation.

The last IQ sample of a line leaves the demodulator at most 24 frames after the
line's last RF sample, so the line is complete before the next firing boundary
under the PRI rule of the validator.

Accuracy is measured against a float64 reference of the same line, which uses
the exact phase and no rounding::

    uf[n]  = rf[start + n] * exp(-2 pi j f (start + n) / 2**32)   (0 outside the line)
    yf_i   = sum over j = 0..31 of (c32[j] / 2**15) * uf[D*i + 15 - j]
    E      = 10 log10( sum |(I_i + j Q_i) - yf_i|**2 / sum |yf_i|**2 )

Line output
~~~~~~~~~~~

In RF format a line has ``count`` samples of 16 bits, depth ``start`` first,
and the line header carries format 0 and decimation 0 whatever the profile's
decimation field holds. In IQ format it has ``N`` samples of 32 bits (I in
bits 15:0, Q in bits 31:16), sample 0 first, and the line header carries
format 1, the decimation ``d`` and the sample count ``N``.

Transmit and safety
-------------------

The transmit path plays one waveform on every enabled pulser channel, each
channel shifted by its own delay. Its codes pass through a safety gate before
they reach ``pulser_o``. The gate enforces the limits of ``safe_limits_i`` by
itself. It reads no register value and no bank data to decide what is safe,
so a wrong profile or a wrong register write can stop transmission but can
never exceed a limit.

Pulser codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - meaning
   * - 00
     - clamp (the zero level)
   * - 01
     - +HV
   * - 10
     - -HV
   * - 11
     - never driven at ``pulser_o``

A *pulse cycle* of a channel is a cycle in which its output is 01 or 10.

Transmit profile load
~~~~~~~~~~~~~~~~~~~~~

Each firing loads the transmit profile named by its list entry (the layout is
in the image section, Transmit profile) and the element map of the same bank.
Element ``e`` drives pulser channel ``map[e]``. Its delay ``d[e]`` and its
enable bit move with it, so channel ``c = map[e]`` plays with delay ``d[e]``
when bit ``e`` of the transmit enable is set. Elements at or above the build's
channel count are ignored, and so is a map entry at or above it. A channel
that no element maps to stays at clamp. The validator only accepts a map that
is a permutation, so these cases do not arise in a validated bank.

The waveform is the list of segments ``S[0]``, ``S[1]`` and on, up to but not
including the first segment with duration 0, and at most all 64. Its length
``len`` is the sum of the played durations. A duration from 1 to 7 is played as
8 cycles. The validator rejects such durations, and the rule only makes the
playback predictable. A segment's level gives the code of its cycles:

.. list-table::
   :header-rows: 1

   * - level
     - code
   * - 0
     - 00
   * - 1
     - 01
   * - 2
     - 10
   * - 3
     - 11, which the safety gate turns into clamp and a CODE fault

A channel is *active* in firing ``k`` when it is enabled and ``len`` is not 0.

Transmit timing
~~~~~~~~~~~~~~~

Cycles are counted from the release of reset, so cycle ``10 n + s`` is slot
``s`` of frame ``n``. The *request* ``r_c(u)`` of channel ``c`` is the code that
the transmit path presents for cycle ``u`` of ``pulser_o``. For an active
channel with delay ``d`` in firing ``k``::

    start_c = 10 T_k + TxLatency + d          (TxLatency = 8)
    r_c(u)  = code of the segment that holds offset j = u - start_c,
              for 0 <= j < len
    r_c(u)  = 00 otherwise

Segment ``i`` holds the offsets from the sum of the played durations of
``S[0..i-1]`` up to that sum plus its own played duration, minus 1. A
channel that is not active requests 00 for the whole firing.

The transmit of firing ``k`` is cut when the sequencer announces the next
firing, in the first frame of its setup window. For an announcement in cycle
``a``, every request from cycle ``a + 2`` on is 00 until the next firing
plays. The validator makes sure that every transmit ends before the next setup
window (the transmit end rule of the PRI check), so a validated list is never
cut.

HV level select
~~~~~~~~~~~~~~~

The HV request ``h(u)`` is the profile's high-voltage level (word 100, bits 1:0)
from cycle ``10 T_k + 3`` up to and including cycle
``10 T_k + TxLatency + E_k``, and 0 outside, where ``E_k`` is the largest
``d + len`` over the active channels of firing ``k``, or 0 when no channel is
active. The request therefore starts 5 cycles before the earliest possible
pulse cycle and ends one cycle after the last cycle of the transmit. A firing
with no active channel requests the level in cycles ``10 T_k + 3`` to
``10 T_k + 8`` and drives no pulse. ``hv_sel_o`` shows the request when the
safety gate is open and 0 otherwise.

A cut ends the HV request one cycle after the channel requests. For an
announcement in cycle ``a``, ``h(a + 2)`` can still be the level while every
channel requests 00, and ``h(u)`` is 0 from cycle ``a + 3`` on. The HV request
of a transmit that ends in the last cycle before the next firing boundary
lasts into the boundary cycle. The announcement comes after the boundary, so
a validated list is still never cut. Reset sets ``h(u)`` to 0 until the next
firing.

Safety gate
~~~~~~~~~~~

``pulser_o`` and ``hv_sel_o`` are registers inside the safety unit. They reset
asynchronously to 00 and 0. The gate is *open* for cycle ``u`` when ``u`` is
at least 2 and, in cycle ``u - 1``, transmit is enabled (``TX_CTRL.ENABLE``),
the transmit holdoff is clear (``STATUS.HOLDOFF``) and no fault is latched
(``TX_STATUS.FAULT``). While the gate is closed every output is 00,
``hv_sel_o`` is 0, nothing is counted and only the watchdog is checked.

While the gate is open, the checks below run on the requests of cycle ``u``.
When every check passes, each channel drives its request if it is 01 or 10
and 00 otherwise, and ``hv_sel_o`` drives ``h(u)``. When any check fails,
every output is 00 and ``hv_sel_o`` is 0 in cycle ``u`` itself, and the fault
latches, so the gate stays closed from cycle ``u + 1`` on. No output of a
violating cycle is ever driven, so the time from a violation to clamp is 0
cycles against the limit of 4, as the ``safe_unit`` test of ``make test``
measures for each kind of violation.

.. list-table::
   :header-rows: 1

   * - check
     - cause bit
     - fails in cycle ``u`` when
   * - burst length
     - BURST
     - a channel requests 01 or 10 and has already driven ``burst_max`` pulse cycles since its burst count restarted
   * - duty cycle
     - DUTY
     - a channel requests 01 or 10 and ``H(u) + on_c(u) + 1 > duty_max`` (see Duty bound)
   * - pulser code
     - CODE
     - a channel requests 11
   * - HV level
     - HV
     - ``h(u) > hv_max``
   * - host watchdog
     - WATCHDOG
     - the watchdog count of cycle ``u - 1`` has reached ``watchdog_timeout`` (see Watchdog)

The burst count of every channel restarts when the sequencer announces a
firing, in the first frame of the setup window, before any transmit of that
firing. The request for the cycle after the announcement is checked against
the old count and counted in the new one. A burst is therefore never longer
than ``burst_max`` pulse cycles between two announcements. A limit of 0
(``burst_max`` or ``duty_max``) allows no pulse at all.

Duty bound
~~~~~~~~~~

The duty limit is kept with blocks of ``B = 2**L`` cycles, where ``L`` is
``duty_block_log2`` clipped to the range 4 to 24. Block ``j`` holds the cycles
``u`` with ``floor(u / B) = j``. For each channel, ``on_c(u)`` is the number of
pulse cycles of channel ``c`` in the block of ``u`` before ``u``. When block
``j`` ends, its value ``M_j``, the largest pulse-cycle count of any channel in
the block, enters a history of the last ``N = duty_blocks`` values. ``H(u)`` is
the sum of the values of the ``N`` blocks before the block of ``u``::

    H(u) = M_{j-1} + M_{j-2} + ... + M_{j-N},   j = floor(u / B)

with ``M_i = 0`` for blocks before reset, and ``H(u) = 0`` when ``N`` is 0. A
block's value takes part from the first cycle of the next block, with no
delay. For every channel, ``H(u) + on_c(u)`` is at least the number of its
pulse cycles in the ``N B`` cycles before ``u``, so the check trips early and
never late against a sliding window of that length.

The live estimate ``H(u) + max_c on_c(u)``, saturated to 24 bits, is shown
in cycle ``u`` to the validator and in ``TX_DUTY_USED``.

Fault latch and clear
~~~~~~~~~~~~~~~~~~~~~

A failing check latches ``TX_STATUS.FAULT`` and sets its cause bit from the
next cycle on. Cause bits accumulate until a clear. While the fault is latched
only WATCHDOG can add a cause, because the gate is closed. The rising edge of
the fault sets ``IRQ_STATUS.TX_FAULT``, and ``STATUS.TX_FAULT`` follows the
latch.

A violation *persists* while any check would fail if the gate were open: the
watchdog count is at ``watchdog_timeout`` with ENABLE set, ``h > hv_max``, a
channel requests 11, or a channel requests 01 or 10 with its burst count at
``burst_max`` or its duty estimate at ``duty_max``. ``TX_STATUS.VIOLATION``
shows it. A write of the clear key to ``TX_CLEAR`` while a violation persists
gets PSLVERR and changes nothing. Otherwise it clears the fault and every cause
bit. A failing check in the cycle of the clear wins, and the fault stays
latched with the new cause. A clear while no fault is latched does nothing. A
write of any other value to ``TX_CLEAR`` gets PSLVERR.

After a BURST fault in mid-burst the violation persists until the transmit
path has played the rest of its waveform, so you can clear the fault after the
line ends.

Watchdog
~~~~~~~~

While ``TX_CTRL.ENABLE`` is set, the watchdog counts cycles. A write of the
kick key to ``TX_KICK`` sets the count to 0, and so does every cycle in which
ENABLE is clear. When the count reaches ``watchdog_timeout``, WATCHDOG fails
and keeps failing until the next kick or until ENABLE is cleared. With
``watchdog_timeout`` equal to 0 the watchdog fails in every cycle in which
ENABLE is set. A write of any other value to ``TX_KICK`` gets PSLVERR and
does not kick.

The transmit registers act before the access phase of their write ends. For a
write whose access phase ends in cycle ``E`` (the cycle with PREADY high), a
kick or a clear acts in cycle ``E - 2``, so the watchdog count is 0 in cycle
``E - 1``, and a new ENABLE value holds from cycle ``E - 1``. A clear is
judged on ``TX_STATUS.VIOLATION`` as it stands in cycles ``E - 3`` and
``E - 2``. A violation in either cycle gets PSLVERR and leaves the fault
latched.

Sequencer and line flags
~~~~~~~~~~~~~~~~~~~~~~~~

When the fault latches while the sequencer runs, the current firing (the
latest one announced) completes, and each of its lines whose last sample has
not yet been summed when the fault latches is flagged TX_FAULT. The sequencer
then stops at the next boundary, as after STOP, even when the fault has been
cleared before that boundary. A check that fails after the boundary cycle lets
the firing of that boundary start, and the sequencer stops at the following
one. A firing announced while the fault is latched is flagged as well. RUN
while the fault is latched gets PSLVERR. After a clear, write RUN to start the
list again at entry 0.

When the holdoff rises while the sequencer runs (a probe change), the gate
closes at once, so the rest of the current transmit is clamped. The current
firing completes, its lines are flagged TX_ABORTED by the same rule, taken at
the rise of the holdoff, and the sequencer stops at the next boundary. A
firing announced while the holdoff is set (the holdoff rose just after its
boundary cycle) is clamped whole and is flagged the same way.

Reset
~~~~~

Reset sets every output to clamp, ``hv_sel_o`` to 0, clears the fault, the
cause bits, ENABLE, the burst and duty counts, the duty history and the
watchdog count. The duty blocks start again at cycle 0. A burst cut by reset
is not resumed, and its channel starts the next firing with a burst count of
0.

.. include:: image.rst

.. include:: dma.rst

.. include:: cascade.rst
   :end-before: Registers

Requests that meet in a cascade
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the outcome wherever two requests of a cascade pair meet on
one register, one piece of state or the link.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requests
     - outcome
   * - ``CASC_CTRL`` write while ``STATUS.RUNNING`` is set
     - PSLVERR, counted in ``REFUSED_COUNT``. Nothing changes. ``STATUS.RUNNING``
       is set on a root from an accepted RUN, including the duty wait, until
       it stops, and on a leaf while it checks or plays an announced firing.
   * - ``CASC_CTRL`` write on a leaf between two announced firings
     - Accepted, because the leaf's ``STATUS.RUNNING`` is clear. The write
       clears SYNCED and the pending state, so a running root stops after the
       line with PEER_UNHEALTHY.
   * - ``CASC_CTRL`` write after a root has stopped, before its last line is
       published
     - A change of the role empties the link FIFO, so the rest of that line
       would lose the leaf's sums. You write ``CASC_CTRL`` only after the last
       line of a run has been published.
   * - ``CASC_CTRL`` write and a commit
     - Every accepted write clears SYNCED, also one that keeps the role. A
       command that waits for its swap goes back to validation, and a
       validation in progress is run again after it, so every pass that
       waits for its swap was checked in the current role. On a leaf the
       pending tag is clear until the command passes again.
   * - ``CASC_CTRL`` write and a restart in the same cycle
     - SYNCED stays clear.
   * - sync edge (seen in cycle ``e``) while the chip is idle
     - Restart: cycle ``e + 4`` is slot 0 of frame 0 and SYNCED is set. A RUN
       accepted on a root between ``e`` and ``e + 4`` does not stop the
       restart. Its first boundary comes after the restart, on the restarted
       time base.
   * - sync edge while running (on a leaf also while the latest root status
       shows RUNNING)
     - Checked in cycle ``e + 4`` and never a restart. Off the time base it
       sets SYNC_ERROR and clears SYNCED, and the root stops after the line
       (a leaf's SYNC_ERROR reaches the root as PEER_UNHEALTHY).
   * - commit on both chips while the root is idle
     - Each chip swaps on its own pass as soon as it is idle, a leaf after
       the boundary that would follow its last announced firing. The order of
       the two commits is free. RUN on the root needs, among the conditions
       of Commit across the pair, both active tags equal.
   * - commit on both chips while the root runs
     - The order of the two passes is free. The leaf holds its pass as
       pending. The root swaps at the first boundary after the cycle in which
       it holds its own pass and the leaf's latest status shows the same
       pending tag, and the commit target counts from that cycle. The leaf
       swaps at the boundary of the first announcement that names its
       pending tag, so both chips swap at the boundary of the same firing.
   * - commit that fails on the leaf while the root runs
     - The leaf's pending state is cleared. The root's passed command waits
       for its swap (``STATUS.COMMIT_BUSY``) until the leaf passes a command
       with the same tag, or the root stops and swaps at once.
   * - announcement whose tag is neither the leaf's active nor its pending
       tag
     - ANNOUNCE_TAG. The leaf does not fire that firing, and its CASC_ERROR
       stops the root after the line (PEER_UNHEALTHY).
   * - GROUP bit of a commit on either chip
     - It applies at the root. A leaf ignores it and swaps at the announced
       boundary.
   * - reset of the root alone
     - The leaf finishes the firing that it plays and stops when
       announcements stop, with LINK_LOSS if its status showed the root
       running. The root comes out of reset in SINGLE role, not SYNCED.
   * - reset of the leaf alone
     - A running root stops after the line with LINK_LOSS, and then shows
       PEER_UNHEALTHY. It refuses RUN until a sync edge has restarted both
       idle chips and the leaf has been committed again, because reset
       clears the leaf's SYNCED, pending state and active tag.
   * - a receiver that leaves reset, or takes a new role by a ``CASC_CTRL``
       write, inside a frame of the other chip
     - The rest of that frame is discarded as one malformed frame (LEAF_DROP
       on a root). Because RUN is refused while a cause is set, you clear
       ``CASC_CAUSE`` after the role writes and before RUN.
   * - cause event and a clearing write of ``CASC_CAUSE`` in one cycle
     - The bit stays set, and so does ``IRQ_STATUS.CASCADE``. PEER_UNHEALTHY
       is set again in every cycle in which a running root sees an unhealthy
       leaf, so you clear it after the root has stopped.
   * - count event and a clearing write of ``CASC_MISS_COUNT`` or
       ``CASC_DROP_COUNT`` in one cycle
     - The counter is cleared and the event is lost.

The line flags of the cascade are set as follows. A root sets CASCADED on
every line that it publishes, a leaf publishes no line, and a block in SINGLE
role sets neither flag. CASCADE_ERROR is set on a root line with at least one
missed beam sample, and on the lines in flight when the root stops on a
cascade cause, unless the leaf reported a fault or a holdoff, which give
TX_FAULT or TX_ABORTED. The leaf's flags of a beam are ORed into the root's
line at its last sample, and a compound line carries the OR of the flags of
its group.

.. include:: registers.rst
