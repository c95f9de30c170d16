[tasks]
w8
w9
w10
w11
w12

[options]
mode prove
depth 1
timeout 120
vcd_sim on

[engines]
abc pdr

[script]
w8: read_slang -G WIDTH=8 --top scv_cpe_cell_harness scv_cpe_cell.sv scv_cpe_cell_checker.sv scv_cpe_cell_harness.sv
w9: read_slang -G WIDTH=9 --top scv_cpe_cell_harness scv_cpe_cell.sv scv_cpe_cell_checker.sv scv_cpe_cell_harness.sv
w10: read_slang -G WIDTH=10 --top scv_cpe_cell_harness scv_cpe_cell.sv scv_cpe_cell_checker.sv scv_cpe_cell_harness.sv
w11: read_slang -G WIDTH=11 --top scv_cpe_cell_harness scv_cpe_cell.sv scv_cpe_cell_checker.sv scv_cpe_cell_harness.sv
w12: read_slang -G WIDTH=12 --top scv_cpe_cell_harness scv_cpe_cell.sv scv_cpe_cell_checker.sv scv_cpe_cell_harness.sv
prep -top scv_cpe_cell_harness
memory_map -rom-only
opt_clean

[files]
rtl/cpe/scv_cpe_cell.sv
dv/formal/scv_cpe_cell_checker.sv
dv/formal/scv_cpe_cell_harness.sv
