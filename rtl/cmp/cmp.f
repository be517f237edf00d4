rtl/cmp/szb_cmp_beam.sv
rtl/cmp/szb_cmp.sv
