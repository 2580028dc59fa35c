// Statistics counters

module kgw_stats
  import kgw_pkg::*;
#(
    parameter int unsigned NUM_REPORTERS = 10
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 operational,
    output logic                 init_done,
           kgw_csr_if.unit       csr,
           kgw_stat_if.collector reporters  [NUM_REPORTERS]
);

  localparam int unsigned INTAKE_DEPTH = 4;
  localparam int unsigned EVENT_W = $bits(stat_event_t);
  localparam int unsigned REPORTER_W = (NUM_REPORTERS > 1) ? $clog2(NUM_REPORTERS) : 1;
  localparam int unsigned COUNT_W = $clog2(INTAKE_DEPTH + 1);

  // Counter RAM: two 32-bit counters per word, four banks swept in parallel
  localparam int unsigned NUM_COUNTER_BANKS = 4;
  localparam int unsigned BANK_DEPTH = 1120;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned COUNTER_ADDR_W = 14;
  localparam int unsigned WORD_ADDR_W = COUNTER_ADDR_W - 1;
  localparam int unsigned WORD_W = 64;
  localparam logic [COUNTER_ADDR_W-1:0] CHANNEL_BASE = 14'd8192;
  localparam logic [COUNTER_ADDR_W-1:0] PORT_BASE = 14'd8576;
  localparam logic [COUNTER_ADDR_W-1:0] LAUNCH_RANGE_BASE = 14'd8704;
  localparam logic [BANK_ADDR_W-1:0] SWEEP_LAST = BANK_ADDR_W'(BANK_DEPTH - 1);

  // Register map, word offsets
  localparam logic [CSR_ADDR_W-1:0] REG_COUNTER_SELECT = 10'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_COUNTER_READ = 10'h001;
  localparam logic [CSR_ADDR_W-1:0] REG_COUNTER_READ_CLEAR = 10'h002;
  localparam logic [CSR_ADDR_W-1:0] REG_UNMAPPED_EVENTS = 10'h003;

  typedef enum logic [1:0] {
    OP_INCREMENT,
    OP_READ,
    OP_READ_CLEAR
  } op_e;

  // Counter address of a (set, index, counter id), or none
  function automatic logic [COUNTER_ADDR_W:0] counter_address(input stat_event_t selection);
    logic [4:0] slot;
    logic slot_valid;
    slot = '0;
    slot_valid = 1'b1;
    if (selection.counter >= STAT_FRAMES_IN && selection.counter <= STAT_BACKLOG) begin
      slot = 5'(selection.counter - STAT_FRAMES_IN);
    end else if (selection.counter >= STAT_COUNTER_W'(DROP_POLICED)
                 && selection.counter <= STAT_COUNTER_W'(DROP_TX_QUEUE_FULL)) begin
      slot = 5'(selection.counter) + 5'd13;
    end else if (selection.counter >= STAT_COUNTER_W'(DROP_LENGTH)
                 && selection.counter <= STAT_COUNTER_W'(DROP_OVERSIZE)) begin
      slot = 5'(selection.counter) + 5'd12;
    end else begin
      slot_valid = 1'b0;
    end
    unique case (selection.set)
      STAT_SET_STREAM: begin
        if (selection.counter == STAT_COUNTER_W'(DROP_LAUNCH_RANGE)) begin
          return {1'b1, LAUNCH_RANGE_BASE + {6'd0, selection.index}};
        end
        return {slot_valid, 1'b0, selection.index, slot};
      end
      STAT_SET_CHANNEL:
      return {
        selection.index < STREAM_W'(NUM_CAN),
        CHANNEL_BASE + {5'd0, selection.index[CAN_CH_W-1:0], selection.counter}
      };
      STAT_SET_PORT:
      return {
        selection.index < STREAM_W'(NUM_PORTS),
        PORT_BASE + {7'd0, selection.index[PORT_W-1:0], selection.counter}
      };
      default: return '0;
    endcase
  endfunction

  // Intake
  logic accepting;
  logic [NUM_REPORTERS-1:0] intake_valid;
  logic [NUM_REPORTERS-1:0] intake_pop;
  stat_event_t intake_data[NUM_REPORTERS];
  logic [NUM_REPORTERS-1:0] grant;
  logic [REPORTER_W-1:0] unused_grant_index;
  stat_event_t granted_event;
  logic intake_taken;

  // Register port
  stat_event_t select_q;
  logic [31:0] unmapped_q;
  logic csr_accept;
  logic unused_select_bits;
  logic [COUNTER_ADDR_W:0] select_address;
  logic op_pending_q;
  op_e op_kind_q;
  stat_event_t op_select_q;
  logic csr_busy_q;
  logic resp_valid_q;
  logic resp_error_q;
  logic [31:0] resp_rdata_q;

  // Pipeline
  logic p1_valid_q;
  op_e p1_kind_q;
  stat_event_t p1_select_q;
  logic [COUNTER_ADDR_W:0] p1_address;
  logic p1_mapped;
  logic p2_valid_q;
  op_e p2_kind_q;
  logic [WORD_ADDR_W-1:0] p2_word_q;
  logic p2_half_q;
  logic [WORD_W-1:0] p2_merged;
  logic p3_valid_q;
  op_e p3_kind_q;
  logic [WORD_ADDR_W-1:0] p3_word_q;
  logic p3_half_q;
  logic [WORD_W-1:0] p3_old_q;
  logic [31:0] p3_counter;
  logic [31:0] p3_counter_new;
  logic [WORD_W-1:0] p3_new;
  logic written_valid_q;
  logic [WORD_ADDR_W-1:0] written_word_q;
  logic [WORD_W-1:0] written_data_q;

  // Counter RAM ports
  logic [NUM_COUNTER_BANKS-1:0] bank_rd_en;
  logic [BANK_ADDR_W-1:0] bank_rd_addr;
  logic [WORD_W-1:0] bank_rd_data[NUM_COUNTER_BANKS];
  logic [NUM_COUNTER_BANKS-1:0] bank_wr_en;
  logic [BANK_ADDR_W-1:0] bank_wr_addr;
  logic [WORD_W-1:0] bank_wr_data;

  // Init sweep
  logic sweeping_q;
  logic [BANK_ADDR_W-1:0] sweep_addr_q;

  assign accepting = operational && init_done;

  // Intake FIFO per reporter
  for (genvar reporter = 0; reporter < NUM_REPORTERS; reporter++) begin : g_intake
    logic fifo_ready;
    logic [COUNT_W-1:0] unused_count;
    logic [EVENT_W-1:0] fifo_data;

    kgw_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(INTAKE_DEPTH)
    ) u_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(reporters[reporter].valid && accepting),
        .in_ready(fifo_ready),
        .in_data(reporters[reporter].event_data),
        .out_valid(intake_valid[reporter]),
        .out_ready(intake_pop[reporter]),
        .out_data(fifo_data),
        .count(unused_count)
    );

    assign reporters[reporter].ready = fifo_ready && accepting;
    assign intake_data[reporter] = stat_event_t'(fifo_data);
    assign intake_pop[reporter] = grant[reporter] && intake_taken;
  end

  // Pick the granted head
  always_comb begin
    granted_event = '0;
    for (int reporter = 0; reporter < NUM_REPORTERS; reporter++) begin
      if (grant[reporter]) begin
        granted_event = intake_data[reporter];
      end
    end
  end

  // Register operations go ahead of waiting events
  assign intake_taken = !op_pending_q && (intake_valid != '0);

  kgw_rr_arb #(
      .N(NUM_REPORTERS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(intake_valid),
      .advance(intake_taken),
      .grant(grant),
      .grant_index(unused_grant_index)
  );

  // Register port
  assign csr_accept = csr.req_valid && csr.req_ready;
  assign csr.req_ready = init_done && !csr_busy_q;
  assign select_address = counter_address(select_q);
  assign unused_select_bits = ^csr.req_wdata[31:EVENT_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_q <= '0;
      op_pending_q <= 1'b0;
      op_kind_q <= OP_READ;
      op_select_q <= '0;
      csr_busy_q <= 1'b0;
      resp_valid_q <= 1'b0;
      resp_error_q <= 1'b0;
      resp_rdata_q <= '0;
    end else begin
      resp_valid_q <= 1'b0;
      if (op_pending_q) begin
        op_pending_q <= 1'b0;
      end
      if (p3_valid_q && p3_kind_q != OP_INCREMENT) begin
        csr_busy_q   <= 1'b0;
        resp_valid_q <= 1'b1;
        resp_error_q <= 1'b0;
        resp_rdata_q <= p3_counter;
      end
      if (csr_accept) begin
        resp_error_q <= 1'b0;
        resp_rdata_q <= '0;
        unique case (csr.req_addr)
          REG_COUNTER_SELECT: begin
            resp_valid_q <= 1'b1;
            if (csr.req_write) begin
              select_q <= stat_event_t'(csr.req_wdata[EVENT_W-1:0]);
            end else begin
              resp_rdata_q <= 32'(select_q);
            end
          end
          REG_COUNTER_READ, REG_COUNTER_READ_CLEAR: begin
            if (csr.req_write || !select_address[COUNTER_ADDR_W]) begin
              resp_valid_q <= 1'b1;
              resp_error_q <= 1'b1;
            end else begin
              op_pending_q <= 1'b1;
              op_kind_q <= (csr.req_addr == REG_COUNTER_READ) ? OP_READ : OP_READ_CLEAR;
              op_select_q <= select_q;
              csr_busy_q <= 1'b1;
            end
          end
          REG_UNMAPPED_EVENTS: begin
            resp_valid_q <= 1'b1;
            resp_error_q <= csr.req_write;
            resp_rdata_q <= csr.req_write ? '0 : unmapped_q;
          end
          default: begin
            resp_valid_q <= 1'b1;
            resp_error_q <= 1'b1;
          end
        endcase
      end
    end
  end

  assign csr.resp_valid = resp_valid_q;
  assign csr.resp_error = resp_error_q;
  assign csr.resp_rdata = resp_rdata_q;

  // Stage 1: map the counter and read its word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= op_pending_q || intake_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (op_pending_q) begin
      p1_kind_q   <= op_kind_q;
      p1_select_q <= op_select_q;
    end else begin
      p1_kind_q   <= OP_INCREMENT;
      p1_select_q <= granted_event;
    end
  end

  assign p1_address = counter_address(p1_select_q);
  assign p1_mapped  = p1_address[COUNTER_ADDR_W];

  always_comb begin
    bank_rd_en = '0;
    bank_rd_en[p1_address[2:1]] = p1_valid_q && p1_mapped;
    bank_rd_addr = p1_address[COUNTER_ADDR_W-1:3];
  end

  // Count events that name no counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unmapped_q <= '0;
    end else if (p1_valid_q && !p1_mapped && unmapped_q != '1) begin
      unmapped_q <= unmapped_q + 1'b1;
    end
  end

  // Stage 2: take the word, newest in-flight value first
  // A read misses the write of the operation one ahead (still in stage 3) and the write made in
  // its own read clock (the RAM returns the old word), so both are forwarded.
  always_comb begin
    if (p3_valid_q && p3_word_q == p2_word_q) begin
      p2_merged = p3_new;
    end else if (written_valid_q && written_word_q == p2_word_q) begin
      p2_merged = written_data_q;
    end else begin
      p2_merged = bank_rd_data[p2_word_q[1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      written_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q && p1_mapped;
      p3_valid_q <= p2_valid_q;
      written_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    p2_kind_q <= p1_kind_q;
    p2_word_q <= p1_address[COUNTER_ADDR_W-1:1];
    p2_half_q <= p1_address[0];
    p3_kind_q <= p2_kind_q;
    p3_word_q <= p2_word_q;
    p3_half_q <= p2_half_q;
    p3_old_q <= p2_merged;
    written_word_q <= p3_word_q;
    written_data_q <= p3_new;
  end

  // Stage 3: update and write back, saturating at all ones
  assign p3_counter = p3_half_q ? p3_old_q[63:32] : p3_old_q[31:0];

  always_comb begin
    unique case (p3_kind_q)
      OP_INCREMENT: p3_counter_new = (p3_counter == '1) ? p3_counter : p3_counter + 1'b1;
      OP_READ_CLEAR: p3_counter_new = '0;
      default: p3_counter_new = p3_counter;
    endcase
    p3_new = p3_half_q ? {p3_counter_new, p3_old_q[31:0]} : {p3_old_q[63:32], p3_counter_new};
  end

  // Sweep writes every bank at once, then the pipeline owns the write port
  always_comb begin
    if (sweeping_q) begin
      bank_wr_en   = '1;
      bank_wr_addr = sweep_addr_q;
      bank_wr_data = '0;
    end else begin
      bank_wr_en = '0;
      bank_wr_en[p3_word_q[1:0]] = p3_valid_q;
      bank_wr_addr = p3_word_q[WORD_ADDR_W-1:2];
      bank_wr_data = p3_new;
    end
  end

  for (genvar bank = 0; bank < NUM_COUNTER_BANKS; bank++) begin : g_bank
    kgw_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_counters (
        .clk(clk),
        .rd_en(bank_rd_en[bank]),
        .rd_addr(bank_rd_addr),
        .rd_data(bank_rd_data[bank]),
        .wr_en(bank_wr_en[bank]),
        .wr_addr(bank_wr_addr),
        .wr_data(bank_wr_data)
    );
  end

  // Init sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping_q <= 1'b1;
      sweep_addr_q <= '0;
      init_done <= 1'b0;
    end else if (sweeping_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == SWEEP_LAST) begin
        sweeping_q <= 1'b0;
        init_done  <= 1'b1;
      end
    end
  end

endmodule
