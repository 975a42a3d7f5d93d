rtl/ils_pkg.sv
rtl/ils_mmse_pkg.sv
rtl/ils_mmse_inv_pkg.sv
rtl/ils_fifo.sv
rtl/ils_fma.sv
rtl/ils_fma_lza.sv
rtl/ils_ram_sp.sv
rtl/ils_ram_rf.sv
rtl/ils_rst_sync.sv
rtl/ils_sfu_newton.sv
rtl/ils_sfu_round.sv
rtl/ils_sfu_seed.sv
rtl/ils_sfu_unpack.sv
rtl/ils_mmse_chan.sv
rtl/ils_mmse_hbuf.sv
rtl/ils_mmse_gram_convert.sv
rtl/ils_mmse_gram.sv
rtl/ils_mmse_inv_table.sv
rtl/ils_mmse_inv_file.sv
rtl/ils_mmse_inv_bbuf.sv
rtl/ils_mmse_inv_lane.sv
rtl/ils_mmse_inv_layer.sv
rtl/ils_mmse_inv.sv
rtl/ils_mmse_weight_convert.sv
rtl/ils_mmse_weight_product.sv
rtl/ils_mmse_weight_write.sv
rtl/ils_mmse_weight.sv
rtl/ils_mmse_apply_bank.sv
rtl/ils_mmse_apply_row.sv
rtl/ils_mmse_apply_issue.sv
rtl/ils_mmse_apply_info.sv
rtl/ils_mmse_skid.sv
rtl/ils_mmse_apply.sv
rtl/ils_mmse_csr.sv
rtl/ils_mmse.sv
