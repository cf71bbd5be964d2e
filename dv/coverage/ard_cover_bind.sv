// Cover point bindings

`include "ard_defs.vh"

bind ard_top ard_cover u_ard_cover (
    .aclk(aclk),
    .aresetn(aresetn),
    .epoch(epoch),
    .classify_busy(op_valid || lbl_valid || rfc_valid || cls_valid),
    .ftab_packet(hop_valid && hop_data[`ARD_OPB_KIND_LSB+:`ARD_OP_W] == `ARD_OP_PKT),
    .ftab_epoch(hop_data[`ARD_OPB_EPOCH_LSB]),
    .m_axis0_tvalid(m_axis0_tvalid),
    .m_axis1_tvalid(m_axis1_tvalid),
    .m_axis_log_tvalid(m_axis_log_tvalid)
);

bind ard_parse ard_cover_parse u_ard_cover_parse (
    .aclk     (aclk),
    .aresetn  (aresetn),
    .key_valid(key_valid),
    .key_class(`ARD_KEY_EXC(key_data)),
    .key_frag (`ARD_KEY_FRAG(key_data)),
    .key_wsok (`ARD_KEY_WSOK(key_data))
);

bind ard_slot ard_cover_slot u_ard_cover_slot (
    .aclk(aclk),
    .aresetn(aresetn),
    .keyq_full({
      u_keyq1.fifo_count == `ARD_KEY_FIFO_DEPTH, u_keyq0.fifo_count == `ARD_KEY_FIFO_DEPTH
    }),
    .keyq_park({u_keyq1.park, u_keyq0.park}),
    .keyq_overrun(ovr_valid),
    .host_take(host_take),
    .host_held(slot_maint && hcmd_valid && gap_reg != GAP_OPEN),
    .flush_ahead(flush_ahead),
    .op_next_valid(take0 || take1 || host_take || scan_now)
);

bind ard_ovl ard_cover_ovl u_ard_cover_ovl (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .ovl_we       (ovl_we),
    .op_valid     (op_valid),
    .stage1_valid (pkt_valid_s1_reg),
    .stage2_valid (pkt_valid_s2_reg),
    .rule_hit     (rule_hit),
    .merge_valid  (merge_valid_reg),
    .overlay_match(merge_winner_reg[CAND_VALID_BIT]),
    .rfc_match    (merge_rfc_hit_reg),
    .overlay_wins (ovl_wins)
);

bind ard_ftab ard_cover_ftab #(
    .WAYS(WAYS)
) u_ard_cover_ftab (
    .aclk             (aclk),
    .aresetn          (aresetn),
    .u_valid          (ctx_u[C_VALID]),
    .u_port           (ctx_u[C_PORT]),
    .u_syn            (ctx_u[C_SYN]),
    .u_ack            (ctx_u[C_ACK]),
    .u_seq_wrap       (ctx_u[C_END+:32] < ctx_u[C_SEQ+:32]),
    .u_now            (ctx_u[C_NOW+:32]),
    .u_view           (upd_base),
    .u_key_equal      (view_key_equal),
    .fwd_bucket       (|(wb_wen & rel_u[R_IDX1+:4])),
    .fwd_flow         (rel_u[R_CEQ1] && (wb_updated || wb_created || wb_host)),
    .ahead_created    (rel_u[R_CEQ1] && wb_created),
    .ahead_scan_bucket(wb_scan && |(wb_wen & rel_u[R_IDX1+:4])),
    .fwd_two_ahead    (u_fwd.u_precheck.two_ahead_wrote),
    .f4_valid         (ctx_f4[C_VALID]),
    .f4_key_equal     (u_fwd.u_precheck.key_equal_f4_fix),
    .f4_live          (u_fwd.u_precheck.live_f4_fix),
    .f4_live_ahead    (u_fwd.u_precheck.live_ahead_f4_fix),
    .st_pkt           (u_upd.u_state.op_pkt),
    .st_insert        (u_upd.u_state.op_insert),
    .st_query         (u_upd.u_state.op_query),
    .st_delete        (u_upd.u_state.op_delete),
    .st_hit           (u_upd.u_state.hit),
    .st_tcp           (u_upd.u_state.is_tcp),
    .st_udp           (u_upd.u_state.is_udp),
    .st_icmp          (u_upd.u_state.is_icmp),
    .st_hit_state     (u_upd.u_state.hit_state),
    .st_new_state     (u_upd.u_state.new_state),
    .st_update        (u_upd.u_state.wr_update),
    .st_new           (u_upd.u_state.wr_new),
    .st_place         (u_upd.u_state.wr_place),
    .st_remove        (u_upd.u_state.wr_remove),
    .st_stale_remove  (u_upd.u_state.stale_remove),
    .st_set_gen       (u_upd.u_state.set_gen),
    .st_collision     (u_upd.u_state.st_collision),
    .st_out_of_state  (u_upd.u_state.st_out_of_state),
    .st_host_status   (u_upd.u_state.host_status)
);

