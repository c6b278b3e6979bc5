yosys -import

set top $::env(BGL_GATE_TOP)

# CELLS AS LOGIC
# Verilator cannot run the UDP tables of the ASAP7 cell models, so the cells
# are read from their Liberty functions and flattened into plain logic. The
# macros stay black boxes and get the models in dv/gate.
foreach lib $::env(BGL_CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach lib $::env(BGL_MACRO_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(BGL_GATE_NETLIST)
hierarchy -check -top $top
flatten
opt_clean
write_verilog -noattr $::env(BGL_GATE_OUT)
