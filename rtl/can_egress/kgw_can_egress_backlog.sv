// CAN egress channel backlog

module kgw_can_egress_backlog
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,

  input  logic                     lookup_valid,
  input  logic [KEY_W-1:0]         lookup_key,

  input  logic                     join_valid,
  input  logic                     giveback_valid,
  input  frame_t                   job_frame,
  output logic                     job_ready,
  output logic                     busy,

  output logic                     ready_valid,
  output frame_t                   ready_frame,
  input  logic                     pop_valid,

  output logic [BACKLOG_W-1:0]     backlog_count,
  output logic                     holds_frames,
  output logic [KEY_COUNT_W-1:0]   key_count
);

  typedef enum logic [2:0] {
    JOB_IDLE   = 3'd0,
    JOB_CHAIN  = 3'd1,
    JOB_HEAD   = 3'd2,
    JOB_APPEND = 3'd3,
    JOB_WRITE  = 3'd4,
    JOB_WALK   = 3'd5
  } job_state_e;

  typedef enum logic [1:0] {
    FETCH_IDLE  = 2'd0,
    FETCH_CHAIN = 2'd1,
    FETCH_FRAME = 2'd2
  } fetch_state_e;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [KEY_INDEX_W-1:0] key_index_t;

  // Job and read-ahead state
  job_state_e job_state_q;
  logic job_giveback_q;
  logic job_hit_q;
  key_index_t job_index_q;
  frame_t job_frame_q;
  chain_t job_chain_q;
  time_t job_launch_q;
  time_t head_launch_q;
  logic result_hit_q;
  key_index_t result_index_q;
  logic update_sent_q;

  fetch_state_e fetch_state_q;
  logic fetch_valid_q;
  key_index_t fetch_leaf_q;
  chain_t fetch_chain_q;
  successor_t fetch_successor_q;
  frame_t fetch_frame_q;
  logic fetch_match;
  logic fetch_start;

  logic [BACKLOG_W-1:0] count_q;
  logic exchange_open_q;

  logic job_start;
  logic append_go;
  logic write_go;
  logic chain_ends;
  logic settled;

  // Key table, slot finder and winner tree
  logic result_valid;
  logic result_hit;
  key_index_t result_index;
  logic key_insert;
  logic key_insert_ready;
  key_index_t key_insert_index;
  logic key_remove;
  key_index_t key_remove_index;

  logic slot_free;
  slot_t slot_index;
  logic slot_take;
  logic slot_release;
  slot_t slot_release_index;
  // The backlog keeps its own frame count, which an exchange leaves unchanged
  // verilator lint_off UNUSEDSIGNAL
  logic [SLOT_W:0] slots_used;
  // verilator lint_on UNUSEDSIGNAL

  logic tree_update;
  logic tree_ready;
  key_index_t tree_leaf;
  logic tree_active;
  time_t tree_value;
  logic root_valid;
  key_index_t root_leaf;
  // The root's launch is carried in the read-ahead frame
  // verilator lint_off UNUSEDSIGNAL
  time_t root_value;
  // verilator lint_on UNUSEDSIGNAL
  logic root_take;

  kgw_can_egress_keys #(
    .KEYS(KEY_ENTRIES)
  ) u_keys (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_key(lookup_key),
    .result_valid(result_valid),
    .result_hit(result_hit),
    .result_index(result_index),
    .insert_valid(key_insert),
    .insert_key(id_key(job_frame_q.header.id, job_frame_q.header.ide)),
    .insert_ready(key_insert_ready),
    .insert_index(key_insert_index),
    .remove_valid(key_remove),
    .remove_index(key_remove_index),
    .key_count(key_count)
  );

  kgw_can_egress_free #(
    .ENTRIES(SLOTS),
    .GROUP_SIZE((SLOTS >= 32) ? 16 : SLOTS / 2)
  ) u_slots (
    .clk(clk),
    .rst_n(rst_n),
    .free_valid(slot_free),
    .free_index(slot_index),
    .take(slot_take),
    .release_valid(slot_release),
    .release_index(slot_release_index),
    .used_count(slots_used)
  );

  kgw_can_egress_tree #(
    .LEAVES(KEY_ENTRIES)
  ) u_tree (
    .clk(clk),
    .rst_n(rst_n),
    .update_valid(tree_update),
    .update_ready(tree_ready),
    .update_leaf(tree_leaf),
    .update_active(tree_active),
    .update_value(tree_value),
    .root_valid(root_valid),
    .root_leaf(root_leaf),
    .root_value(root_value),
    .root_take(root_take)
  );

  // Frame, chain and successor stores
  logic slot_read;
  slot_t slot_read_index;
  frame_t slot_data;
  logic slot_write;
  slot_t slot_write_index;
  frame_t slot_write_data;

  logic successor_read;
  successor_t successor_data;
  logic successor_write;
  slot_t successor_write_index;
  successor_t successor_write_data;

  logic chain_read;
  key_index_t chain_read_index;
  chain_t chain_data;
  logic chain_write;
  key_index_t chain_write_index;
  chain_t chain_write_data;

  kgw_ram_1r1w #(
    .DEPTH(SLOTS),
    .WIDTH($bits(frame_t))
  ) u_slot_ram (
    .clk(clk),
    .rd_en(slot_read),
    .rd_addr(slot_read_index),
    .rd_data(slot_data),
    .wr_en(slot_write),
    .wr_addr(slot_write_index),
    .wr_data(slot_write_data)
  );

  kgw_ram_1r1w #(
    .DEPTH(SLOTS),
    .WIDTH($bits(successor_t))
  ) u_successor_ram (
    .clk(clk),
    .rd_en(successor_read),
    .rd_addr(slot_read_index),
    .rd_data(successor_data),
    .wr_en(successor_write),
    .wr_addr(successor_write_index),
    .wr_data(successor_write_data)
  );

  kgw_ram_1r1w #(
    .DEPTH(KEY_ENTRIES),
    .WIDTH($bits(chain_t))
  ) u_chain_ram (
    .clk(clk),
    .rd_en(chain_read),
    .rd_addr(chain_read_index),
    .rd_data(chain_data),
    .wr_en(chain_write),
    .wr_addr(chain_write_index),
    .wr_data(chain_write_data)
  );

  // Keep the key table's answer for the job
  always_ff @(posedge clk) begin
    if (result_valid) begin
      result_hit_q <= result_hit;
      result_index_q <= result_index;
    end
  end

  // Start a job only with no read-ahead under way, as both read the chain store
  assign settled = tree_ready && !update_sent_q;
  assign job_start = (join_valid || giveback_valid) && job_ready;
  assign job_ready = (job_state_q == JOB_IDLE) && (fetch_state_q == FETCH_IDLE);

  assign append_go = (job_state_q == JOB_APPEND) && slot_free;
  assign write_go = (job_state_q == JOB_WRITE) && slot_free && settled && (job_hit_q || key_insert_ready);

  // Read ahead the first frame of the root's chain
  assign fetch_match = fetch_valid_q && (fetch_leaf_q == root_leaf);
  assign fetch_start = (fetch_state_q == FETCH_IDLE) && (job_state_q == JOB_IDLE) && !join_valid && !giveback_valid
                       && !pop_valid && root_valid && settled && !fetch_match;

  assign ready_valid = fetch_match && root_valid && settled && (job_state_q == JOB_IDLE) && (fetch_state_q == FETCH_IDLE);
  assign ready_frame = fetch_frame_q;
  assign chain_ends = fetch_chain_q.tail == fetch_chain_q.head;
  assign busy = (job_state_q != JOB_IDLE) || (fetch_state_q != FETCH_IDLE) || (root_valid && settled && !fetch_match);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state_q <= JOB_IDLE;
      fetch_state_q <= FETCH_IDLE;
      fetch_valid_q <= 1'b0;
      update_sent_q <= 1'b0;
      count_q <= '0;
      exchange_open_q <= 1'b0;
    end else begin
      update_sent_q <= tree_update;

      // Step the job
      unique case (job_state_q)
        JOB_IDLE: begin
          if (job_start) begin
            job_state_q <= result_hit_q ? JOB_CHAIN : JOB_WRITE;
          end else if (pop_valid) begin
            job_state_q <= JOB_WALK;
          end
        end
        JOB_CHAIN: begin
          job_state_q <= job_giveback_q ? JOB_HEAD : JOB_APPEND;
        end
        JOB_HEAD: begin
          job_state_q <= JOB_WRITE;
        end
        JOB_APPEND: begin
          if (append_go) begin
            job_state_q <= JOB_IDLE;
          end
        end
        JOB_WRITE: begin
          if (write_go) begin
            job_state_q <= JOB_WALK;
          end
        end
        JOB_WALK: begin
          if (settled) begin
            job_state_q <= JOB_IDLE;
          end
        end
        default: job_state_q <= JOB_IDLE;
      endcase

      // Step the read-ahead
      unique case (fetch_state_q)
        FETCH_IDLE: begin
          if (fetch_start) begin
            fetch_state_q <= FETCH_CHAIN;
            fetch_valid_q <= 1'b0;
          end
        end
        FETCH_CHAIN: begin
          fetch_state_q <= FETCH_FRAME;
        end
        FETCH_FRAME: begin
          fetch_state_q <= FETCH_IDLE;
          fetch_valid_q <= 1'b1;
        end
        default: fetch_state_q <= FETCH_IDLE;
      endcase
      // Drop the read-ahead when its chain loses its first frame or gets a new one
      if (pop_valid || (write_go && job_giveback_q && job_hit_q && job_index_q == fetch_leaf_q)) begin
        fetch_valid_q <= 1'b0;
      end

      // Count frames, with the entry given back standing in for the frame that will leave
      if (job_start && join_valid) begin
        count_q <= count_q + 1'b1;
      end else if (pop_valid && !exchange_open_q) begin
        count_q <= count_q - 1'b1;
      end
      if (job_start && giveback_valid) begin
        exchange_open_q <= 1'b1;
      end else if (pop_valid) begin
        exchange_open_q <= 1'b0;
      end
    end
  end

  // Hold the job's frame and what the stores return for it
  always_ff @(posedge clk) begin
    if (job_start) begin
      job_giveback_q <= giveback_valid;
      job_hit_q <= result_hit_q;
      job_index_q <= result_index_q;
      job_frame_q <= job_frame;
      job_launch_q <= job_frame.launch;
    end
    if (job_state_q == JOB_CHAIN) begin
      job_chain_q <= chain_data;
      // Take the later of the frame's launch and the chain's last, unless the frame is given back
      if (!job_giveback_q && !time_reached(job_frame_q.launch, chain_data.last)) begin
        job_launch_q <= chain_data.last;
      end
    end
    if (job_state_q == JOB_HEAD) begin
      head_launch_q <= slot_data.launch;
    end
  end

  // Read the chain store for a job or the read-ahead, and the slot stores for either
  always_comb begin
    chain_read = job_start && result_hit_q || fetch_start;
    chain_read_index = fetch_start ? root_leaf : result_index_q;
    slot_read = (job_state_q == JOB_CHAIN && job_giveback_q) || (fetch_state_q == FETCH_CHAIN);
    slot_read_index = chain_data.head;
    successor_read = fetch_state_q == FETCH_CHAIN;
  end

  // Capture the read-ahead
  always_ff @(posedge clk) begin
    if (fetch_start) begin
      fetch_leaf_q <= root_leaf;
    end
    if (fetch_state_q == FETCH_CHAIN) begin
      fetch_chain_q <= chain_data;
    end
    if (fetch_state_q == FETCH_FRAME) begin
      fetch_frame_q <= slot_data;
      fetch_successor_q <= successor_data;
    end
    // Follow an append to the chain read ahead
    if (append_go && fetch_valid_q && job_index_q == fetch_leaf_q) begin
      fetch_chain_q.tail <= slot_index;
      fetch_chain_q.last <= job_launch_q;
      if (fetch_chain_q.tail == fetch_chain_q.head) begin
        fetch_successor_q <= '{next: slot_index, launch: job_launch_q};
      end
    end
  end

  // Write the stores
  always_comb begin
    frame_t placed;
    placed = job_frame_q;
    placed.launch = job_launch_q;

    slot_take = append_go || write_go;
    slot_write = append_go || write_go;
    slot_write_index = slot_index;
    slot_write_data = placed;

    successor_write = append_go || (write_go && job_hit_q);
    successor_write_index = append_go ? job_chain_q.tail : slot_index;
    successor_write_data = append_go ? '{next: slot_index, launch: job_launch_q}
                                     : '{next: job_chain_q.head, launch: head_launch_q};

    key_insert = write_go && !job_hit_q;

    chain_write = append_go || write_go || (pop_valid && !chain_ends);
    if (pop_valid) begin
      chain_write_index = fetch_leaf_q;
      chain_write_data = '{head: fetch_successor_q.next, tail: fetch_chain_q.tail, last: fetch_chain_q.last};
    end else if (append_go) begin
      chain_write_index = job_index_q;
      chain_write_data = '{head: job_chain_q.head, tail: slot_index, last: job_launch_q};
    end else if (job_hit_q) begin
      chain_write_index = job_index_q;
      chain_write_data = '{head: slot_index, tail: job_chain_q.tail, last: job_chain_q.last};
    end else begin
      chain_write_index = key_insert_index;
      chain_write_data = '{head: slot_index, tail: slot_index, last: job_launch_q};
    end

    // Set the leaf of a new first frame, or clear it when the chain empties
    tree_update = write_go || pop_valid;
    root_take = pop_valid;
    if (pop_valid) begin
      tree_leaf = fetch_leaf_q;
      tree_active = !chain_ends;
      tree_value = chain_ends ? '0 : fetch_successor_q.launch;
    end else begin
      tree_leaf = job_hit_q ? job_index_q : key_insert_index;
      tree_active = 1'b1;
      tree_value = job_launch_q;
    end

    key_remove = pop_valid && chain_ends;
    key_remove_index = fetch_leaf_q;
    slot_release = pop_valid;
    slot_release_index = fetch_chain_q.head;
  end

  assign backlog_count = count_q;
  assign holds_frames = (count_q != '0) || exchange_open_q;

endmodule
