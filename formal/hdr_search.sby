[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top crs_hdr_search_fv crs_pkg.sv crs_hdr_ctx.sv crs_hdr_search.sv crs_hdr_search_fv.sv
prep -top crs_hdr_search_fv
flatten
cutpoint w:*u_ctx.fwd_want w:*u_ctx.update w:*u_ctx.back w:*u_ctx.leaf_valid
opt_clean
stat

[files]
../rtl/pkg/crs_pkg.sv
../rtl/rx/crs_hdr_ctx.sv
../rtl/rx/crs_hdr_search.sv
crs_hdr_search_fv.sv
