rtl/rxin/szb_rxin_lane.sv
rtl/rxin/szb_rxin_dc.sv
rtl/rxin/szb_rxin_map.sv
rtl/rxin/szb_rxin_regs.sv
rtl/rxin/szb_rxin.sv
