rtl/mac/cvy_mac_sbox.v
rtl/mac/cvy_mac_aes_round.v
rtl/mac/cvy_mac_aes.v
