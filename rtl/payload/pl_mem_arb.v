// pl_mem_arb.v: the accumulation memory and the arbiter of its two masters.
// The counter bank's write port is granted in every clock it asks, so its dump is never
// delayed; the compressor's read port takes every clock without a write. One access per
// clock; read data and rd_valid come in the clock after the read's grant.

module pl_mem_arb #(
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    // Counter bank write port
    input  wire              cb_wr_req,
    input  wire [ADDR_W-1:0] cb_wr_addr,
    input  wire [      15:0] cb_wr_data,
    output wire              ar_cb_gnt,
    output wire              ar_cb_post,
    // Compressor read port
    input  wire              fc_rd_req,
    input  wire [ADDR_W-1:0] fc_rd_addr,
    output wire              ar_rd_gnt,
    output wire [      15:0] ar_rd_data,
    output wire              ar_rd_valid
);

  wire              ar_en_c;
  wire [ADDR_W-1:0] ar_addr_c;
  reg               ar_rd_valid_q;

  assign ar_cb_gnt  = 1'b1;
  assign ar_cb_post = cb_wr_req;
  assign ar_rd_gnt  = fc_rd_req & ~cb_wr_req;

  assign ar_en_c    = cb_wr_req | fc_rd_req;
  assign ar_addr_c  = cb_wr_req ? cb_wr_addr : fc_rd_addr;

  wp_ram_1p #(
      .ADDR_W(ADDR_W),
      .DATA_W(16)
  ) u_ram (
      .clk    (clk),
      .en     (ar_en_c),
      .wr     (cb_wr_req),
      .addr   (ar_addr_c),
      .wr_data(cb_wr_data),
      .rd_data(ar_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_rd_valid_q <= 1'b0;
    end else begin
      ar_rd_valid_q <= ar_rd_gnt;
    end
  end

  assign ar_rd_valid = ar_rd_valid_q;

endmodule
