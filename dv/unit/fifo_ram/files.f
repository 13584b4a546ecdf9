+incdir+${HRM_ROOT}/rtl/common
${HRM_ROOT}/rtl/common/hrm_ram_1r1w.sv
${HRM_ROOT}/rtl/common/hrm_fifo_head.sv
${HRM_ROOT}/rtl/common/hrm_fifo_ram.sv
${HRM_ROOT}/dv/unit/fifo_ram/tb_fifo_ram_env.sv
${HRM_ROOT}/dv/unit/fifo_ram/tb.sv
