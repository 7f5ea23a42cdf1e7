rtl/ing/cvy_ing_rr.v
rtl/ing/cvy_ing_fifo.v
rtl/ing/cvy_ing_eth_rx.v
rtl/ing/cvy_ing_eth_parse.v
rtl/ing/cvy_ing_tun.v
rtl/ing/cvy_ing_eth_rec.v
rtl/ing/cvy_ing_eth.v
rtl/ing/cvy_ing_can.v
rtl/ing/cvy_ing_store.v
rtl/ing/cvy_ing_chan.v
rtl/ing/cvy_ing_res.v
rtl/ing/cvy_ing_drop.v
rtl/ing/cvy_ing.v
