+define+DTX_ASAP7_MACROS
${DTX_ROOT}/rtl/prim/asap7/dtx_sram_1p_model.sv
${DTX_ROOT}/rtl/prim/asap7/dtx_sram_1r1w_model.sv
${DTX_ROOT}/rtl/prim/asap7/fakeram7_256x256.sv
${DTX_ROOT}/rtl/prim/asap7/fakeram7_2048x39.sv
${DTX_ROOT}/rtl/prim/asap7/fakeram7_64x256.sv
${DTX_ROOT}/rtl/prim/asap7/fakeram7_128x64.sv
${DTX_ROOT}/rtl/prim/asap7/fakeram_256x128.sv
${DTX_ROOT}/rtl/prim/asap7/fakeram_256x64.sv
${DTX_ROOT}/rtl/prim/asap7/fakeregfile_128x64.sv
${DTX_ROOT}/rtl/prim/asap7/fakeregfile_64x64.sv
${DTX_ROOT}/rtl/prim/asap7/fakeregfile_32x46.sv
