rtl/csr/cvy_csr_chk.sv
rtl/csr/cvy_csr_fifo_chk.sv
rtl/csr/cvy_csr_log_chk.sv
rtl/csr/cvy_csr_bank_chk.sv
