# walk_left holds its reset value until the first walk, so the proof starts
# from the reset state of the walk, with the values of the product and the row
[gold]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_sp.v {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/lib/cvy_ram_tp_packed.v {gold}/rtl/buf/cvy_buf_fifo.v
read_verilog -I {gold}/rtl/include {gold}/rtl/buf/cvy_buf_free.v
hierarchy -check -top cvy_buf_free
prep -top cvy_buf_free
setattr -set init 1'b0 w:walk_busy
setattr -set init 6'b000000 w:walk_left

[gate]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_sp.v {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/lib/cvy_ram_tp_packed.v {gold}/rtl/buf/cvy_buf_fifo.v
read_verilog -I {gold}/rtl/include {gate}/rtl/buf/cvy_buf_free.v
hierarchy -check -top cvy_buf_free
prep -top cvy_buf_free
setattr -set init 1'b0 w:walk_busy
setattr -set init 6'b111111 w:walk_left

# walk_busy guards every read of walk_left
[match cvy_buf_free]
gold-nomatch walk_busy
gold-nomatch walk_left
gold-nomatch walk_left_next
gate-nomatch walk_busy
gate-nomatch walk_left
gate-nomatch walk_left_next

[strategy sat]
use sat
depth 4

# induction cannot span a walk of up to 63 cells
[strategy pdr]
use sby
engine abc pdr
