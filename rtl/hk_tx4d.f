rtl/hk_copy_reg.v
rtl/hk_copy_en.v
rtl/hk_core.v
rtl/hk_ing.v
rtl/hk_int.v
rtl/hk_int_hb1.v
rtl/hk_int_hb2.v
rtl/hk_int_poly.v
rtl/hk_lf.v
rtl/hk_lf_core.v
rtl/hk_lf_late.v
rtl/hk_lf_cpa.v
rtl/hk_lf_csa.v
rtl/hk_lf_cset.v
rtl/hk_lf_cset_bank.v
rtl/hk_lf_cset_ctl.v
rtl/hk_lf_cset_slot.v
rtl/hk_lf_eng_bank.v
rtl/hk_lf_eng_cause.v
rtl/hk_lf_eng_csa.v
rtl/hk_lf_eng_ctl.v
rtl/hk_lf_eng_rows.v
rtl/hk_lf_eng_slot.v
rtl/hk_lf_eng_slot_ctl.v
rtl/hk_lf_eng_slot_next.v
rtl/hk_lf_eng_slot_osc.v
rtl/hk_lf_eng_sum.v
rtl/hk_lf_eng_terms.v
rtl/hk_lf_eng_thr.v
rtl/hk_lf_eng_words.v
rtl/hk_lf_engine.v
rtl/hk_lf_prod.v
rtl/hk_lf_seg.v
rtl/hk_lf_slot.v
rtl/hk_lf_slot_ctl.v
rtl/hk_lf_slot_prod.v
rtl/hk_lf_slot_sel.v
rtl/hk_lf_slot_tree.v
rtl/hk_lf_tree.v
rtl/hk_lf_xterm.v
rtl/hk_lf_xselect.v
rtl/hk_lf_xproduct.v
rtl/hk_lf_xsum.v
rtl/hk_lf_xout.v
rtl/hk_loop.v
rtl/hk_nco.v
rtl/hk_nco_tap.v
rtl/hk_nco_mix.v
rtl/hk_nco_phase.v
rtl/hk_nco_table.v
rtl/hk_obs.v
rtl/hk_obs_chan.v
rtl/hk_obs_cic.v
rtl/hk_obs_mix.v
rtl/hk_obs_power.v
rtl/hk_obs_presum.v
rtl/hk_obs_table.v
rtl/hk_osc.v
rtl/hk_osc_mod3.v
rtl/hk_out.v
rtl/hk_qz.v
rtl/hk_qz_dither.v
rtl/hk_qz_sign.v
rtl/hk_ram_1r1w.v
rtl/hk_reg.v
rtl/hk_reg_band.v
rtl/hk_reg_bank.v
rtl/hk_reg_cnt.v
rtl/hk_rst_sync.v
rtl/hk_seq.v
rtl/hk_stab.v
rtl/hk_sum.v
rtl/hk_time.v
rtl/hk_tx4d.v
