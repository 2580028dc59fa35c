// CAN egress backlog key table checker

module kgw_can_egress_keys_chk
  import kgw_can_egress_pkg::*;
#(
    parameter int unsigned KEYS = 256
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    lookup_valid,
    input logic [       KEY_W-1:0] lookup_key,
    input logic                    result_valid,
    input logic                    result_hit,
    input logic [$clog2(KEYS)-1:0] result_index,
    input logic                    insert_valid,
    input logic [       KEY_W-1:0] insert_key,
    input logic                    insert_ready,
    input logic [$clog2(KEYS)-1:0] insert_index,
    input logic                    remove_valid,
    input logic [$clog2(KEYS)-1:0] remove_index,
    input logic [  $clog2(KEYS):0] key_count,
    input logic [        KEYS-1:0] valid_map,
    input logic [KEYS-1:0][KEY_W-1:0] keys
);

  localparam int unsigned INDEX_W = $clog2(KEYS);
  localparam int unsigned COUNT_W = INDEX_W + 1;

  // Find the entry that holds the lookup key, and any other entry that holds the inserted key
  logic expect_hit;
  logic [INDEX_W-1:0] expect_index;
  logic insert_clash;

  always_comb begin
    expect_hit = 1'b0;
    expect_index = '0;
    if (lookup_valid) begin
      for (int index = 0; index < KEYS; index++) begin
        if (valid_map[index] && keys[index] == lookup_key) begin
          expect_hit = 1'b1;
          expect_index = INDEX_W'(index);
        end
      end
    end
  end

  always_comb begin
    insert_clash = 1'b0;
    if (insert_valid) begin
      for (int index = 0; index < KEYS; index++) begin
        if (valid_map[index] && keys[index] == insert_key
            && !(remove_valid && remove_index == INDEX_W'(index))) begin
          insert_clash = 1'b1;
        end
      end
    end
  end

  // Carry the expected answer to the result clock
  logic [1:0] lookup_q;
  logic [1:0] expect_hit_q;
  logic [INDEX_W-1:0] expect_index_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_q <= '0;
    end else begin
      lookup_q <= {lookup_q[0], lookup_valid};
    end
    expect_hit_q <= {expect_hit_q[0], expect_hit};
    expect_index_q[0] <= expect_index;
    expect_index_q[1] <= expect_index_q[0];
  end

  // Insert only into an offered free entry, and never a key already held
  a_insert_ready :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> insert_ready)
  else $error("insert without a free entry");

  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) insert_ready |-> !valid_map[insert_index])
  else $error("entry %0d offered for insert while valid", insert_index);

  // Keys are only added by inserts, so this keeps every valid entry's key unique
  a_key_unique :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> !insert_clash)
  else $error("insert of key %h, which a valid entry already holds", insert_key);

  // Remove only a valid entry
  a_remove_valid :
  assert property (@(posedge clk) disable iff (!rst_n) remove_valid |-> valid_map[remove_index])
  else $error("remove of entry %0d, which is not valid", remove_index);

  // Count the valid entries
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) key_count == COUNT_W'($countones(valid_map)))
  else $error("key_count %0d, %0d entries valid", key_count, $countones(valid_map));

  // Answer each lookup two clocks later, from the table as it stood at the lookup
  a_result_clock :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == lookup_q[1])
  else $error("result_valid %0b two clocks after lookup_valid %0b", result_valid, lookup_q[1]);

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> result_hit == expect_hit_q[1] && (!result_hit || result_index == expect_index_q[1]))
  else $error("lookup answered hit %0b index %0d, expected hit %0b index %0d", result_hit, result_index,
              expect_hit_q[1], expect_index_q[1]);

endmodule

bind kgw_can_egress_keys kgw_can_egress_keys_chk #(
    .KEYS(KEYS)
) u_keys_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_key(lookup_key),
    .result_valid(result_valid),
    .result_hit(result_hit),
    .result_index(result_index),
    .insert_valid(insert_valid),
    .insert_key(insert_key),
    .insert_ready(insert_ready),
    .insert_index(insert_index),
    .remove_valid(remove_valid),
    .remove_index(remove_index),
    .key_count(key_count),
    .valid_map(valid_q),
    .keys(key_q)
);
