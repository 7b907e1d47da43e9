// wp_ram_1r1w.v: RAM wrapper, one synchronous write and one synchronous read port.
// Behavioural model, built as flops at the sizes used here; a block swaps in a
// memory macro here alone. Contents are not reset; read data is valid the clock after rd_en.

module wp_ram_1r1w #(
    parameter integer ADDR_W = 4,
    parameter integer DATA_W = 16,
    parameter integer DEPTH  = 1 << ADDR_W
) (
    input  wire              clk,
    // Write port: wr_data is stored at wr_addr at the edge where wr_en is high.
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    // Read port: rd_data holds the word at rd_addr from the edge where rd_en is
    // high until the next such edge. A read and a write of the same address at one
    // edge give the old word (read-first); a caller that needs the new one forwards it.
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

  reg [DATA_W-1:0] rm_mem_q     [0:DEPTH-1];
  reg [DATA_W-1:0] rm_rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      rm_mem_q[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rm_rd_data_q <= rm_mem_q[rd_addr];
    end
  end

  assign rd_data = rm_rd_data_q;

endmodule
