# Property 2 on a cascade root: the root adds a leaf sum only when its firing number, bank,
# beam and depth index are those of the root's own sample. The harness joins szb_casc in the
# ROOT role to the root's szb_sum and leaves the link input free, except that the payload
# of every beam word of a well-formed leaf frame carries the beam, firing bits, bank and
# depth of the frame's sample word. Neither unit reads the sums in any decision, so the
# marks only name each sum. The firing number is compared as the four bits that the link
# carries.
#
# prove: unbounded proof by k-induction with auxiliary invariants in the harness: the
# receiver parses the link as the frame format gives it, the words of a frame, the frame
# handed to the FIFO and every held FIFO entry carry the marks of their sample word, a hit
# names an entry of its key, and the summation holds the last announced firing. The
# multipliers of the gain are cut to free values (cutpoint), which only adds behaviour.
#
# cover: reaches a matched sum on each beam, a match behind discarded stale entries and a
# missed beam.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_sum_tree.sv szb_sum.sv szb_casc_send.sv szb_casc_recv.sv szb_casc_align.sv szb_casc.sv szb_formal_hide_end.svh szb_casc_align_formal.sv --top szb_casc_align_formal
prep -top szb_casc_align_formal
cutpoint t:$mul
async2sync

[files]
../../rtl/pkg/szb_pkg.sv
szb_formal_hide_begin.svh
../../rtl/sum/szb_sum_tree.sv
../../rtl/sum/szb_sum.sv
../../rtl/casc/szb_casc_send.sv
../../rtl/casc/szb_casc_recv.sv
../../rtl/casc/szb_casc_align.sv
../../rtl/casc/szb_casc.sv
szb_formal_hide_end.svh
szb_formal_sum_env.svh
szb_casc_align_formal.sv
