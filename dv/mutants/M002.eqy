# pdu_key_valid_s6 carries the reset value of pdu_key_valid_s5 only in the
# first cycle after reset, while beat_valid_s6 still holds its reset zero, so
# the proof starts from the reset state of the Ethernet ingress
[gold]
read_verilog -I {gold}/rtl/include {gold}/rtl/ing/cvy_ing_fifo.v {gold}/rtl/ing/cvy_ing_eth_rx.v {gold}/rtl/ing/cvy_ing_eth_parse.v {gold}/rtl/ing/cvy_ing_tun.v {gold}/rtl/ing/cvy_ing_eth_rec.v {gold}/rtl/ing/cvy_ing_eth.v
hierarchy -check -top cvy_ing_eth
prep -top cvy_ing_eth
# sim writes the state after its last clock, so the reset must outlast it
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
blackbox cvy_ing_eth_rx cvy_ing_eth_parse
flatten -noscopeinfo
memory_map
opt_clean
select -assert-count 1 w:*pdu_key_valid_s5 a:init=1'0 %i
select -assert-count 1 w:*pdu_key_valid_s6 a:init=1'0 %i
select -assert-count 1 w:*beat_valid_s5 a:init=1'0 %i
select -assert-count 1 w:*beat_valid_s6 a:init=1'0 %i

[gate]
read_verilog -I {gold}/rtl/include {gold}/rtl/ing/cvy_ing_fifo.v {gold}/rtl/ing/cvy_ing_eth_rx.v {gold}/rtl/ing/cvy_ing_eth_parse.v {gate}/rtl/ing/cvy_ing_tun.v {gold}/rtl/ing/cvy_ing_eth_rec.v {gold}/rtl/ing/cvy_ing_eth.v
hierarchy -check -top cvy_ing_eth
prep -top cvy_ing_eth
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
blackbox cvy_ing_eth_rx cvy_ing_eth_parse
flatten -noscopeinfo
memory_map
opt_clean
select -assert-count 1 w:*pdu_key_valid_s5 a:init=1'1 %i
select -assert-count 1 w:*pdu_key_valid_s6 a:init=1'0 %i
select -assert-count 1 w:*beat_valid_s5 a:init=1'0 %i
select -assert-count 1 w:*beat_valid_s6 a:init=1'0 %i

# the PDU key valid bits of stages 5 and 6 with the beat valid bits that
# guard their only reader
[match cvy_ing_eth]
gold-nomatch *pdu_key_valid_s5
gold-nomatch *pdu_key_valid_s6
gold-nomatch *beat_valid_s5
gold-nomatch *beat_valid_s6
gate-nomatch *pdu_key_valid_s5
gate-nomatch *pdu_key_valid_s6
gate-nomatch *beat_valid_s5
gate-nomatch *beat_valid_s6

# one partition per signal instead of per bit
[collect *]
join *

[strategy sat]
use sat
depth 4

[strategy pdr]
use sby
engine abc pdr
