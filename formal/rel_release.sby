[tasks]
safety
unit
lost
reach

[options]
safety: mode bmc
# a late entry can first follow an earlier move of its group at step 12
safety: depth 13
unit: mode bmc
unit: depth 12
lost: mode bmc
lost: depth 15
reach: mode cover
reach: depth 13
timeout 900

[engines]
smtbmc bitwuzla

[script]
safety: read_slang -D FORMAL -I rtl/include -f rtl/lib/lib.f -f rtl/rel/rel.f formal/cvy_rel_fv.sv --top cvy_rel_group_fv
unit: read_slang -D FORMAL -I rtl/include -f rtl/lib/lib.f -f rtl/rel/rel.f formal/cvy_rel_fv.sv --top cvy_rel_fv
lost: read_slang -D FORMAL -D FV_LOST -I rtl/include -f rtl/lib/lib.f -f rtl/rel/rel.f formal/cvy_rel_fv.sv --top cvy_rel_fv
reach: read_slang -D FORMAL -D FV_REACH -I rtl/include -f rtl/lib/lib.f -f rtl/rel/rel.f formal/cvy_rel_fv.sv --top cvy_rel_group_fv
safety: prep -top cvy_rel_group_fv
unit: prep -top cvy_rel_fv
lost: prep -top cvy_rel_fv
reach: prep -top cvy_rel_group_fv

[files]
rtl
formal/cvy_rel_fv.sv formal/cvy_rel_fv.sv
