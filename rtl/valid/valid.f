rtl/valid/szb_valid_pkg.sv
rtl/valid/szb_crc32.sv
rtl/valid/szb_valid_recip.sv
rtl/valid/szb_valid_cordic.sv
rtl/valid/szb_valid_geom.sv
rtl/valid/szb_valid_head.sv
rtl/valid/szb_valid_list.sv
rtl/valid/szb_valid_rx.sv
rtl/valid/szb_valid_tx.sv
rtl/valid/szb_valid_txwave.sv
rtl/valid/szb_valid_pair.sv
rtl/valid/szb_valid_wave.sv
rtl/valid/szb_valid_duty.sv
rtl/valid/szb_valid.sv
