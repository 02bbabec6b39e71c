// Start rows of the ROBO copies of a frame, worked out once when its frame information arrives.
module nks_demapper_copies (
    input logic clk,
    input logic rst_n,

    input logic                                               start,
    input nks_pkg::robo_mode_e                                robo,
    input logic                [nks_pkg::USED_CARRIERS_W-1:0] used_carriers,

    output logic                                         ready,     // start rows valid
    output logic [3:0][nks_demapper_pkg::OUT_ROWS_W-1:0] start_row  // entry k-1 for copy k
);

  import nks_demapper_pkg::*;

  localparam int unsigned VALUE_W = 16;  // k L, at most 4 x 8,320
  localparam int unsigned CARR_W = 13;  // k U, at most 4 x 1,974
  localparam int unsigned FIFTH_W = 14;
  localparam logic [FIFTH_W-1:0] FIFTH = 14'd13108;  // floor(x * 13108 / 2^16) = floor(x / 5) below 16,384
  localparam int unsigned REDUCE_STEPS = 8;

  typedef enum logic [1:0] {
    IDLE,
    PREPARE,
    REDUCE,
    STORE
  } state_e;

  // ---------------------------------------------------------------------------
  // FRAME CONSTANTS
  // ---------------------------------------------------------------------------
  state_e                            state;
  logic   [                     2:0] copies;
  logic   [                     2:0] copy;
  logic   [             VALUE_W-1:0] block_bits;  // L
  logic   [             VALUE_W-1:0] ring_bits;  // 2U
  logic   [             VALUE_W-1:0] copy_bits;  // k L
  logic   [              CARR_W-1:0] copy_carriers;  // k U
  logic   [             VALUE_W-1:0] residue;
  logic   [                     2:0] reduce_step;

  // ---------------------------------------------------------------------------
  // OFFSET OF COPY k
  // ---------------------------------------------------------------------------
  logic   [      CARR_W+FIFTH_W-1:0] fifth_product;
  logic   [              CARR_W-1:0] carrier_offset;  // floor(k U / C)
  logic   [VALUE_W+REDUCE_STEPS-1:0] ring_shifted;
  logic   [             VALUE_W-1:0] rounded;

  assign fifth_product = copy_carriers * FIFTH;
  assign ring_shifted  = (VALUE_W + REDUCE_STEPS)'(ring_bits) << reduce_step;
  assign rounded       = {residue[VALUE_W-1:2], 2'b00};

  always_comb begin
    unique case (copies)
      3'd5:    carrier_offset = CARR_W'(fifth_product >> 16);
      3'd4:    carrier_offset = copy_carriers >> 2;
      default: carrier_offset = copy_carriers >> 1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= IDLE;
      ready         <= 1'b1;
      copies        <= '0;
      copy          <= '0;
      block_bits    <= '0;
      ring_bits     <= '0;
      copy_bits     <= '0;
      copy_carriers <= '0;
      residue       <= '0;
      reduce_step   <= '0;
      start_row     <= '0;
    end else begin
      unique case (state)
        IDLE: begin
          if (start && robo != nks_pkg::ROBO_OFF) begin
            state         <= PREPARE;
            ready         <= 1'b0;
            copies        <= 3'(nks_pkg::robo_copies(robo));
            copy          <= 3'd1;
            block_bits    <= (robo == nks_pkg::ROBO_MINI) ? 16'd2176 : 16'd8320;
            ring_bits     <= VALUE_W'({used_carriers, 1'b0});
            copy_bits     <= (robo == nks_pkg::ROBO_MINI) ? 16'd2176 : 16'd8320;
            copy_carriers <= CARR_W'(used_carriers);
            start_row     <= '0;
          end
        end

        PREPARE: begin
          residue     <= copy_bits - VALUE_W'({carrier_offset, 1'b0});
          reduce_step <= 3'(REDUCE_STEPS - 1);
          state       <= REDUCE;
        end

        REDUCE: begin
          if ((VALUE_W + REDUCE_STEPS)'(residue) >= ring_shifted) begin
            residue <= residue - VALUE_W'(ring_shifted);
          end
          if (reduce_step == '0) begin
            state <= STORE;
          end else begin
            reduce_step <= reduce_step - 1'b1;
          end
        end

        STORE: begin
          if (rounded >= block_bits) begin
            start_row[copy-1'b1] <= OUT_ROWS_W'((rounded - block_bits) >> 2);
          end else begin
            start_row[copy-1'b1] <= OUT_ROWS_W'(rounded >> 2);
          end
          if (copy + 1'b1 == copies) begin
            state <= IDLE;
            ready <= 1'b1;
          end else begin
            copy          <= copy + 1'b1;
            copy_bits     <= copy_bits + block_bits;
            copy_carriers <= copy_carriers + CARR_W'(used_carriers);
            state         <= PREPARE;
          end
        end

        default: state <= IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ready);

  a_enough_carriers :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && robo != nks_pkg::ROBO_OFF |-> used_carriers >= 11'(nks_pkg::MIN_USED_CARRIERS));

  a_reduced :
  assert property (@(posedge clk) disable iff (!rst_n) state == STORE |-> residue < ring_bits);

endmodule
