Registers
---------

The APB4 subordinate has an 18-bit byte address. Registers are 32 bits wide
at word addresses. Reads of reserved bits return zero. A byte strobe of zero
leaves that byte of a read-write register unchanged. An access to an address
that is not listed gets PSLVERR and increments ``REFUSED_COUNT``, and so does a
refused write. A write to a read-only (RO) register is refused, and refused
writes change nothing. Reads of a write-only (W) register return 0 without an
error. A write of any value to a counter marked "write clears" sets it to 0
and is never refused.

Reset sets every read-write register and every counter to 0, except
``RING_SIZE_LOG2``, which resets to 1. The status registers show the state of
their units, which after reset is idle with the holdoff set. The counters
marked "write clears" are 32 bits wide and stop at ``0xFFFFFFFF``, except
``LANE_ERROR_COUNT``, which wraps.
When an event and a clearing write meet in one cycle, a W1C bit stays set,
``LANE_ERROR_COUNT`` restarts from the events of that cycle, and every other
counter is cleared and the event is lost.

.. list-table::
   :header-rows: 1

   * - address
     - region
   * - ``0x00000`` to ``0x000FF``
     - control, commit and status
   * - ``0x00100`` to ``0x001FF``
     - DMA
   * - ``0x00800`` to ``0x00FFF``
     - receiver
   * - ``0x10000`` to ``0x1FFFF``
     - inactive image window, word ``i`` at ``0x10000 + 4i``
   * - ``0x20000`` to ``0x27FFF``
     - inactive list window, entry ``j`` word 0 at ``0x20000 + 8j`` and word 1 at ``+4``

The two low address bits are ignored in the control region and in the
windows. An access to the DMA or receiver region with either of them set gets
PSLVERR. Window accesses beyond the build's image RAM get PSLVERR. Writes to a
window with some byte strobes clear are read-modify-write. Every access
inserts wait states.

Control, commit and status
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - contents
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x535A0001``
   * - ``0x004``
     - ``BUILD``
     - RO
     - bits 7:0 channels, 15:8 lanes, 19:16 beams, 31:24 profiles per bank
   * - ``0x008``
     - ``CTRL``
     - W
     - bit 0 RUN, bit 1 STOP (write 1 to request; reads 0). A write with both bits set is a STOP. RUN while the holdoff is set, a transmit fault is latched or a STOP waits for its boundary gets PSLVERR, and so does RUN on a leaf and RUN on a root without the condition of Commit across the pair (see Two-chip cascade). (see Firing timeline for RUN while running and STOP while idle)
   * - ``0x00C``
     - ``STATUS``
     - RO
     - bit 0 RUNNING, 1 ACTIVE_BANK, 2 BANK_VALID, 3 HOLDOFF, 4 RX_LOCKED, 5 DMA_IDLE, 6 DMA_HALTED, 7 COMMIT_BUSY (a command is queued, executing or waiting for its swap), 8 COMMIT_WAITING (a second command waits behind it), 9 SWAP_PENDING, 10 DELAY_RANGE (a copy of ``STICKY.DELAY_RANGE``), 11 TX_FAULT, 12 GROUP_OPEN (the latest firing announced is the first or a middle of a compound group), bits 23:16 synchronized probe ID
   * - ``0x010``
     - ``STICKY``
     - W1C
     - bit 0 DELAY_RANGE, 1 SUM_SAT, 2 RX_ERROR, 3 CMP_SAT
   * - ``0x014``
     - ``IRQ_STATUS``
     - W1C
     - bits 9:0, see Interrupts below
   * - ``0x018``
     - ``IRQ_ENABLE``
     - RW
     - one enable per ``IRQ_STATUS`` bit
   * - ``0x020``
     - ``COMMIT``
     - W
     - bit 0 fetch image, bit 1 fetch list, bit 2 GROUP (swap at the first boundary with no compound group open), bits 15:8 tag. PSLVERR when the queue is full
   * - ``0x024``
     - ``COMMIT_IMAGE_ADDR_LO``
     - RW
     - host address bits 31:0 of the image fetch
   * - ``0x028``
     - ``COMMIT_IMAGE_ADDR_HI``
     - RW
     - bits 7:0 host address bits 39:32
   * - ``0x02C``
     - ``COMMIT_IMAGE_WORDS``
     - RW
     - bits 15:0 words to fetch
   * - ``0x030``
     - ``COMMIT_LIST_ADDR_LO``
     - RW
     - host address bits 31:0 of the list fetch
   * - ``0x034``
     - ``COMMIT_LIST_ADDR_HI``
     - RW
     - bits 7:0 host address bits 39:32
   * - ``0x038``
     - ``COMMIT_LIST_ENTRIES``
     - RW
     - bits 12:0 entries to fetch
   * - ``0x03C``
     - ``COMMIT_RESULT``
     - RO
     - bits 7:0 tag, 15:8 result code (0 to 17, see Validation), 16 VALID (set by the first result after reset), 31:24 completed commands (wrapping)
   * - ``0x040``
     - ``REFUSED_COUNT``
     - RO, write clears
     - APB accesses answered with PSLVERR
   * - ``0x044``
     - ``COMMIT_FULL_COUNT``
     - RO, write clears
     - ``COMMIT`` writes refused because the queue was full
   * - ``0x050``
     - ``FIRING_COUNT``
     - RO
     - firing number of the latest firing
   * - ``0x054``
     - ``SUM_SAT_COUNT``
     - RO, write clears
     - summation and gain saturations
   * - ``0x058``
     - ``CMP_SAT_COUNT``
     - RO, write clears
     - compound output samples with a clipped half

