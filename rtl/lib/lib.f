rtl/lib/cvy_sync_reset.v
rtl/lib/cvy_ram_sp.v
rtl/lib/cvy_ram_tp.v
rtl/lib/cvy_cnt_bank.v
rtl/lib/cvy_ram_tp_packed.v
