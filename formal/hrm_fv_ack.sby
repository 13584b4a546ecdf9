[tasks]
prove
fair
reach

[options]
prove: mode prove
prove: depth 8
fair: mode prove
fair: depth 16
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_rx_parse_pkg.sv hrm_fifo.sv hrm_rr_arb.sv hrm_ack_gen.sv hrm_fv_ack.sv --top hrm_fv_ack
reach: read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_rx_parse_pkg.sv hrm_fifo.sv hrm_rr_arb.sv hrm_ack_gen.sv hrm_fv_ack.sv --top hrm_fv_ack
fair: read_slang -DSYNTHESIS -I. hrm_pkg.sv hrm_rx_parse_pkg.sv hrm_fifo.sv hrm_rr_arb.sv hrm_ack_gen.sv hrm_fv_ack.sv -G RDY_GAP=1 -G BOUND=12 -G TAKEN_BOUND=7 --top hrm_fv_ack
prep -top hrm_fv_ack
flatten
memory_map
opt -fast
techmap
opt -fast
opt_clean -purge

[files]
../rtl/pkg/hrm_pkg.sv
../rtl/units/hrm_rx_parse_pkg.sv
../rtl/common/hrm_assert.svh
../rtl/common/hrm_fifo.sv
../rtl/common/hrm_rr_arb.sv
../rtl/units/hrm_ack_gen.sv
hrm_fv_ack.sv
