+incdir+${HRM_ROOT}/rtl/common
${HRM_ROOT}/rtl/pkg/hrm_pkg.sv
${HRM_ROOT}/rtl/common/hrm_rst_sync.sv
${HRM_ROOT}/rtl/common/hrm_ram_1r1w.sv
${HRM_ROOT}/rtl/common/hrm_ram_1p.sv
${HRM_ROOT}/rtl/common/hrm_fifo.sv
${HRM_ROOT}/rtl/common/hrm_fifo_head.sv
${HRM_ROOT}/rtl/common/hrm_fifo_ram.sv
${HRM_ROOT}/rtl/common/hrm_rr_arb.sv
