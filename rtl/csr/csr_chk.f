rtl/csr/cvy_csr_chk.sv
