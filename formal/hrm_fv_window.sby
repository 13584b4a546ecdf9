[tasks]
win8
win64
reach8

[options]
win8: mode prove
win64: mode prove
win8: depth 4
win64: depth 4
reach8: mode cover
reach8: depth 12

[engines]
smtbmc bitwuzla

[script]
win8: read_slang -DSYNTHESIS -I. -G WIN=8 hrm_pkg.sv hrm_win_advance.sv hrm_fv_window.sv --top hrm_fv_window
reach8: read_slang -DSYNTHESIS -I. -G WIN=8 hrm_pkg.sv hrm_win_advance.sv hrm_fv_window.sv --top hrm_fv_window
win64: read_slang -DSYNTHESIS -I. -G WIN=64 hrm_pkg.sv hrm_win_advance.sv hrm_fv_window.sv --top hrm_fv_window
prep -top hrm_fv_window

[files]
../rtl/pkg/hrm_pkg.sv
../rtl/common/hrm_assert.svh
../rtl/units/hrm_win_advance.sv
hrm_fv_window.sv
