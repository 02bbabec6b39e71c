// Duobinary tail-biting turbo decoder with eight max-log-MAP window engines.
module nks_turbo_dec #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type row_tok_t = nks_pkg::llr_row_tok_t,
    parameter type hd_tok_t = nks_pkg::hd_tok_t,
    parameter type dec_tok_t = nks_pkg::dec_tok_t,
    localparam int unsigned C = CFG.llr_acc_width,
    localparam int unsigned E = CFG.ext_width,
    localparam int unsigned M = CFG.metric_width
) (
    input logic clk,
    input logic rst_n,

    // LLR rows from the demapper
    input  logic                  row_valid,
    output logic                  row_ready,
    input  row_tok_t              row_tok,
    input  logic     [3:0][C-1:0] row_data,
    input  logic                  row_last,

    // Last payload sample of a frame
    input logic                           frame_end,
    input logic [nks_pkg::FRAME_ID_W-1:0] frame_end_id,

    // Early stop of payload blocks, read as each block starts
    input logic early_stop,

    // Hard decisions to the back end
    output logic           hd_valid,
    output logic    [31:0] hd_data,
    output logic           hd_last,
    output hd_tok_t        hd_tok,

    // Checksum verdicts and block results
    input  logic     verdict_valid,
    input  logic     verdict_pass,
    output logic     done_valid,
    output dec_tok_t done_tok
);

  import nks_pkg::*;
  import nks_turbo_dec_pkg::*;

  localparam int unsigned EXT_WORD_W = 3 * E;
  localparam int unsigned MAG_SUM_W = C + 4;  // sixteen magnitudes

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic                         beat;
  logic                         beat_buffer;
  logic                         complete;
  logic                         complete_buffer;
  logic                         half_start;
  logic                         half_abort;
  pb_size_e                     half_size;
  logic                         half_decoder;
  logic                         half_first_pass;
  logic                         half_busy;
  logic                         half_done;
  logic       [NUM_BUFFERS-1:0] buffer_decoding;
  logic                         decode_buffer;
  code_rate_e                   decode_rate;
  logic                         decision_half;
  logic       [ MEAN_SUM_W-1:0] mean_sum;
  logic                         stream_start;
  logic                         stream_half;
  pb_size_e                     stream_size;
  hd_tok_t                      stream_tok;
  logic                         stream_busy;

  nks_turbo_dec_ctrl #(
      .hd_tok_t (hd_tok_t),
      .dec_tok_t(dec_tok_t)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_pb         (row_tok.pb),
      .row_last       (row_last),
      .beat           (beat),
      .beat_buffer    (beat_buffer),
      .complete       (complete),
      .complete_buffer(complete_buffer),
      .frame_end      (frame_end),
      .frame_end_id   (frame_end_id),
      .early_stop     (early_stop),
      .half_start     (half_start),
      .half_abort     (half_abort),
      .half_size      (half_size),
      .half_decoder   (half_decoder),
      .half_first_pass(half_first_pass),
      .half_busy      (half_busy),
      .half_done      (half_done),
      .buffer_decoding(buffer_decoding),
      .decode_buffer  (decode_buffer),
      .decode_rate    (decode_rate),
      .decision_half  (decision_half),
      .mean_sum       (mean_sum),
      .stream_start   (stream_start),
      .stream_half    (stream_half),
      .stream_size    (stream_size),
      .stream_tok     (stream_tok),
      .stream_busy    (stream_busy),
      .verdict_valid  (verdict_valid),
      .verdict_pass   (verdict_pass),
      .done_valid     (done_valid),
      .done_tok       (done_tok)
  );

  // ---------------------------------------------------------------------------
  // ROW PIPELINE AND INPUT BUFFERS
  // ---------------------------------------------------------------------------
  logic                    row_read;
  logic                    row_read_buffer;
  logic [MEM_W-1:0]        row_read_mem;
  logic [POS_W-1:0]        row_read_addr;
  logic [      7:0][C-1:0] row_rdata;
  logic                    row_write;
  logic                    row_write_buffer;
  logic [MEM_W-1:0]        row_write_mem;
  logic [POS_W-1:0]        row_write_addr;
  logic [      7:0][C-1:0] row_wdata;

  nks_turbo_dec_rows #(
      .CFG      (CFG),
      .row_tok_t(row_tok_t)
  ) u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat           (beat),
      .beat_buffer    (beat_buffer),
      .beat_tok       (row_tok),
      .beat_data      (row_data),
      .beat_last      (row_last),
      .read           (row_read),
      .read_buffer    (row_read_buffer),
      .read_mem       (row_read_mem),
      .read_addr      (row_read_addr),
      .rdata          (row_rdata),
      .write          (row_write),
      .write_buffer   (row_write_buffer),
      .write_mem      (row_write_mem),
      .write_addr     (row_write_addr),
      .wdata          (row_wdata),
      .complete       (complete),
      .complete_buffer(complete_buffer)
  );

  // Sequencer outputs used here
  logic                        rd_valid;
  logic     [POS_W-1:0]        rd_addr;
  logic     [POS_W-1:0]        rd_pos;
  logic                        decoder;
  logic                        first_pass;
  pb_size_e                    active_size;

  logic     [      7:0][C-1:0] sys_a           [NUM_BUFFERS];
  logic     [      7:0][C-1:0] sys_b           [NUM_BUFFERS];
  logic     [      7:0][C-1:0] buffer_parity   [NUM_BUFFERS];
  logic     [      7:0][C-1:0] buffer_row_rdata[NUM_BUFFERS];
  logic                        row_buffer_q;

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buffer
    nks_turbo_dec_buffer #(
        .CFG(CFG)
    ) u_buffer (
        .clk           (clk),
        .rst_n         (rst_n),
        .decoding      (buffer_decoding[b]),
        .dec_read      (rd_valid && decode_buffer == 1'(b)),
        .dec_parity2   (decoder),
        .dec_addr      (rd_addr),
        .dec_pos       (rd_pos),
        .sys_a         (sys_a[b]),
        .sys_b         (sys_b[b]),
        .parity        (buffer_parity[b]),
        .row_read      (row_read && row_read_buffer == 1'(b)),
        .row_read_mem  (row_read_mem),
        .row_read_addr (row_read_addr),
        .row_rdata     (buffer_row_rdata[b]),
        .row_write     (row_write && row_write_buffer == 1'(b)),
        .row_write_mem (row_write_mem),
        .row_write_addr(row_write_addr),
        .row_wdata     (row_wdata)
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_buffer_q <= 1'b0;
    end else if (row_read) begin
      row_buffer_q <= row_read_buffer;
    end
  end

  assign row_rdata = buffer_row_rdata[row_buffer_q];

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic                   setup;
  logic                   s1_valid;
  logic [     BANK_W-1:0] s1_bank;
  logic [            2:0] s1_phase;
  logic                   s2_valid;
  logic                   fwd_valid;
  logic                   fwd_first;
  logic                   fwd_last;
  logic [LIFO_ADDR_W-1:0] fwd_slot;
  logic                   bwd_read;
  logic [LIFO_ADDR_W-1:0] bwd_slot;
  logic                   boundary_read;
  logic [            3:0] boundary_read_addr;
  logic                   sub_first;
  logic                   sub_final;
  logic                   sub_store;
  logic [            3:0] boundary_write_addr;
  logic                   store_window_start;
  logic                   wb_valid;
  logic [      POS_W-1:0] wb_addr;
  logic [     BANK_W-1:0] wb_bank;
  logic [      POS_W-1:0] wb_pos;

  nks_turbo_dec_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (half_start),
      .abort              (half_abort),
      .size               (half_size),
      .start_decoder      (half_decoder),
      .start_first_pass   (half_first_pass),
      .busy               (half_busy),
      .done               (half_done),
      .active_size        (active_size),
      .decoder            (decoder),
      .first_pass         (first_pass),
      .setup              (setup),
      .rd_valid           (rd_valid),
      .rd_addr            (rd_addr),
      .rd_pos             (rd_pos),
      .s1_valid           (s1_valid),
      .s1_bank            (s1_bank),
      .s1_phase           (s1_phase),
      .s2_valid           (s2_valid),
      .fwd_valid          (fwd_valid),
      .fwd_first          (fwd_first),
      .fwd_last           (fwd_last),
      .fwd_slot           (fwd_slot),
      .bwd_read           (bwd_read),
      .bwd_slot           (bwd_slot),
      .boundary_read      (boundary_read),
      .boundary_read_addr (boundary_read_addr),
      .sub_first          (sub_first),
      .sub_final          (sub_final),
      .sub_store          (sub_store),
      .boundary_write_addr(boundary_write_addr),
      .store_window_start (store_window_start),
      .wb_valid           (wb_valid),
      .wb_addr            (wb_addr),
      .wb_bank            (wb_bank),
      .wb_pos             (wb_pos)
  );

  // ---------------------------------------------------------------------------
  // EXTRINSIC MEMORY
  // ---------------------------------------------------------------------------
  // Every bank is read at rd_addr and written at wb_addr, so the eight banks
  // share one wide word.
  logic [NUM_BANKS-1:0][EXT_WORD_W-1:0] ext_rdata;
  logic [NUM_BANKS-1:0][EXT_WORD_W-1:0] ext_wdata;
  logic                                 ext_read;

  // The first half-iteration of a block uses a-priori values of 0.
  assign ext_read = rd_valid && !(first_pass && !decoder);

  nks_turbo_dec_ram #(
      .DEPTH(MAX_WINDOW),
      .WIDTH(NUM_BANKS * EXT_WORD_W)
  ) u_extrinsic (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (wb_valid),
      .waddr(wb_addr),
      .wdata(ext_wdata),
      .ren  (ext_read),
      .raddr(rd_addr),
      .rdata(ext_rdata)
  );

  // ---------------------------------------------------------------------------
  // READ ROTATION (S1)
  // ---------------------------------------------------------------------------
  // Window w reads bank (bank0 + step * w) mod 8. Step is P0 mod 8 in the
  // interleaved pass and 1 in the natural pass, and odd steps make it a
  // permutation.
  logic        [BANK_W-1:0]        bank_step_now;
  logic        [       7:0][C-1:0] dec_sys_a;
  logic        [       7:0][C-1:0] dec_sys_b;
  logic        [       7:0][C-1:0] dec_parity;
  logic                            swap_s1;
  logic                            zero_apriori;
  logic signed [     C-1:0]        in_llr_a      [NUM_WINDOWS];
  logic signed [     C-1:0]        in_llr_b      [NUM_WINDOWS];
  logic signed [     C-1:0]        in_llr_y      [NUM_WINDOWS];
  logic signed [       2:0][E-1:0] in_apriori    [NUM_WINDOWS];

  assign bank_step_now = decoder ? bank_step(active_size) : BANK_W'(1);
  assign dec_sys_a     = sys_a[decode_buffer];
  assign dec_sys_b     = sys_b[decode_buffer];
  assign dec_parity    = buffer_parity[decode_buffer];
  assign swap_s1       = decoder && s1_phase[0];
  assign zero_apriori  = first_pass && !decoder;

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_steer
    logic [    BANK_W-1:0] bank;
    logic [           2:0] phase;
    logic                  kept;
    logic [         C-1:0] raw_a;
    logic [         C-1:0] raw_b;
    logic [EXT_WORD_W-1:0] raw_ext;

    assign bank = s1_bank + BANK_W'(bank_step_now * BANK_W'(w));
    assign phase = s1_phase + ((w % 2 == 1) ? odd_window_phase(active_size) : 3'd0);
    assign kept = decoder ? parity2_kept(decode_rate, phase) : parity1_kept(decode_rate, phase);
    assign raw_a = dec_sys_a[bank];
    assign raw_b = dec_sys_b[bank];
    assign raw_ext = ext_rdata[bank];

    always_ff @(posedge clk) begin
      if (s1_valid) begin
        in_llr_a[w] <= swap_s1 ? raw_b : raw_a;
        in_llr_b[w] <= swap_s1 ? raw_a : raw_b;
        in_llr_y[w] <= kept ? dec_parity[w] : '0;
        if (zero_apriori) begin
          in_apriori[w] <= '0;
        end else if (swap_s1) begin
          in_apriori[w] <= {raw_ext[3*E-1:2*E], raw_ext[E-1:0], raw_ext[2*E-1:E]};
        end else begin
          in_apriori[w] <= raw_ext;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MEAN LLR MAGNITUDE
  // ---------------------------------------------------------------------------
  logic                 magnitude_valid;
  logic [MAG_SUM_W-1:0] magnitude_sum;

  // Stored LLRs are saturated to +-(2^(C-1) - 1), so the negation cannot wrap.
  function automatic logic [C-2:0] magnitude(logic signed [C-1:0] value);
    return (C - 1)'(value[C-1] ? -value : value);
  endfunction

  always_comb begin
    magnitude_sum = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      magnitude_sum = magnitude_sum + MAG_SUM_W'(magnitude(in_llr_a[w])) +
          MAG_SUM_W'(magnitude(in_llr_b[w]));
    end
  end

  logic [MAG_SUM_W-1:0] magnitude_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_valid <= 1'b0;
      magnitude_sum_q <= '0;
      mean_sum        <= '0;
    end else begin
      magnitude_valid <= s2_valid && zero_apriori;
      magnitude_sum_q <= magnitude_sum;
      if (setup && zero_apriori) begin
        mean_sum <= '0;
      end else if (magnitude_valid) begin
        mean_sum <= mean_sum + MEAN_SUM_W'(magnitude_sum_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENGINES
  // ---------------------------------------------------------------------------
  logic [7:0][M-1:0] window_end[NUM_WINDOWS];
  logic [7:0][M-1:0] window_start[NUM_WINDOWS];
  logic signed [2:0][E-1:0] extrinsic[NUM_WINDOWS];
  logic [7:0][1:0] decision;
  logic [NUM_WINDOWS-1:0][7:0][M-1:0] boundary_rdata;
  logic [7:0][M-1:0] beta[NUM_WINDOWS];

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_engine
    nks_turbo_dec_engine #(
        .CFG(CFG)
    ) u_engine (
        .clk               (clk),
        .rst_n             (rst_n),
        .half_start        (setup),
        .decoder           (decoder),
        .first_pass        (first_pass),
        .window_start_in   (window_end[(w+NUM_WINDOWS-1)%NUM_WINDOWS]),
        .window_end_in     (window_start[(w+1)%NUM_WINDOWS]),
        .window_end_out    (window_end[w]),
        .window_start_out  (window_start[w]),
        .llr_a             (in_llr_a[w]),
        .llr_b             (in_llr_b[w]),
        .llr_y             (in_llr_y[w]),
        .apriori           (in_apriori[w]),
        .fwd_valid         (fwd_valid),
        .fwd_first         (fwd_first),
        .fwd_last          (fwd_last),
        .fwd_slot          (fwd_slot),
        .bwd_read          (bwd_read),
        .bwd_slot          (bwd_slot),
        .sub_first         (sub_first),
        .sub_final         (sub_final),
        .sub_store         (sub_store),
        .store_window_start(store_window_start),
        .boundary_rdata    (boundary_rdata[w]),
        .beta_out          (beta[w]),
        .extrinsic         (extrinsic[w]),
        .decision          (decision[w])
    );
  end

  // ---------------------------------------------------------------------------
  // BOUNDARY METRICS
  // ---------------------------------------------------------------------------
  // All engines store and load their sub-window boundaries at one address, so
  // one wide RAM holds them. It is written from the registered metric a cycle
  // after the store step, which keeps its input pins out of the recursion loop.
  logic [NUM_WINDOWS-1:0][7:0][M-1:0] boundary_wdata;
  logic                               boundary_write;
  logic [            3:0]             boundary_write_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_write        <= 1'b0;
      boundary_write_addr_q <= '0;
    end else begin
      boundary_write        <= sub_store && !store_window_start;
      boundary_write_addr_q <= boundary_write_addr;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      boundary_wdata[w] = beta[w];
    end
  end

  nks_ram_1r1w #(
      .DEPTH(2 * NUM_BANKS),
      .WIDTH(NUM_WINDOWS * 8 * M)
  ) u_boundary (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (boundary_write),
      .waddr(boundary_write_addr_q),
      .wdata(boundary_wdata),
      .ren  (boundary_read),
      .raddr(boundary_read_addr),
      .rdata(boundary_rdata)
  );

  // ---------------------------------------------------------------------------
  // WRITE-BACK ROTATION (T9)
  // ---------------------------------------------------------------------------
  // Bank x takes window step * (x - bank0) mod 8, because every odd step is
  // its own inverse mod 8.
  logic swap_wb;

  assign swap_wb = decoder && wb_pos[0];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_write_back
    logic [BANK_W-1:0] source;
    logic [2:0][E-1:0] value;

    assign source = BANK_W'(bank_step_now * (BANK_W'(bank) - wb_bank));
    assign value = extrinsic[source];
    assign ext_wdata[bank] = swap_wb ? {value[2], value[0], value[1]} : value;
  end

  // ---------------------------------------------------------------------------
  // HARD DECISIONS
  // ---------------------------------------------------------------------------
  nks_turbo_dec_hd #(
      .hd_tok_t(hd_tok_t)
  ) u_hd (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wb_valid && !decoder),
      .write_half(decision_half),
      .write_pos (wb_pos),
      .decision  (decision),
      .start     (stream_start),
      .start_half(stream_half),
      .start_size(stream_size),
      .start_tok (stream_tok),
      .busy      (stream_busy),
      .hd_valid  (hd_valid),
      .hd_data   (hd_data),
      .hd_last   (hd_last),
      .hd_tok    (hd_tok)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Demapper side: a beat offered stays offered, unchanged, until it is taken.
  logic [$bits(row_tok)+4*C:0] row_offer;
  logic [$bits(row_tok)+4*C:0] row_offer_q;

  assign row_offer = {row_tok, row_data, row_last};

  always_ff @(posedge clk) begin
    row_offer_q <= row_offer;
  end

  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready |=> row_valid && row_offer == row_offer_q);

  a_row_known :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> !$isunknown(row_offer));

  // Back end side: one verdict per stream, within 16 cycles of its last word.
  a_verdict_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid && hd_last |-> ##[1:16] verdict_valid);

  a_done_between_streams :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !hd_valid);

  logic [2:0] control_out;

  assign control_out = {hd_valid, done_valid, row_ready};

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control_out));

  // Extrinsic saturation is symmetric, so the most negative code is never written.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check_extrinsic
    for (genvar k = 0; k < 3; k++) begin : g_value
      a_extrinsic_symmetric :
      assert property (@(posedge clk) disable iff (!rst_n)
          wb_valid |-> ext_wdata[bank][k*E+:E] != E'(1 << (E - 1)));
    end
  end

  a_decode_buffer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> buffer_decoding[decode_buffer]);

  if (M < C + 2) begin : g_width_check
    $error("metric_width must exceed llr_acc_width by two or more");
  end

endmodule
