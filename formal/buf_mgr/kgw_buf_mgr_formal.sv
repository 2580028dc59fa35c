// Buffer manager proof harness

module kgw_buf_mgr_formal
  import kgw_pkg::*;
#(
  parameter int unsigned CLIENTS = 2,
  parameter int unsigned RESERVATION_MAX = 3
) (
  input logic clk,
  input logic rst_n,
  input logic operational,
  input logic [CLIENTS-1:0] offer_alloc,
  input logic [CLIENTS-1:0][ACCOUNT_W-1:0] offer_account,
  input logic [CLIENTS-1:0] offer_free,
  input logic [CLIENTS-1:0][CELL_W-1:0] offer_handle,
  input logic table_valid,
  input logic table_write,
  input logic [TABLE_INDEX_W-1:0] table_index,
  input logic [CELL_COUNT_W-1:0] table_reservation,
  input logic pause_request,
  input logic csr_valid,
  input logic [3:0] csr_alpha
);

  localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int unsigned ANSWER_DELAY = 6;
  localparam int unsigned COPIES_W = 4;
  localparam int unsigned WIDE_W = CELL_COUNT_W + 9;
  localparam logic [CSR_ADDR_W-1:0] REG_ALPHA_SHIFT = 10'h004;

  kgw_csr_if csr ();
  kgw_table_if tables ();
  kgw_buf_if clients [CLIENTS] ();

  logic init_done;

  kgw_buf_mgr #(
    .NUM_CLIENTS(CLIENTS)
  ) u_buf_mgr (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .tables(tables),
    .clients(clients)
  );

  // Reset in the first clock only
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_clock);
  end

  // Drive the clients, with cell data and links left idle
  logic [CLIENTS-1:0] alloc_ready;
  logic [CLIENTS-1:0] alloc_answer;
  logic [CLIENTS-1:0] free_ready;
  logic answer_ok;
  cell_t answer_handle;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    assign clients[client].alloc_valid = offer_alloc[client];
    assign clients[client].alloc_account = offer_account[client];
    assign clients[client].free_valid = offer_free[client];
    assign clients[client].free_handle = offer_handle[client];
    assign clients[client].write_valid = 1'b0;
    assign clients[client].write_handle = '0;
    assign clients[client].write_data = '0;
    assign clients[client].read_valid = 1'b0;
    assign clients[client].read_handle = '0;
    assign clients[client].link_write_valid = 1'b0;
    assign clients[client].link_write_handle = '0;
    assign clients[client].link_write_next = '0;
    assign clients[client].link_read_valid = 1'b0;
    assign clients[client].link_read_handle = '0;
    assign alloc_ready[client] = clients[client].alloc_ready;
    assign alloc_answer[client] = clients[client].alloc_resp_valid;
    assign free_ready[client] = clients[client].free_ready;
  end

  assign answer_ok = clients[0].alloc_resp_ok;
  assign answer_handle = clients[0].alloc_resp_handle;

  assign tables.req_valid = table_valid;
  assign tables.req_write = table_write;
  assign tables.req_table = TABLE_ACCOUNT;
  assign tables.req_index = table_index;
  assign tables.req_data = TABLE_DATA_W'(table_reservation);
  assign tables.pause_request = pause_request;
  assign csr.req_valid = csr_valid;
  assign csr.req_write = 1'b1;
  assign csr.req_addr = REG_ALPHA_SHIFT;
  assign csr.req_wdata = 32'(csr_alpha);

  // Track the cells that clients own
  logic [NUM_CELLS-1:0] allocated;
  logic [CLIENTS-1:0] freed;
  logic [CLIENTS-1:0] taken;

  assign freed = offer_free & free_ready;
  assign taken = offer_alloc & alloc_ready;

  // Keep the clients to the port rules
  logic [CLIENTS-1:0] alloc_held;
  logic [CLIENTS-1:0][ACCOUNT_W-1:0] held_account;
  logic [CLIENTS-1:0] free_held;
  logic [CLIENTS-1:0][CELL_W-1:0] held_handle;
  logic table_held;
  logic held_write;
  logic [TABLE_INDEX_W-1:0] held_index;
  logic [CELL_COUNT_W-1:0] held_reservation;
  logic csr_held;
  logic [3:0] held_alpha;
  logic [ANSWER_DELAY-1:0] recent_alloc;

  always_ff @(posedge clk) begin
    alloc_held <= rst_n ? offer_alloc & ~alloc_ready : '0;
    held_account <= offer_account;
    free_held <= rst_n ? offer_free & ~free_ready : '0;
    held_handle <= offer_handle;
    table_held <= rst_n && table_valid && !tables.req_ready;
    held_write <= table_write;
    held_index <= table_index;
    held_reservation <= table_reservation;
    csr_held <= rst_n && csr_valid && !csr.req_ready;
    held_alpha <= csr_alpha;
    recent_alloc <= rst_n ? {recent_alloc[ANSWER_DELAY-2:0], |taken} : '0;
  end

  always_comb begin
    if (!first_clock) begin
      for (int client = 0; client < CLIENTS; client++) begin
        if (alloc_held[client]) begin
          assume (offer_alloc[client] && offer_account[client] == held_account[client]);
        end
        if (free_held[client]) begin
          assume (offer_free[client] && offer_handle[client] == held_handle[client]);
        end

        // Free only an allocated cell, and never one that another client frees
        if (offer_free[client]) begin
          assume (allocated[offer_handle[client]]);
          for (int other = 0; other < client; other++) begin
            assume (!offer_free[other] || offer_handle[other] != offer_handle[client]);
          end
        end
      end
      if (table_held) begin
        assume (table_valid && table_write == held_write && table_index == held_index
                && table_reservation == held_reservation);
      end
      if (csr_held) begin
        assume (csr_valid && csr_alpha == held_alpha);
      end
    end

    // Keep the reservation sum below the limit, and change alpha with allocations idle
    assume (table_index <= TABLE_INDEX_W'(NUM_ACCOUNTS));
    assume (32'(table_reservation) <= RESERVATION_MAX);
    if (csr_valid) begin
      assume (offer_alloc == '0 && recent_alloc == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
    end else begin
      if (alloc_answer != '0 && answer_ok) begin
        allocated[answer_handle] <= 1'b1;
      end
      for (int client = 0; client < CLIENTS; client++) begin
        if (freed[client]) begin
          allocated[offer_handle[client]] <= 1'b0;
        end
      end
    end
  end

`ifdef PROVE_OWNERSHIP
  // Count the places that hold each cell
  logic [NUM_CELLS-1:0][COPIES_W-1:0] copies;

  always_comb begin
    for (int handle = 0; handle < NUM_CELLS; handle++) begin
      cell_t offset;
      copies[handle] = '0;
      for (int slot = 0; slot < NUM_CELLS; slot++) begin
        offset = cell_t'(slot) - u_buf_mgr.u_free_list.ring_head;
        if (CELL_COUNT_W'(offset) < u_buf_mgr.u_free_list.ring_count
            && u_buf_mgr.u_free_list.u_ring.g_flops.mem[slot] == cell_t'(handle)) begin
          copies[handle] += 1'b1;
        end
      end
      for (int slot = 0; slot < 4; slot++) begin
        if (3'(slot) < 3'(u_buf_mgr.u_free_list.cache_count)
            && u_buf_mgr.u_free_list.cache[2'(u_buf_mgr.u_free_list.cache_read_ptr + 2'(slot))]
               == cell_t'(handle)) begin
          copies[handle] += 1'b1;
        end
        if (3'(slot) < 3'(u_buf_mgr.u_free_list.u_spill.count)
            && u_buf_mgr.u_free_list.u_spill.storage[2'(u_buf_mgr.u_free_list.u_spill.read_ptr
                                                       + 2'(slot))] == cell_t'(handle)) begin
          copies[handle] += 1'b1;
        end
      end
      if (u_buf_mgr.u_free_list.read_returning
          && u_buf_mgr.u_free_list.ram_rdata == cell_t'(handle)) begin
        copies[handle] += 1'b1;
      end
      if (u_buf_mgr.u_account.s1_f_valid && u_buf_mgr.u_account.s1_f_handle == cell_t'(handle)) begin
        copies[handle] += 1'b1;
      end
      if (alloc_answer != '0 && answer_ok && answer_handle == cell_t'(handle)) begin
        copies[handle] += 1'b1;
      end
    end
  end

  // Never hand out an allocated cell, and keep every other cell once in the free list
  always_comb begin
    if (!first_clock) begin
      if (alloc_answer != '0 && answer_ok) begin
        assert (!allocated[answer_handle]);
      end
      if (!u_buf_mgr.u_free_list.filling) begin
        for (int handle = 0; handle < NUM_CELLS; handle++) begin
          assert (copies[handle] == COPIES_W'(!allocated[handle]));
        end
      end
    end
  end
`endif

  // Decide admission by the rules in the clock of the handshake
  logic [NUM_ACCOUNTS-1:0][CELL_COUNT_W-1:0] reservation;
  logic [NUM_ACCOUNTS-1:0][CELL_COUNT_W-1:0] reserved_usage;
  logic [NUM_ACCOUNTS-1:0][CELL_COUNT_W-1:0] shared_usage;
  logic [CELL_COUNT_W-1:0] free_cells;
  logic signed [3:0] alpha;
  logic [NUM_CELLS-1:0][ACCOUNT_W-1:0] cell_account;
  logic [NUM_CELLS-1:0] cell_shared;

  logic signed [WIDE_W-1:0] free_shared;
  logic signed [WIDE_W-1:0] threshold;
  logic [CLIENT_W-1:0] taken_client;
  account_t taken_account;
  logic in_range;
  logic grant_reserved;
  logic grant_shared;

  always_comb begin
    free_shared = WIDE_W'(free_cells);
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      if (reservation[account] > reserved_usage[account]) begin
        free_shared -= WIDE_W'(reservation[account] - reserved_usage[account]);
      end
    end
    if (free_shared <= 0) begin
      threshold = '0;
    end else if (alpha >= 0) begin
      threshold = free_shared <<< alpha;
    end else begin
      threshold = free_shared >>> (-alpha);
    end

    taken_client = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (taken[client]) begin
        taken_client = CLIENT_W'(client);
      end
    end
    taken_account = offer_account[taken_client];
    in_range = 32'(taken_account) < NUM_ACCOUNTS;
    grant_reserved = |taken && in_range && free_cells != '0
        && reserved_usage[taken_account] < reservation[taken_account];
    grant_shared = |taken && in_range && free_cells != '0 && !grant_reserved
        && WIDE_W'(shared_usage[taken_account]) < threshold;
  end

  // Carry each decision to its answer
  logic [ANSWER_DELAY-1:0] due;
  logic [ANSWER_DELAY-1:0][CLIENT_W-1:0] due_client;
  logic [ANSWER_DELAY-1:0][ACCOUNT_W-1:0] due_account;
  logic [ANSWER_DELAY-1:0] due_ok;
  logic [ANSWER_DELAY-1:0] due_shared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due <= '0;
    end else begin
      due <= {due[ANSWER_DELAY-2:0], |taken};
    end
    due_client <= {due_client[ANSWER_DELAY-2:0], taken_client};
    due_account <= {due_account[ANSWER_DELAY-2:0], taken_account};
    due_ok <= {due_ok[ANSWER_DELAY-2:0], grant_reserved || grant_shared};
    due_shared <= {due_shared[ANSWER_DELAY-2:0], grant_shared};
  end

  // Apply allocations, then frees, then reservation and alpha writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reservation <= '0;
      reserved_usage <= '0;
      shared_usage <= '0;
      free_cells <= CELL_COUNT_W'(NUM_CELLS);
      alpha <= '0;
    end else begin
      logic [NUM_ACCOUNTS-1:0][CELL_COUNT_W-1:0] reserved_next;
      logic [NUM_ACCOUNTS-1:0][CELL_COUNT_W-1:0] shared_next;
      logic [CELL_COUNT_W-1:0] free_next;
      reserved_next = reserved_usage;
      shared_next = shared_usage;
      free_next = free_cells;

      // Count the grant
      if (grant_reserved) begin
        reserved_next[taken_account] += 1'b1;
      end
      if (grant_shared) begin
        shared_next[taken_account] += 1'b1;
      end
      if (grant_reserved || grant_shared) begin
        free_next -= 1'b1;
      end

      // Count the frees
      for (int client = 0; client < CLIENTS; client++) begin
        if (freed[client]) begin
          if (cell_shared[offer_handle[client]]) begin
            shared_next[cell_account[offer_handle[client]]] -= 1'b1;
          end else begin
            reserved_next[cell_account[offer_handle[client]]] -= 1'b1;
          end
          free_next += 1'b1;
        end
      end

      reserved_usage <= reserved_next;
      shared_usage <= shared_next;
      free_cells <= free_next;

      // Apply the table and alpha writes
      if (table_valid && tables.req_ready && table_write
          && 32'(table_index) < NUM_ACCOUNTS) begin
        reservation[ACCOUNT_W'(table_index)] <= table_reservation;
      end
      if (csr_valid && csr.req_ready) begin
        alpha <= csr_alpha;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (due[ANSWER_DELAY-1] && due_ok[ANSWER_DELAY-1]) begin
      cell_account[answer_handle] <= due_account[ANSWER_DELAY-1];
      cell_shared[answer_handle] <= due_shared[ANSWER_DELAY-1];
    end
  end

`ifdef PROVE_ADMISSION
  // Answer every allocation in its sixth clock as the rules decide
  always_comb begin
    if (!first_clock) begin
      assert (alloc_answer == (due[ANSWER_DELAY-1]
                               ? CLIENTS'(1) << due_client[ANSWER_DELAY-1] : '0));
      if (due[ANSWER_DELAY-1]) begin
        assert (answer_ok == due_ok[ANSWER_DELAY-1]);
      end
    end
  end
`endif

`ifdef REACH
  // Reach exhaustion, a shared grant and a refusal over the threshold
  always_comb begin
    if (!first_clock) begin
      cover (allocated == '1);
      cover (due[ANSWER_DELAY-1] && due_shared[ANSWER_DELAY-1] && reservation != '0);
      cover (due[ANSWER_DELAY-1] && !due_ok[ANSWER_DELAY-1] && free_cells != '0
             && 32'(due_account[ANSWER_DELAY-1]) < NUM_ACCOUNTS);
    end
  end
`endif

endmodule
