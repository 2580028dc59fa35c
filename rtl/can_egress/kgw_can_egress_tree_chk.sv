// CAN egress backlog winner tree checker

module kgw_can_egress_tree_chk
  import kgw_pkg::*;
#(
    parameter int unsigned LEAVES = 256
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      update_valid,
    input logic                      update_ready,
    input logic [$clog2(LEAVES)-1:0] update_leaf,
    input logic                      update_active,
    input time_t                     update_value,
    input logic                      root_valid,
    input logic [$clog2(LEAVES)-1:0] root_leaf,
    input time_t                     root_value,
    input logic                      root_take,
    input logic                      root_active,
    input logic [        LEAVES-1:0] active_map
);

  localparam int unsigned LEAF_W = $clog2(LEAVES);

  // Follow the leaves and the taken root from the ports
  logic [LEAVES-1:0] shadow_active;
  time_t shadow_value[LEAVES];
  logic ready_q;
  logic [LEAF_W-1:0] walk_leaf_q;
  logic taken_q;
  logic [LEAF_W-1:0] taken_leaf_q;
  logic [LEAF_W-1:0] root_leaf_q;
  time_t root_value_q;
  logic walk_end;

  logic taken_cleared;
  logic taken;

  assign walk_end = update_ready && !ready_q;
  assign taken_cleared = walk_end && taken_q && walk_leaf_q == taken_leaf_q;
  assign taken = taken_q && !taken_cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_active <= '0;
      ready_q <= 1'b1;
      taken_q <= 1'b0;
    end else begin
      if (update_valid) begin
        shadow_active[update_leaf] <= update_active;
        walk_leaf_q <= update_leaf;
      end
      ready_q <= update_ready;
      if (root_take) begin
        taken_q <= 1'b1;
        taken_leaf_q <= root_leaf;
      end else if (taken_cleared) begin
        taken_q <= 1'b0;
      end
    end
    if (update_valid) begin
      shadow_value[update_leaf] <= update_value;
    end
    root_leaf_q <= root_leaf;
    root_value_q <= root_value;
  end

  // Find the earliest active leaf, the lowest index on a tie, in the clock a walk ends
  logic expect_any;
  logic [LEAF_W-1:0] expect_leaf;

  always_comb begin
    expect_any = 1'b0;
    expect_leaf = '0;
    if (walk_end) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        if (shadow_active[leaf] && (!expect_any
            || !time_reached(shadow_value[leaf], shadow_value[expect_leaf]))) begin
          expect_any = 1'b1;
          expect_leaf = LEAF_W'(leaf);
        end
      end
    end
  end

  // Update only when settled, take only a valid root
  a_update_ready :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> update_ready)
  else $error("update while a walk is in progress");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) root_take |-> root_valid)
  else $error("root taken while not valid");

  // Offer a known root, and only while settled, active and not taken
  a_root_known :
  assert property (@(posedge clk) disable iff (!rst_n) root_valid |-> !$isunknown({root_leaf, root_value}))
  else $error("root valid with unknown leaf or value");

  a_root_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    root_valid == (update_ready && root_active && !taken))
  else $error("root_valid %0b, settled %0b, active %0b, taken %0b", root_valid, update_ready, root_active,
              taken);

  a_active_map :
  assert property (@(posedge clk) disable iff (!rst_n) active_map == shadow_active)
  else $error("active bits of the leaves differ from the updates");

  // Settle on the earliest active leaf, the lowest index on a tie
  // The wrap-safe order holds while the active leaves' values lie within half the time range.
  a_root_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_end |-> root_active == expect_any
        && (!expect_any || root_leaf == expect_leaf && root_value == shadow_value[expect_leaf]))
  else $error("root active %0b leaf %0d value %h, expected active %0b leaf %0d value %h", $sampled(root_active),
              $sampled(root_leaf), $sampled(root_value), $sampled(expect_any), $sampled(expect_leaf),
              $sampled(shadow_value[expect_leaf]));

  // Hold the root while settled
  a_root_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_ready && ready_q && root_active |-> root_leaf == root_leaf_q && root_value == root_value_q)
  else $error("root changed while settled");

endmodule

bind kgw_can_egress_tree kgw_can_egress_tree_chk #(
    .LEAVES(LEAVES)
) u_tree_chk (
    .clk(clk),
    .rst_n(rst_n),
    .update_valid(update_valid),
    .update_ready(update_ready),
    .update_leaf(update_leaf),
    .update_active(update_active),
    .update_value(update_value),
    .root_valid(root_valid),
    .root_leaf(root_leaf),
    .root_value(root_value),
    .root_take(root_take),
    .root_active(root_active_q),
    .active_map(active_q)
);
