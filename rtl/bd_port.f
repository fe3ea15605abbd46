rtl/common/bd_sync_bit.v
rtl/common/bd_sync_reset.v
rtl/csr/bd_csr_time.v
rtl/csr/bd_csr_stat.v
rtl/csr/bd_csr_tap.v
rtl/csr/bd_csr_irq.v
rtl/csr/bd_csr_apb.v
rtl/csr/bd_csr_ctrl.v
rtl/csr/bd_csr_counters.v
rtl/csr/bd_csr.v
rtl/common/bd_crc32_data.v
rtl/common/bd_crc32_shift.v
rtl/common/bd_crc32_beat.v
rtl/mtx/bd_mtx_in.v
rtl/mtx/bd_mtx_admit.v
rtl/mtx/bd_mtx_crc.v
rtl/mtx/bd_mtx_group.v
rtl/mtx/bd_mtx_head.v
rtl/mtx/bd_mtx_place.v
rtl/mtx/bd_mtx_place_low.v
rtl/mtx/bd_mtx_place_mid.v
rtl/mtx/bd_mtx_place_high.v
rtl/mtx/bd_mtx_merge.v
rtl/mtx/bd_mtx_fcs.v
rtl/mtx/bd_mtx_bank.v
rtl/mtx/bd_mtx_pick.v
rtl/mtx/bd_mtx_fifo.v
rtl/mtx/bd_mtx_ts.v
rtl/mtx/bd_mtx.v
rtl/pcs/bd_pcs_key.v
rtl/pcs/bd_pcs_enc.v
rtl/pcs/bd_pcs_dec.v
rtl/pcs/bd_pcs_tx.v
rtl/pcs/bd_pcs_rx.v
rtl/pcs/bd_pcs_snoop_pick.v
rtl/pcs/bd_pcs_snoop.v
rtl/pcs/bd_pcs.v
rtl/lane/bd_lane_prbs31.v
rtl/lane/bd_lane_bip.v
rtl/lane/bd_lane_stripe_map.v
rtl/lane/bd_lane_destripe_map.v
rtl/lane/bd_lane_tx_sched.v
rtl/lane/bd_lane_inject.v
rtl/lane/bd_lane_tx_stripe.v
rtl/lane/bd_lane_rx_align.v
rtl/lane/bd_lane_rx_track.v
rtl/lane/bd_lane_rx_lock.v
rtl/lane/bd_lane_rx_deskew.v
rtl/lane/bd_lane_rx_fifo.v
rtl/lane/bd_lane_rx_destripe.v
rtl/lane/bd_lane_prbs_check.v
rtl/lane/bd_lane.v
rtl/fenc/bd_fenc_par.v
rtl/fenc/bd_fenc_par_step.v
rtl/fenc/bd_fenc_window.v
rtl/fenc/bd_fenc_insert.v
rtl/fenc/bd_fenc.v
rtl/common/bd_ram_model.v
rtl/common/bd_ram_1r1w.v
rtl/fsyn/bd_fsyn_syn.v
rtl/fsyn/bd_fsyn.v
rtl/fkes/bd_fkes_step.v
rtl/fkes/bd_fkes_engine.v
rtl/fkes/bd_fkes_finish.v
rtl/fkes/bd_fkes.v
rtl/fcor/bd_fcor_flagq.v
rtl/fcor/bd_fcor_mode.v
rtl/fcor/bd_fcor_seq.v
rtl/fcor/bd_fcor_chien.v
rtl/fcor/bd_fcor_forney.v
rtl/fcor/bd_fcor_value.v
rtl/fcor/bd_fcor_bank.v
rtl/fcor/bd_fcor_store.v
rtl/fcor/bd_fcor_asm.v
rtl/fcor/bd_fcor_cut.v
rtl/fcor/bd_fcor_mk.v
rtl/fcor/bd_fcor_deg.v
rtl/fcor/bd_fcor.v
rtl/cdc/bd_cdc_ptr.v
rtl/cdc/bd_cdc_link.v
rtl/cdc/bd_cdc_data.v
rtl/cdc/bd_cdc_msg.v
rtl/cdc/bd_cdc_rxcnt.v
rtl/cdc/bd_cdc_cfg.v
rtl/cdc/bd_cdc.v
rtl/mrx/bd_mrx_hold.v
rtl/mrx/bd_mrx_delin_word.v
rtl/mrx/bd_mrx_delin_verdict.v
rtl/mrx/bd_mrx_delin.v
rtl/mrx/bd_mrx_fifo_ctrl.v
rtl/mrx/bd_mrx_fifo_data.v
rtl/mrx/bd_mrx_fifo.v
rtl/mrx/bd_mrx_ts.v
rtl/mrx/bd_mrx_out.v
rtl/mrx/bd_mrx.v
rtl/common/bd_ram_1p.v
rtl/llr/bd_llr_cnt.v
rtl/llr/bd_llr_txq.v
rtl/llr/bd_llr_take.v
rtl/llr/bd_llr_tx.v
rtl/llr/bd_llr_rx.v
rtl/llr/bd_llr_sess.v
rtl/llr/bd_llr_msg.v
rtl/llr/bd_llr.v
rtl/cbf/bd_cbf_tx_msg.v
rtl/cbf/bd_cbf_tx_out.v
rtl/cbf/bd_cbf_tx.v
rtl/cbf/bd_cbf_rx.v
rtl/cbf/bd_cbf.v
rtl/bd_port.v
