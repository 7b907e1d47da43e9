// cb_port_checker.sv: bound checker for the fast_counter_bank ports, written from the
// specification ("Top-level ports", "Regions, banks and addresses", "Status outputs"). It
// follows dumps, banks and bases from the ports alone.
module cb_port_checker #(
    parameter integer NUM_CH = 16,
    parameter integer ADDR_W = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ADDR_W-1:0] burst_base,
    input logic [ADDR_W-1:0] avg_base,
    input logic              wr_req,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [      15:0] wr_data,
    input logic              wr_gnt,
    input logic              dump_valid,
    input logic              dump_bank,
    input logic              dump_avg,
    input logic              dump_avg_bank,
    input logic [      15:0] dump_seq,
    input logic              dump_sat,
    input logic              dump_partial,
    input logic              overrun,
    input logic [      15:0] overrun_count,
    input logic              busy
);
  localparam integer CNT_W = 16;
  localparam logic [CNT_W-1:0] WORDS_BURST = CNT_W'(NUM_CH);
  localparam logic [CNT_W-1:0] WORDS_AVG = CNT_W'(2 * NUM_CH);
  localparam logic [ADDR_W-1:0] STRIDE = ADDR_W'(NUM_CH);

  logic              pc_post;
  logic              pc_busy_q;
  logic [ADDR_W-1:0] pc_bbase_q;
  logic [ADDR_W-1:0] pc_abase_q;
  logic [ADDR_W-1:0] pc_bbase_prev_q;
  logic [ADDR_W-1:0] pc_abase_prev_q;
  logic              pc_bank_q;
  logic              pc_avg_bank_q;
  logic [ CNT_W-1:0] pc_words_q;
  logic [ADDR_W-1:0] pc_exp_addr;
  logic              pc_last_post_q;
  // A reset pulse between two edges is not seen at either edge; these flops stretch it so that
  // an attempt spanning the pulse is disabled as the reset requires.
  logic              pc_rst_hit_q;
  logic              pc_rst_hit2_q;
  logic              pc_off;
  // Declared with a value so that the first edge of a run that starts in reset is not checked
  // against flops the reset has not reached yet.
  logic              pc_rst_prev_q = 1'b0;

  assign pc_post = wr_req && wr_gnt;
  // Word i of a dump: burst words first, then the averaged words ("Dump").
  assign pc_exp_addr = (pc_words_q < WORDS_BURST) ?
      pc_bbase_q + (pc_bank_q ? STRIDE : '0) + ADDR_W'(pc_words_q) :
      pc_abase_q + (pc_avg_bank_q ? STRIDE : '0) + ADDR_W'(pc_words_q - WORDS_BURST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_busy_q       <= 1'b0;
      pc_bbase_q      <= '0;
      pc_abase_q      <= '0;
      pc_bbase_prev_q <= '0;
      pc_abase_prev_q <= '0;
      pc_bank_q       <= 1'b0;
      pc_avg_bank_q   <= 1'b0;
      pc_words_q      <= '0;
      pc_last_post_q  <= 1'b0;
    end else begin
      pc_busy_q       <= busy;
      pc_bbase_prev_q <= burst_base;
      pc_abase_prev_q <= avg_base;
      pc_last_post_q  <= 1'b0;
      // busy rises in the column after the boundary edge, or stays 1 with dump_valid when the
      // next dump was taken at the last post: the bases of that edge hold.
      if (busy && (!pc_busy_q || dump_valid)) begin
        pc_bbase_q <= pc_bbase_prev_q;
        pc_abase_q <= pc_abase_prev_q;
        pc_words_q <= '0;
      end
      if (pc_post) begin
        pc_words_q     <= pc_words_q + 1'b1;
        pc_last_post_q <= 1'b1;
      end
      if (dump_valid) begin
        pc_bank_q <= !pc_bank_q;
        if (dump_avg) pc_avg_bank_q <= !pc_avg_bank_q;
      end
    end
  end

  always @(posedge clk) begin
    pc_rst_prev_q <= !rst_n;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_rst_hit_q  <= 1'b1;
      pc_rst_hit2_q <= 1'b1;
    end else begin
      pc_rst_hit_q  <= 1'b0;
      pc_rst_hit2_q <= pc_rst_hit_q;
    end
  end

  assign pc_off = !rst_n || pc_rst_hit_q || pc_rst_hit2_q;

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (pc_off) wr_req && !wr_gnt |=> wr_req)
  else $error("cb_port_checker: a_wr_req_held: wr_req withdrawn before its grant");

  a_wr_payload_stable :
  assert property (@(posedge clk) disable iff (pc_off) wr_req && !wr_gnt |=> $stable(
      {wr_addr, wr_data}
  ))
  else $error("cb_port_checker: a_wr_payload_stable: address or data changed before the grant");

  a_wr_only_busy :
  assert property (@(posedge clk) disable iff (pc_off) wr_req |-> busy)
  else $error("cb_port_checker: a_wr_only_busy: write request while busy is 0");

  // Every posted address on the formula, bases as sampled at the dump's boundary, wrapped.
  a_wr_region :
  assert property (@(posedge clk) disable iff (pc_off) pc_post |-> wr_addr == pc_exp_addr)
  else $error("cb_port_checker: a_wr_region: write outside the dump's region or out of order");

  a_words_per_dump :
  assert property (@(posedge clk) disable iff (pc_off) dump_valid |->
      (dump_avg ? pc_words_q == WORDS_AVG : pc_words_q == WORDS_BURST))
  else $error("cb_port_checker: a_words_per_dump: dump_valid after a wrong number of words");

  a_words_bounded :
  assert property (@(posedge clk) disable iff (pc_off) pc_post |-> pc_words_q < WORDS_AVG)
  else $error("cb_port_checker: a_words_bounded: more than 2 x NUM_CH words in a dump");

  // One dump_valid per dump, in the column after its last post; busy has fallen there unless
  // the next dump was taken at that post ("Back-to-back dumps").
  a_valid_after_post :
  assert property (@(posedge clk) disable iff (pc_off) dump_valid |-> pc_last_post_q && pc_busy_q)
  else $error("cb_port_checker: a_valid_after_post: dump_valid not right after a last post");

  a_busy_fall_valid :
  assert property (@(posedge clk) disable iff (pc_off) !busy && pc_busy_q |-> dump_valid)
  else $error("cb_port_checker: a_busy_fall_valid: busy fell without dump_valid");

  a_valid_pulse :
  assert property (@(posedge clk) disable iff (pc_off) dump_valid |=> !dump_valid)
  else $error("cb_port_checker: a_valid_pulse: dump_valid longer than one cycle");

  a_status_zero :
  assert property (@(posedge clk) disable iff (pc_off) !dump_valid |-> {
      dump_bank, dump_avg, dump_avg_bank, dump_seq, dump_sat, dump_partial
  } == '0)
  else $error("cb_port_checker: a_status_zero: a status field is not 0 without dump_valid");

  a_avg_fields_zero :
  assert property (@(posedge clk) disable iff (pc_off) !dump_avg |-> !dump_avg_bank &&
      !dump_partial)
  else $error("cb_port_checker: a_avg_fields_zero: averaged bank or partial without dump_avg");

  a_banks :
  assert property (@(posedge clk) disable iff (pc_off) dump_valid |-> dump_bank == pc_bank_q &&
      (!dump_avg || dump_avg_bank == pc_avg_bank_q))
  else $error("cb_port_checker: a_banks: bank reported is not the one in turn");

  a_overrun_busy :
  assert property (@(posedge clk) disable iff (pc_off) overrun |-> pc_busy_q)
  else $error("cb_port_checker: a_overrun_busy: overrun in a column after one with busy 0");

  a_overrun_count_step :
  assert property (@(posedge clk) disable iff (pc_off) 1'b1 |=> overrun_count == ((overrun && $past(
      overrun_count
  ) != 16'hffff) ? $past(
      overrun_count
  ) + 16'd1 : $past(
      overrun_count
  )))
  else $error("cb_port_checker: a_overrun_count_step: overrun_count moved without overrun");

  a_overrun_count_no_wrap :
  assert property (@(posedge clk) disable iff (pc_off) overrun_count == 16'hffff |=>
      overrun_count == 16'hffff)
  else $error("cb_port_checker: a_overrun_count_no_wrap: overrun_count wrapped");

  a_outputs_reset :
  assert property (@(posedge clk) !rst_n && pc_rst_prev_q |-> {
      wr_req,
      wr_addr,
      wr_data,
      dump_valid,
      dump_bank,
      dump_avg,
      dump_avg_bank,
      dump_seq,
      dump_sat,
      dump_partial,
      overrun,
      overrun_count,
      busy
  } == '0)
  else $error("cb_port_checker: a_outputs_reset: an output is not at its reset value in reset");

  // A two-state simulator never sees X; the check stands for four-state tools.
  a_known :
  assert property (@(posedge clk) disable iff (pc_off) !$isunknown(
      {
        wr_req,
        wr_addr,
        wr_data,
        dump_valid,
        dump_bank,
        dump_avg,
        dump_avg_bank,
        dump_seq,
        dump_sat,
        dump_partial,
        overrun,
        overrun_count,
        busy
      }
  ))
  else $error("cb_port_checker: a_known: X on an output after reset");

endmodule
