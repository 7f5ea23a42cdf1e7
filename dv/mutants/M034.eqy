# the extra iteration selects desc_turn[5] past the end of the vector, an x
# that the if reads as false, as the simulator does
[gold]
read_verilog -I {gold}/rtl/include {gold}/rtl/ing/cvy_ing_rr.v {gold}/rtl/ing/cvy_ing_res.v
hierarchy -check -top cvy_ing_res
prep -top cvy_ing_res
flatten -noscopeinfo

[gate]
read_verilog -I {gold}/rtl/include {gold}/rtl/ing/cvy_ing_rr.v {gate}/rtl/ing/cvy_ing_res.v
hierarchy -check -top cvy_ing_res
prep -top cvy_ing_res
flatten -noscopeinfo

[strategy sat]
use sat
depth 2
