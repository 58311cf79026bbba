package tb_d2d_ctl_pkg;

  localparam int MAX_BITS = 256;
  localparam int MAX_SEQ = 1024;

  // training words and lane pattern, as the specification gives them
  localparam bit [7:0] SYNC = 8'he4;
  localparam bit [3:0] TREQ = 4'd1;
  localparam bit [3:0] TACK = 4'd2;
  localparam bit [3:0] MAP = 4'd3;
  localparam bit [3:0] READY = 4'd4;
  localparam bit [3:0] DOWN = 4'd5;
  localparam bit [15:0] POLY = 16'h1021;
  localparam int SHORT_LEN = 32;
  localparam int VOTE_STAGES = 2;
  localparam int GUARD_FRAMES = 8;

  // lane faults
  typedef enum int {
    F_NONE,
    F_STUCK0,
    F_STUCK1,
    F_OPEN,
    F_SHORT_AND,
    F_SHORT_OR
  } fault_e;

  // frame CRC over bits width-1 down to 16, seed and final inversion of all ones
  function automatic bit [15:0] frame_crc(bit [MAX_BITS-1:0] frame, int width);
    bit [15:0] crc;
    bit feedback;
    crc = 16'hffff;
    for (int index = width - 1; index >= 16; index--) begin
      feedback = crc[15] ^ frame[index];
      crc = {crc[14:0], 1'b0} ^ (feedback ? POLY : 16'h0000);
    end
    return crc ^ 16'hffff;
  endfunction

  // training word CRC over the first count bits of body, highest first, no final inversion
  function automatic bit [15:0] word_crc(bit [MAX_BITS-1:0] body, int count);
    bit [15:0] crc;
    bit feedback;
    crc = 16'hffff;
    for (int index = count - 1; index >= 0; index--) begin
      feedback = crc[15] ^ body[index];
      crc = {crc[14:0], 1'b0} ^ (feedback ? POLY : 16'h0000);
    end
    return crc;
  endfunction

  // the bits of a short word in sending order, first bit at index 31
  function automatic bit [31:0] short_word(bit [3:0] kind, bit [3:0] payload);
    bit [MAX_BITS-1:0] body;
    body = '0;
    body[7:0] = {kind, payload};
    return {SYNC, kind, payload, word_crc(body, 8)};
  endfunction

  // PRBS15 with p[0] to p[14] all ones
  function automatic bit prbs_bit(int index);
    bit sequence_bits[MAX_SEQ];
    for (int k = 0; k <= index; k++) begin
      sequence_bits[k] = (k < 15) ? 1'b1 : sequence_bits[k-15] ^ sequence_bits[k-14];
    end
    return sequence_bits[index];
  endfunction

endpackage
