rtl/dma/szb_dma_pkg.sv
rtl/dma/szb_dma_pool.sv
rtl/dma/szb_dma_regs.sv
rtl/dma/szb_dma_fetch.sv
rtl/dma/szb_dma_linebuf.sv
rtl/dma/szb_dma_writer.sv
rtl/dma/szb_dma.sv
