// First-word fall-through FIFO

module kgw_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter bit REGISTERED_HEAD = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // Refuse a queue too large for flops
  if (WIDTH * DEPTH > 4096) begin : g_too_large
    $fatal(1, "kgw_fifo holds more than 4096 bits");
  end

  logic [WIDTH-1:0] storage[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] count_next;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Count after this clock's transfers
  always_comb begin
    count_next = count;
    if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  // Update the pointers, count and handshake flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
      in_ready <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
      end
      count <= count_next;
      in_ready <= count_next != FULL;
      out_valid <= count_next != '0;
    end
  end

  // Write the storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= in_data;
    end
  end

  // Present the head word, from a register if asked
  if (REGISTERED_HEAD) begin : g_registered_head
    // The register takes the word at the read pointer of the next clock, with this clock's push
    // forwarded, so the head leaves from a register and not from the pointer select. The pointer
    // never passes the last entry, so this register needs no guard.
    logic [PTR_W-1:0] read_following;
    logic [WIDTH-1:0] head_q;
    logic [WIDTH-1:0] head_stay;
    logic [WIDTH-1:0] head_advance;
    logic [WIDTH-1:0] head_first;

    assign read_following = (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
    assign head_stay = (push && write_ptr == read_ptr) ? in_data : storage[read_ptr];
    assign head_advance = (push && write_ptr == read_following) ? in_data : storage[read_following];
    assign head_first = (push && write_ptr == '0) ? in_data : storage[0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q <= head_first;
      end else if (pop) begin
        head_q <= head_advance;
      end else begin
        head_q <= head_stay;
      end
    end

    assign out_data = head_q;
  end else if (DEPTH == (1 << PTR_W)) begin : g_full_range
    assign out_data = storage[read_ptr];
  end else begin : g_part_range
    // Guard the read where the pointer has values past the last entry
    assign out_data = (read_ptr <= LAST) ? storage[read_ptr] : '0;
  end

endmodule
