// fc_fetch.v: FAST compressor read-port master.
// One read outstanding and one word buffer: a request is raised only when the
// returned word is sure to have a place, either the engine (bypass) or the
// empty buffer, so the read port never needs a stall of its own.

module fc_fetch #(
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    // From job control
    input  wire              jc_rd_want,
    input  wire [ADDR_W-1:0] jc_rd_addr,
    output wire              fe_rd_issue,
    // Read port
    output wire              rd_req,
    output wire [ADDR_W-1:0] rd_addr,
    input  wire              rd_gnt,
    input  wire [      15:0] rd_data,
    input  wire              rd_valid,
    // To the engine
    output wire              fe_word_valid,
    output wire [      15:0] fe_word,
    input  wire              en_word_ready
);

  `include "fc_defs.vh"

  reg                  fe_req_q;
  reg  [   ADDR_W-1:0] fe_addr_q;
  reg                  fe_outstanding_q;
  reg                  fe_buf_valid_q;
  reg  [FC_WORD_W-1:0] fe_buf_word_q;

  wire                 fe_posted;
  wire                 fe_arrive;

  assign fe_rd_issue   = jc_rd_want & ~fe_req_q & ~fe_outstanding_q & ~fe_buf_valid_q;
  assign fe_posted     = fe_req_q & rd_gnt;
  // The answer may come in the grant cycle itself (read latency 0) or later;
  // a stray rd_valid, with no read granted or outstanding, is ignored.
  assign fe_arrive     = rd_valid & (fe_outstanding_q | fe_posted);

  // The buffer is only filled while no read is outstanding, so a word never
  // arrives while the buffer is full and the two never need to merge.
  assign fe_word_valid = fe_buf_valid_q | fe_arrive;
  assign fe_word       = fe_buf_valid_q ? fe_buf_word_q : rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_req_q         <= 1'b0;
      fe_addr_q        <= {ADDR_W{1'b0}};
      fe_outstanding_q <= 1'b0;
      fe_buf_valid_q   <= 1'b0;
    end else begin
      // Request and address hold, unchanged, until the grant edge.
      if (fe_rd_issue) begin
        fe_req_q  <= 1'b1;
        fe_addr_q <= jc_rd_addr;
      end else if (fe_posted) begin
        fe_req_q <= 1'b0;
      end
      // A read answered in its grant cycle is never outstanding.
      if (fe_posted & ~rd_valid) begin
        fe_outstanding_q <= 1'b1;
      end else if (fe_arrive) begin
        fe_outstanding_q <= 1'b0;
      end
      if (fe_arrive & ~en_word_ready) begin
        fe_buf_valid_q <= 1'b1;
      end else if (fe_buf_valid_q & en_word_ready) begin
        fe_buf_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fe_arrive & ~en_word_ready) begin
      fe_buf_word_q <= rd_data;
    end
  end

  assign rd_req  = fe_req_q;
  assign rd_addr = fe_addr_q;

endmodule
