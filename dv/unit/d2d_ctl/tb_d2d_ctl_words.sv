module tb_d2d_ctl_words
  import tb_d2d_ctl_pkg::*;
#(
    parameter int LANES = 184
) (
    input logic clk,
    input logic rst_n,
    input longint now,
    input logic [LANES-1:0] lanes,
    output logic word_valid,
    output logic word_crc_ok,
    output logic [3:0] word_type,
    output logic [LANES-1:0] word_payload,
    output longint word_start
);

  typedef enum int {
    W_HUNT,
    W_TYPE,
    W_PAYLOAD,
    W_CRC
  } word_state_e;

  word_state_e state;
  bit [7:0] history;
  int history_bits;
  int field_bits;
  int payload_len;
  bit [3:0] kind;
  bit [MAX_BITS-1:0] body;
  bit [15:0] crc;
  longint start;

  // a bit is read only when every lane carries it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= W_HUNT;
      history_bits <= 0;
      word_valid <= 1'b0;
      word_crc_ok <= 1'b0;
      word_type <= '0;
      word_payload <= '0;
      word_start <= 0;
    end else begin
      bit value;
      value = lanes[0];
      word_valid <= 1'b0;
      if (lanes != '0 && lanes != '1) begin
        state <= W_HUNT;
        history_bits <= 0;
      end else begin
        case (state)
          W_HUNT: begin
            history <= {history[6:0], value};
            history_bits <= history_bits + 1;
            if (history_bits >= 7 && {history[6:0], value} == SYNC) begin
              state <= W_TYPE;
              field_bits <= 0;
              body <= '0;
              start <= now - 7;
            end
          end
          W_TYPE: begin
            kind <= {kind[2:0], value};
            body <= {body[MAX_BITS-2:0], value};
            field_bits <= field_bits + 1;
            if (field_bits == 3) begin
              field_bits <= 0;
              case ({
                kind[2:0], value
              })
                TREQ, TACK, READY, DOWN: begin
                  payload_len <= 4;
                  state <= W_PAYLOAD;
                end
                MAP: begin
                  payload_len <= LANES;
                  state <= W_PAYLOAD;
                end
                default: begin
                  state <= W_HUNT;
                  history_bits <= 0;
                end
              endcase
            end
          end
          W_PAYLOAD: begin
            body <= {body[MAX_BITS-2:0], value};
            field_bits <= field_bits + 1;
            if (field_bits == payload_len - 1) begin
              field_bits <= 0;
              state <= W_CRC;
            end
          end
          default: begin
            crc <= {crc[14:0], value};
            field_bits <= field_bits + 1;
            if (field_bits == 15) begin
              word_valid <= 1'b1;
              word_crc_ok <= word_crc(body, 4 + payload_len) == {crc[14:0], value};
              word_type <= kind;
              word_payload <= LANES'(body);
              word_start <= start;
              state <= W_HUNT;
              history_bits <= 0;
            end
          end
        endcase
      end
    end
  end

endmodule
