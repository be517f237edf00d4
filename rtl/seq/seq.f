rtl/seq/szb_seq.sv
