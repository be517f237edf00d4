rtl/cfg/szb_cfg_banks.sv
rtl/cfg/szb_cfg_loader.sv
rtl/cfg/szb_cfg_commit.sv
rtl/cfg/szb_cfg_regs.sv
rtl/cfg/szb_cfg_apb.sv
rtl/cfg/szb_cfg.sv
