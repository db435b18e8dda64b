[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang --top crs_delay_buffer_fv -G LATENCY=6 crs_pkg.sv crs_ram_sp.sv crs_delay_buffer.sv crs_delay_buffer_fv.sv
prep -top crs_delay_buffer_fv

[files]
../rtl/pkg/crs_pkg.sv
../rtl/ram/crs_ram_sp.sv
../rtl/rx/crs_delay_buffer.sv
crs_delay_buffer_fv.sv
