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

Only the top level's own ``rst_ni`` and ``probe_id_i`` pins are untimed (a
false path from each), because they are asynchronous and go through the reset
synchronizer and the probe synchronizer. Every reset inside the block, the
block reset and the restart reset of the slot-scheduled units alike, is the
output of a synchronizer flop released on a clock edge, so the reset input of a
unit or part is budgeted like any other input (1,175 ps maximum and 50 ps
minimum), and the placed designs check recovery and removal at every flop's
reset pin. ``syn/reset_checks.tcl`` reports the worst recovery and removal
slack apart from setup and hold, with the number of reset pins that no check
reaches, and ``syn/pnr_report.py`` fails a part on a negative slack or an
untimed reset pin.

A part laid out inside its unit, such as ``szb_fdly_logic`` or
``szb_fdly_interp``, has pins that are not ports of the unit. Half the period
on each side would fail a path that runs through a few gates on both sides of
such a pin, so ``make pnr`` budgets these pins from the timing of the whole
unit. Before the synthesis stage of a part, ``syn/part_budget.py`` cuts the
whole unit from the same netlist and times it with OpenSTA at the slow corner
with an ideal clock (``syn/part_budget.tcl``). At each pin it takes the latest
arrival and the earliest required time over every instance of the pin's
module, for rising and falling data apart, and the midpoint of the two becomes
the time by which the driving side must deliver and from which the receiving
side may assume its input. The transitions are kept apart because a path that
inverts between two pins would otherwise take the later of the two arrivals at
the first pin. Each side thus gets half of the slack of the path, and every
instance of a repeated module shares one budget. A pin wired straight to a
port of the unit takes the budget of that port, and a pin with no timed path
keeps half the period. An input that is constant in the whole unit gets a
maximum input delay of 50 ps, because its value never changes, and an output
that nothing in the unit reads gets an output delay of 0 ps, because no path
ends there. The minimum delays stay at 50 ps and -50 ps. Note that a wire that
only passes through a part, from one module cut off to another, gets no time
in that part, so the flow's port buffers on such a wire miss by their own
delay. The budget is written to ``budget.tcl`` in the folder of the part, and
the constraints read the file that ``SZB_PART_BUDGET`` names. A part whose
budget cannot be made fails.

Synthesis at full size
----------------------

Synthesis at the full configuration is timed on data pins only, because resets
are unbuffered before placement, so recovery and removal are checked only on
the placed parts of ``make pnr``. ``make synth`` synthesizes the units one by
one, maps the repeated coarse delay element, fine delay interpolator and slice
once, stitches the netlists into one netlist under ``szb_top`` and times it
whole at the slow corner. OpenSTA reads the stitched netlist with the
slow-corner libraries only, without the layout views and design database of the
flow. Each unit is then timed alone from the same netlists by
``syn/time_unit.sh``, with the constraints on its own ports.

