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
    input logic        [ CELL_COUNT_W-1:0]                ring_count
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
  assign any_ready = |{alloc_ready, write_ready, read_ready, link_write_ready, link_read_ready, free_ready};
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
          reserved_usage[cell_account[alloc_resp_handle]] <= reserved_usage[cell_account[alloc_resp_handle]] + 1;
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
    csr_req_valid && !csr_req_ready |=> csr_req_valid && $stable(
      csr_req_write
  ) && $stable(
      csr_req_addr
  ) && $stable(
      csr_req_wdata
  ))
  else $error("register request changed before it was taken");

  a_table_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_req_valid && !table_req_ready |=> table_req_valid && $stable(
      table_req_write
  ) && $stable(
      table_req_table
  ) && $stable(
      table_req_index
  ) && $stable(
      table_req_data
  ))
  else $error("table request changed before it was taken");

  // Pause answer bound
  // Time only the oldest unanswered rise of pause_request with a counter, because the simulator
  // keeps 64 sequence states for a ##[0:64] window and updates them every clock. A later rise has a
  // later deadline and is answered by the same paused, so the failing clock is the same.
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
  assert property (@(posedge clk) disable iff (!rst_n) pause_open && pause_clocks == 7'd64 |-> paused)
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

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client

    // Requests hold until taken
    a_alloc_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[client] && !alloc_ready[client]
          |=> alloc_valid[client] && $stable(
        alloc_account[client]
    ))
    else $error("client %0d changed an allocation request before it was taken", client);

    a_write_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_valid[client] && !write_ready[client]
          |=> write_valid[client] && $stable(
        write_handle[client]
    ) && $stable(
        write_data[client]
    ))
    else $error("client %0d changed a write before it was taken", client);

    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_valid[client] && !read_ready[client]
          |=> read_valid[client] && $stable(
        read_handle[client]
    ))
    else $error("client %0d changed a read before it was taken", client);

    a_link_write_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_write_valid[client] && !link_write_ready[client]
          |=> link_write_valid[client] && $stable(
        link_write_handle[client]
    ) && $stable(
        link_write_next[client]
    ))
    else $error("client %0d changed a link write before it was taken", client);

    a_link_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_read_valid[client] && !link_read_ready[client]
          |=> link_read_valid[client] && $stable(
        link_read_handle[client]
    ))
    else $error("client %0d changed a link read before it was taken", client);

    a_free_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[client] && !free_ready[client]
          |=> free_valid[client] && $stable(
        free_handle[client]
    ))
    else $error("client %0d changed a free before it was taken", client);

    // Fixed response latencies, so responses come back in request order
    a_alloc_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire[client] |-> ##ALLOC_LATENCY alloc_resp_valid[client])
    else $error("client %0d allocation not answered after %0d clocks", client, ALLOC_LATENCY);

    a_alloc_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_resp_valid[client] |-> $past(
        alloc_fire[client], ALLOC_LATENCY
    ))
    else $error("client %0d allocation answer without a request", client);

    a_read_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_fire[client] |-> ##READ_LATENCY read_resp_valid[client])
    else $error("client %0d read not answered after %0d clocks", client, READ_LATENCY);

    a_read_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n) read_resp_valid[client] |-> $past(
        read_fire[client], READ_LATENCY
    ))
    else $error("client %0d read answer without a request", client);

    a_link_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_read_fire[client] |-> ##READ_LATENCY link_resp_valid[client])
    else $error("client %0d link read not answered after %0d clocks", client, READ_LATENCY);

    a_link_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n) link_resp_valid[client] |-> $past(
        link_read_fire[client], READ_LATENCY
    ))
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
    .ring_count(u_free_list.ring_count)
);
