// pl_code_fifo.v: the telemetry buffer between the packetizer and the formatter.
// CODE_DEPTH bytes behind wp_ram_1r1w; the packetizer writes each byte at its offset in the
// packet being built, and the packet becomes readable only at its commit, so the formatter never
// meets fill inside a packet. The output register is the RAM's read data, loaded whenever it is
// empty or being taken; the level counts bytes written and not yet taken.

module pl_code_fifo #(
    parameter integer NUM_CH     = 16,
    parameter integer CODE_DEPTH = 512
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Packetizer side: one byte per clock at its offset in the packet; commit with the last.
    input  wire                          pk_fifo_wr,
    input  wire [$clog2(NUM_CH + 8)-1:0] pk_fifo_off,
    input  wire [                   7:0] pk_fifo_data,
    input  wire                          pk_commit,
    // Formatter input stream
    output wire                          cf_out_valid,
    output wire [                   7:0] cf_out_data,
    input  wire                          ff_in_ready,
    // Bytes written and not yet taken by the formatter; highest level since reset.
    output wire [                  15:0] cf_level,
    output wire [                  15:0] fifo_high_water
);

  `include "pl_defs.vh"

  localparam integer CF_AW = (CODE_DEPTH > 1) ? $clog2(CODE_DEPTH) : 1;
  localparam integer OFF_W = $clog2(NUM_CH + PL_PKT_EXTRA);
  localparam [31:0] PKT_LEN_32 = NUM_CH + PL_PKT_EXTRA;
  localparam [CF_AW:0] PKT_LEN = PKT_LEN_32[CF_AW:0];

  reg  [  CF_AW:0] cf_wr_ptr_q;
  reg  [  CF_AW:0] cf_cm_ptr_q;
  reg  [  CF_AW:0] cf_rd_ptr_q;
  reg              cf_out_valid_q;
  reg  [     15:0] cf_level_q;
  reg  [     15:0] cf_high_q;
  wire [  CF_AW:0] cf_wr_ptr_d;
  wire [CF_AW-1:0] cf_wr_addr_c;
  wire             cf_take_c;
  wire             cf_issue_c;

  // The write pointer is the start of the packet being built; it moves on at the commit.
  assign cf_wr_ptr_d  = cf_wr_ptr_q + PKT_LEN;
  assign cf_wr_addr_c = cf_wr_ptr_q[CF_AW-1:0] + {{(CF_AW - OFF_W) {1'b0}}, pk_fifo_off};
  assign cf_take_c    = cf_out_valid_q & ff_in_ready;
  // Read a committed byte into the output register when it is empty or leaves now.
  assign cf_issue_c   = (cf_cm_ptr_q != cf_rd_ptr_q) & (~cf_out_valid_q | cf_take_c);

  wp_ram_1r1w #(
      .ADDR_W(CF_AW),
      .DATA_W(8),
      .DEPTH (CODE_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (pk_fifo_wr),
      .wr_addr(cf_wr_addr_c),
      .wr_data(pk_fifo_data),
      .rd_en  (cf_issue_c),
      .rd_addr(cf_rd_ptr_q[CF_AW-1:0]),
      .rd_data(cf_out_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_wr_ptr_q    <= {(CF_AW + 1) {1'b0}};
      cf_cm_ptr_q    <= {(CF_AW + 1) {1'b0}};
      cf_rd_ptr_q    <= {(CF_AW + 1) {1'b0}};
      cf_out_valid_q <= 1'b0;
      cf_level_q     <= 16'd0;
      cf_high_q      <= 16'd0;
    end else begin
      if (pk_commit) begin
        cf_wr_ptr_q <= cf_wr_ptr_d;
        cf_cm_ptr_q <= cf_wr_ptr_d;
      end
      if (cf_issue_c) begin
        cf_rd_ptr_q <= cf_rd_ptr_q + 1'b1;
      end
      cf_out_valid_q <= cf_issue_c | (cf_out_valid_q & ~cf_take_c);
      cf_level_q     <= cf_level_q + {15'd0, pk_fifo_wr} - {15'd0, cf_take_c};
      if (cf_level_q > cf_high_q) begin
        cf_high_q <= cf_level_q;
      end
    end
  end

  assign cf_out_valid    = cf_out_valid_q;
  assign cf_level        = cf_level_q;
  assign fifo_high_water = cf_high_q;

endmodule
