rtl/sta/cvy_sta_rr.v
rtl/sta/cvy_sta_highest.v
rtl/sta/cvy_sta_roq.v
rtl/sta/cvy_sta_lkreq.v
rtl/sta/cvy_sta_sum.v
rtl/sta/cvy_sta_rate.v
rtl/sta/cvy_sta_cmt.v
rtl/sta/cvy_sta_pred_mark.v
rtl/sta/cvy_sta_pred.v
rtl/sta/cvy_sta_macreq.v
rtl/sta/cvy_sta_state.v
rtl/sta/cvy_sta_cnt.v
rtl/sta/cvy_sta.v