The rows come from one run of ``make synth`` on 5235857, apart from two units
synthesized and timed alone with the RTL of this version: ``szb_iqd``
(``make synth SYNTH_TOP=szb_iqd`` on 7b48790, 8 min) and ``szb_cfg`` with its
validator (``make synth SYNTH_TOP=szb_cfg`` on f965162, 7 min). The RTL of
5235857 differs from this version's in the demodulator, the validator, the
delay generator, which now registers every signal between its parts, and the
interpolator table of the fine delay. The ``szb_dgen`` and ``szb_fdly`` rows
and the stitched top are those of 5235857 and were not synthesized again.
The run of 5235857 took 98 min on the shared eight-core machine with layouts
beside it, and the kernel stopped its timing of the stitched top, which takes
about 10.5 GB, for lack of memory, so ``make synth SYNTH_REUSE=1`` timed the same
netlists again (90 min, 4 min of it for the top and most of the rest for
``szb_fdly`` alone).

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
     - 5235857
     - 3,585,789
     - 376,758
     - 623
     - +512.5 ps
     - a control register of the coarse delay (``control_q[127]``) through the
       back read address into the ring macros of element 0
     - 98 min synthesis, 4 min timing
     - ``make synth``, timing again with ``SYNTH_REUSE=1``
   * - ``szb_seq``
     - 5235857
     - 4,681
     - 848
     - 0
     - +572.0 ps
     - an input into a register; no input reaches an output through logic
     - in ``make synth``
     - ``make synth``
   * - ``szb_casc``
     - 5235857
     - 23,190
     - 4,026
     - 0
     - +651.4 ps
     - ``role_i`` into the frame words of the receiver (``entry_beams_o``)
     - in ``make synth``
     - ``make synth``
   * - ``szb_sum``
     - 5235857
     - 33,488
     - 3,451
     - 0
     - +523.7 ps
     - ``part_line_i[45]`` (line record of the partial sums) into the gain
       registers of the depth gain curve (``gain_high_q``)
     - in ``make synth``
     - ``make synth``
   * - ``szb_rxin``
     - 5235857
     - 275,013
     - 38,466
     - 0
     - +12.3 ps
     - ``time_i[33]`` (time base) through the pop-slot decode into the lane FIFO
       of lane 9 (``mem_q[4][100]``)
     - in ``make synth``
     - ``make synth``
   * - ``szb_dma``
     - 5235857
     - 54,910
     - 8,990
     - 19
     - +584.2 ps
     - ``fetch_beat_ready_i`` (the configuration unit takes a table beat) into
       the count of table beats handed over (``table_handed_q[14]``)
     - in ``make synth``
     - ``make synth``
   * - ``szb_cfg`` with ``szb_valid``
     - f965162
     - 121,802
     - 17,893
     - 28
     - +516.6 ps
     - the APB address register into ``tx_clear_o``
     - 7 min
     - ``make synth SYNTH_TOP=szb_cfg``
   * - ``szb_txbf``
     - 5235857
     - 110,379
     - 11,271
     - 0
     - +550.0 ps
     - the waveform port turn (``turn_q[1]``) into the remaining count of group
       14 (``remain_q[51]``); the registered HV level leaves its register with
       +610.9 ps to the port
     - in ``make synth``
     - ``make synth``
   * - ``szb_iqd``
     - 7b48790
     - 92,335
     - 8,169
     - 0
     - +506.9 ps
     - input register ``in_q[327]`` through the NCO mix into ``mix_q`` of the
       filters of beam 2
     - 8 min
     - ``make synth SYNTH_TOP=szb_iqd``
   * - ``szb_safe``
     - 5235857
     - 44,118
     - 5,952
     - 0
     - +43.0 ps
     - ``limits_i[72]`` (limits port, 700 ps input delay) into the block
       threshold (``threshold_q[28]``)
     - in ``make synth``
     - ``make synth``
   * - ``szb_dgen``
     - 5235857
     - 556,846
     - 98,115
     - 0
     - +297.6 ps
     - ``time_i[0]`` (time base) into the relative time register ``rel_q[26]``
     - in ``make synth``
     - ``make synth``
   * - ``szb_fdly``
     - 5235857
     - 1,168,986
     - 63,466
     - 0
     - +439.0 ps
     - ``win_valid_i`` (window valid of the coarse delay) into the tap select
       registers of every slice (``select_q[30]``)
     - in ``make synth``
     - ``make synth``
   * - ``szb_cdly``
     - 5235857
     - 1,093,215
     - 116,470
     - 512
     - +365.5 ps
     - ``dly_line_i[5]`` (line record) into the element control registers (``control_q[1080]``)
     - in ``make synth``
     - ``make synth``
   * - ``szb_cmp``
     - 5235857
     - 14,765
     - 3,464
     - 64
     - +1,071.5 ps
     - output register ``beam_o`` of beam 0 to its port, which has 1,175 ps
       output delay
     - in ``make synth``
     - ``make synth``

The stitched top meets 425 MHz before placement with +512.5 ps. Its ten worst
paths run from the control registers of the coarse delay through the address of
a read behind the window into the ring macros. The limits port is registered
once inside the block, so the 700 ps input delay that ``szb_safe`` sees on its
own ports is not a path of the stitched top.

