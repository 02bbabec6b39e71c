// Shared configuration, modes and tokens of the Nooksack-BPL block.
package nks_pkg;

  // ---------------------------------------------------------------------------
  // FIXED DIMENSIONS
  // ---------------------------------------------------------------------------
  localparam int FFT_SIZE = 4096;
  localparam int FFT_LOG2 = 12;
  localparam int NUM_BINS = 2048;  // positive bins, 0 and 2048 never loaded
  localparam int CARRIER_W = 11;
  localparam int FIRST_CARRIER = 74;
  localparam int LAST_CARRIER_30M = 1228;
  localparam int LAST_CARRIER_50M = 2047;
  localparam int MAX_USED_CARRIERS = 1974;
  localparam int MIN_USED_CARRIERS = 128;  // every FC bit on air once
  localparam int SYNCP_MIN = 18;  // kept SYNCP carriers a committed mask must leave
  localparam int PROBE_FLOOR = 16;  // usable PRS probe carriers a committed mask must leave
  localparam int SYNCP_LEVEL_W = 4;  // AGC target offset of a masked preamble, in AGC levels
  localparam int ROLLOFF = 496;
  localparam int MAX_GI = 4712;
  localparam int MIN_GI = 556;
  localparam int PREAMBLE_SAMPLES = 5120;
  localparam int SHORT_SYMBOL = 512;
  localparam int CYCLES_PER_SAMPLE = 4;
  localparam int SLOT_CYCLES = 14336;  // 35.84 us contention slot

  localparam int FRAME_ID_W = 8;
  localparam int MAX_PB_PER_FRAME = 32;
  localparam int PB_IDX_W = 5;
  localparam int PB_COUNT_W = 6;  // 1 to MAX_PB_PER_FRAME
  localparam int SYM_COUNT_W = 12;
  localparam int GI_W = 13;
  localparam int NUM_MAPS = 16;
  localparam int NUM_MAP_SLOTS = 17;
  localparam int MAP_W = 4;
  localparam int MAP_SLOT_W = 5;
  localparam int NUM_TM_REGIONS = 8;
  localparam int NUM_ACCESS_REGIONS = 16;
  localparam int TM_CODE_W = 4;
  localparam int BITS_PER_SYM_W = 15;  // up to 23,688 coded bits
  localparam int USED_CARRIERS_W = 11;
  localparam int ITER_W = 5;  // 1 to 16
  localparam int SAMPLE_OFFSET_W = 13;  // signed window offset in samples
  localparam int NUM_WINDOWS = 8;

  // Turbo block sizes in duobinary symbols
  localparam int N_FC = 64;
  localparam int N_136 = 544;
  localparam int N_520 = 2080;
  localparam int TURBO_SYM_W = 12;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int unsigned adc_width;
    int unsigned dac_width;
    int unsigned fft_width;            // FFT data, per rail
    int unsigned fft_exp_width;        // block exponent
    int unsigned eq_width;             // equalized point, per rail
    int unsigned snr_width;            // per-carrier SNR weight
    int unsigned llr_width;            // channel LLR
    int unsigned llr_acc_width;        // LLR after copy combining
    int unsigned ext_width;            // extrinsic
    int unsigned metric_width;         // state metric, modulo arithmetic
    int unsigned gain_width;           // afe_gain
    int unsigned sample_buffer_depth;
    int unsigned status_fifo_depth;
    int unsigned body_buffer_pbs;
  } nks_cfg_t;

  localparam nks_cfg_t NKS_CFG = '{
      adc_width: 12,
      dac_width: 12,
      fft_width: 16,
      fft_exp_width: 5,
      eq_width: 14,
      snr_width: 8,
      llr_width: 6,
      llr_acc_width: 8,
      ext_width: 7,
      metric_width: 12,
      gain_width: 6,
      sample_buffer_depth: 8192,
      status_fifo_depth: MAX_PB_PER_FRAME,
      body_buffer_pbs: 4
  };

  // ---------------------------------------------------------------------------
  // MODES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PB_16  = 2'd0,  // FC block
    PB_136 = 2'd1,
    PB_520 = 2'd2
  } pb_size_e;

  typedef enum logic [1:0] {
    RATE_1_2   = 2'd0,
    RATE_16_21 = 2'd1,
    RATE_8_9   = 2'd2
  } code_rate_e;

  typedef enum logic [1:0] {
    ROBO_OFF  = 2'd0,
    ROBO_MINI = 2'd1,  // 136 octets, 5 copies
    ROBO_STD  = 2'd2,  // 520 octets, 4 copies
    ROBO_HS   = 2'd3   // 520 octets, 2 copies
  } robo_mode_e;

  typedef enum logic [0:0] {
    BAND_30M = 1'b0,  // carriers 74 to 1228
    BAND_50M = 1'b1   // carriers 74 to 2047
  } band_e;

  typedef enum logic [1:0] {
    FRAME_DATA   = 2'd0,
    FRAME_SACK   = 2'd1,
    FRAME_SOUND  = 2'd2,
    FRAME_BEACON = 2'd3
  } frame_type_e;

  typedef enum logic [2:0] {
    SYM_PREAMBLE = 3'd0,
    SYM_FC       = 3'd1,
    SYM_PAYLOAD  = 3'd2,
    SYM_SOUND    = 3'd3,  // payload symbol of PN fill only
    SYM_PRS      = 3'd4
  } sym_kind_e;

  typedef enum logic [1:0] {
    PB_PASS    = 2'd0,
    PB_FAIL    = 2'd1,
    PB_DROPPED = 2'd2,
    PB_SHORT   = 2'd3   // frame ended before the PB was complete
  } pb_result_e;

  typedef enum logic [1:0] {
    TX_SENT     = 2'd0,
    TX_UNDERRUN = 2'd1,
    TX_REJECTED = 2'd2,
    TX_ABORTED  = 2'd3
  } tx_result_e;

  // Tone-map codes and their bits per carrier
  localparam logic [TM_CODE_W-1:0] TM_ZERO = 4'd0;
  localparam logic [TM_CODE_W-1:0] TM_BPSK = 4'd1;
  localparam logic [TM_CODE_W-1:0] TM_QPSK = 4'd2;
  localparam logic [TM_CODE_W-1:0] TM_8QAM = 4'd3;
  localparam logic [TM_CODE_W-1:0] TM_16QAM = 4'd4;
  localparam logic [TM_CODE_W-1:0] TM_64QAM = 4'd5;
  localparam logic [TM_CODE_W-1:0] TM_256QAM = 4'd6;
  localparam logic [TM_CODE_W-1:0] TM_1024QAM = 4'd7;
  localparam logic [TM_CODE_W-1:0] TM_4096QAM = 4'd8;

  function automatic logic [3:0] tm_bits(logic [TM_CODE_W-1:0] code);
    unique case (code)
      TM_BPSK:    return 4'd1;
      TM_QPSK:    return 4'd2;
      TM_8QAM:    return 4'd3;
      TM_16QAM:   return 4'd4;
      TM_64QAM:   return 4'd6;
      TM_256QAM:  return 4'd8;
      TM_1024QAM: return 4'd10;
      TM_4096QAM: return 4'd12;
      default:    return 4'd0;  // zero-bit and reserved codes
    endcase
  endfunction

  function automatic logic tm_reserved(logic [TM_CODE_W-1:0] code);
    return code > TM_4096QAM;
  endfunction

  function automatic int unsigned pb_info_bits(pb_size_e size);
    unique case (size)
      PB_16:   return 128;
      PB_136:  return 1088;
      default: return 4160;
    endcase
  endfunction

  function automatic int unsigned robo_copies(robo_mode_e robo);
    unique case (robo)
      ROBO_MINI: return 5;
      ROBO_STD:  return 4;
      ROBO_HS:   return 2;
      default:   return 1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // TOKENS
  // ---------------------------------------------------------------------------

  // Frame start (CAE to transmit units) and frame info (RX back end to receive units)
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    frame_type_e frame_type;
    pb_size_e pb_size;
    code_rate_e rate;
    robo_mode_e robo;
    band_e band;
    logic [MAP_SLOT_W-1:0] map_slot;  // physical slot captured at sizing or FC parse
    logic [GI_W-1:0] gi;
    logic [PB_COUNT_W-1:0] pb_count;
    logic [SYM_COUNT_W-1:0] sym_count;  // payload symbols
    logic [BITS_PER_SYM_W-1:0] bits_per_sym;  // coded bits a payload symbol
    logic [USED_CARRIERS_W-1:0] used_carriers;
    logic [ITER_W-1:0] iter_limit;
    logic resp_req;
    logic discard;  // rejected or aborted: consume its PBs, send nothing
    logic [GI_W-1:0] fc_gi;  // FC symbol guard interval (ROBO_GI at sizing)
    logic fc_fail;  // received FC failed its checksum, no payload follows
    logic refused;  // received frame not admitted, its payload is ignored
  } frame_tok_t;

  // One PB or FC block
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    logic [PB_IDX_W-1:0] pb_idx;
    logic is_fc;
    pb_size_e pb_size;
    code_rate_e rate;
    robo_mode_e robo;
    logic [ITER_W-1:0] iter_limit;
    logic last;  // last PB of the frame
    logic fail;  // ended without data (short frame, underrun, reset)
  } pb_tok_t;

  // One OFDM symbol in either direction
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    sym_kind_e kind;
    logic [SYM_COUNT_W-1:0] sym_idx;
    logic [MAP_SLOT_W-1:0] map_slot;
    robo_mode_e robo;
    band_e band;
    logic [GI_W-1:0] gi;
    logic last;
    logic erased;
    logic signed [SAMPLE_OFFSET_W-1:0] sample_offset;  // FFT window slip
  } sym_tok_t;

  // Decoded PB result (decoder to back end)
  typedef struct packed {
    pb_tok_t pb;
    logic [ITER_W-1:0] iterations;
    logic [7:0] mean_llr;
  } dec_tok_t;

  // Coded bit stream beat (transmit bit path to mapper, FC reference to chest)
  localparam int FC_BLOCK_BITS = 128;
  localparam int BEAT_BITS = 4;

  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    logic is_fc;
  } bits_tok_t;

  typedef struct packed {
    logic [BEAT_BITS-1:0] data;  // bit 0 on air first
    logic [2:0] count;  // valid bits, 1 to 4
    logic last;
    bits_tok_t tok;
  } bits_beat_t;

  // FC re-encode request (RX back end to transmit bit path)
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    logic [USED_CARRIERS_W-1:0] used_carriers;
    logic [FC_BLOCK_BITS-1:0] block;  // bit k is block bit k in on-air order
  } fc_reencode_req_t;

  // Status record of one received PB
  typedef struct packed {
    logic [FRAME_ID_W-1:0] frame_id;
    logic [PB_IDX_W-1:0] pb_idx;
    pb_result_e result;
    logic [ITER_W-1:0] iterations;
    logic [7:0] mean_llr;
  } pb_status_t;


  // Deinterleaved LLR row (demapper to decoder input buffer)
  typedef enum logic [0:0] {
    ROW_INFO   = 1'b0,
    ROW_PARITY = 1'b1
  } row_kind_e;

  localparam int ROW_W = 11;  // up to 1,040 table rows

  typedef struct packed {
    pb_tok_t pb;
    row_kind_e kind;
    logic [ROW_W-1:0] row;  // table row, LLRs follow in column order 0 to 3
    logic accumulate;  // add into the stored values (ROBO and FC copies)
  } llr_row_tok_t;

  // Hard-decision stream of one half-iteration (decoder to back end)
  typedef struct packed {
    pb_tok_t pb;
    logic [ITER_W-1:0] half_iter;
  } hd_tok_t;

  // ---------------------------------------------------------------------------
  // BUS STRUCTS
  // ---------------------------------------------------------------------------
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIS_DATA_W = 32;

  typedef struct packed {
    logic awvalid;
    logic [AXIL_ADDR_W-1:0] awaddr;
    logic wvalid;
    logic [AXIL_DATA_W-1:0] wdata;
    logic [AXIL_DATA_W/8-1:0] wstrb;
    logic bready;
    logic arvalid;
    logic [AXIL_ADDR_W-1:0] araddr;
    logic rready;
  } axil_req_t;

  typedef struct packed {
    logic awready;
    logic wready;
    logic bvalid;
    logic [1:0] bresp;
    logic arready;
    logic rvalid;
    logic [AXIL_DATA_W-1:0] rdata;
    logic [1:0] rresp;
  } axil_rsp_t;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  typedef struct packed {
    logic tvalid;
    logic [AXIS_DATA_W-1:0] tdata;
    logic tuser;
    logic tlast;
  } axis_req_t;

  typedef struct packed {logic tready;} axis_rsp_t;

  // Tone-map read port
  typedef struct packed {
    logic valid;
    logic [MAP_SLOT_W-1:0] slot;
    logic [CARRIER_W-3:0] group;  // eight carriers a word
  } tm_read_req_t;

  typedef struct packed {
    logic valid;
    logic [8*TM_CODE_W-1:0] codes;
  } tm_read_rsp_t;

  // Notch-mask read port
  typedef struct packed {
    logic valid;
    logic [CARRIER_W-3:0] group;  // eight carriers a word
  } nm_read_req_t;

  typedef struct packed {
    logic valid;
    logic [7:0] mask;  // bit j is carrier 8*group+j, 1 means notched
  } nm_read_rsp_t;

  // Shaper command (channel-access engine to shaper)
  typedef enum logic [0:0] {
    SHAPER_PPDU = 1'b0,  // preamble, then the frame's symbols from the FFT
    SHAPER_PRS  = 1'b1
  } shaper_cmd_kind_e;

  typedef struct packed {
    shaper_cmd_kind_e kind;
    logic [FRAME_ID_W-1:0] frame_id;
  } shaper_cmd_t;

  // FFT block token (producer to FFT, FFT to consumer)
  localparam int FFT_EXP_W = 5;

  typedef struct packed {
    sym_tok_t sym;
    logic inverse;  // IFFT
    logic signed [FFT_EXP_W-1:0] exponent;  // block exponent, output adds the shifts
  } fft_tok_t;

  // Equalized carrier (channel estimator to demapper)
  typedef struct packed {
    logic signed [NKS_CFG.eq_width-1:0] point_i;  // 1.0 is 2^(eq_width-3)
    logic signed [NKS_CFG.eq_width-1:0] point_q;
    logic [NKS_CFG.snr_width-1:0] weight;  // exponent above a 4-bit mantissa
    logic [TM_CODE_W-1:0] code;
  } eq_carrier_t;

  // Tone-map query at FC parse (RX back end to host)
  typedef struct packed {
    logic valid;
    logic [MAP_W-1:0] map;  // logical map number from the FC
  } map_query_req_t;

  typedef struct packed {
    logic valid;
    logic [MAP_SLOT_W-1:0] slot;
    logic [BITS_PER_SYM_W-1:0] bits_per_sym;
    logic [USED_CARRIERS_W-1:0] used_carriers;  // committed mask and band
  } map_query_rsp_t;

  // ---------------------------------------------------------------------------
  // HOST INTERFACE
  // ---------------------------------------------------------------------------
  localparam int NUM_PRIORITIES = 4;
  localparam int NUM_BPC_LEVELS = 4;
  localparam int TM_WORDS = NUM_BINS / 8;  // tone-map words of a slot
  localparam int MASK_WORDS = NUM_BINS / 32;  // 32-bit words of the notch mask

  typedef struct packed {
    logic [3:0] deferral;  // deferral counter limit
    logic [7:0] window;    // contention window in slots
  } backoff_entry_t;

  typedef struct packed {
    logic        valid;
    logic [7:0]  link;   // TDMA link
    logic [1:0]  kind;   // 0 beacon, 1 CSMA, 2 TDMA, 3 stay-out
    logic [11:0] start;  // allocation units from the beacon period start
  } access_region_t;

  typedef struct packed {
    logic             valid;
    logic [MAP_W-1:0] map;
    logic [11:0]      start;  // allocation units from the line-cycle start
  } tm_region_t;

  // Register settings for the other units
  typedef struct packed {
    logic tx_enable;
    logic rx_enable;
    logic sack_enable;
    logic [7:0] station;
    logic [ITER_W-1:0] iter_limit;
    logic rx_early_stop;  // a passing payload block ends at its verdict
    logic [GI_W-1:0] robo_gi;
    logic [19:0] rifs;
    logic [19:0] cifs;
    logic [23:0] eifs;
    logic [19:0] bifs;
    logic [19:0] resp_wait;
    logic [15:0] lfsr_seed;
    logic [23:0] line_cfg;
    backoff_entry_t [NUM_PRIORITIES-1:0][NUM_BPC_LEVELS-1:0] backoff;  // [priority][BPC]
    access_region_t [NUM_ACCESS_REGIONS-1:0] access_region;
    tm_region_t [NUM_TM_REGIONS-1:0] tm_region;
  } host_cfg_t;

  // Committed tone maps, mask and band as the channel-access engine sizes with them
  typedef struct packed {
    logic [MAP_SLOT_W-1:0] slot;
    logic [BITS_PER_SYM_W-1:0] bits_per_sym;
    code_rate_e rate;
    logic [GI_W-1:0] gi;
  } map_entry_t;

  typedef struct packed {
    map_entry_t [NUM_MAPS-1:0] maps;
    logic [USED_CARRIERS_W-1:0] used_carriers;
    band_e band;
  } tm_table_t;

  // Channel-access engine state shown in STATUS, TX_QUEUE and LINE_PERIOD
  typedef struct packed {
    logic line_locked;
    logic line_free_running;
    logic [5:0] tx_queued;
    logic [FRAME_ID_W-1:0] head_tag;
    logic [23:0] line_period;
  } cae_status_t;

  // One-cycle event pulses counted or raised as interrupt causes
  typedef struct packed {
    logic pb_status;     // RX PB status record written
    logic missed;        // frame missed for lack of status room
    logic dropped;       // PB body dropped for lack of body buffer space
    logic fc_failed;     // FC block failed its checksum
    logic pb_len_error;  // TX PB body of the wrong length
    logic line_lost;     // line timer lost the crossings
    logic tx_underrun;   // TX frame ended in underrun
  } host_events_t;

  // TX descriptor, three stream words
  typedef struct packed {
    logic [AXIS_DATA_W-1:0] word2;
    logic [AXIS_DATA_W-1:0] word1;
    logic [AXIS_DATA_W-1:0] word0;
  } tx_desc_t;

  // TX status record (channel-access engine to host)
  localparam int FC_FIELD_W = 104;  // FC field bits without the CRC

  typedef struct packed {
    logic [FRAME_ID_W-1:0] tag;
    tx_result_e result;
    logic resp_ok;  // the SACK arrived in the response window
    logic collision;  // a response was expected and none came
    logic [MAX_PB_PER_FRAME-1:0] pb_results;  // bit i for PB i, from the SACK
  } tx_status_t;

endpackage
