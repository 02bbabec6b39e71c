// Trellis, interleaver and schedule constants of the turbo decoder.
package nks_turbo_dec_pkg;

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // DIMENSIONS
  // ---------------------------------------------------------------------------
  localparam int NUM_STATES = 8;
  localparam int NUM_BANKS = NUM_WINDOWS;
  localparam int BANK_W = 3;
  localparam int MAX_WINDOW = N_520 / NUM_WINDOWS;  // 260
  localparam int POS_W = 9;  // window position
  localparam int SUB_LEN = 32;  // backward sub-window
  localparam int SUB_W = 4;  // sub-window index, up to 9 sub-windows
  localparam int LIFO_DEPTH = 2 * SUB_LEN;
  localparam int LIFO_ADDR_W = 6;
  localparam int NUM_BUFFERS = 2;
  localparam int NUM_MEMS = 4;  // systematic A, systematic B, parity 1, parity 2
  localparam int MEM_W = 2;
  localparam int HD_WORDS = (2 * MAX_WINDOW + 31) / 32;  // 17 words of one window
  localparam int HD_DEPTH = 2 * HD_WORDS;  // two halves
  localparam int HD_ADDR_W = 6;
  localparam int STREAM_WORDS_W = 8;  // up to 130 words
  localparam int MEAN_SUM_W = 20;  // sum of K magnitudes
  localparam int MEAN_SHIFT = 20;
  localparam int MEAN_FACTOR_W = 14;
  localparam int DEADLINE_CYCLES = 21000;
  localparam int DEADLINE_W = 15;
  localparam int MIN_CUT_ITERATIONS = 4;
  localparam int MAX_ITERATIONS = 16;

  localparam logic [MEM_W-1:0] MEM_SYS_A = 2'd0;
  localparam logic [MEM_W-1:0] MEM_SYS_B = 2'd1;
  localparam logic [MEM_W-1:0] MEM_PAR_1 = 2'd2;
  localparam logic [MEM_W-1:0] MEM_PAR_2 = 2'd3;

  // ---------------------------------------------------------------------------
  // TRELLIS
  // ---------------------------------------------------------------------------
  // Input index ab = 2a + b throughout.
  function automatic int next_state(int state, int ab);
    int s1 = (state >> 2) & 1;
    int s2 = (state >> 1) & 1;
    int s3 = state & 1;
    int a = (ab >> 1) & 1;
    int b = ab & 1;
    int f = a ^ b ^ s1 ^ s3;
    return 4 * f + 2 * (s1 ^ b) + (s2 ^ b);
  endfunction

  function automatic int parity_bit(int state, int ab);
    int s1 = (state >> 2) & 1;
    int s2 = (state >> 1) & 1;
    int a = (ab >> 1) & 1;
    int b = ab & 1;
    return a ^ b ^ s1 ^ s2;
  endfunction

  function automatic int predecessor(int state, int ab);
    int found = 0;
    for (int s = 0; s < NUM_STATES; s++) begin
      if (next_state(s, ab) == state) begin
        found = s;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // BLOCK SIZES
  // ---------------------------------------------------------------------------
  function automatic logic [POS_W-1:0] window_len(pb_size_e size);
    unique case (size)
      PB_16:   return POS_W'(N_FC / NUM_WINDOWS);
      PB_136:  return POS_W'(N_136 / NUM_WINDOWS);
      default: return POS_W'(N_520 / NUM_WINDOWS);
    endcase
  endfunction

  // Length of the first (and every full) sub-window
  function automatic logic [POS_W-1:0] first_sub_len(pb_size_e size);
    return (size == PB_16) ? POS_W'(N_FC / NUM_WINDOWS) : POS_W'(SUB_LEN);
  endfunction

  function automatic logic [SUB_W-1:0] last_sub(pb_size_e size);
    unique case (size)
      PB_16:   return SUB_W'(0);
      PB_136:  return SUB_W'(2);
      default: return SUB_W'(8);
    endcase
  endfunction

  // Words of one window's decisions, and the valid bits of its last word
  function automatic logic [HD_ADDR_W-1:0] window_words(pb_size_e size);
    unique case (size)
      PB_16:   return HD_ADDR_W'(1);
      PB_136:  return HD_ADDR_W'(5);
      default: return HD_ADDR_W'(17);
    endcase
  endfunction

  function automatic logic [5:0] last_word_bits(pb_size_e size);
    unique case (size)
      PB_16:   return 6'd16;
      default: return 6'd8;
    endcase
  endfunction

  function automatic logic [STREAM_WORDS_W-1:0] stream_words(pb_size_e size);
    unique case (size)
      PB_16:   return STREAM_WORDS_W'(N_FC / 16);
      PB_136:  return STREAM_WORDS_W'(N_136 / 16);
      default: return STREAM_WORDS_W'(N_520 / 16);
    endcase
  endfunction

  // round(2^20 / K)
  function automatic logic [MEAN_FACTOR_W-1:0] mean_factor(pb_size_e size);
    unique case (size)
      PB_16:   return MEAN_FACTOR_W'(8192);
      PB_136:  return MEAN_FACTOR_W'(964);
      default: return MEAN_FACTOR_W'(252);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // INTERLEAVER
  // ---------------------------------------------------------------------------
  // P0 and Q split into whole windows and a remainder below W.
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [POS_W-1:0]  offset;
  } split_t;

  function automatic split_t p0_split(pb_size_e size);
    unique case (size)
      PB_16:   return '{bank: 3'd2, offset: 9'd7};
      PB_136:  return '{bank: 3'd0, offset: 9'd45};
      default: return '{bank: 3'd0, offset: 9'd53};
    endcase
  endfunction

  function automatic split_t q_split(pb_size_e size, logic [1:0] index);
    unique case (size)
      PB_16: begin
        unique case (index)
          2'd0:    return '{bank: 3'd0, offset: 9'd0};
          2'd1:    return '{bank: 3'd2, offset: 9'd4};
          2'd2:    return '{bank: 3'd5, offset: 9'd4};
          default: return '{bank: 3'd1, offset: 9'd4};
        endcase
      end
      PB_136: begin
        unique case (index)
          2'd0:    return '{bank: 3'd0, offset: 9'd0};
          2'd1:    return '{bank: 3'd3, offset: 9'd48};
          2'd2:    return '{bank: 3'd2, offset: 9'd0};
          default: return '{bank: 3'd6, offset: 9'd4};
        endcase
      end
      default: begin
        unique case (index)
          2'd0:    return '{bank: 3'd0, offset: 9'd0};
          2'd1:    return '{bank: 3'd4, offset: 9'd4};
          2'd2:    return '{bank: 3'd1, offset: 9'd220};
          default: return '{bank: 3'd6, offset: 9'd4};
        endcase
      end
    endcase
  endfunction

  // P0 mod 8, the bank step between neighbouring windows
  function automatic logic [BANK_W-1:0] bank_step(pb_size_e size);
    return (size == PB_16) ? 3'd7 : 3'd5;
  endfunction

  // Window offset mod 8 of window w's first step, per odd window
  function automatic logic [2:0] odd_window_phase(pb_size_e size);
    return (size == PB_16) ? 3'd0 : 3'd4;
  endfunction

  // ---------------------------------------------------------------------------
  // PUNCTURING
  // ---------------------------------------------------------------------------
  function automatic logic parity1_kept(code_rate_e rate, logic [2:0] phase);
    unique case (rate)
      RATE_16_21: return phase == 3'd0 || phase == 3'd3 || phase == 3'd6;
      RATE_8_9:   return phase == 3'd0;
      default:    return 1'b1;
    endcase
  endfunction

  function automatic logic parity2_kept(code_rate_e rate, logic [2:0] phase);
    unique case (rate)
      RATE_16_21: return phase == 3'd1 || phase == 3'd4;
      RATE_8_9:   return phase == 3'd4;
      default:    return 1'b1;
    endcase
  endfunction

endpackage
