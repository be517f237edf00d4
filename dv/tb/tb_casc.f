dv/tb/szb_tb_pkg.sv
dv/tb/szb_afe_model.sv
dv/tb/szb_pulser_model.sv
dv/tb/szb_apb_driver.sv
dv/tb/szb_axi_mem.sv
dv/tb/szb_axi_checker.sv
dv/tb/szb_tb_pulser_trace.sv
dv/tb/szb_tb_casc_link.sv
dv/tb/szb_tb_casc_chip.sv
dv/tb/szb_tb_casc_top.sv
