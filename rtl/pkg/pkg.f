rtl/pkg/szb_pkg.sv
