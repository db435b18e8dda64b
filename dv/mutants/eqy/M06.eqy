[gold]
read_slang --top crs_bm -G GF_M=3 -G GF_POLY=11 -G PAR=32 -G STAGES=1 -G ITER_PER_STAGE=32 -G CTX_W=1 ../../../rtl/pkg/crs_pkg.sv ../../../rtl/pkg/crs_gf_pkg.sv ../../../rtl/common/crs_gf_mul.sv ../../../rtl/rx/crs_bm.sv
prep -top crs_bm
flatten

[gate]
read_slang --top crs_bm -G GF_M=3 -G GF_POLY=11 -G PAR=32 -G STAGES=1 -G ITER_PER_STAGE=32 -G CTX_W=1 ../../../rtl/pkg/crs_pkg.sv ../../../rtl/pkg/crs_gf_pkg.sv ../../../rtl/common/crs_gf_mul.sv ../../../build/mutants/M06/rtl/rx/crs_bm.sv
prep -top crs_bm
flatten

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
