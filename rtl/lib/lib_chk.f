rtl/lib/cvy_ram_sp_chk.sv
rtl/lib/cvy_ram_tp_chk.sv
rtl/lib/cvy_cnt_bank_chk.sv
rtl/lib/cvy_ram_tp_packed_chk.sv
