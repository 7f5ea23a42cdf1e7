[gold]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_sp.v {gold}/rtl/lib/cvy_ram_tp.v
read_verilog -I {gold}/rtl/include {gold}/rtl/buf/cvy_buf_fifo.v {gold}/rtl/buf/cvy_buf_skid.v {gold}/rtl/buf/cvy_buf_ref.v
prep -top cvy_buf_ref

[gate]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_sp.v {gold}/rtl/lib/cvy_ram_tp.v
read_verilog -I {gold}/rtl/include {gate}/rtl/buf/cvy_buf_fifo.v {gate}/rtl/buf/cvy_buf_skid.v {gate}/rtl/buf/cvy_buf_ref.v
prep -top cvy_buf_ref

# the two registers whose reset relation hides the fault
[match cvy_buf_ref]
gold-nomatch free_s3
gold-nomatch dec_valid_s3
gate-nomatch free_s3
gate-nomatch dec_valid_s3

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
