`verilator_config
// Message structs carry the widest legal field widths for every build, so
// a build leaves some fields or high bits unread.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/*" -match "*Bits of signal are not used*"