Interrupts
~~~~~~~~~~

Each ``IRQ_STATUS`` bit is set by its event and cleared by writing 1 to it.
``irq_o`` is a register that follows the OR of ``IRQ_STATUS`` and
``IRQ_ENABLE`` one cycle later. The ``STICKY`` bits DELAY_RANGE and RX_ERROR
are set by the same events as their interrupt bits, SUM_SAT by every
saturation that ``SUM_SAT_COUNT`` counts, and CMP_SAT by every sample that
``CMP_SAT_COUNT`` counts.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - COMMIT_DONE
     - a command that passed swaps the banks
   * - 1
     - COMMIT_FAIL
     - a command fails, with its code in ``COMMIT_RESULT``
   * - 2
     - LINE_DONE
     - the DMA publishes a line
   * - 3
     - DMA_HALT
     - an error response on a descriptor fetch or write-back, or a fetched descriptor with DONE set, halts the line writer
   * - 4
     - LINE_DROP
     - a line is dropped, for any of the causes of the drop counters
   * - 5
     - RX_ERROR
     - a lane counts an event in ``LANE_ERROR_COUNT``
   * - 6
     - DELAY_RANGE
     - a tap that is not good has a nonzero weight (see Coarse delay)
   * - 7
     - TX_FAULT
     - ``TX_STATUS.FAULT`` rises
   * - 8
     - HOLDOFF
     - the synchronized ``probe_id_i`` changes and sets the holdoff (reset sets the holdoff without this bit)
   * - 9
     - CASCADE
     - an event sets a ``CASC_CAUSE`` bit (see Two-chip cascade)

Transmit and safety
~~~~~~~~~~~~~~~~~~~

The limit registers show the static ``safe_limits_i`` port, one cycle after it. The keys are
``0x4B49434B`` for ``TX_KICK`` and ``0x434C5246`` for ``TX_CLEAR``, written
with every byte strobe set.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - contents
   * - ``0x060``
     - ``TX_CTRL``
     - RW
     - 0
     - bit 0 ENABLE
   * - ``0x064``
     - ``TX_KICK``
     - W
     - --
     - the kick key restarts the watchdog. Any other value gets PSLVERR
   * - ``0x068``
     - ``TX_CLEAR``
     - W
     - --
     - the clear key clears the fault and its cause bits. Any other value, or the key while a violation persists, gets PSLVERR
   * - ``0x06C``
     - ``TX_STATUS``
     - RO
     - 0
     - bit 0 BURST, 1 DUTY, 2 HV, 3 CODE, 4 WATCHDOG (cause bits), 8 FAULT, 9 VIOLATION
   * - ``0x070``
     - ``TX_DUTY_USED``
     - RO
     - 0
     - bits 23:0 duty estimate ``H + max on_c``
   * - ``0x074``
     - ``TX_LIMITS``
     - RO
     - --
     - bits 15:0 ``burst_max``, 17:16 ``hv_max``, 23:20 ``duty_blocks``, 31:24 ``duty_block_log2``
   * - ``0x078``
     - ``TX_DUTY_MAX``
     - RO
     - --
     - bits 23:0 ``duty_max``
   * - ``0x07C``
     - ``TX_WATCHDOG_TIMEOUT``
     - RO
     - --
     - bits 23:0 ``watchdog_timeout``

Two-chip cascade
~~~~~~~~~~~~~~~~

