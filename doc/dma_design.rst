DMA design notes
================

``szb_dma`` is the block's AXI4 manager. It packs each beam's samples into
128-bit beats in a shared output buffer, writes every line into a host buffer
taken from the descriptor ring, publishes the line by writing its descriptor
back, and serves table fetches for the configuration unit. What the host sees
is specified in the interface specification (Line output and the descriptor
ring). These notes describe how the unit is built and settle what the
specification leaves free.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``szb_dma``
     - top level, output buffer RAM (``szb_ram_1r1w``), response channel gate, port wiring, line accounting assertions
   * - ``szb_dma_regs``
     - DMA registers (``0x100`` to ``0x1FF``), halt and restart control, drop and publish counters
   * - ``szb_dma_linebuf``
     - input stage, packing, per-beam queues, line records (header FIFO), burst sizing, publish or drop decision
   * - ``szb_dma_writer``
     - AW, W and B channels, write-back queue, descriptor beats
   * - ``szb_dma_fetch``
     - AR and R channels, descriptor prefetch, table fetch, table beat buffer (``szb_ram_1r1w``)
   * - ``szb_dma_pool``
     - free buffer pool
   * - ``szb_dma_pkg``
     - local constants and types

Sizes
-----

.. list-table::
   :header-rows: 1

   * - resource
     - full build
     - reduced build
   * - output buffer (``Cfg.OutBufBeats``)
     - 1,024 beats
     - 512 beats
   * - queue per beam
     - 256 beats (4 KB)
     - 256 beats (4 KB)
   * - line records per beam
     - 4
     - 4
   * - free buffer pool
     - 24 buffers
     - 16 buffers
   * - write-back queue
     - 4 lines
     - 4 lines
   * - outstanding write bursts (data and write-back)
     - 8
     - 8
   * - outstanding read bursts (descriptors and tables)
     - 8
     - 8
   * - table fetch beat buffer
     - 32 beats and a 2-beat handover
     - 32 beats and a 2-beat handover
   * - table read burst
     - up to 8 beats
     - up to 8 beats

Line path
---------

Each beam has a one-entry input stage. A first sample waits in the stage until
the line-event arbiter serves it, which takes at most one cycle per beam, so
every beam can start a line in the same cycle. The arbiter takes a free buffer
from the pool and opens a line record for the beam, or drops the line whole.
The record holds the header captured from the first sample, the buffer and the
line's progress. With four records per beam, the lines of later firings are
received while earlier lines still wait for their responses.

A line whose buffer is too small is counted as ``DROP_SIZE`` at its first
sample, but the arbiter still takes the buffer from the pool and opens a
hand-back record for it. The line's samples are counted and discarded, and the
record ends with the line's last sample, which brings the flags that the
descriptor needs. The record writes no data and is then decided and written
back like any other (see Publication order).

Samples are packed into a per-beam register, eight 16-bit words per beat in RF
format and four 32-bit words in IQ format. A full beat, or the last partial
beat padded with zero, is written into the beam's queue. Samples beyond the
header's count are discarded, and the descriptor gives the number of samples
written.

A burst is sized one cycle after the record state changes. It has at most 16
beats, stops at the next 4 KB boundary and covers only beats already in the
queue, so AW is issued only when the burst's data is buffered. A line still
being received waits for a whole burst, and a line that has ended also sends
its remainder. Write-backs have priority over data on AW, and the beams are
served round robin. The W beats of a burst follow only after its AW has been
accepted.

Publication order
-----------------

A beam's lines are decided in the order in which they started. The oldest line
of a beam is decided when every one of its bursts has its response. It is
queued for write-back if every response was OKAY and the writer is running,
and it is dropped and counted otherwise. A hand-back record is queued for
write-back if the writer is running and the record is from the current ring,
and is released without a count otherwise, because its line was counted when
it started. When several beams are ready in one
cycle, the lowest beam goes first, and a line start takes the arbiter ahead of
a decision. The write-back queue keeps the decided lines in that order, and
lines are published in the order in which they are decided.

The descriptor is written with one 2-beat INCR burst to the slot given by the
write-back count, with DONE in the second beat. Only one write-back is in
flight at a time, so a failed write-back never leaves a later slot DONE.
``RING_DONE``, ``LINES_PUBLISHED`` and the ``line_done_o`` pulse follow the
OKAY response of the write-back. The record is released when its second
descriptor beat has been read.

