[gold]
read_slang --top crs_chien_errata -G GF_M=3 -G GF_POLY=11 -G PAR=4 -G POINTS=3 -G ROOTS=2 -G SLOTS=2 -G ROOT_DEPTH=4 ../../../rtl/pkg/crs_pkg.sv ../../../rtl/pkg/crs_gf_pkg.sv ../../../rtl/common/crs_gf_inv.sv ../../../rtl/rx/crs_erasure_pow.sv ../../../rtl/rx/crs_chien_errata_horner.sv ../../../rtl/rx/crs_chien_errata.sv
prep -top crs_chien_errata
flatten

[gate]
read_slang --top crs_chien_errata -G GF_M=3 -G GF_POLY=11 -G PAR=4 -G POINTS=3 -G ROOTS=2 -G SLOTS=2 -G ROOT_DEPTH=4 ../../../rtl/pkg/crs_pkg.sv ../../../rtl/pkg/crs_gf_pkg.sv ../../../rtl/common/crs_gf_inv.sv ../../../rtl/rx/crs_erasure_pow.sv ../../../rtl/rx/crs_chien_errata_horner.sv ../../../build/mutants/M63/rtl/rx/crs_chien_errata.sv
prep -top crs_chien_errata
flatten

[strategy sat]
use sat
depth 2

