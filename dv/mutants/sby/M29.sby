[options]
mode prove

[engines]
abc pdr

[script]
# the mutated reset value can only show after a reset, so the two copies are
# compared from a common state with every later input sequence, resets included
read_slang --top crs_chase_rows -G BEAT_SYMS=48 -G ROWS_W=5 crs_pkg.sv gold_rows.sv
rename crs_chase_rows gold
read_slang --top crs_chase_rows -G BEAT_SYMS=48 -G ROWS_W=5 crs_pkg.sv gate_rows.sv
rename crs_chase_rows gate
proc
async2sync
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init

[files]
crs_pkg.sv ../../../rtl/pkg/crs_pkg.sv
gold_rows.sv ../../../rtl/rx/crs_chase_rows.sv
gate_rows.sv ../../../build/mutants/M29/rtl/rx/crs_chase_rows.sv
