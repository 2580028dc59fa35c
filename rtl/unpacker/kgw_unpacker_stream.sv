// Unpacker cell stream

module kgw_unpacker_stream
  import kgw_pkg::*;
#(
    parameter int MAX_CELLS = 64
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic [$clog2(MAX_CELLS):0]   num_cells,
    output logic [$clog2(MAX_CELLS)-1:0] handle_index,
    input  cell_t                        handle,
    output logic                         read_valid,
    input  logic                         read_ready,
    output cell_t                        read_handle,
    input  logic                         read_resp_valid,
    input  logic [CELL_BITS-1:0]         read_resp_data,
    output logic                         window_valid,
    output logic [$clog2(MAX_CELLS):0]   window_index,
    output logic [CELL_BITS-1:0]         window_low,
    output logic [CELL_BITS-1:0]         window_high,
    input  logic                         advance,
    output logic                         idle
);

  localparam int INDEX_W = $clog2(MAX_CELLS) + 1;
  localparam int FIFO_DEPTH = 6;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic [INDEX_W-1:0] issued;
  logic [INDEX_W-1:0] popped;
  logic [2:0] in_flight;
  logic [1:0] filled;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_pop;
  logic [CELL_BITS-1:0] fifo_out_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic read_accept;
  logic load_read;
  logic source_ready;
  logic past_end;
  logic shift_in;
  logic flush;

  // Load a read while the answer queue has room for it
  assign read_accept = read_valid && read_ready;
  assign load_read = !flush && (!read_valid || read_ready) && (issued < num_cells) &&
                     (32'(fifo_count) + 32'(in_flight) + 32'(read_valid) < FIFO_DEPTH - 1);
  assign handle_index = issued[INDEX_W-2:0];

  // Issue reads in cell order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_handle <= '0;
      issued <= '0;
      in_flight <= '0;
    end else begin
      if (start) begin
        issued <= '0;
        read_valid <= 1'b0;
      end else if (load_read) begin
        read_valid <= 1'b1;
        read_handle <= handle;
        issued <= issued + 1'b1;
      end else if (read_accept) begin
        read_valid <= 1'b0;
      end
      in_flight <= in_flight + 3'(read_accept) - 3'(read_resp_valid);
    end
  end

  // Hold read answers
  kgw_fifo #(
      .WIDTH(CELL_BITS),
      .DEPTH(FIFO_DEPTH)
  ) u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_resp_valid),
      .in_ready(fifo_in_ready),
      .in_data(read_resp_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_out_data),
      .count(fifo_count)
  );

  // Drop cells left over from the previous pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush <= 1'b0;
    end else if (start) begin
      flush <= 1'b1;
    end else if (!fifo_out_valid) begin
      flush <= 1'b0;
    end
  end

  // Shift cells into the two-cell window, zeros past the last cell
  assign past_end = popped >= num_cells;
  assign source_ready = fifo_out_valid || past_end;
  assign shift_in = !flush && source_ready && ((filled != 2'd2) || advance);
  assign fifo_pop = flush ? fifo_out_valid : (shift_in && !past_end);
  assign window_valid = filled == 2'd2;

  // Fill and advance the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
      popped <= '0;
      window_index <= '0;
    end else if (start) begin
      filled <= '0;
      popped <= '0;
      window_index <= '0;
    end else begin
      if (shift_in) begin
        window_low <= window_high;
        window_high <= past_end ? '0 : fifo_out_data;
        if (!past_end) popped <= popped + 1'b1;
      end
      if (advance && window_valid) begin
        window_index <= window_index + 1'b1;
      end
      if (shift_in && !(advance && window_valid)) begin
        filled <= filled + 2'd1;
      end else if (!shift_in && advance && window_valid) begin
        filled <= filled - 2'd1;
      end
    end
  end

  // Unused ready
  logic unused_ready;
  assign unused_ready = fifo_in_ready;

  // Report idle once no read is left
  assign idle = !read_valid && (in_flight == '0) && !flush;

endmodule
