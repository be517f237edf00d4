rtl/casc/szb_casc_send.sv
rtl/casc/szb_casc_recv.sv
rtl/casc/szb_casc_align.sv
rtl/casc/szb_casc.sv
