Implementation
==============

The block is implemented with the OpenROAD flow on ASAP7 from one configuration
(``syn/config.mk``) and one set of constraints (``syn/constraint.sdc``). ``make
synth`` synthesizes the full build unit by unit and times it, and ``make pnr``
lays out the reduced build unit by unit. Neither runs in CI.

Constraints
-----------

The constraints in ``syn/constraint.sdc`` give the ports of the block an input
and output delay of 700 ps (maximum) and 50 ps (minimum). A port between two
units gets half the period on each side, 1,175 ps as maximum input and output
delay, so that a path from one unit into the next fits in the 2,350 ps cycle
whenever both units meet their own constraints. For hold, the receiving unit
assumes 50 ps and the driving unit must hold its output for 50 ps (a minimum
output delay of -50 ps). With 0 ps on both sides, the clock tree step of
``szb_cdly_elem`` stopped at the flow's limit of hold buffers (1,035 inserted,
-11.4 ps left). The transmit codes and HV level from ``szb_txbf`` into
``szb_safe``, and the registered limits into ``szb_safe``, ``szb_seq`` and
``szb_cfg``, leave a register (or a few gates after one) and are checked in the
cycle in which the pulser is driven, so these ports get 700 ps on the receiving
side and 1,650 ps on the driving side. Half the period on each side failed
there: placed by ``make pnr`` and timed with estimated wires, ``szb_safe``
missed by 195.5 ps from the limits and 162.7 ps from the transmit codes, while
its paths between registers had +593.8 ps. A unit port that is a block port as
well (the lanes of ``szb_rxin``, the APB port and interrupt of ``szb_cfg``, the
AXI4 port of ``szb_dma``, the pulser outputs of ``szb_safe``) keeps 700 and 50
ps. The block registers ``safe_limits_i`` once, so no safety check starts at a
block port.

Synthesis at full size
----------------------

Synthesis at the full configuration is timed on data pins only, because resets
are unbuffered before placement. ``make synth`` synthesizes the units one by
one, maps the repeated coarse delay element, fine delay interpolator and slice
once, stitches the netlists into one netlist under ``szb_top`` and times it
whole at the slow corner. OpenSTA reads the stitched netlist with the
slow-corner libraries only, without the layout views and design database of the
flow. Each unit is then timed alone from the same netlists by
``syn/time_unit.sh``, with the constraints on its own ports.

Every unit row comes from the current ``syn/constraint.sdc`` and from RTL files
equal to those of 853b097. The stitched top row is older, from the RTL before
compounding with 700 ps on every unit port, because the stitched top of 853b097
could not be timed in the memory of its run (known issues). The units were
synthesized by ``make synth SYNTH_UNITS_ONLY=1``, with ``SYNTH_UNITS`` naming
them, while the RTL of the others was still changing. The rows marked 373f624
were synthesized from that commit, whose files of these units are the same as in
853b097, because the changes between the two touch only the delay generator, the
square-root primitive, the validator, the configuration unit, the sequencer and
the DMA. The other units were synthesized from files that ``diff -r`` found
equal to the ``rtl`` folder of 853b097. The top level logic was synthesized
alone (4 min 24 s), and ``make synth SYNTH_REUSE=1`` on 853b097 took these
netlists and stitched them under ``szb_top`` (369 s, most of it waiting for the
delay generator to finish), but OpenSTA was killed at 7.3 GB by the 7 GB memory
limit of the run before its first report. The run time is the wall time of the
unit's synthesis and then of its timing alone, on the shared machine at a load
average of 23 to 27, with up to three synthesis runs and two timing runs of this
flow at a time.