The write-back queue carries a hand-back bit with each entry, and the writer
keeps the bit of the write-back in flight. A hand-back descriptor has bytes
written 0 (the record holds no beats) and word 3 cleared, and its sample count
is the count of samples that arrived up to the header's count, as for a
published line. Its OKAY response advances ``RING_DONE`` only. An error
response halts the writer as any failed write-back does, but adds nothing to
``DROP_HALTED``, and a queued hand-back dropped by a halt or restart is not
counted either.

Descriptor prefetch and table fetch
-----------------------------------

The prefetch reads one descriptor per 2-beat burst while ``RING_PROD`` differs
from the count of descriptor reads issued, the writer is running, and the pool
has room for every buffer that could come back to it. The pool has eight
entries more than the number of records, so at least eight free buffers can
always be prefetched. The sum of held records is registered, so it is one cycle
behind the pool when a line takes a buffer. The record opened in the previous
cycle, for a line or for a hand-back, is added to it, because otherwise a
descriptor read in that cycle could bring one buffer more than the pool holds.
``RING_FETCH`` counts the descriptors that reached the pool. The low four bits
of a buffer address are ignored.

Only a line dropped after it took a buffer (overflow, error response) returns
the buffer to the pool, and that buffer was large enough for a line. A buffer
too small leaves through a hand-back descriptor, so every buffer in the pool is
taken by the next line that finds it at the head, and the pool cannot fill up
with buffers that no line takes. A ring of small buffers after the lines have
grown therefore costs one ``DROP_SIZE`` per small buffer, after which the
prefetch reaches the larger buffers that you give.

The DONE bit (bit 127 of the second beat) is checked when the last beat of a
descriptor arrives. A descriptor with an error response is a fetch error
whatever its DONE bit. A descriptor with OKAY responses and DONE set goes
neither to the pool nor into ``RING_FETCH``, and pulses ``done_fetched_o``,
which halts the writer like a fetch error. Later descriptor reads that return
while the writer is halted are discarded, as after a fetch error.

A table fetch is accepted with ``fetch_ack_o`` when no other table fetch runs,
at the earliest in the cycle after ``fetch_req_i`` rises, because the
acknowledge is formed from the registered request valid. The address and beat
count are taken from ``fetch_req_i`` in the cycle of the acknowledge, which the
requester still holds then.
The table is read in bursts of up to 8 beats that never cross a 4 KB
boundary. Beats are written into a 32-beat buffer in a register-file macro
(``szb_ram_1r1w``) and read from it into a 2-beat handover FIFO that drives
``fetch_beat_*``. ``fetch_done_o`` follows the last beat that is handed over,
with ``fetch_error_o`` set if any beat of the fetch had an error response. The
table fetch does not depend on the halt state.

A table read is issued only when its beats fit in the buffer beside the beats
already stored and those of the table reads in flight. A descriptor read needs
no such check, because its two beats are taken as they arrive and the pool
room rule above covers the buffer it brings. Every beat therefore has a place
when it arrives, and RREADY is high out of reset. The response gate in
``szb_dma`` holds it low in the first cycle after reset.

Table and descriptor reads share AR and take turns. After a table read, a
waiting descriptor read has the next address slot. A slot that the prefetch
does not use passes the turn back, so a table fetch loses at most one cycle
when no descriptor is waiting. A descriptor read therefore waits for at most
one table read beyond the reads already issued, and these return at the rate
at which the host answers, because R never stalls. A table fetch cannot keep
the pool empty for longer than that.

The buffer depth is set by the write rate of the configuration unit, which
takes one beat every four cycles for an image and every two cycles for a list.
With 8-beat bursts and 32 beats, the next burst is requested while 24 beats
are still buffered, which the list writer needs about 50 cycles to take. This
covers the host read latency and the descriptor beats that come back in
between. Three 32 x 46 register-file macros hold the 32 beats, the same number
that 16 beats would take, so only the handover FIFO (256 flops) and about 25
control flops are in flops. In a build without the macros the buffer is 4,096
flops.

The read side test (below) measured the writer's wait for beats during an
image and list fetch of 12,544 words with the prefetch running beside it.

