[tasks]
safety
lost

[options]
mode bmc
safety: depth 16
lost: depth 17
timeout 540

[engines]
smtbmc bitwuzla

[script]
safety: read_slang -D FORMAL -I rtl/include -f rtl/lib/lib.f -f rtl/rel/rel.f formal/cvy_rel_fv.sv --top cvy_rel_fv
lost: read_slang -D FORMAL -D FV_LOST -I rtl/include -f rtl/lib/lib.f -f rtl/rel/rel.f formal/cvy_rel_fv.sv --top cvy_rel_fv
prep -top cvy_rel_fv

[files]
rtl
formal/cvy_rel_fv.sv formal/cvy_rel_fv.sv
