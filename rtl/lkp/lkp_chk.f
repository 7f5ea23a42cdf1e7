rtl/lkp/cvy_lkp_chk.sv
