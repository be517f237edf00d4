# Property 6: every line is written whole or counted as dropped. The path is proved in two
# parts joined at the port between szb_cmp and szb_dma.
#
# cmp: szb_cmp publishes every single line and every finished compound group whole, after
# its fixed latency, and counts every cut group and discarded line once per beam. Unbounded
# proof by abc pdr, two beams and an accumulator of two entries. The cover task reaches a
# compound line of three firings, a cut group's count and two counts owed at once.
#
# bmc: szb_dma, with one beam, a 2-beat output buffer and two descriptors, writes every line
# whole or counts it, adds every compound drop to DROP_COMPOUND, and hands a buffer too small
# for its line back in a descriptor with no bytes and no group size that publishes no line.
# Bounded proof, 21 cycles from reset, the smallest bound at which the cover task reaches a
# drop of every cause (the queue overflow in step 20), a published IQ line and a published
# compound line. A buffer handed back is reached in step 18.
[tasks]
cmp
cmp_cover
bmc
cover

[options]
cmp: mode prove
cmp_cover: mode cover
cmp_cover: depth 30
cmp_cover: vcd off
bmc: mode bmc
bmc: depth 21
cover: mode cover
cover: depth 21
cover: vcd off

[engines]
cmp: abc pdr
~cmp: smtbmc bitwuzla

[script]
cmp: read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_ram_1p.sv szb_cmp_beam.sv szb_cmp.sv szb_formal_hide_end.svh szb_formal_line_frame.sv szb_line_cmp_formal.sv --top szb_line_cmp_formal
cmp_cover: read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_ram_1p.sv szb_cmp_beam.sv szb_cmp.sv szb_formal_hide_end.svh szb_formal_line_frame.sv szb_line_cmp_formal.sv --top szb_line_cmp_formal
cmp: prep -top szb_line_cmp_formal
cmp_cover: prep -top szb_line_cmp_formal
bmc: read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_fifo.sv szb_ram_1r1w.sv szb_dma_pkg.sv szb_dma_pool.sv szb_dma_regs.sv szb_dma_fetch.sv szb_dma_linebuf.sv szb_dma_writer.sv szb_dma.sv szb_formal_hide_end.svh szb_formal_line_frame.sv szb_line_whole_formal.sv --top szb_line_whole_formal
cover: read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_fifo.sv szb_ram_1r1w.sv szb_dma_pkg.sv szb_dma_pool.sv szb_dma_regs.sv szb_dma_fetch.sv szb_dma_linebuf.sv szb_dma_writer.sv szb_dma.sv szb_formal_hide_end.svh szb_formal_line_frame.sv szb_line_whole_formal.sv --top szb_line_whole_formal
bmc: prep -top szb_line_whole_formal
cover: prep -top szb_line_whole_formal
async2sync

[files]
../../rtl/pkg/szb_pkg.sv
szb_formal_hide_begin.svh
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
szb_formal_line_frame.sv
szb_line_whole_formal.sv
szb_line_cmp_formal.sv
