// Synchronous valid/ready FIFO with a registered head.
module nks_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 4,
    parameter bit USE_RAM = ($bits(T) * DEPTH > 4096),  // storage through nks_ram_1r1w
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [COUNT_W-1:0] count,
    output logic               full,
    output logic               empty
);

  // ---------------------------------------------------------------------------
  // OCCUPANCY
  // ---------------------------------------------------------------------------
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_next;

  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;
  assign in_ready = !full;

  always_comb begin
    count_next = count;
    if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      full  <= 1'b0;
      empty <= 1'b1;
    end else begin
      count <= count_next;
      full  <= count_next == COUNT_W'(DEPTH);
      empty <= count_next == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  if (DEPTH < 2) begin : g_depth_check
    $error("nks_fifo needs DEPTH of at least 2");
  end

  if (!USE_RAM) begin : g_flops

    // The head register is one entry, and the array holds the rest.
    localparam int unsigned ARRAY_DEPTH = DEPTH - 1;
    localparam int unsigned PTR_W = (ARRAY_DEPTH > 1) ? $clog2(ARRAY_DEPTH) : 1;
    localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(ARRAY_DEPTH - 1);

    T                   slots                           [ARRAY_DEPTH];
    logic [  PTR_W-1:0] write_ptr;
    logic [  PTR_W-1:0] read_ptr;
    logic [COUNT_W-1:0] stored;  // entries in the array
    logic               head_load;
    logic               array_read;
    logic               array_write;

    assign head_load   = !out_valid || pop;
    assign array_read  = head_load && (stored != '0);
    assign array_write = push && !(head_load && (stored == '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid <= 1'b0;
        write_ptr <= '0;
        read_ptr  <= '0;
        stored    <= '0;
      end else begin
        if (head_load) begin
          out_valid <= (stored != '0) || push;
        end
        if (array_write) begin
          write_ptr <= (write_ptr == LAST_SLOT) ? '0 : write_ptr + 1'b1;
        end
        if (array_read) begin
          read_ptr <= (read_ptr == LAST_SLOT) ? '0 : read_ptr + 1'b1;
        end
        if (array_write && !array_read) begin
          stored <= stored + 1'b1;
        end else if (array_read && !array_write) begin
          stored <= stored - 1'b1;
        end
      end
    end

    // Read through a mux over the slots that exist, so that a depth short of
    // a power of two leaves no out-of-range read for synthesis to fill.
    T oldest;

    always_comb begin
      oldest = slots[0];
      for (int unsigned i = 1; i < ARRAY_DEPTH; i++) begin
        if (read_ptr == PTR_W'(i)) begin
          oldest = slots[PTR_W'(i)];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (array_write) begin
        slots[write_ptr] <= in_data;
      end
      if (array_read) begin
        out_data <= oldest;
      end else if (head_load && push) begin
        out_data <= in_data;
      end
    end

    a_array_behind_head :
    assert property (@(posedge clk) disable iff (!rst_n) (stored != '0) |-> out_valid);

    a_count_split :
    assert property (@(posedge clk) disable iff (!rst_n) count == stored + COUNT_W'(out_valid));

    a_array_bound :
    assert property (@(posedge clk) disable iff (!rst_n) stored <= COUNT_W'(ARRAY_DEPTH));

  end else begin : g_ram

    // Every entry goes through the RAM, and reads run ahead into a two-entry
    // slice. Reads are issued only when the slice has room for the data, so
    // the slice never refuses it. Latency from push to out_valid is three cycles.
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

    logic [  PTR_W-1:0] write_ptr;
    logic [  PTR_W-1:0] read_ptr;
    logic [COUNT_W-1:0] stored;  // entries in the RAM
    logic               read_issue;
    logic               in_flight;  // RAM read data arrives this cycle
    logic [        1:0] buffered;  // entries in the slice
    logic               buffer_ready;
    T                   ram_rdata;

    assign read_issue = (stored != '0) && ({1'b0, buffered} + 3'(in_flight) < 3'd2 + 3'(pop));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
        stored    <= '0;
        in_flight <= 1'b0;
        buffered  <= '0;
      end else begin
        in_flight <= read_issue;
        if (push) begin
          write_ptr <= (write_ptr == LAST_SLOT) ? '0 : write_ptr + 1'b1;
        end
        if (read_issue) begin
          read_ptr <= (read_ptr == LAST_SLOT) ? '0 : read_ptr + 1'b1;
        end
        if (push && !read_issue) begin
          stored <= stored + 1'b1;
        end else if (read_issue && !push) begin
          stored <= stored - 1'b1;
        end
        if (in_flight && !pop) begin
          buffered <= buffered + 1'b1;
        end else if (pop && !in_flight) begin
          buffered <= buffered - 1'b1;
        end
      end
    end

    nks_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH($bits(T))
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (push),
        .waddr(write_ptr),
        .wdata(in_data),
        .ren  (read_issue),
        .raddr(read_ptr),
        .rdata(ram_rdata)
    );

    nks_skid #(
        .T(T)
    ) u_head (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_flight),
        .in_ready (buffer_ready),
        .in_data  (ram_rdata),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );

    a_slice_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight |-> buffer_ready);

    a_read_ahead_bound :
    assert property (@(posedge clk) disable iff (!rst_n) buffered + 2'(in_flight) <= 2'd2);

    a_count_split :
    assert property (@(posedge clk) disable iff (!rst_n)
        count == stored + COUNT_W'(buffered) + COUNT_W'(in_flight));


  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // Only a depth short of 2 ** COUNT_W - 1 leaves count values out of range.
  if (DEPTH + 1 < 2 ** COUNT_W) begin : g_count_check
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  end

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0));

  logic in_stall;
  logic out_stall;

  assign in_stall  = in_valid && !in_ready;
  assign out_stall = out_valid && !out_ready;

  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> out_valid);

  a_out_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_data));

  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_stall |=> in_valid);

  a_in_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_stall |=> $stable(in_data));

endmodule
