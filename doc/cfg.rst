Configuration unit design notes
===============================

``szb_cfg`` is the APB4 subordinate of the block. It holds the control,
commit and status registers, forwards the DMA and receiver regions to their
units, owns both banks (an image RAM and a list RAM each), runs the commit
queue with the validator, and streams each firing's setup over the load bus.
The registers, the image layout and the commit rules seen by the host are
given in the specification (Registers, and Bank images and firing lists).
These notes describe how the unit is built and the choices that the
specification leaves open.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``szb_cfg``
     - top level, validator instance, inactive bank arbitration, list read port of the sequencer
   * - ``szb_cfg_apb``
     - APB4 access sequencing, address decoding, window read-modify-write, register bus forwarding
   * - ``szb_cfg_regs``
     - registers ``0x000`` to ``0x0FF``, interrupt status and enable, counters, RUN and STOP pulses
   * - ``szb_cfg_commit``
     - commit queue, command sequencing, table fetch writer, swap, holdoff and active bank state, result
   * - ``szb_cfg_loader``
     - setup load bus from the active image
   * - ``szb_cfg_banks``
     - two image RAMs (``ImageWords`` x 32) and two list RAMs (4,096 x 64), routed by the active bank bit

The active bank's image RAM is read only by the loader and its list RAM only
by the sequencer. The inactive RAMs are given, in this order, to the validator
while it runs, to the executing command (fetch writes and the read of the list
length), and otherwise to the APB windows. No write path reaches the active
bank.

APB access
----------

Every access is registered before it is decoded, so each one inserts wait
states (access-phase cycles with ``PREADY`` low). The unit test checks the
counts below.

.. list-table::
   :header-rows: 1

   * - access
     - wait states
   * - any address in ``0x000`` to ``0x0FF``
     - 4
   * - an address outside every region, or a window access while locked
     - 2
   * - image window read
     - 4
   * - image window write, all strobes set
     - 3
   * - image window write with a strobe clear, any list window write
     - 5
   * - DMA or receiver register
     - 2 plus the cycles for which the request is held (at least 1)
   * - DMA or receiver register write with a strobe clear
     - 3 plus the cycles for which the read and the write are held

The list RAM is 64 bits wide, so every list window write is a
read-modify-write of the whole entry. A write to the DMA or receiver region
with a strobe clear is sent to the unit as a read followed by a full-word
write of the merged value, because the register bus has no byte strobes. The
two low address bits are ignored in the control region and the windows, while
the DMA and receiver units refuse an address with either bit set. ``PPROT`` is
ignored.

A ``COMMIT`` or ``CTRL`` write takes its fields with the byte strobes applied,
so a field whose byte strobe is clear reads as zero. A write to a register
marked "write clears" clears it whatever the data and strobes. A write to a
read-only register is refused. Reads of ``CTRL`` and ``COMMIT`` return zero.
The counters ``REFUSED_COUNT``, ``COMMIT_FULL_COUNT``, ``SUM_SAT_COUNT`` and
``CMP_SAT_COUNT`` saturate at ``0xFFFFFFFF``. ``CMP_SAT_COUNT`` adds every bit
of ``cmp_sat_i`` in a cycle, and any of them sets ``STICKY.CMP_SAT``.

A ``CTRL`` write with both bits set sends only the STOP pulse. A STOP written
while ``running_i`` is high is held as waiting until ``running_i`` falls, and
a RUN written in that time is refused. Every access inserts wait states, so
the sequencer has taken one pulse before the next ``CTRL`` write is decoded.

Commit queue
------------

A ``COMMIT`` write that finds a free place is queued in the same cycle, with
the fetch registers as they stand. The command runs its steps in order:
size check, image fetch, list fetch, validation, a one-cycle read of the list
length (image word 3), and the pending swap. A fetch of zero words or zero
entries is skipped. A fetch that is too long fails with ``FETCH_ERROR``
before any request is made, so neither RAM is touched.

The fetch writer holds one 128-bit beat and writes it as four image words or
two list entries in consecutive cycles. It takes the next beat in the cycle of
the last write, so it accepts at most one beat every four cycles (image) or
every two cycles (list). Words beyond the requested count in the last beat are
not written. After ``fetch_error`` the
writer writes nothing more, takes the remaining beats and discards them, and
the command fails with ``FETCH_ERROR`` at ``fetch_done``.

When the executing command swaps or fails, the waiting command moves up at
the same edge and starts in the next cycle. A ``COMMIT`` write decoded in the
cycle in which the executing command ends still finds the queue full and is
refused.

Locks
-----

