rtl/ils_mmse_stream_checker.sv
rtl/ils_mmse_stream_binds.sv
rtl/ils_mmse_slot_checker.sv
rtl/ils_mmse_gram_checker.sv
rtl/ils_mmse_weight_checker.sv
rtl/ils_mmse_apply_checker.sv
rtl/ils_mmse_apply_flow_checker.sv
rtl/ils_mmse_csr_checker.sv
rtl/ils_mmse_inv_checker.sv
rtl/ils_mmse_inv_file_checker.sv
