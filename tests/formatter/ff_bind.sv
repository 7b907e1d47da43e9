// ff_bind.sv: attaches the stream, line and frame checkers to fast_frame_formatter, the
// serializer and sequencer checkers to their units, by their ports and registers; Verilator
// builds only.
bind fast_frame_formatter ff_stream_checker u_ff_stream_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .sr_run   (sr_run),
    .sq_pend_q(u_sequencer.sq_pend_q),
    .sq_kind_q(u_sequencer.sq_kind_q)
);

bind fast_frame_formatter ff_line_checker u_ff_line_checker (
    .clk        (clk),
    .rst_n      (rs_rst_n),
    .line_out   (line_out),
    .bit_clk    (bit_clk),
    .bit_strobe (bit_strobe),
    .frame_start(frame_start),
    .sr_begin   (sr_begin),
    .sq_period_m(sq_period_m),
    .sr_code    (sr_code)
);

bind fast_frame_formatter ff_serializer_checker u_ff_serializer_checker (
    .clk            (clk),
    .rst_n          (rs_rst_n),
    .sq_word_load   (sq_word_load),
    .sr_take        (sr_take),
    .sr_run_q       (u_serializer.sr_run_q),
    .sr_word_full_q (u_serializer.sr_word_full_q),
    .sr_word_first_q(u_serializer.sr_word_first_q),
    .sr_phase_q     (u_serializer.sr_phase_q),
    .sr_period_m_q  (u_serializer.sr_period_m_q),
    .sr_code_q      (u_serializer.sr_code_q),
    .sq_run_q       (u_sequencer.sq_run_q)
);

bind ff_sequencer ff_sequencer_checker u_ff_sequencer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sq_commit       (sq_commit),
    .sq_stop         (sq_stop),
    .sq_run_q        (sq_run_q),
    .sq_idx_q        (sq_idx_q),
    .sq_sync_len_q   (sq_sync_len_q),
    .sq_last_idx_q   (sq_last_idx_q),
    .sq_period_m_q   (sq_period_m_q),
    .sq_code_q       (sq_code_q),
    .sq_word_load    (sq_word_load),
    .sr_take         (sr_take),
    .cfg_subframe_len(cfg_subframe_len),
    .frame_start     (frame_start),
    .frame_id        (frame_id)
);

bind fast_frame_formatter ff_frame_checker u_ff_frame_checker (
    .clk             (clk),
    .rst_n           (rs_rst_n),
    .in_ready        (in_ready),
    .cfg_sync_len    (cfg_sync_len),
    .cfg_frame_len   (cfg_frame_len),
    .cfg_subframe_len(cfg_subframe_len),
    .cfg_line_code   (cfg_line_code),
    .cfg_bit_period  (cfg_bit_period),
    .line_out        (line_out),
    .bit_clk         (bit_clk),
    .bit_strobe      (bit_strobe),
    .frame_start     (frame_start),
    .frame_id        (frame_id),
    .frame_clamped   (frame_clamped),
    .fill_count      (fill_count),
    .frames_sent     (frames_sent),
    .sq_commit       (u_sequencer.sq_commit),
    .sr_run_q        (u_serializer.sr_run_q),
    .sr_end_q        (u_serializer.sr_end_q)
);
