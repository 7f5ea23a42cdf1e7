rtl/buf/cvy_buf_chk.sv
rtl/buf/cvy_buf_cells_chk.sv
rtl/buf/cvy_buf_ref_chk.sv
rtl/buf/cvy_buf_free_chk.sv
rtl/buf/cvy_buf_fifo_chk.sv
rtl/buf/cvy_buf_skid_chk.sv
rtl/buf/cvy_buf_rdmux_chk.sv
