# retire_store carries its reset value only in the first cycle after reset,
# while arrival_single still holds its reset zero, so the proof starts from
# the reset state of the group
[gold]
read_verilog -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/rel/cvy_rel_fifo.v {gold}/rtl/rel/cvy_rel_tree.v {gold}/rtl/rel/cvy_rel_group.v
hierarchy -check -top cvy_rel_group
prep -top cvy_rel_group
# sim writes the state after its last clock, so the reset must outlast it
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
select -assert-count 1 w:retire_store a:init=1'0 %i
select -assert-count 1 w:arrival_empty a:init=1'1 %i
select -assert-count 1 w:arrival_single a:init=1'0 %i
blackbox cvy_ram_tp cvy_rel_fifo cvy_rel_tree
opt_clean

[gate]
read_verilog -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/rel/cvy_rel_fifo.v {gold}/rtl/rel/cvy_rel_tree.v {gate}/rtl/rel/cvy_rel_group.v
hierarchy -check -top cvy_rel_group
prep -top cvy_rel_group
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
select -assert-count 1 w:retire_store a:init=1'1 %i
select -assert-count 1 w:arrival_empty a:init=1'1 %i
select -assert-count 1 w:arrival_single a:init=1'0 %i
blackbox cvy_ram_tp cvy_rel_fifo cvy_rel_tree
opt_clean

# retire_store with the two arrival flags that guard its only reader
[match cvy_rel_group]
gold-nomatch retire_store
gold-nomatch arrival_empty
gold-nomatch arrival_single
gate-nomatch retire_store
gate-nomatch arrival_empty
gate-nomatch arrival_single

# one partition per signal instead of per bit
[collect *]
join *

# sat finds no answer on the 40-way selects of flush_addr and flush_tag
# within the limit, and pdr proves them in seconds
[strategy sat]
use sat
depth 4
timeout 20

[strategy pdr]
use sby
engine abc pdr
