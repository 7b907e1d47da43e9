// pl_fifo_checker.sv: bound checker of pl_code_fifo, written from the payload specification
// ("Unit interfaces", "Packet layout", "Status outputs"): no write beyond CODE_DEPTH bytes, no
// byte offered that is not committed, level = writes - takes, the formatter's input held until
// taken, the high-water mark the highest level (seen the clock after it is reached, at most).
module pl_fifo_checker #(
    parameter integer CODE_DEPTH = 512
) (
    input logic        clk,
    input logic        rst_n,
    input logic        pk_fifo_wr,
    input logic        pk_commit,
    input logic        ff_in_ready,
    input logic        cf_out_valid,
    input logic [ 7:0] cf_out_data,
    input logic [15:0] cf_level,
    input logic [15:0] fifo_high_water
);
  logic        fc_take;
  // Bytes written, committed and taken since reset, counted here from the ports.
  logic [31:0] fc_writes_q;
  logic [31:0] fc_committed_q;
  logic [31:0] fc_takes_q;
  logic [15:0] fc_max_q;
  logic        fc_rst_hit_q;
  logic        fc_rst_hit2_q;
  logic        fc_off;

  assign fc_take = cf_out_valid && ff_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_writes_q    <= '0;
      fc_committed_q <= '0;
      fc_takes_q     <= '0;
      fc_max_q       <= '0;
    end else begin
      fc_writes_q <= fc_writes_q + (pk_fifo_wr ? 32'd1 : 32'd0);
      // The commit comes with the packet's last byte.
      if (pk_commit) fc_committed_q <= fc_writes_q + (pk_fifo_wr ? 32'd1 : 32'd0);
      fc_takes_q <= fc_takes_q + (fc_take ? 32'd1 : 32'd0);
      if (cf_level > fc_max_q) fc_max_q <= cf_level;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_rst_hit_q  <= 1'b1;
      fc_rst_hit2_q <= 1'b1;
    end else begin
      fc_rst_hit_q  <= 1'b0;
      fc_rst_hit2_q <= fc_rst_hit_q;
    end
  end

  assign fc_off = !rst_n || fc_rst_hit_q || fc_rst_hit2_q;

  a_level_bounded :
  assert property (@(posedge clk) disable iff (fc_off) cf_level <= 16'(CODE_DEPTH))
  else $error("pl_fifo_checker: a_level_bounded: level above CODE_DEPTH");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (fc_off) pk_fifo_wr && !fc_take |->
      cf_level < 16'(CODE_DEPTH))
  else $error("pl_fifo_checker: a_no_overflow: a write into a full FIFO");

  a_level_counts :
  assert property (@(posedge clk) disable iff (fc_off) 32'(cf_level) == fc_writes_q - fc_takes_q)
  else $error("pl_fifo_checker: a_level_counts: level is not the bytes written and not taken");

  a_commit_with_write :
  assert property (@(posedge clk) disable iff (fc_off) pk_commit |-> pk_fifo_wr)
  else $error("pl_fifo_checker: a_commit_with_write: a commit without the packet's last byte");

  a_only_committed :
  assert property (@(posedge clk) disable iff (fc_off) cf_out_valid |-> fc_takes_q < fc_committed_q)
  else $error("pl_fifo_checker: a_only_committed: a byte offered past the last commit");

  a_out_held :
  assert property (@(posedge clk) disable iff (fc_off) cf_out_valid && !ff_in_ready |=>
      cf_out_valid && $stable(
      cf_out_data
  ))
  else $error("pl_fifo_checker: a_out_held: the formatter's input moved before it was taken");

  // "Seen": the mark may follow the level one clock later.
  a_high_water :
  assert property (@(posedge clk) disable iff (fc_off) fifo_high_water <= 16'(CODE_DEPTH))
  else $error("pl_fifo_checker: a_high_water: fifo_high_water above the depth");

  a_high_water_max :
  assert property (@(posedge clk) disable iff (fc_off) fifo_high_water >= fc_max_q)
  else $error("pl_fifo_checker: a_high_water_max: fifo_high_water below an earlier level");

  a_high_water_reached :
  assert property (@(posedge clk) disable iff (fc_off) fifo_high_water != $past(
      fifo_high_water
  ) |-> fifo_high_water > $past(
      fifo_high_water
  ) && fifo_high_water <= $past(
      cf_level
  ) + 16'd1)
  else $error("pl_fifo_checker: a_high_water_reached: fifo_high_water moved but not to a level");

endmodule
