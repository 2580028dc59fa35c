// CAN egress backlog key table

module kgw_can_egress_keys
  import kgw_can_egress_pkg::*;
#(
    parameter int unsigned KEYS = 256,
    parameter int unsigned GROUP_SIZE = (KEYS >= 32) ? 16 : KEYS / 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    lookup_valid,
    input  logic [       KEY_W-1:0] lookup_key,
    output logic                    result_valid,
    output logic                    result_hit,
    output logic [$clog2(KEYS)-1:0] result_index,
    input  logic                    insert_valid,
    input  logic [       KEY_W-1:0] insert_key,
    output logic                    insert_ready,
    output logic [$clog2(KEYS)-1:0] insert_index,
    input  logic                    remove_valid,
    input  logic [$clog2(KEYS)-1:0] remove_index,
    output logic [  $clog2(KEYS):0] key_count
);

  localparam int unsigned INDEX_W = $clog2(KEYS);

  logic [KEYS-1:0] valid_q;
  logic [KEYS-1:0][KEY_W-1:0] key_q;
  logic insert_go;

  logic lookup_q;
  logic [KEYS-1:0] match_q;
  logic [INDEX_W-1:0] match_index;
  logic result_valid_q;
  logic result_hit_q;
  logic [INDEX_W-1:0] result_index_q;

  // Allocate entries
  kgw_can_egress_free #(
      .ENTRIES(KEYS),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .free_valid(insert_ready),
      .free_index(insert_index),
      .take(insert_go),
      .release_valid(remove_valid),
      .release_index(remove_index),
      .used_count(key_count)
  );

  assign insert_go = insert_valid && insert_ready;

  // Write inserts and removes
  // Both land in the flops at the clock edge, so a lookup in any later clock compares against them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (remove_valid) begin
        valid_q[remove_index] <= 1'b0;
      end
      if (insert_go) begin
        valid_q[insert_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_go) begin
      key_q[insert_index] <= insert_key;
    end
  end

  // Compare every entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
    end else begin
      lookup_q <= lookup_valid;
    end
    if (lookup_valid) begin
      for (int index = 0; index < KEYS; index++) begin
        match_q[index] <= valid_q[index] && key_q[index] == lookup_key;
      end
    end
  end

  // Encode the match
  // Keys are unique, so at most one bit is set and the index is an OR over the matching entries.
  always_comb begin
    match_index = '0;
    for (int index = 0; index < KEYS; index++) begin
      if (match_q[index]) begin
        match_index |= INDEX_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= lookup_q;
    end
    if (lookup_q) begin
      result_hit_q <= |match_q;
      result_index_q <= match_index;
    end
  end

  assign result_valid = result_valid_q;
  assign result_hit = result_hit_q;
  assign result_index = result_index_q;

endmodule
