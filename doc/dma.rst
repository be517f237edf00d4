Line output and the descriptor ring
-----------------------------------

Every beam of every firing produces one line. The DMA writes each line into a
host buffer and then publishes it by writing back one descriptor of a ring in
host memory. A line is either published whole, with every data write
acknowledged OKAY, or dropped and counted. The host never sees part of a line.

Descriptor ring
~~~~~~~~~~~~~~~

The ring is ``2^RING_SIZE_LOG2`` descriptors of 32 bytes at ``RING_BASE``
(32-byte aligned). Descriptors are numbered by a 16-bit count that wraps, and
descriptor number ``i`` sits in slot ``i mod 2^RING_SIZE_LOG2``.

To give buffers to the block, you fill descriptors in slot order with a buffer
address and capacity and with the DONE bit clear, then write the count of
descriptors given so far to ``RING_PROD``. The DMA fetches descriptors from its
fetch count up to ``RING_PROD`` into a pool of free buffers. It reads each
descriptor with one 2-beat burst.

The DMA takes a fetched descriptor as a free buffer only when its DONE bit is
clear. A fetched descriptor with DONE set is one that you have not given
again, such as a slot still holding an earlier write-back. Its buffer is not
used and ``RING_FETCH`` does not count it, and the DMA halts as on a fetch
error (see Drops) with ``DMA_STATUS.DONE_FETCHED`` set.

.. list-table::
   :header-rows: 1

   * - word
     - as given by the host
     - as written back by the DMA
   * - 0
     - buffer address bits 31:0 (16-byte aligned, bits 3:0 are ignored)
     - buffer address bits 31:4, bits 3:0 zero
   * - 1
     - buffer address bits 39:32
     - buffer address bits 39:32
   * - 2
     - capacity in bytes
     - bytes written
   * - 3
     - reserved
     - bits 4:0 group size ``K`` (1 for a single line), bits 31:5 zero
   * - 4
     - reserved
     - firing number
   * - 5
     - reserved
     - firing start frame ``T_k``
   * - 6
     - reserved
     - bits 15:0 line index, 17:16 beam, 18 bank, 27:20 receive profile, 29:28 format, 31:30 decimation
   * - 7
     - bit 31 (DONE) clear
     - bits 15:0 sample count, 23:16 flags, 31 DONE set

The flags are, from bit 16 up: RX_ERROR, DELAY_RANGE, SUM_SAT, TX_FAULT,
TX_ABORTED, CMP_SAT, CASCADE_ERROR and CASCADED (see :doc:`cascade`). A compound line carries the OR of the flags of its
group's lines (see :doc:`compounding`).

Publishing
~~~~~~~~~~

The DMA writes back descriptors in slot order, starting at descriptor number 0
after reset or a restart. A line is published by writing all 32 bytes of the
next descriptor in one 2-beat INCR burst, after the last data write of the line
has its OKAY response. DONE is in the last beat. Lines are published in the
order in which they complete, which between beams of one firing is free. The
count of published descriptors is in ``RING_DONE``. A descriptor is written back
only after at least as many descriptors have been fetched, so the DMA never
writes a slot that the host has not given.

Line data
~~~~~~~~~

The samples of a line are written from the buffer address, depth ``start``
first, as 16-bit little-endian words in RF format (eight per 16-byte beat) and
as 32-bit words with I in bits 15:0 and Q in bits 31:16 in IQ format. The last
beat is padded with zero. Bytes written is the sample count times the sample
size, rounded up to 16. Data bursts are INCR, 16 bytes per beat, at most 16
beats, never across a 4 KB boundary, with every byte strobe set. Every write
uses AXI ID 0 and every read uses AXI ID 0. Up to eight write bursts are
outstanding, and a burst's address is issued only when its data is in the
output buffer.

Drops
~~~~~

