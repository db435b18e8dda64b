[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top crs_soft_queue_fv crs_pkg.sv crs_ram_sp.sv crs_soft_queue.sv crs_soft_queue_fv.sv
prep -top crs_soft_queue_fv
cutpoint w:dut.u_desc_ram.rdata_q
opt_clean

[files]
../rtl/pkg/crs_pkg.sv
../rtl/ram/crs_ram_sp.sv
../rtl/rx/crs_soft_queue.sv
crs_soft_queue_fv.sv
