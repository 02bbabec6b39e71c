// Channel estimator and one-tap equalizer between the receive FFT and the demapper.
module nks_chest #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type fft_tok_t = nks_pkg::fft_tok_t,
    parameter type sym_tok_t = nks_pkg::sym_tok_t,
    parameter type frame_tok_t = nks_pkg::frame_tok_t,
    parameter type eq_carrier_t = nks_pkg::eq_carrier_t,
    parameter type bits_beat_t = nks_pkg::bits_beat_t,
    parameter type tm_read_req_t = nks_pkg::tm_read_req_t,
    parameter type tm_read_rsp_t = nks_pkg::tm_read_rsp_t,
    parameter type nm_read_req_t = nks_pkg::nm_read_req_t,
    parameter type nm_read_rsp_t = nks_pkg::nm_read_rsp_t,
    localparam int unsigned Y_W = CFG.fft_width,
    localparam int unsigned K_W = nks_pkg::CARRIER_W,
    localparam int unsigned SLOPE_W = 24,
    localparam int unsigned SCO_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                                fft_valid,
    input logic signed [              Y_W-1:0] fft_re,
    input logic signed [              Y_W-1:0] fft_im,
    input logic        [nks_pkg::FFT_LOG2-1:0] fft_bin,
    input logic                                fft_last,
    input fft_tok_t                            fft_tok,

    output logic bank_ready,
    input  logic bank_take,

    input logic                    sco_valid,
    input logic signed [SCO_W-1:0] sco_q,

    input logic       frame_valid,
    input frame_tok_t frame_tok,

    input  logic       reenc_valid,
    output logic       reenc_ready,
    input  bits_beat_t reenc_beat,

    output tm_read_req_t tm_req,
    input  tm_read_rsp_t tm_rsp,
    output nm_read_req_t nm_req,
    input  nm_read_rsp_t nm_rsp,

    output logic        out_valid,
    input  logic        out_ready,
    output eq_carrier_t out_data,
    output logic        out_last,
    output sym_tok_t    out_tok,

    output logic               sound_valid,
    output logic     [K_W-1:0] sound_carrier,
    output logic     [    7:0] sound_error,
    output logic               sound_last,
    output sym_tok_t           sound_tok,

    output logic idle
);

  import nks_pkg::*;
  import nks_chest_pkg::*;

  localparam int unsigned YR_W = Y_W + 3;  // after the ramp, two fraction bits
  localparam int unsigned H_W = Y_W + 2;  // channel, two fraction bits
  localparam int unsigned C_W = Y_W;  // coefficient mantissa
  localparam int unsigned Z_W = CFG.eq_width;
  localparam int unsigned DRIFT_W = 32;
  localparam int unsigned COEF_W = 2 * C_W + 11;
  localparam int unsigned STAGES = 21;  // issue to output register
  localparam int unsigned RECIP_IN = 10;  // stage of the turned estimate
  localparam int unsigned COEF_STAGE = 18;  // stage of the coefficient

  // ---------------------------------------------------------------------------
  // CLOCK-OFFSET ESTIMATE
  // ---------------------------------------------------------------------------
  // The sync unit's estimate is in 2^-24 samples a sample, the slope in 2^-32.
  logic signed [SLOPE_W-1:0] sco_slope;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sco_slope <= '0;
    end else if (sco_valid) begin
      sco_slope <= SLOPE_W'(sco_q) <<< (SLOPE_W - SCO_W);
    end
  end

  // ---------------------------------------------------------------------------
  // BUFFERS
  // ---------------------------------------------------------------------------
  fft_tok_t                     head_tok;
  logic                         head_valid;
  logic                         head_half;
  logic                         head_release;
  logic                         read_en;
  logic         [      K_W-1:0] read_addr;
  logic         [    2*Y_W-1:0] bank_word;
  logic                         banks_empty;
  logic                         preamble_half;
  logic                         pre_read_en;
  logic                         pre_read_half;
  logic         [          7:0] pre_read_m;
  logic signed  [      H_W-1:0] pre_re;
  logic signed  [      H_W-1:0] pre_im;
  logic                         prep_start;
  logic                         prep_done;
  logic signed  [  DRIFT_W-1:0] prep_delay;
  nm_read_req_t                 prep_nm_req;
  logic                         table_read_en;
  logic         [          7:0] table_read_m;
  logic signed  [      H_W-1:0] table_re;
  logic signed  [      H_W-1:0] table_im;
  float_t                       pre_power            [2];
  logic signed  [FFT_EXP_W-1:0] pre_exponent         [2];
  logic signed  [  SLOPE_W-1:0] pre_slope            [2];
  logic                         unused_preamble_busy;

  nks_chest_banks #(
      .CFG      (CFG),
      .fft_tok_t(fft_tok_t)
  ) u_banks (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_valid    (fft_valid),
      .fft_re       (fft_re),
      .fft_im       (fft_im),
      .fft_bin      (fft_bin),
      .fft_last     (fft_last),
      .fft_tok      (fft_tok),
      .bank_ready   (bank_ready),
      .bank_take    (bank_take),
      .preamble_half(preamble_half),
      .head_valid   (head_valid),
      .head_tok     (head_tok),
      .head_half    (head_half),
      .head_release (head_release),
      .read_en      (read_en),
      .read_addr    (read_addr),
      .read_data    (bank_word),
      .empty        (banks_empty)
  );

  nks_chest_preamble #(
      .CFG      (CFG),
      .fft_tok_t(fft_tok_t)
  ) u_preamble (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_valid   (fft_valid),
      .fft_re      (fft_re),
      .fft_im      (fft_im),
      .fft_bin     (fft_bin),
      .fft_last    (fft_last),
      .fft_tok     (fft_tok),
      .slope_in    (sco_slope),
      .current_half(preamble_half),
      .read_en     (pre_read_en),
      .read_half   (pre_read_half),
      .read_m      (pre_read_m),
      .read_re     (pre_re),
      .read_im     (pre_im),
      .power       (pre_power),
      .exponent    (pre_exponent),
      .slope       (pre_slope),
      .busy        (unused_preamble_busy)
  );

  // ---------------------------------------------------------------------------
  // PREAMBLE PREPARATION
  // ---------------------------------------------------------------------------
  nks_chest_prep #(
      .CFG          (CFG),
      .nm_read_req_t(nm_read_req_t),
      .nm_read_rsp_t(nm_read_rsp_t)
  ) u_prep (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (prep_start),
      .half         (head_half),
      .done         (prep_done),
      .pre_read_en  (pre_read_en),
      .pre_read_half(pre_read_half),
      .pre_read_m   (pre_read_m),
      .pre_re       (pre_re),
      .pre_im       (pre_im),
      .nm_req       (prep_nm_req),
      .nm_rsp       (nm_rsp),
      .delay        (prep_delay),
      .read_en      (table_read_en),
      .read_m       (table_read_m),
      .read_re      (table_re),
      .read_im      (table_im)
  );

  // ---------------------------------------------------------------------------
  // WALKER
  // ---------------------------------------------------------------------------
  pass_e                     pass_kind;
  sym_tok_t                  pass_tok;
  logic                      pass_start;
  logic                      pass_band;
  logic signed [        5:0] pass_exp_diff;
  logic                      pass_half;
  logic                      credit_ok;
  logic                      pipe_busy;
  logic                      track_valid;
  logic signed [DRIFT_W-1:0] track_drift;
  logic signed [SLOPE_W-1:0] track_slope;
  logic                      track_busy;
  logic                      walk_idle;

  logic                      issue_valid;
  logic        [    K_W-1:0] issue_k;
  logic                      issue_used;
  logic                      issue_fc_only;
  logic        [        3:0] issue_out_code;
  logic        [        3:0] issue_slice_code;
  logic        [       11:0] issue_angle;
  logic        [        2:0] issue_frac;
  logic signed [    H_W-1:0] issue_low_re;
  logic signed [    H_W-1:0] issue_low_im;
  logic signed [    H_W-1:0] issue_high_re;
  logic signed [    H_W-1:0] issue_high_im;
  logic        [        2:0] issue_x_angle;
  logic                      issue_group_end;
  logic                      issue_end;

  nks_chest_walk #(
      .CFG          (CFG),
      .fft_tok_t    (fft_tok_t),
      .sym_tok_t    (sym_tok_t),
      .frame_tok_t  (frame_tok_t),
      .bits_beat_t  (bits_beat_t),
      .tm_read_req_t(tm_read_req_t),
      .tm_read_rsp_t(tm_read_rsp_t),
      .nm_read_req_t(nm_read_req_t),
      .nm_read_rsp_t(nm_read_rsp_t)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head_tok        (head_tok),
      .head_half       (head_half),
      .head_release    (head_release),
      .read_en         (read_en),
      .read_addr       (read_addr),
      .pre_read_en     (table_read_en),
      .pre_read_m      (table_read_m),
      .pre_re          (table_re),
      .pre_im          (table_im),
      .pre_slope       (pre_slope),
      .pre_exponent    (pre_exponent),
      .prep_start      (prep_start),
      .prep_done       (prep_done),
      .prep_delay      (prep_delay),
      .prep_nm_req     (prep_nm_req),
      .frame_valid     (frame_valid),
      .frame_tok       (frame_tok),
      .reenc_valid     (reenc_valid),
      .reenc_ready     (reenc_ready),
      .reenc_beat      (reenc_beat),
      .tm_req          (tm_req),
      .tm_rsp          (tm_rsp),
      .nm_req          (nm_req),
      .nm_rsp          (nm_rsp),
      .credit_ok       (credit_ok),
      .pipe_busy       (pipe_busy),
      .track_valid     (track_valid),
      .track_drift     (track_drift),
      .track_slope     (track_slope),
      .pass_kind       (pass_kind),
      .pass_tok        (pass_tok),
      .pass_start      (pass_start),
      .pass_band       (pass_band),
      .pass_exp_diff   (pass_exp_diff),
      .pass_half       (pass_half),
      .issue_valid     (issue_valid),
      .issue_k         (issue_k),
      .issue_used      (issue_used),
      .issue_fc_only   (issue_fc_only),
      .issue_out_code  (issue_out_code),
      .issue_slice_code(issue_slice_code),
      .issue_angle     (issue_angle),
      .issue_frac      (issue_frac),
      .issue_low_re    (issue_low_re),
      .issue_low_im    (issue_low_im),
      .issue_high_re   (issue_high_re),
      .issue_high_im   (issue_high_im),
      .issue_x_angle   (issue_x_angle),
      .issue_group_end (issue_group_end),
      .issue_end       (issue_end),
      .idle            (walk_idle)
  );

  // ---------------------------------------------------------------------------
  // CARRIER CONTROL PIPELINE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [K_W-1:0] k;
    logic           used;
    logic           fc_only;
    logic [3:0]     out_code;
    logic [3:0]     slice_code;
    logic [2:0]     x_angle;
    logic           group_end;
    logic           last;
  } carrier_t;

  logic     [STAGES:1] valid;
  carrier_t            ctl         [1:STAGES];
  logic                output_pass;

  assign output_pass = pass_kind != PASS_REFINE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    ctl[1] <= '{
        k: issue_k,
        used: issue_used,
        fc_only: issue_fc_only,
        out_code: issue_out_code,
        slice_code: issue_slice_code,
        x_angle: issue_x_angle,
        group_end: issue_group_end,
        last: issue_end
    };
    for (int s = 2; s <= STAGES; s++) begin
      ctl[s] <= ctl[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // ESTIMATE
  // ---------------------------------------------------------------------------
  logic signed [YR_W-1:0] s3_y_re;
  logic signed [YR_W-1:0] s3_y_im;
  logic signed [   H_W:0] s7_e_re;
  logic signed [   H_W:0] s7_e_im;
  logic signed [ H_W-1:0] s10_h_re;
  logic signed [ H_W-1:0] s10_h_im;

  nks_chest_estimate #(
      .CFG(CFG)
  ) u_estimate (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (issue_valid),
      .issue_k      (issue_k),
      .issue_angle  (issue_angle),
      .issue_frac   (issue_frac),
      .issue_low_re (issue_low_re),
      .issue_low_im (issue_low_im),
      .issue_high_re(issue_high_re),
      .issue_high_im(issue_high_im),
      .bin          (bank_word),
      .x_angle_s3   (ctl[3].x_angle),
      .fc_only_s6   (ctl[6].fc_only),
      .used_s6      (valid[6] && ctl[6].used),
      .pass_kind    (pass_kind),
      .pass_exp_diff(pass_exp_diff),
      .s3_y_re      (s3_y_re),
      .s3_y_im      (s3_y_im),
      .s7_e_re      (s7_e_re),
      .s7_e_im      (s7_e_im),
      .s10_h_re     (s10_h_re),
      .s10_h_im     (s10_h_im)
  );

  // ---------------------------------------------------------------------------
  // GROUP NOISE
  // ---------------------------------------------------------------------------
  logic   [2*H_W+1:0] s8_square_re;
  logic   [2*H_W+1:0] s8_square_im;
  logic   [2*H_W+2:0] s9_square;
  logic   [2*H_W+5:0] group_sum;
  logic   [      3:0] group_count;
  logic               n10_valid;
  logic   [2*H_W+5:0] n10_sum;
  logic   [      3:0] n10_count;
  logic   [  K_W-4:0] n10_group;
  logic               n11_valid;
  float_t             n11_sum;
  logic   [      3:0] n11_count;
  logic   [  K_W-4:0] n11_group;
  logic               n12_valid;
  logic               n12_floor;
  logic   [     17:0] n12_scaled;
  float_t             unused_n12_sum;
  logic   [  K_W-4:0] n12_group;
  logic               n13_valid;
  float_t             n13_noise;
  logic   [  K_W-4:0] n13_group;
  logic               refine;

  // An erased FC symbol still takes its reference bits, but writes no store.
  assign refine = pass_kind == PASS_REFINE && !pass_tok.erased;

  always_ff @(posedge clk) begin
    s8_square_re <= (2 * H_W + 2)'(s7_e_re * s7_e_re);
    s8_square_im <= (2 * H_W + 2)'(s7_e_im * s7_e_im);
    s9_square <= (2 * H_W + 3)'(s8_square_re) + (2 * H_W + 3)'(s8_square_im);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_sum   <= '0;
      group_count <= '0;
      n10_valid   <= 1'b0;
      n11_valid   <= 1'b0;
      n12_valid   <= 1'b0;
      n13_valid   <= 1'b0;
    end else begin
      logic [2*H_W+5:0] sum_next;
      logic [3:0] count_next;
      sum_next   = group_sum;
      count_next = group_count;
      if (valid[9] && ctl[9].used) begin
        sum_next   = sum_next + (2 * H_W + 6)'(s9_square);
        count_next = count_next + 1'b1;
      end
      n10_valid <= valid[9] && refine && ctl[9].group_end && count_next != 4'd0;
      if (valid[9] && ctl[9].group_end) begin
        group_sum   <= '0;
        group_count <= '0;
      end else if (valid[9]) begin
        group_sum   <= sum_next;
        group_count <= count_next;
      end
      n10_sum   <= sum_next;
      n10_count <= count_next;
      n11_valid <= n10_valid;
      n12_valid <= n11_valid;
      n13_valid <= n12_valid;
    end
  end

  localparam logic signed [FLOAT_X_W-1:0] FLOOR_X = FLOAT_X_W'(NOISE_FLOOR_X);

  logic signed [FLOAT_X_W-1:0] n11_noise_x;  // exponent of N for one or two carriers

  assign n11_noise_x = n11_count == 4'd2 ? n11_sum.exponent - 8'sd1 : n11_sum.exponent;

  always_ff @(posedge clk) begin
    n10_group <= ctl[9].k[K_W-1:3];
    n11_sum <= to_float(FLOAT_IN_W'(n10_sum));
    n11_count <= n10_count;
    n11_group <= n10_group;
    n12_scaled <= 18'({1'b1, n11_sum.mantissa} * group_scale(n11_count));
    n12_floor <= n11_count <= 4'(NOISE_FLOOR_COUNT) && (n11_sum.zero || n11_noise_x < FLOOR_X);
    unused_n12_sum <= n11_sum;
    n12_group <= n11_group;
    n13_group <= n12_group;
  end

  // A group of one or two carriers can show a residual that is small by chance
  // and then mostly rounding, so its noise is held at the floor. With one or two
  // carriers the count's scale is a power of two, which lets the floor test use
  // the sum's exponent a stage early.
  always_ff @(posedge clk) begin
    float_t unused_scaled;
    unused_scaled = to_float(FLOAT_IN_W'(n12_scaled));
    if (n12_floor) begin
      n13_noise.zero     <= 1'b0;
      n13_noise.mantissa <= '0;
      n13_noise.exponent <= FLOAT_X_W'(NOISE_FLOOR_X);
    end else begin
      n13_noise.zero     <= unused_n12_sum.zero;
      n13_noise.mantissa <= unused_scaled.mantissa;
      n13_noise.exponent <= unused_n12_sum.exponent + unused_scaled.exponent - FLOAT_X_W'(12);
    end
  end

  float_t noise_word;

  nks_ram_1r1w #(
      .DEPTH(NUM_BINS / 8),
      .WIDTH($bits(float_t))
  ) u_noise (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (n13_valid),
      .waddr(n13_group),
      .wdata(n13_noise),
      .ren  (valid[COEF_STAGE-1] && pass_kind == PASS_DATA),
      .raddr(ctl[COEF_STAGE-1].k[K_W-1:3]),
      .rdata(noise_word)
  );

  // ---------------------------------------------------------------------------
  // COEFFICIENTS
  // ---------------------------------------------------------------------------
  logic signed [C_W-1:0] recip_re;
  logic signed [C_W-1:0] recip_im;
  logic        [    5:0] recip_log;
  float_t                recip_power;
  logic                  recip_valid;

  nks_chest_recip #(
      .CFG(CFG)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[RECIP_IN]),
      .in_re    (s10_h_re),
      .in_im    (s10_h_im),
      .out_valid(recip_valid),
      .out_re   (recip_re),
      .out_im   (recip_im),
      .out_log  (recip_log),
      .out_power(recip_power)
  );

  logic [COEF_W-1:0] coef_read;
  logic              coef_write;
  logic              coef_read_en;

  assign coef_write   = valid[COEF_STAGE] && refine && ctl[COEF_STAGE].used;
  assign coef_read_en = valid[COEF_STAGE-1] && pass_kind == PASS_DATA;

  nks_ram_1rw #(
      .DEPTH(NUM_BINS),
      .WIDTH(COEF_W)
  ) u_coef (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (coef_write || coef_read_en),
      .we   (coef_write),
      .addr (coef_write ? ctl[COEF_STAGE].k : ctl[COEF_STAGE-1].k),
      .wdata({recip_re, recip_im, recip_log, recip_power.mantissa, recip_power.zero}),
      .rdata(coef_read)
  );

  // Coefficient of the pass
  logic signed [C_W-1:0] c_re;
  logic signed [C_W-1:0] c_im;
  logic        [    5:0] c_log;
  float_t                c_power;
  float_t                c_noise;

  always_comb begin
    if (pass_kind == PASS_DATA) begin
      c_re = coef_read[COEF_W-1-:C_W];
      c_im = coef_read[COEF_W-1-C_W-:C_W];
      c_log = coef_read[10:5];
      c_power.zero = coef_read[0];
      c_power.mantissa = coef_read[4:1];
      c_power.exponent = FLOAT_X_W'(coef_read[10:5]) - FLOAT_X_W'(4);
      c_noise = noise_word;
    end else begin
      c_re = recip_re;
      c_im = recip_im;
      c_log = recip_log;
      c_power = recip_power;
      c_noise = pre_power[pass_half];
    end
  end

  // Ramped bin waits for its coefficient
  logic signed [YR_W-1:0] y_pipe_re[4:COEF_STAGE];
  logic signed [YR_W-1:0] y_pipe_im[4:COEF_STAGE];

  always_ff @(posedge clk) begin
    y_pipe_re[4] <= s3_y_re;
    y_pipe_im[4] <= s3_y_im;
    for (int s = 5; s <= COEF_STAGE; s++) begin
      y_pipe_re[s] <= y_pipe_re[s-1];
      y_pipe_im[s] <= y_pipe_im[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // EQUALIZER AND WEIGHT
  // ---------------------------------------------------------------------------
  logic signed [YR_W+C_W-1:0] eq1_rr;
  logic signed [YR_W+C_W-1:0] eq1_ii;
  logic signed [YR_W+C_W-1:0] eq1_ri;
  logic signed [YR_W+C_W-1:0] eq1_ir;
  ratio_t                     eq1_ratio;
  logic        [         5:0] eq1_log;
  logic signed [  YR_W+C_W:0] eq2_re;
  logic signed [  YR_W+C_W:0] eq2_im;
  logic        [         7:0] eq2_weight;
  int                         eq2_shift;
  logic signed [     Z_W-1:0] eq3_re;
  logic signed [     Z_W-1:0] eq3_im;
  logic        [         7:0] eq3_weight;
  logic        [         5:0] eq2_log;

  always_ff @(posedge clk) begin
    eq1_rr <= y_pipe_re[COEF_STAGE] * c_re;
    eq1_ii <= y_pipe_im[COEF_STAGE] * c_im;
    eq1_ri <= y_pipe_re[COEF_STAGE] * c_im;
    eq1_ir <= y_pipe_im[COEF_STAGE] * c_re;
    eq1_ratio <= ratio(c_power, c_noise, pass_kind == PASS_FC ? FC_WEIGHT_SHIFT : 0);
    eq1_log <= c_log;
    eq2_re <= (YR_W + C_W + 1)'(eq1_rr) - (YR_W + C_W + 1)'(eq1_ii);
    eq2_im <= (YR_W + C_W + 1)'(eq1_ri) + (YR_W + C_W + 1)'(eq1_ir);
    eq2_weight <= weight(eq1_ratio);
    eq2_log <= eq1_log;
  end

  // s = h + 3 - (E_Y - E_H), with h = ceil(p / 2)
  assign eq2_shift = int'(eq2_log) - int'(eq2_log[5:1]) + 3 - int'(pass_exp_diff);

  always_ff @(posedge clk) begin
    if (pass_kind == PASS_FC && ctl[STAGES-1].fc_only) begin
      eq3_re <= '0;
      eq3_im <= '0;
      eq3_weight <= '0;
    end else begin
      eq3_re <= Z_W'(scale(WIDE'(eq2_re), -eq2_shift, Z_W));
      eq3_im <= Z_W'(scale(WIDE'(eq2_im), -eq2_shift, Z_W));
      eq3_weight <= pass_kind == PASS_FC && eq2_weight > FC_WEIGHT_CAP ? FC_WEIGHT_CAP : eq2_weight;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  logic output_busy;

  nks_chest_output #(
      .CFG         (CFG),
      .sym_tok_t   (sym_tok_t),
      .eq_carrier_t(eq_carrier_t)
  ) u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .output_pass  (output_pass),
      .sound_pass   (pass_kind == PASS_DATA && pass_tok.kind == SYM_SOUND),
      .pass_start   (pass_start),
      .pass_tok     (pass_tok),
      .issue_output (issue_valid && issue_used && output_pass),
      .credit_ok    (credit_ok),
      .beat_valid   (valid[STAGES]),
      .beat_used    (ctl[STAGES].used),
      .beat_last    (ctl[STAGES].last),
      .beat_k       (ctl[STAGES].k),
      .beat_code    (ctl[STAGES].out_code),
      .beat_re      (eq3_re),
      .beat_im      (eq3_im),
      .beat_weight  (eq3_weight),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .out_last     (out_last),
      .out_tok      (out_tok),
      .sound_valid  (sound_valid),
      .sound_carrier(sound_carrier),
      .sound_error  (sound_error),
      .sound_last   (sound_last),
      .sound_tok    (sound_tok),
      .busy         (output_busy)
  );

  // ---------------------------------------------------------------------------
  // TRACKING
  // ---------------------------------------------------------------------------
  nks_chest_track #(
      .CFG(CFG)
  ) u_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid[STAGES]),
      .in_used     (ctl[STAGES].used),
      .in_end      (ctl[STAGES].last),
      .in_re       (eq3_re),
      .in_im       (eq3_im),
      .in_code     (ctl[STAGES].slice_code),
      .in_k        (ctl[STAGES].k),
      .enable      (pass_kind == PASS_DATA && !pass_tok.erased),
      .band        (pass_band),
      .update_valid(track_valid),
      .update_drift(track_drift),
      .update_slope(track_slope),
      .busy        (track_busy)
  );

  assign pipe_busy = |valid || n10_valid || n11_valid || n12_valid || n13_valid || track_busy ||
      output_busy;
  assign idle = walk_idle && banks_empty && !out_valid;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_coefficient_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) valid[COEF_STAGE] && pass_kind != PASS_DATA |-> recip_valid);

  a_no_coef_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !(coef_write && coef_read_en));

endmodule
