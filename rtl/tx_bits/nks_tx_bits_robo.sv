// Start rows of the ROBO copies, computed once per frame without a divider.
module nks_tx_bits_robo (
    input logic clk,
    input logic rst_n,

    input logic start,
    input nks_pkg::robo_mode_e robo,
    input logic [nks_pkg::USED_CARRIERS_W-1:0] used_carriers,
    output logic busy,
    output logic [nks_tx_bits_pkg::MAX_COPIES-1:0][nks_tx_bits_pkg::OUT_ROW_W-1:0] start_row
);

  import nks_pkg::*;
  import nks_tx_bits_pkg::*;

  localparam int PRODUCT_W = 2 * STREAM_BITS_W;
  localparam logic [STREAM_BITS_W-1:0] FIFTH = STREAM_BITS_W'(13108);  // 65536 / 5, rounded up

  // ---------------------------------------------------------------------------
  // COPY PARAMETERS
  // ---------------------------------------------------------------------------
  logic [STREAM_BITS_W-1:0] copy_bits;  // L
  logic [       COPY_W-1:0] copies;  // C
  logic [STREAM_BITS_W-1:0] symbol_bits;  // 2U

  assign copy_bits   = (robo == ROBO_MINI) ? STREAM_BITS_W'(2176) : STREAM_BITS_W'(8320);
  assign copies      = COPY_W'(robo_copies(robo));
  assign symbol_bits = STREAM_BITS_W'({used_carriers, 1'b0});

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ROBO_IDLE,
    ROBO_REDUCE,  // L mod 2U by repeated subtraction
    ROBO_OFFSET,  // k*L mod 2U and k*U
    ROBO_DIVIDE,  // floor(k*U/C)
    ROBO_SHIFT    // start bit of copy k
  } robo_state_e;

  robo_state_e                     robo_state;
  logic        [       COPY_W-1:0] copy;
  logic        [STREAM_BITS_W-1:0] residue;  // L mod 2U
  logic        [STREAM_BITS_W-1:0] rotation;  // k*L mod 2U
  logic        [STREAM_BITS_W-1:0] carriers_sum;  // k*U
  logic        [STREAM_BITS_W-1:0] quotient;
  logic        [STREAM_BITS_W-1:0] carrier_offset;  // floor(k*U/C), registered
  logic        [    PRODUCT_W-1:0] product;
  logic        [  STREAM_BITS_W:0] rotation_sum;
  logic signed [STREAM_BITS_W+1:0] shift_signed;
  logic        [STREAM_BITS_W-1:0] shift_rounded;
  logic                            past_block;  // step 4 of the start-bit rule

  assign product      = PRODUCT_W'(carriers_sum) * PRODUCT_W'(FIFTH);
  assign rotation_sum = {1'b0, rotation} + {1'b0, residue};

  always_comb begin
    unique case (copies)
      COPY_W'(5): quotient = STREAM_BITS_W'(product >> 16);
      COPY_W'(4): quotient = carriers_sum >> 2;
      default:    quotient = carriers_sum >> 1;
    endcase
  end

  always_comb begin
    shift_signed = $signed({2'b00, rotation}) - $signed({1'b0, carrier_offset, 1'b0});
    if (shift_signed < 0) begin
      shift_signed = shift_signed + $signed({2'b00, symbol_bits});
    end
    shift_rounded = STREAM_BITS_W'(shift_signed) & ~STREAM_BITS_W'(3);
    past_block = shift_rounded >= copy_bits;
    if (past_block) begin
      shift_rounded = shift_rounded - copy_bits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      robo_state     <= ROBO_IDLE;
      copy           <= '0;
      residue        <= '0;
      rotation       <= '0;
      carriers_sum   <= '0;
      carrier_offset <= '0;
      start_row      <= '0;
    end else begin
      unique case (robo_state)
        ROBO_IDLE: begin
          if (start) begin
            robo_state   <= ROBO_REDUCE;
            residue      <= copy_bits;
            rotation     <= '0;
            carriers_sum <= '0;
            copy         <= COPY_W'(1);
            start_row    <= '0;
          end
        end
        ROBO_REDUCE: begin
          if (residue >= symbol_bits) begin
            residue <= residue - symbol_bits;
          end else begin
            robo_state <= (copies > COPY_W'(1)) ? ROBO_OFFSET : ROBO_IDLE;
          end
        end
        ROBO_OFFSET: begin
          rotation     <= (rotation_sum >= {1'b0, symbol_bits}) ?
              STREAM_BITS_W'(rotation_sum - {1'b0, symbol_bits}) : rotation_sum[STREAM_BITS_W-1:0];
          carriers_sum <= carriers_sum + STREAM_BITS_W'(used_carriers);
          robo_state <= ROBO_DIVIDE;
        end
        ROBO_DIVIDE: begin
          carrier_offset <= quotient;
          robo_state     <= ROBO_SHIFT;
        end
        default: begin
          start_row[copy] <= OUT_ROW_W'(shift_rounded >> 2);
          copy            <= copy + 1'b1;
          robo_state      <= (copy == copies - 1'b1) ? ROBO_IDLE : ROBO_OFFSET;
        end
      endcase
    end
  end

  assign busy = robo_state != ROBO_IDLE;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_robo_mode :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> robo != ROBO_OFF);

  a_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable({robo, used_carriers}));

  // The reciprocal of 5 is exact below 16384, which 4 * 2047 stays under.
  a_carriers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> used_carriers <= USED_CARRIERS_W'(MAX_USED_CARRIERS));

  a_start_row_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      robo_state == ROBO_SHIFT |-> shift_rounded < copy_bits);

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_start_past_block :
  cover property (@(posedge clk) disable iff (!rst_n) robo_state == ROBO_SHIFT && past_block);

endmodule
