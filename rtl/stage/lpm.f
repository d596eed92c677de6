${DTX_ROOT}/rtl/pkg/dtx_lpm_pkg.sv
${DTX_ROOT}/rtl/stage/dtx_ternary.sv
${DTX_ROOT}/rtl/stage/dtx_lpm_v4.sv
${DTX_ROOT}/rtl/stage/dtx_lpm_v6.sv
${DTX_ROOT}/rtl/stage/dtx_lpm.sv
