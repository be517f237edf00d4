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
frames of ten cycles (slots 0 to 9) and counts frames from the release of
reset. The frame count is the *global sample index* ``n`` (32 bits, wrapping).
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
     - static safety limits from fuses or straps, held constant while out of reset
   * - ``probe_id_i``
     - in
     - 8
     - --
     - probe identifier, asynchronous, synchronized inside the block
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
   * - ``irq_o``
     - out
     - 1
     - 0
     - level interrupt, the OR of the enabled interrupt status bits

The bus ports take their request and response structs as type parameters. The
defaults are the structs of ``szb_pkg``.

Reset
-----

``rst_ni`` clears every control register. RAM contents (bank images, lists,
rings, the DMA buffer) are not cleared and are never used before they are
written. While ``rst_ni`` is low and for the cycles of the internal reset
synchronizer after it rises:

* every ``tready`` is low, every AXI4 valid is low and ``pready`` is low, so
  no port accepts a transfer;
* every pulser output is 00 and ``hv_sel_o`` is 0;
* no bank is valid, so the transmit holdoff is set and RUN is refused.

The first APB access after reset completes normally. AXI4 has no way to cancel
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
  average. Words may be delayed by a few cycles (jitter) and lanes may be skewed
  against each other by up to two groups.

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

A lane is resynchronized when, at the frame that needs its group, it holds no
complete group (underrun), when its FIFO overflows, or when ``tlast`` or
``tuser`` is out of place. The lane error counter increments once per event.
The lane's channels are zero from that frame on. The lane empties its FIFO,
including a marked group at its head, discards words up to its next marked
group and holds that group at its head until the frame in which the other lanes
pop a marked group (a *marker frame*, whose index is ``RX_LOCK_INDEX`` plus a
multiple of 64). From that frame on, its samples are used again.

A marked group that arrives early on a lane whose samples are in use is the
one exception. It shows that the lane has lost a group since its previous
marked group. The
lane error counter increments when its first word arrives, but the lane keeps
the groups ahead of it and pops them as usual. In the first frame in which the
early marked group is at the head and that is not a marker frame, the lane
pops nothing and its channels are zero. The lane keeps that marked group at
its head and pops it in the next marker frame. When a lane drops the unmarked
group of AFE sample ``s`` and ``M`` is the next multiple of 64 above ``s``, its
channels in the vector of sample ``a`` therefore carry sample ``a + 1`` for
``s <= a <= M - 2``, without the error bit. They are zero with the error bit
in the vector of sample ``M - 1`` and are used again from ``M``. When the lane holds no spare group, the dropped group gives
an underrun instead, and the rule above applies. A dropped group on a lane
with a spare group is detected only at the next marked group, so the lane
delivers wrong samples without the error bit for up to 63 frames.

When every lane is resynchronizing at once (the AFEs stopped, for example), no
lane keeps the marker phase. The receiver then repeats the start-up alignment
and stores the new index in ``RX_LOCK_INDEX``. ``RX_STATUS.LOCKED`` is low from
the moment the last lane drops out until the new alignment.

Every element vector carries an error bit that is set when any of its channels
was zeroed by a resynchronization or while the receiver is not locked. A line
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
fraction. Reset clears every estimate.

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

When the sequencer is idle and RUN is written, the next frame start is a
boundary and the first firing starts 128 frames later. STOP takes effect at
the next boundary: no further firing starts, and the current firing's lines
complete.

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

    q(m) = clamp(clamp(p(m), q(m-1), q(m-1) + 2), lo(m), hi(m))

with ``lo(m) = N(m) - 1020`` and ``hi(m) = N(m) - 5``. ``clamp(v, a, b)`` is
``min(max(v, a), b)``. The *ring distance* of a tap is the newest written
index minus the oldest sample of its window, ``N(m) - (q(m) - 3)``. It
therefore stays between 8 and 1,023, and 1,023 (``q = lo``) is a legal
distance with correct output. The coarse delay guard, the validator's
RING_RANGE check and the ring property all use this one definition.

A tap is *good* at depth ``m`` when ``q(m) = p(m)``. A good tap contributes its
window. A tap that is not good contributes zero, and if its weight is nonzero
the sticky ``DELAY_RANGE`` status bit and the line's DELAY_RANGE flag are set.
A tap with zero weight never sets them.

The window of the first depth is read over the four frames before the line's
first output (priming), two samples per frame, and the window then advances
by zero, one or two samples per depth.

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

RF output
~~~~~~~~~

In RF format a line has ``count`` samples of 16 bits, depth ``start`` first. IQ
format is reserved for the demodulator and is rejected by the validator until it
is built.

Bank image
----------

*(Image layout, list entries, commit, validation, DMA descriptors and registers
follow in the sections below.)*

.. include:: image.rst

.. include:: dma.rst

.. include:: registers.rst
