[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top crs_hdr_ctx_fv crs_pkg.sv crs_hdr_ctx.sv crs_hdr_ctx_fv.sv
prep -top crs_hdr_ctx_fv

[files]
../rtl/pkg/crs_pkg.sv
../rtl/rx/crs_hdr_ctx.sv
crs_hdr_ctx_fv.sv
