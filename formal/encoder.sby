[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top crs_encoder_fv crs_pkg.sv crs_gf_pkg.sv crs_gf_mul.sv crs_gf_inv.sv crs_syndrome.sv crs_ram_sp.sv crs_enc_frame.sv crs_enc_solve.sv crs_enc_insert.sv crs_encoder.sv crs_encoder_fv.sv
prep -top crs_encoder_fv

[files]
../rtl/pkg/crs_pkg.sv
../rtl/pkg/crs_gf_pkg.sv
../rtl/common/crs_gf_mul.sv
../rtl/common/crs_gf_inv.sv
../rtl/common/crs_syndrome.sv
../rtl/ram/crs_ram_sp.sv
../rtl/tx/crs_enc_frame.sv
../rtl/tx/crs_enc_solve.sv
../rtl/tx/crs_enc_insert.sv
../rtl/tx/crs_encoder.sv
crs_encoder_fv.sv
