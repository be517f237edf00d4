# Property 3: no pulser output is nonzero while a fault is latched or
# transmit is held off. Unbounded proof by k-induction at depth 14. The clamp
# depends only on the limiter's registered gate, so the induction closes at
# depth 1. Depth 14 lets the base case reach a transmit start, so a broken
# gate fails with a trace from reset.
[tasks]
prove
cover

# The cover task keeps its witness files (.yw) and leaves out the VCD traces,
# which take most of its time. Set vcd on to see a trace.

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 14
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_txbf_group.sv szb_txbf.sv szb_formal_hide_end.svh szb_safe.sv szb_safe_formal_env.sv szb_pulser_clamp_formal.sv --top szb_pulser_clamp_formal
prep -top szb_pulser_clamp_formal

[files]
../../rtl/pkg/szb_pkg.sv
szb_formal_hide_begin.svh
../../rtl/txbf/szb_txbf_group.sv
../../rtl/txbf/szb_txbf.sv
szb_formal_hide_end.svh
../../rtl/safe/szb_safe.sv
szb_safe_formal_env.sv
szb_pulser_clamp_formal.sv
