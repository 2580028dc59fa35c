// CAN egress channel backlog

module kgw_can_egress_backlog
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  time_t                    now,
  input  time_t                    now_ahead,
  input  logic [BACKLOG_W-1:0]     limit,

  input  logic                     probe_valid,
  input  logic [KEY_W-1:0]         probe_key,
  output logic                     filter_hit,
  output time_t                    filter_launch,

  input  logic                     early_valid,
  input  time_t                    early_launch,
  input  logic                     early_from_filter,

  input  logic                     join_pending,
  input  logic                     join_valid,
  input  logic                     join_due,
  output logic                     join_accept,
  input  logic                     giveback_staged,
  input  logic                     giveback_valid,
  input  frame_t                   stage_frame,
  input  logic                     pop_valid,

  output logic [BACKLOG_W-1:0]     backlog_count,
  output logic [LISTS_W-1:0]       lists_used,
  output logic                     earliest_soon,
  output time_t                    earliest_launch,
  output logic                     ready_valid,
  output frame_t                   ready_frame,
  output logic                     job_busy,

  output logic                     job_valid,
  output cell_t                    job_handle,
  output cell_t                    job_next,
  input  logic                     job_ack,

  output logic                     read_request_valid,
  output cell_t                    read_request_handle,
  input  logic                     read_request_accept,
  input  logic                     read_data_valid,
  // Only the record header of the first cell is read here.
  // verilator lint_off UNUSEDSIGNAL
  input  logic [CELL_BITS-1:0]     read_data,
  // verilator lint_on UNUSEDSIGNAL

  output logic                     link_request_valid,
  output cell_t                    link_request_handle,
  input  logic                     link_request_accept,
  input  logic                     link_data_valid,
  input  cell_t                    link_data
);

  localparam int unsigned PAIRS = 3;

  typedef enum logic [1:0] {
    FETCH_IDLE  = 2'd0,
    FETCH_WAIT  = 2'd1,
    FETCH_READY = 2'd2
  } fetch_state_e;

  list_t [LIST_COUNT-1:0] list_q;
  list_t [LIST_COUNT-1:0] list_next;
  logic [LIST_COUNT-1:0] reached_q;
  logic [LISTS_W-1:0] used_q;
  logic [BACKLOG_W-1:0] count_q;
  logic exchange_open_q;
  logic soon_q;

  logic [HASH_BUCKETS-1:0][BACKLOG_W-1:0] filter_count_q;
  time_t [HASH_BUCKETS-1:0] filter_launch_q;
  logic [HASH_BUCKETS-1:0][KEY_W-1:0] filter_key_q;
  logic [HASH_BUCKETS-1:0] filter_mixed_q;
  logic [HASH_W-1:0] probe_bucket_q;
  logic [KEY_W-1:0] probe_key_q;
  logic filter_hit_q;
  logic filter_nonzero_q;
  logic filter_same_key_q;
  logic filter_mixed_out_q;
  time_t filter_launch_out_q;

  logic [PAIRS-1:0] pair_pending_q;
  cell_t [PAIRS-1:0] pair_handle_q;
  cell_t [PAIRS-1:0] pair_next_q;
  logic [PAIRS-1:0] pair_first;

  fetch_state_e fetch_state_q;
  logic fetch_stale_q;
  logic header_arrived_q;
  logic header_issued_q;
  logic link_outstanding_q;
  logic [1:0] links_arrived_q;
  can_header_t fetch_header_q;
  logic [1:0] fetch_count_q;
  cell_t [FRAME_CELLS:0] chain_q;
  logic fetch_restart;
  logic fetch_done;
  logic link_request_q;
  logic link_hazard;

  // Look up the filter entry of the probe over two clocks
  // The probe holds still until its operation is applied, so the second clock may read it any time.
  always_ff @(posedge clk) begin
    if (probe_valid) begin
      probe_bucket_q <= key_hash(probe_key);
      probe_key_q <= probe_key;
    end
    filter_hit_q <= filter_count_q[probe_bucket_q] != '0
                    && (filter_mixed_q[probe_bucket_q] || filter_key_q[probe_bucket_q] == probe_key_q);
    filter_nonzero_q <= filter_count_q[probe_bucket_q] != '0;
    filter_same_key_q <= filter_key_q[probe_bucket_q] == probe_key_q;
    filter_mixed_out_q <= filter_mixed_q[probe_bucket_q];
    filter_launch_out_q <= filter_launch_q[probe_bucket_q];
  end

  assign filter_hit = filter_hit_q;
  assign filter_launch = filter_launch_out_q;

  // Mark lists whose launch has been reached
  always_ff @(posedge clk) begin
    for (int g = 0; g < LIST_COUNT; g++) begin
      reached_q[g] <= list_q[g].valid && time_reached(now, list_q[g].launch);
    end
    soon_q <= list_q[0].valid && time_reached(now_ahead, list_q[0].launch);
  end

  // Place a joining or given-back frame
  // The header of a placed frame stays in its first cell.
  // verilator lint_off UNUSEDSIGNAL
  frame_t place_frame;
  // verilator lint_on UNUSEDSIGNAL
  logic [LIST_COUNT-1:0] match;
  logic [LIST_COUNT-1:0] launch_before;
  logic [LIST_COUNT-1:0] own_match_q;
  logic [LIST_COUNT-1:0] own_before_q;
  logic [LIST_COUNT-1:0] filter_match_q;
  logic [LIST_COUNT-1:0] filter_before_q;
  logic from_filter_q;
  logic filter_not_later_q;
  logic [LIST_COUNT-1:0] latest_reached;
  logic [LIST_COUNT-1:0] target;
  logic use_reached;
  logic place_append;
  logic place_open;
  list_t target_list;
  cell_t place_last;

  assign place_frame = stage_frame;
  assign place_last = (place_frame.cell_count == 2'd3) ? place_frame.cells[2] :
                      (place_frame.cell_count == 2'd2) ? place_frame.cells[1] : place_frame.cells[0];

  // Compare the placed launch with the lists a clock ahead
  // The channel has one operation in flight, so nothing changes the lists or the filter between its
  // third stage and its apply, and the compares are registered there. Both launches that the frame
  // can take are compared, and the filter's registered choice picks the result.
  always_ff @(posedge clk) begin
    if (early_valid) begin
      for (int g = 0; g < LIST_COUNT; g++) begin
        own_match_q[g] <= list_q[g].valid && list_q[g].launch == early_launch;
        own_before_q[g] <= list_q[g].valid && time_reached(early_launch, list_q[g].launch);
        filter_match_q[g] <= list_q[g].valid && list_q[g].launch == filter_launch_out_q;
        filter_before_q[g] <= list_q[g].valid && time_reached(filter_launch_out_q, list_q[g].launch);
      end
      from_filter_q <= early_from_filter;
      filter_not_later_q <= time_reached(filter_launch_out_q, early_launch);
    end
  end

  always_comb begin
    match = from_filter_q ? filter_match_q : own_match_q;
    launch_before = from_filter_q ? filter_before_q : own_before_q;
    for (int g = 0; g < LIST_COUNT; g++) begin
      latest_reached[g] = reached_q[g] && (g == LIST_COUNT - 1 || !reached_q[(g + 1) % LIST_COUNT]);
    end
    // Decide the target from the waiting join. Only its apply, which waits on the stall, then comes late.
    use_reached = join_pending && join_due && (|reached_q);
    target = use_reached ? latest_reached : match;
    place_append = |target;
    place_open = !place_append && (used_q != LISTS_W'(LIST_COUNT));
    target_list = '0;
    for (int g = 0; g < LIST_COUNT; g++) begin
      target_list = target_list | ({$bits(list_t){target[g]}} & list_q[g]);
    end
  end

  assign join_accept = join_valid && (count_q < limit) && (place_append || place_open);

  // Update the lists
  // The placed and popped lists are formed from registers and the staged operation alone, and the
  // late place_go only picks between them. The give-back selects use the staged give-back, which
  // equals the applied one whenever place_go is high.
  logic place_go;
  list_t opened;
  list_t [LIST_COUNT-1:0] list_placed;
  list_t [LIST_COUNT-1:0] list_popped;

  assign place_go = join_accept || giveback_valid;
  assign opened = '{valid: 1'b1, launch: place_frame.launch, head: place_frame.cells[0], tail: place_last, count: BACKLOG_W'(1)};

  always_comb begin
    list_placed = list_q;
    if (place_append) begin
      for (int g = 0; g < LIST_COUNT; g++) begin
        if (target[g]) begin
          list_placed[g].count = list_q[g].count + 1'b1;
          if (giveback_staged) begin
            list_placed[g].head = place_frame.cells[0];
          end else begin
            list_placed[g].tail = place_last;
          end
        end
      end
    end else begin
      for (int g = 0; g < LIST_COUNT; g++) begin
        if (launch_before[g]) begin
          list_placed[g] = list_q[g];
        end else if (g == 0 || launch_before[(g + LIST_COUNT - 1) % LIST_COUNT]) begin
          list_placed[g] = opened;
        end else begin
          list_placed[g] = list_q[(g + LIST_COUNT - 1) % LIST_COUNT];
        end
      end
    end
  end

  always_comb begin
    list_popped = list_q;
    if (list_q[0].count == BACKLOG_W'(1)) begin
      for (int g = 0; g < LIST_COUNT - 1; g++) begin
        list_popped[g] = list_q[g + 1];
      end
      list_popped[LIST_COUNT-1].valid = 1'b0;
    end else begin
      list_popped[0].count = list_q[0].count - 1'b1;
      list_popped[0].head = chain_q[fetch_count_q];
    end
  end

  // Pick the next lists
  always_comb begin
    if (place_go) begin
      list_next = list_placed;
    end else if (pop_valid) begin
      list_next = list_popped;
    end else begin
      list_next = list_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < LIST_COUNT; g++) begin
        list_q[g].valid <= 1'b0;
      end
      used_q <= '0;
      count_q <= '0;
      exchange_open_q <= 1'b0;
    end else begin
      list_q <= list_next;
      if (place_go && !place_append) begin
        used_q <= used_q + 1'b1;
      end else if (pop_valid && list_q[0].count == BACKLOG_W'(1)) begin
        used_q <= used_q - 1'b1;
      end
      // Count an exchange as one step
      // The entry given back takes over the count of the head frame, which the refill that follows
      // takes to the queue, so the count never passes the limit in an exchange.
      if (place_go && !giveback_staged) begin
        count_q <= count_q + 1'b1;
      end else if (pop_valid && !exchange_open_q) begin
        count_q <= count_q - 1'b1;
      end
      if (giveback_valid) begin
        exchange_open_q <= 1'b1;
      end else if (pop_valid) begin
        exchange_open_q <= 1'b0;
      end
    end
  end

  // Count backlog frames per hash
  // Every operation probes the filter with its own key, and nothing else changes the entry before
  // the operation is applied, so the update works from the registered probe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_count_q <= '0;
      filter_mixed_q <= '0;
    end else if (place_go) begin
      filter_count_q[probe_bucket_q] <= filter_count_q[probe_bucket_q] + 1'b1;
      filter_mixed_q[probe_bucket_q] <= filter_nonzero_q && (filter_mixed_out_q || !filter_same_key_q);
    end else if (pop_valid) begin
      filter_count_q[probe_bucket_q] <= filter_count_q[probe_bucket_q] - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (place_go) begin
      if (!filter_nonzero_q || !(from_filter_q || filter_not_later_q)) begin
        filter_launch_q[probe_bucket_q] <= place_frame.launch;
      end
      if (!filter_nonzero_q) begin
        filter_key_q[probe_bucket_q] <= probe_key_q;
      end
    end
  end

  // Queue the link writes of a placed frame
  always_comb begin
    pair_first = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (pair_pending_q[p] && pair_first == '0) begin
        pair_first[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_pending_q <= '0;
    end else if (place_go) begin
      pair_pending_q[0] <= place_frame.cell_count >= 2'd2;
      pair_pending_q[1] <= place_frame.cell_count == 2'd3;
      pair_pending_q[2] <= place_append;
    end else if (job_ack) begin
      pair_pending_q <= pair_pending_q & ~pair_first;
    end
  end

  always_ff @(posedge clk) begin
    if (place_go) begin
      pair_handle_q[0] <= place_frame.cells[0];
      pair_next_q[0] <= place_frame.cells[1];
      pair_handle_q[1] <= place_frame.cells[1];
      pair_next_q[1] <= place_frame.cells[2];
      pair_handle_q[2] <= giveback_staged ? place_last : target_list.tail;
      pair_next_q[2] <= giveback_staged ? target_list.head : place_frame.cells[0];
    end
  end

  assign job_busy = |pair_pending_q;
  assign job_valid = |pair_pending_q;
  always_comb begin
    job_handle = '0;
    job_next = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (pair_first[p]) begin
        job_handle = pair_handle_q[p];
        job_next = pair_next_q[p];
      end
    end
  end

  // Read the earliest list's head frame ahead of need
  assign fetch_restart = (place_go && place_append && target[0] && (giveback_staged || list_q[0].count == BACKLOG_W'(1)))
                         || (place_go && !place_append && !launch_before[0]);
  assign fetch_done = header_arrived_q && !link_request_q && !link_outstanding_q && (links_arrived_q == fetch_count_q);

  always_comb begin
    link_hazard = 1'b0;
    for (int p = 0; p < PAIRS; p++) begin
      if (pair_pending_q[p] && pair_handle_q[p] == chain_q[links_arrived_q]) begin
        link_hazard = 1'b1;
      end
    end
  end

  // A presented read stays until taken, so the next link read is registered first
  logic link_start;
  cell_t link_request_handle_q;

  assign link_start = (fetch_state_q == FETCH_WAIT) && !link_request_q && !link_outstanding_q && !link_hazard
                      && (links_arrived_q == 2'd0 || (header_arrived_q && links_arrived_q < fetch_count_q));
  assign read_request_valid = (fetch_state_q == FETCH_WAIT) && !header_issued_q;
  assign read_request_handle = chain_q[0];
  assign link_request_valid = link_request_q;
  assign link_request_handle = link_request_handle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_request_q <= 1'b0;
    end else if (link_start) begin
      link_request_q <= 1'b1;
    end else if (link_request_accept) begin
      link_request_q <= 1'b0;
    end
    if (link_start) begin
      link_request_handle_q <= chain_q[links_arrived_q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_q <= FETCH_IDLE;
      fetch_stale_q <= 1'b0;
      header_arrived_q <= 1'b0;
      header_issued_q <= 1'b0;
      link_outstanding_q <= 1'b0;
      links_arrived_q <= '0;
    end else begin
      unique case (fetch_state_q)
        FETCH_IDLE: begin
          if (list_q[0].valid && !place_go && !pop_valid) begin
            fetch_state_q <= FETCH_WAIT;
            fetch_stale_q <= 1'b0;
            header_arrived_q <= 1'b0;
            header_issued_q <= 1'b0;
            link_outstanding_q <= 1'b0;
            links_arrived_q <= '0;
          end
        end
        FETCH_WAIT: begin
          if (read_request_valid && read_request_accept) begin
            header_issued_q <= 1'b1;
          end
          if (read_data_valid) begin
            header_arrived_q <= 1'b1;
          end
          if (link_request_q && link_request_accept) begin
            link_outstanding_q <= 1'b1;
          end
          if (link_data_valid) begin
            link_outstanding_q <= 1'b0;
            links_arrived_q <= links_arrived_q + 2'd1;
          end
          if (fetch_restart) begin
            fetch_stale_q <= 1'b1;
          end
          // Finish a stale fetch before starting again, so no answer is taken for the wrong head
          if (fetch_done) begin
            fetch_state_q <= (fetch_stale_q || fetch_restart) ? FETCH_IDLE : FETCH_READY;
          end
        end
        FETCH_READY: begin
          if (fetch_restart || pop_valid) begin
            fetch_state_q <= FETCH_IDLE;
          end
        end
        default: fetch_state_q <= FETCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_state_q == FETCH_IDLE) begin
      chain_q[0] <= list_q[0].head;
    end
    if (read_data_valid) begin
      fetch_header_q.id <= {read_data[36:32], read_data[47:40], read_data[55:48], read_data[63:56]};
      fetch_header_q.ide <= read_data[12];
      fetch_header_q.fdf <= read_data[11];
      fetch_header_q.brs <= read_data[10];
      fetch_header_q.esi <= read_data[9];
      fetch_header_q.dlc <= read_data[23:20];
      fetch_count_q <= record_cells(read_data[7:0]);
    end
    if (link_data_valid) begin
      chain_q[links_arrived_q + 2'd1] <= link_data;
    end
  end

  assign ready_valid = fetch_state_q == FETCH_READY;
  assign ready_frame = '{header: fetch_header_q, launch: list_q[0].launch, cell_count: fetch_count_q,
                         cells: {chain_q[2], chain_q[1], chain_q[0]}};

  assign backlog_count = count_q;
  assign lists_used = used_q;
  assign earliest_soon = soon_q;
  assign earliest_launch = list_q[0].launch;

endmodule