bind ard_verdict ard_cover_verdict u_ard_cover_verdict (
    .aclk(aclk),
    .aresetn(aresetn),
    .exit0_first(exit0_valid && exit0_first),
    .exit0_reason(exit0_verdict[`ARD_VD_RSN_LSB+:`ARD_RSN_W]),
    .exit1_first(exit1_valid && exit1_first),
    .exit1_reason(exit1_verdict[`ARD_VD_RSN_LSB+:`ARD_RSN_W]),
    .log_drop(|stat_log_drop),
    .log_stalled(m_axis_log_tvalid && !m_axis_log_tready),
    .cnt_read_waits       (u_cnt.host_state_reg == u_cnt.HOST_DRAIN &&
                           u_cnt.host_kind_reg == u_cnt.KIND_READ && !u_cnt.drained),
    .cnt_read_forwarded   (u_cnt.a_valid_reg && u_cnt.a_host_reg && !u_cnt.a_clear_reg &&
                           |u_cnt.a_match),
    .cnt_update_forwarded(u_cnt.a_valid_reg && u_cnt.a_inc_reg && u_cnt.a_match[1]),
    .cnt_sweep_with_update(u_cnt.sweep_active_reg && (u_cnt.pop0 || u_cnt.pop1))
);

bind ard_ctl ard_cover_ctl u_ard_cover_ctl (
    .aclk(aclk),
    .aresetn(aresetn),
    .tbl_refused_commit (u_tbl.cmd_refused && u_tbl.wr_data == u_tbl.CMD_WRITE &&
                         u_tbl.commit_pending && u_tbl.table_ok &&
                         u_tbl.sel_bank_reg != u_tbl.active_epoch &&
                         u_tbl.range_end <= u_tbl.table_depth),
    .tbl_refused_active (u_tbl.cmd_refused && u_tbl.wr_data == u_tbl.CMD_WRITE &&
                         u_tbl.sel_bank_reg == u_tbl.active_epoch),
    .tbl_stall(u_tbl.wr_en && u_tbl.busy_reg),
    .cmd_push_refused(u_cmd.wr_error),
    .cpl_full(u_cmd.cpl_count == u_cmd.FIFO_DEPTH),
    .cmd_held_cpl_full(u_cmd.cmd_m_valid && u_cmd.cpl_count == u_cmd.FIFO_DEPTH),
    .commit_behind_flush(u_cmd.commit_pending && u_cmd.state_reg == u_cmd.ST_FLUSH_WAIT),
    .commit_waits_reval (u_cmd.state_reg == u_cmd.ST_COMMIT_WAIT && u_cmd.cur_reval &&
                         u_cmd.reval_busy),
    .commit_waits_init(u_cmd.state_reg == u_cmd.ST_COMMIT_WAIT && !u_cmd.init_done),
    .cpl_error(u_cmd.cpl_failed),
    .write_slverr(s_axil_bvalid && s_axil_bresp == 2'b10),
    .read_slverr(s_axil_rvalid && s_axil_rresp == 2'b10),
    .irq(irq)
);

bind ard_cookie ard_cover_cookie #(
    .LAT(LAT)
) u_ard_cover_cookie (
    .aclk             (aclk),
    .aresetn          (aresetn),
    .op_valid         (op_valid),
    .key_apply        (key_apply),
    .slot_valid       (valid_reg[1]),
    .slot_syn         (slot_syn_reg),
    .slot_use         (slot_use_reg),
    .slot_use_valid   (slot_use_valid_reg),
    .slot_keyed       (slot_keyed_reg),
    .step_now_match   (step_now_match),
    .step_before_match(step_before_match),
    .end_valid        (valid_reg[LAT-1]),
    .end_syn          (syn_reg[LAT-1]),
    .end_slot         (cookie_reg[LAT-1][`ARD_CK_KEY_LSB]),
    .end_keyed        (keyed_reg[LAT-1]),
    .end_pre_ok       (pre_ok_reg[LAT-1]),
    .end_ok           (result_ok)
);

bind ard_resp ard_cover_resp u_ard_cover_resp (
    .aclk       (aclk),
    .aresetn    (aresetn),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req_data   (req_data),
    .frame_valid(frame_valid),
    .frame_pop  (frame_pop),
    .frame_beats(frame_beats),
    .frame_data0(frame_data0),
    .frame_data1(frame_data1)
);

bind ard_ftab ard_cover_proxy u_ard_cover_proxy (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .op_pkt         (u_upd.u_state.op_pkt),
    .from_orig      (u_upd.u_state.from_orig),
    .rst            (u_upd.u_state.rst),
    .act_proxy      (u_upd.u_state.act_proxy),
    .proxy_miss     (u_upd.u_state.proxy_miss),
    .proxy_syn_sent (u_upd.u_state.proxy_syn_sent),
    .cookie_ack     (u_upd.u_state.cookie_ack),
    .cookie_ok      (u_upd.u_state.cookie_ok),
    .full           (u_upd.u_state.full),
    .p5_match       (u_upd.u_state.p5_match),
    .resend_due     (u_upd.u_state.resend_due),
    .wr_remove      (u_upd.u_state.wr_remove),
    .xlate          (u_upd.u_state.xlate),
    .desc_kind      (u_upd.u_state.desc_kind),
    .vd_reason      (u_upd.u_state.vd_reason),
    .st_cookie_sent (u_upd.u_state.st_cookie_sent),
    .st_cookie_valid(u_upd.u_state.st_cookie_valid),
    .st_cookie_bad  (u_upd.u_state.st_cookie_bad),
    .st_px_estab    (u_upd.u_state.st_px_estab),
    .st_px_rst      (u_upd.u_state.st_px_rst)
);

bind ard_verdict_port ard_cover_merge u_ard_cover_merge (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .frame_valid  (frame_valid),
    .frame_beats  (frame_beats),
    .gen_start    (gen_start),
    .gen_second   (gen_second_reg),
    .meter_ok     (meter_ok),
    .free_one     (free_one),
    .free_two     (free_two),
    .open_frame   (open_reg),
    .line_beat    (c_valid_reg),
    .rewrite      (a_rewrite),
    .rewrite_first(a_first_reg),
    .rewrite_ack  (a_verdict_reg[`ARD_VD_XSEL_LSB]),
    .beat_index   (a_index_reg),
    .field_start  (a_field_reg),
    .csum_start   (a_csum_reg)
);

bind ard_verdict_gen ard_cover_gen u_ard_cover_gen (
    .aclk   (aclk),
    .aresetn(aresetn),
    .push0  (push0_valid),
    .push1  (push1_valid),
    .drop0  (push0_valid && !accept0),
    .drop1  (push1_valid && !accept1)
);
