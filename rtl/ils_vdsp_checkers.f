rtl/ils_axi_slave_rd_checker.sv
rtl/ils_axi_slave_wr_checker.sv
rtl/ils_bank_arb_checker.sv
rtl/ils_cmac_checker.sv
rtl/ils_csr_checker.sv
rtl/ils_csr_run_checker.sv
rtl/ils_fetch_checker.sv
rtl/ils_fetch_pmem_checker.sv
rtl/ils_issue_checker.sv
rtl/ils_issue_dist_checker.sv
rtl/ils_permute_checker.sv
rtl/ils_sfu_checker.sv
rtl/ils_vrf_checker.sv
