// Register unit testbench

`timescale 1ns / 1ps

module tb;
  import kgw_pkg::*;

  localparam int NUM_WINDOWS = 14;
  localparam int NUM_TABLE_UNITS = 9;
  localparam int NUM_IRQ = 16;
  localparam int NUM_TABLES = 20;
  localparam int WATCHDOG_CYCLES = 600_000;
  localparam logic [7:0] REFUSE_MARK = 8'hEE;

  // Global window offsets (byte addresses)
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_CONTROL = 16'h000C;
  localparam logic [15:0] ADDR_SCRATCH = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] ADDR_TABLE_SELECT = 16'h0040;
  localparam logic [15:0] ADDR_TABLE_INDEX = 16'h0044;
  localparam logic [15:0] ADDR_TABLE_DATA0 = 16'h0048;
  localparam logic [15:0] ADDR_TABLE_COMMAND = 16'h0058;
  localparam logic [15:0] ADDR_TABLE_STATUS = 16'h005C;
  localparam logic [15:0] ADDR_COMMIT = 16'h0060;
  localparam logic [15:0] ADDR_COMMIT_STATUS = 16'h0064;
  localparam logic [15:0] ADDR_COMMIT_PAUSE = 16'h0068;

  localparam logic [1:0] CODE_READ = 2'd1;
  localparam logic [1:0] CODE_STAGE = 2'd2;
  localparam logic [1:0] CODE_DIRECT = 2'd3;

  logic clk;
  logic rst_n;
  logic operational;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic [NUM_IRQ-1:0] irq_sources;
  logic irq;

  kgw_csr_if windows[NUM_WINDOWS] ();
  kgw_table_if table_units[NUM_TABLE_UNITS] ();

  kgw_regs #(
    .NUM_WINDOWS(NUM_WINDOWS),
    .NUM_TABLE_UNITS(NUM_TABLE_UNITS),
    .NUM_IRQ(NUM_IRQ)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pprot(apb_pprot),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .windows(windows),
    .table_units(table_units),
    .irq_sources(irq_sources),
    .irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Random numbers and error reporting
  longint unsigned rng_state;
  int error_count;
  int cycle;
  string test_name;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  function automatic void fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    error_count++;
    if (error_count > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Table facts
  function automatic int table_size(input int table_id);
    case (table_id)
      0: return 2048;
      1, 2: return 64;
      3: return 6;
      4: return 264;
      5, 8, 11, 12, 13, 14, 15: return 256;
      6, 7: return 1024;
      9, 10, 16, 17: return 512;
      18, 19: return 8;
      default: return 0;
    endcase
  endfunction

  function automatic int table_owner(input int table_id);
    case (table_id)
      0, 1, 2, 3: return 0;
      4: return 1;
      5, 6, 7: return 2;
      8: return 3;
      9, 11, 13: return 4;
      10, 12, 14: return 5;
      15: return 6;
      16, 18: return 7;
      17, 19: return 8;
      default: return -1;
    endcase
  endfunction

  function automatic bit table_direct(input int table_id);
    return table_id inside {6, 7, 16, 17};
  endfunction

  function automatic logic [127:0] table_pattern(input int table_id, input int index);
    return {8'h5A, 8'(table_id), 16'(index), 32'(index * 7 + table_id), 32'hC0DE_0000 | 32'(index), 32'(table_id * 1000 + index)};
  endfunction

  function automatic logic [31:0] window_pattern(input int window, input int offset);
    return {4'(window), 12'(offset), 16'(offset * 3 + window)};
  endfunction

  function automatic bit unit_refuses(input int table_id, input int index, input logic [127:0] data);
    return index >= table_size(table_id) || data[127:120] == REFUSE_MARK;
  endfunction

  // Contents that the unit models hold
  logic [127:0] unit_store[int];
  logic [31:0] window_store[int];
  // Contents that the monitor expects
  logic [127:0] expected_store[int];
  logic [31:0] expected_window[int];

  function automatic int table_key(input int table_id, input int index);
    return table_id * 4096 + index;
  endfunction

  typedef struct {
    int table_id;
    int index;
    logic [127:0] data;
  } stage_entry_t;

  // Monitor state
  stage_entry_t staged[$];
  stage_entry_t commit_queue[$];
  int window_requests;
  int table_requests;
  int commit_writes_seen;
  int max_pause_seen;
  int commits_done;

  // Window unit models
  int window_max_latency;
  int window_ready_percent;

  for (genvar w = 1; w < NUM_WINDOWS; w++) begin : g_window_model
    int countdown;
    bit pending;
    logic [31:0] response_data;
    bit response_error;

    always @(posedge clk) begin
      if (!rst_n) begin
        pending = 1'b0;
        windows[w].req_ready <= 1'b0;
        windows[w].resp_valid <= 1'b0;
        windows[w].resp_error <= 1'b0;
        windows[w].resp_rdata <= '0;
      end else begin
        windows[w].resp_valid <= 1'b0;

        // Take a request
        if (windows[w].req_valid && windows[w].req_ready) begin
          int offset;
          int key;
          offset = int'(windows[w].req_addr);
          key = w * 1024 + offset;

          // Check it against the APB access
          window_requests++;
          if (!(apb_psel && apb_penable) || int'(apb_paddr[15:12]) != w
              || apb_paddr[11:2] != windows[w].req_addr || apb_pwrite != windows[w].req_write
              || (apb_pwrite && apb_pwdata != windows[w].req_wdata)) begin
            fail($sformatf("window %0d request does not match the APB access", w));
          end
          if (pending) fail($sformatf("window %0d second request before the response", w));

          // Answer from the window store
          response_error = 1'b0;
          response_data = '0;
          if (windows[w].req_write) begin
            if (offset < 'h200) begin
              window_store[key] = windows[w].req_wdata;
            end else begin
              response_error = 1'b1;
            end
          end else if (offset < 'h300) begin
            response_data = window_store.exists(key) ? window_store[key] : window_pattern(w, offset);
          end else begin
            response_error = 1'b1;
          end
          pending = 1'b1;
          countdown = rand_range(1, window_max_latency);
        end

        // Respond after the latency
        if (pending) begin
          countdown--;
          if (countdown == 0) begin
            pending = 1'b0;
            windows[w].resp_valid <= 1'b1;
            windows[w].resp_error <= response_error;
            windows[w].resp_rdata <= response_data;
          end
        end

        // Drive a random ready
        windows[w].req_ready <= rand_range(0, 99) < window_ready_percent;
      end
    end
  end

  // Table unit models
  int pause_max_delay;
  bit pause_fixed;
  int table_ready_percent;
  int table_max_latency;

  for (genvar u = 0; u < NUM_TABLE_UNITS; u++) begin : g_table_model
    int countdown;
    bit pending;
    logic [127:0] response_data;
    bit response_error;
    int pause_countdown;
    int release_countdown;
    bit paused_now;

    always @(posedge clk) begin
      if (!rst_n) begin
        pending = 1'b0;
        paused_now = 1'b0;
        pause_countdown = -1;
        release_countdown = -1;
        table_units[u].req_ready <= 1'b0;
        table_units[u].resp_valid <= 1'b0;
        table_units[u].resp_error <= 1'b0;
        table_units[u].resp_data <= '0;
        table_units[u].paused <= 1'b0;
      end else begin
        table_units[u].resp_valid <= 1'b0;

        // Take a request
        if (table_units[u].req_valid && table_units[u].req_ready) begin
          int table_id;
          int index;
          logic [127:0] data;
          table_id = int'(table_units[u].req_table);
          index = int'(table_units[u].req_index);
          data = table_units[u].req_data;

          // Check the owner and the commit order
          if (table_owner(table_id) != u) begin
            fail($sformatf("table %0d request reached unit %0d", table_id, u));
          end
          if (pending) fail($sformatf("table unit %0d second request before the response", u));
          if (table_units[u].pause_request) begin
            if (!table_units[u].req_write) begin
              fail($sformatf("table read reached unit %0d during a commit", u));
            end else if (!paused_now || paused_vector() != '1) begin
              fail($sformatf("staged write reached unit %0d before every unit paused", u));
            end else if (commit_queue.size() == 0) begin
              fail($sformatf("unexpected write to table %0d index %0d", table_id, index));
            end else begin
              stage_entry_t expected;
              expected = commit_queue.pop_front();
              commit_writes_seen++;
              if (expected.table_id != table_id || expected.index != index || expected.data != data) begin
                fail($sformatf("staged write out of order: table %0d index %0d, expected table %0d index %0d",
                               table_id, index, expected.table_id, expected.index));
              end
            end
          end else begin
            table_requests++;
            if (table_units[u].req_write && !table_direct(table_id)) begin
              fail($sformatf("write to lookup table %0d outside a commit", table_id));
            end
          end

          // Answer from the unit store
          response_error = unit_refuses(table_id, index, table_units[u].req_write ? data : '0);
          response_data = '0;
          if (table_units[u].req_write) begin
            if (!response_error) unit_store[table_key(table_id, index)] = data;
          end else if (!response_error) begin
            response_data = unit_store.exists(table_key(table_id, index)) ? unit_store[table_key(table_id, index)]
                                                                           : table_pattern(table_id, index);
          end
          pending = 1'b1;
          countdown = rand_range(1, table_max_latency);
        end

        // Respond after the latency
        if (pending) begin
          countdown--;
          if (countdown == 0) begin
            pending = 1'b0;
            table_units[u].resp_valid <= 1'b1;
            table_units[u].resp_error <= response_error;
            table_units[u].resp_data <= response_data;
          end
        end

        // Pause within the allowed delay, resume a little after release
        if (table_units[u].pause_request) begin
          release_countdown = -1;
          if (!paused_now) begin
            if (pause_countdown < 0) pause_countdown = pause_fixed ? pause_max_delay : rand_range(0, pause_max_delay);
            if (pause_countdown == 0) paused_now = 1'b1;
            else pause_countdown--;
          end
        end else begin
          pause_countdown = -1;
          if (paused_now) begin
            if (release_countdown < 0) release_countdown = rand_range(0, 2);
            if (release_countdown == 0) paused_now = 1'b0;
            else release_countdown--;
          end
        end

        // Drive the pause and a random ready
        table_units[u].paused <= paused_now;
        table_units[u].req_ready <= rand_range(0, 99) < table_ready_percent;
      end
    end
  end

  // Register model, holding the values of the previous clock
  logic [31:0] m_scratch;
  logic [18:0] m_irq_status;
  logic [18:0] m_irq_enable;
  logic [NUM_IRQ-1:0] m_sources_previous;
  logic [5:0] m_table_select;
  logic [11:0] m_table_index;
  logic [127:0] m_table_data;
  bit m_table_error;
  int m_commit_phase;
  int m_commit_phase_previous;
  bit m_commit_done;
  bit m_commit_failed;
  int m_commit_refused;
  int m_expected_refused;
  int m_pause_clocks;
  int pause_count;
  bit operational_previous;
  logic [NUM_TABLE_UNITS-1:0] paused_previous;

  function automatic logic [NUM_TABLE_UNITS-1:0] paused_vector();
    logic [NUM_TABLE_UNITS-1:0] vector;
    vector[0] = table_units[0].paused;
    vector[1] = table_units[1].paused;
    vector[2] = table_units[2].paused;
    vector[3] = table_units[3].paused;
    vector[4] = table_units[4].paused;
    vector[5] = table_units[5].paused;
    vector[6] = table_units[6].paused;
    vector[7] = table_units[7].paused;
    vector[8] = table_units[8].paused;
    return vector;
  endfunction

  function automatic bit pause_requested();
    return table_units[0].pause_request;
  endfunction

  function automatic void model_reset();
    m_scratch = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_sources_previous = '0;
    m_table_select = '0;
    m_table_index = '0;
    m_table_data = '0;
    m_table_error = 1'b0;
    m_commit_phase = 0;
    m_commit_phase_previous = 0;
    m_commit_done = 1'b0;
    m_commit_failed = 1'b0;
    m_commit_refused = 0;
    m_expected_refused = 0;
    m_pause_clocks = 0;
    pause_count = 0;
    staged.delete();
    commit_queue.delete();
    window_requests = 0;
    table_requests = 0;
  endfunction

  // Expected answer of a global register read
  function automatic logic [31:0] local_read(input int offset, output bit error);
    error = 1'b0;
    case (offset)
      'h000: return 32'h4B47_5700;
      'h001: return 32'h0001_0000;
      'h002: return {30'd0, m_commit_phase != 0, operational_previous};
      'h003: return '0;
      'h004: return m_scratch;
      'h008: return 32'(m_irq_status);
      'h009: return 32'(m_irq_enable);
      'h010: return 32'(m_table_select);
      'h011: return 32'(m_table_index);
      'h012: return m_table_data[31:0];
      'h013: return m_table_data[63:32];
      'h014: return m_table_data[95:64];
      'h015: return m_table_data[127:96];
      'h016: return '0;
      'h017: return {19'd0, 5'(staged.size()), 6'd0, m_table_error, m_commit_phase != 0};
      'h018: return '0;
      'h019: return {19'd0, 5'(m_commit_refused), 5'd0, m_commit_failed, m_commit_done, m_commit_phase != 0};
      'h01A: return 32'(m_pause_clocks);
      default: begin
        error = 1'b1;
        return '0;
      end
    endcase
  endfunction

  // Expected outcome of a table command, with its effects
  function automatic bit model_table_command(input logic [1:0] code, output bit overflow, output bit unit_access);
    int table_id;
    int index;
    overflow = 1'b0;
    unit_access = 1'b0;
    table_id = int'(m_table_select);
    index = int'(m_table_index);

    // Refuse a bad code or table
    if (code == 2'd0 || table_id >= NUM_TABLES || (code == CODE_STAGE && table_direct(table_id))
        || (code == CODE_DIRECT && !table_direct(table_id))) begin
      return 1'b1;
    end

    // Stage an entry unless the stage is full
    if (code == CODE_STAGE) begin
      stage_entry_t entry;
      if (staged.size() == STAGE_DEPTH) begin
        overflow = 1'b1;
        return 1'b1;
      end
      entry.table_id = table_id;
      entry.index = index;
      entry.data = m_table_data;
      staged.push_back(entry);
      return 1'b0;
    end

    // Read or write the unit directly
    unit_access = 1'b1;
    if (code == CODE_READ) begin
      if (index >= table_size(table_id)) return 1'b1;
      m_table_data = expected_store.exists(table_key(table_id, index)) ? expected_store[table_key(table_id, index)]
                                                                         : table_pattern(table_id, index);
      return 1'b0;
    end
    if (unit_refuses(table_id, index, m_table_data)) return 1'b1;
    expected_store[table_key(table_id, index)] = m_table_data;
    return 1'b0;
  endfunction

  // Check each APB completion against the model
  task automatic check_completion(output logic [18:0] irq_set, output logic [18:0] irq_clear);
    int window;
    int offset;
    bit expected_error;
    logic [31:0] expected_data;
    bit expect_window_request;
    bit expect_table_request;

    // Decode the access
    irq_set = '0;
    irq_clear = '0;
    window = int'(apb_paddr[15:12]);
    offset = int'(apb_paddr[11:2]);
    expected_error = 1'b0;
    expected_data = '0;
    expect_window_request = 1'b0;
    expect_table_request = 1'b0;

    // Check the handshake
    if (!(apb_psel && apb_penable)) fail("PREADY outside an access phase");
    if (!operational_previous) fail("PREADY while not operational");

    // Predict the answer and its effects
    if (apb_pwrite && apb_pstrb != 4'hF) begin
      expected_error = 1'b1;
    end else if (window >= NUM_WINDOWS) begin
      expected_error = 1'b1;
    end else if (window != 0) begin
      int key;
      key = window * 1024 + offset;
      expect_window_request = 1'b1;
      if (apb_pwrite) begin
        if (offset < 'h200) expected_window[key] = apb_pwdata;
        else expected_error = 1'b1;
      end else if (offset < 'h300) begin
        expected_data = expected_window.exists(key) ? expected_window[key] : window_pattern(window, offset);
      end else begin
        expected_error = 1'b1;
      end
    end else if (!apb_pwrite) begin
      expected_data = local_read(offset, expected_error);
    end else begin
      case (offset)
        'h003: begin
          if (apb_pwdata[0]) begin
            if (m_commit_phase != 0) expected_error = 1'b1;
            else staged.delete();
          end
        end
        'h004: m_scratch = apb_pwdata;
        'h008: irq_clear = apb_pwdata[18:0];
        'h009: m_irq_enable = apb_pwdata[18:0];
        'h010: m_table_select = apb_pwdata[5:0];
        'h011: m_table_index = apb_pwdata[11:0];
        'h012: m_table_data[31:0] = apb_pwdata;
        'h013: m_table_data[63:32] = apb_pwdata;
        'h014: m_table_data[95:64] = apb_pwdata;
        'h015: m_table_data[127:96] = apb_pwdata;
        'h016: begin
          bit overflow;
          expected_error = model_table_command(apb_pwdata[1:0], overflow, expect_table_request);
          m_table_error = expected_error;
          if (overflow) irq_set[18] = 1'b1;
        end
        'h018: begin
          if (apb_pwdata[0]) begin
            if (m_commit_phase != 0) begin
              expected_error = 1'b1;
            end else begin
              m_commit_phase = 1;
              m_commit_done = 1'b0;
              m_commit_failed = 1'b0;
              m_commit_refused = 0;
              m_expected_refused = 0;
              pause_count = 0;
              commit_queue = staged;
              foreach (staged[index]) begin
                if (unit_refuses(staged[index].table_id, staged[index].index, staged[index].data)) begin
                  m_expected_refused++;
                end else begin
                  expected_store[table_key(staged[index].table_id, staged[index].index)] = staged[index].data;
                end
              end
            end
          end
        end
        default: expected_error = 1'b1;
      endcase
    end

    // Compare the answer
    if (apb_pslverr !== expected_error) begin
      fail($sformatf("%s %04h: PSLVERR %0b, expected %0b", apb_pwrite ? "write" : "read", apb_paddr,
                     apb_pslverr, expected_error));
    end
    if (!apb_pwrite && !expected_error && apb_prdata !== expected_data) begin
      fail($sformatf("read %04h: %08h, expected %08h", apb_paddr, apb_prdata, expected_data));
    end

    // Check the requests it made downstream
    if (window_requests != int'(expect_window_request)) begin
      fail($sformatf("access %04h made %0d window requests", apb_paddr, window_requests));
    end
    if (table_requests != int'(expect_table_request)) begin
      fail($sformatf("access %04h made %0d table requests", apb_paddr, table_requests));
    end
    window_requests = 0;
    table_requests = 0;
  endtask

  // Monitor APB completions, commits and the interrupt line
  always @(posedge clk) begin
    logic [18:0] irq_set;
    logic [18:0] irq_clear;
    bit expected_irq;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "ERROR watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    end
    if (!rst_n) begin
      model_reset();
    end else begin
      irq_set = '0;
      irq_clear = '0;
      if (apb_pready) begin
        check_completion(irq_set, irq_clear);
      end else if (apb_pslverr) begin
        fail("PSLVERR without PREADY");
      end

      // Follow the commit sequence
      m_commit_phase_previous = m_commit_phase;
      if (m_commit_phase == 1) begin
        if (pause_requested()) begin
          pause_count++;
        end else begin
          m_commit_phase = 2;
          m_commit_done = 1'b1;
          m_commit_refused = m_expected_refused;
          m_commit_failed = m_expected_refused != 0;
          m_pause_clocks = pause_count;
          if (pause_count > max_pause_seen) max_pause_seen = pause_count;
          commits_done++;
          irq_set[16] = 1'b1;
          irq_set[17] = m_expected_refused != 0;
          staged.delete();
          if (commit_queue.size() != 0) begin
            fail($sformatf("commit ended with %0d staged writes not applied", commit_queue.size()));
          end
        end
      end else if (m_commit_phase == 2) begin
        if (paused_previous == '0) m_commit_phase = 0;
      end
      if (m_commit_phase == 0 && pause_requested()) fail("pause_request outside a commit");

      // Set the interrupt status on every clock of an event while operational, then check the line
      if (operational_previous) begin
        irq_set[NUM_IRQ-1:0] |= m_sources_previous;
      end else begin
        irq_set = '0;
      end
      m_irq_status = (m_irq_status & ~irq_clear) | irq_set;
      expected_irq = operational_previous && (m_irq_status & m_irq_enable) != '0;
      if (irq !== expected_irq) begin
        fail($sformatf("irq %0b, expected %0b (status %05h enable %05h)", irq, expected_irq, m_irq_status,
                       m_irq_enable));
      end
    end
    m_sources_previous = rst_n ? irq_sources : '0;
    operational_previous = operational;
    paused_previous = paused_vector();
  end

  // APB master
  logic [31:0] last_rdata;
  bit last_error;
  int last_wait;
  int max_gap;

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strobe);
    repeat (rand_range(0, max_gap)) @(posedge clk);
    #0.2;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = write ? wdata : rand32();
    apb_pstrb = write ? strobe : 4'h0;
    apb_pprot = 3'(rand32());
    @(posedge clk);
    #0.2;
    apb_penable = 1'b1;
    last_wait = 0;
    do begin
      @(posedge clk);
      last_wait++;
    end while (!apb_pready);
    last_rdata = apb_prdata;
    last_error = apb_pslverr;
    #0.1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    apb_access(1'b1, addr, data, 4'hF);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, 4'h0);
    data = last_rdata;
  endtask

  task automatic expect_ok(input string what);
    if (last_error) fail($sformatf("%s refused", what));
  endtask

  task automatic expect_refused(input string what);
    if (!last_error) fail($sformatf("%s not refused", what));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Table helpers
  task automatic select_entry(input int table_id, input int index);
    apb_write(ADDR_TABLE_SELECT, table_id);
    apb_write(ADDR_TABLE_INDEX, index);
  endtask

  task automatic load_data(input logic [127:0] data);
    for (int word = 0; word < 4; word++) begin
      apb_write(ADDR_TABLE_DATA0 + 16'(4 * word), data[32*word+:32]);
    end
  endtask

  task automatic table_command(input logic [1:0] code);
    apb_write(ADDR_TABLE_COMMAND, 32'(code));
  endtask

  task automatic stage_write(input int table_id, input int index, input logic [127:0] data);
    select_entry(table_id, index);
    load_data(data);
    table_command(CODE_STAGE);
  endtask

  task automatic wait_commit();
    logic [31:0] status;
    do begin
      apb_read(ADDR_COMMIT_STATUS, status);
    end while (status[0]);
  endtask

  function automatic int lookup_table();
    int choices[$] = '{0, 1, 2, 3, 4, 5, 8, 9, 10, 11, 12, 13, 14, 15, 18, 19};
    return choices[rand_range(0, choices.size() - 1)];
  endfunction

  function automatic logic [127:0] random_entry(input bit allow_refusal);
    logic [127:0] data;
    data = {rand32(), rand32(), rand32(), rand32()};
    if (data[127:120] == REFUSE_MARK || (allow_refusal && rand_range(0, 9) == 0)) begin
      data[127:120] = allow_refusal ? REFUSE_MARK : 8'h00;
    end
    return data;
  endfunction

  function automatic int random_index(input int table_id, input bit allow_refusal);
    if (table_size(table_id) == 0) return rand_range(0, 10);
    if (allow_refusal && rand_range(0, 11) == 0) return table_size(table_id) + rand_range(0, 3);
    return rand_range(0, table_size(table_id) - 1);
  endfunction

  // Tests
  task automatic test_apb_basic();
    logic [31:0] data;
    $display("apb_basic: identity and reset values");
    apb_read(ADDR_ID, data);
    if (data != 32'h4B47_5700) fail($sformatf("ID %08h", data));
    apb_read(ADDR_VERSION, data);
    if (data != 32'h0001_0000) fail($sformatf("VERSION %08h", data));
    apb_read(ADDR_STATUS, data);
    if (data != 32'h1) fail($sformatf("STATUS %08h", data));
    for (int offset = 0; offset < 'h1C; offset++) begin
      apb_access(1'b0, 16'(offset * 4), '0, 4'h0);
    end

    $display("apb_basic: scratch with random wait states");
    for (int round = 0; round < 200; round++) begin
      if (rand_range(0, 1) == 0) apb_write(ADDR_SCRATCH, rand32());
      else apb_read(ADDR_SCRATCH, data);
    end

    $display("apb_basic: low address bits are ignored");
    apb_write(ADDR_SCRATCH + 16'd3, 32'h1234_5678);
    apb_read(ADDR_SCRATCH + 16'd1, data);
    if (data != 32'h1234_5678) fail("byte lane bits not ignored");
  endtask

  task automatic test_pslverr();
    $display("pslverr: unmapped windows and offsets");
    apb_access(1'b0, 16'hE000, '0, 4'h0);
    expect_refused("read of window 14");
    apb_access(1'b1, 16'hF7FC, 32'h1, 4'hF);
    expect_refused("write to window 15");
    apb_access(1'b0, 16'h0070, '0, 4'h0);
    expect_refused("read of unmapped global offset");
    apb_access(1'b0, 16'h3C00, '0, 4'h0);
    expect_refused("read of an offset the unit does not map");

    $display("pslverr: read-only registers");
    for (int index = 0; index < 6; index++) begin
      logic [15:0] addresses[6];
      addresses = '{ADDR_ID, ADDR_VERSION, ADDR_STATUS, ADDR_TABLE_STATUS, ADDR_COMMIT_STATUS, ADDR_COMMIT_PAUSE};
      apb_write(addresses[index], 32'hFFFF_FFFF);
      expect_refused("write to a read-only register");
    end
    apb_write(16'h5A00, 32'h1);
    expect_refused("write to a read-only register of a unit");

    $display("pslverr: partial strobes");
    apb_access(1'b1, ADDR_SCRATCH, 32'hDEAD_BEEF, 4'h7);
    expect_refused("partial write to SCRATCH");
    apb_access(1'b1, 16'h2010, 32'hDEAD_BEEF, 4'h1);
    expect_refused("partial write to a unit");
    apb_access(1'b1, ADDR_SCRATCH, 32'hDEAD_BEEF, 4'h0);
    expect_refused("write without strobes");

    $display("pslverr: table commands");
    select_entry(20, 0);
    table_command(CODE_READ);
    expect_refused("read of table 20");
    select_entry(63, 0);
    table_command(CODE_STAGE);
    expect_refused("stage to table 63");
    select_entry(0, 2048);
    table_command(CODE_READ);
    expect_refused("read past the end of the exact table");
    select_entry(3, 6);
    table_command(CODE_READ);
    expect_refused("read past the end of the default table");
    select_entry(16, 0);
    table_command(CODE_STAGE);
    expect_refused("stage to a gate list");
    select_entry(5, 0);
    table_command(CODE_DIRECT);
    expect_refused("direct write to a lookup table");
    table_command(2'd0);
    expect_refused("command code 0");
    select_entry(6, 1024);
    load_data(128'h1);
    table_command(CODE_DIRECT);
    expect_refused("direct write past the end of a calendar");
    select_entry(17, 3);
    load_data({REFUSE_MARK, 120'h0});
    table_command(CODE_DIRECT);
    expect_refused("direct write the unit refuses");

    $display("pslverr: 17th staged write and commit while a commit runs");
    for (int index = 0; index < STAGE_DEPTH; index++) begin
      stage_write(4, index, random_entry(1'b0));
      expect_ok("staged write");
    end
    stage_write(4, 16, random_entry(1'b0));
    expect_refused("17th staged write");
    pause_max_delay = 60;
    apb_write(ADDR_COMMIT, 1);
    expect_ok("commit");
    apb_write(ADDR_COMMIT, 1);
    expect_refused("commit during a commit");
    apb_write(ADDR_CONTROL, 1);
    expect_refused("stage clear during a commit");
    wait_commit();
  endtask

  task automatic test_not_operational();
    int waited;
    $display("not_operational: an access waits with PREADY low");
    operational <= 1'b0;
    wait_cycles(3);
    fork
      apb_read(ADDR_SCRATCH, last_rdata);
      begin
        wait_cycles(200);
        if (apb_pready) fail("PREADY while not operational");
        operational <= 1'b1;
      end
    join
    if (last_wait < 200) fail($sformatf("access completed after %0d clocks", last_wait));

    $display("not_operational: reset, then an access in the first clock after init");
    rst_n <= 1'b0;
    operational <= 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(50);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b1;
    apb_paddr <= ADDR_SCRATCH;
    apb_pwdata <= 32'hA5A5_0001;
    apb_pstrb <= 4'hF;
    @(posedge clk);
    apb_penable <= 1'b1;
    operational <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    if (waited != 2) fail($sformatf("first access after init took %0d clocks", waited));
    apb_read(ADDR_SCRATCH, last_rdata);
    if (last_rdata != 32'hA5A5_0001) fail("first write after init lost");
  endtask

  task automatic test_forward();
    logic [31:0] data;
    $display("forward: 400 accesses to units with random latency");
    for (int round = 0; round < 400; round++) begin
      int window;
      int offset;
      window = rand_range(1, NUM_WINDOWS - 1);
      offset = rand_range(0, 3) == 0 ? rand_range(0, 1023) : rand_range(0, 31);
      if (round == 200) begin
        window_max_latency = 12;
        window_ready_percent = 30;
        $display("forward: slow units");
      end
      if (rand_range(0, 1) == 0) apb_write(16'(window << 12 | offset << 2), rand32());
      else apb_read(16'(window << 12 | offset << 2), data);
    end
  endtask

  task automatic test_table_access();
    logic [31:0] data;
    $display("table_access: reads from every table through its owner");
    for (int table_id = 0; table_id < NUM_TABLES; table_id++) begin
      select_entry(table_id, table_size(table_id) - 1);
      table_command(CODE_READ);
      expect_ok($sformatf("read of table %0d", table_id));
      apb_read(ADDR_TABLE_DATA0 + 16'd12, data);
    end

    $display("table_access: direct writes to calendars and gate lists");
    for (int round = 0; round < 40; round++) begin
      int table_id;
      int index;
      table_id = (rand_range(0, 1) == 0) ? rand_range(6, 7) : rand_range(16, 17);
      index = random_index(table_id, 1'b1);
      select_entry(table_id, index);
      load_data(random_entry(1'b1));
      table_command(CODE_DIRECT);
      table_command(CODE_READ);
      for (int word = 0; word < 4; word++) apb_read(ADDR_TABLE_DATA0 + 16'(4 * word), data);
    end

    $display("table_access: random reads");
    for (int round = 0; round < 60; round++) begin
      int table_id;
      table_id = rand_range(0, NUM_TABLES - 1);
      select_entry(table_id, random_index(table_id, 1'b1));
      table_command(CODE_READ);
    end
  endtask

  task automatic run_commit(input int count, input bit allow_refusal);
    logic [31:0] status;
    logic [31:0] pause;
    for (int entry = 0; entry < count; entry++) begin
      int table_id;
      table_id = lookup_table();
      stage_write(table_id, random_index(table_id, allow_refusal), random_entry(allow_refusal));
    end
    apb_read(ADDR_TABLE_STATUS, status);
    apb_write(ADDR_COMMIT, 1);
    wait_commit();
    apb_read(ADDR_COMMIT_STATUS, status);
    apb_read(ADDR_COMMIT_PAUSE, pause);
    $display("commit: %0d writes, %0d refused, pause %0d clocks", count, status[12:8], pause);
  endtask

  task automatic test_commit();
    logic [31:0] data;
    $display("commit: empty commit");
    run_commit(0, 1'b0);

    $display("commit: immediate pauses");
    pause_max_delay = 0;
    run_commit(16, 1'b0);
    pause_max_delay = 62;

    $display("commit: random sizes, delays and refusals");
    for (int round = 0; round < 12; round++) begin
      run_commit(rand_range(1, 16), 1'b1);
    end

    $display("commit: 16 staged writes then a refused 17th");
    for (int entry = 0; entry < STAGE_DEPTH; entry++) begin
      stage_write(lookup_table(), 0, random_entry(1'b0));
    end
    stage_write(0, 1, random_entry(1'b0));
    expect_refused("17th staged write");
    apb_write(ADDR_COMMIT, 1);
    wait_commit();

    $display("commit: stage clear discards the staged writes");
    stage_write(1, 5, random_entry(1'b0));
    apb_write(ADDR_CONTROL, 1);
    apb_read(ADDR_TABLE_STATUS, data);
    if (data[12:8] != 0) fail("stage clear left entries");
    run_commit(3, 1'b0);

    $display("commit: read back every written entry");
    foreach (expected_store[key]) begin
      select_entry(key / 4096, key % 4096);
      table_command(CODE_READ);
    end
    $display("commit: longest pause seen %0d clocks", max_pause_seen);
  endtask

  task automatic test_commit_timing();
    int counts[4] = '{0, 1, 8, 16};
    int delays[2] = '{0, 63};
    logic [31:0] pause;
    $display("commit_timing: pause length with units at full speed");
    table_ready_percent = 100;
    table_max_latency = 1;
    pause_fixed = 1'b1;
    foreach (delays[d]) begin
      foreach (counts[c]) begin
        int expected;
        pause_max_delay = delays[d];
        run_commit(counts[c], 1'b0);
        apb_read(ADDR_COMMIT_PAUSE, pause);
        expected = (delays[d] + 1) + 3 * counts[c] + 2;
        if (int'(pause) != expected) begin
          fail($sformatf("pause %0d clocks for %0d writes after %0d clocks to pause, expected %0d", pause,
                         counts[c], delays[d] + 1, expected));
        end
      end
    end

    $display("commit_timing: longest pause %0d clocks", max_pause_seen);
    if (max_pause_seen != 114) fail($sformatf("longest pause %0d, stated 114", max_pause_seen));
  endtask

  task automatic test_commit_collide();
    logic [31:0] data;
    int read_wait;
    $display("commit_collide: a table read during a commit waits for its end");
    for (int round = 0; round < 6; round++) begin
      for (int entry = 0; entry < 8; entry++) begin
        stage_write(lookup_table(), 0, random_entry(1'b0));
      end
      select_entry(9, rand_range(0, 511));
      pause_max_delay = 62;
      apb_write(ADDR_COMMIT, 1);
      table_command(CODE_READ);
      read_wait = last_wait;
      apb_read(ADDR_COMMIT_STATUS, data);
      if (data[0] || !data[1]) fail($sformatf("read finished before the commit, status %08h", data));
      $display("commit_collide: read waited %0d clocks", read_wait);
    end

    $display("commit_collide: staging during a commit waits too");
    stage_write(4, 1, random_entry(1'b0));
    apb_write(ADDR_COMMIT, 1);
    stage_write(4, 2, random_entry(1'b0));
    apb_read(ADDR_TABLE_STATUS, data);
    if (data[12:8] != 1) fail($sformatf("staged count %0d after a commit", data[12:8]));
    apb_write(ADDR_COMMIT, 1);
    apb_write(ADDR_COMMIT, 1);
    expect_refused("commit during a commit");
    wait_commit();

    $display("commit_collide: direct write during a commit");
    apb_write(ADDR_COMMIT, 1);
    select_entry(7, 100);
    load_data(random_entry(1'b0));
    table_command(CODE_DIRECT);
    expect_ok("direct write after a commit");
    wait_commit();
  endtask

  task automatic test_irq();
    logic [31:0] data;
    $display("irq: source events with enables and clears");
    for (int round = 0; round < 300; round++) begin
      int choice;
      choice = rand_range(0, 5);
      case (choice)
        0: irq_sources <= 16'(rand32());
        1: apb_write(ADDR_IRQ_ENABLE, rand32());
        2: apb_write(ADDR_IRQ_STATUS, rand32());
        3: apb_read(ADDR_IRQ_STATUS, data);
        4: begin
          irq_sources <= 16'(rand32());
          @(posedge clk);
          irq_sources <= 16'(rand32());
        end
        default: wait_cycles(rand_range(0, 5));
      endcase
    end

    $display("irq: commit done, commit error and stage overflow");
    apb_write(ADDR_IRQ_ENABLE, 32'h7_0000);
    apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    run_commit(2, 1'b0);
    apb_read(ADDR_IRQ_STATUS, data);
    if (data[18:16] != 3'b001) fail($sformatf("status after a clean commit %05h", data));
    apb_write(ADDR_IRQ_STATUS, 32'h1_0000);
    stage_write(0, 4000, random_entry(1'b0));
    apb_write(ADDR_COMMIT, 1);
    wait_commit();
    apb_read(ADDR_IRQ_STATUS, data);
    if (data[18:16] != 3'b011) fail($sformatf("status after a refused write %05h", data));
    apb_write(ADDR_IRQ_STATUS, 32'h3_0000);
    for (int entry = 0; entry <= STAGE_DEPTH; entry++) begin
      stage_write(1, entry, random_entry(1'b0));
    end
    apb_read(ADDR_IRQ_STATUS, data);
    if (data[18:16] != 3'b100) fail($sformatf("status after an overflow %05h", data));
    apb_write(ADDR_CONTROL, 1);

    $display("irq: clear and set in the same clock");
    apb_write(ADDR_IRQ_ENABLE, 32'hFFFF);
    for (int round = 0; round < 50; round++) begin
      irq_sources <= '0;
      wait_cycles(rand_range(1, 3));
      fork
        apb_write(ADDR_IRQ_STATUS, 32'hFFFF);
        begin
          wait_cycles(rand_range(0, 4));
          irq_sources <= 16'(rand32());
        end
      join
    end
  endtask

  // Interrupt helpers
  task automatic pulse_sources(input logic [NUM_IRQ-1:0] bits, input int clocks);
    @(posedge clk);
    #0.2;
    irq_sources = bits;
    repeat (clocks) @(posedge clk);
    #0.2;
    irq_sources = '0;
  endtask

  task automatic expect_status(input logic [31:0] expected, input string what);
    logic [31:0] data;
    apb_read(ADDR_IRQ_STATUS, data);
    if (data !== expected) fail($sformatf("%s: IRQ_STATUS %08h, expected %08h", what, data, expected));
  endtask

  task automatic expect_irq(input bit expected, input string what);
    @(posedge clk);
    #0.2;
    if (irq !== expected) fail($sformatf("%s: irq %0b, expected %0b", what, irq, expected));
  endtask

  task automatic test_irq_w1c();
    logic [31:0] expected;
    $display("irq_w1c: every source sets its own bit and only its own");
    apb_write(ADDR_IRQ_ENABLE, 0);
    expected = '0;
    for (int bit_index = 0; bit_index < NUM_IRQ; bit_index++) begin
      pulse_sources(NUM_IRQ'(1) << bit_index, 1);
      expected[bit_index] = 1'b1;
      expect_status(expected, $sformatf("after an event on source %0d", bit_index));
    end
    if (irq !== 1'b0) fail("irq high with every enable clear");

    $display("irq_w1c: writing 0 clears nothing, writing 1 clears only that bit");
    apb_write(ADDR_IRQ_STATUS, 0);
    expect_status(32'hFFFF, "after writing 0");
    for (int round = 0; round < 40; round++) begin
      logic [31:0] mask;
      mask = rand32();
      apb_write(ADDR_IRQ_STATUS, mask);
      expected &= ~mask;
      expect_status(expected, $sformatf("after clearing %08h", mask));
      if (rand_range(0, 1) == 1) begin
        logic [NUM_IRQ-1:0] bits;
        bits = NUM_IRQ'(rand32());
        pulse_sources(bits, rand_range(1, 3));
        expected[NUM_IRQ-1:0] |= bits;
        expect_status(expected, "after random events");
      end
    end

    $display("irq_w1c: a bit stays set until cleared");
    apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    pulse_sources(16'h8001, 1);
    wait_cycles(500);
    expect_status(32'h8001, "500 clocks after the events");
    apb_write(ADDR_IRQ_STATUS, 32'hFFF8_0000);
    expect_status(32'h8001, "after writing only bits that do not exist");
    apb_write(ADDR_IRQ_STATUS, 32'h8001);
    expect_status(32'h0, "after clearing both");
  endtask

  task automatic test_irq_enable();
    logic [31:0] data;
    $display("irq_enable: each enable alone, against events on every other bit");
    apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    apb_write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb_read(ADDR_IRQ_ENABLE, data);
    if (data != 32'h7_FFFF) fail($sformatf("IRQ_ENABLE reads %08h after writing all ones", data));
    for (int bit_index = 0; bit_index < NUM_IRQ; bit_index++) begin
      apb_write(ADDR_IRQ_ENABLE, 32'(1) << bit_index);
      pulse_sources(~(NUM_IRQ'(1) << bit_index), 1);
      expect_irq(1'b0, $sformatf("events on every bit but enabled bit %0d", bit_index));
      pulse_sources(NUM_IRQ'(1) << bit_index, 1);
      expect_irq(1'b1, $sformatf("event on enabled bit %0d", bit_index));
      apb_write(ADDR_IRQ_ENABLE, ~(32'(1) << bit_index));
      expect_irq(1'b1, $sformatf("every other bit enabled and set, bit %0d", bit_index));
      apb_write(ADDR_IRQ_STATUS, ~(32'(1) << bit_index));
      expect_irq(1'b0, $sformatf("only bit %0d set and it is disabled", bit_index));
      apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    end

    $display("irq_enable: commit done enabled alone");
    apb_write(ADDR_IRQ_ENABLE, 32'h1_0000);
    run_commit(1, 1'b0);
    expect_irq(1'b1, "after a commit with COMMIT_DONE enabled");
    apb_write(ADDR_IRQ_STATUS, 32'h1_0000);
    expect_irq(1'b0, "after clearing COMMIT_DONE");

    $display("irq_enable: enabling a bit that is already set raises irq");
    apb_write(ADDR_IRQ_ENABLE, 0);
    pulse_sources(16'h0400, 1);
    expect_irq(1'b0, "bit set while disabled");
    apb_write(ADDR_IRQ_ENABLE, 32'h0400);
    if (irq !== 1'b1) fail("irq low in the PREADY clock of the enable write");
    apb_write(ADDR_IRQ_ENABLE, 0);
    if (irq !== 1'b0) fail("irq high in the PREADY clock of the disable write");
    expect_status(32'h0400, "disabling leaves the status alone");
    apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // Clear bit_mask with an access phase starting in clock a and events in clock a + offset
  task automatic clear_with_event(input logic [NUM_IRQ-1:0] bit_mask, input int offset, input int clocks);
    @(posedge clk);
    #0.2;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = ADDR_IRQ_STATUS;
    apb_pwdata = 32'(bit_mask);
    apb_pstrb = 4'hF;
    apb_pprot = '0;
    irq_sources = offset == -1 ? bit_mask : '0;
    @(posedge clk);
    #0.2;
    apb_penable = 1'b1;
    irq_sources = (offset == 0 || (offset == -1 && clocks > 1)) ? bit_mask : '0;
    @(posedge clk);
    #0.2;
    if (!apb_pready) fail("IRQ_STATUS write took longer than two clocks");
    irq_sources = (offset == 1 || (offset == 0 && clocks > 1)) ? bit_mask : '0;
    @(posedge clk);
    #0.2;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    irq_sources = '0;
  endtask

  task automatic test_irq_clear_event();
    logic [NUM_IRQ-1:0] bit_mask;
    $display("irq_clear_event: an event in the clock of a clear keeps its bit");
    apb_write(ADDR_IRQ_ENABLE, 32'hFFFF);
    for (int round = 0; round < 48; round++) begin
      int offset;
      bit_mask = NUM_IRQ'(1) << (round % NUM_IRQ);
      offset = (round / NUM_IRQ) - 1;
      pulse_sources(bit_mask, 1);
      clear_with_event(bit_mask, offset, 1);
      if (offset >= 0) begin
        if (irq !== 1'b1) fail($sformatf("irq low after a clear with an event at offset %0d", offset));
        expect_status(32'(bit_mask), $sformatf("event at offset %0d of the clear", offset));
        apb_write(ADDR_IRQ_STATUS, 32'(bit_mask));
      end else begin
        expect_status(0, "event in the clock before the clear");
      end
    end

    $display("irq_clear_event: events in two clocks around the clear");
    for (int offset = -1; offset <= 0; offset++) begin
      bit_mask = 16'hA5C3;
      clear_with_event(bit_mask, offset, 2);
      expect_status(32'(bit_mask), $sformatf("two-clock event from offset %0d", offset));
      apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    end

    $display("irq_clear_event: a clear of other bits in the clock of an event");
    pulse_sources(16'h00F0, 1);
    clear_with_event(16'h000F, 0, 1);
    expect_status(32'h00FF, "clear of bits 3:0 with events on them");
    apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_status(0, "after clearing everything");
  endtask

  task automatic test_irq_not_operational();
    $display("irq_not_operational: events while not operational set nothing");
    apb_write(ADDR_IRQ_ENABLE, 32'h7_FFFF);
    apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    @(posedge clk);
    #0.2;
    operational = 1'b0;
    for (int clock = 0; clock < 100; clock++) begin
      irq_sources = NUM_IRQ'(rand32());
      @(posedge clk);
      #0.2;
      if (irq !== 1'b0) fail("irq high while not operational");
    end
    irq_sources = '0;
    @(posedge clk);
    #0.2;
    operational = 1'b1;
    expect_status(0, "events while not operational");

    $display("irq_not_operational: irq falls with operational and the status is kept");
    pulse_sources(16'h0101, 1);
    expect_irq(1'b1, "enabled events while operational");
    #0.2;
    operational = 1'b0;
    expect_irq(1'b0, "clock after operational fell");
    wait_cycles(10);
    #0.2;
    operational = 1'b1;
    if (irq !== 1'b0) fail("irq high in the first clock of operational");
    expect_irq(1'b1, "clock after operational rose");
    expect_status(32'h0101, "status kept across the low operational");
    apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);

    $display("irq_not_operational: an event in the first operational clock counts, one before does not");
    @(posedge clk);
    #0.2;
    operational = 1'b0;
    wait_cycles(5);
    #0.2;
    irq_sources = 16'h0002;
    @(posedge clk);
    #0.2;
    irq_sources = 16'h0004;
    operational = 1'b1;
    @(posedge clk);
    #0.2;
    irq_sources = '0;
    expect_status(32'h0004, "events around the rise of operational");
    apb_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_irq_reset();
    int waited;
    $display("irq_reset: reset with status bits set and enabled");
    apb_write(ADDR_IRQ_ENABLE, 32'h7_FFFF);
    pulse_sources(16'hFFFF, 2);
    run_commit(1, 1'b0);
    expect_irq(1'b1, "before the reset");
    @(posedge clk);
    #0.2;
    rst_n = 1'b0;
    irq_sources = 16'hFFFF;
    @(posedge clk);
    #0.2;
    operational = 1'b0;
    for (int clock = 0; clock < 10; clock++) begin
      if (irq !== 1'b0) fail("irq high in reset");
      @(posedge clk);
      #0.2;
    end
    rst_n = 1'b1;

    $display("irq_reset: events during the sweep set nothing");
    for (int clock = 0; clock < 40; clock++) begin
      irq_sources = NUM_IRQ'(rand32());
      @(posedge clk);
      #0.2;
      if (irq !== 1'b0) fail("irq high during the sweep");
    end
    irq_sources = '0;

    $display("irq_reset: status and enable read 0 in the first clock after the sweep");
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = ADDR_IRQ_STATUS;
    @(posedge clk);
    #0.2;
    apb_penable = 1'b1;
    operational = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready);
    if (apb_prdata !== 32'h0) fail($sformatf("IRQ_STATUS %08h after reset", apb_prdata));
    #0.2;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_read(ADDR_IRQ_ENABLE, last_rdata);
    if (last_rdata !== 32'h0) fail($sformatf("IRQ_ENABLE %08h after reset", last_rdata));

    $display("irq_reset: events after the reset");
    pulse_sources(16'h2000, 1);
    expect_irq(1'b0, "event after reset with enables cleared");
    apb_write(ADDR_IRQ_ENABLE, 32'h2000);
    expect_irq(1'b1, "enable after reset");
    expect_status(32'h2000, "event after reset");
  endtask

  // Make one random access, command or event
  task automatic random_operation();
    int choice;
    logic [31:0] data;
    choice = rand_range(0, 11);
    case (choice)
      0, 1: begin
        int window;
        window = rand_range(1, NUM_WINDOWS - 1);
        apb_access(rand_range(0, 1) == 1, 16'(window << 12 | rand_range(0, 1023) << 2), rand32(), 4'hF);
      end
      2: apb_access(rand_range(0, 1) == 1, 16'(rand32()), rand32(), 4'(rand32()));
      3: begin
        int table_id;
        table_id = lookup_table();
        stage_write(table_id, random_index(table_id, 1'b1), random_entry(1'b1));
      end
      4: apb_write(ADDR_COMMIT, 1);
      5: begin
        int table_id;
        table_id = rand_range(0, 23);
        select_entry(table_id, random_index(table_id, 1'b1));
        table_command(2'(rand_range(0, 3)));
      end
      6: irq_sources <= 16'(rand32());
      7: apb_write(ADDR_IRQ_ENABLE, rand32());
      8: apb_write(ADDR_IRQ_STATUS, rand32());
      9: apb_read(16'(rand_range(0, 'h1C) * 4), data);
      10: apb_write(ADDR_CONTROL, rand32() & 1);
      default: wait_cycles(rand_range(0, 30));
    endcase
  endtask

  task automatic test_random();
    $display("random: 1500 random operations");
    for (int round = 0; round < 1500; round++) begin
      random_operation();
      if (round % 500 == 499) $display("random: %0d operations, %0d commits", round + 1, commits_done);
    end
    wait_commit();
  endtask

  task automatic test_reset_mid();
    logic [31:0] data;
    int waited;
    $display("reset_mid: reset during a commit");
    for (int entry = 0; entry < 12; entry++) begin
      stage_write(lookup_table(), 1, random_entry(1'b0));
    end
    pause_max_delay = 40;
    apb_write(ADDR_COMMIT, 1);
    wait_cycles(rand_range(5, 60));
    rst_n <= 1'b0;
    operational <= 1'b0;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    wait_cycles(3);
    begin
      int keys[$];
      foreach (expected_store[key]) keys.push_back(key);
      foreach (keys[index]) begin
        if (unit_store.exists(keys[index])) expected_store[keys[index]] = unit_store[keys[index]];
        else expected_store.delete(keys[index]);
      end
    end
    commit_queue.delete();
    rst_n <= 1'b1;
    wait_cycles(20);
    if (pause_requested()) fail("pause_request after reset");

    $display("reset_mid: access in the first clock after init");
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= ADDR_TABLE_STATUS;
    @(posedge clk);
    apb_penable <= 1'b1;
    operational <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready);
    if (apb_prdata != 0) fail($sformatf("TABLE_STATUS after reset %08h", apb_prdata));
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;

    $display("reset_mid: reset during a forwarded access");
    window_max_latency = 30;
    fork
      apb_read(16'h5010, data);
      begin
        wait_cycles(8);
        rst_n <= 1'b0;
        operational <= 1'b0;
      end
    join_any
    disable fork;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(10);
    operational <= 1'b1;
    window_max_latency = 6;

    $display("reset_mid: traffic after the reset");
    for (int round = 0; round < 300; round++) begin
      random_operation();
    end
    wait_commit();
  endtask

  initial begin
    int seed;
    error_count = 0;
    cycle = 0;
    max_gap = 2;
    window_max_latency = 6;
    window_ready_percent = 70;
    pause_max_delay = 62;
    pause_fixed = 1'b0;
    table_ready_percent = 75;
    table_max_latency = 5;
    max_pause_seen = 0;
    commits_done = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rand32());

    $display("tb_regs: test %s seed %0d", test_name, seed);

    // Start idle in reset
    rst_n = 1'b0;
    operational = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    irq_sources = '0;

    // Release the reset, then go operational
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(10);
    operational <= 1'b1;
    wait_cycles(2);

    // Run the test
    case (test_name)
      "apb_basic": test_apb_basic();
      "pslverr": test_pslverr();
      "not_operational": test_not_operational();
      "forward": test_forward();
      "table_access": test_table_access();
      "commit": test_commit();
      "commit_collide": test_commit_collide();
      "commit_timing": test_commit_timing();
      "irq": test_irq();
      "irq_w1c": test_irq_w1c();
      "irq_enable": test_irq_enable();
      "irq_clear_event": test_irq_clear_event();
      "irq_not_operational": test_irq_not_operational();
      "irq_reset": test_irq_reset();
      "random": test_random();
      "reset_mid": test_reset_mid();
      default: $fatal(1, "ERROR unknown test %s", test_name);
    endcase
    wait_cycles(20);

    $display("tb_regs: %0d commits, longest pause %0d clocks, %0d cycles", commits_done, max_pause_seen, cycle);
    if (error_count != 0) begin
      $fatal(1, "ERROR test %s failed with %0d errors", test_name, error_count);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
