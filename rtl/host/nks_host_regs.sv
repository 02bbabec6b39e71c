// AXI4-Lite register file of the host interface.
module nks_host_regs #(
    parameter type axil_req_t   = nks_pkg::axil_req_t,
    parameter type axil_rsp_t   = nks_pkg::axil_rsp_t,
    parameter type host_cfg_t   = nks_pkg::host_cfg_t,
    parameter type cae_status_t = nks_pkg::cae_status_t,
    parameter type tm_table_t   = nks_pkg::tm_table_t
) (
    input logic clk,
    input logic rst_n,

    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,

    output host_cfg_t                           cfg,
    output logic                                lfsr_load,
    output logic                                abort_valid,
    output logic      [nks_pkg::FRAME_ID_W-1:0] abort_tag,

    input cae_status_t cae_status,
    input logic        tx_in_flight,
    input logic        rx_in_flight,
    input logic        preamble_ready,

    // Back-off state of every priority, and the demapper's orphan count
    input logic [     nks_pkg::NUM_PRIORITIES-1:0][1:0] backoff_bpc,
    input logic [     nks_pkg::NUM_PRIORITIES-1:0][3:0] backoff_deferral,
    input logic [     nks_pkg::NUM_PRIORITIES-1:0][7:0] backoff_count,
    input logic [     nks_pkg::NUM_PRIORITIES-1:0]      backoff_held,
    input logic [nks_host_pkg::ORPHAN_COUNT_W-1:0]      orphan_count,

    // Tone-map estimator registers
    output logic [15:0] tme_read_addr,
    input  logic [32:0] tme_read_probe,
    output logic        tme_read_take,
    output logic [15:0] tme_write_addr,
    input  logic [32:0] tme_write_probe,
    input  logic        tme_write_error,
    output logic        tme_write_ok,
    output logic [31:0] tme_write_merged,

    // Interrupt causes and counted events
    input  logic [nks_host_pkg::NUM_IRQ-1:0] irq_events,
    input  logic                             count_missed,
    input  logic                             count_dropped,
    input  logic                             count_fc_failed,
    input  logic [                      1:0] count_len_errors,
    output logic                             irq,

    // Tone-map memory
    output logic                                                            stage_valid,
    output logic                                                            stage_write,
    output logic                       [  nks_host_pkg::TM_ADDR_W-1:0]      stage_addr,
    output logic                       [  nks_host_pkg::TM_WORD_W-1:0]      stage_wdata,
    output logic                       [                          3:0]      stage_strb,
    input  logic                                                            stage_done,
    input  logic                       [  nks_host_pkg::TM_WORD_W-1:0]      stage_rdata,
    output logic                                                            mask_write,
    output logic                       [nks_host_pkg::MASK_ADDR_W-1:0]      mask_addr,
    output logic                       [                         31:0]      mask_wdata,
    output logic                       [                          3:0]      mask_strb,
    input  logic                       [      nks_pkg::NUM_BINS/8-1:0][7:0] mask_staged,
    output nks_pkg::band_e                                                  band_staged,
    output logic                       [                          1:0]      stage_rate,
    output logic                       [            nks_pkg::GI_W-1:0]      stage_gi,
    output logic                                                            commit_valid,
    output logic                       [           nks_pkg::MAP_W-1:0]      commit_map,
    output nks_host_pkg::commit_kind_e                                      commit_kind,
    input  logic                                                            commit_pending,
    input  logic                                                            last_refused,
    input  tm_table_t                                                       tm_table,
    input  nks_host_pkg::totals_t      [        nks_pkg::NUM_MAPS-1:0]      map_totals,
    input  logic                       [        nks_pkg::NUM_MAPS-1:0]      map_committed
);

  import nks_pkg::*;
  import nks_host_pkg::*;

  localparam int COUNT_W = 32;

  typedef logic [15:0] addr_t;
  typedef logic [31:0] word_t;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  logic           [                   2:0]                     ctrl;
  logic           [           NUM_IRQ-1:0]                     irq_status;
  logic           [           NUM_IRQ-1:0]                     irq_enable;
  logic           [                   7:0]                     station;
  logic           [            ITER_W-1:0]                     iter_limit;
  logic                                                        early_stop;
  logic           [              GI_W-1:0]                     robo_gi;
  logic           [                  19:0]                     rifs;
  logic           [                  19:0]                     cifs;
  logic           [                  23:0]                     eifs;
  logic           [                  19:0]                     bifs;
  logic           [                  19:0]                     resp_wait;
  logic           [                  15:0]                     lfsr_seed;
  logic           [                  23:0]                     line_cfg;
  backoff_entry_t [    NUM_PRIORITIES-1:0][NUM_BPC_LEVELS-1:0] backoff;
  access_region_t [NUM_ACCESS_REGIONS-1:0]                     access_region;
  tm_region_t     [    NUM_TM_REGIONS-1:0]                     tm_region;
  logic           [             MAP_W-1:0]                     request_map;
  commit_kind_e                                                request_kind;
  logic           [           COUNT_W-1:0]                     missed_count;
  logic           [           COUNT_W-1:0]                     dropped_count;
  logic           [           COUNT_W-1:0]                     fc_fail_count;
  logic           [           COUNT_W-1:0]                     len_err_count;

  // ---------------------------------------------------------------------------
  // ADDRESS DECODE
  // ---------------------------------------------------------------------------
  // Each range test looks at the upper address bits only.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic in_tm_stage(addr_t addr);
    return addr[15:10] == ADDR_TM_STAGE[15:10];
  endfunction

  function automatic logic in_mask_stage(addr_t addr);
    return addr[15:8] == ADDR_MASK_STAGE[15:8];
  endfunction

  function automatic logic in_backoff(addr_t addr);
    return addr[15:6] == ADDR_BACKOFF[15:6];
  endfunction

  function automatic logic in_backoff_state(addr_t addr);
    return addr[15:4] == ADDR_BACKOFF_STATE[15:4];
  endfunction

  function automatic logic in_access_region(addr_t addr);
    return addr[15:6] == ADDR_ACCESS_REGION[15:6];
  endfunction

  function automatic logic in_tm_region(addr_t addr);
    return addr[15:5] == ADDR_TM_REGION[15:5];
  endfunction

  function automatic logic in_map_info(addr_t addr);
    return addr[15:7] == ADDR_MAP_INFO[15:7];
  endfunction

  function automatic logic in_tme(addr_t addr);
    return addr[15:8] == ADDR_TME_CTRL[15:8];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // READ VALUES
  // ---------------------------------------------------------------------------
  logic reserved_any;

  always_comb begin
    reserved_any = 1'b0;
    for (int n = 0; n < NUM_MAPS; n++) begin
      reserved_any = reserved_any || map_totals[n].reserved;
    end
  end

  // Value and presence of a readable register other than TM_STAGE
  function automatic logic [32:0] read_value(addr_t addr);
    word_t value;
    logic  mapped;
    value  = '0;
    mapped = 1'b1;
    if (in_mask_stage(addr)) begin
      value = {
        mask_staged[{addr[7:2], 2'd3}],
        mask_staged[{addr[7:2], 2'd2}],
        mask_staged[{addr[7:2], 2'd1}],
        mask_staged[{addr[7:2], 2'd0}]
      };
    end else if (in_backoff(addr)) begin
      value[11:0] = backoff[addr[5:4]][addr[3:2]];
    end else if (in_backoff_state(addr)) begin
      value[1:0]  = backoff_bpc[addr[3:2]];
      value[7:4]  = backoff_deferral[addr[3:2]];
      value[15:8] = backoff_count[addr[3:2]];
      value[16]   = backoff_held[addr[3:2]];
    end else if (in_access_region(addr)) begin
      value[31]    = access_region[addr[5:2]].valid;
      value[23:16] = access_region[addr[5:2]].link;
      value[13:12] = access_region[addr[5:2]].kind;
      value[11:0]  = access_region[addr[5:2]].start;
    end else if (in_tm_region(addr)) begin
      value[31]    = tm_region[addr[4:2]].valid;
      value[19:16] = tm_region[addr[4:2]].map;
      value[11:0]  = tm_region[addr[4:2]].start;
    end else if (in_map_info(addr)) begin
      if (!addr[2]) begin
        value[14:0]  = map_totals[addr[6:3]].bits_per_sym;
        value[15]    = map_totals[addr[6:3]].reserved;
        value[26:16] = map_totals[addr[6:3]].loaded;
      end else begin
        value[1:0]   = tm_table.maps[addr[6:3]].rate;
        value[28:16] = tm_table.maps[addr[6:3]].gi;
        value[31]    = map_committed[addr[6:3]];
      end
    end else begin
      unique case ({
        addr[15:2], 2'b00
      })
        ADDR_ID:               value = BLOCK_ID;
        ADDR_CTRL:             value[2:0] = ctrl;
        ADDR_STATUS: begin
          value[0]    = cae_status.line_locked;
          value[1]    = cae_status.line_free_running;
          value[2]    = tx_in_flight;
          value[3]    = rx_in_flight;
          value[4]    = commit_pending;
          value[5]    = reserved_any;
          value[6]    = preamble_ready;
          value[13:8] = cae_status.tx_queued;
        end
        ADDR_IRQ_STATUS:       value[NUM_IRQ-1:0] = irq_status;
        ADDR_IRQ_ENABLE:       value[NUM_IRQ-1:0] = irq_enable;
        ADDR_STATION:          value[7:0] = station;
        ADDR_RX_CFG: begin
          value[ITER_W-1:0]        = iter_limit;
          value[RX_CFG_EARLY_STOP] = early_stop;
        end
        ADDR_ROBO_GI:          value[GI_W-1:0] = robo_gi;
        ADDR_TX_ABORT:         value = '0;
        ADDR_TX_QUEUE: begin
          value[5:0]  = cae_status.tx_queued;
          value[15:8] = cae_status.head_tag;
        end
        ADDR_MISSED_COUNT:     value = missed_count;
        ADDR_DROPPED_COUNT:    value = dropped_count;
        ADDR_FC_FAIL_COUNT:    value = fc_fail_count;
        ADDR_PB_LEN_ERR_COUNT: value = len_err_count;
        ADDR_ORPHAN_COUNT:     value[ORPHAN_COUNT_W-1:0] = orphan_count;
        ADDR_VERSION:          value = RELEASE_VERSION;
        ADDR_RIFS:             value[19:0] = rifs;
        ADDR_CIFS:             value[19:0] = cifs;
        ADDR_EIFS:             value[23:0] = eifs;
        ADDR_BIFS:             value[19:0] = bifs;
        ADDR_RESP_WAIT:        value[19:0] = resp_wait;
        ADDR_LFSR_SEED:        value[15:0] = lfsr_seed;
        ADDR_LINE_CFG:         value[23:0] = line_cfg;
        ADDR_LINE_PERIOD:      value[23:0] = cae_status.line_period;
        ADDR_TM_COMMIT: begin
          value[MAP_W-1:0] = request_map;
          value[8]         = request_kind;
          value[30]        = last_refused;
          value[31]        = commit_pending;
        end
        ADDR_TM_STAGE_CFG: begin
          value[1:0]   = stage_rate;
          value[28:16] = stage_gi;
        end
        ADDR_BAND_STAGE:       value[0] = band_staged;
        ADDR_MASK_INFO: begin
          value[10:0] = tm_table.used_carriers;
          value[16]   = tm_table.band;
        end
        default:               mapped = 1'b0;
      endcase
    end
    return {mapped, value};
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-LITE CHANNELS
  // ---------------------------------------------------------------------------
  // One write and one read are held at a time. A channel is taken whenever its
  // holding register is empty, so AW and W can arrive in any order.
  logic aw_held;
  addr_t aw_addr;
  logic w_held;
  word_t w_data;
  logic [3:0] w_strb;
  logic b_valid;
  logic [1:0] b_resp;
  logic ar_held;
  addr_t ar_addr;
  logic r_valid;
  word_t r_data;
  logic [1:0] r_resp;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;

  assign s_axil_rsp.awready = rst_n && !aw_held;
  assign s_axil_rsp.wready = rst_n && !w_held;
  assign s_axil_rsp.arready = rst_n && !ar_held;
  assign s_axil_rsp.bvalid = b_valid;
  assign s_axil_rsp.bresp = b_resp;
  assign s_axil_rsp.rvalid = r_valid;
  assign s_axil_rsp.rdata = r_data;
  assign s_axil_rsp.rresp = r_resp;

  assign aw_fire = s_axil_req.awvalid && s_axil_rsp.awready;
  assign w_fire = s_axil_req.wvalid && s_axil_rsp.wready;
  assign ar_fire = s_axil_req.arvalid && s_axil_rsp.arready;
  assign b_fire = b_valid && s_axil_req.bready;
  assign r_fire = r_valid && s_axil_req.rready;

  // ---------------------------------------------------------------------------
  // STAGING SLOT ACCESS
  // ---------------------------------------------------------------------------
  // A read waiting with a write goes first, so it returns the word before the write.
  logic write_waiting;
  logic read_waiting;
  logic stage_read_want;
  logic stage_write_want;
  logic stage_is_read;
  logic stage_read_done;
  logic stage_write_done;

  assign write_waiting    = aw_held && w_held && !b_valid;
  assign read_waiting     = ar_held && !r_valid;
  assign stage_read_want  = read_waiting && in_tm_stage(ar_addr);
  assign stage_write_want = write_waiting && in_tm_stage(aw_addr) && !commit_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid   <= 1'b0;
      stage_is_read <= 1'b0;
    end else if (stage_valid) begin
      if (stage_done) begin
        stage_valid <= 1'b0;
      end
    end else if (stage_read_want) begin
      stage_valid   <= 1'b1;
      stage_is_read <= 1'b1;
    end else if (stage_write_want) begin
      stage_valid   <= 1'b1;
      stage_is_read <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!stage_valid) begin
      stage_addr  <= stage_read_want ? ar_addr[TM_ADDR_W+1:2] : aw_addr[TM_ADDR_W+1:2];
      stage_wdata <= w_data;
      stage_strb  <= w_strb;
    end
  end

  assign stage_write      = !stage_is_read;
  assign stage_read_done  = stage_valid && stage_done && stage_is_read;
  assign stage_write_done = stage_valid && stage_done && !stage_is_read;

  // ---------------------------------------------------------------------------
  // WRITE DECISION
  // ---------------------------------------------------------------------------
  word_t              wmask;
  logic               write_now;  // register write performed this cycle
  logic               write_error;
  logic  [ITER_W-1:0] new_iter_limit;
  logic  [  GI_W-1:0] new_robo_gi;
  logic               staging_target;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      wmask[8*k+:8] = {8{w_strb[k]}};
    end
  end

  assign new_iter_limit = (iter_limit & ~wmask[ITER_W-1:0]) | (w_data[ITER_W-1:0] & wmask[ITER_W-1:0]);
  assign new_robo_gi = (robo_gi & ~wmask[GI_W-1:0]) | (w_data[GI_W-1:0] & wmask[GI_W-1:0]);

  assign staging_target = in_tm_stage(
      aw_addr
  ) || in_mask_stage(
      aw_addr
  ) || {aw_addr[15:2], 2'b00} == ADDR_TM_STAGE_CFG || {aw_addr[15:2], 2'b00} == ADDR_BAND_STAGE ||
      {aw_addr[15:2], 2'b00} == ADDR_TM_COMMIT;

  // Writes that are refused: read-only, unmapped, out-of-range values, and the
  // staging registers while a commit is pending
  always_comb begin
    if (staging_target) begin
      write_error = commit_pending;
    end else if (in_tme(aw_addr)) begin
      write_error = tme_write_error;
    end else if (in_backoff(aw_addr) || in_access_region(aw_addr) || in_tm_region(aw_addr)) begin
      write_error = 1'b0;
    end else begin
      unique case ({
        aw_addr[15:2], 2'b00
      })
        ADDR_RX_CFG: write_error = new_iter_limit == '0 || new_iter_limit > ITER_W'(16);
        ADDR_ROBO_GI: write_error = new_robo_gi < GI_W'(MIN_GI) || new_robo_gi > GI_W'(MAX_GI);
        ADDR_CTRL, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_STATION, ADDR_TX_ABORT,
        ADDR_RIFS, ADDR_CIFS, ADDR_EIFS, ADDR_BIFS, ADDR_RESP_WAIT, ADDR_LFSR_SEED,
        ADDR_LINE_CFG:
        write_error = 1'b0;
        default: write_error = 1'b1;  // read-only or unmapped
      endcase
    end
  end

  // A TM_STAGE write that is allowed completes when its slot access does
  assign write_now = write_waiting && !(in_tm_stage(aw_addr) && !commit_pending);

  logic write_ok;
  logic write_complete;

  assign write_ok       = write_now && !write_error;
  assign write_complete = write_now || stage_write_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      b_valid <= 1'b0;
      b_resp  <= AXI_OKAY;
    end else begin
      if (aw_fire) begin
        aw_held <= 1'b1;
      end else if (write_complete) begin
        aw_held <= 1'b0;
      end
      if (w_fire) begin
        w_held <= 1'b1;
      end else if (write_complete) begin
        w_held <= 1'b0;
      end
      if (write_complete) begin
        b_valid <= 1'b1;
        b_resp  <= write_now && write_error ? AXI_SLVERR : AXI_OKAY;
      end else if (b_fire) begin
        b_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr <= s_axil_req.awaddr;
    end
    if (w_fire) begin
      w_data <= s_axil_req.wdata;
      w_strb <= s_axil_req.wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  logic [32:0] read_probe;
  logic        read_now;

  always_comb read_probe = in_tme(ar_addr) ? tme_read_probe : read_value(ar_addr);
  assign read_now = read_waiting && !in_tm_stage(ar_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      r_valid <= 1'b0;
      r_resp  <= AXI_OKAY;
      r_data  <= '0;
    end else begin
      if (ar_fire) begin
        ar_held <= 1'b1;
      end else if (read_now || stage_read_done) begin
        ar_held <= 1'b0;
      end
      if (read_now) begin
        r_valid <= 1'b1;
        r_data  <= read_probe[31:0];
        r_resp  <= read_probe[32] ? AXI_OKAY : AXI_SLVERR;
      end else if (stage_read_done) begin
        r_valid <= 1'b1;
        r_data  <= stage_rdata;
        r_resp  <= AXI_OKAY;
      end else if (r_fire) begin
        r_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ar_addr <= s_axil_req.araddr;
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTER WRITES
  // ---------------------------------------------------------------------------
  // Each writable register takes its fields from its read value merged with
  // the enabled bytes of the write.
  addr_t        write_word;
  word_t        write_old;
  // verilator lint_off UNUSEDSIGNAL
  logic  [32:0] write_probe;  // every write address is decoded again for the error
  word_t        merged;  // bits 30:29 belong to no register
  // verilator lint_on UNUSEDSIGNAL

  assign write_word = {aw_addr[15:2], 2'b00};
  always_comb write_probe = in_tme(aw_addr) ? tme_write_probe : read_value(aw_addr);
  assign write_old = write_probe[31:0];
  assign merged    = (write_old & ~wmask) | (w_data & wmask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl       <= '0;
      irq_enable <= '0;
      station    <= '0;
      iter_limit <= RESET_ITER_LIMIT;
      early_stop <= RESET_EARLY_STOP;
      robo_gi    <= RESET_ROBO_GI;
      rifs       <= RESET_RIFS;
      cifs       <= RESET_CIFS;
      eifs       <= RESET_EIFS;
      bifs       <= RESET_BIFS;
      resp_wait  <= RESET_RESP_WAIT;
      lfsr_seed  <= RESET_LFSR_SEED;
      line_cfg   <= RESET_LINE_CFG;
      for (int p = 0; p < NUM_PRIORITIES; p++) begin
        for (int b = 0; b < NUM_BPC_LEVELS; b++) begin
          backoff[p][b] <= backoff_default(p, b);
        end
      end
      access_region <= '0;
      tm_region     <= '0;
      request_map   <= '0;
      request_kind  <= COMMIT_MAP;
      stage_rate    <= '0;
      stage_gi      <= '0;
      band_staged   <= BAND_30M;
    end else if (write_ok) begin
      if (in_backoff(aw_addr)) begin
        backoff[aw_addr[5:4]][aw_addr[3:2]] <= merged[11:0];
      end else if (in_access_region(aw_addr)) begin
        access_region[aw_addr[5:2]].valid <= merged[31];
        access_region[aw_addr[5:2]].link  <= merged[23:16];
        access_region[aw_addr[5:2]].kind  <= merged[13:12];
        access_region[aw_addr[5:2]].start <= merged[11:0];
      end else if (in_tm_region(aw_addr)) begin
        tm_region[aw_addr[4:2]].valid <= merged[31];
        tm_region[aw_addr[4:2]].map   <= merged[19:16];
        tm_region[aw_addr[4:2]].start <= merged[11:0];
      end else begin
        unique case (write_word)
          ADDR_CTRL:       ctrl <= merged[2:0];
          ADDR_IRQ_ENABLE: irq_enable <= merged[NUM_IRQ-1:0];
          ADDR_STATION:    station <= merged[7:0];
          ADDR_RX_CFG: begin
            iter_limit <= new_iter_limit;
            early_stop <= merged[RX_CFG_EARLY_STOP];
          end
          ADDR_ROBO_GI:    robo_gi <= new_robo_gi;
          ADDR_RIFS:       rifs <= merged[19:0];
          ADDR_CIFS:       cifs <= merged[19:0];
          ADDR_EIFS:       eifs <= merged[23:0];
          ADDR_BIFS:       bifs <= merged[19:0];
          ADDR_RESP_WAIT:  resp_wait <= merged[19:0];
          ADDR_LFSR_SEED:  lfsr_seed <= merged[15:0] == '0 ? RESET_LFSR_SEED : merged[15:0];
          ADDR_LINE_CFG:   line_cfg <= merged[23:0];
          ADDR_TM_COMMIT: begin
            request_map  <= merged[MAP_W-1:0];
            request_kind <= commit_kind_e'(merged[8]);
          end
          ADDR_TM_STAGE_CFG: begin
            stage_rate <= merged[1:0];
            stage_gi   <= merged[28:16];
          end
          ADDR_BAND_STAGE: band_staged <= band_e'(merged[0]);
          default:         ;
        endcase
      end
    end
  end

  // Pulses of a write, registered so that no input reaches them within the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_load   <= 1'b0;
      abort_valid <= 1'b0;
      abort_tag   <= '0;
    end else begin
      lfsr_load   <= write_ok && write_word == ADDR_LFSR_SEED;
      abort_valid <= write_ok && write_word == ADDR_TX_ABORT && w_strb[0];
      abort_tag   <= w_data[FRAME_ID_W-1:0];
    end
  end

  assign commit_valid     = write_ok && write_word == ADDR_TM_COMMIT && w_strb != '0;
  assign commit_map       = merged[MAP_W-1:0];
  assign commit_kind      = commit_kind_e'(merged[8]);
  assign mask_write       = write_ok && in_mask_stage(aw_addr);
  assign mask_addr        = aw_addr[MASK_ADDR_W+1:2];
  assign mask_wdata       = w_data;
  assign mask_strb        = w_strb;

  assign tme_read_addr    = ar_addr;
  assign tme_read_take    = read_now && in_tme(ar_addr);
  assign tme_write_addr   = aw_addr;
  assign tme_write_ok     = write_ok && in_tme(aw_addr);
  assign tme_write_merged = merged;

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  // An event in the cycle of a clearing write wins.
  logic [NUM_IRQ-1:0] irq_clear;

  assign irq_clear = write_ok && write_word == ADDR_IRQ_STATUS ?
      w_data[NUM_IRQ-1:0] & wmask[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_events;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  function automatic logic [COUNT_W-1:0] saturate_add(logic [COUNT_W-1:0] count, logic [1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(step);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_count  <= '0;
      dropped_count <= '0;
      fc_fail_count <= '0;
      len_err_count <= '0;
    end else begin
      missed_count  <= saturate_add(missed_count, {1'b0, count_missed});
      dropped_count <= saturate_add(dropped_count, {1'b0, count_dropped});
      fc_fail_count <= saturate_add(fc_fail_count, {1'b0, count_fc_failed});
      len_err_count <= saturate_add(len_err_count, count_len_errors);
    end
  end

  // ---------------------------------------------------------------------------
  // CONFIGURATION OUT
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg               = '0;
    cfg.tx_enable     = ctrl[0];
    cfg.rx_enable     = ctrl[1];
    cfg.sack_enable   = ctrl[2];
    cfg.station       = station;
    cfg.iter_limit    = iter_limit;
    cfg.rx_early_stop = early_stop;
    cfg.robo_gi       = robo_gi;
    cfg.rifs          = rifs;
    cfg.cifs          = cifs;
    cfg.eifs          = eifs;
    cfg.bifs          = bifs;
    cfg.resp_wait     = resp_wait;
    cfg.lfsr_seed     = lfsr_seed;
    cfg.line_cfg      = line_cfg;
    cfg.backoff       = backoff;
    cfg.access_region = access_region;
    cfg.tm_region     = tm_region;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && !s_axil_req.bready |=> b_valid && $stable(
      b_resp
  ));

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && !s_axil_req.rready |=> r_valid && $stable(
      r_data
  ) && $stable(
      r_resp
  ));

  a_write_after_both :
  assert property (@(posedge clk) disable iff (!rst_n) write_complete |-> aw_held && w_held);

  a_stage_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) stage_done |-> stage_valid);

  a_iter_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      iter_limit >= ITER_W'(1) && iter_limit <= ITER_W'(16));

  a_robo_gi_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      robo_gi >= GI_W'(MIN_GI) && robo_gi <= GI_W'(MAX_GI));

  a_seed_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_seed != '0);

endmodule
