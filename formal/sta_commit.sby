[tasks]
order
wrap
full
watch

[options]
mode bmc
order: depth 32
wrap: depth 56
full: depth 52
watch: depth 23
timeout 1440

[engines]
abc bmc3

[script]
order: read_slang -D FORMAL -D FV_ORDER -I rtl/include -f rtl/lib/lib.f -f rtl/sta/sta.f formal/cvy_sta_fv.sv --top cvy_sta_fv --blackboxed-module cvy_sta_state --blackboxed-module cvy_sta_rate --blackboxed-module cvy_sta_cnt
wrap: read_slang -D FORMAL -D FV_ORDER -D FV_PUMP=40 -I rtl/include -f rtl/lib/lib.f -f rtl/sta/sta.f formal/cvy_sta_fv.sv --top cvy_sta_fv --blackboxed-module cvy_sta_state --blackboxed-module cvy_sta_rate --blackboxed-module cvy_sta_cnt
full: read_slang -D FORMAL -D FV_ORDER -D FV_PUMP=36 -D FV_STALL -I rtl/include -f rtl/lib/lib.f -f rtl/sta/sta.f formal/cvy_sta_fv.sv --top cvy_sta_fv --blackboxed-module cvy_sta_state --blackboxed-module cvy_sta_rate --blackboxed-module cvy_sta_cnt
watch: read_slang -D FORMAL -D FV_WATCH -I rtl/include -f rtl/lib/lib.f -f rtl/sta/sta.f formal/cvy_sta_fv.sv --top cvy_sta_fv --blackboxed-module cvy_sta_state --blackboxed-module cvy_sta_rate --blackboxed-module cvy_sta_cnt
prep -top cvy_sta_fv
cutpoint -blackbox

[files]
rtl
formal/cvy_sta_fv.sv formal/cvy_sta_fv.sv
