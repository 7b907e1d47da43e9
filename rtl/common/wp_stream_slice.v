// wp_stream_slice.v: valid/ready register slice, a two-entry skid buffer.
// in_ready, out_valid and out_data all come from flops, so no combinational path
// runs from out_ready to in_ready and slices can be chained at full rate.

module wp_stream_slice #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    // Upstream side
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    // Downstream side
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              ss_out_valid_q;
  reg  [WIDTH-1:0] ss_out_data_q;
  reg              ss_skid_valid_q;
  reg  [WIDTH-1:0] ss_skid_data_q;
  reg              ss_in_ready_q;

  wire             ss_in_take;
  wire             ss_out_free;
  wire             ss_skid_fill;
  wire             ss_skid_drain;

  assign ss_in_take    = in_valid & ss_in_ready_q;
  // The output register can load this edge: it is empty or its beat leaves now.
  assign ss_out_free   = ~ss_out_valid_q | out_ready;
  // A beat that arrives while the output register is held parks in the skid entry;
  // in_ready was high for it because it is a flop, a clock behind out_ready.
  assign ss_skid_fill  = ss_in_take & ~ss_out_free;
  assign ss_skid_drain = ss_skid_valid_q & ss_out_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_out_valid_q  <= 1'b0;
      ss_out_data_q   <= {WIDTH{1'b0}};
      ss_skid_valid_q <= 1'b0;
      ss_in_ready_q   <= 1'b0;
    end else begin
      // The skid entry is older than any beat taken now, so it goes first.
      if (ss_out_free) begin
        ss_out_valid_q <= ss_skid_valid_q | ss_in_take;
        if (ss_skid_valid_q) begin
          ss_out_data_q <= ss_skid_data_q;
        end else if (ss_in_take) begin
          ss_out_data_q <= in_data;
        end
      end
      if (ss_skid_fill) begin
        ss_skid_valid_q <= 1'b1;
      end else if (ss_skid_drain) begin
        ss_skid_valid_q <= 1'b0;
      end
      // Ready for the next edge exactly when the skid entry will be empty.
      ss_in_ready_q <= ~(ss_skid_fill | (ss_skid_valid_q & ~ss_skid_drain));
    end
  end

  // Skid data is read only with its valid flag, so it needs no reset.
  always @(posedge clk) begin
    if (ss_skid_fill) begin
      ss_skid_data_q <= in_data;
    end
  end

  assign in_ready  = ss_in_ready_q;
  assign out_valid = ss_out_valid_q;
  assign out_data  = ss_out_data_q;

endmodule
