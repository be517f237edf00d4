[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 4

[engines]
bmc: smtbmc bitwuzla
prove: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL szb_pkg.sv szb_safe.sv szb_safe_formal.sv --top szb_safe_formal
prep -top szb_safe_formal

[files]
../../../rtl/pkg/szb_pkg.sv
../../../rtl/safe/szb_safe.sv
szb_safe_formal.sv
