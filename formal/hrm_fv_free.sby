[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_fifo.sv hrm_ram_1r1w.sv hrm_timer_mgr_free.sv hrm_fv_free.sv --top hrm_fv_free
prep -top hrm_fv_free

[files]
../rtl/pkg/hrm_pkg.sv
../rtl/common/hrm_assert.svh
../rtl/common/hrm_fifo.sv
../rtl/common/hrm_ram_1r1w.sv
../rtl/units/hrm_timer_mgr_free.sv
hrm_fv_free.sv
