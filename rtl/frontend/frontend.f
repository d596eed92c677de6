${DTX_ROOT}/rtl/frontend/dtx_front_end.sv
