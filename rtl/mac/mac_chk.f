rtl/mac/cvy_mac_aes_chk.sv
