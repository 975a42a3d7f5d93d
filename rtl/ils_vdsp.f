rtl/ils_pkg.sv
rtl/ils_axi_pkg.sv
rtl/ils_issue_pkg.sv
rtl/ils_acc.sv
rtl/ils_agu.sv
rtl/ils_axi_burst.sv
rtl/ils_axi_decode.sv
rtl/ils_axi_rd_beat.sv
rtl/ils_axi_slave.sv
rtl/ils_axi_wr_beat.sv
rtl/ils_bank_arb.sv
rtl/ils_cmac.sv
rtl/ils_cmac_elem.sv
rtl/ils_csr.sv
rtl/ils_csr_counter.sv
rtl/ils_debug.sv
rtl/ils_decode.sv
rtl/ils_dmem.sv
rtl/ils_fadd.sv
rtl/ils_fetch.sv
rtl/ils_fetch_queue.sv
rtl/ils_fifo.sv
rtl/ils_fma.sv
rtl/ils_fma_lza.sv
rtl/ils_issue.sv
rtl/ils_lane.sv
rtl/ils_loop_seq.sv
rtl/ils_lsu.sv
rtl/ils_permute.sv
rtl/ils_permute_node.sv
rtl/ils_pmem.sv
rtl/ils_ram_sp.sv
rtl/ils_rst_sync.sv
rtl/ils_scalar.sv
rtl/ils_scoreboard.sv
rtl/ils_sfu.sv
rtl/ils_sfu_convert.sv
rtl/ils_sfu_newton.sv
rtl/ils_sfu_round.sv
rtl/ils_sfu_seed.sv
rtl/ils_sfu_unpack.sv
rtl/ils_vdsp.sv
rtl/ils_vrf.sv