From the edge that queues a command until the edge that ends its swap or
fail cycle, every access to the image and list windows is refused with
``PSLVERR``, reads included, because the validator and the fetch writer own
the RAM port. Because a command only starts from a ``COMMIT`` write, or from
the waiting place while the lock is already held, no window access can be in
progress when the lock is taken.

Swap and holdoff
----------------

``swap_req_o`` rises three cycles after the validator's pass. The sequencer
acknowledges in the cycle after the boundary cycle and answers the request of
the boundary cycle, so a pass from two cycles before the boundary cycle on
swaps at the following boundary. The swap takes place in the cycle of
``swap_ack_i``, or at once while ``seq_idle_i`` is high and the
loader is not streaming, except in the cycle of a ``run_req_o`` pulse and the
cycle after it, in which the sequencer may be leaving idle. The active bank
bit, ``BANK_VALID`` and the list length change at the edge that ends that
cycle, and the result is posted at the same edge.

For a command with the GROUP bit the request is also held low in the cycle
after one with ``group_open_i`` high, so the sequencer acknowledges it only at
a boundary with no group open. The open group changes only at boundaries and
announcements, so the registered copy is exact at every boundary. ``STATUS.SWAP_PENDING`` shows the pending swap either way.
On a single chip or a root, the commit logic counts the boundaries from the
duty estimate that the validator checked, and runs the validation again when
the latest swap of the check passes without the swap. That is the second
boundary for a default command and the 17th for a GROUP command. The GROUP bit
of the executing command goes to the validator as ``group_swap``, except on a
leaf, which gives it clear.

The holdoff is set by reset and by any change of ``probe_id_i``. The swap
releases it only if the probe has not changed since the command's validation
started. A bank validated against a probe that changed before its swap is
still swapped in, and the holdoff stays set until a later commit swaps.

Cascade control
---------------

The role register, ``CASC_CAUSE``, the cascade counters and the RUN rule of a
root sit in the register block. The commit logic keeps the active tag (the tag
of the command of the latest swap, with ACTIVE_VALID) and shows a command that
waits for its swap as the pending tag. A write of ``CASC_CTRL`` sends such a
command back to validation, which is how it clears the pending state, and the
command becomes pending again when it passes.

A root raises ``swap_req_o`` only while the leaf's latest status, registered
once, shows PENDING_VALID with the tag of the executing command, so the
sequencer acknowledges the swap at the first boundary after the root holds
both. The acknowledge answers the request of the boundary cycle, as for a
single chip. A leaf ignores the GROUP bit and swaps only when the sequencer
acknowledges an announced boundary of its pending tag, or while it is idle and
the root's status shows RUNNING clear. It never runs the validation again
because a boundary passed. It keeps two cover bits instead, one for its next
boundary and one for the boundary after it. The pass sets both when no
boundary has come since its estimate and only the first when one has, every
boundary moves the second into the first, and four cycles after a boundary
both take the validator's ``swap_ok``. A leaf shows PENDING_VALID and raises
``swap_req_o`` only while the bit of its next boundary is set, which is the
rule of Duty across a swap on a leaf in :doc:`validation`. The leaf's loader
reads its own active bank, while the line tag carries the bank of the
announcement.

A leaf checks an announcement of its pending tag against the pending list.
The sequencer then marks its list read, and the configuration unit serves it
from the inactive list port, which no command, window or validator uses while
a command waits for its swap.

The causes that stop a running root (LINK_LOSS, PEER_UNHEALTHY, FRAME_WINDOW
and SYNC_ERROR) drive ``casc_stop_o`` one cycle after their bit is set, and
``casc_abort_o`` and ``casc_fault_o`` with it when the leaf's status shows a
holdoff or a fault. The sequencer takes them as it takes a STOP, a holdoff and
a transmit fault. PEER_UNHEALTHY is set in every cycle in which a running
root sees the leaf's status show a fault, a holdoff, a cascade error or no
SYNCED, and CASCADE (``IRQ_STATUS`` bit 9) by every cause event.

The leaf's status word is registered from SYNCED, ``TX_STATUS.FAULT``,
``STATUS.HOLDOFF``, the OR of ``CASC_CAUSE``, the tags, and START_READY, which
is ACTIVE_VALID with the sequencer's quiet count of a whole duty window since
the boundary that would have followed the leaf's last played firing.

Status and interrupts
---------------------

Each ``IRQ_STATUS`` bit is set by a one-cycle event and cleared by writing 1.
An event in the cycle of the clearing write wins. ``irq_o`` is registered and
follows the status one cycle later. The sources that are not pulses at the
port are these:

.. list-table::
   :header-rows: 1

   * - bit
     - set by
   * - ``COMMIT_DONE``
     - the swap of a passed command
   * - ``COMMIT_FAIL``
     - the fail of a command
   * - ``TX_FAULT``
     - a rising edge of ``tx_fault_i``
   * - ``HOLDOFF``
     - a change of ``probe_id_i`` (not reset)

