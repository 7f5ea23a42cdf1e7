# the reset ones of select_s2 leave select_s4 while the sequencer is still
# in its initialization sweep, so the proof starts from the reset state

# prep is left out because its opt_merge folds the state decode of the
# sequencer into lkp_tbl_ready and the write valid of the defaults into
# tn_wr_valid, which eqy would then cut as match points
[gold]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lkp/cvy_lkp_exact.v {gold}/rtl/lkp/cvy_lkp_tern.v
read_verilog -I {gold}/rtl/include {gold}/rtl/lkp/cvy_lkp_dflt.v {gold}/rtl/lkp/cvy_lkp.v
hierarchy -check -top cvy_lkp
proc
memory -nomap
setattr -set init 3'd0 w:state_q
setattr -set init 24'h000000 cvy_lkp_dflt/w:select_s2
setattr -set init 24'h000000 cvy_lkp_dflt/w:select_s3
setattr -set init 24'h000000 cvy_lkp_dflt/w:select_s4
setattr -set init 24'h000000 cvy_lkp_dflt/w:valid_q
setattr -set init 1'b0 cvy_lkp_dflt/w:df_valid_s5
flatten -noscopeinfo
memory_map
opt_clean

[gate]
read_verilog -lib -I {gold}/rtl/include {gold}/rtl/lkp/cvy_lkp_exact.v {gold}/rtl/lkp/cvy_lkp_tern.v
read_verilog -I {gold}/rtl/include {gate}/rtl/lkp/cvy_lkp_dflt.v {gold}/rtl/lkp/cvy_lkp.v
hierarchy -check -top cvy_lkp
proc
memory -nomap
setattr -set init 3'd0 w:state_q
setattr -set init 24'hffffff cvy_lkp_dflt/w:select_s2
setattr -set init 24'h000000 cvy_lkp_dflt/w:select_s3
setattr -set init 24'h000000 cvy_lkp_dflt/w:select_s4
setattr -set init 24'h000000 cvy_lkp_dflt/w:valid_q
setattr -set init 1'b0 cvy_lkp_dflt/w:df_valid_s5
flatten -noscopeinfo
memory_map
opt_clean

# the select pipeline, the valid bits and the outputs of the defaults, and the
# sequencer state with the write strobes that it holds off during the sweep
[match cvy_lkp]
gold-nomatch u_dflt.select_s*
gold-nomatch u_dflt.action_or_s4
gold-nomatch u_dflt.valid_q
gold-nomatch u_dflt.df_valid_s5
gold-nomatch u_dflt.df_action_s5
gold-nomatch u_dflt.wr_en
gold-nomatch u_dflt.wr_valid
gold-nomatch df_valid_s5
gold-nomatch df_action_s5
gold-nomatch df_wr_en
gold-nomatch df_wr_valid
gold-nomatch state_q
gold-nomatch state_next
gold-nomatch init_active
gate-nomatch u_dflt.select_s*
gate-nomatch u_dflt.action_or_s4
gate-nomatch u_dflt.valid_q
gate-nomatch u_dflt.df_valid_s5
gate-nomatch u_dflt.df_action_s5
gate-nomatch u_dflt.wr_en
gate-nomatch u_dflt.wr_valid
gate-nomatch df_valid_s5
gate-nomatch df_action_s5
gate-nomatch df_wr_en
gate-nomatch df_wr_valid
gate-nomatch state_q
gate-nomatch state_next
gate-nomatch init_active

# one partition per signal instead of per bit
[collect *]
join *

[strategy sat]
use sat
depth 4

# induction cannot relate the two copies of the sequencer state
[strategy pdr]
use sby
engine abc pdr