.. list-table::
   :header-rows: 1

   * - cause
     - counter
   * - no free buffer when the line's first sample arrives
     - ``DROP_NOBUF``
   * - the buffer's capacity is below the line's bytes
     - ``DROP_SIZE``
   * - the beam's queue in the output buffer overflows (the host stalls writes), or the beam already holds four lines that are not yet written back when the line's first sample arrives
     - ``DROP_OVERFLOW``
   * - a data write of the line gets an error response
     - ``DROP_BRESP``
   * - the line writer is halted, draining, waiting for a restart or not enabled, or the line's descriptor write-back is lost to a halt or gets an error response
     - ``DROP_HALTED``
   * - a compound group is cut (counted once per beam at the cut), or a middle or last line finds no open group
     - ``DROP_COMPOUND``

Every dropped line is counted once and raises LINE_DROP. The lines of a
compound group before its last are not published and not counted; the DMA
sees only the compound line. When a line starts,
the causes are checked in the order halted, overflow, no buffer and size, and
the first that applies is counted. When its last data write completes, the
order is overflow, error response and halted.

A line dropped for any cause but size that had taken a buffer returns it to
the pool, and no descriptor is written back for it. Buffers are therefore not
published in the order in which they were given: always take the buffer
address from the written-back descriptor. Writes of a dropped line that were
already issued may have changed the buffer.

A buffer whose capacity is below the line's bytes is handed back to you. Once
the line's last sample has arrived, the DMA writes back the next descriptor
with that buffer's address, bytes written 0, word 3 zero, words 4 to 6 of the
dropped line and in word 7 the sample count and flags that the line would have
been published with, and DONE set. Such a descriptor publishes no line and raises
no LINE_DONE. It counts in ``RING_DONE`` but not in ``LINES_PUBLISHED``, and you
can give its buffer again. A descriptor written back with bytes written 0 is
always a buffer handed back, so every buffer that you give comes back in a
written-back descriptor, unless a restart empties the pool first.

An error response on a descriptor fetch or write-back, or a fetched descriptor
with DONE set, halts the line writer and the descriptor prefetch, sets
``DMA_STATUS.HALTED`` and raises the DMA_HALT interrupt. Lines are dropped
(``DROP_HALTED``) until you write the restart bit. A restart empties the pool
and sets the fetch and done counts to zero, so you rebuild the ring from slot
0 and write ``RING_PROD`` again.

The restart write sets ``RING_PROD`` to 0 and ``DMA_STATUS.RESTARTING`` at
once. The restart itself waits until no descriptor fetch, write-back or data
write is in flight and no line from before the previous restart is still open,
and then clears RESTARTING, HALTED, the two error bits and DONE_FETCHED. Until then
lines are dropped (``DROP_HALTED``) and no descriptor is fetched. A
write-back that is in flight at the restart write still lands in the old ring,
possibly while RESTARTING is set, and a line published by it counts in
``LINES_PUBLISHED``. Wait until RESTARTING reads 0 before you rebuild the ring
and write ``RING_PROD``. A line
that is still arriving or being written at a halt or at the restart write is
cut: no further data write is issued for it, its remaining samples are
discarded, and it is dropped (``DROP_HALTED``) after the writes already issued
for it are answered. No data write of a line from before the restart is
therefore issued or outstanding once RESTARTING reads 0.
Every ``DMA_CTRL`` write also sets ENABLE and DRAIN from its bits 0 and 1, so
write RESTART together with ENABLE. Table fetches are served while the writer
is halted.

The drain bit stops the writer from taking new lines (they count as
``DROP_HALTED``) and stops the descriptor prefetch. Lines already started are
finished. ``DMA_STATUS.IDLE`` is set when no AW, W, B, AR or R transfer is
outstanding and no line is in progress.

Ordering on the AXI4 port
~~~~~~~~~~~~~~~~~~~~~~~~~

Reads serve descriptor prefetch and table fetches. Each read is issued only
when the DMA has room for all its beats, so RREADY is high whenever the block
is out of reset. When a descriptor read and a table read both wait for AR,
they take turns, so a table fetch never holds back the descriptor prefetch for
longer than the table reads already issued take to return. A table fetch is
never blocked by a halted writer. Writes are
line data and descriptor write-backs. The write-back of a line is issued after
the B responses of all its data bursts, so a host that sees DONE sees the
line's data.
