[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_fifo.sv hrm_rr_arb.sv hrm_tx_sched_lock.sv hrm_fv_lock.sv --top hrm_fv_lock
prep -top hrm_fv_lock

[files]
../rtl/pkg/hrm_pkg.sv
../rtl/common/hrm_assert.svh
../rtl/common/hrm_fifo.sv
../rtl/common/hrm_rr_arb.sv
../rtl/units/hrm_tx_sched_lock.sv
hrm_fv_lock.sv
