rtl/csr/cvy_csr.v
rtl/csr/cvy_csr_cfg.v
rtl/csr/cvy_csr_cmd.v
rtl/csr/cvy_csr_sec.v
rtl/csr/cvy_csr_count.v
rtl/csr/cvy_csr_cnt.v
rtl/csr/cvy_csr_fifo.v
rtl/csr/cvy_csr_log.v
rtl/csr/cvy_csr_port.v
rtl/csr/cvy_csr_bank.v
rtl/csr/cvy_csr_snap.v
