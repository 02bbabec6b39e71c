// Half-iteration sequencer: interleaver addresses, forward and backward schedules, write-back control.
module nks_turbo_dec_seq (
    input logic clk,
    input logic rst_n,

    // Half-iteration request
    input  logic              start,
    input  logic              abort,
    input  nks_pkg::pb_size_e size,
    input  logic              start_decoder,     // 0 natural, 1 interleaved
    input  logic              start_first_pass,
    output logic              busy,
    output logic              done,

    // Held over the half-iteration
    output nks_pkg::pb_size_e active_size,
    output logic              decoder,
    output logic              first_pass,
    output logic              setup,        // engines latch boundary metrics

    // Memory reads (stage S0)
    output logic                                rd_valid,
    output logic [nks_turbo_dec_pkg::POS_W-1:0] rd_addr,   // systematic and extrinsic
    output logic [nks_turbo_dec_pkg::POS_W-1:0] rd_pos,    // parity

    // Read data steering (stage S1)
    output logic                                 s1_valid,
    output logic [nks_turbo_dec_pkg::BANK_W-1:0] s1_bank,
    output logic [                          2:0] s1_phase,  // position mod 8

    // Forward recursion (stages S2, S3)
    output logic                                      s2_valid,
    output logic                                      fwd_valid,
    output logic                                      fwd_first,
    output logic                                      fwd_last,
    output logic [nks_turbo_dec_pkg::LIFO_ADDR_W-1:0] fwd_slot,

    // Backward recursion (stages T0, T1, T2)
    output logic                                      bwd_read,
    output logic [nks_turbo_dec_pkg::LIFO_ADDR_W-1:0] bwd_slot,
    output logic                                      boundary_read,
    output logic [                               3:0] boundary_read_addr,
    output logic                                      sub_first,
    output logic                                      sub_final,
    output logic                                      sub_store,
    output logic [                               3:0] boundary_write_addr,
    output logic                                      store_window_start,

    // Write-back (stage T9)
    output logic                                 wb_valid,
    output logic [ nks_turbo_dec_pkg::POS_W-1:0] wb_addr,
    output logic [nks_turbo_dec_pkg::BANK_W-1:0] wb_bank,
    output logic [ nks_turbo_dec_pkg::POS_W-1:0] wb_pos
);

  import nks_pkg::*;
  import nks_turbo_dec_pkg::*;

  // T0 to T9
  localparam int BACK_STAGES = 10;

  // ---------------------------------------------------------------------------
  // HALF-ITERATION STATE
  // ---------------------------------------------------------------------------
  logic             running;
  logic [POS_W-1:0] window;
  logic [POS_W-1:0] lead;  // cycles from setup to the first backward read
  logic [SUB_W-1:0] final_sub;
  logic             wb_final;

  assign window = window_len(active_size);
  assign final_sub = last_sub(active_size);
  assign busy = running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running     <= 1'b0;
      setup       <= 1'b0;
      decoder     <= 1'b0;
      first_pass  <= 1'b0;
      active_size <= PB_16;
      done        <= 1'b0;
    end else begin
      setup <= start;
      done  <= 1'b0;
      if (abort) begin
        running <= 1'b0;
      end else if (start) begin
        running     <= 1'b1;
        decoder     <= start_decoder;
        first_pass  <= start_first_pass;
        active_size <= size;
      end else if (wb_valid && wb_final) begin
        running <= 1'b0;
        done    <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FORWARD ADDRESSES
  // ---------------------------------------------------------------------------
  logic   [BANK_W-1:0] rd_bank;  // bank of window 0
  logic                fwd_active;
  logic   [ POS_W-1:0] fwd_pos;
  split_t              base;  // P0 * t mod N
  split_t              base_next;
  split_t              pi;
  split_t              p0;
  split_t              q;

  assign p0 = p0_split(active_size);
  assign q  = q_split(active_size, fwd_pos[1:0]);

  // Add in window/offset form with one conditional subtract of W.
  function automatic split_t split_add(split_t x, split_t y, logic [POS_W-1:0] w);
    logic [POS_W:0] offset_sum;
    split_t result;
    offset_sum = {1'b0, x.offset} + {1'b0, y.offset};
    if (offset_sum >= {1'b0, w}) begin
      result.offset = POS_W'(offset_sum - {1'b0, w});
      result.bank   = x.bank + y.bank + 1'b1;
    end else begin
      result.offset = offset_sum[POS_W-1:0];
      result.bank   = x.bank + y.bank;
    end
    return result;
  endfunction

  assign base_next = split_add(base, p0, window);
  assign pi        = split_add(base, q, window);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_active <= 1'b0;
      fwd_pos    <= '0;
      base       <= '0;
    end else if (abort) begin
      fwd_active <= 1'b0;
    end else if (setup) begin
      fwd_active <= 1'b1;
      fwd_pos    <= '0;
      base       <= '0;
    end else if (fwd_active) begin
      fwd_pos <= fwd_pos + 1'b1;
      base    <= base_next;
      if (fwd_pos == window - 1'b1) begin
        fwd_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_addr  <= '0;
      rd_bank  <= '0;
      rd_pos   <= '0;
    end else begin
      rd_valid <= fwd_active && !abort;
      rd_pos   <= fwd_pos;
      if (decoder) begin
        rd_addr <= pi.offset;
        rd_bank <= pi.bank;
      end else begin
        rd_addr <= fwd_pos;
        rd_bank <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FORWARD PIPELINE
  // ---------------------------------------------------------------------------
  logic [     BANK_W-1:0] s1_bank_next;
  logic                   s2_first;
  logic                   s2_last;
  logic [      POS_W-1:0] s1_pos;
  logic [LIFO_ADDR_W-1:0] s2_slot;
  logic                   s1_first;

  assign s1_bank_next = rd_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_bank   <= '0;
      s1_pos    <= '0;
      s1_first  <= 1'b0;
      s2_valid  <= 1'b0;
      s2_slot   <= '0;
      s2_first  <= 1'b0;
      s2_last   <= 1'b0;
      fwd_valid <= 1'b0;
      fwd_first <= 1'b0;
      fwd_last  <= 1'b0;
      fwd_slot  <= '0;
    end else begin
      s1_valid  <= rd_valid && !abort;
      s1_bank   <= s1_bank_next;
      s1_pos    <= rd_pos;
      s1_first  <= rd_pos == '0;
      s2_valid  <= s1_valid && !abort;
      s2_slot   <= s1_pos[LIFO_ADDR_W-1:0];
      s2_first  <= s1_first;
      s2_last   <= s1_pos == window - 1'b1;
      fwd_valid <= s2_valid && !abort;
      fwd_first <= s2_first;
      fwd_last  <= s2_last;
      fwd_slot  <= s2_slot;
    end
  end

  assign s1_phase = s1_pos[2:0];

  // ---------------------------------------------------------------------------
  // CONTROL LIFO
  // ---------------------------------------------------------------------------
  // Interleaved write-back addresses travel with the metrics instead of being
  // generated a second time in backward order.
  typedef struct packed {
    logic [POS_W-1:0]  addr;
    logic [BANK_W-1:0] bank;
  } wb_entry_t;

  wb_entry_t s1_entry;
  wb_entry_t s2_entry;
  wb_entry_t s3_entry;
  wb_entry_t t1_entry;

  always_ff @(posedge clk) begin
    s1_entry <= '{addr: rd_addr, bank: rd_bank};
    s2_entry <= s1_entry;
    s3_entry <= s2_entry;
  end

  nks_ram_1r1w #(
      .DEPTH(LIFO_DEPTH),
      .WIDTH($bits(wb_entry_t))
  ) u_control_lifo (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (fwd_valid),
      .waddr(fwd_slot),
      .wdata(s3_entry),
      .ren  (bwd_read),
      .raddr(bwd_slot),
      .rdata(t1_entry)
  );

  // ---------------------------------------------------------------------------
  // BACKWARD SCHEDULE
  // ---------------------------------------------------------------------------
  // Backward reads start first_sub_len + 3 cycles after the first forward read
  // issue, the earliest cycle after the write of the first sub-window's top slot.
  logic             bwd_waiting;
  logic             bwd_active;
  logic [POS_W-1:0] bwd_delay;
  logic [POS_W-1:0] bwd_pos;
  logic [SUB_W-1:0] bwd_sub;
  logic             bwd_sub_first;
  logic [POS_W-1:0] bwd_count;
  logic [POS_W-1:0] sub_top_next;
  logic             bwd_at_sub_start;

  assign lead = first_sub_len(active_size) + POS_W'(3);
  assign bwd_at_sub_start = bwd_pos[4:0] == '0;
  assign sub_top_next = (bwd_sub + 1'b1 == final_sub) ? window - 1'b1 : {bwd_sub + 1'b1, 5'b11111};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_waiting   <= 1'b0;
      bwd_active    <= 1'b0;
      bwd_delay     <= '0;
      bwd_pos       <= '0;
      bwd_sub       <= '0;
      bwd_sub_first <= 1'b0;
      bwd_count     <= '0;
    end else if (abort) begin
      bwd_waiting <= 1'b0;
      bwd_active  <= 1'b0;
    end else if (setup) begin
      bwd_waiting   <= 1'b1;
      bwd_delay     <= '0;
      bwd_sub       <= '0;
      bwd_sub_first <= 1'b1;
      bwd_count     <= '0;
      bwd_pos       <= (final_sub == '0) ? window - 1'b1 : POS_W'(SUB_LEN - 1);
    end else if (bwd_waiting) begin
      bwd_delay <= bwd_delay + 1'b1;
      if (bwd_delay == lead - 1'b1) begin
        bwd_waiting <= 1'b0;
        bwd_active  <= 1'b1;
      end
    end else if (bwd_active) begin
      bwd_count <= bwd_count + 1'b1;
      if (bwd_count == window - 1'b1) begin
        bwd_active <= 1'b0;
      end
      if (bwd_at_sub_start) begin
        bwd_sub       <= bwd_sub + 1'b1;
        bwd_pos       <= sub_top_next;
        bwd_sub_first <= 1'b1;
      end else begin
        bwd_pos       <= bwd_pos - 1'b1;
        bwd_sub_first <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BACKWARD PIPELINE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             valid;
    logic             final_pos;  // last position of the half-iteration
    logic [POS_W-1:0] pos;
    logic [SUB_W-1:0] sub;
    logic             sub_first;
    logic             sub_final;
    logic             sub_store;
  } back_t;

  back_t back[BACK_STAGES];
  back_t back_issue;

  always_comb begin
    back_issue.valid     = bwd_active && !abort;
    back_issue.final_pos = bwd_count == window - 1'b1;
    back_issue.pos       = bwd_pos;
    back_issue.sub       = bwd_sub;
    back_issue.sub_first = bwd_sub_first;
    back_issue.sub_final = bwd_sub == final_sub;
    back_issue.sub_store = bwd_at_sub_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < BACK_STAGES; i++) begin
        back[i] <= '0;
      end
    end else begin
      back[0] <= back_issue;
      for (int i = 1; i < BACK_STAGES; i++) begin
        back[i] <= back[i-1];
        if (abort) begin
          back[i].valid <= 1'b0;
        end
      end
      if (abort) begin
        back[0].valid <= 1'b0;
      end
    end
  end

  // T0
  assign bwd_read = back[0].valid;
  assign bwd_slot = back[0].pos[LIFO_ADDR_W-1:0];

  // T0: boundary metrics of the next sub-window, unused in the first pass.
  // The engines register them, so they arrive in T2.
  assign boundary_read = back[0].valid && back[0].sub_first && !back[0].sub_final && !first_pass;
  assign boundary_read_addr = {decoder, 3'(back[0].sub)};

  // T2
  assign sub_first = back[2].valid && back[2].sub_first;
  assign sub_final = back[2].sub_final;
  assign sub_store = back[2].valid && back[2].sub_store;
  assign store_window_start = back[2].sub == '0;
  assign boundary_write_addr = {decoder, 3'(back[2].sub - 1'b1)};

  // ---------------------------------------------------------------------------
  // WRITE-BACK CONTROL
  // ---------------------------------------------------------------------------
  wb_entry_t wb_entry_pipe[BACK_STAGES-1];

  always_ff @(posedge clk) begin
    wb_entry_pipe[0] <= t1_entry;
    for (int i = 1; i < BACK_STAGES - 1; i++) begin
      wb_entry_pipe[i] <= wb_entry_pipe[i-1];
    end
  end

  // The control LIFO data of T1 reaches T9 through eight registers.
  assign wb_valid = back[9].valid;
  assign wb_final = back[9].final_pos;
  assign wb_pos   = back[9].pos;
  assign wb_addr  = wb_entry_pipe[7].addr;
  assign wb_bank  = wb_entry_pipe[7].bank;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running);

  a_no_start_and_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && abort));

  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> rd_addr < window && rd_pos < window);

  a_write_back_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_addr < window);

  // The backward pass reads a slot only after the forward pass wrote it, and
  // before the forward pass writes it again.
  logic [POS_W:0] written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (setup) begin
      written <= '0;
    end else if (fwd_valid) begin
      written <= written + 1'b1;
    end
  end

  a_backward_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_read |-> {1'b0, back[0].pos} < written);

  a_backward_before_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      bwd_read |-> {1'b0, back[0].pos} + (POS_W + 1)'(LIFO_DEPTH) > written);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

endmodule
