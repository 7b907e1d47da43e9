// fc_engine.v: serial engine of the FAST compressor, one for all modes.
// A word is aligned into a 16-bit shift register and shifted left until its
// leading one reaches bit 15 or the state counter is terminal; the counter
// state and the bits below the leading one then form the code byte.
module fc_engine (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fe_word_valid,
    input  wire [15:0] fe_word,
    input  wire [ 1:0] jc_mode,
    output wire        en_word_ready,
    output wire        en_byte_valid,
    output wire [ 7:0] en_byte,
    output wire        en_illegal,
    input  wire        st_byte_ready
);

  `include "fc_defs.vh"

  // Control flops.
  reg                   en_busy_q;
  reg                   en_busy_d;
  reg                   en_byte_valid_q;
  reg                   en_byte_valid_d;
  // Data flops: read only while their valid flag is set.
  reg  [ FC_WORD_W-1:0] en_sr_q;
  reg  [ FC_WORD_W-1:0] en_sr_d;
  reg                   en_word_illegal_q;
  reg                   en_word_illegal_d;
  reg  [ FC_BYTE_W-1:0] en_byte_q;
  reg  [ FC_BYTE_W-1:0] en_byte_d;
  reg                   en_illegal_q;
  reg                   en_illegal_d;

  reg  [ FC_WORD_W-1:0] en_sr_load;
  reg                   en_load_illegal;
  reg  [ FC_BYTE_W-1:0] en_byte_mux;

  wire                  en_out_free;
  wire                  en_stop;
  wire                  en_emit;
  wire                  en_load;
  wire                  en_cnt_load;
  wire [ FC_MODE_W-1:0] en_cnt_mode;
  wire                  en_cnt_step;
  wire [FC_STATE_W-1:0] sc_state;
  wire                  sc_terminal;
  wire                  sc_last_step;

  fc_state_counter u_state_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .en_cnt_load (en_cnt_load),
      .en_cnt_mode (en_cnt_mode),
      .en_cnt_step (en_cnt_step),
      .sc_state    (sc_state),
      .sc_terminal (sc_terminal),
      .sc_last_step(sc_last_step)
  );

  // The output register can take a byte when empty or being taken now.
  assign en_out_free   = ~en_byte_valid_q | st_byte_ready;
  assign en_stop       = en_busy_q & (en_sr_q[FC_WORD_W-1] | sc_terminal);
  // A stopped word waits in place until the output register can take its byte.
  assign en_emit       = en_stop & en_out_free;
  // The next word loads in the clock its predecessor emits, so no idle clock.
  assign en_word_ready = ~en_busy_q | en_emit;
  assign en_load       = fe_word_valid & en_word_ready;

  assign en_cnt_load   = en_load;
  assign en_cnt_mode   = jc_mode;
  assign en_cnt_step   = en_busy_q & ~en_stop;

  assign en_byte_valid = en_byte_valid_q;
  assign en_byte       = en_byte_q;
  assign en_illegal    = en_illegal_q;

  // Load alignment: the preset state's row is detected at bit 15. The illegal
  // 14->8 words drop D12, as the listed map rows do, and sit one or two places
  // below the detection bit so the counter stops in 10101 or 10100.
  always @* begin
    case (jc_mode)
      FC_MODE_14TO8: begin
        if (fe_word[15]) begin
          en_sr_load = {3'b001, fe_word[14:13], fe_word[11:9], 8'b0};
        end else if (fe_word[14]) begin
          en_sr_load = {2'b01, fe_word[13], fe_word[11:8], 9'b0};
        end else begin
          en_sr_load = {fe_word[13:0], 2'b00};
        end
        en_load_illegal = fe_word[15] | fe_word[14];
      end
      FC_MODE_12TO8: begin
        en_sr_load      = {fe_word[14:0], 1'b0};
        en_load_illegal = fe_word[15];
      end
      // 16->8; the reserved mode is rejected by job control and never loads.
      default: begin
        en_sr_load      = fe_word;
        en_load_illegal = 1'b0;
      end
    endcase
  end

  // Byte multiplexer: the pair gives the mantissa length, the counter bits
  // are the characteristic and the bits below the detection bit the mantissa.
  // The default item is pair 00, the 3-bit mantissa.
  always @* begin
    case (sc_state[4:3])
      FC_MANT_6: en_byte_mux = {sc_state[2:1], en_sr_q[14:9]};
      FC_MANT_5: en_byte_mux = {sc_state[2:0], en_sr_q[14:10]};
      FC_MANT_4: en_byte_mux = {1'b0, sc_state[2:0], en_sr_q[14:11]};
      default:   en_byte_mux = {2'b00, sc_state[2:0], en_sr_q[14:12]};
    endcase
  end

  always @* begin
    en_busy_d         = en_busy_q;
    en_sr_d           = en_sr_q;
    en_word_illegal_d = en_word_illegal_q;
    if (en_load) begin
      en_busy_d         = 1'b1;
      en_sr_d           = en_sr_load;
      en_word_illegal_d = en_load_illegal;
    end else if (en_emit) begin
      en_busy_d = 1'b0;
    end else if (en_cnt_step && !sc_last_step) begin
      // The last step into the terminal state keeps the data, so the
      // terminal row reads the same bits as the row before it.
      en_sr_d = {en_sr_q[FC_WORD_W-2:0], 1'b0};
    end
  end

  always @* begin
    en_byte_valid_d = en_byte_valid_q;
    en_byte_d       = en_byte_q;
    en_illegal_d    = en_illegal_q;
    if (en_emit) begin
      en_byte_valid_d = 1'b1;
      en_byte_d       = en_byte_mux;
      en_illegal_d    = en_word_illegal_q;
    end else if (st_byte_ready) begin
      en_byte_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_busy_q       <= 1'b0;
      en_byte_valid_q <= 1'b0;
    end else begin
      en_busy_q       <= en_busy_d;
      en_byte_valid_q <= en_byte_valid_d;
    end
  end

  always @(posedge clk) begin
    en_sr_q           <= en_sr_d;
    en_word_illegal_q <= en_word_illegal_d;
    en_byte_q         <= en_byte_d;
    en_illegal_q      <= en_illegal_d;
  end

endmodule
