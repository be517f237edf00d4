# Property 4: burst length never exceeds its limit. Unbounded proof by
# k-induction at depth 8: szb_safe ties its output count to the burst counter
# (a_burst_count_formal), which makes the limit inductive, and depth 8 lets the
# base case drive past a limit of a few cycles.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_safe.sv szb_safe_formal_env.sv szb_burst_limit_formal.sv --top szb_burst_limit_formal
prep -top szb_burst_limit_formal

[files]
../../rtl/pkg/szb_pkg.sv
../../rtl/safe/szb_safe.sv
szb_safe_formal_env.sv
szb_burst_limit_formal.sv
