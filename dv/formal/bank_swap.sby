# Property 1: a bank swaps only at a firing boundary after a validator pass.
# Unbounded proof by abc pdr on szb_cfg_commit and szb_seq, connected as in szb_cfg and
# szb_top. The same proof holds that a GROUP command never swaps with a compound group
# open and that a cut comes only with an open group at a boundary. The cover task
# reaches an idle swap, swaps at the first and a later boundary of a running sequencer,
# and a cut.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
cover: vcd off

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --single-unit --no-synthesis-define -D FORMAL szb_pkg.sv szb_formal_hide_begin.svh szb_cfg_commit.sv szb_seq.sv szb_formal_hide_end.svh szb_bank_swap_formal.sv --top szb_bank_swap_formal
prep -top szb_bank_swap_formal

[files]
../../rtl/pkg/szb_pkg.sv
szb_formal_hide_begin.svh
../../rtl/cfg/szb_cfg_commit.sv
../../rtl/seq/szb_seq.sv
szb_formal_hide_end.svh
szb_bank_swap_formal.sv
