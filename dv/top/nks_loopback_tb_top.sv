// Two stations on one clock, each port of nks_top indexed by station.
module nks_loopback_tb_top #(
    localparam int STATIONS = 2,
    localparam int AXIL_ADDR_WIDTH = 16,
    localparam int AXIL_DATA_WIDTH = 32,
    localparam int AXIL_STRB_WIDTH = AXIL_DATA_WIDTH / 8,
    localparam int AXIS_DATA_WIDTH = 32,
    localparam int RESP_WIDTH = 2,
    localparam int SAMPLE_WIDTH = 12,
    localparam int GAIN_WIDTH = 6
) (
    input logic clk,
    input logic [STATIONS-1:0] rst_n,

    // REGISTER PORT
    input  logic [STATIONS-1:0]                      s_axil_awvalid,
    output logic [STATIONS-1:0]                      s_axil_awready,
    input  logic [STATIONS-1:0][AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic [STATIONS-1:0]                      s_axil_wvalid,
    output logic [STATIONS-1:0]                      s_axil_wready,
    input  logic [STATIONS-1:0][AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  logic [STATIONS-1:0][AXIL_STRB_WIDTH-1:0] s_axil_wstrb,
    output logic [STATIONS-1:0]                      s_axil_bvalid,
    input  logic [STATIONS-1:0]                      s_axil_bready,
    output logic [STATIONS-1:0][     RESP_WIDTH-1:0] s_axil_bresp,
    input  logic [STATIONS-1:0]                      s_axil_arvalid,
    output logic [STATIONS-1:0]                      s_axil_arready,
    input  logic [STATIONS-1:0][AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    output logic [STATIONS-1:0]                      s_axil_rvalid,
    input  logic [STATIONS-1:0]                      s_axil_rready,
    output logic [STATIONS-1:0][AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output logic [STATIONS-1:0][     RESP_WIDTH-1:0] s_axil_rresp,

    // TX STREAMS
    input  logic [STATIONS-1:0]                      s_axis_txfc_tvalid,
    output logic [STATIONS-1:0]                      s_axis_txfc_tready,
    input  logic [STATIONS-1:0][AXIS_DATA_WIDTH-1:0] s_axis_txfc_tdata,
    input  logic [STATIONS-1:0]                      s_axis_txfc_tlast,
    input  logic [STATIONS-1:0]                      s_axis_txpb_tvalid,
    output logic [STATIONS-1:0]                      s_axis_txpb_tready,
    input  logic [STATIONS-1:0][AXIS_DATA_WIDTH-1:0] s_axis_txpb_tdata,
    input  logic [STATIONS-1:0]                      s_axis_txpb_tlast,

    // RX STREAMS
    output logic [STATIONS-1:0]                      m_axis_rxfc_tvalid,
    input  logic [STATIONS-1:0]                      m_axis_rxfc_tready,
    output logic [STATIONS-1:0][AXIS_DATA_WIDTH-1:0] m_axis_rxfc_tdata,
    output logic [STATIONS-1:0]                      m_axis_rxfc_tuser,
    output logic [STATIONS-1:0]                      m_axis_rxfc_tlast,
    output logic [STATIONS-1:0]                      m_axis_rxpb_tvalid,
    input  logic [STATIONS-1:0]                      m_axis_rxpb_tready,
    output logic [STATIONS-1:0][AXIS_DATA_WIDTH-1:0] m_axis_rxpb_tdata,
    output logic [STATIONS-1:0]                      m_axis_rxpb_tuser,
    output logic [STATIONS-1:0]                      m_axis_rxpb_tlast,

    // AFE
    input  logic [STATIONS-1:0]                   afe_tick,
    input  logic [STATIONS-1:0][SAMPLE_WIDTH-1:0] adc_data,
    output logic [STATIONS-1:0][SAMPLE_WIDTH-1:0] dac_data,
    output logic [STATIONS-1:0][  GAIN_WIDTH-1:0] afe_gain,
    output logic [STATIONS-1:0]                   afe_tx_en,
    output logic [STATIONS-1:0]                   afe_rx_en,
    input  logic [STATIONS-1:0]                   mains_zc,
    output logic [STATIONS-1:0]                   irq
);

  // RECEIVE BOUNDARIES
  import "DPI-C" function void nks_tap_sample(
    input int station,
    input int code,
    input int prs_slot,
    input int reset
  );
  import "DPI-C" function void nks_tap_fft_in(
    input int station,
    input int re,
    input int im,
    input int last,
    input int exponent,
    input int frame_id,
    input int kind,
    input int sym_idx,
    input int sample_offset,
    input int erased,
    input int sym_last,
    input int map_slot,
    input int robo,
    input int band,
    input int gi
  );
  import "DPI-C" function void nks_tap_fft_out(
    input int station,
    input int bin,
    input int re,
    input int im,
    input int last,
    input int sat,
    input int exponent
  );
  import "DPI-C" function void nks_tap_sco(
    input int station,
    input int q
  );
  import "DPI-C" function void nks_tap_frame(
    input int station,
    input int frame_id,
    input int frame_type,
    input int pb_size,
    input int rate,
    input int robo,
    input int band,
    input int map_slot,
    input int pb_count,
    input int used_carriers,
    input int fc_fail,
    input int refused,
    input int sym_count,
    input int gi
  );
  import "DPI-C" function void nks_tap_reenc(
    input int station,
    input int data,
    input int count,
    input int last,
    input int frame_id
  );
  import "DPI-C" function void nks_tap_eq(
    input int station,
    input int point_i,
    input int point_q,
    input int weight,
    input int code,
    input int last,
    input int frame_id,
    input int kind,
    input int sym_idx,
    input int erased,
    input int sym_last
  );
  import "DPI-C" function void nks_tap_row(
    input int station,
    input int llr0,
    input int llr1,
    input int llr2,
    input int llr3,
    input int last,
    input int frame_id,
    input int pb_idx,
    input int is_fc,
    input int pb_last,
    input int fail,
    input int parity,
    input int row,
    input int accumulate
  );
  import "DPI-C" function void nks_tap_hd(
    input int station,
    input int data,
    input int last,
    input int frame_id,
    input int pb_idx,
    input int is_fc,
    input int half_iter
  );
  import "DPI-C" function void nks_tap_done(
    input int station,
    input int frame_id,
    input int pb_idx,
    input int is_fc,
    input int fail,
    input int iterations,
    input int mean_llr
  );

  import "DPI-C" function void nks_tap_mask_swap(input int station);
  // Views for the cover points at the end
  logic [STATIONS-1:0]       frame_valid;
  logic [STATIONS-1:0][1:0]  frame_type;
  logic [STATIONS-1:0][1:0]  frame_pb_size;
  logic [STATIONS-1:0][1:0]  frame_rate;
  logic [STATIONS-1:0][1:0]  frame_robo;
  logic [STATIONS-1:0]       frame_band;
  logic [STATIONS-1:0][12:0] frame_gi;
  logic [STATIONS-1:0][11:0] frame_sym_count;
  logic [STATIONS-1:0]       frame_fc_fail;
  logic [STATIONS-1:0]       frame_refused;
  logic [STATIONS-1:0]       pb_done;
  logic [STATIONS-1:0]       pb_done_fail;
  logic [STATIONS-1:0][4:0]  pb_done_iterations;
  logic [STATIONS-1:0]       prs_listen;

  for (genvar station = 0; station < STATIONS; station++) begin : g_station
    nks_top u_top (
        .clk               (clk),
        .rst_n             (rst_n[station]),
        .s_axil_awvalid    (s_axil_awvalid[station]),
        .s_axil_awready    (s_axil_awready[station]),
        .s_axil_awaddr     (s_axil_awaddr[station]),
        .s_axil_wvalid     (s_axil_wvalid[station]),
        .s_axil_wready     (s_axil_wready[station]),
        .s_axil_wdata      (s_axil_wdata[station]),
        .s_axil_wstrb      (s_axil_wstrb[station]),
        .s_axil_bvalid     (s_axil_bvalid[station]),
        .s_axil_bready     (s_axil_bready[station]),
        .s_axil_bresp      (s_axil_bresp[station]),
        .s_axil_arvalid    (s_axil_arvalid[station]),
        .s_axil_arready    (s_axil_arready[station]),
        .s_axil_araddr     (s_axil_araddr[station]),
        .s_axil_rvalid     (s_axil_rvalid[station]),
        .s_axil_rready     (s_axil_rready[station]),
        .s_axil_rdata      (s_axil_rdata[station]),
        .s_axil_rresp      (s_axil_rresp[station]),
        .s_axis_txfc_tvalid(s_axis_txfc_tvalid[station]),
        .s_axis_txfc_tready(s_axis_txfc_tready[station]),
        .s_axis_txfc_tdata (s_axis_txfc_tdata[station]),
        .s_axis_txfc_tlast (s_axis_txfc_tlast[station]),
        .s_axis_txpb_tvalid(s_axis_txpb_tvalid[station]),
        .s_axis_txpb_tready(s_axis_txpb_tready[station]),
        .s_axis_txpb_tdata (s_axis_txpb_tdata[station]),
        .s_axis_txpb_tlast (s_axis_txpb_tlast[station]),
        .m_axis_rxfc_tvalid(m_axis_rxfc_tvalid[station]),
        .m_axis_rxfc_tready(m_axis_rxfc_tready[station]),
        .m_axis_rxfc_tdata (m_axis_rxfc_tdata[station]),
        .m_axis_rxfc_tuser (m_axis_rxfc_tuser[station]),
        .m_axis_rxfc_tlast (m_axis_rxfc_tlast[station]),
        .m_axis_rxpb_tvalid(m_axis_rxpb_tvalid[station]),
        .m_axis_rxpb_tready(m_axis_rxpb_tready[station]),
        .m_axis_rxpb_tdata (m_axis_rxpb_tdata[station]),
        .m_axis_rxpb_tuser (m_axis_rxpb_tuser[station]),
        .m_axis_rxpb_tlast (m_axis_rxpb_tlast[station]),
        .afe_tick          (afe_tick[station]),
        .adc_data          (adc_data[station]),
        .dac_data          (dac_data[station]),
        .afe_gain          (afe_gain[station]),
        .afe_tx_en         (afe_tx_en[station]),
        .afe_rx_en         (afe_rx_en[station]),
        .mains_zc          (mains_zc[station]),
        .irq               (irq[station])
    );

    // Receive transfers at the unit boundaries, for the models in the harness
    always_ff @(posedge clk) begin
      if (afe_tick[station]) begin
        nks_tap_sample(station, int'($signed(adc_data[station])), int'(u_top.prs_slot),
                       int'(!u_top.rst_n_core));
      end
      if (u_top.fft_in_valid && u_top.fft_in_ready && !u_top.fft_in_tok.inverse) begin
        nks_tap_fft_in(station, int'(u_top.fft_in_re), int'(u_top.fft_in_im),
                       int'(u_top.fft_in_last), int'(u_top.fft_in_tok.exponent),
                       int'(u_top.fft_in_tok.sym.frame_id), int'(u_top.fft_in_tok.sym.kind),
                       int'(u_top.fft_in_tok.sym.sym_idx), int'(u_top.fft_in_tok.sym.sample_offset),
                       int'(u_top.fft_in_tok.sym.erased), int'(u_top.fft_in_tok.sym.last),
                       int'(u_top.fft_in_tok.sym.map_slot), int'(u_top.fft_in_tok.sym.robo),
                       int'(u_top.fft_in_tok.sym.band), int'(u_top.fft_in_tok.sym.gi));
      end
      if (u_top.fft_out_valid && !u_top.fft_out_tok.inverse) begin
        nks_tap_fft_out(station, int'(u_top.fft_out_bin), int'(u_top.fft_out_re),
                        int'(u_top.fft_out_im), int'(u_top.fft_out_last), int'(u_top.fft_out_sat),
                        int'(u_top.fft_out_tok.exponent));
      end
      if (u_top.sco_valid) nks_tap_sco(station, int'(u_top.sco_q));
      if (u_top.rx_frame_valid) begin
        nks_tap_frame(station, int'(u_top.rx_frame_tok.frame_id),
                      int'(u_top.rx_frame_tok.frame_type), int'(u_top.rx_frame_tok.pb_size),
                      int'(u_top.rx_frame_tok.rate), int'(u_top.rx_frame_tok.robo),
                      int'(u_top.rx_frame_tok.band), int'(u_top.rx_frame_tok.map_slot),
                      int'(u_top.rx_frame_tok.pb_count), int'(u_top.rx_frame_tok.used_carriers),
                      int'(u_top.rx_frame_tok.fc_fail), int'(u_top.rx_frame_tok.refused),
                      int'(u_top.rx_frame_tok.sym_count), int'(u_top.rx_frame_tok.gi));
      end
      if (u_top.reenc_valid && u_top.reenc_ready) begin
        nks_tap_reenc(station, int'(u_top.reenc_beat.data), int'(u_top.reenc_beat.count),
                      int'(u_top.reenc_beat.last), int'(u_top.reenc_beat.tok.frame_id));
      end
      if (u_top.eq_valid && u_top.eq_ready) begin
        nks_tap_eq(station, int'(u_top.eq_data.point_i), int'(u_top.eq_data.point_q),
                   int'(u_top.eq_data.weight), int'(u_top.eq_data.code), int'(u_top.eq_last),
                   int'(u_top.eq_tok.frame_id), int'(u_top.eq_tok.kind), int'(u_top.eq_tok.sym_idx),
                   int'(u_top.eq_tok.erased), int'(u_top.eq_tok.last));
      end
      if (u_top.row_valid && u_top.row_ready) begin
        nks_tap_row(
            station, int'($signed(u_top.row_data[0])), int'($signed(u_top.row_data[1])),
            int'($signed(u_top.row_data[2])), int'($signed(u_top.row_data[3])),
            int'(u_top.row_last), int'(u_top.row_tok.pb.frame_id), int'(u_top.row_tok.pb.pb_idx),
            int'(u_top.row_tok.pb.is_fc), int'(u_top.row_tok.pb.last), int'(u_top.row_tok.pb.fail),
            int'(u_top.row_tok.kind), int'(u_top.row_tok.row), int'(u_top.row_tok.accumulate));
      end
      if (u_top.hd_valid) begin
        nks_tap_hd(station, int'(u_top.hd_data), int'(u_top.hd_last),
                   int'(u_top.hd_tok.pb.frame_id), int'(u_top.hd_tok.pb.pb_idx),
                   int'(u_top.hd_tok.pb.is_fc), int'(u_top.hd_tok.half_iter));
      end
      if (u_top.done_valid) begin
        nks_tap_done(station, int'(u_top.done_tok.pb.frame_id), int'(u_top.done_tok.pb.pb_idx),
                     int'(u_top.done_tok.pb.is_fc), int'(u_top.done_tok.pb.fail),
                     int'(u_top.done_tok.iterations), int'(u_top.done_tok.mean_llr));
      end
      if (u_top.mask_swap) nks_tap_mask_swap(station);
    end

    // Views for the cover points
    assign frame_valid[station]     = u_top.rx_frame_valid;
    assign frame_type[station]      = 2'(u_top.rx_frame_tok.frame_type);
    assign frame_pb_size[station]   = 2'(u_top.rx_frame_tok.pb_size);
    assign frame_rate[station]      = 2'(u_top.rx_frame_tok.rate);
    assign frame_robo[station]      = 2'(u_top.rx_frame_tok.robo);
    assign frame_band[station]      = 1'(u_top.rx_frame_tok.band);
    assign frame_gi[station]        = 13'(u_top.rx_frame_tok.gi);
    assign frame_sym_count[station] = 12'(u_top.rx_frame_tok.sym_count);
    assign frame_fc_fail[station]   = 1'(u_top.rx_frame_tok.fc_fail);
    assign frame_refused[station]   = 1'(u_top.rx_frame_tok.refused);
    assign pb_done[station]         = u_top.done_valid && !u_top.done_tok.pb.is_fc;
    assign pb_done_fail[station]    = 1'(u_top.done_tok.pb.fail);
    assign pb_done_iterations[station] = 5'(u_top.done_tok.iterations);
    assign prs_listen[station]      = u_top.prs_slot;
  end

  // COVER POINTS
  // Everything here is sampled at the ports of both stations and at the
  // boundaries tapped above. A transmission longer than one contention slot
  // is a PPDU, because a PRS ends inside its slot.
  localparam int SLOT_CYCLES = 14336;
  localparam int EIFS_RESET = 1168256;
  localparam logic [AXIL_ADDR_WIDTH-1:0] RX_CFG_ADDR = 16'h0018;
  localparam logic [AXIL_ADDR_WIDTH-1:0] TX_ABORT_ADDR = 16'h0020;
  localparam logic [AXIL_ADDR_WIDTH-1:0] ORPHAN_COUNT_ADDR = 16'h0040;
  localparam logic [AXIL_ADDR_WIDTH-1:0] EIFS_ADDR = 16'h0108;
  localparam logic [AXIL_ADDR_WIDTH-1:0] BACKOFF_STATE_ADDR = 16'h0180;
  localparam logic [AXIL_ADDR_WIDTH-1:0] TM_COMMIT_ADDR = 16'h0300;
  localparam int LISTEN_NEXT = SLOT_CYCLES + SLOT_CYCLES / 2;
  localparam int GI_BINS = 7;

  typedef enum logic [1:0] {
    EVENT_LISTEN,
    EVENT_SEND
  } round_event_e;

  typedef struct packed {
    logic [1:0] frame_type;
    logic       tdma;
    logic       region_map;
  } descriptor_t;

  // Cover events of each station, one cycle each
  logic [STATIONS-1:0] cover_pb136_rate_1_2;
  logic [STATIONS-1:0] cover_pb136_rate_16_21;
  logic [STATIONS-1:0] cover_pb136_rate_8_9;
  logic [STATIONS-1:0] cover_pb520_rate_1_2;
  logic [STATIONS-1:0] cover_pb520_rate_16_21;
  logic [STATIONS-1:0] cover_pb520_rate_8_9;
  logic [STATIONS-1:0] cover_mini_robo;
  logic [STATIONS-1:0] cover_std_robo;
  logic [STATIONS-1:0] cover_hs_robo;
  logic [STATIONS-1:0][1:0][GI_BINS-1:0] cover_band_gi;
  logic [STATIONS-1:0][5:0] cover_iterations;
  logic [STATIONS-1:0] cover_early_stop;
  logic [STATIONS-1:0] cover_iteration_limit;
  logic [STATIONS-1:0] cover_decoder_fail;
  logic [STATIONS-1:0][3:0] cover_pb_result;
  logic [STATIONS-1:0] cover_fc_admitted;
  logic [STATIONS-1:0] cover_fc_failed;
  logic [STATIONS-1:0] cover_fc_missed;
  logic [STATIONS-1:0] cover_frame_refused;
  logic [STATIONS-1:0] cover_orphan;
  logic [STATIONS-1:0][3:0] cover_tx_result;
  logic [STATIONS-1:0] cover_tx_response;
  logic [STATIONS-1:0] cover_tx_collision;
  logic [STATIONS-1:0] cover_tx_late_cut;
  logic [STATIONS-1:0] cover_sent_csma;
  logic [STATIONS-1:0] cover_sent_tdma;
  logic [STATIONS-1:0] cover_sent_beacon;
  logic [STATIONS-1:0] cover_sent_sound;
  logic [STATIONS-1:0] cover_region_map_data;
  logic [STATIONS-1:0] cover_region_map_sound;
  logic [STATIONS-1:0][3:0] cover_csma_win;
  logic [STATIONS-1:0] cover_csma_loss_slot0;
  logic [STATIONS-1:0] cover_csma_loss_later;
  logic [STATIONS-1:0][3:0] cover_bpc;
  logic [STATIONS-1:0] cover_deferral;
  logic [STATIONS-1:0] cover_count_held;
  logic [STATIONS-1:0] cover_sack_received;
  logic [STATIONS-1:0] cover_abort_in_round;
  logic [STATIONS-1:0] cover_eifs_hold;
  logic [STATIONS-1:0][1:0][2:0] cover_commit;
  logic [STATIONS-1:0] cover_reset_in_tx;
  logic [STATIONS-1:0] cover_reset_in_rx;
  logic [STATIONS-1:0] cover_first_after_reset;

  // GI classes: 556, tapered 557 to 743, 744 to 755, 756, 757 to 4,096,
  // prefix wrapping twice from 4,097 to 4,711, and 4,712
  function automatic logic [GI_BINS-1:0] gi_class(input logic [12:0] gi);
    gi_class = '0;
    if (gi == 13'd556) gi_class[0] = 1'b1;
    else if (gi > 13'd556 && gi < 13'd744) gi_class[1] = 1'b1;
    else if (gi >= 13'd744 && gi < 13'd756) gi_class[2] = 1'b1;
    else if (gi == 13'd756) gi_class[3] = 1'b1;
    else if (gi > 13'd756 && gi <= 13'd4096) gi_class[4] = 1'b1;
    else if (gi > 13'd4096 && gi < 13'd4712) gi_class[5] = 1'b1;
    else if (gi == 13'd4712) gi_class[6] = 1'b1;
  endfunction

  // Iteration buckets: 1, 2, 3, 4, 5 to 8, 9 to 16
  function automatic logic [5:0] iteration_bucket(input logic [4:0] iterations);
    iteration_bucket = '0;
    if (iterations >= 5'd1 && iterations <= 5'd4) iteration_bucket[iterations-1] = 1'b1;
    else if (iterations >= 5'd5 && iterations <= 5'd8) iteration_bucket[4] = 1'b1;
    else if (iterations >= 5'd9) iteration_bucket[5] = 1'b1;
  endfunction

  for (genvar station = 0; station < STATIONS; station++) begin : g_observe
    localparam int OTHER = 1 - station;

    logic frame_ok;
    logic frame_payload;
    logic tx_on;
    logic tx_ppdu;
    logic other_ppdu;
    logic [31:0] tx_cycles;
    logic [31:0] other_cycles;
    logic [31:0] listen_cycles;
    logic listen_q;
    logic tx_q;
    logic [2:0][1:0] round;  // newest event in entry 0
    logic [2:0] round_events;
    logic [AXIL_ADDR_WIDTH-1:0] write_addr;
    logic [AXIL_DATA_WIDTH-1:0] write_data;
    logic write_done;
    logic [AXIL_ADDR_WIDTH-1:0] read_addr;
    logic read_done;
    logic [4:0] iteration_limit;
    logic early_stop_on;
    logic [23:0] eifs;
    logic [1:0] rxfc_beat;
    logic rxfc_first;
    logic [1:0] txfc_beat;
    logic [AXIS_DATA_WIDTH-1:0] txfc_word0;
    descriptor_t descriptors[256];
    descriptor_t sent;
    logic [7:0] pending;
    logic eifs_armed;
    logic [23:0] eifs_cycles;
    logic after_reset;
    logic rst_q;

    assign frame_ok = frame_valid[station] && !frame_fc_fail[station] && !frame_refused[station]
        && (frame_type[station] == 2'd0 || frame_type[station] == 2'd3);
    assign frame_payload = frame_valid[station] && !frame_fc_fail[station]
        && frame_sym_count[station] != '0;
    assign tx_on = afe_tx_en[station];
    assign tx_ppdu = tx_on && tx_cycles == SLOT_CYCLES;
    assign other_ppdu = afe_tx_en[OTHER] && other_cycles == SLOT_CYCLES;
    assign write_done = s_axil_bvalid[station] && s_axil_bready[station]
        && s_axil_bresp[station] == '0;
    assign read_done = s_axil_rvalid[station] && s_axil_rready[station]
        && s_axil_rresp[station] == '0;
    assign rxfc_first = rxfc_beat == '0;
    assign sent = descriptors[m_axis_rxfc_tdata[station][15:8]];

    // Frames received
    assign cover_pb136_rate_1_2[station] = frame_ok && frame_robo[station] == 2'd0
        && frame_pb_size[station] == 2'd1 && frame_rate[station] == 2'd0;
    assign cover_pb136_rate_16_21[station] = frame_ok && frame_robo[station] == 2'd0
        && frame_pb_size[station] == 2'd1 && frame_rate[station] == 2'd1;
    assign cover_pb136_rate_8_9[station] = frame_ok && frame_robo[station] == 2'd0
        && frame_pb_size[station] == 2'd1 && frame_rate[station] == 2'd2;
    assign cover_pb520_rate_1_2[station] = frame_ok && frame_robo[station] == 2'd0
        && frame_pb_size[station] == 2'd2 && frame_rate[station] == 2'd0;
    assign cover_pb520_rate_16_21[station] = frame_ok && frame_robo[station] == 2'd0
        && frame_pb_size[station] == 2'd2 && frame_rate[station] == 2'd1;
    assign cover_pb520_rate_8_9[station] = frame_ok && frame_robo[station] == 2'd0
        && frame_pb_size[station] == 2'd2 && frame_rate[station] == 2'd2;
    assign cover_mini_robo[station] = frame_ok && frame_robo[station] == 2'd1
        && frame_pb_size[station] == 2'd1 && frame_rate[station] == 2'd0;
    assign cover_std_robo[station] = frame_ok && frame_robo[station] == 2'd2
        && frame_pb_size[station] == 2'd2 && frame_rate[station] == 2'd0;
    assign cover_hs_robo[station] = frame_ok && frame_robo[station] == 2'd3
        && frame_pb_size[station] == 2'd2 && frame_rate[station] == 2'd0;

    for (genvar band = 0; band < 2; band++) begin : g_band
      assign cover_band_gi[station][band] = (frame_payload && frame_band[station] == band)
          ? gi_class(frame_gi[station]) : '0;
    end

    assign cover_fc_failed[station] = frame_valid[station] && frame_fc_fail[station];
    assign cover_frame_refused[station] = frame_valid[station] && !frame_fc_fail[station]
        && frame_refused[station];
    assign cover_sack_received[station] = frame_valid[station] && !frame_fc_fail[station]
        && frame_type[station] == 2'd1;

    // Decoder
    assign cover_iterations[station] = pb_done[station]
        ? iteration_bucket(pb_done_iterations[station]) : '0;
    assign cover_early_stop[station] = pb_done[station] && !pb_done_fail[station] && early_stop_on
        && pb_done_iterations[station] < iteration_limit;
    assign cover_iteration_limit[station] = pb_done[station]
        && pb_done_iterations[station] == iteration_limit;
    assign cover_decoder_fail[station] = pb_done[station] && pb_done_fail[station];

    // PB status beats
    for (genvar result = 0; result < 4; result++) begin : g_pb_result
      assign cover_pb_result[station][result] = m_axis_rxpb_tvalid[station]
          && m_axis_rxpb_tready[station] && m_axis_rxpb_tuser[station]
          && m_axis_rxpb_tdata[station][14:13] == result;
    end

    // FC and TX status records
    logic rxfc_record;
    logic fc_record;
    logic tx_record;
    logic tx_sent;

    assign rxfc_record = m_axis_rxfc_tvalid[station] && m_axis_rxfc_tready[station] && rxfc_first;
    assign fc_record = rxfc_record && m_axis_rxfc_tdata[station][3:0] == 4'd1;
    assign tx_record = rxfc_record && m_axis_rxfc_tdata[station][3:0] == 4'd2;
    assign tx_sent = tx_record && m_axis_rxfc_tdata[station][17:16] <= 2'd1;
    assign cover_fc_admitted[station] = fc_record && m_axis_rxfc_tdata[station][4]
        && m_axis_rxfc_tdata[station][5];
    assign cover_fc_missed[station] = fc_record && m_axis_rxfc_tdata[station][6];
    for (genvar result = 0; result < 4; result++) begin : g_tx_result
      assign cover_tx_result[station][result] = tx_record
          && m_axis_rxfc_tdata[station][17:16] == result;
    end
    assign cover_tx_response[station] = tx_record && m_axis_rxfc_tdata[station][18];
    assign cover_tx_collision[station] = tx_record && m_axis_rxfc_tdata[station][19];
    assign cover_tx_late_cut[station] = tx_record && m_axis_rxfc_tdata[station][20];
    assign cover_sent_csma[station] = tx_sent && sent.frame_type == 2'd0 && !sent.tdma;
    assign cover_sent_tdma[station] = tx_sent && sent.tdma;
    assign cover_sent_beacon[station] = tx_sent && sent.frame_type == 2'd3;
    assign cover_sent_sound[station] = tx_sent && sent.frame_type == 2'd2;
    assign cover_region_map_data[station] = tx_sent && sent.region_map && sent.frame_type == 2'd0;
    assign cover_region_map_sound[station] = tx_sent && sent.region_map && sent.frame_type == 2'd2;

    // Register reads
    logic backoff_read;
    logic [AXIL_DATA_WIDTH-1:0] read_data;

    assign read_data = s_axil_rdata[station];
    assign backoff_read = read_done && read_addr >= BACKOFF_STATE_ADDR
        && read_addr < BACKOFF_STATE_ADDR + 16 && read_addr[1:0] == 2'd0;
    assign cover_orphan[station] = read_done && read_addr == ORPHAN_COUNT_ADDR && read_data != '0;
    for (genvar bpc = 0; bpc < 4; bpc++) begin : g_bpc
      assign cover_bpc[station][bpc] = backoff_read && read_data[1:0] == bpc;
    end
    assign cover_deferral[station] = backoff_read && read_data[7:4] != '0;
    assign cover_count_held[station] = backoff_read && read_data[16];

    // Register writes
    logic commit_write;
    logic [2:0] commit_context;  // idle, own frame on air, other station's frame on air

    assign commit_write = write_done && write_addr == TM_COMMIT_ADDR;
    assign commit_context = {afe_tx_en[OTHER], tx_on, !tx_on && !afe_tx_en[OTHER]};
    for (genvar kind = 0; kind < 2; kind++) begin : g_commit
      assign cover_commit[station][kind] = (commit_write && write_data[8] == kind)
          ? commit_context : '0;
    end
    assign cover_abort_in_round[station] = write_done && write_addr == TX_ABORT_ADDR
        && round_events != '0;

    // Contention rounds
    logic round_won;

    assign round_won = tx_ppdu && round_events == 3'd3;
    for (genvar priority_level = 0; priority_level < 4; priority_level++) begin : g_win
      localparam round_event_e FIRST = priority_level >= 2 ? EVENT_SEND : EVENT_LISTEN;
      localparam round_event_e SECOND = priority_level % 2 == 1 ? EVENT_SEND : EVENT_LISTEN;
      assign cover_csma_win[station][priority_level] = round_won
          && round[2] == FIRST && round[1] == SECOND;
    end
    assign cover_csma_loss_slot0[station] = other_ppdu && !tx_on && round_events == 3'd1
        && round[0] == EVENT_LISTEN;
    assign cover_csma_loss_later[station] = other_ppdu && !tx_on && round_events >= 3'd2;

    // Resets
    // At time 0 both stations are in reset, so the other station must run
    assign cover_reset_in_tx[station] = rst_q && !rst_n[station] && rst_n[OTHER] && tx_q;
    assign cover_reset_in_rx[station] = rst_q && !rst_n[station] && rst_n[OTHER] && afe_tx_en[OTHER];
    assign cover_first_after_reset[station] = tx_ppdu && after_reset;

    assign cover_eifs_hold[station] = eifs_armed && eifs_cycles == eifs && pending != '0 && !tx_on;

    always_ff @(posedge clk) begin
      rst_q <= rst_n[station];
      tx_q <= tx_on;
      listen_q <= prs_listen[station];
      tx_cycles <= tx_on ? tx_cycles + 1 : '0;
      other_cycles <= afe_tx_en[OTHER] ? other_cycles + 1 : '0;

      // Listening and sending in priority slots, in order. A listening
      // window that runs on past the middle of the next slot listens there too.
      if (prs_listen[station]) begin
        listen_cycles <= listen_cycles == LISTEN_NEXT ? SLOT_CYCLES / 2 : listen_cycles + 1;
      end else begin
        listen_cycles <= '0;
      end
      if ((prs_listen[station] && !listen_q) || (prs_listen[station] && listen_cycles == LISTEN_NEXT)) begin
        round <= {round[1:0], EVENT_LISTEN};
        round_events <= round_events == 3'd7 ? round_events : round_events + 1;
      end else if (tx_on && !tx_q) begin
        round <= {round[1:0], EVENT_SEND};
        round_events <= round_events == 3'd7 ? round_events : round_events + 1;
      end
      if (tx_ppdu || other_ppdu || !rst_n[station]) round_events <= '0;

      // Register port
      if (s_axil_awvalid[station] && s_axil_awready[station]) begin
        write_addr <= s_axil_awaddr[station];
      end
      if (s_axil_wvalid[station] && s_axil_wready[station]) begin
        write_data <= s_axil_wdata[station];
      end
      if (s_axil_arvalid[station] && s_axil_arready[station]) begin
        read_addr <= s_axil_araddr[station];
      end
      if (write_done && write_addr == RX_CFG_ADDR) begin
        iteration_limit <= write_data[4:0];
        early_stop_on <= write_data[8];
      end
      if (write_done && write_addr == EIFS_ADDR) eifs <= write_data[23:0];

      // Descriptors and the TX status records that close them
      if (s_axis_txfc_tvalid[station] && s_axis_txfc_tready[station]) begin
        txfc_beat <= s_axis_txfc_tlast[station] ? '0 : txfc_beat + 1;
        if (txfc_beat == '0) txfc_word0 <= s_axis_txfc_tdata[station];
        if (s_axis_txfc_tlast[station] && txfc_beat == 2'd2) begin
          descriptors[txfc_word0[7:0]] <= '{
              frame_type: txfc_word0[9:8],
              tdma: txfc_word0[27],
              region_map: txfc_word0[28]
          };
        end
      end
      if (m_axis_rxfc_tvalid[station] && m_axis_rxfc_tready[station]) begin
        rxfc_beat <= m_axis_rxfc_tlast[station] ? '0 : rxfc_beat + 1;
      end
      pending <= pending
          + 8'(s_axis_txfc_tvalid[station] && s_axis_txfc_tready[station]
               && s_axis_txfc_tlast[station] && txfc_beat == 2'd2)
          - 8'(tx_record);

      // Hold-off after a failed FC while a frame waits
      if (cover_fc_failed[station] && pending != '0) begin
        eifs_armed <= 1'b1;
        eifs_cycles <= '0;
      end else if (eifs_armed) begin
        eifs_cycles <= eifs_cycles + 1;
        if (tx_on || pending == '0 || eifs_cycles == eifs) eifs_armed <= 1'b0;
      end

      if (cover_reset_in_tx[station] || cover_reset_in_rx[station]) after_reset <= 1'b1;
      else if (tx_ppdu || rst_n == '0) after_reset <= 1'b0;

      // The station's own state returns to its reset values
      if (!rst_n[station]) begin
        iteration_limit <= 5'd8;
        early_stop_on <= 1'b1;
        eifs <= 24'(EIFS_RESET);
        rxfc_beat <= '0;
        txfc_beat <= '0;
        pending <= '0;
        eifs_armed <= 1'b0;
      end
    end
  end

  // One point a bin, over both stations unless the bin names one. The coverage
  // build counts a cover property in a generate loop once for all its
  // instances, so every bin has a labelled property of its own.
  c_plan_top_pb136_rate_1_2 : cover property (@(posedge clk) |cover_pb136_rate_1_2);
  c_plan_top_pb136_rate_16_21 : cover property (@(posedge clk) |cover_pb136_rate_16_21);
  c_plan_top_pb136_rate_8_9 : cover property (@(posedge clk) |cover_pb136_rate_8_9);
  c_plan_top_pb520_rate_1_2 : cover property (@(posedge clk) |cover_pb520_rate_1_2);
  c_plan_top_pb520_rate_16_21 : cover property (@(posedge clk) |cover_pb520_rate_16_21);
  c_plan_top_pb520_rate_8_9 : cover property (@(posedge clk) |cover_pb520_rate_8_9);
  c_plan_top_mini_robo : cover property (@(posedge clk) |cover_mini_robo);
  c_plan_top_std_robo : cover property (@(posedge clk) |cover_std_robo);
  c_plan_top_hs_robo : cover property (@(posedge clk) |cover_hs_robo);

  c_plan_top_band30_gi556 : cover property (@(posedge clk)
      cover_band_gi[0][0][0] || cover_band_gi[1][0][0]);
  c_plan_top_band30_gi557_743 : cover property (@(posedge clk)
      cover_band_gi[0][0][1] || cover_band_gi[1][0][1]);
  c_plan_top_band30_gi744_755 : cover property (@(posedge clk)
      cover_band_gi[0][0][2] || cover_band_gi[1][0][2]);
  c_plan_top_band30_gi756 : cover property (@(posedge clk)
      cover_band_gi[0][0][3] || cover_band_gi[1][0][3]);
  c_plan_top_band30_gi757_4096 : cover property (@(posedge clk)
      cover_band_gi[0][0][4] || cover_band_gi[1][0][4]);
  c_plan_top_band30_gi4097_4711 : cover property (@(posedge clk)
      cover_band_gi[0][0][5] || cover_band_gi[1][0][5]);
  c_plan_top_band30_gi4712 : cover property (@(posedge clk)
      cover_band_gi[0][0][6] || cover_band_gi[1][0][6]);
  c_plan_top_band50_gi556 : cover property (@(posedge clk)
      cover_band_gi[0][1][0] || cover_band_gi[1][1][0]);
  c_plan_top_band50_gi557_743 : cover property (@(posedge clk)
      cover_band_gi[0][1][1] || cover_band_gi[1][1][1]);
  c_plan_top_band50_gi744_755 : cover property (@(posedge clk)
      cover_band_gi[0][1][2] || cover_band_gi[1][1][2]);
  c_plan_top_band50_gi756 : cover property (@(posedge clk)
      cover_band_gi[0][1][3] || cover_band_gi[1][1][3]);
  c_plan_top_band50_gi757_4096 : cover property (@(posedge clk)
      cover_band_gi[0][1][4] || cover_band_gi[1][1][4]);
  c_plan_top_band50_gi4097_4711 : cover property (@(posedge clk)
      cover_band_gi[0][1][5] || cover_band_gi[1][1][5]);
  c_plan_top_band50_gi4712 : cover property (@(posedge clk)
      cover_band_gi[0][1][6] || cover_band_gi[1][1][6]);

  c_plan_top_iterations_1 : cover property (@(posedge clk)
      cover_iterations[0][0] || cover_iterations[1][0]);
  c_plan_top_iterations_2 : cover property (@(posedge clk)
      cover_iterations[0][1] || cover_iterations[1][1]);
  c_plan_top_iterations_3 : cover property (@(posedge clk)
      cover_iterations[0][2] || cover_iterations[1][2]);
  c_plan_top_iterations_4 : cover property (@(posedge clk)
      cover_iterations[0][3] || cover_iterations[1][3]);
  c_plan_top_iterations_5_8 : cover property (@(posedge clk)
      cover_iterations[0][4] || cover_iterations[1][4]);
  c_plan_top_iterations_9_16 : cover property (@(posedge clk)
      cover_iterations[0][5] || cover_iterations[1][5]);
  c_plan_top_early_stop : cover property (@(posedge clk) |cover_early_stop);
  c_plan_top_iteration_limit : cover property (@(posedge clk) |cover_iteration_limit);
  c_plan_top_decoder_fail : cover property (@(posedge clk) |cover_decoder_fail);

  c_plan_top_pb_pass : cover property (@(posedge clk) cover_pb_result[0][0] || cover_pb_result[1][0]);
  c_plan_top_pb_fail : cover property (@(posedge clk) cover_pb_result[0][1] || cover_pb_result[1][1]);
  c_plan_top_pb_dropped : cover property (@(posedge clk) cover_pb_result[0][2] || cover_pb_result[1][2]);
  c_plan_top_pb_short : cover property (@(posedge clk) cover_pb_result[0][3] || cover_pb_result[1][3]);
  c_plan_top_fc_admitted : cover property (@(posedge clk) |cover_fc_admitted);
  c_plan_top_fc_failed : cover property (@(posedge clk) |cover_fc_failed);
  c_plan_top_fc_missed : cover property (@(posedge clk) |cover_fc_missed);
  c_plan_top_frame_refused : cover property (@(posedge clk) |cover_frame_refused);
  c_plan_top_orphan_payload : cover property (@(posedge clk) |cover_orphan);

  c_plan_top_tx_sent : cover property (@(posedge clk) cover_tx_result[0][0] || cover_tx_result[1][0]);
  c_plan_top_tx_underrun : cover property (@(posedge clk) cover_tx_result[0][1] || cover_tx_result[1][1]);
  c_plan_top_tx_rejected : cover property (@(posedge clk) cover_tx_result[0][2] || cover_tx_result[1][2]);
  c_plan_top_tx_aborted : cover property (@(posedge clk) cover_tx_result[0][3] || cover_tx_result[1][3]);
  c_plan_top_tx_response : cover property (@(posedge clk) |cover_tx_response);
  c_plan_top_tx_collision : cover property (@(posedge clk) |cover_tx_collision);
  c_plan_top_tx_late_cut : cover property (@(posedge clk) |cover_tx_late_cut);

  c_plan_top_sent_csma : cover property (@(posedge clk) |cover_sent_csma);
  c_plan_top_sent_tdma : cover property (@(posedge clk) |cover_sent_tdma);
  c_plan_top_sent_beacon : cover property (@(posedge clk) |cover_sent_beacon);
  c_plan_top_sent_sound : cover property (@(posedge clk) |cover_sent_sound);
  c_plan_top_region_map_data : cover property (@(posedge clk) |cover_region_map_data);
  c_plan_top_region_map_sound : cover property (@(posedge clk) |cover_region_map_sound);

  c_plan_top_csma_win_priority0 : cover property (@(posedge clk)
      cover_csma_win[0][0] || cover_csma_win[1][0]);
  c_plan_top_csma_win_priority1 : cover property (@(posedge clk)
      cover_csma_win[0][1] || cover_csma_win[1][1]);
  c_plan_top_csma_win_priority2 : cover property (@(posedge clk)
      cover_csma_win[0][2] || cover_csma_win[1][2]);
  c_plan_top_csma_win_priority3 : cover property (@(posedge clk)
      cover_csma_win[0][3] || cover_csma_win[1][3]);
  c_plan_top_csma_loss_slot0 : cover property (@(posedge clk) |cover_csma_loss_slot0);
  c_plan_top_csma_loss_later : cover property (@(posedge clk) |cover_csma_loss_later);
  c_plan_top_backoff_bpc0 : cover property (@(posedge clk) cover_bpc[0][0] || cover_bpc[1][0]);
  c_plan_top_backoff_bpc1 : cover property (@(posedge clk) cover_bpc[0][1] || cover_bpc[1][1]);
  c_plan_top_backoff_bpc2 : cover property (@(posedge clk) cover_bpc[0][2] || cover_bpc[1][2]);
  c_plan_top_backoff_bpc3 : cover property (@(posedge clk) cover_bpc[0][3] || cover_bpc[1][3]);
  c_plan_top_deferral : cover property (@(posedge clk) |cover_deferral);
  c_plan_top_count_held : cover property (@(posedge clk) |cover_count_held);
  c_plan_top_sack_received : cover property (@(posedge clk) |cover_sack_received);
  c_plan_top_abort_in_round : cover property (@(posedge clk) |cover_abort_in_round);
  c_plan_top_eifs_hold : cover property (@(posedge clk) |cover_eifs_hold);

  c_plan_top_map_commit_idle : cover property (@(posedge clk)
      cover_commit[0][0][0] || cover_commit[1][0][0]);
  c_plan_top_map_commit_own_frame : cover property (@(posedge clk)
      cover_commit[0][0][1] || cover_commit[1][0][1]);
  c_plan_top_map_commit_other_frame : cover property (@(posedge clk)
      cover_commit[0][0][2] || cover_commit[1][0][2]);
  c_plan_top_mask_commit_idle : cover property (@(posedge clk)
      cover_commit[0][1][0] || cover_commit[1][1][0]);
  c_plan_top_mask_commit_own_frame : cover property (@(posedge clk)
      cover_commit[0][1][1] || cover_commit[1][1][1]);
  c_plan_top_mask_commit_other_frame : cover property (@(posedge clk)
      cover_commit[0][1][2] || cover_commit[1][1][2]);

  c_plan_top_reset_in_tx_a : cover property (@(posedge clk) cover_reset_in_tx[0]);
  c_plan_top_reset_in_rx_a : cover property (@(posedge clk) cover_reset_in_rx[0]);
  c_plan_top_first_after_reset_a : cover property (@(posedge clk) cover_first_after_reset[0]);
  c_plan_top_reset_in_tx_b : cover property (@(posedge clk) cover_reset_in_tx[1]);
  c_plan_top_reset_in_rx_b : cover property (@(posedge clk) cover_reset_in_rx[1]);
  c_plan_top_first_after_reset_b : cover property (@(posedge clk) cover_first_after_reset[1]);

endmodule
