# Overload detector against whole-value compares, at four lanes and at one
[tasks]
prove_lanes4 prove lanes4
prove_lanes1 prove lanes1
cover_lanes4 cover lanes4
cover_lanes1 cover lanes1

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
lanes4: read_slang -I. -G LANES=4 hk_copy_reg.v hk_qz_sign.v hk_stab.v hk_lf_seg.v hk_lf_slot_ctl.v hk_stab_fv.sv --top hk_stab_fv
lanes1: read_slang -I. -G LANES=1 hk_copy_reg.v hk_qz_sign.v hk_stab.v hk_lf_seg.v hk_lf_slot_ctl.v hk_stab_fv.sv --top hk_stab_fv
prep -top hk_stab_fv

[files]
../../../rtl/include/hk_defs.vh
../../../rtl/include/hk_osc_defs.vh
../../../rtl/include/hk_qz_defs.vh
../../../rtl/hk_copy_reg.v
../../../rtl/hk_qz_sign.v
../../../rtl/hk_stab.v
../../../rtl/hk_lf_seg.v
../../../rtl/hk_lf_slot_ctl.v
hk_stab_fv.sv