``STATUS.DELAY_RANGE`` shows the sticky bit, and ``STATUS.TX_FAULT`` shows
``tx_fault_i``. ``COMMIT_RESULT.VALID`` is set by the first result after reset
and stays set.

Setup load
----------

At ``firing_i.valid`` the loader reads the active image one word per cycle:
words 16 to 255, then the transmit profile named by the firing to load
addresses 256 to 383, then the receive profile to 384 to 447. The first word
is on ``load_o`` three cycles after ``firing_i.valid``, the 432 words follow
without gaps, and ``load_done_o`` is high in the cycle after the last word,
435 cycles after the firing (under the 640 cycles of 64 frames). The profile
indices are taken modulo the build's capacity, which the validator already
guarantees.

The sequencer's list read answers exactly two cycles after the request from
the bank that was active when the request was made.

Verification
------------

``make -C dv/unit/cfg test`` builds the unit test for the full and the reduced
build with Verilator and runs it. It drives the APB port from a manager model,
answers table fetches from a host memory model with random gaps, plays the
sequencer's boundary (swap acknowledge, list read, firing) and checks every
load word and list entry against its own model of both banks. Bank images and
CRCs are built in the testbench by a byte-wise CRC-32 that is checked against
the standard check value. By default the test runs with ``szb_valid``;
``VALID=double`` runs it with the test double in ``dv/unit/cfg``, which checks
only the magic, both CRCs, the header counts, the list length and the probe.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - reset values and refused accesses
     - ``ID``, ``BUILD``, ``STATUS`` after reset, RUN refused under the holdoff and RUN with STOP taken as a STOP, unlisted addresses, ``REFUSED_COUNT``
   * - window writes and reads
     - partial strobes on both windows, the last image word, the window end of the reduced build, wait states
   * - random window traffic
     - 400 random reads and writes with random strobes against the bank model
   * - register forwarding
     - DMA and receiver reads and writes, merge of a partial write, unit error
   * - commit pass and swap while idle
     - result, status, list length, interrupt, first firings from the new bank
   * - image and list fetch in one command
     - two fetches, swap held until a boundary, loads from the new bank
   * - pass in the acknowledge cycle of a boundary
     - no swap at that boundary, swap at the next, a commit written in the cycle of a line end and of an acknowledge
   * - acknowledge cycle in which the swap request rises (pass two cycles before the boundary cycle)
     - no acknowledge at that boundary, request still pending, swap at the next
   * - failing commits
     - ``BAD_MAGIC``, ``BAD_IMAGE_CRC``, ``BAD_LIST_CRC``, active bank untouched
   * - waiting command behind a failing one
     - both results in order, third commit refused and counted
   * - windows locked during validation (DR-09)
     - list and image writes refused during validation and while the swap waits, list unchanged after the swap
   * - probe change
     - holdoff and its interrupt, RUN refused, ``BAD_PROBE``, release by a matching commit
   * - fetch errors
     - RRESP error reported early and after the last beat, image and list fetches too long with no request made
   * - short fetches
     - words and entries beyond the requested count left unchanged
   * - probe change while a swap is pending
     - swap taken, holdoff kept
   * - full-length list replaced
     - two lists of 4,096 entries committed in turn
   * - reset in a command
     - APB access in the first cycle after reset, state after reset, commit after reset
   * - status and counters
     - sticky bits, ``SUM_SAT_COUNT``, ``FIRING_COUNT``, ``DELAY_RANGE`` and ``TX_FAULT`` status and interrupts, ``IRQ_ENABLE`` masking
   * - RUN with STOP, RUN while a STOP waits
     - a write with both bits sends only STOP, a RUN after a STOP and before RUNNING clears is refused and counted, a RUN after RUNNING clears is taken
   * - GROUP commit
     - ``STATUS.GROUP_OPEN``, no swap request at three boundaries with a group open, swap at the first boundary after it closes
   * - compound saturations
     - ``CMP_SAT_COUNT`` adds every beam of a cycle, ``STICKY.CMP_SAT``, clearing both
   * - transmit safety registers
     - one kick and one clear per accepted key, wrong keys and strobes refused, a clear refused for a violation in the cycle before its access and in its access cycle, and taken for one after it, RUN refused under a fault

``tb_cfg_commit`` drives the commit logic alone with a validator that answers
after a fixed time. It checks the swap at the first and second boundary, the
check run again after the second, the boundary just before and just after the
checked duty estimate, the idle swap, and for the GROUP bit the swap held
while a group is open, the swap at the 17th boundary, the check run again
after the 17th, the idle swap and the ``group_swap`` level at each start. It
also checks that codes 16 and 17 are posted whole.

