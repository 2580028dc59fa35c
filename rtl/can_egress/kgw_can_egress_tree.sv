// CAN egress backlog winner tree

module kgw_can_egress_tree
  import kgw_pkg::*;
#(
    parameter int unsigned LEAVES = 256
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      update_valid,
    output logic                      update_ready,
    input  logic [$clog2(LEAVES)-1:0] update_leaf,
    input  logic                      update_active,
    input  time_t                     update_value,
    output logic                      root_valid,
    output logic [$clog2(LEAVES)-1:0] root_leaf,
    output time_t                     root_value,
    input  logic                      root_take
);

  localparam int unsigned LEAF_W = $clog2(LEAVES);
  localparam int unsigned NODE_W = LEAF_W + 1;

  if (LEAVES != (1 << LEAF_W) || LEAF_W < 2) begin : g_size_check
    $error("kgw_can_egress_tree needs a power of two of at least four leaves");
  end

  // Heap word: leaf at node LEAVES + leaf, children of node n at 2n and 2n + 1, root in flops
  typedef struct packed {
    time_t             value;
    logic [LEAF_W-1:0] leaf;
  } node_t;

  localparam int unsigned NODE_BITS = $bits(node_t);

  logic [LEAVES-1:0] active_q;
  logic [2*LEAVES-1:0] subtree_active;
  logic sibling_any_q;
  logic sibling_any;
  logic busy_q;
  logic [LEAF_W-1:0] leaf_q;
  logic [NODE_W-1:0] walk_node_q;
  logic [LEAF_W-1:0] level_q;
  logic [LEAF_W-1:0] mask_q;
  node_t path_q;
  logic path_valid_q;
  node_t root_q;
  logic root_active_q;
  logic taken_q;
  logic [LEAF_W-1:0] taken_leaf_q;
  logic root_valid_q;

  logic accept;
  logic last;
  logic rd_en;
  logic [NODE_W-1:0] rd_addr;
  logic [NODE_BITS-1:0] rd_data;
  node_t sibling;
  logic sibling_valid;
  logic sibling_earlier;
  logic pick_sibling;
  node_t chosen;
  logic chosen_valid;
  logic busy_next;
  logic root_active_next;
  logic taken_next;

  assign accept = update_valid && !busy_q;
  assign last = level_q[LEAF_W-1];

  // Read the sibling of each node on the path, the leaf's own sibling first
  assign rd_en = accept || (busy_q && !last);
  assign rd_addr = accept ? {1'b1, update_leaf ^ LEAF_W'(1)} : (walk_node_q >> 1) ^ NODE_W'(1);

  // Note whether the sibling's subtree holds an active leaf
  // The walk uses a word only while this holds, as the walk that set the leaf wrote the word. A
  // word never written reads as unknown in four-state simulation, and this bit is known from reset.
  always_comb begin
    subtree_active = '0;
    subtree_active[2*LEAVES-1:LEAVES] = active_q;
    for (int node = LEAVES - 1; node >= 1; node--) begin
      subtree_active[node] = subtree_active[2*node] || subtree_active[2*node+1];
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q && !last) begin
      sibling_any_q <= subtree_active[(walk_node_q >> 1) ^ NODE_W'(1)];
    end
  end

  assign sibling_any = level_q[0] ? active_q[leaf_q ^ LEAF_W'(1)] : sibling_any_q;

  kgw_ram_1r1w #(
      .DEPTH(2 * LEAVES),
      .WIDTH(NODE_BITS)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(busy_q),
      .wr_addr(walk_node_q),
      .wr_data(path_q)
  );

  // Judge the sibling's winner
  // A word counts only while its leaf is active and lies in the sibling's subtree, so the RAM
  // needs no clearing after reset.
  assign sibling = node_t'(rd_data);
  assign sibling_valid = sibling_any && active_q[sibling.leaf]
                         && ((sibling.leaf ^ leaf_q ^ level_q) & mask_q) == '0;

  // Keep the earlier of the two, the left one on a tie
  always_comb begin
    if (walk_node_q[0]) begin
      sibling_earlier = time_reached(path_q.value, sibling.value);
    end else begin
      sibling_earlier = !time_reached(sibling.value, path_q.value);
    end
    pick_sibling = sibling_valid && (!path_valid_q || sibling_earlier);
    chosen = pick_sibling ? sibling : path_q;
    chosen_valid = path_valid_q || sibling_valid;
  end

  // Walk one level a clock, writing each path node a clock after its compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_next;
    end
    if (accept) begin
      leaf_q <= update_leaf;
      walk_node_q <= {1'b1, update_leaf};
      level_q <= LEAF_W'(1);
      mask_q <= '1;
      path_q <= '{value: update_value, leaf: update_leaf};
      path_valid_q <= update_active;
    end else if (busy_q) begin
      walk_node_q <= walk_node_q >> 1;
      level_q <= level_q << 1;
      mask_q <= mask_q << 1;
      path_q <= chosen;
      path_valid_q <= chosen_valid;
    end
  end

  assign busy_next = accept || (busy_q && !last);

  // Keep the active bits of the leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (accept) begin
      active_q[update_leaf] <= update_active;
    end
  end

  // Take the root from the last compare
  // A taken root stays hidden until the walk of its own leaf ends.
  always_comb begin
    root_active_next = root_active_q;
    taken_next = taken_q;
    if (busy_q && last) begin
      root_active_next = chosen_valid;
      if (taken_q && leaf_q == taken_leaf_q) begin
        taken_next = 1'b0;
      end
    end else if (root_take && root_valid_q) begin
      taken_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_active_q <= 1'b0;
      taken_q <= 1'b0;
      root_valid_q <= 1'b0;
    end else begin
      root_active_q <= root_active_next;
      taken_q <= taken_next;
      root_valid_q <= !busy_next && root_active_next && !taken_next;
    end
    if (busy_q && last) begin
      root_q <= chosen;
    end
    if (root_take && root_valid_q) begin
      taken_leaf_q <= root_q.leaf;
    end
  end

  assign update_ready = !busy_q;
  assign root_valid = root_valid_q;
  assign root_leaf = root_q.leaf;
  assign root_value = root_q.value;

endmodule