.. list-table:: Writer wait in ``make -C dv/unit/dma test_fetch``, full configuration (latencies other than 4 and 12 set with ``+latency=N``)
   :header-rows: 1

   * - host read latency
     - image (2,112 beats)
     - list (1,024 beats)
   * - 4 and 12 cycles
     - 0 cycles
     - 0 cycles
   * - 20, 24, 28 and 32 cycles
     - 0 cycles
     - 0 cycles
   * - 40 cycles
     - 0 cycles
     - 120 cycles (the list takes 2,216 cycles, against 2,088 at 32 cycles)
   * - 48 cycles
     - 0 cycles
     - 361 cycles

Drops, halt and restart
-----------------------

.. list-table::
   :header-rows: 1

   * - event
     - decided at
     - counter
   * - writer not enabled, draining, halted or waiting for a restart
     - first sample
     - ``DROP_HALTED``
   * - all four records of the beam in use
     - first sample
     - ``DROP_OVERFLOW``
   * - pool empty
     - first sample
     - ``DROP_NOBUF``
   * - capacity below the line's bytes from the header count (the buffer is handed back)
     - first sample
     - ``DROP_SIZE``
   * - beam queue full when a beat is written
     - last response of the line
     - ``DROP_OVERFLOW``
   * - a data response other than OKAY
     - last response of the line
     - ``DROP_BRESP``
   * - writer halted, a restart waiting, or the line started before a restart (the line is cut)
     - last response of the line, or write-back
     - ``DROP_HALTED``
   * - write-back response other than OKAY
     - write-back response
     - ``DROP_HALTED``
   * - a compound group cut or a compound line discarded in ``szb_cmp``
     - ``cmp_drop_i`` pulse
     - ``DROP_COMPOUND``

A line that overflows its queue discards its remaining samples and is cut back
to the beats already issued as bursts. Its other beats leave the queue at once
(the write pointer steps back), so the queue and the write bandwidth go to the
next line. Without the cut, a host that stays slower than the samples would
keep every queue full with beats of lines that are already lost, and no line
would be published again. The line is counted when the responses of its issued
bursts have arrived. A dropped line returns its buffer to the pool unless the
writer is halted or the line was cut, because a restart empties the pool
anyway.

A descriptor fetch error, a write-back error or a fetched descriptor with DONE
set sets ``DMA_STATUS.HALTED`` and the matching bit (2, 3 or 5), and pulses
``halt_o`` once. A descriptor with DONE set does not set the fetch error bit,
so you can tell it from an error response. Writing the restart bit clears
``RING_PROD`` and sets ``DMA_STATUS.RESTARTING`` (bit 4) at once.
RESTARTING is the pending restart itself. While it is set, and while the
writer is halted, every held line is cut, because its buffer belongs to a ring
that you will give up and may give again. The cut works like the one of a line
that overflows its queue, but on every beam and every record at once:

* no burst is taken, and the beat waiting for the queue is discarded,
* each beam's write pointer steps back to its issue pointer,
* the record being issued keeps the beats already issued, later records keep
  none, and each is marked ended and cut,
* the line still arriving discards its remaining samples.

A cut record is never published, handed back or returned to the pool. It is
decided when its responses have arrived, as ``DROP_OVERFLOW`` or
``DROP_BRESP`` if that happened first and as ``DROP_HALTED`` otherwise.

The restart waits until the cut has been applied for a cycle, no AW is pending
and every write burst has its response, no descriptor read is in flight, and
no line from before the previous restart is held, because the epoch that tells
old lines from new ones is one bit wide. No data write of an old line is
therefore issued or outstanding when RESTARTING clears. When the restart takes
effect it clears RESTARTING, empties the pool and clears the fetch and done
counts, HALTED and the three error bits, DONE_FETCHED among them. Until then
the error bits keep reading as they were. Cut lines that are still held then
are dropped as ``DROP_HALTED`` when they reach the head of their beam.

Wait until RESTARTING reads 0 before you rebuild the ring and write
``RING_PROD``. A write-back issued before the restart write still lands in the
old ring, because AXI4 cannot cancel it, and its response is what the restart
waits for. A ring rebuilt earlier can be overwritten in that slot, and
the DMA then finds DONE set there and halts with DONE_FETCHED rather than take
the old buffer.

