rtl/cdly/szb_cdly_tap.sv
rtl/cdly/szb_cdly_elem.sv
rtl/cdly/szb_cdly.sv
