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
  // The first edge is skipped because clients hold their power-up state until reset takes hold.
  a_addr_range :
  assert property (@(posedge clk) ##1 (!en || {1'b0, addr} < LIMIT));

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
