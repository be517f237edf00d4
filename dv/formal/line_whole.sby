# Property 6: every line is written whole or counted as dropped.
# Bounded proof, 20 cycles from reset, in szb_dma with one beam, a 4-beat output buffer
# and two descriptors. The shortest path from reset to a published line (ENABLE and
# RING_PROD written, one descriptor fetched, a one-beat line written, answered and its
# descriptor written back) takes 19 cycles, which the cover task reaches, so the bound
# covers every interleaving of the first lines up to and including their publication.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_fifo.sv szb_ram_1r1w.sv szb_dma_pkg.sv szb_dma_pool.sv szb_dma_regs.sv szb_dma_fetch.sv szb_dma_linebuf.sv szb_dma_writer.sv szb_dma.sv szb_formal_hide_end.svh szb_line_whole_formal.sv --top szb_line_whole_formal
prep -top szb_line_whole_formal
async2sync

[files]
../../rtl/pkg/szb_pkg.sv
szb_formal_hide_begin.svh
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
szb_line_whole_formal.sv
