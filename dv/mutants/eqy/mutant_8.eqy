# Clamp of the coarse delay element, lower bound taken with <= instead of <

[gold]
read_slang -D SYNTHESIS --top szb_cdly_elem -G PosWidth=20 {gold}/rtl/pkg/szb_pkg.sv {gold}/rtl/prim/szb_ram_1p.sv {gold}/rtl/prim/szb_ram_1r1w.sv {gold}/rtl/prim/szb_ram_1p_tiled.sv {gold}/rtl/prim/szb_ram_1r1w_tiled.sv {gold}/rtl/cdly/szb_cdly_elem.sv
prep -top szb_cdly_elem

[gate]
read_slang -D SYNTHESIS --top szb_cdly_elem -G PosWidth=20 {gate}/rtl/pkg/szb_pkg.sv {gate}/rtl/prim/szb_ram_1p.sv {gate}/rtl/prim/szb_ram_1r1w.sv {gate}/rtl/prim/szb_ram_1p_tiled.sv {gate}/rtl/prim/szb_ram_1r1w_tiled.sv {gate}/rtl/cdly/szb_cdly_elem.sv
prep -top szb_cdly_elem

[strategy sat]
use sat
depth 5
