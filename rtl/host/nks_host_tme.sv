// Registers, commands and result snapshots of the tone-map estimator.
module nks_host_tme #(
    parameter type tonemap_cfg_t    = nks_tonemap_pkg::tonemap_cfg_t,
    parameter type tonemap_cmd_t    = nks_tonemap_pkg::tonemap_cmd_t,
    parameter type tonemap_rd_req_t = nks_tonemap_pkg::tonemap_rd_req_t,
    parameter type tonemap_rd_rsp_t = nks_tonemap_pkg::tonemap_rd_rsp_t,
    parameter type tonemap_region_t = nks_tonemap_pkg::tonemap_region_t
) (
    input logic clk,
    input logic rst_n,

    // Register port, decoded by nks_host_regs
    input  logic [15:0] read_addr,
    output logic [32:0] read_probe,   // {mapped, value}
    input  logic        read_take,    // read_addr is answered in this cycle
    input  logic [15:0] write_addr,
    output logic [32:0] write_probe,
    output logic        write_error,
    input  logic        write_ok,     // write_addr is written in this cycle
    // verilator lint_off UNUSEDSIGNAL
    input  logic [31:0] write_merged, // no register uses bits 31:25
    // verilator lint_on UNUSEDSIGNAL

    // Mask or band commit taking effect
    input logic mask_swap,

    // Estimator
    output tonemap_cfg_t                                       tme_cfg,
    output logic            [nks_tonemap_pkg::NUM_REGIONS-1:0] tme_region_enable,
    output logic                                               tme_cmd_valid,
    input  logic                                               tme_cmd_ready,
    output tonemap_cmd_t                                       tme_cmd,
    input  logic                                               tme_busy,
    output tonemap_rd_req_t                                    tme_rd_req,
    input  logic                                               tme_rd_ready,
    input  tonemap_rd_rsp_t                                    tme_rd_rsp,
    input  tonemap_region_t [nks_tonemap_pkg::NUM_REGIONS-1:0] tme_region_result,

    output logic event_done,
    output logic event_full
);

  import nks_host_pkg::*;
  import nks_tonemap_pkg::*;

  localparam int SEQ_W = 8;
  localparam int RESPONSE_DELAY = 3;  // cycles from a taken read to its response

  typedef logic [15:0] addr_t;
  typedef logic [31:0] word_t;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  logic                                    enable;
  logic [  AVERAGE_W-1:0]                  average_log2;
  logic [  NUM_RATES-1:0]                  rate_enable;
  logic [NUM_REGIONS-1:0]                  region_enable;
  logic [   MARGIN_W-1:0]                  margin;
  logic [  NUM_RATES-2:0][   OFFSET_W-1:0] rate_offset;
  logic [  NUM_CODES-1:0][THRESHOLD_W-1:0] threshold;

  always_comb begin
    tme_cfg              = '0;
    tme_cfg.enable       = enable;
    tme_cfg.average_log2 = average_log2;
    tme_cfg.margin       = margin;
    tme_cfg.threshold    = threshold;
    tme_cfg.rate_offset  = rate_offset;
    tme_cfg.rate_enable  = rate_enable;
  end

  assign tme_region_enable = region_enable;

  // ---------------------------------------------------------------------------
  // COMMAND STATE
  // ---------------------------------------------------------------------------
  // A command is open from its write until busy falls at its end. The clear
  // owed to a mask commit waits for an open command and blocks new ones.
  logic                              command_open;
  logic                              command_started;  // busy seen since the command was taken
  logic                              clear_owed;
  logic [NUM_REGIONS-1:0]            running_mask;
  logic                              running_counted;  // ends with the done interrupt
  logic                              busy_q;
  logic                              command_ends;
  logic [NUM_REGIONS-1:0][SEQ_W-1:0] region_sequence;
  logic [NUM_REGIONS-1:0][SEQ_W-1:0] current_sequence;  // counts a command that ends in this cycle
  logic                              busy_any;

  assign busy_any = command_open || clear_owed || tme_busy;
  assign command_ends = busy_q && !tme_busy;

  // ---------------------------------------------------------------------------
  // ADDRESS DECODE
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic in_region(addr_t addr);
    return addr[15:7] == ADDR_TME_REGION[15:7];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // READ STATE
  // ---------------------------------------------------------------------------
  logic                                 read_pending;
  logic            [      REGION_W-1:0] read_region;
  logic            [       GROUP_W-1:0] read_group;
  logic            [         SEQ_W-1:0] read_sequence;
  logic            [RESPONSE_DELAY-1:0] read_in_flight;
  // verilator lint_off UNUSEDSIGNAL
  tonemap_rd_rsp_t                      read_result;  // its valid bit is read_pending
  // verilator lint_on UNUSEDSIGNAL
  logic            [         SEQ_W-1:0] read_result_sequence;

  // Snapshot of the region read last through its first word
  logic                                 snap_valid;
  logic            [      REGION_W-1:0] snap_region;
  tonemap_region_t                      snap;
  logic            [         SEQ_W-1:0] snap_sequence;

  // ---------------------------------------------------------------------------
  // READ VALUES
  // ---------------------------------------------------------------------------
  function automatic logic [32:0] value_of(addr_t addr);
    word_t                          value;
    logic                           mapped;
    logic            [REGION_W-1:0] region;
    // verilator lint_off UNUSEDSIGNAL
    tonemap_region_t                result;  // the first word is always live
    // verilator lint_on UNUSEDSIGNAL
    logic            [   SEQ_W-1:0] result_sequence;
    value           = '0;
    mapped          = 1'b1;
    region          = addr[4+:REGION_W];
    result          = tme_region_result[region];
    result_sequence = current_sequence[region];
    if (snap_valid && snap_region == region) begin
      result          = snap;
      result_sequence = snap_sequence;
    end
    if (in_region(addr)) begin
      unique case (addr[3:2])
        2'd0: begin
          value[7:0]   = tme_region_result[region].count;
          value[8]     = tme_region_result[region].full;
          value[9]     = tme_region_result[region].evaluated;
          value[11:10] = tme_region_result[region].rate;
          value[12]    = tme_region_result[region].band;
          value[13]    = tme_region_result[region].band_refused;
          value[23:16] = current_sequence[region];
        end
        2'd1: begin
          value[BITS_W-1:0]     = result.bits;
          value[16+:CARRIERS_W] = result.carriers;
        end
        2'd2: begin
          value[SNR_SUM_W-1:0] = result.snr_sum;
          value[31:24]         = result_sequence;
        end
        default: mapped = 1'b0;
      endcase
    end else begin
      unique case ({
        addr[15:2], 2'b00
      })
        ADDR_TME_CTRL: begin
          value[0]     = enable;
          value[6:4]   = average_log2;
          value[10:8]  = rate_enable;
          value[23:16] = region_enable;
        end
        ADDR_TME_MARGIN: begin
          value[7:0]   = margin;
          value[15:8]  = rate_offset[0];
          value[23:16] = rate_offset[1];
        end
        ADDR_TME_THRESH, ADDR_TME_THRESH + 16'd4, ADDR_TME_THRESH + 16'd8, ADDR_TME_THRESH + 16'd12: begin
          value[8:0]   = threshold[{addr[3:2]-2'd2, 1'b0}];
          value[24:16] = threshold[{addr[3:2]-2'd2, 1'b1}];
        end
        ADDR_TME_CMD: begin
          value[0]    = tme_cmd.kind;
          value[15:8] = tme_cmd.regions;
          value[31]   = busy_any;
        end
        ADDR_TME_STATUS: begin
          value[0] = busy_any;
          value[1] = read_pending;
          for (int r = 0; r < NUM_REGIONS; r++) begin
            value[8+r]  = tme_region_result[r].full;
            value[16+r] = tme_region_result[r].evaluated;
          end
        end
        ADDR_TME_READ: begin
          value[REGION_W-1:0] = read_region;
          value[16+:GROUP_W]  = read_group;
          value[31]           = read_pending;
        end
        ADDR_TME_CODES: begin
          for (int k = 0; k < LANES; k++) begin
            value[4*k+:4] = read_result.lane[k].code;
            value[16+k]   = read_result.lane[k].seen;
          end
          value[21:20] = read_result.rate;
          value[31:24] = read_result_sequence;
        end
        ADDR_TME_SNR0: begin
          value[SNR_W-1:0] = read_result.lane[0].snr;
          value[16+:SNR_W] = read_result.lane[1].snr;
        end
        ADDR_TME_SNR1: begin
          value[SNR_W-1:0] = read_result.lane[2].snr;
          value[16+:SNR_W] = read_result.lane[3].snr;
        end
        default: mapped = 1'b0;
      endcase
    end
    return {mapped, value};
  endfunction

  always_comb read_probe = value_of(read_addr);
  always_comb write_probe = value_of(write_addr);

  // ---------------------------------------------------------------------------
  // WRITE DECISION
  // ---------------------------------------------------------------------------
  // Settings and commands are refused while a command is open, so every
  // evaluation runs on one set of settings. A read is refused while the last
  // one has not answered.
  addr_t write_word;

  assign write_word = {write_addr[15:2], 2'b00};

  always_comb begin
    unique case (write_word)
      ADDR_TME_CTRL, ADDR_TME_MARGIN, ADDR_TME_CMD, ADDR_TME_THRESH, ADDR_TME_THRESH + 16'd4,
      ADDR_TME_THRESH + 16'd8, ADDR_TME_THRESH + 16'd12:
      write_error = busy_any;
      ADDR_TME_READ: write_error = read_pending;
      default: write_error = 1'b1;  // read-only or unmapped
    endcase
  end

  // ---------------------------------------------------------------------------
  // SETTINGS WRITES
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable        <= 1'b0;
      average_log2  <= RESET_TME_AVERAGE_LOG2;
      rate_enable   <= RESET_TME_RATE_ENABLE;
      region_enable <= '1;
      margin        <= RESET_TME_MARGIN;
      rate_offset   <= {RESET_TME_OFFSET_8_9, RESET_TME_OFFSET_16_21};
      for (int i = 0; i < NUM_CODES; i++) begin
        threshold[i] <= RESET_TME_THRESHOLD[i];
      end
    end else if (write_ok) begin
      unique case (write_word)
        ADDR_TME_CTRL: begin
          enable        <= write_merged[0];
          average_log2  <= write_merged[6:4];
          rate_enable   <= write_merged[10:8];
          region_enable <= write_merged[23:16];
        end
        ADDR_TME_MARGIN: begin
          margin         <= write_merged[7:0];
          rate_offset[0] <= write_merged[15:8];
          rate_offset[1] <= write_merged[23:16];
        end
        ADDR_TME_THRESH, ADDR_TME_THRESH + 16'd4, ADDR_TME_THRESH + 16'd8, ADDR_TME_THRESH + 16'd12: begin
          threshold[{write_addr[3:2]-2'd2, 1'b0}] <= write_merged[8:0];
          threshold[{write_addr[3:2]-2'd2, 1'b1}] <= write_merged[24:16];
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // COMMANDS
  // ---------------------------------------------------------------------------
  logic host_command;
  logic owed_command;

  assign host_command = write_ok && write_word == ADDR_TME_CMD;
  assign owed_command = clear_owed && !command_open && !tme_busy && !host_command;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tme_cmd_valid   <= 1'b0;
      tme_cmd         <= '0;
      command_open    <= 1'b0;
      command_started <= 1'b0;
      clear_owed      <= 1'b0;
      running_mask    <= '1;  // the clear that follows reset
      running_counted <= 1'b0;
      busy_q          <= 1'b0;
    end else begin
      busy_q <= tme_busy;
      if (mask_swap) begin
        clear_owed <= 1'b1;
      end else if (owed_command) begin
        clear_owed <= 1'b0;
      end
      if (host_command) begin
        tme_cmd_valid   <= 1'b1;
        tme_cmd.kind    <= cmd_kind_e'(write_merged[0]);
        tme_cmd.regions <= write_merged[15:8];
        command_open    <= 1'b1;
      end else if (owed_command) begin
        tme_cmd_valid   <= 1'b1;
        tme_cmd.kind    <= CMD_CLEAR;
        tme_cmd.regions <= '1;
        command_open    <= 1'b1;
      end else if (tme_cmd_valid && tme_cmd_ready) begin
        tme_cmd_valid   <= 1'b0;
        running_mask    <= tme_cmd.regions;
        running_counted <= 1'b1;
      end else if (command_open && command_started && command_ends) begin
        command_open <= 1'b0;
      end
      if (tme_cmd_valid && tme_cmd_ready) begin
        command_started <= 1'b0;
      end else if (tme_busy) begin
        command_started <= 1'b1;
      end
    end
  end

  // A region's sequence number is odd while a command on it runs, so it moves
  // on when the command is taken and again when it ends. Reset leaves it at 1
  // for the clear that follows reset. Results are final in the cycle in which
  // busy falls, so a read taken in that cycle already gets the even number.
  logic command_taken;

  assign command_taken = tme_cmd_valid && tme_cmd_ready;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      current_sequence[r] = region_sequence[r] + SEQ_W'(command_ends && running_mask[r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_sequence <= {NUM_REGIONS{SEQ_W'(1)}};
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if ((command_taken && tme_cmd.regions[r]) || (command_ends && running_mask[r])) begin
          region_sequence[r] <= region_sequence[r] + 1'b1;
        end
      end
    end
  end

  assign event_done = command_ends && running_counted;

  logic [NUM_REGIONS-1:0] full_q;
  logic [NUM_REGIONS-1:0] full_now;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      full_now[r] = tme_region_result[r].full;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else begin
      full_q <= full_now;
    end
  end

  assign event_full = |(full_now & ~full_q & region_enable);

  // ---------------------------------------------------------------------------
  // CARRIER READS
  // ---------------------------------------------------------------------------
  logic read_write;
  logic read_taken;

  assign read_write = write_ok && write_word == ADDR_TME_READ;
  assign read_taken = tme_rd_req.valid && tme_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending         <= 1'b0;
      read_region          <= '0;
      read_group           <= '0;
      read_sequence        <= '0;
      read_in_flight       <= '0;
      read_result          <= '0;
      read_result_sequence <= '0;
      tme_rd_req           <= '0;
    end else begin
      read_in_flight <= {read_in_flight[RESPONSE_DELAY-2:0], read_taken};
      if (read_write) begin
        read_pending      <= 1'b1;
        read_region       <= write_merged[REGION_W-1:0];
        read_group        <= write_merged[16+:GROUP_W];
        tme_rd_req.valid  <= 1'b1;
        tme_rd_req.region <= write_merged[REGION_W-1:0];
        tme_rd_req.group  <= write_merged[16+:GROUP_W];
      end else if (read_taken) begin
        tme_rd_req.valid <= 1'b0;
        read_sequence    <= current_sequence[tme_rd_req.region];
      end
      if (tme_rd_rsp.valid) begin
        read_pending         <= 1'b0;
        read_result          <= tme_rd_rsp;
        read_result_sequence <= read_sequence;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REGION SNAPSHOT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid    <= 1'b0;
      snap_region   <= '0;
      snap          <= '0;
      snap_sequence <= '0;
    end else if (read_take && in_region(read_addr) && read_addr[3:2] == 2'd0) begin
      snap_valid    <= 1'b1;
      snap_region   <= read_addr[4+:REGION_W];
      snap          <= tme_region_result[read_addr[4+:REGION_W]];
      snap_sequence <= current_sequence[read_addr[4+:REGION_W]];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tme_cmd_valid && !tme_cmd_ready |=> tme_cmd_valid && $stable(
      tme_cmd
  ));

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tme_rd_req.valid && !tme_rd_ready |=> tme_rd_req.valid && $stable(
      tme_rd_req
  ));

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      tme_rd_rsp.valid |-> read_in_flight[RESPONSE_DELAY-1]);

  a_response_comes :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_in_flight[RESPONSE_DELAY-1] |-> tme_rd_rsp.valid);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_write |-> !read_pending);

  a_take_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) command_taken |-> !command_ends);

  a_read_even :
  assert property (@(posedge clk) disable iff (!rst_n) read_taken |-> !current_sequence[tme_rd_req.region][0]);

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) host_command |-> !command_open && !tme_busy);

endmodule
