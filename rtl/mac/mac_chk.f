rtl/mac/cvy_mac_aes_chk.sv
rtl/mac/cvy_mac_fifo_chk.sv
rtl/mac/cvy_mac_chk.sv