Every unit meets 425 MHz timed alone. A path that runs through gates only
from an input port of a unit to an output port gets no time from the
half-period budgets, so the sequencer drives its four role-dependent outputs
(``casc_running_o``, ``swap_ack_o``, ``list_rd_pending_o`` and the group cut)
from a copy of the role registered one cycle after ``szb_cfg_regs``. A role
write is taken only while the sequencer is idle, and three of the outputs act
only in states that a role write never meets, so they are unchanged at the
ports. ``casc_running_o`` follows the old role in the cycle after a change,
which the link unit ignores because it restarts in that cycle. For the same
reason the coarse delay takes the restart itself and drops the element vector
of a restart cycle inside the unit, where the top level used to gate its valid
between two units. To avoid other such paths, the sequencer registers
its holdoff, fault, bank valid and swap request inputs, the commit logic
registers ``group_open_i``, the registers unit registers ``tx_violation_i``
and decodes the kick and clear apart from the RUN refusal, and the DMA
registers its fetch request valid and its ``line_done_o``, ``line_drop_o`` and
``halt_o`` events. The cycles that these registers add at the block ports are
given in the specification (firing timeline, watchdog and DMA events).

The coarse delay registers a copy of every control that enters its elements for
each group of four elements (32 copies), decoded one cycle ahead from the time
base and the record, so that no control net reaches more than four elements.
Without the copies two control nets would fan out into all 128 elements (2,818
and 1,664 loads).

The worst path of the fine delay timed alone runs from its window valid input
through one OR gate with 128 loads in all 16 slices (250 ps), because each slice
is mapped once and the net is left unbuffered between them, and then into the
tap select registers. Its timing alone took 41 min. One interpolator timed
alone (15,907 cells, ``syn/time_unit.sh szb_fdly_interp``) has +707.3 ps,
from its phase input into the coefficient registers of the table lookup.

The worst path of the delay generator runs from the time base input into the
relative time of the exact points (+297.6 ps).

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

Layout of the reduced top
-------------------------

``make pnr`` synthesizes the reduced top once and lays out every unit, or
every distinct part of a unit, cut from that one netlist with
``syn/extract_unit.py``. The units and the sub-modules that are laid out apart
are kept as modules (``kept_units`` in ``syn/pnr.sh``). A second synthesis of
unchanged RTL does not always give the same gates, so a layout counts only for
the netlist it was cut from, and the summary of ``make pnr`` names the RTL
commit of each part's netlist.

The layouts of this version come from two netlists synthesized by ``make
pnr``, each named with its RTL commit in the layout table of the README:
f965162 (510,434 cells and 99 macros, in 29 min), which holds the RTL of this
version, for the parts of the validator, the delay generator, the fine delay
and the configuration unit, and 496bfe5 (507,589 cells, in 30 min) for the
parts of the units whose RTL is the same in both. Parts that were not laid out
again keep the figures of earlier netlists, and the table says so. The
validator's wave wrapper (``szb_valid_wave``, 1 cell around the pair and
transmit-wave parts) is cut from ``szb_valid_logic`` and is not a part of its
own, so no layout holds it.