A compound drop never reaches the line path, because ``szb_cmp`` keeps the
lines of a group to itself. ``cmp_drop_i`` carries one pulse per beam and
event, and ``DROP_COMPOUND`` adds every bit that is set in a cycle, so two
beams that lose a group at the same cut count twice. ``line_drop_o`` is high in
the cycle after every cycle with a compound drop, beside the other causes.

Setting DRAIN, or clearing ENABLE, stops the prefetch and the start of new
lines. Lines already started are finished and published. ``idle_o`` (and
``DMA_STATUS.IDLE``) is set when no line is held, no sample or beat waits, no
table fetch is active and no AXI transfer is outstanding on any channel.

Reset
-----

``rst_ni`` clears every control register, counter, pointer and record state.
The output buffer and the record contents are not cleared, and nothing reads
them before they are written. While ``rst_ni`` is low, AWVALID, WVALID and
ARVALID are low. BREADY and RREADY are low while ``rst_ni`` is low and in the
first cycle after it rises, and a B or R beat offered then is not taken. Lines
in flight at the reset are lost without a count, and the ring starts again at
descriptor 0. A register access and a table fetch in the first cycle after
reset complete normally. The interconnect port that the DMA drives must be
reset with it, because AXI4 cannot cancel a burst in flight.

Registers
---------

The registers follow the specification (Registers, DMA). Descriptor word 3
holds ``tag.group_size`` of the line's first sample in bits 4:0, which
``szb_cmp`` sets to ``K`` for a compound line and to 1 for a single line. ``RING_SIZE_LOG2``
checks bits 3:0 of a write only, so a write of ``0x21`` is taken as 1, and
bits 31:4 are ignored. Every access is answered one cycle after the request.

AXI4 usage
----------

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - AWID, ARID
     - 0
   * - AWSIZE, ARSIZE
     - 16 bytes
   * - AWBURST, ARBURST
     - INCR
   * - AWLEN, ARLEN
     - 0 to 15, 1 for a descriptor
   * - AWCACHE, ARCACHE
     - ``0010`` (normal, non-cacheable, non-bufferable, so a write response comes from the memory)
   * - AWPROT, ARPROT
     - 0
   * - WSTRB
     - all ones
   * - BREADY
     - high out of reset
   * - RREADY
     - high out of reset

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``beam_i``
     - in
     - one ``szb_beam_t`` per beam, at most one sample per beam in ten cycles
   * - ``cmp_drop_i``
     - in
     - one bit per beam, a one-cycle pulse per ``DROP_COMPOUND`` event from ``szb_cmp``
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - AXI4 manager
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - register bus, offsets ``0x100`` to ``0x1FF``
   * - ``fetch_req_i``, ``fetch_ack_o``
     - in, out
     - table fetch request, held until acknowledged
   * - ``fetch_beat_valid_o``, ``fetch_beat_data_o``, ``fetch_beat_ready_i``
     - out, out, in
     - table fetch data
   * - ``fetch_done_o``, ``fetch_error_o``
     - out
     - one-cycle end of a table fetch
   * - ``idle_o``, ``halted_o``
     - out
     - levels
   * - ``line_done_o``, ``line_drop_o``, ``halt_o``
     - out
     - one-cycle events, registered, so each comes one cycle after the publication, drop or halt it reports

Write stalls
------------

A write stall costs no line while it is shorter than the time a beam's queue
takes to fill (256 beats, which is 10,240 cycles of IQ or 20,480 cycles of RF
at one sample per frame) and while no more than four lines of a beam are held.
Both limits follow from the sizes above.

Assertions
----------

Each module ends with concurrent assertions. They cover AXI handshake
stability, burst length, 4 KB boundaries, at most eight outstanding bursts per
direction, one write-back in flight, FIFO and queue bounds, and the input rate.
The rule that every line is written whole or counted as dropped is checked in
two parts. ``szb_dma_linebuf`` asserts that a line is published only with every
beat written and answered OKAY, that publish, hand-back and drop exclude each
other, that a hand-back comes only from a size drop and that a hand-back
record holds no beats and no bursts.
``szb_dma`` counts, per beam, lines seen at the port and lines resolved
(published or dropped), and asserts that the resolved count never passes the
started count and equals it whenever the unit is idle. ``szb_dma_regs`` asserts
that every compound drop of a cycle is added to ``DROP_COMPOUND`` unless a
clearing write meets it, and ``szb_dma`` that each one raises LINE_DROP.
While lines are cut, ``szb_dma_linebuf`` asserts that no line opens and no
beat or burst is added, that the cut leaves no beat to issue, and that a cut
record is never published, handed back or returned to the pool.
``szb_dma_regs`` asserts that the ring registers do not change while ENABLE is
set or the unit is not idle. The
rule that no line carries two bank tags is checked by comparing the bank bit
of every descriptor written back with a copy of the bank taken at the port
with the line's first sample.

