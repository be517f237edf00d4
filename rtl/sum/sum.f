rtl/sum/szb_sum_tree.sv
rtl/sum/szb_sum.sv
