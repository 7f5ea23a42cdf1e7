[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I rtl/include -I formal -f rtl/lib/lib.f -f rtl/sta/sta.f formal/cvy_sta_cnt_fv.sv --top cvy_sta_cnt_fv
prep -top cvy_sta_cnt_fv

[files]
rtl
formal/cvy_sta_track_fv.vh formal/cvy_sta_track_fv.vh
formal/cvy_sta_cnt_fv.sv formal/cvy_sta_cnt_fv.sv
