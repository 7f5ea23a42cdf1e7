[gold]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_sp.v {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/lib/cvy_ram_tp_packed.v
read_verilog -I {gold}/rtl/include {gold}/rtl/buf/cvy_buf_fifo.v {gold}/rtl/buf/cvy_buf_skid.v {gold}/rtl/buf/cvy_buf_ref.v
prep -top cvy_buf_ref
setattr -set init 1'b0 w:dec_valid_s3
setattr -set init 1'b0 w:free_s3

[gate]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_sp.v {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/lib/cvy_ram_tp_packed.v
read_verilog -I {gold}/rtl/include {gate}/rtl/buf/cvy_buf_fifo.v {gate}/rtl/buf/cvy_buf_skid.v {gate}/rtl/buf/cvy_buf_ref.v
prep -top cvy_buf_ref
setattr -set init 1'b0 w:dec_valid_s3
setattr -set init 1'b1 w:free_s3

# the two registers whose reset relation hides the fault, from their reset
# values in the product and in the row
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
