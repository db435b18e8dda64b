[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top crs_rx_runs -G BEAT_SYMS=16 crs_pkg.sv gold_runs.sv
hierarchy -top crs_rx_runs
flatten
expose w:emit_s0
rename crs_rx_runs runs_gold
design -stash gold
read_slang --top crs_rx_runs -G BEAT_SYMS=16 crs_pkg.sv gate_runs.sv
hierarchy -top crs_rx_runs
flatten
expose w:emit_s0
rename crs_rx_runs runs_gate
design -stash gate
design -copy-from gold -as runs_gold runs_gold
design -copy-from gate -as runs_gate runs_gate
read_slang --top miter crs_pkg.sv M56_miter.sv
prep -top miter

[files]
crs_pkg.sv ../../../rtl/pkg/crs_pkg.sv
gold_runs.sv ../../../rtl/rx/crs_rx_runs.sv
gate_runs.sv ../../../build/mutants/M56/rtl/rx/crs_rx_runs.sv
M56_miter.sv M56_miter.sv
