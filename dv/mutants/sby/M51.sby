[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top crs_erasure -G GF_M=4 -G GF_POLY=19 -G PAR=2 -G STAGES=1 -G ITER_PER_STAGE=3 -G CTX_W=1 crs_pkg.sv crs_gf_pkg.sv crs_gf_mul.sv gold_pow.sv gold_erasure.sv
hierarchy -top crs_erasure
flatten
rename crs_erasure erasure_gold
design -stash gold
read_slang --top crs_erasure -G GF_M=4 -G GF_POLY=19 -G PAR=2 -G STAGES=1 -G ITER_PER_STAGE=3 -G CTX_W=1 crs_pkg.sv crs_gf_pkg.sv crs_gf_mul.sv gate_pow.sv gate_erasure.sv
hierarchy -top crs_erasure
flatten
rename crs_erasure erasure_gate
design -stash gate
design -copy-from gold -as erasure_gold erasure_gold
design -copy-from gate -as erasure_gate erasure_gate
read_verilog -formal M51_miter.v
prep -top miter

[files]
crs_pkg.sv ../../../rtl/pkg/crs_pkg.sv
crs_gf_pkg.sv ../../../rtl/pkg/crs_gf_pkg.sv
crs_gf_mul.sv ../../../rtl/common/crs_gf_mul.sv
gold_pow.sv ../../../rtl/rx/crs_erasure_pow.sv
gold_erasure.sv ../../../rtl/rx/crs_erasure.sv
gate_pow.sv ../../../build/mutants/M51/rtl/rx/crs_erasure_pow.sv
gate_erasure.sv ../../../build/mutants/M51/rtl/rx/crs_erasure.sv
M51_miter.v M51_miter.v
