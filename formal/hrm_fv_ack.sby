[options]
mode prove
depth 30

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_fifo.sv hrm_rr_arb.sv hrm_ack_gen.sv hrm_fv_ack.sv --top hrm_fv_ack
prep -top hrm_fv_ack

[files]
../rtl/pkg/hrm_pkg.sv
../rtl/common/hrm_assert.svh
../rtl/common/hrm_fifo.sv
../rtl/common/hrm_rr_arb.sv
../rtl/units/hrm_ack_gen.sv
hrm_fv_ack.sv
