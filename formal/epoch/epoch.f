-f ${DTX_ROOT}/rtl/common.f
-f ${DTX_ROOT}/rtl/config/config.f
