rtl/prim/szb_ram_1p.sv
rtl/prim/szb_ram_1p_tiled.sv
rtl/prim/szb_ram_1r1w.sv
rtl/prim/szb_ram_1r1w_tiled.sv
rtl/prim/szb_fifo.sv
rtl/prim/szb_sync.sv
rtl/prim/szb_rst_sync.sv
rtl/prim/szb_sqrt.sv
