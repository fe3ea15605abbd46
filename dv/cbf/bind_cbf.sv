// Checker binding for credit flow control

bind bd_cbf_tx bd_cbf_tx_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_credit_en      (cfg_credit_en),
    .tx_valid           (tx_valid),
    .tx_ready           (tx_ready),
    .tx_sop             (tx_sop),
    .tx_class           (tx_class),
    .bd_llr_tx_ready    (bd_llr_tx_ready),
    .bd_cbf_tx_valid    (bd_cbf_tx_valid),
    .bd_cbf_tx_data     (bd_cbf_tx_data),
    .bd_cbf_tx_sop      (bd_cbf_tx_sop),
    .bd_cbf_tx_eop      (bd_cbf_tx_eop),
    .bd_llr_tx_init_done(bd_llr_tx_init_done),
    .charged_q          (charged_q),
    .released_q         (released_q),
    .buf_q              (buf_q),
    .held_q             (held_q),
    .adjust_s2          (adjust_s2),
    .refund_s2          (refund_s2),
    .pending_units      (pending_units),
    .beat_charges       (beat_charges),
    .accept             (accept),
    .class_open_q       (class_open_q)
);

bind bd_cbf_rx bd_cbf_rx_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_cbf_rx_buf       (cfg_cbf_rx_buf),
    .cr_release_valid     (cr_release_valid),
    .cr_release_class     (cr_release_class),
    .cr_drained           (cr_drained),
    .bd_llr_rx_reset_mark (bd_llr_rx_reset_mark),
    .bd_llr_cr_sent       (bd_llr_cr_sent),
    .bd_cbf_cr_due        (bd_cbf_cr_due),
    .bd_cbf_cr_urgent     (bd_cbf_cr_urgent),
    .bd_cbf_cr_class      (bd_cbf_cr_class),
    .bd_cbf_cr_count      (bd_cbf_cr_count),
    .bd_cbf_hold_init_ack (bd_cbf_hold_init_ack),
    .bd_cbf_alarm_overflow(bd_cbf_alarm_overflow),
    .release_valid_s1     (release_valid_s1),
    .rebase               (rebase),
    .delivered_q          (delivered_q),
    .released_q           (released_q),
    .changed_q            (changed_q)
);
