# Property 2: no line carries two bank tags. The path is proved in three parts joined by
# interface invariants: at the demodulator output, the first sample of a line carries the
# bank of the last firing announcement and every later sample the same bank; at the
# compounding output, every sample of a line carries that bank, which for a compound line
# is the bank of every firing of its group.
#
# chain: summation and demodulator state the first invariant. Unbounded proof by k-induction
# with three auxiliary invariants in the harness: the sample in flight with its line record
# and the followed line's framing, the bank of every tag that can still reach the output,
# and the numbering of the IQ outputs in the filter pipeline. The depth of 14 lets the base
# case take a firing, its profile load and a line's first sample to the demodulator output
# (cycle 12), so a fault on that path gives a trace from reset. The multipliers and RAM
# reads are cut to free values (cutpoint), which only adds behaviour, because no tag or
# control bit depends on them.
#
# chain_cover: reaches an RF line of two samples, and the first and last sample of an IQ
# line of two samples. An IQ line's first output leaves the demodulator 172 cycles after its
# first partial, 15 frames of them while the filter history fills, so the last sample of a
# two-sample IQ line cannot leave before cycle 186. The task looks for the covers from cycle
# 190 (skip), which spares the solver the unreachable steps before it.
#
# cmp: szb_cmp assumes the first invariant and the sequencer's rule that the bank changes
# only where no group is open, and publishes a line only as the compounding rules do, with
# the bank of its firings. Unbounded proof by abc pdr, two beams and an accumulator of two
# entries. The cover task reaches a compound IQ line of bank 1.
#
# dma: szb_dma assumes the invariant at its input and writes the bank of the line's first
# sample into its descriptor. Bounded proof, 20 cycles from reset, on the harness and
# configuration of line_whole, whose shortest publication takes 19 cycles. The cover task
# reaches the descriptor of an IQ line of bank 1.
[tasks]
chain
chain_cover
cmp
cmp_cover
dma
dma_cover

[options]
chain: mode prove
chain: depth 14
chain_cover: mode cover
chain_cover: depth 200
chain_cover: skip 190
chain_cover: vcd off
cmp: mode prove
cmp_cover: mode cover
cmp_cover: depth 30
cmp_cover: vcd off
dma: mode bmc
dma: depth 20
dma_cover: mode cover
dma_cover: depth 20
dma_cover: vcd off

[engines]
cmp: abc pdr
~cmp: smtbmc bitwuzla

[script]
chain: read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_sum_tree.sv szb_sum.sv szb_iqd_sine_pkg.sv szb_iqd_nco.sv szb_iqd_fir.sv szb_iqd.sv szb_formal_hide_end.svh szb_line_bank_formal.sv --top szb_line_bank_formal
chain_cover: read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_sum_tree.sv szb_sum.sv szb_iqd_sine_pkg.sv szb_iqd_nco.sv szb_iqd_fir.sv szb_iqd.sv szb_formal_hide_end.svh szb_line_bank_formal.sv --top szb_line_bank_formal
chain: prep -top szb_line_bank_formal
chain: cutpoint t:$mul t:$mem_v2
chain_cover: prep -top szb_line_bank_formal
chain_cover: cutpoint t:$mul t:$mem_v2
cmp: read_slang --single-unit --no-synthesis-define -D FORMAL -D LINE_BANK szb_pkg.sv szb_formal_hide_begin.svh szb_ram_1p.sv szb_cmp_beam.sv szb_cmp.sv szb_formal_hide_end.svh szb_formal_line_frame.sv szb_line_cmp_formal.sv --top szb_line_cmp_formal
cmp_cover: read_slang --single-unit --no-synthesis-define -D FORMAL -D LINE_BANK szb_pkg.sv szb_formal_hide_begin.svh szb_ram_1p.sv szb_cmp_beam.sv szb_cmp.sv szb_formal_hide_end.svh szb_formal_line_frame.sv szb_line_cmp_formal.sv --top szb_line_cmp_formal
cmp: prep -top szb_line_cmp_formal
cmp_cover: prep -top szb_line_cmp_formal
dma: read_slang --single-unit --no-synthesis-define -D FORMAL -D LINE_BANK szb_pkg.sv szb_formal_hide_begin.svh szb_fifo.sv szb_ram_1r1w.sv szb_dma_pkg.sv szb_dma_pool.sv szb_dma_regs.sv szb_dma_fetch.sv szb_dma_linebuf.sv szb_dma_writer.sv szb_dma.sv szb_formal_hide_end.svh szb_formal_line_frame.sv szb_line_whole_formal.sv --top szb_line_whole_formal
dma_cover: read_slang --single-unit --no-synthesis-define -D FORMAL -D LINE_BANK szb_pkg.sv szb_formal_hide_begin.svh szb_fifo.sv szb_ram_1r1w.sv szb_dma_pkg.sv szb_dma_pool.sv szb_dma_regs.sv szb_dma_fetch.sv szb_dma_linebuf.sv szb_dma_writer.sv szb_dma.sv szb_formal_hide_end.svh szb_formal_line_frame.sv szb_line_whole_formal.sv --top szb_line_whole_formal
dma: prep -top szb_line_whole_formal
dma_cover: prep -top szb_line_whole_formal
async2sync

[files]
../../rtl/pkg/szb_pkg.sv
szb_formal_hide_begin.svh
../../rtl/sum/szb_sum_tree.sv
../../rtl/sum/szb_sum.sv
../../rtl/iqd/szb_iqd_sine_pkg.sv
../../rtl/iqd/szb_iqd_nco.sv
../../rtl/iqd/szb_iqd_fir.sv
../../rtl/iqd/szb_iqd.sv
../../rtl/prim/szb_ram_1p.sv
../../rtl/cmp/szb_cmp_beam.sv
../../rtl/cmp/szb_cmp.sv
../../rtl/prim/szb_fifo.sv
../../rtl/prim/szb_ram_1r1w.sv
../../rtl/dma/szb_dma_pkg.sv
../../rtl/dma/szb_dma_pool.sv
../../rtl/dma/szb_dma_regs.sv
../../rtl/dma/szb_dma_fetch.sv
../../rtl/dma/szb_dma_linebuf.sv
../../rtl/dma/szb_dma_writer.sv
../../rtl/dma/szb_dma.sv
szb_formal_hide_end.svh
szb_formal_sum_env.svh
szb_formal_line_frame.sv
szb_line_whole_formal.sv
szb_line_bank_formal.sv
szb_line_cmp_formal.sv
