// Envelope checker binding

bind gbf_env gbf_env_chk u_env_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_lines       (cfg_lines),
    .cfg_nappes      (cfg_nappes),
    .seq_evt_abort   (seq_evt_abort),
    .seq_evt_id      (seq_evt_id),
    .das_fp_valid    (das_fp_valid),
    .das_fp_nappe    (das_fp_nappe),
    .das_fp_line     (das_fp_line),
    .das_fp_evt_id   (das_fp_evt_id),
    .das_fp_last     (das_fp_last),
    .env_vox_valid   (env_vox_valid),
    .env_vox_nappe   (env_vox_nappe),
    .env_vox_line    (env_vox_line),
    .env_vox_evt_id  (env_vox_evt_id),
    .env_vox_last    (env_vox_last),
    .env_flush_active(env_flush_active),
    .env_flush_evt   (env_flush_evt)
);
