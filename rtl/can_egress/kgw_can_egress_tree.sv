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
  localparam int unsigned UPPER_W = LEAF_W - 1;

  if (LEAVES != (1 << LEAF_W) || LEAF_W < 3) begin : g_size_check
    $error("kgw_can_egress_tree needs a power of two of at least eight leaves");
  end

  // Node n has children 2n and 2n + 1, leaf i is node LEAVES + i, and the root is kept in flops.
  // The leaf values, the nodes just above the leaves and the nodes further up lie in three RAMs,
  // so that a walk reads the siblings of its three lowest levels in its first clock.
  typedef struct packed {
    time_t             value;
    logic [LEAF_W-1:0] leaf;
  } node_t;

  localparam int unsigned NODE_BITS = $bits(node_t);

  // Steps of a walk: fetch the lowest siblings, compare them, decide the three lowest levels, climb
  typedef enum logic [2:0] {
    WALK_IDLE   = 3'd0,
    WALK_FETCH  = 3'd1,
    WALK_COMPARE   = 3'd2,
    WALK_LOW = 3'd3,
    WALK_CLIMB  = 3'd4
  } walk_e;

  // Slots of the words that a sibling is compared with
  localparam int unsigned SLOT_PATH = 0;
  localparam int unsigned SLOT_LEAF_SIBLING = 1;
  localparam int unsigned SLOT_PARENT_SIBLING = 2;
  localparam int unsigned SLOT_PREVIOUS = 3;

  logic [LEAVES-1:0] active_q;
  logic [2*LEAVES-1:0] subtree_active;
  walk_e walk_q;
  logic [LEAF_W-1:0] leaf_q;
  logic [LEAF_W-1:0] node_q;
  logic [LEAF_W-1:0] level_q;
  logic [LEAF_W-1:0] mask_q;
  logic [NODE_W-1:0] fetch_node_q;
  node_t path_q;
  logic path_valid_q;
  time_t leaf_sibling_q;
  node_t parent_sibling_q;
  logic parent_sibling_any_q;
  logic parent_sibling_valid_q;
  node_t sibling_q;
  logic sibling_any_q;
  node_t previous_q;
  logic previous_valid_q;
  logic [2:0] low_wins_q;
  logic [3:0] slot_wins_q;
  logic [3:0] path_slot_q;
  node_t root_q;
  logic root_active_q;
  logic taken_q;
  logic [LEAF_W-1:0] taken_leaf_q;
  logic root_valid_q;

  logic busy;
  logic fetch;
  logic compare_low;
  logic decide_low;
  logic climb;
  logic accept;
  logic decide;
  logic last;
  logic upper_rd_en;
  logic [UPPER_W-1:0] upper_rd_addr;
  logic upper_wr_en;
  logic [UPPER_W-1:0] upper_wr_addr;
  node_t upper_wr_data;
  time_t leaf_rd_data;
  logic [NODE_BITS-1:0] bottom_rd_data;
  logic [NODE_BITS-1:0] upper_rd_data;
  logic sibling_left;
  logic sibling_valid;
  logic [2:0] low_wins;
  logic [3:0] slot_wins;
  logic leaf_sibling_valid;
  logic pick_leaf_sibling;
  logic pick_parent_sibling;
  logic pick_third_sibling;
  logic pick_previous;
  node_t level1_word;
  node_t level2_word;
  node_t chosen;
  logic chosen_valid;
  logic [3:0] chosen_slot;
  logic busy_next;
  logic root_active_next;
  logic taken_next;

  // Tell whether x wins over y, the left one on a tie
  function automatic logic wins_over(input time_t x, input time_t y, input logic x_left);
    return x_left ? time_reached(y, x) : !time_reached(x, y);
  endfunction

  // Decide the three lowest levels in one clock and each level above in a clock of its own
  // Every compare is registered, so a decision only selects among results of the clock before.
  assign busy = walk_q != WALK_IDLE;
  assign fetch = walk_q == WALK_FETCH;
  assign compare_low = walk_q == WALK_COMPARE;
  assign decide_low = walk_q == WALK_LOW;
  assign climb = walk_q == WALK_CLIMB;
  assign accept = update_valid && !busy;
  assign decide = decide_low || climb;
  assign last = decide_low ? (LEAF_W == 3) : (node_q >> 1) == LEAF_W'(1);

  // Note whether a node's subtree holds an active leaf
  // The walk uses a word only while this holds, as the walk that set the leaf wrote the word. A
  // word never written reads as unknown in four-state simulation, and this bit is known from reset.
  always_comb begin
    subtree_active = '0;
    subtree_active[2*LEAVES-1:LEAVES] = active_q;
    for (int node = LEAVES - 1; node >= 1; node--) begin
      subtree_active[node] = subtree_active[2*node] || subtree_active[2*node+1];
    end
  end

  // Read the siblings of the leaf, its parent and its grandparent as the update is accepted
  kgw_ram_1r1w #(
      .DEPTH(LEAVES),
      .WIDTH(TIME_W)
  ) u_leaf_ram (
      .clk(clk),
      .rd_en(accept),
      .rd_addr(update_leaf ^ LEAF_W'(1)),
      .rd_data(leaf_rd_data),
      .wr_en(fetch),
      .wr_addr(leaf_q),
      .wr_data(path_q.value)
  );

  kgw_ram_1r1w #(
      .DEPTH(LEAVES / 2),
      .WIDTH(NODE_BITS)
  ) u_bottom_ram (
      .clk(clk),
      .rd_en(accept),
      .rd_addr(update_leaf[LEAF_W-1:1] ^ UPPER_W'(1)),
      .rd_data(bottom_rd_data),
      .wr_en(decide_low),
      .wr_addr(leaf_q[LEAF_W-1:1]),
      .wr_data(level1_word)
  );

  // Read the siblings further up one a clock
  always_comb begin
    if (accept) begin
      upper_rd_en = 1'b1;
      upper_rd_addr = UPPER_W'({1'b1, update_leaf} >> 2) ^ UPPER_W'(1);
    end else begin
      upper_rd_en = busy && fetch_node_q[NODE_W-1:2] != '0;
      upper_rd_addr = UPPER_W'(fetch_node_q >> 1) ^ UPPER_W'(1);
    end
  end

  // Write the grandparent's winner as it is decided, like the parent's, and each later path node a
  // clock after, so that every write is done by the clock that settles the walk
  always_comb begin
    upper_wr_en = decide;
    if (decide_low) begin
      upper_wr_addr = UPPER_W'({1'b1, leaf_q} >> 2);
      upper_wr_data = level2_word;
    end else begin
      upper_wr_addr = UPPER_W'(node_q);
      upper_wr_data = path_q;
    end
  end

  kgw_ram_1r1w #(
      .DEPTH(LEAVES / 2),
      .WIDTH(NODE_BITS)
  ) u_upper_ram (
      .clk(clk),
      .rd_en(upper_rd_en),
      .rd_addr(upper_rd_addr),
      .rd_data(upper_rd_data),
      .wr_en(upper_wr_en),
      .wr_addr(upper_wr_addr),
      .wr_data(upper_wr_data)
  );

  // Register the siblings as they arrive
  always_ff @(posedge clk) begin
    if (upper_rd_en) begin
      fetch_node_q <= NODE_W'(upper_rd_addr);
    end
    if (fetch) begin
      leaf_sibling_q <= leaf_rd_data;
      parent_sibling_q <= node_t'(bottom_rd_data);
      parent_sibling_any_q <= subtree_active[NODE_W'({1'b1, leaf_q} >> 1) ^ NODE_W'(1)];
    end
    if (busy) begin
      sibling_q <= node_t'(upper_rd_data);
      sibling_any_q <= subtree_active[fetch_node_q];
      previous_q <= sibling_q;
      previous_valid_q <= sibling_valid;
      slot_wins_q <= slot_wins;
    end
    if (compare_low) begin
      low_wins_q <= low_wins;
      parent_sibling_valid_q <= parent_sibling_any_q && active_q[parent_sibling_q.leaf]
                                && ((parent_sibling_q.leaf ^ leaf_q ^ LEAF_W'(2)) & ~LEAF_W'(1)) == '0;
    end
  end

  // Judge the sibling's winner
  // A word counts only while its leaf is active and lies in the sibling's subtree, so the RAMs
  // need no clearing after reset.
  assign sibling_valid = sibling_any_q && active_q[sibling_q.leaf]
                         && ((sibling_q.leaf ^ leaf_q ^ level_q) & mask_q) == '0;
  assign sibling_left = |(leaf_q & level_q);

  // Compare the siblings of the leaf and its parent with the leaf and with each other
  assign low_wins[0] = wins_over(leaf_sibling_q, path_q.value, leaf_q[0]);
  assign low_wins[1] = wins_over(parent_sibling_q.value, path_q.value, leaf_q[1]);
  assign low_wins[2] = wins_over(parent_sibling_q.value, leaf_sibling_q, leaf_q[1]);

  // Compare the sibling with every word that can be the path's winner when it is decided
  assign slot_wins[SLOT_PATH] = wins_over(sibling_q.value, path_q.value, sibling_left);
  assign slot_wins[SLOT_LEAF_SIBLING] = wins_over(sibling_q.value, leaf_sibling_q, sibling_left);
  assign slot_wins[SLOT_PARENT_SIBLING] = wins_over(sibling_q.value, parent_sibling_q.value, sibling_left);
  assign slot_wins[SLOT_PREVIOUS] = wins_over(sibling_q.value, previous_q.value, sibling_left);

  // Decide the three lowest levels at once
  // A sibling wins over the path's winner when it wins over every valid word below it.
  assign leaf_sibling_valid = active_q[leaf_q ^ LEAF_W'(1)];
  assign pick_leaf_sibling = leaf_sibling_valid && (!path_valid_q || low_wins_q[0]);
  assign pick_parent_sibling = parent_sibling_valid_q && (!path_valid_q || low_wins_q[1])
                               && (!leaf_sibling_valid || low_wins_q[2]);
  assign pick_third_sibling = previous_valid_q && (!path_valid_q || slot_wins_q[SLOT_PATH])
                              && (!leaf_sibling_valid || slot_wins_q[SLOT_LEAF_SIBLING])
                              && (!parent_sibling_valid_q || slot_wins_q[SLOT_PARENT_SIBLING]);
  assign level1_word = pick_leaf_sibling ? '{value: leaf_sibling_q, leaf: leaf_q ^ LEAF_W'(1)} : path_q;
  assign level2_word = pick_parent_sibling ? parent_sibling_q : level1_word;

  // Decide one level from the result against the word that won below it
  assign pick_previous = previous_valid_q && (!path_valid_q || |(slot_wins_q & path_slot_q));

  always_comb begin
    if (decide_low) begin
      chosen = pick_third_sibling ? previous_q : level2_word;
      chosen_valid = path_valid_q || leaf_sibling_valid || parent_sibling_valid_q || previous_valid_q;
      if (pick_third_sibling) begin
        chosen_slot = 4'(1 << SLOT_PREVIOUS);
      end else if (pick_parent_sibling) begin
        chosen_slot = 4'(1 << SLOT_PARENT_SIBLING);
      end else if (pick_leaf_sibling) begin
        chosen_slot = 4'(1 << SLOT_LEAF_SIBLING);
      end else begin
        chosen_slot = 4'(1 << SLOT_PATH);
      end
    end else begin
      chosen = pick_previous ? previous_q : path_q;
      chosen_valid = path_valid_q || previous_valid_q;
      chosen_slot = pick_previous ? 4'(1 << SLOT_PREVIOUS) : 4'(1 << SLOT_PATH);
    end
  end

  // Step the walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_q <= WALK_IDLE;
    end else begin
      unique case (walk_q)
        WALK_IDLE: begin
          if (accept) begin
            walk_q <= WALK_FETCH;
          end
        end
        WALK_FETCH: walk_q <= WALK_COMPARE;
        WALK_COMPARE: walk_q <= WALK_LOW;
        WALK_LOW, WALK_CLIMB: begin
          if (last) begin
            walk_q <= WALK_IDLE;
          end else begin
            walk_q <= WALK_CLIMB;
          end
        end
        default: walk_q <= WALK_IDLE;
      endcase
    end
    if (accept) begin
      leaf_q <= update_leaf;
      node_q <= LEAF_W'({1'b1, update_leaf} >> 3);
      level_q <= LEAF_W'(4);
      mask_q <= ~LEAF_W'(3);
      path_q <= '{value: update_value, leaf: update_leaf};
      path_valid_q <= update_active;
    end else begin
      if (busy && !fetch) begin
        level_q <= level_q << 1;
        mask_q <= mask_q << 1;
      end
      if (climb) begin
        node_q <= node_q >> 1;
      end
      if (decide) begin
        path_q <= chosen;
        path_valid_q <= chosen_valid;
        path_slot_q <= chosen_slot;
      end
    end
  end

  assign busy_next = accept || (busy && !(decide && last));

  // Keep the active bits of the leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (accept) begin
      active_q[update_leaf] <= update_active;
    end
  end

  // Take the root from the last decision
  // A taken root stays hidden until the walk of its own leaf ends.
  always_comb begin
    root_active_next = root_active_q;
    taken_next = taken_q;
    if (decide && last) begin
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
    if (decide && last) begin
      root_q <= chosen;
    end
    if (root_take && root_valid_q) begin
      taken_leaf_q <= root_q.leaf;
    end
  end

  assign update_ready = !busy;
  assign root_valid = root_valid_q;
  assign root_leaf = root_q.leaf;
  assign root_value = root_q.value;

endmodule