The cascade registers follow the rules of Two-chip cascade. In SINGLE role the
peer fields read 0. On a root the peer fields come from the leaf's status word,
and PEER_RUNNING reads 0. On a leaf, PEER_SYNCED and PEER_RUNNING come from the
root's status word, and the other peer fields read 0. On a leaf,
``STATUS.RUNNING`` is set while the leaf checks or plays an announced firing.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - contents
   * - ``0x080``
     - ``CASC_CTRL``
     - RW
     - bits 1:0 ROLE (0 SINGLE, 1 ROOT, 2 LEAF). A write while ``STATUS.RUNNING`` is set, or with ROLE 3, gets PSLVERR. An accepted write clears SYNCED and sends a command that waits for its swap back to validation
   * - ``0x084``
     - ``CASC_STATUS``
     - RO
     - bit 0 SYNCED, 1 LINK_UP, 2 PEER_SYNCED, 3 PEER_HEALTHY, 4 PEER_START_READY, 5 PEER_PENDING_VALID, 6 PEER_ACTIVE_VALID, 7 PEER_RUNNING, 15:8 peer active tag, 23:16 peer pending tag, 31:24 own active tag
   * - ``0x088``
     - ``CASC_CAUSE``
     - W1C
     - bit 0 LINK_LOSS, 1 PEER_UNHEALTHY, 2 FRAME_WINDOW, 3 SYNC_ERROR, 4 ANNOUNCE_LATE, 5 ANNOUNCE_ENTRY, 6 ANNOUNCE_TAG, 7 LEAF_DROP
   * - ``0x08C``
     - ``CASC_MISS_COUNT``
     - RO, write clears
     - root beam samples that added zero, 32 bits, saturating
   * - ``0x090``
     - ``CASC_DROP_COUNT``
     - RO, write clears
     - link frames that this chip's sender dropped, 32 bits, saturating

DMA
~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - contents
   * - ``0x100``
     - ``DMA_CTRL``
     - RW
     - bit 0 ENABLE, bit 1 DRAIN, bit 2 RESTART (write 1; reads 0). A restart also sets ``RING_PROD`` to 0
   * - ``0x104``
     - ``DMA_STATUS``
     - RO
     - bit 0 IDLE, 1 HALTED, 2 fetch error, 3 write-back error, 4 RESTARTING (a restart waits for the transfers in flight), 5 DONE_FETCHED (a fetched descriptor had DONE set)
   * - ``0x108``
     - ``RING_BASE_LO``
     - RW
     - ring address bits 31:5, bits 4:0 read 0
   * - ``0x10C``
     - ``RING_BASE_HI``
     - RW
     - bits 7:0 ring address bits 39:32
   * - ``0x110``
     - ``RING_SIZE_LOG2``
     - RW
     - bits 3:0, 1 to 12. A write of another value in bits 3:0 gets PSLVERR, and bits 31:4 are ignored
   * - ``0x114``
     - ``RING_PROD``
     - RW
     - bits 15:0 descriptors given by the host
   * - ``0x118``
     - ``RING_FETCH``
     - RO
     - bits 15:0 descriptors fetched
   * - ``0x11C``
     - ``RING_DONE``
     - RO
     - bits 15:0 descriptors written back
   * - ``0x120`` to ``0x130``
     - ``DROP_NOBUF``, ``DROP_OVERFLOW``, ``DROP_BRESP``, ``DROP_HALTED``, ``DROP_SIZE``
     - RO, write clears
     - drop counters, 32 bits, saturating
   * - ``0x134``
     - ``LINES_PUBLISHED``
     - RO, write clears
     - lines published
   * - ``0x138``
     - ``DROP_COMPOUND``
     - RO, write clears
     - compound groups cut (once per beam) and middle or last lines discarded, 32 bits, saturating

A write to ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE_LOG2`` while
``DMA_CTRL.ENABLE`` is set or ``DMA_STATUS.IDLE`` is clear gets PSLVERR. While
ENABLE is clear the DMA takes no new line and fetches no descriptor, and lines
count as ``DROP_HALTED``.

Receiver
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - contents
   * - ``0x800``
     - ``RX_CTRL``
     - RW
     - bit 0 TRACK (DC estimate tracking), bits 7:4 SHIFT
   * - ``0x804``
     - ``RX_STATUS``
     - RO
     - bit 0 LOCKED, bits 31:16 lanes in sync (one bit per lane)
   * - ``0x808``
     - ``RX_LOCK_INDEX``
     - RO
     - global index of the latest alignment
   * - ``0x80C``
     - ``LANE_ERROR_COUNT``
     - RO, write clears
     - lane events (resynchronizations and lost groups) of every lane, 32 bits, wrapping
   * - ``0x810``
     - ``RX_SAT_CLEAR``
     - W
     - any write clears every saturation counter
   * - ``0xA00 + 4c``
     - ``RX_DC[c]``
     - RW
     - bits 13:0 integer part of the DC estimate of channel ``c``, signed. A read returns the current estimate and bits 31:14 read 0
   * - ``0xC00 + 4c``
     - ``RX_SAT[c]``
     - RO
     - bits 15:0 saturation count of channel ``c``