.. list-table::
   :header-rows: 1

   * - unit
     - parts (cells as cut from the reduced netlist of f965162)
   * - ``szb_seq``, ``szb_safe``, ``szb_sum``, ``szb_casc``, ``szb_txbf``,
       ``szb_rxin``, ``szb_cmp``, ``szb_dma``
     - 4,812, 8,942, 17,311, 16,561, 16,759, 26,583, 6,474 (8 macros), 33,299
       (11 macros), each whole (cut from the netlist of 496bfe5)
   * - ``szb_cfg`` with ``szb_valid``
     - ``szb_cfg`` with its validator cut off (8,339 and 12 macros),
       ``szb_valid_logic`` (7,929), ``szb_valid_head`` (1,016),
       ``szb_valid_list`` (3,327 and 1 macro), ``szb_valid_rx`` (4,533),
       ``szb_valid_tx`` (4,330), ``szb_valid_duty`` (8,277),
       ``szb_valid_geom`` (19,660), ``szb_valid_pair_logic`` (28,154 in the
       netlist of 3689434), its square root ``szb_valid_pair_root`` (3,952),
       ``szb_valid_txwave`` (4,417 and 3 macros)
   * - ``szb_dgen``
     - ``szb_dgen_logic`` (13,191), ``szb_dgen_exact_logic`` (27,011),
       ``szb_dgen_sqrt`` (the one lane, 5,497), ``szb_dgen_interp`` (slice 0
       of 2, 11,175), ``szb_dgen_wave`` (one of 2, 5,849), ``szb_dgen_focus``
       (one of 2, 2,976), ``szb_dgen_cordic`` (one of 2, 2,673)
   * - ``szb_cdly``
     - ``szb_cdly_logic`` (2,883), ``szb_cdly_elem`` (element 1, 4,304 and 4
       macros)
   * - ``szb_fdly``
     - ``szb_fdly_logic`` (937), ``szb_fdly_slice_logic`` (4,548),
       ``szb_fdly_interp`` (15,843)
   * - ``szb_iqd``
     - ``szb_iqd_logic`` (5,587), ``szb_iqd_nco`` (3,367), ``szb_iqd_fir``
       (one of 4, one component of one beam, 10,209)
   * - top level
     - ``szb_top_logic`` (196)

The reduced build keeps 16 channels, 2 lanes and 2 beams. What scales with
``szb_cfg_t`` is the number of repeated modules (coarse-delay elements,
interpolators and slices, square-root lanes, demodulator filters, transmit
groups) and the depth of the RAMs, which are macros. What does not scale is the
arithmetic of one pipeline, above all the validator, which checks one bank the
same way in both builds. A unit of more than about 30,000 cells cannot be
routed beside the other runs in the 24 GB here, so such units are laid out by
their distinct sub-modules, each with the modules below it cut off at their
pins. A repeated module is laid out once.

The pins of a part that are not ports of its unit carry the budgets of
Constraints, and so does its reset pin. The units that hold macros have
floorplans of their own, set in ``syn/unit_<unit>.mk``: the macros of
``szb_cmp`` and ``szb_cfg`` stand in two rows that face one channel holding the
logic, with the clock pin above the channel, the output buffer of ``szb_dma``
stands in two columns along its left and right sides with the three macros of
its table buffer in the middle of the core, and each ring macro of
``szb_cdly_elem`` (4.18 um wide) is placed across a pair of supply straps,
which the platform grid places 5.4 um apart, because two of them fell between
the straps of one net and the power grid failed. Every unit repairs setup and
hold after its clock tree through ``syn/cts_repair.tcl`` with a limit of as
many buffers as instances, because the clock reaches the input registers 100
to 300 ps after the clock pin while an input, the reset among them, may change
50 ps after it.

``make pnr`` cuts and budgets every part first and then lays the parts out,
the largest first, up to one part for every ``PNR_CORES`` cores of the machine
(``PNR_JOBS``) and within ``PNR_MEMORY_GB`` (18 GB by default). The memory of a
layout peaks in detailed routing and grows with the core area as well as with
the cells, so ``syn/layout_memory.py`` gives each part a share of 2.5 GB, 0.3 GB
per thousand um² of core and 0.25 GB per thousand cells of the cut netlist,
rounded up to whole GB and at least 3 GB, or the least share that the part's
own ``syn/unit_<part>.mk`` gives (``SZB_LAYOUT_MEMORY_GB``). A part starts when
its share fits beside the shares of the parts running, and its share is also
its memory limit. Measured peaks of detailed routing in this version stay
under that share, by the most on the parts whose core is mostly macros:
``szb_rxin`` 8.6 GB against 13, ``szb_valid_geom`` 6.1 against 10,
``szb_dgen_logic`` 5.4 against 8, ``szb_fdly_interp`` 4.6 against 9 and
``szb_cmp`` 6.2 against 16. ``szb_dma`` had reached 12.2 GB against 16 in its
third iteration when the kernel stopped it for the memory of the runs beside
it. The largest shares (``szb_cfg`` 22 GB, which runs with the whole
``PNR_MEMORY_GB``, and ``szb_dma`` 16 GB) leave little room beside them, which
makes one whole ``make pnr`` long.
A routed part is timed on its extracted parasitics at each
corner (``syn/pnr_corner.tcl``) and judged by ``syn/pnr_report.py``, which
takes setup, hold, recovery and removal, the DRC count of the router, the area
and the power.

