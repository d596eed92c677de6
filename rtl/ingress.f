-f ${DTX_ROOT}/rtl/common.f
-f ${DTX_ROOT}/rtl/frontend/frontend.f
-f ${DTX_ROOT}/rtl/parser/parser.f
-f ${DTX_ROOT}/rtl/reorder/reorder.f
-f ${DTX_ROOT}/rtl/stage/exact.f
-f ${DTX_ROOT}/rtl/stage/lpm.f
-f ${DTX_ROOT}/rtl/stage/stateful.f
-f ${DTX_ROOT}/rtl/stage/stage.f
-f ${DTX_ROOT}/rtl/deparser/deparser.f
-f ${DTX_ROOT}/rtl/output/output.f
-f ${DTX_ROOT}/rtl/config/config.f
${DTX_ROOT}/rtl/top/dtx_core.sv
${DTX_ROOT}/rtl/top/dtx_ingress_top.sv
