// CAN egress winner tree proof harness

module kgw_can_egress_tree_formal
  import kgw_pkg::*;
#(
`ifdef TREE_16
    parameter int unsigned LEAVES = 16
`else
    parameter int unsigned LEAVES = 8
`endif
) (
    input logic                      clk,
    input logic                      reset_request,
    input logic                      update_valid,
    input logic [$clog2(LEAVES)-1:0] update_leaf,
    input logic                      update_active,
    input time_t                     update_value,
    input logic                      root_take,
    input time_t                     window_base
);

  localparam int unsigned LEAF_W = $clog2(LEAVES);
  localparam int unsigned NODES = 2 * LEAVES;

  typedef struct packed {
    time_t             value;
    logic [LEAF_W-1:0] leaf;
  } node_t;

  logic rst_n;
  logic update_ready;
  logic root_valid;
  logic [LEAF_W-1:0] root_leaf;
  time_t root_value;

  kgw_can_egress_tree #(
      .LEAVES(LEAVES)
  ) u_tree (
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
      .root_take(root_take)
  );

  // Reset in the first clock, and at any later clock
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock <= 1'b0;
  end

  assign rst_n = !first_clock && !reset_request;

  // Read the heap from the tree's three RAMs, and the active bits
  // Leaf words hold the value alone, and nodes 0 and 1 are never stored.
  node_t word[NODES];
  logic [LEAVES-1:0] active;
  logic settled;

  always_comb begin
    word[0] = '0;
    word[1] = '0;
    for (int node = 2; node < LEAVES / 2; node++) begin
      word[node] = node_t'(u_tree.u_upper_ram.g_flops.mem[node]);
    end
    for (int node = LEAVES / 2; node < LEAVES; node++) begin
      word[node] = node_t'(u_tree.u_bottom_ram.g_flops.mem[node-LEAVES/2]);
    end
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      word[LEAVES+leaf] = '{value: u_tree.u_leaf_ram.g_flops.mem[leaf], leaf: LEAF_W'(leaf)};
    end
  end

  assign active = u_tree.active_q;
  assign settled = rst_n && update_ready;

  // Tell whether a leaf lies in the subtree of a node
  function automatic logic in_subtree(input int leaf, input int node);
    logic found;
    found = 1'b0;
    for (int level = 0; level <= LEAF_W; level++) begin
      if (((LEAVES + leaf) >> level) == node) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Update only when settled, take only a valid root
  always_comb begin
    if (update_valid) begin
      assume (update_ready);
    end
    if (root_take) begin
      assume (root_valid);
    end
  end

  // Keep the active leaves within half the time range of some base, as the wrap-safe order needs
  always_comb begin
    if (settled) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        if (active[leaf] && !(update_valid && update_leaf == LEAF_W'(leaf))) begin
          assume (time_reached(word[LEAVES + leaf].value, window_base));
        end
      end
      if (update_valid && update_active) begin
        assume (time_reached(update_value, window_base));
      end
    end
  end

  // Find the earliest active leaf, the lowest index on a tie
  logic expect_any;
  logic [LEAF_W-1:0] expect_leaf;
  time_t expect_value;

  always_comb begin
    expect_any = 1'b0;
    expect_leaf = '0;
    expect_value = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      if (active[leaf] && (!expect_any || !time_reached(word[LEAVES + leaf].value, expect_value))) begin
        expect_any = 1'b1;
        expect_leaf = LEAF_W'(leaf);
        expect_value = word[LEAVES + leaf].value;
      end
    end
  end

  // Judge every word as the tree does, and the winner that its two children give
  logic [NODES-1:0] counts;
  logic [NODES-1:0] child_any;
  node_t child_winner[NODES];

  always_comb begin
    counts = '0;
    for (int node = 1; node < NODES; node++) begin
      counts[node] = active[word[node].leaf] && in_subtree(int'(word[node].leaf), node);
    end
    for (int node = 0; node < NODES; node++) begin
      child_winner[node] = '0;
    end
    child_any = '0;
    for (int node = 1; node < LEAVES; node++) begin
      child_any[node] = counts[2 * node] || counts[2 * node + 1];
      if (counts[2 * node + 1] && (!counts[2 * node]
          || !time_reached(word[2 * node + 1].value, word[2 * node].value))) begin
        child_winner[node] = word[2 * node + 1];
      end else begin
        child_winner[node] = word[2 * node];
      end
    end
  end

  // Follow the taken root from the ports: hidden from the take until the walk of its leaf ends
  logic ready_before;
  logic [LEAF_W-1:0] walk_leaf;
  logic taken;
  logic [LEAF_W-1:0] taken_leaf;
  logic taken_cleared;

  assign taken_cleared = settled && !ready_before && taken && walk_leaf == taken_leaf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_before <= 1'b1;
      taken <= 1'b0;
    end else begin
      ready_before <= update_ready;
      if (root_take) begin
        taken <= 1'b1;
        taken_leaf <= root_leaf;
      end else if (taken_cleared) begin
        taken <= 1'b0;
      end
    end
    if (update_valid) begin
      walk_leaf <= update_leaf;
    end
  end

`ifdef PROVE_TREE
  // Offer the root only while settled, active and not taken
  always_comb begin
    if (rst_n && !first_clock) begin
      assert (root_valid == (settled && u_tree.root_active_q && !(taken && !taken_cleared)));
      assert ((taken && !taken_cleared) == u_tree.taken_q);
      if (u_tree.taken_q) begin
        assert (taken_leaf == u_tree.taken_leaf_q);
      end
      if (!update_ready) begin
        assert (walk_leaf == u_tree.leaf_q && ready_before == u_tree.fetch);
      end
    end
  end

  // When settled, the root is the earliest active leaf
  always_comb begin
    if (settled && !first_clock) begin
      assert (u_tree.root_active_q == expect_any);
      if (expect_any) begin
        assert (root_leaf == expect_leaf);
        assert (root_value == expect_value);
      end
    end
  end

  // When settled, every node holds the winner of its children
  // These make the induction hold: the root and each node below it agree with their children.
  always_comb begin
    if (settled && !first_clock) begin
      for (int node = 2; node < LEAVES; node++) begin
        assert (counts[node] == child_any[node]);
        if (child_any[node]) begin
          assert (word[node] == child_winner[node]);
        end
      end
      assert (u_tree.root_active_q == child_any[1]);
      if (child_any[1]) begin
        assert (u_tree.root_q == child_winner[1]);
      end
    end
  end
`endif

`ifdef REACH
  // Reach a root among three active leaves that ties with another, and a root after a take
  int unsigned active_count;
  logic tie_at_root;
  logic took_before;

  always_comb begin
    active_count = 0;
    tie_at_root = 1'b0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      active_count += int'(active[leaf]);
      if (active[leaf] && LEAF_W'(leaf) != root_leaf && word[LEAVES + leaf].value == root_value) begin
        tie_at_root = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      took_before <= 1'b0;
    end else if (root_take) begin
      took_before <= 1'b1;
    end
  end

  always_comb begin
    if (!first_clock) begin
      cover (root_valid && active_count >= 3 && tie_at_root);
      cover (root_valid && took_before && active_count >= 2);
      cover (root_valid && root_leaf == LEAF_W'(LEAVES - 1) && active_count >= 2);
    end
  end
`endif

endmodule
