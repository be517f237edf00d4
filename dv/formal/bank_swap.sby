# Property 1: a bank swaps only at a firing boundary after a validator pass.
# Unbounded proof by abc pdr on szb_cfg_commit and szb_seq, connected as in szb_cfg and
# szb_top. The same proof holds that a GROUP command never swaps with a compound group
# open and that a cut comes only with an open group at a boundary. The cover task
# reaches an idle swap, swaps at the first and a later boundary of a running sequencer,
# and a cut. The leaf tasks prove property 1 on a leaf: its bank swaps only at a boundary that
# follows an announcement of its pending tag, or while it is idle and the root is not running.
# prove_leaf is an unbounded proof by k-induction with eight auxiliary invariants in the
# harness. Its depth of 20 lets the base case reach a leaf's announced swap (step 16 for the
# test bug that drops the tag check), so such a fault gives a trace from reset.
# The root task proves that a running root swaps only while the leaf shows the same tag pending.
[tasks]
prove
cover
prove_leaf
cover_leaf
prove_root

[options]
prove: mode prove
prove_leaf: mode prove
prove_leaf: depth 20
prove_root: mode prove
cover: mode cover
cover: depth 30
cover: vcd off
cover_leaf: mode cover
cover_leaf: depth 40
cover_leaf: vcd off

[engines]
prove: abc pdr
prove_leaf: smtbmc yices
prove_root: abc pdr
cover: smtbmc bitwuzla
cover_leaf: smtbmc bitwuzla

[script]
prove: read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_cfg_commit.sv szb_seq.sv szb_formal_hide_end.svh szb_bank_swap_formal.sv --top szb_bank_swap_formal
cover: read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_cfg_commit.sv szb_seq.sv szb_formal_hide_end.svh szb_bank_swap_formal.sv --top szb_bank_swap_formal
prove_leaf: read_slang --single-unit --no-synthesis-define -D FORMAL -D LEAF szb_pkg.sv szb_formal_hide_begin.svh szb_cfg_commit.sv szb_seq.sv szb_formal_hide_end.svh szb_bank_swap_formal.sv --top szb_bank_swap_formal
prove_root: read_slang --single-unit --no-synthesis-define -D FORMAL -D ROOT szb_pkg.sv szb_formal_hide_begin.svh szb_cfg_commit.sv szb_seq.sv szb_formal_hide_end.svh szb_bank_swap_formal.sv --top szb_bank_swap_formal
cover_leaf: read_slang --single-unit --no-synthesis-define -D FORMAL -D LEAF szb_pkg.sv szb_formal_hide_begin.svh szb_cfg_commit.sv szb_seq.sv szb_formal_hide_end.svh szb_bank_swap_formal.sv --top szb_bank_swap_formal
prep -top szb_bank_swap_formal

[files]
../../rtl/pkg/szb_pkg.sv
szb_formal_hide_begin.svh
../../rtl/cfg/szb_cfg_commit.sv
../../rtl/seq/szb_seq.sv
szb_formal_hide_end.svh
szb_bank_swap_formal.sv