.. list-table::
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - flops
     - macros
     - worst setup slack
     - worst path
     - run time
     - measured by
   * - ``szb_top`` (stitched)
     - before compounding
     - 3,537,921
     - 360,297
     - 552
     - +43.0 ps
     - limits port into the block threshold of the safety limiter
     - not recorded
     - ``make synth``
   * - ``szb_seq``
     - 853b097
     - 1,728
     - 253
     - 0
     - +513.0 ps
     - ``list_rd_rsp_i[64]`` (list entry read) into the firing record register
       ``firing_o[101]``
     - 30 s and 10 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_seq``
   * - ``szb_sum``
     - 373f624
     - 31,782
     - 3,076
     - 0
     - +493.8 ps
     - ``part_line_i[45]`` (line record of the partial sums) into the gain
       registers of the depth gain curve (``gain_high_q``)
     - 9 min 26 s and 17 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_sum``
   * - ``szb_rxin``
     - 373f624
     - 272,569
     - 38,466
     - 0
     - +34.0 ps
     - ``time_i[33]`` (time base) through an inverter with 114 loads into the
       lane FIFO of lane 0 (``mem_q[3][100]``)
     - 26 min 11 s and 2 min 37 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_rxin``
   * - ``szb_dma``
     - 853b097
     - 53,342
     - 8,926
     - 16
     - +623.5 ps
     - ``fetch_beat_ready_i`` into the handed table count of the fetch
       (``table_handed_q[15]``)
     - 5 min 24 s and 15 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_dma``
   * - ``szb_cfg`` with ``szb_valid``
     - 853b097
     - 246,912
     - 29,219
     - 24
     - +174.5 ps
     - ``duty_used_i[1]`` into the duty total of a swap in the validator
       (``swap_total_q[33]``)
     - 41 min 25 s and 39 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_cfg``
   * - ``szb_txbf``
     - 373f624
     - 109,240
     - 11,269
     - 0
     - +63.5 ps
     - ``wait_q[7]`` of group 5 through the OR of the 16 groups into ``hv_o[0]``,
       which has 700 ps of the period (1,650 ps output delay)
     - 21 min 12 s and 1 min 25 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_txbf``
   * - ``szb_iqd``
     - 373f624
     - 93,208
     - 8,249
     - 0
     - +553.5 ps
     - input register ``in_q[327]`` through the NCO mix into ``mix_q`` of the FIR
       of beam 3
     - 34 min 12 s and 1 min 38 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_iqd``
   * - ``szb_safe``
     - 373f624
     - 44,118
     - 5,952
     - 0
     - +43.0 ps
     - ``limits_i[72]`` (limits port, 700 ps input delay) into the block
       threshold (``threshold_q[28]``)
     - 79 min 27 s and 25 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_safe``
   * - ``szb_dgen``
     - 853b097
     - 557,823
     - 98,075
     - 0
     - +295.9 ps
     - ``time_i[0]`` (time base) into the relative time register ``rel_q[31]``
     - 61 min 2 s and 1 min 5 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_dgen``
   * - ``szb_fdly``
     - 373f624
     - 1,144,410
     - 63,402
     - 0
     - +439.0 ps
     - ``win_valid_i`` (window valid of the coarse delay) into the tap select
       registers of every slice (``select_q[30]``)
     - 3 min 24 s for the interpolator, 1 min 18 s for the slice and 47 s for the
       rest, and 46 min
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_fdly``
   * - ``szb_cdly``
     - 373f624
     - 1,157,717
     - 115,574
     - 512
     - +363.6 ps
     - ``dly_line_i[1]`` (line record) through the position compare into
       ``control_q[105]`` (one of the 32 control copies, 32 loads)
     - 57 s for the element and 1 min 27 s for the rest, and 7 min 46 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_cdly``
   * - ``szb_cmp``
     - 373f624
     - 14,912
     - 3,464
     - 64
     - +1,071.5 ps
     - output register ``beam_o`` of beam 0 to its port, which has 1,175 ps
       output delay
     - 1 min 38 s and 11 s
     - ``make synth SYNTH_UNITS_ONLY=1``, ``syn/time_unit.sh szb_cmp``

The stitched top of the RTL before compounding met 425 MHz before placement,
timed by OpenSTA within a 16 GB memory limit. Its ten worst paths all started at
the limits port of the safety limiter, which then carried the 700 ps input delay
of the constraints, and ended in the limiter's block threshold, history sum and
burst counters (+43.0 to +70.5 ps).

