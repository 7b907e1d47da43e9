// cb_dump_checker.sv: bound checker for the dump sequencer's accumulator access ("Accumulator
// read-modify-write"): take only at a boundary when not busy, each word read and written at most
// once per dump and never both at one edge, no write-back in a dump with averages.
module cb_dump_checker #(
    parameter integer NUM_CH = 16,
    parameter integer CH_W   = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            iv_bnd,
    input logic            iv_last,
    input logic            dm_take,
    input logic            busy,
    input logic            acc_rd_en,
    input logic [CH_W-1:0] acc_rd_addr,
    input logic            acc_wr_en,
    input logic [CH_W-1:0] acc_wr_addr
);
  logic              dc_avg_q;
  logic [NUM_CH-1:0] dc_read_q;
  logic [NUM_CH-1:0] dc_written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_avg_q     <= 1'b0;
      dc_read_q    <= '0;
      dc_written_q <= '0;
    end else if (dm_take) begin
      dc_avg_q     <= iv_last;
      dc_read_q    <= '0;
      dc_written_q <= '0;
    end else begin
      if (acc_rd_en) dc_read_q[acc_rd_addr] <= 1'b1;
      if (acc_wr_en) dc_written_q[acc_wr_addr] <= 1'b1;
    end
  end

  a_take_rule :
  assert property (@(posedge clk) disable iff (!rst_n) dm_take == (iv_bnd && !busy))
  else $error("cb_dump_checker: a_take_rule: dm_take is not a boundary without a dump writing");

  a_access_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rd_en || acc_wr_en |-> busy)
  else $error("cb_dump_checker: a_access_in_dump: accumulator access outside a dump");

  a_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) (!acc_rd_en || 32'(acc_rd_addr) < NUM_CH)
      && (!acc_wr_en || 32'(acc_wr_addr) < NUM_CH))
  else $error("cb_dump_checker: a_channel_range: accumulator address beyond NUM_CH");

  a_no_same_word :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_rd_en && acc_wr_en &&
      acc_rd_addr == acc_wr_addr))
  else $error("cb_dump_checker: a_no_same_word: one accumulator word read and written at one edge");

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rd_en && !dm_take |->
      !dc_read_q[acc_rd_addr])
  else $error("cb_dump_checker: a_read_once: accumulator word read twice in a dump");

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) acc_wr_en && !dm_take |->
      !dc_written_q[acc_wr_addr])
  else $error("cb_dump_checker: a_write_once: accumulator word written twice in a dump");

  a_no_write_back_avg :
  assert property (@(posedge clk) disable iff (!rst_n) acc_wr_en |-> !dc_avg_q)
  else $error("cb_dump_checker: a_no_write_back_avg: write-back in a dump with averages");

endmodule
