-f ${DTX_ROOT}/rtl/common.f
-f ${DTX_ROOT}/rtl/reorder/reorder.f
