# Verilog netlist of a saved layout (.odb) and its record of register changes
#   PNR_LIBS='LIB..' PNR_LAYOUT=IN.odb PNR_NETLIST_OUT=OUT.v PNR_REGISTERS_OUT=OUT.tsv \
#     laypnr -exit tools/pnr_netlist.tcl
# Either output may be left out.

# The record needs the libraries to tell registers from other cells
foreach lib $::env(PNR_LIBS) {
  read_liberty $lib
}
read_db $::env(PNR_LAYOUT)

if {[info exists ::env(PNR_NETLIST_OUT)]} {
  write_verilog $::env(PNR_NETLIST_OUT)
}
if {[info exists ::env(PNR_REGISTERS_OUT)]} {
  write_register_changes $::env(PNR_REGISTERS_OUT)
}
