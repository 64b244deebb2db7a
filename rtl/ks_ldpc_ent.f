+incdir+rtl/lib
rtl/ks_pkg.sv
rtl/lib/ks_ram_sp.sv
rtl/lib/ks_ram_1r1w.sv
rtl/lib/ks_ram_banked.sv
rtl/lib/ks_rst_sync.sv
rtl/lib/ks_fifo.sv
rtl/lib/ks_reg_slice.sv
rtl/lib/ks_rr_arb.sv
rtl/lib/ks_cshift.sv
rtl/lib/ks_popcount.sv
rtl/lib/ks_crc32.sv
rtl/regs/ks_regs_log.sv
rtl/regs/ks_regs_stat.sv
rtl/regs/ks_regs.sv
rtl/profile/ks_profile_fetch.sv
rtl/profile/ks_profile_list.sv
rtl/profile/ks_profile_llr.sv
rtl/profile/ks_profile_parity.sv
rtl/profile/ks_profile_use.sv
rtl/profile/ks_profile.sv
rtl/intake/ks_intake.sv
rtl/staging/ks_softbit.sv
rtl/staging/ks_staging_banks.sv
rtl/staging/ks_staging_ctx.sv
rtl/staging/ks_staging_input.sv
rtl/staging/ks_staging_pool.sv
rtl/staging/ks_staging.sv
rtl/tracker/ks_tracker.sv
rtl/adapt/ks_adapt_pkg.sv
rtl/adapt/ks_adapt_frame.sv
rtl/adapt/ks_adapt_count.sv
rtl/adapt/ks_adapt_queue.sv
rtl/adapt/ks_adapt_bins.sv
rtl/adapt/ks_adapt_update.sv
rtl/adapt/ks_adapt.sv
rtl/health/ks_health_pkg.sv
rtl/health/ks_health_sets.sv
rtl/health/ks_health_way_select.sv
rtl/health/ks_health_table.sv
rtl/health/ks_health_events.sv
rtl/health/ks_health_score.sv
rtl/health/ks_health.sv
rtl/recovery/ks_recovery_pkg.sv
rtl/recovery/ks_recovery_plan.sv
rtl/recovery/ks_recovery_step.sv
rtl/recovery/ks_recovery_die.sv
rtl/recovery/ks_recovery_core.sv
rtl/recovery/ks_recovery_issue.sv
rtl/recovery/ks_recovery_timer.sv
rtl/recovery/ks_recovery_out.sv
rtl/recovery/ks_recovery.sv
rtl/hard_dec/ks_hard_dec_core.sv
rtl/hard_dec/ks_hard_dec_load.sv
rtl/hard_dec/ks_hard_dec_map.sv
rtl/hard_dec/ks_hard_dec_set.sv
rtl/hard_dec/ks_hard_dec_unload.sv
rtl/hard_dec/ks_hard_dec_weight.sv
rtl/hard_dec/ks_hard_dec.sv
rtl/soft_dec/ks_soft_dec_pkg.sv
rtl/soft_dec/ks_soft_dec_order.sv
rtl/soft_dec/ks_soft_dec_list.sv
rtl/soft_dec/ks_soft_dec_load.sv
rtl/soft_dec/ks_soft_dec_seq.sv
rtl/soft_dec/ks_soft_dec_read.sv
rtl/soft_dec/ks_soft_dec_write.sv
rtl/soft_dec/ks_soft_dec_unload.sv
rtl/soft_dec/ks_soft_dec.sv
rtl/stripe/ks_stripe_members.sv
rtl/stripe/ks_stripe.sv
rtl/postdec/ks_postdec_cpl.sv
rtl/postdec/ks_postdec_head.sv
rtl/postdec/ks_postdec_resp.sv
rtl/postdec/ks_postdec_write.sv
rtl/postdec/ks_postdec.sv
rtl/enc/ks_enc_core_pkg.sv
rtl/enc/ks_enc_map.sv
rtl/enc/ks_enc_gear.sv
rtl/enc/ks_enc_acc.sv
rtl/enc/ks_enc_solve.sv
rtl/enc/ks_enc_pack.sv
rtl/enc/ks_enc_core.sv
rtl/enc/ks_enc_pkg.sv
rtl/enc/ks_enc_intake.sv
rtl/enc/ks_enc_fetch.sv
rtl/enc/ks_enc_crc.sv
rtl/enc/ks_enc_buf.sv
rtl/enc/ks_enc_out.sv
rtl/enc/ks_enc_cpl.sv
rtl/enc/ks_enc.sv
rtl/ks_ldpc.sv
rtl/ks_ldpc_ent.sv
