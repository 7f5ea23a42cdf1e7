rtl/csr/cvy_csr.v
rtl/csr/cvy_csr_cfg.v
rtl/csr/cvy_csr_cmd.v
rtl/csr/cvy_csr_cnt.v