Unit test
---------

``make -C dv/unit/dma test`` (``dma_unit`` in the test list) builds the
testbench with Verilator, assertions on, for the full and the reduced
configuration and runs it. The testbench contains a sparse AXI4 memory model
with seeded back-pressure, latency, long stalls and error responses on an
address range, a host model that keeps the ring filled and checks every
published descriptor, and line generators that play firings at one sample per
frame on every beam. Every header carries a random group size, which the
checker expects in descriptor word 3. The checker computes the expected beats from the samples
it sent and compares header fields, bytes written, count, flags, data and
padding. A descriptor with bytes written 0 must name a line that was
refused, hold a buffer given with less capacity than the line needs, and carry
word 3 zero and the line's header, count and flags. It also checks the per-beam
order, that no line is written back twice or from before a reset, that the
counters add up to the lines sent in each phase, that ``DROP_SIZE`` equals the
buffers handed back in each phase,
and on every cycle that the buffers in the pool, in descriptor reads and in
line records never exceed the pool's depth. The generators use fixed seeds,
and ``+seed=N`` on the simulation command line gives another traffic pattern.

.. list-table::
   :header-rows: 1

   * - phase
     - expected result
   * - first access after reset
     - register read and table fetch in the first cycle complete
   * - refused register writes
     - ``DMA_STATUS``, out-of-range ``RING_SIZE_LOG2``, an unlisted offset and ``RING_BASE_LO`` while enabled refused
   * - basic traffic, mixed formats, table fetches alongside
     - every line published
   * - four beams of IQ at the shortest firing gap (680 MB/s)
     - every line published
   * - writes stalled for 8,000 cycles during long IQ lines and for 4,000 cycles during short ones
     - every line published
   * - one data write with an error response
     - ``DROP_BRESP`` is 1
   * - an error on the only burst of a line, answered after the line ended
     - ``DROP_BRESP`` is 1
   * - writes stalled for 30,000 cycles
     - ``DROP_OVERFLOW`` above 0, no line published partly, then recovery
   * - twelve firings of 1,024-sample IQ lines with W ready in 3% of cycles
     - ``DROP_OVERFLOW`` above 0, lines of the last six firings still published
   * - no buffer given
     - ``DROP_NOBUF`` equals the lines sent
   * - buffers of 64 bytes
     - ``DROP_SIZE`` equals the long lines and each of their buffers is handed back, short lines published
   * - a ring of 32 buffers of 64 bytes, lines of 32 samples, then lines of 200 samples while the host gives buffers of 4 KB
     - every small buffer handed back or published, ``DROP_SIZE`` equals the hand-backs, every line of the last four firings published
   * - one firing of lines too long for buffers of 64 bytes, the first hand-back answered with an error
     - one halt with the write-back error bit, ``DROP_SIZE`` equals the lines sent and ``DROP_HALTED`` is 0, then a restart and every line published
   * - descriptor fetch error
     - halt, ``DROP_HALTED`` equals the lines sent, table fetch served, restart
   * - write-back error
     - halt, table fetch served with and without an error, restart
   * - two restarts while lines opened before the first are held
     - ``DROP_HALTED`` equals the lines sent, then every line published
   * - ring of 8, W held for 150 cycles after the AW of the write-back of slot 4, restart, host waits for RESTARTING before it rebuilds the ring
     - RESTARTING set after the restart write, the held write-back found in the old ring, no halt, no line in a buffer of the old ring, then every line published
   * - as above, host rebuilds the ring at once
     - halt once with HALTED and DONE_FETCHED, ``RING_FETCH`` 4, the held write-back found in slot 4 of the new ring, the restart clears DONE_FETCHED, then every line published
   * - drain with lines in flight
     - started lines published, later lines ``DROP_HALTED``, IDLE with nothing outstanding
   * - reset in the middle of a burst
     - no line from before the reset is published, first register read after reset, traffic resumes
   * - compound drops on random beams, up to every beam in one cycle, then a clearing write followed by a drop on every beam
     - ``DROP_COMPOUND`` equals the drop bits sent, one LINE_DROP cycle per cycle with a drop, and only the later drops after the clear

