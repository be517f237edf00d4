# Netlist unit in plain Verilog with the cell functions

yosys -import

set unit $::env(GLS_UNIT)

# Read the cell functions, the RAM macros and the other units as black
# boxes, and the unit
foreach lib $::env(GLS_LIBERTY) {
  read_liberty -ignore_miss_func $lib
}
read_verilog -lib dv/gls/fakeram_macros.v
foreach ports $::env(GLS_PORTS) {
  read_verilog -lib $ports
}
read_verilog $::env(GLS_UNIT_FILE)
hierarchy -check -top $unit

# Replace every cell by its function, and drop the names of the cell pins
# and the nets and gates that drive nothing
flatten
opt_clean -purge
check -assert

# Fail on a cell left without a function, which would simulate as an empty box
select -assert-none t:*_ASAP7_75t_*
stat
write_verilog -noattr $::env(GLS_OUT)
