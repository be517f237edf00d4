rtl/dgen/szb_dgen_recip.sv
rtl/dgen/szb_dgen_cordic.sv
rtl/dgen/szb_dgen_load.sv
rtl/dgen/szb_dgen_focus.sv
rtl/dgen/szb_dgen_wave.sv
rtl/dgen/szb_dgen_exact.sv
rtl/dgen/szb_dgen_interp.sv
rtl/dgen/szb_dgen.sv
