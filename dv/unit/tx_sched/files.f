-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_tx_sched_pkg.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_ring.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_lock.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_job.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_out.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_rue.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_walk.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pick_cand.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pick_end.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pick_ctx.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pick.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched.sv
${HRM_ROOT}/dv/unit/common/tb_ctx_store_model.sv
-f ${HRM_ROOT}/formal/props.f
${HRM_ROOT}/dv/unit/tx_sched/tb.sv
