// wp_common_bind.sv: attaches the stream slice checker to every wp_stream_slice by its ports;
// compiled in Verilator builds only.
bind wp_stream_slice wp_slice_checker #(
    .WIDTH(WIDTH)
) u_wp_slice_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
