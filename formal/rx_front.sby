[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
# the runs unit takes beats of four symbols or more, so the proof runs at that width
read_slang --top crs_rx_front_fv crs_pkg.sv crs_rx_marks.sv crs_rx_runs.sv crs_rx_front.sv crs_rx_front_fv.sv
prep -top crs_rx_front_fv

[files]
../rtl/pkg/crs_pkg.sv
../rtl/rx/crs_rx_marks.sv
../rtl/rx/crs_rx_runs.sv
../rtl/rx/crs_rx_front.sv
crs_rx_front_fv.sv