``tb_seq`` drives the sequencer alone with a list model. Besides the timing
of RUN, STOP, swaps and the duty wait, it checks the compound position of
every announcement, ``group_open`` after each announcement and at the next
boundary, one cut at the boundary of a STOP, a fault, the holdoff, a lost
bank and a swap with a group open, no cut with no group open or at reset, and
that a run after a cut starts at entry 0. A swap request and a holdoff raised
in the cycle after the boundary cycle take effect at the following boundary,
the holdoff after one more firing, which is flagged.

``tb_casc`` connects ``szb_cfg`` with the validator test double to
``szb_seq`` in the reduced build and plays the other chip's link unit: the
peer statuses, the link state, the cause events, the missed beams and dropped
frames, and the leaf's announcements, which it builds from its own model of
both lists. It keeps its own time base, restarted SyncLatency cycles after each
sync edge, and takes every expected value from its models and the cascade
rules.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - role register
     - SINGLE after reset, ROLE 3 refused, RUN on a leaf refused, role write refused while a root runs and while a leaf plays
   * - sync
     - no restart in SINGLE role, restart of an idle leaf to frame 0 slot 0 in cycle ``e + 4`` with ``restart_o``, SYNCED set by the restart and cleared by a role write, a periodic edge while running with no error, a misplaced edge with SYNC_ERROR and SYNCED clear
   * - tags and swaps
     - idle swap of a leaf and of a root, active tag in ``CASC_STATUS`` and the leaf's status word, pending tag held while the root runs, cleared by a role write and never shown by a failing revalidation, tags cleared by reset, START_READY of a leaf that played nothing, and of one whose last firing's next boundary lies a duty window (rounded up to whole frames) behind
   * - leaf announcements
     - play of the active tag with the announced number, start frame, bank and entry, swap at the boundary of the pending tag, an announcement in the deadline frame played and one a frame later refused with ANNOUNCE_LATE, a differing entry and an index past the list with ANNOUNCE_ENTRY, an unknown tag with ANNOUNCE_TAG, the CASCADE interrupt
   * - root
     - RUN refused for each unmet condition and counted, announcements of every firing with index, entry, number, start frame, bank and tag, no swap while the leaf shows another pending tag and a swap once it shows the same, announcements at entry 0 with the new tag after it
   * - cascade stops
     - a misplaced sync edge, a leaf fault (with TX_FAULT) and a link loss each stop the root at the next boundary with no announcement there and flag the firing in flight
   * - counters and reset
     - ``CASC_MISS_COUNT`` and ``CASC_DROP_COUNT`` and their clearing writes, a reset while running with an APB access in the first cycle after it

``tb_seq_commit`` connects the sequencer to the commit logic as ``szb_cfg``
and ``szb_top`` do, with a list model for each bank and a validator that
passes after a fixed time. A default command that passes in the middle of a
group swaps at the next boundary and cuts the group there. A GROUP command
that passes after a first entry swaps at the boundary after the group's last
entry, and six GROUP commands issued after first, middle and single entries
swap without a cut and with one check each. The test then checks the whole
record: boundaries a PRI apart, every firing from the bank active at its
boundary in list order, entry 0 after each swap, and a cut exactly where a
swap meets an open group. It ends with a GROUP command that swaps at once
after a STOP.

``tb_leaf_duty`` drives the commit logic of a running leaf alone, with a
validator model whose swap margin follows a duty estimate that the test
drives, and plays the leaf's boundaries with the announcement check of the
sequencer. In every cycle of a wait it compares PENDING_VALID and the swap
request with its own reference of the rule. It checks a margin lost at a
boundary and regained at a later one with one validation, an announcement of
the pending tag refused without a covering check, the swap at a covered
boundary, the cycle of the estimate that a boundary's check takes, a boundary
four cycles before the pass, and a leaf that passes late in firing ``j`` while
the root swaps at ``j + 2``, with and without a margin at ``j + 1``.

The six testbenches take their clock, watchdog and ``step`` task from
``tb_unit_common.svh`` and their checks from ``dv/unit/szb_unit_check.svh``.
``tb_cfg`` and ``tb_casc`` also share the register map, the generator, the CRC
and the APB manager of ``tb_cfg_access.svh`` and the instance of ``szb_cfg`` in
``tb_cfg_dut.svh``.
Each counts the checks it makes and passes only when it made at least one and
counted no error. A fault that leaves nothing to check stops the run at once
as a failure. Such faults are the watchdog and, in ``tb_cfg``, an APB access
that is never ready and a commit result or status bit that never arrives.
