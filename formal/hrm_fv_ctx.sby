[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 17
reach: mode cover
reach: depth 17

[engines]
bmc: abc bmc3
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_ram_1p.sv hrm_ram_1r1w.sv hrm_ctx_store_queue.sv hrm_ctx_store_bank.sv hrm_ctx_store.sv hrm_fv_ctx.sv --top hrm_fv_ctx
prep -top hrm_fv_ctx

[files]
../rtl/pkg/hrm_pkg.sv
../rtl/common/hrm_assert.svh
../rtl/common/hrm_ram_1p.sv
../rtl/common/hrm_ram_1r1w.sv
../rtl/units/hrm_ctx_store_queue.sv
../rtl/units/hrm_ctx_store_bank.sv
../rtl/units/hrm_ctx_store.sv
hrm_fv_ctx.sv
