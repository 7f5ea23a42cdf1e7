rtl/buf/cvy_buf.v
rtl/buf/cvy_buf_cells.v
rtl/buf/cvy_buf_desc.v
rtl/buf/cvy_buf_ref.v
rtl/buf/cvy_buf_free.v
rtl/buf/cvy_buf_fifo.v
rtl/buf/cvy_buf_skid.v
rtl/buf/cvy_buf_rdmux.v
