`verilator_config
// Message structs carry the widest legal field widths for every build, so
// a build leaves some fields or high bits unread.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/*" -match "*Bits of signal are not used*"
// The package holds constants for every client, software and the testbench.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/hrm_pkg.sv"
// A reset synchronizer's last stage is both a data flop and the reset it releases.
lint_off -rule SYNCASYNCNET -file "*/rtl/common/hrm_rst_sync.sv"
