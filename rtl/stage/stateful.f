${DTX_ROOT}/rtl/pkg/dtx_stateful_pkg.sv
${DTX_ROOT}/rtl/stage/dtx_stateful_meter.sv
${DTX_ROOT}/rtl/stage/dtx_stateful.sv
