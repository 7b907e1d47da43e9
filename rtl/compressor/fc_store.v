// fc_store.v: FAST compressor write-port master.
// One byte register drives the write port directly: address, data, illegal
// flag and last flag are loaded together and held until the grant edge.

module fc_store #(
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    // From the engine
    input  wire              en_byte_valid,
    input  wire [       7:0] en_byte,
    input  wire              en_illegal,
    // From job control
    input  wire [ADDR_W-1:0] jc_wr_addr,
    input  wire              jc_wr_last,
    output wire              st_byte_ready,
    output wire              st_take,
    // Write port
    output wire              wr_req,
    output wire [ADDR_W-1:0] wr_addr,
    output wire [       7:0] wr_data,
    output wire              wr_illegal,
    output wire              wr_last,
    input  wire              wr_gnt,
    // Posted-write report to job control
    output wire              st_done,
    output wire              st_done_last,
    output wire              st_done_illegal
);

  `include "fc_defs.vh"

  reg                 st_req_q;
  reg [   ADDR_W-1:0] st_addr_q;
  reg [FC_BYTE_W-1:0] st_data_q;
  reg                 st_illegal_q;
  reg                 st_last_q;

  // The register takes a new byte at the same edge its old one is posted, so
  // back-to-back bytes go out on consecutive grants.
  assign st_done         = st_req_q & wr_gnt;
  assign st_byte_ready   = ~st_req_q | wr_gnt;
  assign st_take         = en_byte_valid & st_byte_ready;
  assign st_done_last    = st_done & st_last_q;
  assign st_done_illegal = st_done & st_illegal_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_req_q     <= 1'b0;
      st_addr_q    <= {ADDR_W{1'b0}};
      st_data_q    <= {FC_BYTE_W{1'b0}};
      st_illegal_q <= 1'b0;
      st_last_q    <= 1'b0;
    end else if (st_take) begin
      st_req_q     <= 1'b1;
      st_addr_q    <= jc_wr_addr;
      st_data_q    <= en_byte;
      st_illegal_q <= en_illegal;
      st_last_q    <= jc_wr_last;
    end else if (st_done) begin
      // The payload keeps its value; it means nothing while wr_req is low.
      st_req_q <= 1'b0;
    end
  end

  assign wr_req     = st_req_q;
  assign wr_addr    = st_addr_q;
  assign wr_data    = st_data_q;
  assign wr_illegal = st_illegal_q;
  assign wr_last    = st_last_q;

endmodule