The run fails as well if the traffic never reaches eight outstanding writes,
eight outstanding reads, a burst cut at a 4 KB boundary, both formats, both
banks, a line of one sample or a line that ends on a full beat. The testbench
does not check BREADY and RREADY during reset. The top-level case
``tb_reset_ports`` does.

.. list-table:: Results of ``make -C dv/unit/dma test``
   :header-rows: 1

   * - build
     - lines sent
     - lines published and checked
     - buffers handed back and checked
     - result
   * - full
     - 540
     - 396
     - 36
     - PASS
   * - reduced
     - 272
     - 194
     - 34
     - PASS

Read side unit test
-------------------

``make -C dv/unit/dma test_fetch`` (``dma_fetch_unit`` in the test list) builds
``tb_szb_dma_fetch`` with Verilator, assertions on, for the full and the
reduced configuration and runs it. The testbench drives ``szb_dma`` through its
ports only. Its host memory answers reads in order after a set latency, one
beat per cycle, and it models the configuration unit's writer, which holds each
table beat for four cycles (image) or two (list). The host gives eight descriptors, waits until
``RING_FETCH`` shows them in the pool, restarts the ring and gives eight more,
for as long as the table fetch runs, so descriptor reads are owed during the
whole fetch. Every table beat is compared with the memory contents.

The testbench checks these rules at the port on every cycle:

* RREADY is high from the second cycle after reset.
* A table read does not follow a table read on AR while a descriptor read has
  been owed for four cycles or more.
* Each descriptor read returns within its bound. The bound counts from the
  cycle in which the read became owed and is the sum of the table beats in
  flight then, one table burst of 16 beats, two beats for each descriptor read
  in flight and for its own, the read latency and eight cycles for the unit to
  issue the read. When all eight read slots are taken it adds one more latency.

.. list-table::
   :header-rows: 1

   * - phase
     - expected result
   * - image and list fetch of 12,544 words, read latency 4
     - every beat handed over, the writer never waits after the first beat, the port rules hold
   * - the same at read latency 12 (``+latency=N`` sets another)
     - the same
   * - AR ready in 60% of cycles, gaps in R, read latency 20, random writer stalls, bursts cut at 4 KB, one beat with an error response
     - every beat handed over, ``fetch_error_o`` only for the fetch with the error, the port rules that do not depend on time hold

Directed cases
--------------

