// ff_cover_bind.sv: attaches ff_cover to fast_frame_formatter, by its ports and the sequencer's
// commit and stop strobes. Compiled in Verilator builds only.
bind fast_frame_formatter ff_cover u_ff_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .rs_rst_n           (rs_rst_n),
    .in_valid           (in_valid),
    .in_ready           (in_ready),
    .cfg_enable         (cfg_enable),
    .cfg_sync_len       (cfg_sync_len),
    .cfg_frame_len      (cfg_frame_len),
    .cfg_subframe_len   (cfg_subframe_len),
    .cfg_sync_complement(cfg_sync_complement),
    .cfg_fill           (cfg_fill),
    .cfg_sync_pattern   (cfg_sync_pattern),
    .cfg_line_code      (cfg_line_code),
    .cfg_bit_period     (cfg_bit_period),
    .sq_commit          (u_sequencer.sq_commit),
    .sq_stop            (u_sequencer.sq_stop),
    .sr_run             (sr_run),
    .bit_strobe         (bit_strobe),
    .frame_start        (frame_start),
    .frame_id           (frame_id),
    .frames_sent        (frames_sent)
);
