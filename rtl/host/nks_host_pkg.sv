// Register addresses, reset values and commit totals of the host interface.
package nks_host_pkg;

  import nks_pkg::*;

  // ---------------------------------------------------------------------------
  // REGISTER ADDRESSES
  // ---------------------------------------------------------------------------
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_CTRL = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] ADDR_STATION = 16'h0014;
  localparam logic [15:0] ADDR_RX_CFG = 16'h0018;
  localparam logic [15:0] ADDR_ROBO_GI = 16'h001C;
  localparam logic [15:0] ADDR_TX_ABORT = 16'h0020;
  localparam logic [15:0] ADDR_TX_QUEUE = 16'h0024;
  localparam logic [15:0] ADDR_MISSED_COUNT = 16'h0030;
  localparam logic [15:0] ADDR_DROPPED_COUNT = 16'h0034;
  localparam logic [15:0] ADDR_FC_FAIL_COUNT = 16'h0038;
  localparam logic [15:0] ADDR_PB_LEN_ERR_COUNT = 16'h003C;
  localparam logic [15:0] ADDR_ORPHAN_COUNT = 16'h0040;
  localparam logic [15:0] ADDR_VERSION = 16'h0044;
  localparam logic [15:0] ADDR_RIFS = 16'h0100;
  localparam logic [15:0] ADDR_CIFS = 16'h0104;
  localparam logic [15:0] ADDR_EIFS = 16'h0108;
  localparam logic [15:0] ADDR_BIFS = 16'h010C;
  localparam logic [15:0] ADDR_RESP_WAIT = 16'h0110;
  localparam logic [15:0] ADDR_LFSR_SEED = 16'h0114;
  localparam logic [15:0] ADDR_LINE_CFG = 16'h0118;
  localparam logic [15:0] ADDR_LINE_PERIOD = 16'h011C;
  localparam logic [15:0] ADDR_BACKOFF = 16'h0140;  // 16 words
  localparam logic [15:0] ADDR_BACKOFF_STATE = 16'h0180;  // 4 words
  localparam logic [15:0] ADDR_ACCESS_REGION = 16'h0200;  // 16 words
  localparam logic [15:0] ADDR_TM_REGION = 16'h0280;  // 8 words
  localparam logic [15:0] ADDR_TM_COMMIT = 16'h0300;
  localparam logic [15:0] ADDR_TM_STAGE_CFG = 16'h0304;
  localparam logic [15:0] ADDR_BAND_STAGE = 16'h0308;
  localparam logic [15:0] ADDR_MASK_INFO = 16'h030C;
  localparam logic [15:0] ADDR_MAP_INFO = 16'h0400;  // 32 words, A and B per map
  localparam logic [15:0] ADDR_TME_CTRL = 16'h0500;
  localparam logic [15:0] ADDR_TME_MARGIN = 16'h0504;
  localparam logic [15:0] ADDR_TME_THRESH = 16'h0508;  // 4 words
  localparam logic [15:0] ADDR_TME_CMD = 16'h0518;
  localparam logic [15:0] ADDR_TME_STATUS = 16'h051C;
  localparam logic [15:0] ADDR_TME_READ = 16'h0520;
  localparam logic [15:0] ADDR_TME_CODES = 16'h0524;
  localparam logic [15:0] ADDR_TME_SNR0 = 16'h0528;
  localparam logic [15:0] ADDR_TME_SNR1 = 16'h052C;
  localparam logic [15:0] ADDR_TME_REGION = 16'h0580;  // 8 regions of 4 words, A, B, C and a hole
  localparam logic [15:0] ADDR_TM_STAGE = 16'h1000;  // 256 words
  localparam logic [15:0] ADDR_MASK_STAGE = 16'h1400;  // 64 words

  localparam int ORPHAN_COUNT_W = 16;  // the demapper's count of dropped orphan frames

  localparam int RX_CFG_EARLY_STOP = 8;  // bit of RX_CFG

  // ---------------------------------------------------------------------------
  // RESET VALUES
  // ---------------------------------------------------------------------------
  localparam logic [31:0] BLOCK_ID = 32'h4E4B_5301;
  localparam logic [31:0] RELEASE_VERSION = {16'd0, 8'd1, 8'd0};  // major, minor
  localparam logic [ITER_W-1:0] RESET_ITER_LIMIT = 5'd8;
  localparam logic RESET_EARLY_STOP = 1'b1;
  localparam logic [GI_W-1:0] RESET_ROBO_GI = 13'd756;
  localparam logic [19:0] RESET_RIFS = 20'd36000;
  localparam logic [19:0] RESET_CIFS = 20'd40000;
  localparam logic [23:0] RESET_EIFS = 24'd1168256;
  localparam logic [19:0] RESET_BIFS = 20'd8000;
  localparam logic [19:0] RESET_RESP_WAIT = 20'd100000;
  localparam logic [15:0] RESET_LFSR_SEED = 16'hACE1;
  localparam logic [23:0] RESET_LINE_CFG = 24'd8000000;

  // Tone-map estimator settings, from the threshold study of the verification
  // plan (make study-thresholds). The thresholds are SNRs in sixteenths of an
  // octave (0.188 dB), for codes 1 to 8.
  localparam logic [2:0] RESET_TME_AVERAGE_LOG2 = 3'd3;
  localparam logic [2:0] RESET_TME_RATE_ENABLE = 3'b111;
  localparam logic [7:0] RESET_TME_MARGIN = 8'd0;
  localparam logic [7:0] RESET_TME_OFFSET_16_21 = 8'd27;
  localparam logic [7:0] RESET_TME_OFFSET_8_9 = 8'd44;
  localparam logic [8:0] RESET_TME_THRESHOLD[8] = '{
      9'd43,  // BPSK
      9'd55,  // QPSK
      9'd64,  // 8-QAM
      9'd68,  // 16-QAM
      9'd86,  // 64-QAM
      9'd113,  // 256-QAM
      9'd142,  // 1024-QAM
      9'd171  // 4096-QAM
  };

  // Contention window and deferral limit by priority and BPC level
  function automatic backoff_entry_t backoff_default(int access_priority, int level);
    backoff_entry_t entry;
    entry.deferral = level == 0 ? 4'd0 : level == 1 ? 4'd1 : level == 2 ? 4'd3 : 4'd15;
    if (access_priority < 2) begin
      entry.window = level == 0 ? 8'd7 : level == 1 ? 8'd15 : level == 2 ? 8'd31 : 8'd63;
    end else begin
      entry.window = level == 0 ? 8'd7 : level == 1 ? 8'd15 : level == 2 ? 8'd15 : 8'd31;
    end
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // INTERRUPT CAUSES
  // ---------------------------------------------------------------------------
  localparam int NUM_IRQ = 11;
  localparam int IRQ_TX_STATUS = 0;
  localparam int IRQ_FC_RECORD = 1;
  localparam int IRQ_PB_STATUS = 2;
  localparam int IRQ_COMMIT_DONE = 3;
  localparam int IRQ_COMMIT_REFUSED = 4;
  localparam int IRQ_MISSED = 5;
  localparam int IRQ_LINE_LOST = 6;
  localparam int IRQ_LEN_ERROR = 7;
  localparam int IRQ_UNDERRUN = 8;
  localparam int IRQ_TME_DONE = 9;
  localparam int IRQ_TME_FULL = 10;

  // ---------------------------------------------------------------------------
  // COMMITS
  // ---------------------------------------------------------------------------
  typedef enum logic [0:0] {
    COMMIT_MAP  = 1'b0,
    COMMIT_MASK = 1'b1
  } commit_kind_e;

  typedef struct packed {
    logic [BITS_PER_SYM_W-1:0] bits_per_sym;
    logic [USED_CARRIERS_W-1:0] loaded;  // carriers with codes 1 to 8
    logic reserved;  // a used carrier holds a code of 9 to 15
  } totals_t;

  localparam int TM_WORD_W = 8 * TM_CODE_W;
  localparam int TM_ADDR_W = $clog2(TM_WORDS);
  localparam int MASK_ADDR_W = $clog2(MASK_WORDS);

  // SYNCP carrier 8m is bit 0 of mask group m (preamble package, checked at the top level)
  localparam int FIRST_SYNCP_GROUP = 10;
  localparam int NUM_SYNCP = 144;
  localparam int SYNCP_COUNT_W = 8;
  localparam int AGC_LEVEL_W = 5;  // L(P) of an 11-bit count

endpackage
