// Sequencer checker binding

bind gbf_seq gbf_seq_chk u_seq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tx_trigger      (tx_trigger),
    .txr_valid       (txr_valid),
    .txr_ready       (txr_ready),
    .txr_event_id    (txr_event_id),
    .txr_origin      (txr_origin),
    .seq_evt_start   (seq_evt_start),
    .seq_evt_active  (seq_evt_active),
    .seq_evt_abort   (seq_evt_abort),
    .seq_evt_id      (seq_evt_id),
    .seq_evt_origin  (seq_evt_origin),
    .seq_evt_brick   (seq_evt_brick),
    .seq_evt_pass    (seq_evt_pass),
    .seq_evt_index   (seq_evt_index),
    .seq_swap        (seq_swap),
    .seq_vol_start   (seq_vol_start),
    .seq_vol_end     (seq_vol_end),
    .seq_running     (seq_running),
    .seq_armed       (seq_armed),
    .seq_attempt     (seq_attempt),
    .seq_state       (seq_state),
    .seq_fetch_step  (seq_fetch_step),
    .cfg_trig_timeout(cfg_trig_timeout),
    .cfg_evt_timeout (cfg_evt_timeout)
);
