rtl/sta/cvy_sta_chk.sv
rtl/sta/cvy_sta_roq_chk.sv
rtl/sta/cvy_sta_lkreq_chk.sv
rtl/sta/cvy_sta_pred_chk.sv
rtl/sta/cvy_sta_state_chk.sv
rtl/sta/cvy_sta_cnt_chk.sv
