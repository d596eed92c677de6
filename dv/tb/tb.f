+incdir+${DTX_ROOT}/dv/tb
${DTX_ROOT}/dv/tb/dtx_tb_if.sv
${DTX_ROOT}/dv/tb/dtx_tb_pkg.sv
${DTX_ROOT}/dv/tb/dtx_test_pkg.sv
${DTX_ROOT}/dv/tb/tb_top.sv
