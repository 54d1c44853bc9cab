# Four-lane loop closure at reduced order, for its layout
syn/hk_loop_closure.v
rtl/hk_copy_reg.v
rtl/hk_copy_en.v
rtl/hk_lf_seg.v
rtl/hk_lf_core.v
rtl/hk_lf_late.v
rtl/hk_lf_cpa.v
rtl/hk_lf_tree.v
rtl/hk_lf_prod.v
rtl/hk_lf_csa.v
rtl/hk_qz.v
rtl/hk_qz_sign.v
rtl/hk_qz_dither.v
rtl/hk_stab.v
