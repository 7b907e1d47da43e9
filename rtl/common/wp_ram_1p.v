// wp_ram_1p.v: one-port RAM wrapper, one read or write per clock, synchronous read.
// With WP_RAM_1P_MACRO defined, the IHP SG13G2 SRAM macro (1024 x 16 only; another size fails
// elaboration); otherwise a behavioural model (built as flops). Contents and read data are not
// reset; rd_data holds the last word read, from the clock after the read; a write leaves it.

module wp_ram_1p #(
    parameter integer ADDR_W = 10,
    parameter integer DATA_W = 16
) (
    input  wire              clk,
    // One access at the edge where en is high: a write when wr is high, else a read.
    input  wire              en,
    input  wire              wr,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wr_data,
    output wire [DATA_W-1:0] rd_data
);

`ifdef WP_RAM_1P_MACRO
  localparam integer RM_USE_MACRO = 1;
`else
  localparam integer RM_USE_MACRO = 0;
`endif
  localparam integer RM_MACRO_SIZE = ((ADDR_W == 10) && (DATA_W == 16)) ? 1 : 0;

  generate
    if ((RM_USE_MACRO != 0) && (RM_MACRO_SIZE == 0)) begin : g_no_macro
      // A layout build asks for the macro at a size the kit's macro does not have: fail
      // elaboration rather than build the array as flops without a word.
      wp_ram_1p_no_macro_of_this_size u_no_macro_of_this_size ();
    end else if (RM_USE_MACRO != 0) begin : g_macro
      // Read enable is the complement of the write, so a write is never a write-through
      // and leaves the macro's output register as the model does. A_DLY high is the
      // macro's recommended timing setting; the BIST port is held off.
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (wr),
          .A_REN      (~wr),
          .A_ADDR     (addr),
          .A_DIN      (wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (rd_data),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(10'd0),
          .A_BIST_DIN (16'd0),
          .A_BIST_BM  (16'd0)
      );
    end else begin : g_model
      reg [DATA_W-1:0] rm_mem_q     [0:(1<<ADDR_W)-1];
      reg [DATA_W-1:0] rm_rd_data_q;

      always @(posedge clk) begin
        if (en && wr) begin
          rm_mem_q[addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (en && !wr) begin
          rm_rd_data_q <= rm_mem_q[addr];
        end
      end

      assign rd_data = rm_rd_data_q;
    end
  endgenerate

endmodule
