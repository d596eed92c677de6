+incdir+${DTX_ROOT}/rtl/include
${DTX_ROOT}/rtl/pkg/dtx_pkg.sv
${DTX_ROOT}/rtl/pkg/dtx_reg_pkg.sv
${DTX_ROOT}/rtl/prim/dtx_ram_1p.sv
${DTX_ROOT}/rtl/prim/dtx_ram_1r1w.sv
${DTX_ROOT}/rtl/prim/dtx_fifo.sv
${DTX_ROOT}/rtl/prim/dtx_tcam.sv
${DTX_ROOT}/rtl/prim/dtx_rst_sync.sv
