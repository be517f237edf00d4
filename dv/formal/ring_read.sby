# Property 5: a coarse-delay read never overtakes the write. The ring array
# is cut: the wrapper szb_ram_1p is read as a black box and its read value
# is free, because the property is about read addresses and the guard, not
# about the samples. Unbounded proof by k-induction at depth 2, which the
# helper invariants at the end of the harness make enough. The cover task
# reaches the oldest legal window, a read before a window at the oldest legal
# distance and the guard within one line (64 cycles).
[tasks]
prove
cover

# The cover task keeps its witness files (.yw) and leaves out the VCD traces,
# which take most of its time. Set vcd on to see a trace.

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 64
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit --no-synthesis-define -D FORMAL --blackboxed-module szb_ram_1p szb_pkg.sv szb_ram_1p.sv szb_cdly_tap.sv szb_cdly_elem.sv szb_cdly.sv szb_ring_read_formal.sv --top szb_ring_read_formal
cutpoint -blackbox
prep -top szb_ring_read_formal

[files]
../../rtl/pkg/szb_pkg.sv
../../rtl/prim/szb_ram_1p.sv
../../rtl/cdly/szb_cdly_tap.sv
../../rtl/cdly/szb_cdly_elem.sv
../../rtl/cdly/szb_cdly.sv
szb_ring_read_formal.sv