``make -C dv/unit/dma test_cases`` builds ``tb_szb_dma_cases`` with Verilator,
assertions on, for the full and the reduced configuration and runs each case
on its own (``+case=NAME``, and ``+seed=N`` for another traffic pattern). The
host checks every written-back descriptor as in the unit test. The memory port
fails a case on a write-back to a slot that the host has not given and on a
data write outside a buffer that is given, or was given before a restart.
Each case compares the counters, the ``line_done_o``, ``line_drop_o`` and
``halt_o`` pulses and ``DMA_STATUS`` with the values that the specification
gives.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected result
   * - ``handback_beside_publish``
     - 48 rounds of two lines per beam, buffers of 64 bytes or 4 KB, the beams started 0 to 15 cycles apart
     - every buffer back in a descriptor, ``DROP_SIZE`` equals the hand-backs, and a hand-back decided in the same cycle as another line at least once
   * - ``handback_at_restart``
     - restart written while a hand-back waits behind a write-back held in W
     - RESTARTING set, the held write-back in slot 0 and counted in ``LINES_PUBLISHED``, no write-back issued after the restart write, ``DROP_HALTED`` 0, then a new ring works
   * - ``handback_in_flight_at_restart``
     - restart written while the hand-back itself is held in W, answered OKAY and then with an error
     - the hand-back in the old ring, ``LINES_PUBLISHED`` and ``DROP_HALTED`` 0, one DMA_HALT for the error, ``DMA_STATUS`` clear after the restart
   * - ``handback_at_halt``
     - write-back error while a hand-back is queued and another line is in flight
     - one halt with the write-back error bit, one write-back in all, ``DROP_HALTED`` 2, ``DROP_SIZE`` 1
   * - ``handback_at_drain``
     - drain set while one hand-back is queued and another line in a small buffer is still arriving
     - both buffers handed back, the line started after the drain counted in ``DROP_HALTED``
   * - ``handback_at_reset``
     - reset while a hand-back is queued
     - no write-back after the reset, every counter 0, then a new ring works
   * - ``four_handbacks``
     - four lines of one beam in small buffers while AW is held, then a fifth
     - ``DROP_OVERFLOW`` 1 for the fifth, the four hand-backs in order once AW opens, ``RING_FETCH`` 6
   * - ``restart_meets_restart``
     - a second restart written 0 to 6 cycles after the response that the first waits for, a line opened before the first still arriving
     - ``RING_DONE`` and ``RING_FETCH`` 0 after RESTARTING clears, the old line in ``DROP_HALTED``, and a write in the cycle the first restart takes effect at least once
   * - ``done_after_restart``
     - DONE set in slot 0, then in slot 2, of the ring given after a restart
     - one halt with HALTED and DONE_FETCHED, ``RING_FETCH`` 0 and 2, no data or descriptor write, lines in ``DROP_HALTED``, the restart clears the bits
   * - ``table_error_desc_owed``
     - table fetch of 96 beats with an error beat while eight descriptors are given
     - ``fetch_error_o`` for the fetch, no halt and no fetch error bit, ``RING_FETCH`` 8
   * - ``table_full_stall``
     - table fetch of 300 beats while the configuration unit takes no beat, eight descriptors given meanwhile
     - the table buffer full, the eight descriptors fetched during the stall, RREADY high, every beat handed over after it
   * - ``restart_storm``
     - random lines in small and large buffers on every beam, about 25 restarts at random moments, some after a planted write-back error
     - every descriptor valid, lines sent equal ``LINES_PUBLISHED`` plus the drops, at most one halt per planted error

Three more cases cover lines and ring registers across a halt or a restart.
``test_cases`` runs them after the twelve above, and ``make -C dv/unit/dma
test_restart`` runs them alone.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected result
   * - ``old_line_after_restart``
     - restart written while a 400-sample IQ line is arriving, the ring rebuilt with the same buffers once RESTARTING reads 0, a new line published in the old line's buffer
     - the published line's data unchanged, no data write into a buffer that is not given, the old line in ``DROP_HALTED``
   * - ``old_line_after_halt``
     - as above, but a descriptor with DONE set halts the writer 300 cycles into the line, and the restart is written 1,000 cycles after HALTED reads 1
     - no data burst starts from the second cycle after DMA_HALT other than the new line's, the published line's data unchanged, the old line in ``DROP_HALTED``, one halt
   * - ``ring_moved_while_disabled``
     - ENABLE cleared while a line waits behind a write-back held in W, writes to ``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE_LOG2``, then a restart
     - the three writes refused and the ring registers unchanged, no write-back to the moved ring, then ``RING_BASE_LO`` accepted once the writer is idle

.. list-table:: Results of ``make -C dv/unit/dma test_cases``
   :header-rows: 1

   * - build
     - result
   * - full
     - 15 cases, PASS
   * - reduced
     - 15 cases, PASS

Limitations
-----------

* A line of one beam must end before the next starts, and a beam's samples
  must be at least ten cycles apart. Both are asserted, not handled.
* A line that overflows its queue still writes the bursts that were issued
  before the overflow, which uses write bandwidth while the host is already
  slow.
* A restart waits for the responses of every write burst issued before it, so
  a host that holds B or W also holds RESTARTING.
* After a failed write-back, lines waiting for write-back are dropped as
  ``DROP_HALTED``, so one error can count several lines.
* A buffer too small for its line is handed back only after the line's last
  sample, because the descriptor carries the line's flags. Until then it holds
  one of the beam's four records, so a beam whose buffers are all too small
  still receives at most four lines at a time.
* A hand-back lost to a halt or a restart is not counted again, and its buffer
  does not come back. A restart empties the pool anyway.
