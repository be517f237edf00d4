rtl/iqd/szb_iqd_sine_pkg.sv
rtl/iqd/szb_iqd_nco.sv
rtl/iqd/szb_iqd_fir.sv
rtl/iqd/szb_iqd.sv
