rtl/safe/szb_safe.sv
