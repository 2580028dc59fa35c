// Buffer manager checker

module kgw_buf_mgr_chk
  import kgw_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 10
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           operational,
    input logic                                           init_done,
    input logic        [  NUM_CLIENTS-1:0]                alloc_valid,
    input logic        [  NUM_CLIENTS-1:0]                alloc_ready,
    input logic        [  NUM_CLIENTS-1:0][ACCOUNT_W-1:0] alloc_account,
    input logic        [  NUM_CLIENTS-1:0]                alloc_resp_valid,
    input logic                                           alloc_resp_ok,
    input logic        [       CELL_W-1:0]                alloc_resp_handle,
    input logic        [  NUM_CLIENTS-1:0]                write_valid,
    input logic        [  NUM_CLIENTS-1:0]                write_ready,
    input logic        [  NUM_CLIENTS-1:0][   CELL_W-1:0] write_handle,
    input logic        [  NUM_CLIENTS-1:0][CELL_BITS-1:0] write_data,
    input logic        [  NUM_CLIENTS-1:0]                read_valid,
    input logic        [  NUM_CLIENTS-1:0]                read_ready,
    input logic        [  NUM_CLIENTS-1:0][   CELL_W-1:0] read_handle,
    input logic        [  NUM_CLIENTS-1:0]                read_resp_valid,
    input logic        [  NUM_CLIENTS-1:0]                link_write_valid,
    input logic        [  NUM_CLIENTS-1:0]                link_write_ready,
    input logic        [  NUM_CLIENTS-1:0][   CELL_W-1:0] link_write_handle,
    input logic        [  NUM_CLIENTS-1:0][   CELL_W-1:0] link_write_next,
    input logic        [  NUM_CLIENTS-1:0]                link_read_valid,
    input logic        [  NUM_CLIENTS-1:0]                link_read_ready,
    input logic        [  NUM_CLIENTS-1:0][   CELL_W-1:0] link_read_handle,
    input logic        [  NUM_CLIENTS-1:0]                link_resp_valid,
    input logic        [  NUM_CLIENTS-1:0]                free_valid,
    input logic        [  NUM_CLIENTS-1:0]                free_ready,
    input logic        [  NUM_CLIENTS-1:0][   CELL_W-1:0] free_handle,
    input logic                                           table_req_valid,
    input logic                                           table_req_ready,
    input logic                                           table_req_write,
    input logic        [   TABLE_ID_W-1:0]                table_req_table,
    input logic        [TABLE_INDEX_W-1:0]                table_req_index,
    input logic        [ TABLE_DATA_W-1:0]                table_req_data,
    input logic                                           table_resp_valid,
    input logic                                           table_resp_error,
    input logic                                           pause_request,
    input logic                                           paused,
    input logic                                           csr_req_valid,
    input logic                                           csr_req_ready,
    input logic                                           csr_req_write,
    input logic        [   CSR_ADDR_W-1:0]                csr_req_addr,
    input logic        [             31:0]                csr_req_wdata,
    input logic                                           csr_resp_valid,
    input logic                                           pipeline_busy,
    input logic                                           state_write,
    input logic        [       CELL_W-1:0]                state_handle,
    input logic                                           state_shared,
    input logic        [    ACCOUNT_W-1:0]                state_account,
    input logic        [ CELL_COUNT_W-1:0]                free_cells,
    input logic signed [   CELL_COUNT_W:0]                free_shared,
    input logic        [ CELL_COUNT_W-1:0]                reserved_sum,
    input logic                                           list_pop,
    input logic        [              2:0]                cache_count,
    input logic                                           spill_push,
    input logic                                           spill_ready,
    input logic        [ CELL_COUNT_W-1:0]                ring_count,
    input logic                                           list_filling,
    input logic                                           ring_write,
    input logic        [       CELL_W-1:0]                ring_addr,
    input logic        [       CELL_W-1:0]                ring_wdata,
    input logic        [       CELL_W-1:0]                ring_head,
    input logic                                           ring_returning,
    input logic        [       CELL_W-1:0]                ring_rdata,
    input logic        [       CELL_W-1:0]                cache_entry        [4],
    input logic        [              1:0]                cache_read_ptr,
    input logic        [       CELL_W-1:0]                spill_entry        [4],
    input logic        [              1:0]                spill_read_ptr,
    input logic        [              2:0]                spill_count,
    input logic        [       CELL_W-1:0]                spill_handle
);

  localparam int unsigned ALLOC_LATENCY = 6;
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned RESERVATION_LIMIT = NUM_CELLS - 256;

  logic [NUM_CLIENTS-1:0] alloc_fire;
  logic [NUM_CLIENTS-1:0] write_fire;
  logic [NUM_CLIENTS-1:0] read_fire;
  logic [NUM_CLIENTS-1:0] link_write_fire;
  logic [NUM_CLIENTS-1:0] link_read_fire;
  logic [NUM_CLIENTS-1:0] free_fire;
  logic any_ready;
  logic table_fire;
  logic table_write_fire;
  logic table_account_op;

  assign alloc_fire = alloc_valid & alloc_ready;
  assign write_fire = write_valid & write_ready;
  assign read_fire = read_valid & read_ready;
  assign link_write_fire = link_write_valid & link_write_ready;
  assign link_read_fire = link_read_valid & link_read_ready;
  assign free_fire = free_valid & free_ready;
  assign any_ready = |{alloc_ready, write_ready, read_ready, link_write_ready, link_read_ready,
                       free_ready};
  assign table_fire = table_req_valid && table_req_ready;
  assign table_account_op = (table_req_table == TABLE_ACCOUNT)
      && (table_req_index < TABLE_INDEX_W'(NUM_ACCOUNTS));
  assign table_write_fire = table_fire && table_account_op && table_req_write;

  // Cell ownership and recorded class
  logic owned[NUM_CELLS];
  logic shared_class[NUM_CELLS];
  logic [ACCOUNT_W-1:0] cell_account[NUM_CELLS];
  int unsigned owned_count;
  int unsigned reserved_usage[NUM_ACCOUNTS];
  int unsigned reservation[NUM_ACCOUNTS];

  // Table write in flight, applied when answered without error
  logic table_pending;
  logic table_pending_write;
  logic [ACCOUNT_W-1:0] table_pending_index;
  int unsigned table_pending_value;

  // One allocation answer and one free at most per clock
  logic alloc_taken;
  logic free_taken;
  logic [CELL_W-1:0] freed_cell;
  logic alloc_reserved;
  logic free_reserved;

  // Cells answered and freed this clock
  always_comb begin
    alloc_taken = (|alloc_resp_valid) && alloc_resp_ok;
    free_taken  = |free_fire;
    freed_cell  = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (free_fire[client]) begin
        freed_cell = free_handle[client];
      end
    end
    alloc_reserved = alloc_taken && !shared_class[alloc_resp_handle];
    free_reserved  = free_taken && !shared_class[freed_cell];
  end

  // Track owners, reserved usage and reservations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        owned[cell_index] <= 1'b0;
      end
      for (int account = 0; account < NUM_ACCOUNTS; account++) begin
        reserved_usage[account] <= 0;
        reservation[account] <= 0;
      end
      owned_count   <= 0;
      table_pending <= 1'b0;
    end else begin
      if (state_write) begin
        shared_class[state_handle] <= state_shared;
        cell_account[state_handle] <= state_account;
      end

      if (alloc_taken) begin
        owned[alloc_resp_handle] <= 1'b1;
      end
      if (free_taken) begin
        owned[freed_cell] <= 1'b0;
      end
      owned_count <= owned_count + 32'(alloc_taken) - 32'(free_taken);

      if (alloc_reserved && free_reserved
          && (cell_account[alloc_resp_handle] == cell_account[freed_cell])) begin
        reserved_usage[cell_account[freed_cell]] <= reserved_usage[cell_account[freed_cell]];
      end else begin
        if (alloc_reserved) begin
          reserved_usage[cell_account[alloc_resp_handle]]
              <= reserved_usage[cell_account[alloc_resp_handle]] + 1;
        end
        if (free_reserved) begin
          reserved_usage[cell_account[freed_cell]] <= reserved_usage[cell_account[freed_cell]] - 1;
        end
      end

      if (table_fire) begin
        table_pending <= 1'b1;
        table_pending_write <= table_account_op && table_req_write;
        table_pending_index <= table_req_index[ACCOUNT_W-1:0];
        table_pending_value <= 32'(table_req_data[CELL_COUNT_W-1:0]);
      end else if (table_resp_valid) begin
        table_pending <= 1'b0;
        if (table_pending_write && !table_resp_error) begin
          reservation[table_pending_index] <= table_pending_value;
        end
      end
    end
  end

  // Recount of the shared pool from the recorded cell classes
  int recount;
  int unsigned reservation_total;
  logic settled;

  always_comb begin
    int unused;
    unused = 0;
    reservation_total = 0;
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      reservation_total = reservation_total + reservation[account];
      if (reservation[account] > reserved_usage[account]) begin
        unused = unused + int'(reservation[account] - reserved_usage[account]);
      end
    end
    recount = int'(NUM_CELLS - owned_count) - unused;
  end

  // The pipeline has applied exactly what the checker has seen
  assign settled = init_done && !pipeline_busy && !(|alloc_resp_valid) && !table_resp_valid;

  a_pool_recount :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> (int'(free_shared) == recount))
  else $error("free_shared %0d differs from the recount %0d", free_shared, recount);

  a_free_recount :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |-> (int'(free_cells) == int'(NUM_CELLS - owned_count)))
  else $error("free cells %0d differ from the recount %0d", free_cells, NUM_CELLS - owned_count);

  a_reservation_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |-> (int'(reserved_sum) == int'(reservation_total)))
  else $error("reservation sum %0d differs from the recount %0d", reserved_sum, reservation_total);

  a_reservation_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(reserved_sum) <= int'(RESERVATION_LIMIT))
  else $error("reservation sum %0d over the limit", reserved_sum);

  a_pool_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_cells <= CELL_COUNT_W'(NUM_CELLS)) && (int'(free_shared) <= int'(free_cells)))
  else $error("pool counters out of range: free %0d shared %0d", free_cells, free_shared);

  // Nothing is taken before the block is operational
  a_closed_before_operational :
  assert property (@(posedge clk) disable iff (!rst_n) !(operational && init_done) |-> !any_ready)
  else $error("request accepted before operational");

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_fire))
  else $error("two allocations accepted in one clock");

  a_one_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free_fire))
  else $error("two frees accepted in one clock");

  a_one_link :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({link_write_fire, link_read_fire}))
  else $error("two link accesses accepted in one clock");

  // A reservation change owns its slot and the two after it
  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_write_fire |-> !(|alloc_fire) && !(|free_fire)
        ##1 (!(|alloc_fire) && !(|free_fire)) ##1 (!(|alloc_fire) && !(|free_fire)))
  else $error("allocation or free accepted next to a reservation change");

  // Free list caches
  a_cache_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) list_pop |-> cache_count != '0)
  else $error("allocation granted with an empty free-list cache");

  a_spill_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) spill_push |-> spill_ready)
  else $error("freed handle pushed into a full free-side cache");

  a_ring_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= CELL_COUNT_W'(NUM_CELLS))
  else $error("free-list ring count %0d out of range", ring_count);

  // Every free cell is held once by the free list
  // The ring RAM is a macro, so its writes are mirrored here. A cell is counted in the ring, the
  // cache, the free-side cache, the ring read in flight, the free accepted last clock and the
  // allocation answer, which together must hold exactly the cells that no client owns.
  localparam int unsigned CACHE_DEPTH = 4;

  logic [CELL_W-1:0] ring_shadow[NUM_CELLS];
  logic [2:0] list_copies[NUM_CELLS];
  logic list_mismatch;
  logic [CELL_W-1:0] list_mismatch_cell;

  // Mirror the ring writes
  always_ff @(posedge clk) begin
    if (ring_write) begin
      ring_shadow[ring_addr] <= ring_wdata;
    end
  end

  // Count each cell's copies in the list
  always_comb begin
    for (int handle = 0; handle < NUM_CELLS; handle++) begin
      list_copies[handle] = '0;
    end
    for (int slot = 0; slot < NUM_CELLS; slot++) begin
      logic [CELL_W-1:0] offset;
      offset = CELL_W'(slot) - ring_head;
      if (CELL_COUNT_W'(offset) < ring_count) begin
        list_copies[ring_shadow[slot]] += 1'b1;
      end
    end
    for (int slot = 0; slot < CACHE_DEPTH; slot++) begin
      if (3'(slot) < cache_count) begin
        list_copies[cache_entry[2'(cache_read_ptr + 2'(slot))]] += 1'b1;
      end
      if (3'(slot) < spill_count) begin
        list_copies[spill_entry[2'(spill_read_ptr + 2'(slot))]] += 1'b1;
      end
    end
    if (ring_returning) begin
      list_copies[ring_rdata] += 1'b1;
    end
    if (spill_push) begin
      list_copies[spill_handle] += 1'b1;
    end
    if (alloc_taken) begin
      list_copies[alloc_resp_handle] += 1'b1;
    end

    list_mismatch = 1'b0;
    list_mismatch_cell = '0;
    for (int handle = 0; handle < NUM_CELLS; handle++) begin
      if (list_copies[handle] != 3'(!owned[handle])) begin
        list_mismatch = 1'b1;
        list_mismatch_cell = CELL_W'(handle);
      end
    end
  end

  a_free_list_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !list_filling |-> !list_mismatch)
  else $error("cell %0d held %0d times by the free list while owned %0b", list_mismatch_cell,
              list_copies[list_mismatch_cell], owned[list_mismatch_cell]);

  // Admission by the rules
  // Each allocation is judged against the accounts as they stood when it was accepted. Answers,
  // frees and register and table writes reach the model six clocks after their handshake, so in
  // the clock of an answer the model holds everything accepted before that allocation. An
  // allocation accepted up to five clocks before an ALPHA_SHIFT write may use either value.
  localparam int unsigned ALPHA_W = 4;
  localparam logic [CSR_ADDR_W-1:0] REG_ALPHA_SHIFT = 10'h004;

  logic [ALLOC_LATENCY-1:0] free_due;
  logic [CELL_W-1:0] free_due_cell[ALLOC_LATENCY];
  logic [ALLOC_LATENCY-1:0] reservation_due;
  logic [ACCOUNT_W-1:0] reservation_due_index[ALLOC_LATENCY];
  int unsigned reservation_due_value[ALLOC_LATENCY];
  logic [ALLOC_LATENCY-1:0] alpha_due;
  logic signed [ALPHA_W-1:0] alpha_due_value[ALLOC_LATENCY];
  logic [ACCOUNT_W-1:0] account_due[ALLOC_LATENCY];
  logic alpha_fire;
  logic [ACCOUNT_W-1:0] fired_account;

  // Account of the allocation taken
  always_comb begin
    fired_account = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (alloc_fire[client]) begin
        fired_account = alloc_account[client];
      end
    end
  end

  assign alpha_fire = csr_req_valid && csr_req_ready && csr_req_write
      && csr_req_addr == REG_ALPHA_SHIFT;

  // Delay the handshakes to the answer clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_due <= '0;
      reservation_due <= '0;
      alpha_due <= '0;
    end else begin
      free_due <= {free_due[ALLOC_LATENCY-2:0], free_taken};
      reservation_due <= {reservation_due[ALLOC_LATENCY-2:0], table_write_fire};
      alpha_due <= {alpha_due[ALLOC_LATENCY-2:0], alpha_fire};
    end
    free_due_cell[0] <= freed_cell;
    reservation_due_index[0] <= table_req_index[ACCOUNT_W-1:0];
    reservation_due_value[0] <= 32'(table_req_data[CELL_COUNT_W-1:0]);
    alpha_due_value[0] <= csr_req_wdata[ALPHA_W-1:0];
    account_due[0] <= fired_account;
    for (int stage = 1; stage < ALLOC_LATENCY; stage++) begin
      free_due_cell[stage] <= free_due_cell[stage-1];
      reservation_due_index[stage] <= reservation_due_index[stage-1];
      reservation_due_value[stage] <= reservation_due_value[stage-1];
      alpha_due_value[stage] <= alpha_due_value[stage-1];
      account_due[stage] <= account_due[stage-1];
    end
  end

  int unsigned model_reservation[NUM_ACCOUNTS];
  int unsigned model_reserved[NUM_ACCOUNTS];
  int unsigned model_shared[NUM_ACCOUNTS];
  int unsigned model_free;
  logic signed [ALPHA_W-1:0] model_alpha;
  logic model_shared_class[NUM_CELLS];
  logic [ACCOUNT_W-1:0] model_account[NUM_CELLS];

  // Threshold of the shared pool for one alpha
  function automatic longint pool_threshold(input longint pool,
                                            input logic signed [ALPHA_W-1:0] shift);
    if (pool <= 0) begin
      return 0;
    end
    return (shift >= 0) ? (pool <<< shift) : (pool >>> (-shift));
  endfunction

  logic answer_due;
  logic [ACCOUNT_W-1:0] judged_account;
  logic judged_in_range;
  logic judged_reserved;
  logic judged_shared_old;
  logic judged_shared_new;
  logic alpha_open;
  logic signed [ALPHA_W-1:0] alpha_new;
  longint judged_pool;
  int unsigned reservation_sum;

  assign answer_due = |alloc_resp_valid;
  assign judged_account = account_due[ALLOC_LATENCY-1];

  // Judge the allocation answered now
  always_comb begin
    judged_pool = longint'(model_free);
    reservation_sum = 0;
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      reservation_sum += model_reservation[account];
      if (model_reservation[account] > model_reserved[account]) begin
        judged_pool -= longint'(model_reservation[account]) - longint'(model_reserved[account]);
      end
    end

    // Find an ALPHA_SHIFT write taken in the five clocks after this allocation
    alpha_open = 1'b0;
    alpha_new = model_alpha;
    for (int stage = 0; stage < ALLOC_LATENCY; stage++) begin
      if (alpha_due[stage]) begin
        alpha_open = 1'b1;
        alpha_new = alpha_due_value[stage];
      end
    end

    judged_in_range = 32'(judged_account) < NUM_ACCOUNTS;
    judged_reserved = judged_in_range && model_free != 0
        && model_reserved[judged_account] < model_reservation[judged_account];
    judged_shared_old = judged_in_range && model_free != 0 && !judged_reserved
        && longint'(model_shared[judged_account]) < pool_threshold(judged_pool, model_alpha);
    judged_shared_new = judged_in_range && model_free != 0 && !judged_reserved
        && longint'(model_shared[judged_account]) < pool_threshold(judged_pool, alpha_new);
  end

  a_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_due |-> (alloc_resp_ok == (judged_reserved || judged_shared_old))
        || (alpha_open && alloc_resp_ok == (judged_reserved || judged_shared_new)))
  else $error("allocation for account %0d answered ok %0b against the rules",
              $sampled(judged_account), $sampled(alloc_resp_ok));

  // Apply the answer, then the frees and writes taken six clocks ago
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int account = 0; account < NUM_ACCOUNTS; account++) begin
        model_reservation[account] <= 0;
        model_reserved[account] <= 0;
        model_shared[account] <= 0;
      end
      model_free <= NUM_CELLS;
      model_alpha <= '0;
    end else begin
      int unsigned reserved_next[NUM_ACCOUNTS];
      int unsigned shared_next[NUM_ACCOUNTS];
      int unsigned free_next;
      reserved_next = model_reserved;
      shared_next = model_shared;
      free_next = model_free;
      if (answer_due && alloc_resp_ok) begin
        model_shared_class[alloc_resp_handle] <= !judged_reserved;
        model_account[alloc_resp_handle] <= judged_account;
        if (judged_reserved) begin
          reserved_next[judged_account] += 1;
        end else begin
          shared_next[judged_account] += 1;
        end
        free_next -= 1;
      end
      if (free_due[ALLOC_LATENCY-1]) begin
        if (model_shared_class[free_due_cell[ALLOC_LATENCY-1]]) begin
          shared_next[model_account[free_due_cell[ALLOC_LATENCY-1]]] -= 1;
        end else begin
          reserved_next[model_account[free_due_cell[ALLOC_LATENCY-1]]] -= 1;
        end
        free_next += 1;
      end
      model_reserved <= reserved_next;
      model_shared <= shared_next;
      model_free <= free_next;
      if (reservation_due[ALLOC_LATENCY-1]
          && reservation_sum - model_reservation[reservation_due_index[ALLOC_LATENCY-1]]
             + reservation_due_value[ALLOC_LATENCY-1] <= RESERVATION_LIMIT) begin
        model_reservation[reservation_due_index[ALLOC_LATENCY-1]]
            <= reservation_due_value[ALLOC_LATENCY-1];
      end
      if (alpha_due[ALLOC_LATENCY-1]) begin
        model_alpha <= alpha_due_value[ALLOC_LATENCY-1];
      end
    end
  end

  // Table and register answers
  a_table_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_fire |-> ##[1:ALLOC_LATENCY] table_resp_valid)
  else $error("table request not answered");

  a_table_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) table_resp_valid |-> table_pending)
  else $error("table answer without a request");

  a_table_one :
  assert property (@(posedge clk) disable iff (!rst_n) table_pending |-> !table_req_ready)
  else $error("second table request taken while one is open");

  a_csr_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_req_valid && csr_req_ready |=> csr_resp_valid)
  else $error("register request not answered");

  a_csr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_req_valid && !csr_req_ready
    |=> csr_req_valid && $stable(csr_req_write) && $stable(csr_req_addr)
        && $stable(csr_req_wdata))
  else $error("register request changed before it was taken");

  a_table_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_req_valid && !table_req_ready
    |=> table_req_valid && $stable(table_req_write) && $stable(table_req_table)
        && $stable(table_req_index) && $stable(table_req_data))
  else $error("table request changed before it was taken");

  // Pause answer bound
  // Time only the oldest unanswered rise of pause_request with a counter, because the simulator
  // keeps 64 sequence states for a ##[0:64] window and updates them every clock. A later rise has
  // a later deadline and is answered by the same paused, so the failing clock is the same.
  logic pause_request_q;
  logic pause_open;
  logic [6:0] pause_clocks;

  always_ff @(posedge clk) begin
    pause_request_q <= pause_request;
    if (!rst_n) begin
      pause_open   <= 1'b0;
      pause_clocks <= '0;
    end else if (paused || (pause_open && pause_clocks == 7'd64)) begin
      pause_open <= 1'b0;
    end else if (!pause_open && pause_request && !pause_request_q) begin
      pause_open   <= 1'b1;
      pause_clocks <= 7'd1;
    end else if (pause_open) begin
      pause_clocks <= pause_clocks + 1'b1;
    end
  end

  a_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
    pause_open && pause_clocks == 7'd64 |-> paused)
  else $error("paused not raised within 64 clocks");

  // Init sweep length
  int unsigned init_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_clocks <= 0;
    end else if (!init_done) begin
      init_clocks <= init_clocks + 1;
    end
  end

  a_init_time :
  assert property (@(posedge clk) disable iff (!rst_n) init_clocks <= INIT_SWEEP_CYCLES)
  else $error("init sweep longer than %0d clocks", INIT_SWEEP_CYCLES);

  // Answer clocks of taken requests
  // Shift registers time the fixed latencies, because a ##N delay keeps sequence states that the
  // simulator queries the assertion control for in every clock. They are cleared in reset, as the
  // attempts of the delays are disabled there.
  logic [NUM_CLIENTS-1:0][ALLOC_LATENCY-1:0] alloc_answer_due;
  logic [NUM_CLIENTS-1:0][READ_LATENCY-1:0] read_answer_due;
  logic [NUM_CLIENTS-1:0][READ_LATENCY-1:0] link_answer_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_answer_due <= '0;
      read_answer_due <= '0;
      link_answer_due <= '0;
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        alloc_answer_due[client] <= {alloc_answer_due[client][ALLOC_LATENCY-2:0], alloc_fire[client]};
        read_answer_due[client] <= {read_answer_due[client][READ_LATENCY-2:0], read_fire[client]};
        link_answer_due[client] <= {link_answer_due[client][READ_LATENCY-2:0], link_read_fire[client]};
      end
    end
  end

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client

    // Requests hold until taken
    a_alloc_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[client] && !alloc_ready[client]
      |=> alloc_valid[client] && $stable(alloc_account[client]))
    else $error("client %0d changed an allocation request before it was taken", client);

    a_write_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_valid[client] && !write_ready[client]
      |=> write_valid[client] && $stable(write_handle[client]) && $stable(write_data[client]))
    else $error("client %0d changed a write before it was taken", client);

    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_valid[client] && !read_ready[client]
      |=> read_valid[client] && $stable(read_handle[client]))
    else $error("client %0d changed a read before it was taken", client);

    a_link_write_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_write_valid[client] && !link_write_ready[client]
      |=> link_write_valid[client] && $stable(link_write_handle[client])
          && $stable(link_write_next[client]))
    else $error("client %0d changed a link write before it was taken", client);

    a_link_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_read_valid[client] && !link_read_ready[client]
      |=> link_read_valid[client] && $stable(link_read_handle[client]))
    else $error("client %0d changed a link read before it was taken", client);

    a_free_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[client] && !free_ready[client]
      |=> free_valid[client] && $stable(free_handle[client]))
    else $error("client %0d changed a free before it was taken", client);

    // Fixed response latencies, so responses come back in request order
    a_alloc_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_answer_due[client][ALLOC_LATENCY-1] |-> alloc_resp_valid[client])
    else $error("client %0d allocation not answered after %0d clocks", client, ALLOC_LATENCY);

    a_alloc_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_resp_valid[client] |-> $past(alloc_fire[client], ALLOC_LATENCY))
    else $error("client %0d allocation answer without a request", client);

    a_read_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_answer_due[client][READ_LATENCY-1] |-> read_resp_valid[client])
    else $error("client %0d read not answered after %0d clocks", client, READ_LATENCY);

    a_read_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_resp_valid[client] |-> $past(read_fire[client], READ_LATENCY))
    else $error("client %0d read answer without a request", client);

    a_link_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_answer_due[client][READ_LATENCY-1] |-> link_resp_valid[client])
    else $error("client %0d link read not answered after %0d clocks", client, READ_LATENCY);

    a_link_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_resp_valid[client] |-> $past(link_read_fire[client], READ_LATENCY))
    else $error("client %0d link answer without a request", client);

    // One owner per cell
    a_alloc_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_resp_valid[client] && alloc_resp_ok |-> !owned[alloc_resp_handle])
    else $error("cell %0d allocated while owned", alloc_resp_handle);

    a_free_unowned :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_fire[client] |-> owned[free_handle[client]])
    else $error("client %0d freed free cell %0d", client, free_handle[client]);

    a_write_unowned :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_fire[client] |-> owned[write_handle[client]])
    else $error("client %0d wrote free cell %0d", client, write_handle[client]);

    a_read_unowned :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_fire[client] |-> owned[read_handle[client]])
    else $error("client %0d read free cell %0d", client, read_handle[client]);

    a_link_write_unowned :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_write_fire[client] |-> owned[link_write_handle[client]])
    else $error("client %0d linked free cell %0d", client, link_write_handle[client]);

    a_link_read_unowned :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_read_fire[client] |-> owned[link_read_handle[client]])
    else $error("client %0d read the link of free cell %0d", client, link_read_handle[client]);

  end

