// Round-robin arbiter

module kgw_rr_arb #(
    parameter int N = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [                        N-1:0] req,
    input  logic                                 advance,
    output logic [                        N-1:0] grant,
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam logic [INDEX_W-1:0] LAST = INDEX_W'(N - 1);

  logic [INDEX_W-1:0] pointer;
  logic found;

  // Grant the first request at or after the pointer, wrapping once
  always_comb begin
    grant = '0;
    grant_index = '0;
    found = 1'b0;
    for (int index = 0; index < N; index++) begin
      if (!found && req[index] && INDEX_W'(index) >= pointer) begin
        found = 1'b1;
        grant[index] = 1'b1;
        grant_index = INDEX_W'(index);
      end
    end
    for (int index = 0; index < N; index++) begin
      if (!found && req[index]) begin
        found = 1'b1;
        grant[index] = 1'b1;
        grant_index = INDEX_W'(index);
      end
    end
  end

  // Move past the winner once its transfer is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && found) begin
      pointer <= (grant_index == LAST) ? '0 : grant_index + 1'b1;
    end
  end

endmodule
