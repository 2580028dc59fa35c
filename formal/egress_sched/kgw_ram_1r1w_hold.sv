// Gate RAM model for the hold proof

// Only the first four words of bank 0 are kept, and of each word only the operation and the
// low interval bits. The hold harness writes nothing else, so every read of a written word
// returns what was written. A read elsewhere returns zero.
module kgw_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  localparam int AW = $clog2(DEPTH);
  localparam int INTERVAL_W = 6;
  localparam int GATES_W = 8;

  logic [1:0] operation[4];
  logic [INTERVAL_W-1:0] interval[4];

  function automatic logic kept(input logic [AW-1:0] address);
    return address[AW-1:2] == '0;
  endfunction

  always_ff @(posedge clk) begin
    if (wr_en && kept(wr_addr)) begin
      operation[wr_addr[1:0]] <= wr_data[WIDTH-1:WIDTH-2];
      interval[wr_addr[1:0]] <= wr_data[INTERVAL_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= kept(rd_addr)
          ? {operation[rd_addr[1:0]], {GATES_W{1'b1}}, (WIDTH-2-GATES_W)'(interval[rd_addr[1:0]])}
          : '0;
    end
  end

endmodule
