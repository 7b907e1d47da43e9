// cb_dump_checker.sv: bound checker for the dump sequencer ("Back-to-back dumps", "Overrun",
// "Accumulator read-modify-write"): take exactly at a boundary with no dump writing after its
// edge, else the overrun pulse; busy, one status pulse per dump with its own sequence number, the
// dump-time targets with grant every cycle; each accumulator word read and written at most once
// per dump and never both at one edge, no write-back with averages. The same properties as the
// formal harness formal/counter_bank/cb_formal_dump.sv where both have them.
module cb_dump_checker #(
    parameter integer NUM_CH = 16,
    parameter integer CH_W   = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            iv_bnd,
    input logic [    15:0] iv_seq,
    input logic            iv_last,
    input logic            dm_take,
    input logic            busy,
    input logic            wr_req,
    input logic            wr_gnt,
    input logic            dump_valid,
    input logic [    15:0] dump_seq,
    input logic            overrun,
    input logic            acc_rd_en,
    input logic [CH_W-1:0] acc_rd_addr,
    input logic            acc_wr_en,
    input logic [CH_W-1:0] acc_wr_addr
);
  localparam logic [7:0] WORDS_BURST = 8'(NUM_CH);
  localparam logic [7:0] WORDS_AVG = 8'(2 * NUM_CH);
  // The specification's targets from the boundary edge to dump_valid, grant every cycle.
  localparam logic [7:0] LIMIT_BURST = 8'(NUM_CH + 4);
  localparam logic [7:0] LIMIT_AVG = 8'(2 * NUM_CH + 6);

  logic              dc_avg_q;
  logic [       7:0] dc_posts_q;  // words of the dump in progress posted before this edge
  logic              dc_last_post;  // this edge posts the dump's last word
  logic              dc_inprog_q;  // a dump taken whose last word is not posted yet
  logic              dc_rep_q;  // a last word was posted at the last edge
  logic [      15:0] dc_seq_q;
  logic [      15:0] dc_rep_seq_q;
  logic [       7:0] dc_age_q;  // edges since the dump's boundary edge
  logic              dc_all_gnt_q;  // grant high in every column of the dump so far
  logic              dc_ovr_due_q;
  logic [NUM_CH-1:0] dc_read_q;
  logic [NUM_CH-1:0] dc_written_q;

  assign dc_last_post = dc_inprog_q && wr_req && wr_gnt &&
      (dc_posts_q + 8'd1 == (dc_avg_q ? WORDS_AVG : WORDS_BURST));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_avg_q     <= 1'b0;
      dc_posts_q   <= '0;
      dc_read_q    <= '0;
      dc_written_q <= '0;
    end else if (dm_take) begin
      // A take at the last post: that post closes the old dump, the count starts over.
      dc_avg_q     <= iv_last;
      dc_posts_q   <= '0;
      dc_read_q    <= '0;
      dc_written_q <= '0;
    end else begin
      if (wr_req && wr_gnt) dc_posts_q <= dc_posts_q + 8'd1;
      if (acc_rd_en) dc_read_q[acc_rd_addr] <= 1'b1;
      if (acc_wr_en) dc_written_q[acc_wr_addr] <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_inprog_q  <= 1'b0;
      dc_rep_q     <= 1'b0;
      dc_seq_q     <= '0;
      dc_rep_seq_q <= '0;
      dc_age_q     <= '0;
      dc_all_gnt_q <= 1'b0;
      dc_ovr_due_q <= 1'b0;
    end else begin
      dc_rep_q     <= dc_last_post;
      dc_ovr_due_q <= iv_bnd && !dm_take;
      if (dc_age_q != 8'hff) dc_age_q <= dc_age_q + 8'd1;
      dc_all_gnt_q <= dc_all_gnt_q && wr_gnt;
      if (dc_last_post) begin
        dc_inprog_q  <= 1'b0;
        dc_rep_seq_q <= dc_seq_q;
      end
      if (dm_take) begin
        dc_inprog_q  <= 1'b1;
        dc_seq_q     <= iv_seq;
        dc_age_q     <= 8'd1;
        dc_all_gnt_q <= 1'b1;
      end
    end
  end

  // The snapshot bank is free when no dump is in progress or when this edge posts its last word.
  a_take_rule :
  assert property (@(posedge clk) disable iff (!rst_n) dm_take == (iv_bnd && (!busy || dc_last_post)))
  else $error("cb_dump_checker: a_take_rule: dm_take is not a boundary without a dump writing");

  // Otherwise the overrun pulse, in the column after the boundary.
  a_overrun_rule :
  assert property (@(posedge clk) disable iff (!rst_n) overrun == dc_ovr_due_q)
  else
    $error("cb_dump_checker: a_overrun_rule: overrun is not a boundary that found a dump writing");

  a_busy_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n) busy == dc_inprog_q)
  else $error("cb_dump_checker: a_busy_in_dump: busy is not a dump from its take to its last post");

  // One status pulse per dump taken, in the column after its last post, with its own number.
  a_one_status :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid == dc_rep_q)
  else $error("cb_dump_checker: a_one_status: dump_valid is not the column after a last post");

  a_status_seq :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid |-> dump_seq == dc_rep_seq_q)
  else $error("cb_dump_checker: a_status_seq: dump_seq is not the number of the dumped interval");

  // With grant in every column since its boundary, a dump ends within its target.
  a_dump_time :
  assert property (@(posedge clk) disable iff (!rst_n) dc_inprog_q && dc_all_gnt_q && wr_gnt |->
      dc_age_q < (dc_avg_q ? LIMIT_AVG : LIMIT_BURST))
  else $error("cb_dump_checker: a_dump_time: dump with grant every cycle past its target");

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
