// Buffer manager unit testbench

module tb;

  import kgw_pkg::*;
  import buf_mgr_tb_pkg::*;

  localparam int NUM_CLIENTS = 10;
  localparam int CLOCK_LIMIT = 400000;

  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 10'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_FREE_CELLS = 10'h001;
  localparam logic [CSR_ADDR_W-1:0] REG_FREE_SHARED = 10'h002;
  localparam logic [CSR_ADDR_W-1:0] REG_RESERVED_SUM = 10'h003;
  localparam logic [CSR_ADDR_W-1:0] REG_ALPHA_SHIFT = 10'h004;
  localparam logic [CSR_ADDR_W-1:0] REG_REFUSED = 10'h005;

  typedef struct {
    bit ok;
    int account;
    bit shared;
  } alloc_expect_t;

  typedef struct {
    int cell_index;
    logic [CELL_BITS-1:0] data;
  } read_expect_t;

  typedef struct {
    int cell_index;
    cell_t next;
  } link_expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic operational_enable = 1'b1;
  logic operational;
  logic init_done;

  always #5 clk = ~clk;

  kgw_csr_if csr_bus ();
  kgw_table_if table_bus ();
  kgw_buf_if client_bus[NUM_CLIENTS] ();

  kgw_buf_mgr #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .operational(operational),
      .init_done(init_done),
      .csr(csr_bus),
      .tables(table_bus),
      .clients(client_bus)
  );

  assign operational = init_done && operational_enable;

  // Client drive and monitor arrays
  logic alloc_valid[NUM_CLIENTS];
  account_t alloc_account[NUM_CLIENTS];
  logic write_valid[NUM_CLIENTS];
  cell_t write_handle[NUM_CLIENTS];
  logic [CELL_BITS-1:0] write_data[NUM_CLIENTS];
  logic read_valid[NUM_CLIENTS];
  cell_t read_handle[NUM_CLIENTS];
  logic link_write_valid[NUM_CLIENTS];
  cell_t link_write_handle[NUM_CLIENTS];
  cell_t link_write_next[NUM_CLIENTS];
  logic link_read_valid[NUM_CLIENTS];
  cell_t link_read_handle[NUM_CLIENTS];
  logic free_valid[NUM_CLIENTS];
  cell_t free_handle[NUM_CLIENTS];

  logic alloc_ready[NUM_CLIENTS];
  logic alloc_resp_valid[NUM_CLIENTS];
  logic alloc_resp_ok[NUM_CLIENTS];
  cell_t alloc_resp_handle[NUM_CLIENTS];
  logic write_ready[NUM_CLIENTS];
  logic read_ready[NUM_CLIENTS];
  logic read_resp_valid[NUM_CLIENTS];
  logic [CELL_BITS-1:0] read_resp_data[NUM_CLIENTS];
  logic link_write_ready[NUM_CLIENTS];
  logic link_read_ready[NUM_CLIENTS];
  logic link_resp_valid[NUM_CLIENTS];
  cell_t link_resp_next[NUM_CLIENTS];
  logic free_ready[NUM_CLIENTS];

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    assign client_bus[client].alloc_valid = alloc_valid[client];
    assign client_bus[client].alloc_account = alloc_account[client];
    assign client_bus[client].write_valid = write_valid[client];
    assign client_bus[client].write_handle = write_handle[client];
    assign client_bus[client].write_data = write_data[client];
    assign client_bus[client].read_valid = read_valid[client];
    assign client_bus[client].read_handle = read_handle[client];
    assign client_bus[client].link_write_valid = link_write_valid[client];
    assign client_bus[client].link_write_handle = link_write_handle[client];
    assign client_bus[client].link_write_next = link_write_next[client];
    assign client_bus[client].link_read_valid = link_read_valid[client];
    assign client_bus[client].link_read_handle = link_read_handle[client];
    assign client_bus[client].free_valid = free_valid[client];
    assign client_bus[client].free_handle = free_handle[client];

    assign alloc_ready[client] = client_bus[client].alloc_ready;
    assign alloc_resp_valid[client] = client_bus[client].alloc_resp_valid;
    assign alloc_resp_ok[client] = client_bus[client].alloc_resp_ok;
    assign alloc_resp_handle[client] = client_bus[client].alloc_resp_handle;
    assign write_ready[client] = client_bus[client].write_ready;
    assign read_ready[client] = client_bus[client].read_ready;
    assign read_resp_valid[client] = client_bus[client].read_resp_valid;
    assign read_resp_data[client] = client_bus[client].read_resp_data;
    assign link_write_ready[client] = client_bus[client].link_write_ready;
    assign link_read_ready[client] = client_bus[client].link_read_ready;
    assign link_resp_valid[client] = client_bus[client].link_resp_valid;
    assign link_resp_next[client] = client_bus[client].link_resp_next;
    assign free_ready[client] = client_bus[client].free_ready;
  end

  // Random numbers from the test seed
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int random_below(int limit);
    return (limit <= 0) ? 0 : int'(random32() % limit);
  endfunction

  function automatic bit chance(int percent);
    return random_below(100) < percent;
  endfunction

  function automatic logic [CELL_BITS-1:0] random_cell();
    logic [CELL_BITS-1:0] value;
    for (int word = 0; word < CELL_BITS / 32; word++) begin
      value[32*word+:32] = random32();
    end
    return value;
  endfunction

  // Error reporting
  int error_count = 0;
  string test_name = "smoke";
  int unsigned seed = 1;

  function automatic void report_error(string message);
    $display("ERROR %0t: %s", $time, message);
    error_count++;
    if (error_count >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Reference model and testbench state
  buf_mgr_model model = new();

  int cell_owner[NUM_CELLS];
  int cell_pending[NUM_CELLS];
  bit cell_written[NUM_CELLS];
  logic [CELL_BITS-1:0] cell_data[NUM_CELLS];
  bit cell_linked[NUM_CELLS];
  cell_t cell_next[NUM_CELLS];
  int cell_account[NUM_CELLS];
  bit cell_shared[NUM_CELLS];

  int held[NUM_CLIENTS][$];
  alloc_expect_t alloc_expect[NUM_CLIENTS][$];
  read_expect_t read_expect[NUM_CLIENTS][$];
  link_expect_t link_expect[NUM_CLIENTS][$];

  bit table_expect_valid;
  bit table_expect_error;
  logic [TABLE_DATA_W-1:0] table_expect_data;
  bit table_expect_check_data;

  // Traffic knobs
  bit traffic_on;
  int alloc_rate[NUM_CLIENTS];
  int write_rate[NUM_CLIENTS];
  int read_rate[NUM_CLIENTS];
  int link_rate[NUM_CLIENTS];
  int free_rate[NUM_CLIENTS];
  int transfer_rate[NUM_CLIENTS];
  int max_held[NUM_CLIENTS];
  int free_budget[NUM_CLIENTS];
  int armed_client = -1;
  int armed_account;
  int client_accounts[NUM_CLIENTS][$];

  // Counters
  longint unsigned cycle;
  int alloc_handshakes;
  int free_handshakes;
  int alloc_refusals;
  int alloc_answers;
  int reads_checked;
  int links_checked;
  int table_reads_checked;

  function automatic void clear_state();
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      cell_owner[cell_index]   = -1;
      cell_pending[cell_index] = 0;
      cell_written[cell_index] = 0;
      cell_linked[cell_index]  = 0;
    end
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      held[client].delete();
      alloc_expect[client].delete();
      read_expect[client].delete();
      link_expect[client].delete();
    end
    table_expect_valid = 0;
    model.reset();
  endfunction

  function automatic void traffic_off_all();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      alloc_rate[client] = 0;
      write_rate[client] = 0;
      read_rate[client] = 0;
      link_rate[client] = 0;
      free_rate[client] = 0;
      transfer_rate[client] = 0;
      free_budget[client] = -1;
    end
  endfunction

  function automatic int pick_held(int client, bit need_written, bit need_linked, bit need_idle);
    int candidates[$];
    foreach (held[client][index]) begin
      int cell_index;
      cell_index = held[client][index];
      if ((!need_written || cell_written[cell_index]) && (!need_linked || cell_linked[cell_index])
          && (!need_idle || cell_pending[cell_index] == 0)) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[random_below(candidates.size())];
  endfunction

  // Check answers, update the model and raise new requests
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_state();
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        alloc_valid[client] <= 1'b0;
        write_valid[client] <= 1'b0;
        read_valid[client] <= 1'b0;
        link_write_valid[client] <= 1'b0;
        link_read_valid[client] <= 1'b0;
        free_valid[client] <= 1'b0;
      end
    end else begin
      int alloc_count;
      int free_count;
      cycle++;

      // Check the answers
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (alloc_resp_valid[client]) begin
          alloc_expect_t expected;
          if (alloc_expect[client].size() == 0) begin
            report_error($sformatf("client %0d: allocation answer with none expected", client));
          end else begin
            expected = alloc_expect[client].pop_front();
            alloc_answers++;
            if (alloc_resp_ok[client] !== expected.ok) begin
              report_error($sformatf(
                           "client %0d: account %0d allocation ok=%0b, model %0b",
                           client,
                           expected.account,
                           alloc_resp_ok[client],
                           expected.ok
                           ));
            end else if (expected.ok) begin
              int cell_index;
              cell_index = int'(alloc_resp_handle[client]);
              if (cell_owner[cell_index] != -1) begin
                report_error($sformatf(
                             "client %0d: cell %0d given while owned by client %0d",
                             client,
                             cell_index,
                             cell_owner[cell_index]
                             ));
              end
              cell_owner[cell_index]   = client;
              cell_pending[cell_index] = 0;
              cell_written[cell_index] = 0;
              cell_linked[cell_index]  = 0;
              cell_account[cell_index] = expected.account;
              cell_shared[cell_index]  = expected.shared;
              held[client].push_back(cell_index);
            end else begin
              alloc_refusals++;
            end
          end
        end

        if (read_resp_valid[client]) begin
          read_expect_t expected;
          if (read_expect[client].size() == 0) begin
            report_error($sformatf("client %0d: read answer with none expected", client));
          end else begin
            expected = read_expect[client].pop_front();
            cell_pending[expected.cell_index]--;
            reads_checked++;
            if (read_resp_data[client] !== expected.data) begin
              report_error($sformatf(
                           "client %0d: cell %0d read %h, expected %h",
                           client,
                           expected.cell_index,
                           read_resp_data[client],
                           expected.data
                           ));
            end
          end
        end

        if (link_resp_valid[client]) begin
          link_expect_t expected;
          if (link_expect[client].size() == 0) begin
            report_error($sformatf("client %0d: link answer with none expected", client));
          end else begin
            expected = link_expect[client].pop_front();
            cell_pending[expected.cell_index]--;
            links_checked++;
            if (link_resp_next[client] !== expected.next) begin
              report_error($sformatf(
                           "client %0d: cell %0d next %0d, expected %0d",
                           client,
                           expected.cell_index,
                           link_resp_next[client],
                           expected.next
                           ));
            end
          end
        end
      end

      // Check the table answer
      if (table_bus.resp_valid) begin
        if (!table_expect_valid) begin
          report_error("table answer with none expected");
        end else begin
          if (table_bus.resp_error !== table_expect_error) begin
            report_error(
                $sformatf(
                "table resp_error=%0b, expected %0b", table_bus.resp_error, table_expect_error));
          end
          if (table_expect_check_data && table_bus.resp_data !== table_expect_data) begin
            report_error($sformatf(
                         "table data %h, expected %h", table_bus.resp_data, table_expect_data));
          end
          if (table_expect_check_data) begin
            table_reads_checked++;
          end
        end
        table_expect_valid = 0;
      end

      // Apply a table operation ahead of this clock's allocation and free
      if (table_bus.req_valid && table_bus.req_ready) begin
        bit known;
        int index;
        index = int'(table_bus.req_index);
        known = (table_bus.req_table == TABLE_ACCOUNT) && (index < NUM_ACCOUNTS);
        table_expect_valid = 1;
        table_expect_check_data = 0;
        table_expect_data = '0;
        if (!known) begin
          table_expect_error = 1;
        end else if (table_bus.req_write) begin
          table_expect_error = !model.set_reservation(index, int'(table_bus.req_data[11:0]));
        end else begin
          table_expect_error = 0;
          table_expect_check_data = 1;
          table_expect_data[11:0] = 12'(model.reservation[index]);
          table_expect_data[27:16] = 12'(model.reserved_usage[index]);
          table_expect_data[43:32] = 12'(model.shared_usage[index]);
        end
      end

      // Take the allocations
      alloc_count = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (alloc_valid[client] && alloc_ready[client]) begin
          alloc_expect_t expected;
          bit shared;
          alloc_count++;
          alloc_handshakes++;
          expected.account = int'(alloc_account[client]);
          expected.ok = model.allocate(expected.account, shared);
          expected.shared = shared;
          alloc_expect[client].push_back(expected);
          alloc_valid[client] <= 1'b0;
        end
      end
      if (alloc_count > 1) begin
        report_error("more than one allocation accepted in a clock");
      end

      // Take the frees
      free_count = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (free_valid[client] && free_ready[client]) begin
          int cell_index;
          cell_index = int'(free_handle[client]);
          free_count++;
          free_handshakes++;
          model.release_cell(cell_account[cell_index], cell_shared[cell_index]);
          cell_owner[cell_index]   = -1;
          cell_pending[cell_index] = 0;
          free_valid[client] <= 1'b0;
        end
      end
      if (free_count > 1) begin
        report_error("more than one free accepted in a clock");
      end

      // Take the cell and link accesses
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (write_valid[client] && write_ready[client]) begin
          int cell_index;
          cell_index = int'(write_handle[client]);
          cell_data[cell_index] = write_data[client];
          cell_written[cell_index] = 1;
          cell_pending[cell_index]--;
          write_valid[client] <= 1'b0;
        end
        if (read_valid[client] && read_ready[client]) begin
          read_expect_t expected;
          expected.cell_index = int'(read_handle[client]);
          expected.data = cell_data[expected.cell_index];
          read_expect[client].push_back(expected);
          read_valid[client] <= 1'b0;
        end
        if (link_write_valid[client] && link_write_ready[client]) begin
          int cell_index;
          cell_index = int'(link_write_handle[client]);
          cell_next[cell_index] = link_write_next[client];
          cell_linked[cell_index] = 1;
          cell_pending[cell_index]--;
          link_write_valid[client] <= 1'b0;
        end
        if (link_read_valid[client] && link_read_ready[client]) begin
          link_expect_t expected;
          expected.cell_index = int'(link_read_handle[client]);
          expected.next = cell_next[expected.cell_index];
          link_expect[client].push_back(expected);
          link_read_valid[client] <= 1'b0;
        end
      end

      // Drive new requests
      if (armed_client >= 0) begin
        alloc_valid[armed_client]   <= 1'b1;
        alloc_account[armed_client] <= account_t'(armed_account);
        armed_client = -1;
      end
      if (traffic_on) begin
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          bit alloc_busy;
          bit write_busy;
          bit read_busy;
          bit link_write_busy;
          bit link_read_busy;
          bit free_busy;
          alloc_busy = alloc_valid[client] && !alloc_ready[client];
          write_busy = write_valid[client] && !write_ready[client];
          read_busy = read_valid[client] && !read_ready[client];
          link_write_busy = link_write_valid[client] && !link_write_ready[client];
          link_read_busy = link_read_valid[client] && !link_read_ready[client];
          free_busy = free_valid[client] && !free_ready[client];

          if (!alloc_busy && client_accounts[client].size() != 0 && chance(
                  alloc_rate[client]
              ) && (held[client].size() + alloc_expect[client].size() < max_held[client])) begin
            alloc_valid[client] <= 1'b1;
            alloc_account[client] <= account_t'(client_accounts[client][random_below(
                client_accounts[client].size()
            )]);
          end

          if (!write_busy && chance(write_rate[client])) begin
            int index;
            index = pick_held(client, 0, 0, 0);
            if (index >= 0) begin
              int cell_index;
              cell_index = held[client][index];
              cell_pending[cell_index]++;
              write_valid[client]  <= 1'b1;
              write_handle[client] <= cell_t'(cell_index);
              write_data[client]   <= random_cell();
            end
          end

          if (!read_busy && chance(read_rate[client])) begin
            int index;
            index = pick_held(client, 1, 0, 0);
            if (index >= 0) begin
              int cell_index;
              cell_index = held[client][index];
              cell_pending[cell_index]++;
              read_valid[client]  <= 1'b1;
              read_handle[client] <= cell_t'(cell_index);
            end
          end

          if (!link_write_busy && chance(link_rate[client])) begin
            int index;
            index = pick_held(client, 0, 0, 0);
            if (index >= 0) begin
              int cell_index;
              cell_index = held[client][index];
              cell_pending[cell_index]++;
              link_write_valid[client]  <= 1'b1;
              link_write_handle[client] <= cell_t'(cell_index);
              link_write_next[client]   <= cell_t'(random32());
            end
          end

          if (!link_read_busy && chance(link_rate[client])) begin
            int index;
            index = pick_held(client, 0, 1, 0);
            if (index >= 0) begin
              int cell_index;
              cell_index = held[client][index];
              cell_pending[cell_index]++;
              link_read_valid[client]  <= 1'b1;
              link_read_handle[client] <= cell_t'(cell_index);
            end
          end

          if (!free_busy && free_budget[client] != 0 && chance(free_rate[client])) begin
            int index;
            index = pick_held(client, 0, 0, 1);
            if (index >= 0) begin
              int cell_index;
              cell_index = held[client][index];
              if (free_budget[client] > 0) begin
                free_budget[client]--;
              end
              held[client].delete(index);
              cell_pending[cell_index]++;
              free_valid[client]  <= 1'b1;
              free_handle[client] <= cell_t'(cell_index);
            end
          end

          if (chance(transfer_rate[client])) begin
            int index;
            index = pick_held(client, 1, 0, 1);
            if (index >= 0) begin
              int cell_index;
              int target;
              cell_index = held[client][index];
              target = random_below(NUM_CLIENTS);
              held[client].delete(index);
              held[target].push_back(cell_index);
              cell_owner[cell_index] = target;
            end
          end
        end
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > longint'(CLOCK_LIMIT)) begin
      $fatal(1, "ERROR watchdog: test %s ran past %0d clocks", test_name, CLOCK_LIMIT);
    end
  end

  // Register access
  task automatic csr_access(input bit write, input logic [CSR_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    @(posedge clk);
    csr_bus.req_valid <= 1'b1;
    csr_bus.req_write <= write;
    csr_bus.req_addr  <= addr;
    csr_bus.req_wdata <= wdata;
    do begin
      @(posedge clk);
    end while (!csr_bus.req_ready);
    csr_bus.req_valid <= 1'b0;
    while (!csr_bus.resp_valid) begin
      @(posedge clk);
    end
    rdata = csr_bus.resp_rdata;
    error = csr_bus.resp_error;
  endtask

  task automatic csr_read(input logic [CSR_ADDR_W-1:0] addr, output logic [31:0] rdata);
    bit error;
    csr_access(0, addr, '0, rdata, error);
    if (error) begin
      report_error($sformatf("register %0h read answered with an error", addr));
    end
  endtask

  task automatic csr_write(input logic [CSR_ADDR_W-1:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    csr_access(1, addr, wdata, rdata, error);
    if (error) begin
      report_error($sformatf("register %0h write answered with an error", addr));
    end
  endtask

  task automatic set_alpha(int shift);
    drain();
    csr_write(REG_ALPHA_SHIFT, 32'(shift) & 32'hF);
    model.alpha_shift = shift;
  endtask

  // Access a table and check the answer against the model
  task automatic table_access(input bit write, input table_id_e table_id, input int index,
                              input logic [TABLE_DATA_W-1:0] data, output bit error,
                              output logic [TABLE_DATA_W-1:0] rdata);
    @(posedge clk);
    table_bus.req_valid <= 1'b1;
    table_bus.req_write <= write;
    table_bus.req_table <= table_id;
    table_bus.req_index <= TABLE_INDEX_W'(index);
    table_bus.req_data  <= data;
    do begin
      @(posedge clk);
    end while (!table_bus.req_ready);
    table_bus.req_valid <= 1'b0;
    while (!table_bus.resp_valid) begin
      @(posedge clk);
    end
    error = table_bus.resp_error;
    rdata = table_bus.resp_data;
  endtask

  task automatic set_reservation(int account, int value, bit expect_ok = 1);
    bit error;
    logic [TABLE_DATA_W-1:0] rdata;
    table_access(1, TABLE_ACCOUNT, account, TABLE_DATA_W'(value), error, rdata);
    if (error == expect_ok) begin
      report_error($sformatf("reservation %0d for account %0d: error=%0b", value, account, error));
    end
  endtask

  task automatic read_account(int account);
    bit error;
    logic [TABLE_DATA_W-1:0] rdata;
    table_access(0, TABLE_ACCOUNT, account, '0, error, rdata);
  endtask

  // Commit handshake around staged writes
  task automatic begin_commit();
    int waited;
    @(posedge clk);
    table_bus.pause_request <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!table_bus.paused && waited < 100);
    if (!table_bus.paused || waited > 64) begin
      report_error($sformatf("paused after %0d clocks", waited));
    end
  endtask

  task automatic end_commit();
    @(posedge clk);
    table_bus.pause_request <= 1'b0;
    repeat (3) @(posedge clk);
    if (table_bus.paused) begin
      report_error("paused still high after the commit");
    end
  endtask

  // Let every request and answer drain
  task automatic drain();
    bit busy;
    int waited;
    traffic_on = 0;
    waited = 0;
    do begin
      @(posedge clk);
      busy = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        busy |= alloc_valid[client] || write_valid[client] || read_valid[client]
            || link_write_valid[client] || link_read_valid[client] || free_valid[client]
            || alloc_expect[client].size() != 0 || read_expect[client].size() != 0
            || link_expect[client].size() != 0;
      end
      waited++;
    end while (busy && waited < 10000);
    if (busy) begin
      report_error("traffic did not drain");
    end
    repeat (8) @(posedge clk);
  endtask

  // Compare the status registers and every account with the model while idle
  task automatic check_idle(string label, bit all_accounts = 0);
    logic [31:0] value;
    drain();

    // Compare the status registers
    csr_read(REG_FREE_CELLS, value);
    if (int'(value) != model.free_cells) begin
      report_error($sformatf("%s: FREE_CELLS %0d, model %0d", label, value, model.free_cells));
    end
    csr_read(REG_FREE_SHARED, value);
    if (int'(signed'(value)) != model.free_shared()) begin
      report_error(
          $sformatf(
          "%s: FREE_SHARED %0d, model %0d", label, int'(signed'(value)), model.free_shared()));
    end
    csr_read(REG_RESERVED_SUM, value);
    if (int'(value) != model.reservation_sum()) begin
      report_error($sformatf(
                   "%s: RESERVED_SUM %0d, model %0d", label, value, model.reservation_sum()));
    end
    csr_read(REG_REFUSED, value);
    if (int'(value) != model.refused) begin
      report_error($sformatf("%s: REFUSED %0d, model %0d", label, value, model.refused));
    end

    // Compare the accounts in use
    for (int account = 0; account < NUM_ACCOUNTS; account++) begin
      if (all_accounts || model.reservation[account] != 0 || model.reserved_usage[account] != 0
          || model.shared_usage[account] != 0) begin
        read_account(account);
      end
    end

    $display("[tb] %s: idle check at clock %0d, free %0d, shared pool %0d, refused %0d", label,
             cycle, model.free_cells, model.free_shared(), model.refused);
  endtask

  // Reset and wait for the init sweep
  task automatic reset_block(int clocks);
    int sweep;
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
    sweep = 0;
    do begin
      @(posedge clk);
      sweep++;
    end while (!init_done && sweep < 5000);
    if (!init_done || sweep > INIT_SWEEP_CYCLES) begin
      report_error($sformatf("init sweep took %0d clocks", sweep));
    end
    $display("[tb] init sweep done after %0d clocks", sweep);
  endtask

  // Run random traffic for a number of clocks
  task automatic run_traffic(int clocks);
    traffic_on = 1;
    repeat (clocks) @(posedge clk);
  endtask

  task automatic free_everything();
    traffic_off_all();
    drain();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      free_rate[client] = 100;
    end
    traffic_on = 1;
    while (1) begin
      int total;
      @(posedge clk);
      total = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        total += held[client].size();
      end
      if (total == 0) begin
        break;
      end
    end
    traffic_off_all();
    drain();
  endtask

  function automatic void random_profile(int level, bit heavy = 0);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      alloc_rate[client] = heavy ? 50 + random_below(50) : 10 + random_below(40);
      write_rate[client] = 20 + random_below(60);
      read_rate[client] = 10 + random_below(60);
      link_rate[client] = random_below(30);
      free_rate[client] = heavy ? 1 + random_below(6) : 5 + random_below(30);
      transfer_rate[client] = random_below(10);
      max_held[client] = level;
    end
  endfunction

  function automatic void assign_accounts(int first, int count_per_client);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_accounts[client].delete();
      for (int index = 0; index < count_per_client; index++) begin
        client_accounts[client].push_back(
            (first + client * count_per_client + index) % NUM_ACCOUNTS);
      end
    end
  endfunction

  // Allocate on one client until the first refusal and return the cells granted
  task automatic fill_until_refused(int client, int account, output int granted,
                                    input int accounts = 1);
    int refusals;
    traffic_off_all();
    client_accounts[client].delete();
    for (int index = 0; index < accounts; index++) begin
      client_accounts[client].push_back(account + index);
    end
    alloc_rate[client] = 100;
    max_held[client] = NUM_CELLS + 16;
    refusals = alloc_refusals;
    traffic_on = 1;
    while (alloc_refusals == refusals) begin
      @(posedge clk);
    end
    alloc_rate[client] = 0;
    drain();
    granted = held[client].size();
  endtask

  // Tests
  task automatic test_smoke();
    logic [31:0] value;
    bit error;
    logic [TABLE_DATA_W-1:0] rdata;
    csr_read(REG_STATUS, value);
    if (value[0] !== 1'b1) begin
      report_error("STATUS.INIT_DONE not set");
    end
    check_idle("reset values");

    $display("[tb] allocate, write, read back, link and free on every client");
    traffic_off_all();
    assign_accounts(0, 2);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      alloc_rate[client] = 50;
      write_rate[client] = 50;
      read_rate[client]  = 50;
      link_rate[client]  = 30;
      free_rate[client]  = 10;
      max_held[client]   = 8;
    end
    run_traffic(2000);
    check_idle("smoke traffic");
    if (reads_checked == 0 || links_checked == 0) begin
      report_error("smoke traffic read nothing back");
    end

    $display("[tb] register and table errors");
    csr_access(0, 10'h006, '0, value, error);
    if (!error) report_error("unmapped register 0x006 read without error");
    csr_access(0, 10'h3FF, '0, value, error);
    if (!error) report_error("unmapped register 0x3FF read without error");
    csr_access(1, REG_FREE_CELLS, 32'h1, value, error);
    if (!error) report_error("write to FREE_CELLS accepted");
    csr_access(1, REG_REFUSED, 32'h0, value, error);
    if (!error) report_error("write to REFUSED accepted");
    csr_access(1, REG_ALPHA_SHIFT, 32'hFFFF_FFF9, value, error);
    if (error) report_error("write to ALPHA_SHIFT refused");
    csr_read(REG_ALPHA_SHIFT, value);
    if (value !== 32'h9) report_error($sformatf("ALPHA_SHIFT read %h after writing ...F9", value));
    model.alpha_shift = -7;
    set_alpha(0);
    table_access(0, TABLE_ACCOUNT, NUM_ACCOUNTS, '0, error, rdata);
    table_access(1, TABLE_ACCOUNT, 4095, 128'd5, error, rdata);
    table_access(0, TABLE_CAN_EXACT, 3, '0, error, rdata);
    table_access(1, TABLE_METER_B, 3, 128'd5, error, rdata);
    set_reservation(3, 1000);
    set_reservation(4, 792);
    set_reservation(5, 1, 0);
    set_reservation(3, 1001, 0);
    set_reservation(4, 4095, 0);
    set_reservation(3, 0);
    set_reservation(4, 0);
    check_idle("after table errors", 1);
  endtask

  task automatic test_random(int level, int rounds, bit heavy);
    int shifts[5] = '{-2, -1, 0, 1, 2};

    // Reserve cells for some accounts
    assign_accounts(random_below(NUM_ACCOUNTS), 3);
    begin_commit();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      foreach (client_accounts[client][index]) begin
        if (chance(40)) begin
          int account;
          account = client_accounts[client][index];
          set_reservation(account, 5 + random_below(40));
        end
      end
    end
    end_commit();

    // Run rounds of random traffic at random shifts
    for (int round = 0; round < rounds; round++) begin
      set_alpha(shifts[random_below(5)]);
      random_profile(level, heavy);
      $display("[tb] round %0d: alpha shift %0d, up to %0d cells per client", round,
               model.alpha_shift, level);
      run_traffic(3000);
      check_idle($sformatf("round %0d", round));
    end

    // Check the pressure, then free everything
    if (heavy && model.refused == 0) begin
      report_error("pressure test refused nothing");
    end
    free_everything();
    check_idle("after freeing everything", 1);
  endtask

  task automatic test_threshold();
    int granted;
    int expected[int];
    int shifts[6] = '{0, -1, 1, -3, 3, -8};
    int contention_shifts[2] = '{-2, 2};
    expected[0]  = 1024;
    expected[-1] = 683;
    expected[1]  = 1366;
    foreach (shifts[index]) begin
      set_alpha(shifts[index]);
      fill_until_refused(2, 17, granted);
      $display("[tb] alpha shift %0d: one account holds %0d shared cells", shifts[index], granted);
      if (expected.exists(shifts[index]) && granted != expected[shifts[index]]) begin
        report_error($sformatf(
                     "alpha shift %0d granted %0d cells, expected %0d",
                     shifts[index],
                     granted,
                     expected[shifts[index]]
                     ));
      end
      check_idle($sformatf("full at shift %0d", shifts[index]));
      free_everything();
    end

    $display("[tb] several accounts against a negative and a positive shift");
    foreach (contention_shifts[index]) begin
      set_alpha(contention_shifts[index]);
      traffic_off_all();
      assign_accounts(40, 1);
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        alloc_rate[client] = 60;
        free_rate[client]  = 3;
        max_held[client]   = 600;
      end
      run_traffic(6000);
      check_idle($sformatf("contention at shift %0d", model.alpha_shift));
      free_everything();
    end
    if (model.refused == 0) begin
      report_error("threshold test refused nothing");
    end
  endtask

  task automatic test_reservation_change();
    int accounts[8] = '{0, 1, 2, 3, 256, 257, 258, 263};
    traffic_off_all();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_accounts[client].delete();
      client_accounts[client].push_back(accounts[client%8]);
      client_accounts[client].push_back(accounts[(client+3)%8]);
    end
    set_alpha(-1);
    begin_commit();
    foreach (accounts[index]) begin
      set_reservation(accounts[index], 100);
    end
    end_commit();

    $display("[tb] fill the reservations");
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      alloc_rate[client] = 40;
      write_rate[client] = 20;
      read_rate[client]  = 20;
      free_rate[client]  = 2;
      max_held[client]   = 250;
    end
    run_traffic(3000);
    check_idle("reservations in use");

    for (int step = 0; step < 12; step++) begin
      int account;
      int value;
      account = accounts[random_below(8)];
      case (random_below(
          4
      ))
        0: value = random_below(10);
        1:
        value = model.reserved_usage[account] > 0 ? random_below(model.reserved_usage[account]) : 0;
        2: value = model.reserved_usage[account] + random_below(200);
        default:
        value = RESERVATION_LIMIT - model.reservation_sum() + model.reservation[account]
            + 1 + random_below(50);
      endcase
      $display("[tb] step %0d: account %0d reservation %0d -> %0d, reserved usage %0d", step,
               account, model.reservation[account], value, model.reserved_usage[account]);
      random_profile(250, step % 2);
      traffic_on = 1;
      begin_commit();
      set_reservation(
          account, value,
          model.reservation_sum() - model.reservation[account] + value <= RESERVATION_LIMIT);
      end_commit();
      run_traffic(1500);
      check_idle($sformatf("after step %0d", step));
    end

    $display("[tb] free every cell so that lowered reservations drain");
    free_everything();
    check_idle("drained", 1);
    if (model.free_shared() != NUM_CELLS - model.reservation_sum()) begin
      report_error(
          $sformatf(
          "idle pool %0d, expected %0d", model.free_shared(), NUM_CELLS - model.reservation_sum()));
    end
  endtask

  task automatic test_sustained();
    int start_allocs;
    int start_frees;
    int start_refusals;
    int window;

    // Run every client at full rate
    window = 4000;
    set_alpha(7);
    traffic_off_all();
    assign_accounts(256, 1);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      alloc_rate[client] = 100;
      free_rate[client]  = 100;
      max_held[client]   = 64;
    end

    // Count over the window after a settling run
    run_traffic(200);
    start_allocs = alloc_handshakes;
    start_frees = free_handshakes;
    start_refusals = alloc_refusals;
    run_traffic(window);
    $display("[tb] %0d clocks: %0d allocations and %0d frees accepted, %0d refused", window,
             alloc_handshakes - start_allocs, free_handshakes - start_frees,
             alloc_refusals - start_refusals);

    // Check one allocation and one free per clock
    if (alloc_handshakes - start_allocs != window || free_handshakes - start_frees != window) begin
      report_error("one allocation and one free per clock not sustained");
    end
    if (alloc_refusals != start_refusals) begin
      report_error("allocations refused during the rate test");
    end

    free_everything();
    check_idle("after the rate test", 1);
  endtask

  task automatic test_exhaustion();
    int granted;
    // A single account stops short of the last cells even at the largest shift, so spread over 40
    set_alpha(7);
    fill_until_refused(4, 100, granted, 40);
    $display("[tb] pool exhausted with %0d cells held", granted);
    if (granted != NUM_CELLS) begin
      report_error($sformatf("exhaustion granted %0d cells", granted));
    end
    check_idle("exhausted");

    $display("[tb] a reservation with no free cell is refused");
    set_reservation(9, 10);
    traffic_off_all();
    client_accounts[5].delete();
    client_accounts[5].push_back(9);
    alloc_rate[5] = 100;
    max_held[5]   = 3;
    run_traffic(40);
    check_idle("reserved account refused");
    if (held[5].size() != 0) begin
      report_error("reserved allocation granted without a free cell");
    end

    $display("[tb] one free lets the reserved account in");
    free_rate[4] = 100;
    free_budget[4] = 1;
    alloc_rate[5] = 100;
    max_held[5] = 5;
    run_traffic(40);
    check_idle("one cell freed");
    if (held[5].size() != 1) begin
      report_error($sformatf("reserved account holds %0d cells after one free", held[5].size()));
    end

    $display("[tb] recover");
    free_everything();
    set_reservation(9, 0);
    check_idle("recovered", 1);
    fill_until_refused(4, 100, granted, 40);
    if (granted != NUM_CELLS) begin
      report_error($sformatf("second exhaustion granted %0d cells", granted));
    end
    free_everything();
    check_idle("recovered again");
  endtask

  task automatic test_reset();
    int sweep;
    bit error;
    logic [TABLE_DATA_W-1:0] rdata;
    assign_accounts(0, 4);
    for (int round = 0; round < 3; round++) begin
      random_profile(100);
      set_alpha(random_below(5) - 2);
      run_traffic(500 + random_below(2000));
      $display("[tb] reset in mid-traffic at clock %0d", cycle);
      traffic_on = 0;
      rst_n <= 1'b0;
      repeat (2 + random_below(20)) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);

      // Arm an allocation during the sweep so that it meets the first open clock
      client_accounts[7].delete();
      client_accounts[7].push_back(256);
      armed_client = 7;
      armed_account = 256;
      sweep = 1;

      // Wait for init, with no allocation taken before it
      forever begin
        @(posedge clk);
        sweep++;
        if (init_done) begin
          break;
        end
        if (alloc_valid[7] && alloc_ready[7]) begin
          report_error("allocation accepted during the init sweep");
        end
      end

      $display("[tb] init sweep took %0d clocks", sweep);
      if (sweep > INIT_SWEEP_CYCLES) begin
        report_error($sformatf("init sweep took %0d clocks", sweep));
      end
      if (!(alloc_valid[7] && alloc_ready[7])) begin
        report_error("allocation not accepted in the first clock after init");
      end

      // Check the grant and the idle state
      drain();
      if (held[7].size() != 1) begin
        report_error("first allocation after reset not granted");
      end
      table_access(0, TABLE_ACCOUNT, 256, '0, error, rdata);
      check_idle($sformatf("after reset %0d", round));
    end

    // Run traffic after the last reset
    random_profile(100);
    run_traffic(2000);
    check_idle("traffic after the last reset");
  endtask

  // Back-to-back operations on two accounts across the reservation boundary
  task automatic test_forwarding();
    int accounts[2] = '{5, 6};

    // Give every client the two accounts
    set_alpha(-8);
    traffic_off_all();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_accounts[client].delete();
      client_accounts[client].push_back(accounts[0]);
      client_accounts[client].push_back(accounts[1]);
      alloc_rate[client] = 100;
      free_rate[client]  = 100;
      max_held[client]   = 2;
    end

    // Change a reservation under traffic at each step
    set_reservation(accounts[0], 8);
    set_reservation(accounts[1], 8);
    for (int step = 0; step < 16; step++) begin
      int account;
      int value;
      account = accounts[step%2];
      value = random_below(4) == 0 ? 0 : random_below(16);
      traffic_on = 1;
      repeat (200) begin
        @(posedge clk);
        if (chance(5)) begin
          read_account(accounts[random_below(2)]);
        end
      end
      begin_commit();
      set_reservation(account, value);
      end_commit();
      if (step % 4 == 3) begin
        check_idle($sformatf("forwarding step %0d", step));
      end
    end

    // Check that both classes and a refusal were seen
    free_everything();
    check_idle("after forwarding", 1);
    if (model.granted_reserved == 0 || model.granted_shared == 0 || model.refused == 0) begin
      report_error("forwarding test did not use both classes and refusal");
    end
  endtask

  task automatic test_commit();
    int accounts[4] = '{10, 20, 30, 40};
    assign_accounts(8, 3);
    for (int client = 0; client < 4; client++) begin
      client_accounts[client].push_back(accounts[client]);
    end
    random_profile(80);
    traffic_on = 1;
    for (int commit = 0; commit < 6; commit++) begin
      run_traffic(300 + random_below(500));
      $display("[tb] commit %0d under traffic", commit);
      begin_commit();
      for (int write = 0; write < 4 + random_below(12); write++) begin
        int account;
        int value;
        bit fits;
        account = accounts[random_below(4)];
        value = random_below(600);
        fits = model.reservation_sum() - model.reservation[account] + value <= RESERVATION_LIMIT;
        set_reservation(account, value, fits);
        read_account(account);
      end
      end_commit();
    end
    run_traffic(1000);
    check_idle("after commits");
    free_everything();
    check_idle("after freeing everything", 1);
  endtask

  initial begin
    if ($value$plusargs("test=%s", test_name)) begin
    end
    if ($value$plusargs("seed=%d", seed)) begin
    end
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng_state == 0) begin
      rng_state = 1;
    end
    $display("[tb] test %s seed %0d", test_name, seed);

    cycle = 0;
    traffic_on = 0;
    traffic_off_all();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      max_held[client] = 16;
    end
    csr_bus.req_valid = 1'b0;
    csr_bus.req_write = 1'b0;
    csr_bus.req_addr = '0;
    csr_bus.req_wdata = '0;
    table_bus.req_valid = 1'b0;
    table_bus.req_write = 1'b0;
    table_bus.req_table = TABLE_ACCOUNT;
    table_bus.req_index = '0;
    table_bus.req_data = '0;
    table_bus.pause_request = 1'b0;

    reset_block(5);

    case (test_name)
      "smoke": test_smoke();
      "random": test_random(60, 4, 0);
      "pressure": test_random(400, 4, 1);
      "forwarding": test_forwarding();
      "threshold": test_threshold();
      "reservation_change": test_reservation_change();
      "sustained_rate": test_sustained();
      "exhaustion": test_exhaustion();
      "reset_traffic": test_reset();
      "commit": test_commit();
      default: report_error($sformatf("unknown test %s", test_name));
    endcase

    $display(
        "[tb] %0d allocations answered (%0d refused), %0d reads, %0d links, %0d table reads checked",
        alloc_answers, alloc_refusals, reads_checked, links_checked, table_reads_checked);
    if (error_count != 0) begin
      $fatal(1, "ERROR test %s failed with %0d errors", test_name, error_count);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