A part with many pins and few cells has its core sized for its pins, and such
a core took more memory in detailed routing than the share of an earlier
version of the flow gave it (``szb_cdly_logic``, 2,893 cells and 3,533 pins,
passed 6.3 GB in the first fifth of its first iteration). Its pins are now
placed one track apart (``PLACE_PINS_ARGS``), twice as densely as the flow
places them, and ``syn/extract_unit.py`` sizes its core for that, which cuts
its area to a quarter. The top level logic (``szb_top_logic``) passes most
unit pins straight on to another unit with no cell between. Those 9,709 output
bits (netlist of d00cd0a) are wires between two units, which belong to no
unit's layout, so the cut leaves them and the inputs that feed only them out,
and the part keeps its 196 cells with 343 pins (18,710 before). The one gate
that sat between two units, the restart gating of the element valid, moved into
the coarse delay, so every path of the part now starts or ends at one of its
own registers. Each part can go on from the stage it
reached with ``PNR_RESUME=1`` and ``PNR_STAGES``.

The parts of the delay generator follow the same rule. Every signal that
passes from one of its sub-modules to another leaves or enters a register of
``szb_dgen``: the write bus from the exact-point pipeline to the
interpolation slices, the segment steps that the pipeline sends to the focal
point and transmit term engines, the focal points and transmit terms that it
reads from them, and the element positions written from the load bus. The
write bus register takes the place of a stage of ``szb_dgen_exact``, which now
adds both offsets of an exact point in one stage, so a pass still writes its
results 39 cycles after it issues them and the records at the unit's ports are
unchanged. The engines step one cycle after the pipeline reads them, and the
pipeline reads copies one cycle old, which is safe because two steps are a
whole pass apart. An assertion checks that each copy equals the engine's value
whenever the pipeline reads it.

The weights are looked up in the window in ``szb_dgen``, where the window
registers of the profile are, as the write bus is registered. The exact-point
pipeline hands over the window entry and the aperture test of each weight and
no longer takes the 64 window entries and the beam count as pins, so the
multiplexer of every lane leaves ``szb_dgen_exact_logic`` and the window
leaves the pins of both parts.

The exact-point pipeline holds the sound speed scale, its product with the
F-number and the virtual source in registers at its inputs, because each of
them feeds a multiplier in the pipeline's first stages. Without these
registers the path from ``szb_dgen_logic`` into a multiplier is split at the
pin by the budget, and the logic's half is nearly used up by the clock tree
latency of its launching register once placed. The three values change only
during the setup, when no pass runs, which an assertion checks.

The validator's own logic (``szb_valid_logic``) registers every signal that
passes between the validator's parts, so most of its registers take an input
of another part, and the hold repair after the clock tree adds about 14,000
buffers to its 7,929 cells. In the core sized for its 3,906 pins one track
apart the global route overflowed at the pins, so ``syn/unit_szb_valid_logic.mk``
gives it a core of 14 % utilization with the flow's pin spacing, sink clusters
as in ``szb_cfg``, up to three passes of the repair after the clock tree
(``SZB_HOLD_REPAIR_PASSES`` in ``syn/cts_repair.tcl``) and a memory share of at
least 10 GB.

The layouts are kept in ``build/pnr/units/<part>``, each with its cut netlist,
its budget, one log per stage and ``report.txt`` once routed and timed.
