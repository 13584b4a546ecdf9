[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 12
reach: mode cover
reach: depth 12

[engines]
bmc: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_fifo.sv hrm_ram_1r1w.sv hrm_rx_class_buf.sv hrm_fv_class.sv --top hrm_fv_class
prep -top hrm_fv_class

[files]
../rtl/pkg/hrm_pkg.sv
../rtl/common/hrm_assert.svh
../rtl/common/hrm_fifo.sv
../rtl/common/hrm_ram_1r1w.sv
../rtl/units/hrm_rx_class_buf.sv
hrm_fv_class.sv
