# the commit stage and the drop log, its only reader, in one scope
[gold]
logger -werror "Resizing cell port"
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_sp.v {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/sta/cvy_sta_rr.v {gold}/rtl/sta/cvy_sta_sum.v {gold}/rtl/sta/cvy_sta_rate.v {gold}/rtl/csr/cvy_csr_count.v
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/sta/cvy_sta_cmt.v {gold}/rtl/csr/cvy_csr_fifo.v {gold}/rtl/csr/cvy_csr_log.v {gold}/dv/mutants/cvy_sta_cmt_log.v
hierarchy -check -top cvy_sta_cmt_log
prep -top cvy_sta_cmt_log
flatten -noscopeinfo
memory_map

[gate]
logger -werror "Resizing cell port"
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_sp.v {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/sta/cvy_sta_rr.v {gold}/rtl/sta/cvy_sta_sum.v {gold}/rtl/sta/cvy_sta_rate.v {gold}/rtl/csr/cvy_csr_count.v
read_verilog -sv -I {gold}/rtl/include {gate}/rtl/sta/cvy_sta_cmt.v {gold}/rtl/csr/cvy_csr_fifo.v {gold}/rtl/csr/cvy_csr_log.v {gold}/dv/mutants/cvy_sta_cmt_log.v
hierarchy -check -top cvy_sta_cmt_log
prep -top cvy_sta_cmt_log
flatten -noscopeinfo
memory_map

# the event source and valid, and the drop log's copy of them up to its queue
[match cvy_sta_cmt_log]
gold-nomatch sta_ev_source
gold-nomatch sta_ev_valid
gold-nomatch u_cmt.sta_ev_source
gold-nomatch u_cmt.sta_ev_valid
gold-nomatch u_log.sta_ev_source
gold-nomatch u_log.sta_ev_valid
gold-nomatch u_log.cmt_word_s1
gold-nomatch u_log.cmt_drop_s1
gold-nomatch u_log.cmt_push
gold-nomatch u_log.u_cmt_fifo.push*
gate-nomatch sta_ev_source
gate-nomatch sta_ev_valid
gate-nomatch u_cmt.sta_ev_source
gate-nomatch u_cmt.sta_ev_valid
gate-nomatch u_log.sta_ev_source
gate-nomatch u_log.sta_ev_valid
gate-nomatch u_log.cmt_word_s1
gate-nomatch u_log.cmt_drop_s1
gate-nomatch u_log.cmt_push
gate-nomatch u_log.u_cmt_fifo.push*

# one partition per signal instead of per bit
[collect *]
join *

[strategy sat]
use sat
depth 4