Every unit meets 425 MHz timed alone. In the run before this one, on the RTL of
35671fc, the configuration unit and the DMA missed on paths that ran through
gates only from an input port to an output port, which the half-period budgets
leave no time: ``tx_fault_i`` into ``tx_kick_o`` and ``tx_clear_o`` (-248.7 ps)
and ``group_open_i`` into ``swap_req_o`` (-16.3 ps) in the configuration unit,
the fetch request valid into ``fetch_ack_o`` (-141.9 ps) and the compound drop
inputs into ``line_drop_o`` (-107.8 ps) in the DMA. The sequencer missed in the
same way in its layout below. These paths are now broken by registers in the
RTL. The sequencer registers its holdoff, fault, bank valid and swap request
inputs, the commit logic registers ``group_open_i``, the registers unit
registers ``tx_violation_i`` and decodes the kick and clear apart from the RUN
refusal, and the DMA registers its fetch request valid and its ``line_done_o``,
``line_drop_o`` and ``halt_o`` events. The cycles that moved at the block ports
are given in the specification (firing timeline, watchdog and DMA events). A
search of both builds elaborated by Yosys, each unit kept whole, that followed
every input bit through the combinational cells to the outputs and stopped at
flip-flops and synchronous RAM reads, found the paths above, plus the AXI
response into ``line_done_o``, ``line_drop_o`` and ``halt_o`` of the DMA and
``tx_violation_i`` into ``tx_kick_o`` and ``tx_clear_o``, and none in the other
units. It found none after the change. The search is not part of the project,
because the unit timing of ``make synth`` finds such a path. The reduced top has
not been laid out again since. After the change the 55 reduced cases that
commit, cut, stop, fault, fetch or drop (``top_commit_*``, ``top_cmp_*``,
``top_tx_*``, ``top_tb_*``, the host stall, drop and lane cases of
``dv/tests/tests.list``) passed, with every swap of a default commit at the
first boundary after its pass, at worst 10,084 cycles after it in a PRI of
10,240 (``commit_reject_queued``), 0 mixed-bank lines and 0 skipped firings
(``python3 dv/run_tests.py --list <those lines> --jobs 2``). The full-build
cases were not run again.

The coarse delay registers a copy of every control that enters its elements for
each group of four elements (32 copies), decoded one cycle ahead from the time
base and the record, so that no control net reaches more than four elements. The
largest control fanout left is 113 loads, on one copy. Before the copies, the
stitched top missed 425 MHz by 20,214 ps and the coarse delay alone by 18,057.5
ps, on two nets that fanned out into all 128 elements (2,818 and 1,664 loads).
The copies cost 4,237 flops.

The worst path of the fine delay timed alone runs from its window valid input
through one OR gate with 128 loads in all 16 slices (250 ps), because each slice
is mapped once and the net is left unbuffered between them, and then into the
tap select registers. Its timing alone took 46 min, against 7 min 46 s for the
coarse delay of the same size.

The worst path of the delay generator runs from the time base input into the
relative time of the exact points (+295.9 ps). Its path from the reciprocal
scale into the high products of the exact delay, the worst one in the run before
the shared square root, is the ninth (+490.8 ps).

The safety limiter meets 425 MHz with its block maximum restructured: the
compare of each channel with the maximum and its OR over the 128 channels run
beside the checks instead of after the drive, and both block-end sums are formed
from registers and only selected, so the violating cycle is still never driven
(no added latency). Its worst path starts at the limits port, which the unit
sees with a 700 ps input delay, while the block registers ``safe_limits_i`` once
before it.

The 64 macros of ``szb_cmp`` are its four accumulators of 16,384 x 40 bits, 16
``fakeram7_2048x39`` each. Timed alone, its worst path is an output register to
its port, which leaves the 1,175 ps of the port budget and 1,071.5 ps of slack.
