# Output clip of the DC remover, lower limit compared with <= instead of <

[gold]
read_slang -D SYNTHESIS --top szb_rxin_dc  {gold}/rtl/pkg/szb_pkg.sv {gold}/rtl/prim/szb_ram_1p.sv {gold}/rtl/prim/szb_ram_1r1w.sv {gold}/rtl/prim/szb_ram_1p_tiled.sv {gold}/rtl/prim/szb_ram_1r1w_tiled.sv {gold}/rtl/prim/szb_fifo.sv {gold}/rtl/rxin/szb_rxin_dc.sv
prep -top szb_rxin_dc

[gate]
read_slang -D SYNTHESIS --top szb_rxin_dc  {gate}/rtl/pkg/szb_pkg.sv {gate}/rtl/prim/szb_ram_1p.sv {gate}/rtl/prim/szb_ram_1r1w.sv {gate}/rtl/prim/szb_ram_1p_tiled.sv {gate}/rtl/prim/szb_ram_1r1w_tiled.sv {gate}/rtl/prim/szb_fifo.sv {gate}/rtl/rxin/szb_rxin_dc.sv
prep -top szb_rxin_dc

[strategy sat]
use sat
depth 5
