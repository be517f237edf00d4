# Adder tree of the reduced configuration, input test n <= NumInputs instead of n < NumInputs

[gold]
read_slang -D SYNTHESIS --top szb_sum_tree -G NumInputs=2 -G InputWidth=20 {gold}/rtl/sum/szb_sum_tree.sv
prep -top szb_sum_tree

[gate]
read_slang -D SYNTHESIS --top szb_sum_tree -G NumInputs=2 -G InputWidth=20 {gate}/rtl/sum/szb_sum_tree.sv
prep -top szb_sum_tree

[strategy sat]
use sat
depth 5
