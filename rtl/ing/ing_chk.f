rtl/ing/cvy_ing_chk.sv
rtl/ing/cvy_ing_fifo_chk.sv
