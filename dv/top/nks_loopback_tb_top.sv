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
  end

endmodule
