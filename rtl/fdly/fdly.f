rtl/fdly/szb_fdly_coef_pkg.sv
rtl/fdly/szb_fdly_interp.sv
rtl/fdly/szb_fdly_slice.sv
rtl/fdly/szb_fdly.sv
