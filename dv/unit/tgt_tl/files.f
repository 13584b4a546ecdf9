-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_win_advance.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_pkg.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_ctx.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_rspq.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_redlv.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_tmo.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_plist.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_refuse.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_match.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_pull.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_push.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_rel.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl.sv
${HRM_ROOT}/dv/unit/common/tb_ctx_store_model.sv
${HRM_ROOT}/dv/unit/tgt_tl/tb.sv
-f ${HRM_ROOT}/formal/props.f
