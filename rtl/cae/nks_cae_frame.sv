// Frame-start token and the four FC field words of a host frame or a SACK.
module nks_cae_frame #(
    parameter type tx_desc_t   = nks_pkg::tx_desc_t,
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type axis_req_t  = nks_pkg::axis_req_t,
    parameter type axis_rsp_t  = nks_pkg::axis_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Head descriptor and its sizing
    input tx_desc_t                                    head_desc,
    input nks_pkg::code_rate_e                         sized_rate,
    input logic                [nks_pkg::MAP_SLOT_W-1:0]     sized_slot,
    input logic                [      nks_pkg::GI_W-1:0]     sized_gi,
    input logic                [nks_pkg::BITS_PER_SYM_W-1:0] sized_bits,
    input logic                [     nks_pkg::MAP_W-1:0]     sized_map,
    input logic                [nks_pkg::SYM_COUNT_W-1:0]    sized_syms,

    // SACK owed
    input logic [       nks_pkg::FRAME_ID_W-1:0] sack_fc_id,
    input logic [                           7:0] sack_to,
    input logic [nks_pkg::MAX_PB_PER_FRAME-1:0]  sack_bits,

    // Settings and committed mask
    input nks_pkg::band_e                           band,
    input logic           [nks_pkg::USED_CARRIERS_W-1:0] used_carriers,
    input logic           [                      7:0]    station,
    input logic           [       nks_pkg::ITER_W-1:0]   iter_limit,
    input logic           [         nks_pkg::GI_W-1:0]   robo_gi,

    // Sequencer
    input  logic       discard,  // the head frame is rejected or aborted
    input  logic       sack_selected,  // a SACK is being prepared
    input  logic       issue_frame,  // the token is taken and the FC words load
    output frame_tok_t frame_tok,
    output axis_req_t  fc_req,
    input  axis_rsp_t  fc_rsp
);

  import nks_pkg::*;

  localparam int unsigned FC_WORDS = 4;

  // ---------------------------------------------------------------------------
  // DESCRIPTOR FIELDS
  // ---------------------------------------------------------------------------
  frame_type_e               head_type;
  pb_size_e                  head_size;
  robo_mode_e                head_robo;
  logic        [PB_COUNT_W-1:0] head_count;
  logic                      head_resp;
  logic                      head_sound;

  assign head_type = frame_type_e'(head_desc.word0[9:8]);
  assign head_size = pb_size_e'(head_desc.word0[11:10]);
  assign head_robo = robo_mode_e'(head_desc.word0[13:12]);
  assign head_count = head_desc.word0[23:18];
  assign head_resp = head_desc.word0[26];
  assign head_sound = head_type == FRAME_SOUND;

  // ---------------------------------------------------------------------------
  // TOKENS
  // ---------------------------------------------------------------------------
  // A rejected SACK-type descriptor is consumed as a data frame, so the bit
  // path takes its PB bodies.
  frame_tok_t host_tok;
  frame_tok_t sack_tok;

  always_comb begin
    host_tok               = '0;
    host_tok.frame_id      = head_desc.word0[7:0];
    host_tok.frame_type    = head_type == FRAME_SACK ? FRAME_DATA : head_type;
    host_tok.pb_size       = head_sound ? PB_16 : head_size;
    host_tok.rate          = head_sound ? RATE_1_2 : sized_rate;
    host_tok.robo          = head_sound ? ROBO_OFF : head_robo;
    host_tok.band          = band;
    host_tok.map_slot      = sized_slot;
    host_tok.gi            = sized_gi;
    host_tok.pb_count      = head_sound ? '0 : head_count;
    host_tok.sym_count     = sized_syms;
    host_tok.bits_per_sym  = sized_bits;
    host_tok.used_carriers = used_carriers;
    host_tok.iter_limit    = iter_limit;
    host_tok.resp_req      = head_resp;
    host_tok.discard       = discard;
    host_tok.fc_gi         = robo_gi;

    sack_tok               = '0;
    sack_tok.frame_id      = sack_fc_id;
    sack_tok.frame_type    = FRAME_SACK;
    sack_tok.pb_size       = PB_16;
    sack_tok.rate          = RATE_1_2;
    sack_tok.robo          = ROBO_OFF;
    sack_tok.band          = band;
    sack_tok.gi            = robo_gi;
    sack_tok.bits_per_sym  = BITS_PER_SYM_W'({used_carriers, 1'b0});
    sack_tok.used_carriers = used_carriers;
    sack_tok.iter_limit    = iter_limit;
    sack_tok.fc_gi         = robo_gi;

    frame_tok = sack_selected ? sack_tok : host_tok;
  end

  // ---------------------------------------------------------------------------
  // FC FIELDS
  // ---------------------------------------------------------------------------
  logic [FC_FIELD_W-1:0] host_fc;
  logic [FC_FIELD_W-1:0] sack_fc;

  always_comb begin
    host_fc         = '0;
    host_fc[1:0]    = head_type;
    host_fc[3:2]    = head_sound ? 2'd0 : head_size;
    host_fc[5:4]    = head_sound ? 2'd0 : sized_rate;
    host_fc[7:6]    = head_sound ? 2'd0 : head_robo;
    host_fc[11:8]   = sized_map;
    host_fc[17:12]  = head_sound ? '0 : head_count;
    host_fc[29:18]  = sized_syms;
    host_fc[42:30]  = sized_gi;
    host_fc[43]     = head_resp;
    host_fc[44]     = band;
    host_fc[55:48]  = head_desc.word0[7:0];
    host_fc[63:56]  = station;
    host_fc[71:64]  = head_desc.word1[7:0];
    host_fc[103:72] = head_desc.word2;

    sack_fc         = '0;
    sack_fc[1:0]    = FRAME_SACK;
    sack_fc[44]     = band;
    sack_fc[55:48]  = sack_fc_id;
    sack_fc[63:56]  = station;
    sack_fc[71:64]  = sack_to;
    sack_fc[103:72] = sack_bits;
  end

  // ---------------------------------------------------------------------------
  // FC STREAM
  // ---------------------------------------------------------------------------
  logic [FC_WORDS-1:0][AXIS_DATA_W-1:0] fc_fields;
  logic [         1:0]                  fc_word;
  logic                                 fc_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_fields <= '0;
      fc_word   <= '0;
      fc_active <= 1'b0;
    end else if (issue_frame) begin
      fc_fields <= {(FC_WORDS * AXIS_DATA_W - FC_FIELD_W)'(0), sack_selected ? sack_fc : host_fc};
      fc_word   <= '0;
      fc_active <= 1'b1;
    end else if (fc_active && fc_rsp.tready) begin
      fc_word <= fc_word + 1'b1;
      if (fc_word == 2'(FC_WORDS - 1)) begin
        fc_active <= 1'b0;
      end
    end
  end

  always_comb begin
    fc_req        = '0;
    fc_req.tvalid = fc_active;
    fc_req.tdata  = fc_fields[fc_word];
    fc_req.tlast  = fc_word == 2'(FC_WORDS - 1);
  end

  // Descriptor bits that the token and FC do not carry
  logic unused;

  assign unused = ^{head_desc.word0[31:24], head_desc.word0[17:14], head_desc.word1[31:8]};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef FORMAL
  a_fc_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fc_req.tvalid && !fc_rsp.tready |=> $stable(fc_req));

  a_no_frame_over_fc :
  assert property (@(posedge clk) disable iff (!rst_n) issue_frame |-> !fc_active);
`endif
`endif

endmodule
