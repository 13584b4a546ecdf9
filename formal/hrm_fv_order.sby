[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 6
reach: mode cover
reach: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_tgt_tl_pkg.sv hrm_fifo.sv hrm_rr_arb.sv hrm_win_advance.sv hrm_tgt_tl_ctx.sv hrm_fv_order.sv --top hrm_fv_order
prep -top hrm_fv_order

[files]
../rtl/pkg/hrm_pkg.sv
../rtl/units/hrm_tgt_tl_pkg.sv
../rtl/common/hrm_assert.svh
../rtl/common/hrm_fifo.sv
../rtl/common/hrm_rr_arb.sv
../rtl/units/hrm_win_advance.sv
../rtl/units/hrm_tgt_tl_ctx.sv
hrm_fv_order.sv
