rtl/ing/cvy_ing_chk.sv
rtl/ing/cvy_ing_fifo_chk.sv
rtl/ing/cvy_ing_store_chk.sv
rtl/ing/cvy_ing_res_chk.sv
rtl/ing/cvy_ing_eth_rec_chk.sv
