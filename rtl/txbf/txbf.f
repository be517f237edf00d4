rtl/txbf/szb_txbf_group.sv
rtl/txbf/szb_txbf.sv
