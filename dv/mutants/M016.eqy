# the extra pass of the loop writes level1_s3[6] and [7], which the two
# assignments after the loop overwrite in the same block
[gold]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/sta/cvy_sta_sum.v
read_verilog -I {gold}/rtl/include {gold}/rtl/sta/cvy_sta_rate.v
hierarchy -check -top cvy_sta_rate
prep -top cvy_sta_rate
flatten -noscopeinfo
memory_map

[gate]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/sta/cvy_sta_sum.v
read_verilog -I {gold}/rtl/include {gate}/rtl/sta/cvy_sta_rate.v
hierarchy -check -top cvy_sta_rate
prep -top cvy_sta_rate
flatten -noscopeinfo
memory_map

# one partition per signal instead of per bit
[collect *]
join *

[strategy sat]
use sat
depth 2
