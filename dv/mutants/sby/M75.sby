[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top crs_bm -G GF_M=3 -G GF_POLY=11 -G PAR=4 -G STAGES=1 -G ITER_PER_STAGE=4 -G CTX_W=1 crs_pkg.sv crs_gf_pkg.sv crs_gf_mul.sv gold_bm.sv
hierarchy -top crs_bm
flatten
rename crs_bm bm_gold
design -stash gold
read_slang --top crs_bm -G GF_M=3 -G GF_POLY=11 -G PAR=4 -G STAGES=1 -G ITER_PER_STAGE=4 -G CTX_W=1 crs_pkg.sv crs_gf_pkg.sv crs_gf_mul.sv gate_bm.sv
hierarchy -top crs_bm
flatten
rename crs_bm bm_gate
design -stash gate
design -copy-from gold -as bm_gold bm_gold
design -copy-from gate -as bm_gate bm_gate
read_verilog -formal M75_miter.v
prep -top miter

[files]
crs_pkg.sv ../../../rtl/pkg/crs_pkg.sv
crs_gf_pkg.sv ../../../rtl/pkg/crs_gf_pkg.sv
crs_gf_mul.sv ../../../rtl/common/crs_gf_mul.sv
gold_bm.sv ../../../rtl/rx/crs_bm.sv
gate_bm.sv ../../../build/mutants/M75/rtl/rx/crs_bm.sv
M75_miter.v M75_miter.v
