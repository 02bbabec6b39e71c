// Code parameters and bit-level functions of the transmit bit path.
package nks_tx_bits_pkg;

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // DIMENSIONS
  // ---------------------------------------------------------------------------
  localparam int SYM_W = TURBO_SYM_W;  // symbol index, up to 2079
  localparam int WORD_W = 32;
  localparam int SYMS_PER_WORD = 16;
  localparam int PB_WORDS_MAX = N_520 / SYMS_PER_WORD;  // 130 with the CRC word
  localparam int WORD_ADDR_W = 8;
  localparam int TABLE_ROW_W = 11;  // table row, up to 1039
  localparam int OUT_ROW_W = 12;  // interlaced row, up to 2079
  localparam int BANK_HALF_WORDS = N_520 / 4;  // 520 two-bit words a bank half
  localparam int BANK_WORDS = 2 * BANK_HALF_WORDS;
  localparam int BANK_ADDR_W = 11;
  localparam int NUM_SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int MAX_COPIES = 5;
  localparam int COPY_W = 3;
  localparam int CARRIER_BITS_W = USED_CARRIERS_W + 1;  // 2U

  localparam logic [31:0] CRC32_POLY = 32'h04C1_1DB7;
  localparam logic [23:0] CRC24_POLY = 24'h80_0063;
  localparam int FC_FIELD_BITS = 104;

  typedef logic [2:0] rsc_state_t;

  // ---------------------------------------------------------------------------
  // CODE PARAMETERS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SYM_W-1:0] num_symbols;  // N
    logic [SYM_W-1:0] quarter;  // N/4, symbols a table column
    logic [WORD_ADDR_W-1:0] words;  // N/16, the last one holds the CRC
    logic [TABLE_ROW_W-1:0] info_rows;  // Ri
    logic [TABLE_ROW_W-1:0] parity_rows;  // Rp
    logic [OUT_ROW_W-1:0] total_rows;  // T
    logic [TABLE_ROW_W-1:0] step;
    logic [TABLE_ROW_W-1:0] offset;
    logic [SYM_W-1:0] p0;
    logic [3:0][SYM_W-1:0] q;
    logic [2:0] residue;  // N mod 7
  } code_params_t;

  function automatic code_params_t code_params(pb_size_e size, code_rate_e rate);
    code_params_t p;
    if (size == PB_520) begin
      p.num_symbols = SYM_W'(2080);
      p.quarter = SYM_W'(520);
      p.words = WORD_ADDR_W'(130);
      p.info_rows = TABLE_ROW_W'(1040);
      p.p0 = SYM_W'(53);
      p.q = {SYM_W'(1564), SYM_W'(480), SYM_W'(1044), SYM_W'(0)};
      p.residue = 3'd1;
      unique case (rate)
        RATE_16_21: begin
          p.parity_rows = TABLE_ROW_W'(325);
          p.step = TABLE_ROW_W'(16);
          p.offset = TABLE_ROW_W'(170);
        end
        RATE_8_9: begin
          p.parity_rows = TABLE_ROW_W'(130);
          p.step = TABLE_ROW_W'(11);
          p.offset = TABLE_ROW_W'(60);
        end
        default: begin
          p.parity_rows = TABLE_ROW_W'(1040);
          p.step = TABLE_ROW_W'(16);
          p.offset = TABLE_ROW_W'(520);
        end
      endcase
    end else begin
      p.num_symbols = SYM_W'(544);
      p.quarter = SYM_W'(136);
      p.words = WORD_ADDR_W'(34);
      p.info_rows = TABLE_ROW_W'(272);
      p.p0 = SYM_W'(45);
      p.q = {SYM_W'(412), SYM_W'(136), SYM_W'(252), SYM_W'(0)};
      p.residue = 3'd5;
      unique case (rate)
        RATE_16_21: begin
          p.parity_rows = TABLE_ROW_W'(85);
          p.step = TABLE_ROW_W'(8);
          p.offset = TABLE_ROW_W'(40);
        end
        RATE_8_9: begin
          p.parity_rows = TABLE_ROW_W'(34);
          p.step = TABLE_ROW_W'(11);
          p.offset = TABLE_ROW_W'(16);
        end
        default: begin
          p.parity_rows = TABLE_ROW_W'(272);
          p.step = TABLE_ROW_W'(16);
          p.offset = TABLE_ROW_W'(136);
        end
      endcase
    end
    p.total_rows = OUT_ROW_W'(p.info_rows) + OUT_ROW_W'(p.parity_rows);
    return p;
  endfunction

  // A ROBO frame takes the size and rate of its mode.
  function automatic pb_size_e effective_size(pb_size_e size, robo_mode_e robo);
    unique case (robo)
      ROBO_MINI: return PB_136;
      ROBO_STD, ROBO_HS: return PB_520;
      default: return (size == PB_520) ? PB_520 : PB_136;
    endcase
  endfunction

  function automatic code_rate_e effective_rate(code_rate_e rate, robo_mode_e robo);
    if (robo != ROBO_OFF || rate == RATE_1_2) begin
      return RATE_1_2;
    end
    return (rate == RATE_8_9) ? RATE_8_9 : RATE_16_21;
  endfunction

  // Puncturing keeps Y1 or Y2 of symbol j by j mod 8. At rate 1/2 both are kept.
  function automatic logic [1:0] parity_keep(code_rate_e rate, logic [2:0] phase);
    unique case (rate)
      RATE_16_21: begin
        unique case (phase)
          3'd0, 3'd3, 3'd6: return 2'b01;
          3'd1, 3'd4: return 2'b10;
          default: return 2'b00;
        endcase
      end
      RATE_8_9: begin
        unique case (phase)
          3'd0: return 2'b01;
          3'd4: return 2'b10;
          default: return 2'b00;
        endcase
      end
      default: return 2'b11;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // BIT FUNCTIONS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rsc_state_t next;
    logic parity;
  } rsc_out_t;

  function automatic rsc_out_t rsc_step(rsc_state_t state, logic a, logic b);
    rsc_out_t result;
    logic feedback;
    feedback = a ^ b ^ state[2] ^ state[0];
    result.parity = feedback ^ state[1] ^ state[0];
    result.next = {feedback, state[2] ^ b, state[1] ^ b};
    return result;
  endfunction

  // Bit k of a word goes on air k-th.
  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [WORD_W-1:0] data);
    logic [31:0] value;
    value = crc;
    for (int k = 0; k < WORD_W; k++) begin
      logic feedback;
      feedback = value[31] ^ data[k];
      value = {value[30:0], 1'b0} ^ (feedback ? CRC32_POLY : 32'h0);
    end
    return value;
  endfunction

  function automatic logic [23:0] crc24_fields(logic [FC_FIELD_BITS-1:0] fields);
    logic [23:0] value;
    value = '1;
    for (int k = 0; k < FC_FIELD_BITS; k++) begin
      logic feedback;
      feedback = value[23] ^ fields[k];
      value = {value[22:0], 1'b0} ^ (feedback ? CRC24_POLY : 24'h0);
    end
    return ~value;
  endfunction

  // Appended highest-order bit first, so the first bit on air is c[W-1].
  function automatic logic [WORD_W-1:0] crc32_append(logic [31:0] crc);
    logic [31:0] complemented;
    logic [WORD_W-1:0] word;
    complemented = ~crc;
    for (int k = 0; k < WORD_W; k++) begin
      word[k] = complemented[31-k];
    end
    return word;
  endfunction

  typedef struct packed {
    logic [10:1] state;
    logic [WORD_W-1:0] data;
  } scramble_t;

  function automatic scramble_t scramble_word(logic [10:1] state, logic [WORD_W-1:0] data);
    scramble_t result;
    logic [10:1] value;
    value = state;
    for (int k = 0; k < WORD_W; k++) begin
      logic feedback;
      feedback = value[10] ^ value[3];
      result.data[k] = data[k] ^ feedback;
      value = {value[9:1], feedback};
    end
    result.state = value;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // PB DESCRIPTION
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    logic [PB_IDX_W-1:0] pb_idx;
    pb_size_e pb_size;  // after the ROBO override
    code_rate_e rate;  // after the ROBO override
    robo_mode_e robo;
    logic [USED_CARRIERS_W-1:0] used_carriers;
    logic last;  // last PB of its frame
  } pb_meta_t;

  // Payload work of one frame, in frame order
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    pb_size_e pb_size;
    code_rate_e rate;
    robo_mode_e robo;
    logic [USED_CARRIERS_W-1:0] used_carriers;
    logic [PB_COUNT_W-1:0] pb_count;
    logic discard;
  } pb_job_t;

  // FC work of one frame
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    logic [USED_CARRIERS_W-1:0] used_carriers;
  } fc_job_t;

endpackage
