${DTX_ROOT}/dv/model/dtx_model_pkg.sv
${DTX_ROOT}/dv/model/dtx_pipe_model_pkg.sv
${DTX_ROOT}/dv/model/dtx_case_pkg.sv
