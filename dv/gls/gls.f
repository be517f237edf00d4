dv/gls/szb_gls_top.sv
dv/gls/szb_gls_ram.v
dv/gls/fakeram_macros.v
