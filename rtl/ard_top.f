+incdir+rtl
-f rtl/ard_prims.f
rtl/ard_parse_head.v
rtl/ard_parse_ext_step.v
rtl/ard_parse_ext.v
rtl/ard_parse_opt.v
rtl/ard_parse_l4.v
rtl/ard_parse.v
rtl/ard_slot_keyq.v
rtl/ard_slot.v
rtl/ard_label_level.v
rtl/ard_label_lane.v
rtl/ard_label.v
rtl/ard_rfc_table.v
rtl/ard_rfc.v
rtl/ard_ovl_match.v
rtl/ard_ovl_min.v
rtl/ard_ovl.v
rtl/ard_hash.v
rtl/ard_cookie_add.v
rtl/ard_cookie_round.v
rtl/ard_cookie_sip.v
rtl/ard_cookie.v
rtl/ard_state.v
rtl/ard_ftab_look.v
rtl/ard_ftab_fix.v
rtl/ard_ftab_cand.v
rtl/ard_ftab_cmp.v
rtl/ard_ftab_xcmp.v
rtl/ard_ftab_precheck.v
rtl/ard_ftab_place.v
rtl/ard_ftab_upd.v
rtl/ard_ftab_merge.v
rtl/ard_ftab_out.v
rtl/ard_ftab_delay.v
rtl/ard_ftab_store.v
rtl/ard_ftab_ctx.v
rtl/ard_ftab_fwd.v
rtl/ard_ftab.v
rtl/ard_age.v
rtl/ard_resp_sum.v
rtl/ard_resp_pack.v
rtl/ard_resp.v
rtl/ard_verdict_xlate.v
rtl/ard_verdict_port.v
rtl/ard_verdict_gen.v
rtl/ard_verdict_cnt.v
rtl/ard_verdict_log_port.v
rtl/ard_verdict_log.v
rtl/ard_verdict.v
rtl/ard_ctl_axil.v
rtl/ard_ctl_tbl.v
rtl/ard_ctl_cmd.v
rtl/ard_ctl_px.v
rtl/ard_ctl.v
rtl/ard_top.v
