// Top-level testbench with the netlist beside the RTL, paths from the repository root
-f rtl/dbp.f

// Register file macro models
dv/macros/fakeregfile_64x64.v

// Netlist comparison and testbench top
dv/gates/dbp_tb_netlist.sv
dv/tb/dbp_tb.sv
