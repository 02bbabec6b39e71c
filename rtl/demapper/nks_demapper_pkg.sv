// Coded-block formats and row-generator state shared by the demapper's modules.
package nks_demapper_pkg;

  localparam int ROWS_W = 11;  // table rows, up to 1,040
  localparam int OUT_ROWS_W = 12;  // output rows of a block, up to 2,080
  localparam int ACC_W = 13;  // interlacing counter, below 2 T

  typedef struct packed {
    logic [ROWS_W-1:0] info_rows;  // Ri
    logic [ROWS_W-1:0] parity_rows;  // Rp
    logic [OUT_ROWS_W-1:0] total_rows;  // T
    logic [4:0] step;
    logic [ROWS_W-1:0] offset;
  } block_format_t;

  typedef struct packed {
    logic [OUT_ROWS_W-1:0] t;  // output row about to be emitted
    logic [ROWS_W-1:0] info_base;
    logic [ROWS_W-1:0] info_row;
    logic [ROWS_W-1:0] parity_base;
    logic [ROWS_W-1:0] parity_seq;  // before the offset
    logic [ACC_W-1:0] acc;
  } row_state_t;

  // Channel interleaver parameters of the coding chapter's coded-block table
  function automatic block_format_t block_format(nks_pkg::pb_size_e size,
                                                 nks_pkg::code_rate_e rate);
    block_format_t format;
    unique case (size)
      nks_pkg::PB_16: format = '{11'd32, 11'd32, 12'd64, 5'd4, 11'd16};
      nks_pkg::PB_136: begin
        unique case (rate)
          nks_pkg::RATE_16_21: format = '{11'd272, 11'd85, 12'd357, 5'd8, 11'd40};
          nks_pkg::RATE_8_9:   format = '{11'd272, 11'd34, 12'd306, 5'd11, 11'd16};
          default:             format = '{11'd272, 11'd272, 12'd544, 5'd16, 11'd136};
        endcase
      end
      default: begin
        unique case (rate)
          nks_pkg::RATE_16_21: format = '{11'd1040, 11'd325, 12'd1365, 5'd16, 11'd170};
          nks_pkg::RATE_8_9:   format = '{11'd1040, 11'd130, 12'd1170, 5'd11, 11'd60};
          default:             format = '{11'd1040, 11'd1040, 12'd2080, 5'd16, 11'd520};
        endcase
      end
    endcase
    return format;
  endfunction

endpackage
