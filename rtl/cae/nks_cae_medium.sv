// Medium state: virtual carrier sense, idle time, EIFS, and the SACK owed to a received frame.
module nks_cae_medium #(
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type pb_status_t = nks_pkg::pb_status_t,
    parameter int unsigned AIR_W  = 30,
    parameter int unsigned IDLE_W = 24,
    parameter int unsigned SACK_SAMPLES = nks_pkg::PREAMBLE_SAMPLES + nks_pkg::FFT_SIZE + nks_pkg::ROLLOFF / 2,
    parameter int unsigned END_LEAD = 128  // frame_end strobe ahead of the frame's last sample
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic                     sack_enable,
    input logic [              7:0] station,
    input logic [nks_pkg::GI_W-1:0] robo_gi,
    input logic [             19:0] rifs,

    // Receiver
    input logic                                 cs_busy,
    input logic                                 rx_frame_valid,
    input frame_tok_t                           rx_frame_tok,
    input logic       [nks_pkg::FC_FIELD_W-1:0] rx_frame_fc,
    input logic                                 rx_frame_end,
    input logic       [                    7:0] rx_frame_end_id,
    input logic                                 sack_valid,
    input pb_status_t                           sack_status,

    // Engine
    input  logic                own_busy,  // the engine transmits or holds the AFE
    input  logic                contention_start,
    input  logic                sack_done,  // the SACK was issued or dropped
    output logic                medium_busy,
    output logic                rx_busy,  // carrier sense, physical or virtual
    output logic [IDLE_W-1:0]   idle_count,
    output logic                eifs_due,
    output logic [ AIR_W-1:0]   sack_ppdu,  // preamble, FC symbol and tail of a SACK

    // SACK owed
    output logic                                    sack_collect,
    output logic                                    sack_due,
    output logic [                     AIR_W-1:0]   sack_timer,  // cycles since the frame's last sample
    output logic [       nks_pkg::FRAME_ID_W-1:0]   sack_fc_id,
    output logic [                           7:0]   sack_to,
    output logic [nks_pkg::MAX_PB_PER_FRAME-1:0]    sack_bits
);

  import nks_pkg::*;

  localparam int unsigned PROD_W = SYM_COUNT_W + GI_W + 1;

  // ---------------------------------------------------------------------------
  // VIRTUAL CARRIER SENSE
  // ---------------------------------------------------------------------------
  // A received FC holds the medium for the rest of its frame, plus RIFS and a
  // SACK when it asks for a response. The product is registered first.
  logic [ AIR_W-1:0] vcs_count;
  logic [PROD_W-1:0] vcs_product;
  logic              vcs_pending;
  logic              vcs_resp;
  logic [ AIR_W-1:0] vcs_load;
  logic              fc_ok;

  assign fc_ok = rx_frame_valid && !rx_frame_tok.fc_fail;
  assign vcs_load = AIR_W'({AIR_W'(vcs_product) + AIR_W'(ROLLOFF / 2), 2'b00}) +
      (vcs_resp ? AIR_W'(rifs) + sack_ppdu : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sack_ppdu   <= '0;
      vcs_product <= '0;
      vcs_pending <= 1'b0;
      vcs_resp    <= 1'b0;
      vcs_count   <= '0;
      idle_count  <= '0;
      eifs_due    <= 1'b0;
    end else begin
      sack_ppdu <= AIR_W'({AIR_W'(SACK_SAMPLES) + AIR_W'(robo_gi), 2'b00});

      vcs_pending <= fc_ok;
      if (fc_ok) begin
        vcs_product <= PROD_W'(rx_frame_tok.sym_count) * PROD_W'(FFT_SIZE + 32'(rx_frame_tok.gi));
        vcs_resp    <= rx_frame_tok.resp_req;
      end
      if (vcs_pending && vcs_load > vcs_count) begin
        vcs_count <= vcs_load;
      end else if (vcs_count != '0) begin
        vcs_count <= vcs_count - 1'b1;
      end

      if (medium_busy) begin
        idle_count <= '0;
      end else if (idle_count != '1) begin
        idle_count <= idle_count + 1'b1;
      end

      if (rx_frame_valid && rx_frame_tok.fc_fail) begin
        eifs_due <= 1'b1;
      end else if (fc_ok || contention_start) begin
        eifs_due <= 1'b0;
      end
    end
  end

  assign rx_busy = cs_busy || vcs_count != '0 || vcs_pending;
  assign medium_busy = rx_busy || own_busy;

  // ---------------------------------------------------------------------------
  // SACK OWED
  // ---------------------------------------------------------------------------
  localparam int unsigned LEAD_W = $clog2(END_LEAD + 1);

  logic [FRAME_ID_W-1:0] sack_rx_id;  // the receiver's ID of the frame
  logic                  sack_ask;
  logic                  end_seen;  // the strobe came, the last sample is still to come
  logic [    LEAD_W-1:0] end_lead;

  assign sack_ask = fc_ok && sack_enable && rx_frame_tok.frame_type == FRAME_DATA &&
      rx_frame_fc[43] && rx_frame_fc[71:64] == station;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sack_collect <= 1'b0;
      sack_due     <= 1'b0;
      sack_rx_id   <= '0;
      sack_fc_id   <= '0;
      sack_to      <= '0;
      sack_bits    <= '0;
      sack_timer   <= '0;
      end_seen     <= 1'b0;
      end_lead     <= '0;
    end else if (sack_ask) begin
      sack_collect <= 1'b1;
      sack_due     <= 1'b0;
      end_seen     <= 1'b0;
      sack_rx_id   <= rx_frame_tok.frame_id;
      sack_fc_id   <= rx_frame_fc[55:48];
      sack_to      <= rx_frame_fc[63:56];
      sack_bits    <= '0;
    end else begin
      if (sack_collect && sack_valid && sack_status.frame_id == sack_rx_id && sack_status.result == PB_PASS) begin
        sack_bits[sack_status.pb_idx] <= 1'b1;
      end
      // The strobe comes END_LEAD cycles ahead of the last sample, so RIFS
      // starts that much later
      if (sack_collect && !sack_due && !end_seen && rx_frame_end && rx_frame_end_id == sack_rx_id) begin
        end_seen <= 1'b1;
        end_lead <= LEAD_W'(END_LEAD - 1);
      end else if (end_seen && end_lead != '0) begin
        end_lead <= end_lead - 1'b1;
      end else if (end_seen) begin
        end_seen   <= 1'b0;
        sack_due   <= 1'b1;
        sack_timer <= '0;
      end else if (sack_due && sack_timer != '1) begin
        sack_timer <= sack_timer + 1'b1;
      end
      if (sack_done) begin
        sack_collect <= 1'b0;
        sack_due     <= 1'b0;
        end_seen     <= 1'b0;
      end
    end
  end

  // Fields that this part does not use
  logic unused;

  assign unused = ^{rx_frame_tok, rx_frame_fc, sack_status};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_due_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sack_due |-> sack_collect);

  a_lead_before_due :
  assert property (@(posedge clk) disable iff (!rst_n) !(end_seen && sack_due));

  a_idle_means_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle_count != '0 |-> !$past(medium_busy));
`endif
`endif

endmodule
