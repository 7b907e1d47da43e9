// pl_packetizer.v: one packet per started job into the code FIFO: the header, the job's
// NUM_CH code bytes from the compressor's write port, 0x00 padding for bytes a rejected job
// never wrote, and the trailer; the last trailer byte commits the packet. Each byte is written
// at its offset in the packet, so the compressor's bytes are granted at once from the start and
// the header fills the clocks without one. One packet at a time, never cut short.

module pl_packetizer #(
    parameter integer NUM_CH = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Job sequencer: start pulse, header fields held from the start, collision flag
    input  wire                          js_start,
    input  wire                          js_hdr_kind,
    input  wire                          js_hdr_bank,
    input  wire [                  15:0] js_hdr_seq,
    input  wire                          js_hdr_sat,
    input  wire                          js_hdr_partial,
    input  wire [                   7:0] js_hdr_drops,
    input  wire [                   7:0] js_hdr_ovr,
    input  wire                          js_coll,
    // Compressor write port and done
    input  wire                          fc_wr_req,
    input  wire [                   7:0] fc_wr_data,
    input  wire                          fc_wr_illegal,
    output wire                          pk_wr_gnt,
    input  wire                          fc_done_valid,
    input  wire                          fc_done_error,
    // Code FIFO: a byte and its offset in the packet; commit with the last byte
    output wire                          pk_fifo_wr,
    output wire [$clog2(NUM_CH + 8)-1:0] pk_fifo_off,
    output wire [                   7:0] pk_fifo_data,
    output wire                          pk_commit,
    // Status
    output wire [                  15:0] packets_sent,
    output wire [                  15:0] job_errors
);

  `include "pl_defs.vh"

  localparam integer IDX_W = $clog2(NUM_CH + 1);
  localparam integer OFF_W = $clog2(NUM_CH + PL_PKT_EXTRA);
  localparam [31:0] IDX_LAST_32 = NUM_CH;
  localparam [31:0] OFF_ILL_32 = NUM_CH + PL_HEAD_LEN;
  localparam [31:0] OFF_FLAGS_32 = NUM_CH + PL_HEAD_LEN + 1;
  localparam [IDX_W-1:0] IDX_LAST_CODE = IDX_LAST_32[IDX_W-1:0];
  localparam [OFF_W-1:0] OFF_ILL = OFF_ILL_32[OFF_W-1:0];
  localparam [OFF_W-1:0] OFF_FLAGS = OFF_FLAGS_32[OFF_W-1:0];
  localparam [31:0] OFF_CODE0_32 = PL_HEAD_LEN;
  localparam [OFF_W-1:0] OFF_CODE0 = OFF_CODE0_32[OFF_W-1:0];

  reg  [      2:0] pk_state_q;
  reg  [      2:0] pk_hidx_q;
  reg  [IDX_W-1:0] pk_idx_q;
  reg  [IDX_W-1:0] pk_ill_q;
  reg              pk_done_q;
  reg              pk_err_q;
  reg  [     15:0] pk_sent_q;
  reg  [     15:0] pk_errors_q;
  reg  [      7:0] pk_head_byte_c;
  reg  [      7:0] pk_byte_c;
  reg  [OFF_W-1:0] pk_off_c;
  wire             pk_run_c;
  wire             pk_post_c;
  wire             pk_head_wr_c;
  wire             pk_head_full_c;
  wire             pk_done_c;
  wire [IDX_W-1:0] pk_idx_inc_c;

  assign pk_run_c       = pk_state_q == PL_PK_RUN;
  assign pk_wr_gnt      = pk_run_c;
  assign pk_post_c      = pk_run_c & fc_wr_req;
  // A header byte goes in each clock of RUN without a code byte, in offset order.
  assign pk_head_full_c = pk_hidx_q == PL_HEAD_LEN_3;
  assign pk_head_wr_c   = pk_run_c & ~pk_post_c & ~pk_head_full_c;
  assign pk_done_c      = fc_done_valid | pk_done_q;
  assign pk_idx_inc_c   = pk_idx_q + 1'b1;

  always @* begin
    case (pk_hidx_q)
      3'd0:    pk_head_byte_c = PL_PKT_MARK;
      3'd1:    pk_head_byte_c = {js_hdr_kind, js_hdr_sat, js_hdr_partial, js_hdr_bank, 4'd0};
      3'd2:    pk_head_byte_c = js_hdr_seq[15:8];
      3'd3:    pk_head_byte_c = js_hdr_seq[7:0];
      3'd4:    pk_head_byte_c = js_hdr_drops;
      default: pk_head_byte_c = js_hdr_ovr;
    endcase
  end

  always @* begin
    pk_byte_c = PL_PAD_BYTE;
    pk_off_c  = OFF_CODE0 + {{(OFF_W - IDX_W) {1'b0}}, pk_idx_q};
    case (pk_state_q)
      PL_PK_RUN: begin
        if (pk_post_c) begin
          pk_byte_c = fc_wr_data;
        end else begin
          pk_byte_c = pk_head_byte_c;
          pk_off_c  = {{(OFF_W - 3) {1'b0}}, pk_hidx_q};
        end
      end
      PL_PK_TAIL0: begin
        pk_byte_c = {{(8 - IDX_W) {1'b0}}, pk_ill_q};
        pk_off_c  = OFF_ILL;
      end
      PL_PK_TAIL1: begin
        pk_byte_c = {js_coll, pk_err_q, 6'd0};
        pk_off_c  = OFF_FLAGS;
      end
      default: begin
      end
    endcase
  end

  assign pk_fifo_wr = pk_post_c | pk_head_wr_c | (pk_state_q == PL_PK_PAD)
      | (pk_state_q == PL_PK_TAIL0) | (pk_state_q == PL_PK_TAIL1);
  assign pk_fifo_off = pk_off_c;
  assign pk_fifo_data = pk_byte_c;
  assign pk_commit = pk_state_q == PL_PK_TAIL1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_state_q  <= PL_PK_IDLE;
      pk_hidx_q   <= 3'd0;
      pk_idx_q    <= {IDX_W{1'b0}};
      pk_ill_q    <= {IDX_W{1'b0}};
      pk_done_q   <= 1'b0;
      pk_err_q    <= 1'b0;
      pk_sent_q   <= 16'd0;
      pk_errors_q <= 16'd0;
    end else begin
      case (pk_state_q)
        PL_PK_IDLE: begin
          if (js_start) begin
            pk_state_q <= PL_PK_RUN;
            pk_hidx_q  <= 3'd0;
            pk_idx_q   <= {IDX_W{1'b0}};
            pk_ill_q   <= {IDX_W{1'b0}};
            pk_done_q  <= 1'b0;
            pk_err_q   <= 1'b0;
          end
        end
        PL_PK_RUN: begin
          if (pk_post_c) begin
            pk_idx_q <= pk_idx_inc_c;
            if (fc_wr_illegal) begin
              pk_ill_q <= pk_ill_q + 1'b1;
            end
          end
          if (pk_head_wr_c) begin
            pk_hidx_q <= pk_hidx_q + 1'b1;
          end
          // The done comes after the job's last byte; a rejected job wrote none, and its
          // done can come before the header is complete.
          if (fc_done_valid) begin
            pk_done_q <= 1'b1;
            pk_err_q  <= fc_done_error;
            if (fc_done_error && (pk_errors_q != PL_STAT_MAX)) begin
              pk_errors_q <= pk_errors_q + 1'b1;
            end
          end
          if (pk_done_c && pk_head_full_c) begin
            pk_state_q <= (pk_idx_q == IDX_LAST_CODE) ? PL_PK_TAIL0 : PL_PK_PAD;
          end
        end
        PL_PK_PAD: begin
          pk_idx_q <= pk_idx_inc_c;
          if (pk_idx_inc_c == IDX_LAST_CODE) begin
            pk_state_q <= PL_PK_TAIL0;
          end
        end
        PL_PK_TAIL0: begin
          pk_state_q <= PL_PK_TAIL1;
        end
        PL_PK_TAIL1: begin
          pk_state_q <= PL_PK_IDLE;
          if (pk_sent_q != PL_STAT_MAX) begin
            pk_sent_q <= pk_sent_q + 1'b1;
          end
        end
        default: begin
          pk_state_q <= PL_PK_IDLE;
        end
      endcase
    end
  end

  assign packets_sent = pk_sent_q;
  assign job_errors   = pk_errors_q;

endmodule
