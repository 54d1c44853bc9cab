# One-lane loop closure of OSC1 at the shipped resonator count, for its layout
syn/hk_slot_closure.v
rtl/hk_copy_reg.v
rtl/hk_copy_en.v
rtl/hk_lf_slot.v
rtl/hk_lf_slot_ctl.v
rtl/hk_lf_slot_sel.v
rtl/hk_lf_slot_prod.v
rtl/hk_lf_slot_tree.v
rtl/hk_lf_csa.v
rtl/hk_qz.v
rtl/hk_qz_sign.v
rtl/hk_qz_dither.v
rtl/hk_stab.v
