rtl/mac/cvy_mac_sbox.v
rtl/mac/cvy_mac_aes_round.v
rtl/mac/cvy_mac_aes.v
rtl/mac/cvy_mac_fifo.v
rtl/mac/cvy_mac_fetch.v
rtl/mac/cvy_mac_cand.v
rtl/mac/cvy_mac_slot.v
rtl/mac/cvy_mac_check.v
rtl/mac/cvy_mac.v
