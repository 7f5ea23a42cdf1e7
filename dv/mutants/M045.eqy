# prep_sent_len holds its reset value until the first load, so the proof
# starts from the reset state of the whole unit
[gold]
read_verilog -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/egr/cvy_egr_pack.v {gold}/rtl/egr/cvy_egr_eth_fifo.v {gold}/rtl/egr/cvy_egr_eth_late_fifo.v {gold}/rtl/egr/cvy_egr_eth_queue.v {gold}/rtl/egr/cvy_egr_eth_fetch.v {gold}/rtl/egr/cvy_egr_eth_prep.v {gold}/rtl/egr/cvy_egr_eth_chunk.v {gold}/rtl/egr/cvy_egr_eth_align.v {gold}/rtl/egr/cvy_egr_eth_out.v {gold}/rtl/egr/cvy_egr_eth_dec.v {gold}/rtl/egr/cvy_egr_eth.v
hierarchy -check -top cvy_egr_eth
prep -top cvy_egr_eth
# sim writes the state after its last clock, so the reset must outlast it
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
blackbox cvy_egr_eth_queue cvy_egr_eth_align cvy_egr_eth_out
flatten -noscopeinfo
memory_map
opt_clean
select -assert-count 1 w:u_prep.prep_sent_len a:init=11'b00000000000 %i
select -assert-count 1 w:u_prep.prep_valid a:init=1'0 %i

[gate]
read_verilog -I {gold}/rtl/include {gold}/rtl/lib/cvy_ram_tp.v {gold}/rtl/egr/cvy_egr_pack.v {gold}/rtl/egr/cvy_egr_eth_fifo.v {gold}/rtl/egr/cvy_egr_eth_late_fifo.v {gold}/rtl/egr/cvy_egr_eth_queue.v {gold}/rtl/egr/cvy_egr_eth_fetch.v {gate}/rtl/egr/cvy_egr_eth_prep.v {gold}/rtl/egr/cvy_egr_eth_chunk.v {gold}/rtl/egr/cvy_egr_eth_align.v {gold}/rtl/egr/cvy_egr_eth_out.v {gold}/rtl/egr/cvy_egr_eth_dec.v {gold}/rtl/egr/cvy_egr_eth.v
hierarchy -check -top cvy_egr_eth
prep -top cvy_egr_eth
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
blackbox cvy_egr_eth_queue cvy_egr_eth_align cvy_egr_eth_out
flatten -noscopeinfo
memory_map
opt_clean
select -assert-count 1 w:u_prep.prep_sent_len a:init=11'b11111111111 %i
select -assert-count 1 w:u_prep.prep_valid a:init=1'0 %i

# prep_sent_len and the cost pipeline up to the cost queue's RAM, with the
# valid bits that guard them
[match cvy_egr_eth]
gold-nomatch prep_sent_len
gold-nomatch prep_valid
gold-nomatch prep_take
gold-nomatch cost_push
gold-nomatch cost_push_data
gold-nomatch u_prep.prep_sent_len
gold-nomatch u_prep.prep_valid
gold-nomatch u_prep.prep_take
gold-nomatch u_chunk.prep_sent_len
gold-nomatch u_chunk.prep_valid
gold-nomatch u_chunk.prep_take
gold-nomatch u_chunk.len_c2
gold-nomatch u_chunk.len_valid_c2
gold-nomatch u_chunk.wire_c3
gold-nomatch u_chunk.wire_valid_c3
gold-nomatch u_chunk.cost_push
gold-nomatch u_chunk.cost_data
gold-nomatch u_cost_fifo.push
gold-nomatch u_cost_fifo.push_data
gold-nomatch u_cost_fifo.u_ram.wr_en
gold-nomatch u_cost_fifo.u_ram.wr_data
gate-nomatch prep_sent_len
gate-nomatch prep_valid
gate-nomatch prep_take
gate-nomatch cost_push
gate-nomatch cost_push_data
gate-nomatch u_prep.prep_sent_len
gate-nomatch u_prep.prep_valid
gate-nomatch u_prep.prep_take
gate-nomatch u_chunk.prep_sent_len
gate-nomatch u_chunk.prep_valid
gate-nomatch u_chunk.prep_take
gate-nomatch u_chunk.len_c2
gate-nomatch u_chunk.len_valid_c2
gate-nomatch u_chunk.wire_c3
gate-nomatch u_chunk.wire_valid_c3
gate-nomatch u_chunk.cost_push
gate-nomatch u_chunk.cost_data
gate-nomatch u_cost_fifo.push
gate-nomatch u_cost_fifo.push_data
gate-nomatch u_cost_fifo.u_ram.wr_en
gate-nomatch u_cost_fifo.u_ram.wr_data

# one partition per signal instead of per bit
[collect *]
join *

[strategy sat]
use sat
depth 4

# induction cannot span the wait for the first load
[strategy pdr]
use sby
engine abc pdr
