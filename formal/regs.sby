[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top crs_regs_fv crs_pkg.sv crs_hbank.sv crs_regs.sv crs_regs_fv.sv
prep -top crs_regs_fv

[files]
../rtl/pkg/crs_pkg.sv
../rtl/regs/crs_hbank.sv
../rtl/regs/crs_regs.sv
crs_regs_fv.sv