endmodule

bind kgw_buf_mgr kgw_buf_mgr_chk #(
    .NUM_CLIENTS(NUM_CLIENTS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_account(alloc_account),
    .alloc_resp_valid(alloc_resp_valid),
    .alloc_resp_ok(alloc_resp_ok),
    .alloc_resp_handle(alloc_resp_handle),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .write_handle(write_handle),
    .write_data(write_data),
    .read_valid(read_valid),
    .read_ready(read_ready),
    .read_handle(read_handle),
    .read_resp_valid(read_resp_valid),
    .link_write_valid(link_write_valid),
    .link_write_ready(link_write_ready),
    .link_write_handle(link_write_handle),
    .link_write_next(link_write_next),
    .link_read_valid(link_read_valid),
    .link_read_ready(link_read_ready),
    .link_read_handle(link_read_handle),
    .link_resp_valid(link_resp_valid),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .free_handle(free_handle),
    .table_req_valid(tables.req_valid),
    .table_req_ready(tables.req_ready),
    .table_req_write(tables.req_write),
    .table_req_table(tables.req_table),
    .table_req_index(tables.req_index),
    .table_req_data(tables.req_data),
    .table_resp_valid(tables.resp_valid),
    .table_resp_error(tables.resp_error),
    .pause_request(tables.pause_request),
    .paused(tables.paused),
    .csr_req_valid(csr.req_valid),
    .csr_req_ready(csr.req_ready),
    .csr_req_write(csr.req_write),
    .csr_req_addr(csr.req_addr),
    .csr_req_wdata(csr.req_wdata),
    .csr_resp_valid(csr.resp_valid),
    .pipeline_busy(account_busy),
    .state_write(u_account.state_wr_en),
    .state_handle(head_handle),
    .state_shared(u_account.grant_shared),
    .state_account(u_account.s5_a.account),
    .free_cells(free_cells),
    .free_shared(free_shared),
    .reserved_sum(reserved_sum),
    .list_pop(pop),
    .cache_count(u_free_list.cache_count),
    .spill_push(push_valid),
    .spill_ready(u_free_list.spill_ready),
    .ring_count(u_free_list.ring_count),
    .list_filling(u_free_list.filling),
    .ring_write(u_free_list.ram_en && u_free_list.ram_we),
    .ring_addr(u_free_list.ram_addr),
    .ring_wdata(u_free_list.ram_wdata),
    .ring_head(u_free_list.ring_head),
    .ring_returning(u_free_list.read_returning),
    .ring_rdata(u_free_list.ram_rdata),
    .cache_entry(u_free_list.cache),
    .cache_read_ptr(u_free_list.cache_read_ptr),
    .spill_entry(u_free_list.u_spill.storage),
    .spill_read_ptr(u_free_list.u_spill.read_ptr),
    .spill_count(u_free_list.u_spill.count),
    .spill_handle(push_handle)
);
