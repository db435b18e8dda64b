[gold]
read_slang --top crs_chase_win -G GF_M=3 -G GF_POLY=11 -G BEAT_SYMS=4 -G ETA_MAX=2 -G FCR=1 -G ROWS_W=5 -G CTXS=4 ../../../rtl/pkg/crs_pkg.sv ../../../rtl/pkg/crs_gf_pkg.sv ../../../rtl/common/crs_gf_mul.sv ../../../rtl/common/crs_gf_inv.sv ../../../rtl/rx/crs_bm.sv ../../../rtl/rx/crs_chase_eval.sv ../../../rtl/rx/crs_chase_pow.sv ../../../rtl/rx/crs_chase_forney.sv ../../../rtl/rx/crs_chase_check.sv ../../../rtl/rx/crs_chase_win.sv
prep -top crs_chase_win
flatten

[gate]
read_slang --top crs_chase_win -G GF_M=3 -G GF_POLY=11 -G BEAT_SYMS=4 -G ETA_MAX=2 -G FCR=1 -G ROWS_W=5 -G CTXS=4 ../../../rtl/pkg/crs_pkg.sv ../../../rtl/pkg/crs_gf_pkg.sv ../../../rtl/common/crs_gf_mul.sv ../../../rtl/common/crs_gf_inv.sv ../../../rtl/rx/crs_bm.sv ../../../rtl/rx/crs_chase_eval.sv ../../../rtl/rx/crs_chase_pow.sv ../../../rtl/rx/crs_chase_forney.sv ../../../rtl/rx/crs_chase_check.sv ../../../build/mutants/M26/rtl/rx/crs_chase_win.sv
prep -top crs_chase_win
flatten

# the held row and its valid flag differ only while the row is empty, so they
# are compared through the picks they cause
[match *]
gold-nomatch held_valid_q
gate-nomatch held_valid_q
gold-nomatch held_events_q
gate-nomatch held_events_q
gold-match *

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
