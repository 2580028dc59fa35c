// RAM wrapper checker

module kgw_ram_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  localparam int AW = $clog2(DEPTH);
  localparam logic [AW:0] LIMIT = (AW + 1)'(DEPTH);

  // Address in range when enabled
  // The first edge is skipped because clients hold their power-up state until reset takes hold. A
  // register marks the later edges, because a ##1 delay keeps a sequence state in every instance. It
  // starts from an initial value, which needs a plain always block rather than always_ff.
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_addr_range :
  assert property (@(posedge clk) started_q |-> !en || {1'b0, addr} < LIMIT);

endmodule

bind kgw_ram_sp kgw_ram_chk #(
    .DEPTH(DEPTH)
) u_ram_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind kgw_ram_1r1w kgw_ram_chk #(
    .DEPTH(DEPTH)
) u_read_chk (
    .clk (clk),
    .en  (rd_en),
    .addr(rd_addr)
);

bind kgw_ram_1r1w kgw_ram_chk #(
    .DEPTH(DEPTH)
) u_write_chk (
    .clk (clk),
    .en  (wr_en),
    .addr(wr_addr)
);
