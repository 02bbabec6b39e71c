// Tone-map slots, notch mask and band, commits, and the datapath's read ports.
module nks_host_maps #(
    parameter type tm_read_req_t   = nks_pkg::tm_read_req_t,
    parameter type tm_read_rsp_t   = nks_pkg::tm_read_rsp_t,
    parameter type nm_read_req_t   = nks_pkg::nm_read_req_t,
    parameter type nm_read_rsp_t   = nks_pkg::nm_read_rsp_t,
    parameter type map_query_req_t = nks_pkg::map_query_req_t,
    parameter type map_query_rsp_t = nks_pkg::map_query_rsp_t,
    parameter type tm_table_t      = nks_pkg::tm_table_t
) (
    input logic clk,
    input logic rst_n,

    // Staging slot access, held until done
    input  logic                               stage_valid,
    input  logic                               stage_write,
    input  logic [nks_host_pkg::TM_ADDR_W-1:0] stage_addr,
    input  logic [nks_host_pkg::TM_WORD_W-1:0] stage_wdata,
    input  logic [                        3:0] stage_strb,
    output logic                               stage_done,
    output logic [nks_host_pkg::TM_WORD_W-1:0] stage_rdata,

    // Staged mask and band, map settings
    input  logic                                                mask_write,
    input  logic           [nks_host_pkg::MASK_ADDR_W-1:0]      mask_addr,
    input  logic           [                         31:0]      mask_wdata,
    input  logic           [                          3:0]      mask_strb,
    output logic           [      nks_pkg::NUM_BINS/8-1:0][7:0] mask_staged,
    input  nks_pkg::band_e                                      band_staged,
    input  logic           [                          1:0]      stage_rate,
    input  logic           [            nks_pkg::GI_W-1:0]      stage_gi,

    // Commits
    input  logic                                            commit_valid,
    input  logic                       [nks_pkg::MAP_W-1:0] commit_map,
    input  nks_host_pkg::commit_kind_e                      commit_kind,
    output logic                                            commit_pending,
    output logic                                            commit_done,
    output logic                                            commit_refused,
    output logic                                            last_refused,
    input  logic                                            tx_in_flight,
    input  logic                                            rx_in_flight,

    // Preamble period of the staged mask
    output logic                              period_build,
    input  logic                              period_built,
    input  logic                              shaper_idle,
    output logic                              mask_swap,
    output logic [nks_pkg::SYNCP_LEVEL_W-1:0] syncp_level,

    // Committed state
    output tm_table_t                                     tm_table,
    output nks_host_pkg::totals_t [nks_pkg::NUM_MAPS-1:0] map_totals,
    output logic                  [nks_pkg::NUM_MAPS-1:0] map_committed,

    // Datapath reads
    input  tm_read_req_t   tx_tm_req,
    output tm_read_rsp_t   tx_tm_rsp,
    input  tm_read_req_t   rx_tm_req,
    output tm_read_rsp_t   rx_tm_rsp,
    input  nm_read_req_t   tx_nm_req,
    output nm_read_rsp_t   tx_nm_rsp,
    input  nm_read_req_t   rx_nm_req,
    output nm_read_rsp_t   rx_nm_rsp,
    input  map_query_req_t map_query_req,
    output map_query_rsp_t map_query_rsp
);

  import nks_pkg::*;
  import nks_host_pkg::*;

  localparam int NUM_GROUPS = NUM_BINS / 8;
  localparam int SLOT_W = MAP_SLOT_W;
  localparam logic [TM_ADDR_W-1:0] LAST_WORD = TM_ADDR_W'(TM_WORDS - 1);

  // ---------------------------------------------------------------------------
  // RESET CLEAR
  // ---------------------------------------------------------------------------
  // Every slot is written with zeros after reset, all slots at once, so the
  // maps read as unloaded. Datapath reads in these cycles answer zero.
  logic                 clearing;
  logic [TM_ADDR_W-1:0] clear_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing   <= 1'b1;
      clear_addr <= '0;
    end else if (clearing) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_addr == LAST_WORD) begin
        clearing <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REMAP TABLE AND COMMITTED STATE
  // ---------------------------------------------------------------------------
  logic  [       NUM_MAPS-1:0][   SLOT_W-1:0] slot_of_map;
  logic  [         SLOT_W-1:0]                staging_slot;
  logic  [       NUM_MAPS-1:0][          1:0] map_rate;
  logic  [       NUM_MAPS-1:0][     GI_W-1:0] map_gi;
  logic  [     NUM_GROUPS-1:0][          7:0] mask_committed;
  band_e                                      band_committed;
  logic  [USED_CARRIERS_W-1:0]                used_committed;

  // ---------------------------------------------------------------------------
  // SLOT PORT ARBITRATION
  // ---------------------------------------------------------------------------
  // Every slot is two macros with the same contents. The transmit copy serves
  // the mapper, the staging access and the walk, the receive copy serves the
  // channel estimator, and both take every write. The readers are never held
  // off, so both can read one slot in one cycle. A staging write waits for
  // both copies, the other accesses for the transmit copy only. A group past
  // the last word takes no slot port.
  logic                                       tx_tm_exists;
  logic                                       rx_tm_exists;
  logic                                       tx_nm_exists;
  logic                                       rx_nm_exists;
  logic  [      2**SLOT_W-1:0]                tx_hit;  // slots past the last never hit
  logic  [      2**SLOT_W-1:0]                rx_hit;
  logic  [  NUM_MAP_SLOTS-1:0]                ram_en;
  logic  [  NUM_MAP_SLOTS-1:0]                ram_we;
  logic  [  NUM_MAP_SLOTS-1:0][TM_ADDR_W-1:0] ram_addr;
  logic  [  NUM_MAP_SLOTS-1:0][TM_WORD_W-1:0] ram_wdata;
  logic  [  NUM_MAP_SLOTS-1:0][TM_WORD_W-1:0] ram_rdata;
  logic  [  NUM_MAP_SLOTS-1:0]                rx_ram_en;
  logic  [  NUM_MAP_SLOTS-1:0]                rx_ram_we;
  logic  [  NUM_MAP_SLOTS-1:0][TM_ADDR_W-1:0] rx_ram_addr;
  logic  [  NUM_MAP_SLOTS-1:0][TM_WORD_W-1:0] rx_ram_rdata;

  logic                                       stage_port_valid;
  logic                                       stage_port_we;
  logic  [      TM_WORD_W-1:0]                stage_port_wdata;
  logic                                       stage_grant;
  logic                                       walk_read_valid;
  logic  [          MAP_W-1:0]                walk_read_pass;
  logic  [      TM_ADDR_W-1:0]                walk_read_group;
  logic  [         SLOT_W-1:0]                walk_slot;
  logic                                       walk_grant;

  assign tx_tm_exists = 32'(tx_tm_req.group) < TM_WORDS;
  assign rx_tm_exists = 32'(rx_tm_req.group) < TM_WORDS;
  assign tx_nm_exists = 32'(tx_nm_req.group) < TM_WORDS;
  assign rx_nm_exists = 32'(rx_nm_req.group) < TM_WORDS;

  always_comb begin
    tx_hit = '0;
    rx_hit = '0;
    for (int s = 0; s < NUM_MAP_SLOTS; s++) begin
      tx_hit[s] = tx_tm_req.valid && tx_tm_exists && tx_tm_req.slot == SLOT_W'(s);
      rx_hit[s] = rx_tm_req.valid && rx_tm_exists && rx_tm_req.slot == SLOT_W'(s);
    end
  end

  assign stage_grant = stage_port_valid && !clearing && !tx_hit[staging_slot] &&
      !(stage_port_we && rx_hit[staging_slot]);
  assign walk_grant = walk_read_valid && !clearing && !tx_hit[walk_slot] &&
      !(stage_grant && walk_slot == staging_slot);

  always_comb begin
    for (int s = 0; s < NUM_MAP_SLOTS; s++) begin
      ram_en[s]    = 1'b0;
      ram_we[s]    = 1'b0;
      ram_addr[s]  = '0;
      ram_wdata[s] = '0;
      if (clearing) begin
        ram_en[s]   = 1'b1;
        ram_we[s]   = 1'b1;
        ram_addr[s] = clear_addr;
      end else if (tx_hit[s]) begin
        ram_en[s]   = 1'b1;
        ram_addr[s] = TM_ADDR_W'(tx_tm_req.group);
      end else if (stage_grant && staging_slot == SLOT_W'(s)) begin
        ram_en[s]    = 1'b1;
        ram_we[s]    = stage_port_we;
        ram_addr[s]  = stage_addr;
        ram_wdata[s] = stage_port_wdata;
      end else if (walk_grant && walk_slot == SLOT_W'(s)) begin
        ram_en[s]   = 1'b1;
        ram_addr[s] = walk_read_group;
      end
    end
  end

  // Receive copy: the clear and staging writes, otherwise the estimator
  always_comb begin
    for (int s = 0; s < NUM_MAP_SLOTS; s++) begin
      rx_ram_en[s]   = 1'b0;
      rx_ram_we[s]   = 1'b0;
      rx_ram_addr[s] = '0;
      if (clearing) begin
        rx_ram_en[s]   = 1'b1;
        rx_ram_we[s]   = 1'b1;
        rx_ram_addr[s] = clear_addr;
      end else if (rx_hit[s]) begin
        rx_ram_en[s]   = 1'b1;
        rx_ram_addr[s] = TM_ADDR_W'(rx_tm_req.group);
      end else if (stage_grant && stage_port_we && staging_slot == SLOT_W'(s)) begin
        rx_ram_en[s]   = 1'b1;
        rx_ram_we[s]   = 1'b1;
        rx_ram_addr[s] = stage_addr;
      end
    end
  end

  for (genvar s = 0; s < NUM_MAP_SLOTS; s++) begin : g_slot
    nks_ram_1rw #(
        .DEPTH(TM_WORDS),
        .WIDTH(TM_WORD_W)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ram_en[s]),
        .we   (ram_we[s]),
        .addr (ram_addr[s]),
        .wdata(ram_wdata[s]),
        .rdata(ram_rdata[s])
    );

    nks_ram_1rw #(
        .DEPTH(TM_WORDS),
        .WIDTH(TM_WORD_W)
    ) u_rx_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (rx_ram_en[s]),
        .we   (rx_ram_we[s]),
        .addr (rx_ram_addr[s]),
        .wdata(ram_wdata[s]),
        .rdata(rx_ram_rdata[s])
    );
  end

  function automatic logic [TM_WORD_W-1:0] slot_data(logic [NUM_MAP_SLOTS-1:0][TM_WORD_W-1:0] rdata,
                                                     logic [SLOT_W-1:0] slot);
    logic [TM_WORD_W-1:0] word;
    word = '0;
    for (int s = 0; s < NUM_MAP_SLOTS; s++) begin
      if (slot == SLOT_W'(s)) begin
        word = rdata[s];
      end
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // DATAPATH READS
  // ---------------------------------------------------------------------------
  logic [SLOT_W-1:0] tx_slot_q;
  logic [SLOT_W-1:0] rx_slot_q;
  logic              tx_zero_q;
  logic              rx_zero_q;

  logic              tx_tm_valid_q;
  logic              rx_tm_valid_q;
  logic              tx_nm_valid_q;
  logic              rx_nm_valid_q;
  logic [       7:0] tx_mask_q;
  logic [       7:0] rx_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_tm_valid_q <= 1'b0;
      rx_tm_valid_q <= 1'b0;
      tx_nm_valid_q <= 1'b0;
      rx_nm_valid_q <= 1'b0;
      tx_slot_q     <= '0;
      rx_slot_q     <= '0;
      tx_zero_q     <= 1'b0;
      rx_zero_q     <= 1'b0;
    end else begin
      tx_tm_valid_q <= tx_tm_req.valid;
      rx_tm_valid_q <= rx_tm_req.valid;
      tx_nm_valid_q <= tx_nm_req.valid;
      rx_nm_valid_q <= rx_nm_req.valid;
      tx_slot_q     <= tx_tm_req.slot;
      rx_slot_q     <= rx_tm_req.slot;
      tx_zero_q     <= clearing || !tx_tm_exists;
      rx_zero_q     <= clearing || !rx_tm_exists;
    end
  end

  // Carriers past 2,047 read as notched
  always_ff @(posedge clk) begin
    if (tx_nm_req.valid) begin
      tx_mask_q <= tx_nm_exists ? mask_committed[TM_ADDR_W'(tx_nm_req.group)] : '1;
    end
    if (rx_nm_req.valid) begin
      rx_mask_q <= rx_nm_exists ? mask_committed[TM_ADDR_W'(rx_nm_req.group)] : '1;
    end
  end

  always_comb begin
    tx_tm_rsp       = '0;
    tx_tm_rsp.valid = tx_tm_valid_q;
    tx_tm_rsp.codes = tx_zero_q ? '0 : slot_data(ram_rdata, tx_slot_q);
    rx_tm_rsp       = '0;
    rx_tm_rsp.valid = rx_tm_valid_q;
    rx_tm_rsp.codes = rx_zero_q ? '0 : slot_data(rx_ram_rdata, rx_slot_q);
    tx_nm_rsp       = '0;
    tx_nm_rsp.valid = tx_nm_valid_q;
    tx_nm_rsp.mask  = tx_mask_q;
    rx_nm_rsp       = '0;
    rx_nm_rsp.valid = rx_nm_valid_q;
    rx_nm_rsp.mask  = rx_mask_q;
  end


  // ---------------------------------------------------------------------------
  // STAGING ACCESS
  // ---------------------------------------------------------------------------
  // The macros have no write mask, so a write with some byte enables low is a
  // read of the word followed by a write of the merged word.
  typedef enum logic [1:0] {
    STAGE_IDLE,
    STAGE_DATA,
    STAGE_WRITE
  } stage_state_e;

  stage_state_e                 stage_state;
  logic                         stage_full;
  logic         [   SLOT_W-1:0] stage_slot_q;
  logic         [TM_WORD_W-1:0] stage_merged;
  logic         [TM_WORD_W-1:0] stage_read;
  logic         [TM_WORD_W-1:0] strb_bits;

  assign stage_full = stage_strb == 4'hF;
  assign stage_read = slot_data(ram_rdata, stage_slot_q);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      strb_bits[8*k+:8] = {8{stage_strb[k]}};
    end
  end

  always_comb begin
    stage_port_valid = 1'b0;
    stage_port_we    = 1'b0;
    stage_port_wdata = stage_wdata;
    if (stage_state == STAGE_IDLE && stage_valid && !stage_done) begin
      stage_port_valid = 1'b1;
      stage_port_we    = stage_write && stage_full;
    end else if (stage_state == STAGE_WRITE) begin
      stage_port_valid = 1'b1;
      stage_port_we    = 1'b1;
      stage_port_wdata = stage_merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_state  <= STAGE_IDLE;
      stage_done   <= 1'b0;
      stage_slot_q <= '0;
    end else begin
      stage_done <= 1'b0;
      unique case (stage_state)
        STAGE_IDLE: begin
          if (stage_grant) begin
            stage_slot_q <= staging_slot;
            if (stage_port_we) begin
              stage_done <= 1'b1;
            end else begin
              stage_state <= STAGE_DATA;
            end
          end
        end
        STAGE_DATA: begin
          stage_state <= stage_write ? STAGE_WRITE : STAGE_IDLE;
          stage_done  <= !stage_write;
        end
        STAGE_WRITE: begin
          if (stage_grant) begin
            stage_state <= STAGE_IDLE;
            stage_done  <= 1'b1;
          end
        end
        default: stage_state <= STAGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (stage_state == STAGE_DATA) begin
      stage_rdata  <= stage_read;
      stage_merged <= (stage_read & ~strb_bits) | (stage_wdata & strb_bits);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGED MASK
  // ---------------------------------------------------------------------------
  // Byte k of mask word w is carrier group 4w + k.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_staged <= '0;
    end else if (mask_write) begin
      for (int k = 0; k < 4; k++) begin
        if (mask_strb[k]) begin
          mask_staged[{mask_addr, 2'(k)}] <= mask_wdata[8*k+:8];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT CONTROL
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_START,
    COMMIT_WALK,
    COMMIT_WAIT,
    COMMIT_DROP
  } commit_state_e;

  commit_state_e                       commit_state;
  commit_kind_e                        pending_kind;
  logic          [          MAP_W-1:0] pending_map;
  logic                                query_hold;
  logic                                frames_idle;
  logic                                stage_cfg_bad;
  logic                                walk_start;
  logic                                walk_done;
  totals_t       [       NUM_MAPS-1:0] walk_result;
  logic          [USED_CARRIERS_W-1:0] walk_used;
  logic                                wait_map;  // walk done, waiting to take effect
  logic                                wait_mask;
  logic          [  SYNCP_COUNT_W-1:0] walk_syncp_kept;
  logic          [  SYNCP_COUNT_W-1:0] walk_probe_usable;
  logic                                mask_bad;
  logic                                apply;

  assign stage_cfg_bad = stage_rate == 2'd3 || stage_gi < GI_W'(MIN_GI) || stage_gi > GI_W'(MAX_GI);

  // A query counts as a frame in flight until the receive side reports it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_hold <= 1'b0;
    end else if (map_query_req.valid) begin
      query_hold <= 1'b1;
    end else if (rx_in_flight) begin
      query_hold <= 1'b0;
    end
  end

  // A mask commit also waits for the preamble period of its mask and for the
  // shaper to fall silent, so the shaper and the synchronizer swap copies
  // between frames. A query holds commits from the next cycle on, and one that
  // meets a commit is answered with the new state (MAP QUERY), so no path runs
  // from the query to mask_swap.
  assign frames_idle = !tx_in_flight && !rx_in_flight && !query_hold;
  assign walk_start = commit_state == COMMIT_START && !clearing;
  assign apply = frames_idle && (wait_map || (wait_mask && period_built && shaper_idle));

  // The swap has its own gates, apart from the wide enable of the committed state
  assign mask_swap = wait_mask && !query_hold && !tx_in_flight && !rx_in_flight && period_built &&
      shaper_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state   <= COMMIT_IDLE;
      pending_kind   <= COMMIT_MAP;
      pending_map    <= '0;
      wait_map       <= 1'b0;
      wait_mask      <= 1'b0;
      commit_done    <= 1'b0;
      commit_refused <= 1'b0;
      last_refused   <= 1'b0;
    end else begin
      commit_done    <= 1'b0;
      commit_refused <= 1'b0;
      unique case (commit_state)
        COMMIT_IDLE: begin
          if (commit_valid) begin
            pending_kind <= commit_kind;
            pending_map  <= commit_map;
            if (commit_kind == COMMIT_MAP && stage_cfg_bad) begin
              commit_refused <= 1'b1;
              last_refused   <= 1'b1;
            end else begin
              commit_state <= COMMIT_START;
              last_refused <= 1'b0;
            end
          end
        end
        COMMIT_START: begin
          if (walk_start) begin
            commit_state <= COMMIT_WALK;
          end
        end
        COMMIT_WALK: begin
          if (walk_done) begin
            if (pending_kind == COMMIT_MASK && mask_bad) begin
              commit_state <= COMMIT_DROP;
            end else begin
              commit_state <= COMMIT_WAIT;
              wait_map     <= pending_kind == COMMIT_MAP;
              wait_mask    <= pending_kind == COMMIT_MASK;
            end
          end
        end
        COMMIT_WAIT: begin
          if (apply) begin
            commit_state <= COMMIT_IDLE;
            wait_map     <= 1'b0;
            wait_mask    <= 1'b0;
            commit_done  <= 1'b1;
          end
        end
        // The refused mask's period build may still read the staged mask, so
        // the commit stays pending, and staging writes refused, until it ends.
        COMMIT_DROP: begin
          if (period_built) begin
            commit_state   <= COMMIT_IDLE;
            commit_refused <= 1'b1;
            last_refused   <= 1'b1;
          end
        end
        default: commit_state <= COMMIT_IDLE;
      endcase
    end
  end

  assign commit_pending = commit_state != COMMIT_IDLE;

  // ---------------------------------------------------------------------------
  // MASK LIMITS AND AGC OFFSET
  // ---------------------------------------------------------------------------
  // The walk's counts are final when it ends. The offset is loaded then and
  // held until the next mask walk ends, so it is still from the walk's end to
  // the swap, which never comes earlier.
  logic [  AGC_LEVEL_W-1:0] used_level;
  logic [  AGC_LEVEL_W-1:0] syncp_agc_level;
  logic [  AGC_LEVEL_W+1:0] level_excess;  // signed
  logic [SYNCP_LEVEL_W-1:0] syncp_level_next;

  function automatic logic [AGC_LEVEL_W-1:0] agc_level(logic [USED_CARRIERS_W-1:0] count);
    logic [AGC_LEVEL_W-1:0] level;
    level = '0;
    for (int b = 1; b < USED_CARRIERS_W; b++) begin
      if (count[b]) begin
        level = AGC_LEVEL_W'(2 * b) + AGC_LEVEL_W'(count[b-1]);
      end
    end
    return level;
  endfunction

  assign mask_bad = walk_used < USED_CARRIERS_W'(MIN_USED_CARRIERS) ||
      walk_syncp_kept < SYNCP_COUNT_W'(SYNCP_MIN) || walk_probe_usable < SYNCP_COUNT_W'(PROBE_FLOOR);

  assign used_level = agc_level(walk_used);
  assign syncp_agc_level = agc_level({walk_syncp_kept, 3'b000});
  assign level_excess = {2'b00, used_level} - {2'b00, syncp_agc_level} - 1'b1;

  always_comb begin
    if (level_excess[AGC_LEVEL_W+1]) begin
      syncp_level_next = '0;
    end else if (level_excess > (AGC_LEVEL_W + 2)'({SYNCP_LEVEL_W{1'b1}})) begin
      syncp_level_next = '1;
    end else begin
      syncp_level_next = SYNCP_LEVEL_W'(level_excess);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syncp_level <= '0;
    end else if (commit_state == COMMIT_WALK && walk_done && pending_kind == COMMIT_MASK) begin
      syncp_level <= syncp_level_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_build <= 1'b0;
    end else begin
      period_build <= commit_state == COMMIT_IDLE && commit_valid && commit_kind == COMMIT_MASK;
    end
  end

  // ---------------------------------------------------------------------------
  // TOTALS WALK
  // ---------------------------------------------------------------------------
  logic [       7:0] walk_mask;
  logic [SLOT_W-1:0] walk_slot_q;
  logic              walk_busy;

  assign walk_slot = pending_kind == COMMIT_MASK ? slot_of_map[walk_read_pass] : staging_slot;
  assign walk_mask = pending_kind == COMMIT_MASK ?
      mask_staged[walk_read_group] : mask_committed[walk_read_group];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot_q <= '0;
    end else if (walk_grant) begin
      walk_slot_q <= walk_slot;
    end
  end

  nks_host_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (walk_start),
      .all_maps     (pending_kind == COMMIT_MASK),
      .band         (pending_kind == COMMIT_MASK ? band_staged : band_committed),
      .read_valid   (walk_read_valid),
      .read_pass    (walk_read_pass),
      .read_group   (walk_read_group),
      .read_grant   (walk_grant),
      .read_mask    (walk_mask),
      .read_codes   (slot_data(ram_rdata, walk_slot_q)),
      .busy         (walk_busy),
      .done         (walk_done),
      .result       (walk_result),
      .used_carriers(walk_used),
      .syncp_kept   (walk_syncp_kept),
      .probe_usable (walk_probe_usable)
  );

  // ---------------------------------------------------------------------------
  // APPLY
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_MAPS; n++) begin
        slot_of_map[n] <= SLOT_W'(n);
      end
      staging_slot   <= SLOT_W'(NUM_MAPS);
      map_rate       <= '0;
      map_gi         <= '0;
      map_totals     <= '0;
      map_committed  <= '0;
      mask_committed <= '0;
      band_committed <= BAND_30M;
      used_committed <= USED_CARRIERS_W'(LAST_CARRIER_30M - FIRST_CARRIER + 1);
    end else if (apply) begin
      if (pending_kind == COMMIT_MAP) begin
        slot_of_map[pending_map]   <= staging_slot;
        staging_slot               <= slot_of_map[pending_map];
        map_rate[pending_map]      <= stage_rate;
        map_gi[pending_map]        <= stage_gi;
        map_totals[pending_map]    <= walk_result[0];
        map_committed[pending_map] <= 1'b1;
      end else begin
        mask_committed <= mask_staged;
        band_committed <= band_staged;
        used_committed <= walk_used;
        map_totals     <= walk_result;
      end
    end
  end

  always_comb begin
    tm_table = '0;
    for (int n = 0; n < NUM_MAPS; n++) begin
      tm_table.maps[n].slot         = slot_of_map[n];
      tm_table.maps[n].bits_per_sym = map_totals[n].bits_per_sym;
      tm_table.maps[n].rate         = code_rate_e'(map_rate[n]);
      tm_table.maps[n].gi           = map_gi[n];
    end
    tm_table.used_carriers = used_committed;
    tm_table.band          = band_committed;
  end

  // ---------------------------------------------------------------------------
  // MAP QUERY
  // ---------------------------------------------------------------------------
  // A query in the cycle in which a commit takes effect is answered from the
  // state that the commit loads, and its hold keeps later commits off.
  logic query_new_map;
  logic query_new_mask;

  assign query_new_map  = apply && wait_map && pending_map == map_query_req.map;
  assign query_new_mask = apply && wait_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_query_rsp <= '0;
    end else begin
      map_query_rsp.valid <= map_query_req.valid && !map_query_rsp.valid;
      if (map_query_req.valid) begin
        map_query_rsp.slot <= query_new_map ? staging_slot : slot_of_map[map_query_req.map];
        if (query_new_map) begin
          map_query_rsp.bits_per_sym <= walk_result[0].bits_per_sym;
        end else if (query_new_mask) begin
          map_query_rsp.bits_per_sym <= walk_result[map_query_req.map].bits_per_sym;
        end else begin
          map_query_rsp.bits_per_sym <= map_totals[map_query_req.map].bits_per_sym;
        end
        map_query_rsp.used_carriers <= query_new_mask ? walk_used : used_committed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_tx_slot_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tm_req.valid |-> tx_tm_req.slot < SLOT_W'(NUM_MAP_SLOTS));

  a_rx_slot_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_tm_req.valid |-> rx_tm_req.slot < SLOT_W'(NUM_MAP_SLOTS));

  a_commit_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> !tx_in_flight && !rx_in_flight);

  a_swap_with_period :
  assert property (@(posedge clk) disable iff (!rst_n) mask_swap |-> period_built && shaper_idle);

  a_build_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n) period_build |-> !mask_swap);

  a_walk_only_for_commit :
  assert property (@(posedge clk) disable iff (!rst_n) walk_busy |-> commit_pending);

  a_tm_past_last_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_tm_req.valid && !tx_tm_exists |=> tx_tm_rsp.codes == '0) and
      (rx_tm_req.valid && !rx_tm_exists |=> rx_tm_rsp.codes == '0));

  a_nm_past_last_notched :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_nm_req.valid && !tx_nm_exists |=> &tx_nm_rsp.mask) and
      (rx_nm_req.valid && !rx_nm_exists |=> &rx_nm_rsp.mask));

  a_level_still_until_swap :
  assert property (@(posedge clk) disable iff (!rst_n) commit_state == COMMIT_WAIT |=> $stable(
      syncp_level
  ));

  a_wait_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wait_map || wait_mask) == (commit_state == COMMIT_WAIT) && !(wait_map && wait_mask) &&
      (wait_mask -> pending_kind == COMMIT_MASK));

  a_commit_request_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !commit_pending);

  a_stage_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && !stage_done |=> stage_valid && $stable(
      stage_addr
  ) && $stable(
      stage_write
  ));

  // The remap table and the staging slot always name every slot once
  logic [NUM_MAP_SLOTS-1:0] slot_seen;

  always_comb begin
    slot_seen = '0;
    slot_seen[staging_slot] = 1'b1;
    for (int n = 0; n < NUM_MAPS; n++) begin
      slot_seen[slot_of_map[n]] = 1'b1;
    end
  end

  a_slots_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) &slot_seen);

  a_tm_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_tm_req.valid |=> tx_tm_rsp.valid) and (rx_tm_req.valid |=> rx_tm_rsp.valid));

  a_nm_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_nm_req.valid |=> tx_nm_rsp.valid) and (rx_nm_req.valid |=> rx_nm_rsp.valid));

  a_query_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_query_req.valid && !map_query_rsp.valid |=> map_query_rsp.valid);

endmodule
