# Lateral bound of the validator, full configuration, margin compared with >= instead of >

[gold]
read_slang -D SYNTHESIS --top szb_valid_geom  {gold}/rtl/pkg/szb_pkg.sv {gold}/rtl/prim/szb_ram_1p.sv {gold}/rtl/prim/szb_ram_1r1w.sv {gold}/rtl/prim/szb_ram_1p_tiled.sv {gold}/rtl/prim/szb_ram_1r1w_tiled.sv {gold}/rtl/prim/szb_fifo.sv {gold}/rtl/valid/szb_valid_pkg.sv {gold}/rtl/valid/szb_valid_geom.sv
prep -top szb_valid_geom

[gate]
read_slang -D SYNTHESIS --top szb_valid_geom  {gate}/rtl/pkg/szb_pkg.sv {gate}/rtl/prim/szb_ram_1p.sv {gate}/rtl/prim/szb_ram_1r1w.sv {gate}/rtl/prim/szb_ram_1p_tiled.sv {gate}/rtl/prim/szb_ram_1r1w_tiled.sv {gate}/rtl/prim/szb_fifo.sv {gate}/rtl/valid/szb_valid_pkg.sv {gate}/rtl/valid/szb_valid_geom.sv
prep -top szb_valid_geom

# Keep the bound differences with their compare
[match *]
gold-nomatch lateral_pos
gold-nomatch lateral_neg
gate-nomatch lateral_pos
gate-nomatch lateral_neg

[strategy sat]
use sat
depth 5
