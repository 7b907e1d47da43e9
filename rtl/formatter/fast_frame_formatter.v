// fast_frame_formatter.v: PCM telemetry minor-frame formatter, top level.
// Sync pattern, subframe ID word, then data bytes from the input stream (fill
// where none is ready), 8-bit words MSB first, line coded at a set bit period.
// Instances and wiring only; every output comes straight from a unit's flop.

module fast_frame_formatter (
    input  wire        clk,
    input  wire        rst_n,
    // Input byte stream
    input  wire        in_valid,
    output wire        in_ready,
    input  wire [ 7:0] in_data,
    // Configuration, sampled at each frame's commit edge
    input  wire        cfg_enable,
    input  wire [31:0] cfg_sync_pattern,
    input  wire [ 2:0] cfg_sync_len,
    input  wire [10:0] cfg_frame_len,
    input  wire [ 8:0] cfg_subframe_len,
    input  wire        cfg_sync_complement,
    input  wire [ 7:0] cfg_fill,
    input  wire [ 2:0] cfg_line_code,
    input  wire [15:0] cfg_bit_period,
    // Serial output
    output wire        line_out,
    output wire        bit_clk,
    output wire        bit_strobe,
    // Status
    output wire        frame_start,
    output wire [ 7:0] frame_id,
    output wire        frame_clamped,
    output wire [ 9:0] fill_count,
    output wire [15:0] frames_sent
);

  wire        rs_rst_n;

  wire        sq_word_load;
  wire [ 7:0] sq_word;
  wire        sq_word_first;
  wire [15:0] sq_period_m;
  wire [ 2:0] sq_line_code;

  wire        sr_take;
  wire        sr_run;
  wire        sr_begin;
  wire        sr_end;
  wire        sr_cell_start;
  wire        sr_mid;
  wire        sr_bit;
  wire [ 2:0] sr_code;

  wp_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n)
  );

  ff_sequencer u_sequencer (
      .clk                (clk),
      .rst_n              (rs_rst_n),
      .in_valid           (in_valid),
      .in_ready           (in_ready),
      .in_data            (in_data),
      .cfg_enable         (cfg_enable),
      .cfg_sync_pattern   (cfg_sync_pattern),
      .cfg_sync_len       (cfg_sync_len),
      .cfg_frame_len      (cfg_frame_len),
      .cfg_subframe_len   (cfg_subframe_len),
      .cfg_sync_complement(cfg_sync_complement),
      .cfg_fill           (cfg_fill),
      .cfg_line_code      (cfg_line_code),
      .cfg_bit_period     (cfg_bit_period),
      .sq_word_load       (sq_word_load),
      .sq_word            (sq_word),
      .sq_word_first      (sq_word_first),
      .sq_period_m        (sq_period_m),
      .sq_line_code       (sq_line_code),
      .sr_take            (sr_take),
      .sr_run             (sr_run),
      .sr_begin           (sr_begin),
      .sr_end             (sr_end),
      .frame_start        (frame_start),
      .frame_id           (frame_id),
      .frame_clamped      (frame_clamped),
      .fill_count         (fill_count),
      .frames_sent        (frames_sent)
  );

  ff_serializer u_serializer (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .sq_word_load (sq_word_load),
      .sq_word      (sq_word),
      .sq_word_first(sq_word_first),
      .sq_period_m  (sq_period_m),
      .sq_line_code (sq_line_code),
      .sr_take      (sr_take),
      .sr_run       (sr_run),
      .sr_begin     (sr_begin),
      .sr_end       (sr_end),
      .sr_cell_start(sr_cell_start),
      .sr_mid       (sr_mid),
      .sr_bit       (sr_bit),
      .sr_code      (sr_code),
      .bit_clk      (bit_clk),
      .bit_strobe   (bit_strobe)
  );

  ff_line_encoder u_line_encoder (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .sr_run       (sr_run),
      .sr_cell_start(sr_cell_start),
      .sr_mid       (sr_mid),
      .sr_bit       (sr_bit),
      .sr_code      (sr_code),
      .line_out     (line_out)
  );

endmodule
