// Egress scheduler registers and tables

module kgw_egress_sched_regs
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input logic operational,
  input logic init_done,
  kgw_csr_if.unit csr,
  kgw_table_if.unit tables,
  input logic [LINEAR_W-1:0] now,

  output logic [31:0] admin_cycle_time,
  output logic [LINEAR_W-1:0] admin_base_time,
  output logic [31:0] admin_hold_advance,
  output logic [31:0] admin_release_advance,
  output time_t packing_lead,
  output logic [7:0] byte_time,
  output logic [1:0][8:0] entry_count,
  output logic arm_request,
  output tc_config_t [NUM_TC-1:0] tc_config,

  input logic running,
  input logic admin_bank,
  input logic arming,
  input logic change_armed,
  input logic restarting,
  input logic last_event_pending,
  input logic [31:0] oper_cycle_time,
  input logic [LINEAR_W-1:0] oper_base_time,
  input logic [LINEAR_W-1:0] next_base_time,
  input logic [7:0] current_index,
  input logic current_bank,
  input logic [31:0] restart_count,
  input logic [SLOT_W:0] slots_in_use,

  output logic entry_write,
  output logic [8:0] entry_write_addr,
  output logic [GATE_ENTRY_W-1:0] entry_write_data,
  output logic entry_read,
  output logic [8:0] entry_read_addr,
  input logic entry_read_ready,
  input logic entry_read_valid,
  input logic [GATE_ENTRY_W-1:0] entry_read_data,

  input logic express_timestamp,
  input logic [7:0] express_tag,
  input logic preempt_timestamp,
  input logic [7:0] preempt_tag
);

  localparam table_id_e GATE_TABLE = (PORT == 0) ? TABLE_GATE_LIST_A : TABLE_GATE_LIST_B;
  localparam table_id_e TC_TABLE = (PORT == 0) ? TABLE_TC_CONFIG_A : TABLE_TC_CONFIG_B;
  localparam logic [31:0] CYCLE_MIN_NS = 32'd125_000;
  localparam logic [31:0] CYCLE_MAX_NS = 32'd4_000_000;
  localparam int unsigned TIMESTAMP_DEPTH = 8;

  typedef enum logic [CSR_ADDR_W-1:0] {
    REG_STATUS = 10'h00,
    REG_CYCLE_TIME = 10'h01,
    REG_BASE_TIME_LOW = 10'h02,
    REG_BASE_TIME_HIGH = 10'h03,
    REG_ENTRY_COUNT_0 = 10'h04,
    REG_ENTRY_COUNT_1 = 10'h05,
    REG_HOLD_ADVANCE = 10'h06,
    REG_RELEASE_ADVANCE = 10'h07,
    REG_PACKING_LEAD = 10'h08,
    REG_BYTE_TIME = 10'h09,
    REG_TIMESTAMP_CORRECTION = 10'h0A,
    REG_CONFIG_CHANGE = 10'h0B,
    REG_OPER_CYCLE_TIME = 10'h0C,
    REG_OPER_BASE_LOW = 10'h0D,
    REG_OPER_BASE_HIGH = 10'h0E,
    REG_NEXT_BASE_LOW = 10'h0F,
    REG_NEXT_BASE_HIGH = 10'h10,
    REG_TIMESTAMP_STATUS = 10'h11,
    REG_TIMESTAMP_TAG = 10'h12,
    REG_TIMESTAMP_LOW = 10'h13,
    REG_TIMESTAMP_HIGH = 10'h14,
    REG_TIMESTAMP_POP = 10'h15,
    REG_TIMESTAMP_LOST = 10'h16,
    REG_RESTART_COUNT = 10'h17,
    REG_SLOTS_IN_USE = 10'h18
  } register_e;

  typedef struct packed {
    logic [7:0] tag;
    logic [LINEAR_W-1:0] time_ns;
  } timestamp_t;

  logic frozen;
  logic [31:0] timestamp_correction;
  logic [31:0] timestamp_lost;
  tc_config_t [NUM_TC-1:0] tc_shadow;
  logic csr_accept;
  logic write_error;
  logic [31:0] read_value;
  logic read_error;
  logic timestamp_pop;

  timestamp_t timestamp_fifo[TIMESTAMP_DEPTH];
  logic [2:0] timestamp_read_pointer;
  logic [2:0] timestamp_write_pointer;
  logic [3:0] timestamp_count;
  logic [1:0] capture_valid;
  logic [1:0][7:0] capture_tag;
  logic [1:0][LINEAR_W-1:0] capture_time;
  logic [32:0] capture_low;
  logic [31:0] capture_high_plain;
  logic [31:0] capture_high_up;
  logic [31:0] capture_high_down;
  logic capture_negative;
  logic [31:0] capture_high;

  logic table_busy;
  logic table_accept;
  logic table_read_wait;
  logic table_gate;
  logic table_tc;
  logic table_index_ok;
  logic table_refused;

  // Classes 6 and 7 express and strict, the rest preemptable and shared
  function automatic tc_config_t default_config(input int tc);
    tc_config_t config_value;
    config_value.express = tc >= 6;
    config_value.strict = tc >= 6;
    config_value.max_length = FRAME_LEN_W'(1522);
    config_value.quantum = QUANTUM_W'(1536);
    return config_value;
  endfunction

  // Admin schedule frozen from arming to the swap
  assign frozen = arming || change_armed;

  // Register port
  assign csr.req_ready = operational && init_done && !csr.resp_valid;
  assign csr_accept = csr.req_valid && csr.req_ready;

  // Refuse writes to a frozen schedule and values out of range
  always_comb begin
    write_error = 1'b0;
    unique case (csr.req_addr)
      REG_CYCLE_TIME: write_error = frozen || csr.req_wdata < CYCLE_MIN_NS || csr.req_wdata > CYCLE_MAX_NS;
      REG_BASE_TIME_LOW, REG_BASE_TIME_HIGH, REG_HOLD_ADVANCE, REG_RELEASE_ADVANCE: write_error = frozen;
      REG_ENTRY_COUNT_0: write_error = frozen || admin_bank != 1'b0 || csr.req_wdata > 32'd256;
      REG_ENTRY_COUNT_1: write_error = frozen || admin_bank != 1'b1 || csr.req_wdata > 32'd256;
      REG_PACKING_LEAD, REG_TIMESTAMP_CORRECTION, REG_TIMESTAMP_POP: write_error = 1'b0;
      REG_BYTE_TIME: write_error = csr.req_wdata == '0 || csr.req_wdata > 32'd255;
      REG_CONFIG_CHANGE:
        write_error = csr.req_wdata[0] && (frozen || restarting || last_event_pending || entry_count[admin_bank] == '0);
      default: write_error = 1'b1;
    endcase
  end

  // Read the registers
  always_comb begin
    read_error = 1'b0;
    read_value = '0;
    unique case (csr.req_addr)
      REG_STATUS: read_value = {15'd0, current_bank, current_index, 2'd0, admin_bank, restarting, arming, change_armed, running, init_done};
      REG_CYCLE_TIME: read_value = admin_cycle_time;
      REG_BASE_TIME_LOW: read_value = admin_base_time[31:0];
      REG_BASE_TIME_HIGH: read_value = admin_base_time[63:32];
      REG_ENTRY_COUNT_0: read_value = 32'(entry_count[0]);
      REG_ENTRY_COUNT_1: read_value = 32'(entry_count[1]);
      REG_HOLD_ADVANCE: read_value = admin_hold_advance;
      REG_RELEASE_ADVANCE: read_value = admin_release_advance;
      REG_PACKING_LEAD: read_value = packing_lead;
      REG_BYTE_TIME: read_value = 32'(byte_time);
      REG_TIMESTAMP_CORRECTION: read_value = timestamp_correction;
      REG_CONFIG_CHANGE: read_value = 32'(frozen);
      REG_OPER_CYCLE_TIME: read_value = oper_cycle_time;
      REG_OPER_BASE_LOW: read_value = oper_base_time[31:0];
      REG_OPER_BASE_HIGH: read_value = oper_base_time[63:32];
      REG_NEXT_BASE_LOW: read_value = next_base_time[31:0];
      REG_NEXT_BASE_HIGH: read_value = next_base_time[63:32];
      REG_TIMESTAMP_STATUS: read_value = 32'(timestamp_count);
      REG_TIMESTAMP_TAG: read_value = 32'(timestamp_fifo[timestamp_read_pointer].tag);
      REG_TIMESTAMP_LOW: read_value = timestamp_fifo[timestamp_read_pointer].time_ns[31:0];
      REG_TIMESTAMP_HIGH: read_value = timestamp_fifo[timestamp_read_pointer].time_ns[63:32];
      REG_TIMESTAMP_POP: read_value = '0;
      REG_TIMESTAMP_LOST: read_value = timestamp_lost;
      REG_RESTART_COUNT: read_value = restart_count;
      REG_SLOTS_IN_USE: read_value = 32'(slots_in_use);
      default: read_error = 1'b1;
    endcase
  end

  // Write the registers and answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.resp_valid <= 1'b0;
      csr.resp_error <= 1'b0;
      csr.resp_rdata <= '0;
      admin_cycle_time <= 32'd1_000_000;
      admin_base_time <= '0;
      admin_hold_advance <= '0;
      admin_release_advance <= '0;
      packing_lead <= 32'd10_000;
      byte_time <= 8'd8;
      timestamp_correction <= '0;
      entry_count <= '0;
      arm_request <= 1'b0;
    end else begin
      csr.resp_valid <= csr_accept;
      arm_request <= 1'b0;
      if (csr_accept) begin
        csr.resp_error <= csr.req_write ? write_error : read_error;
        csr.resp_rdata <= csr.req_write ? '0 : read_value;
        if (csr.req_write && !write_error) begin
          unique case (csr.req_addr)
            REG_CYCLE_TIME: admin_cycle_time <= csr.req_wdata;
            REG_BASE_TIME_LOW: admin_base_time[31:0] <= csr.req_wdata;
            REG_BASE_TIME_HIGH: admin_base_time[63:32] <= csr.req_wdata;
            REG_ENTRY_COUNT_0: entry_count[0] <= csr.req_wdata[8:0];
            REG_ENTRY_COUNT_1: entry_count[1] <= csr.req_wdata[8:0];
            REG_HOLD_ADVANCE: admin_hold_advance <= csr.req_wdata;
            REG_RELEASE_ADVANCE: admin_release_advance <= csr.req_wdata;
            REG_PACKING_LEAD: packing_lead <= csr.req_wdata;
            REG_BYTE_TIME: byte_time <= csr.req_wdata[7:0];
            REG_TIMESTAMP_CORRECTION: timestamp_correction <= csr.req_wdata;
            REG_CONFIG_CHANGE: arm_request <= csr.req_wdata[0];
            default: begin
            end
          endcase
        end
      end
    end
  end

  // Pop a timestamp on a write
  assign timestamp_pop = csr_accept && csr.req_write && csr.req_addr == REG_TIMESTAMP_POP && timestamp_count != '0;

  // Capture egress timestamps at the first-word handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= '0;
    end else begin
      capture_valid <= {preempt_timestamp, express_timestamp};
    end
  end

  // Add the correction to the lower half and prepare both carries of the upper half
  always_ff @(posedge clk) begin
    capture_tag[0] <= express_tag;
    capture_tag[1] <= preempt_tag;
    capture_low <= {1'b0, now[31:0]} + {1'b0, timestamp_correction};
    capture_negative <= timestamp_correction[31];
    capture_high_plain <= now[63:32];
    capture_high_up <= now[63:32] + 32'd1;
    capture_high_down <= now[63:32] - 32'd1;
  end

  // Pick the upper half by the carry of the lower half after the register. The 64-bit
  // sum in one clock failed timing behind the time bus fan-out.
  always_comb begin
    if (capture_negative) begin
      capture_high = capture_low[32] ? capture_high_plain : capture_high_down;
    end else begin
      capture_high = capture_low[32] ? capture_high_up : capture_high_plain;
    end
    capture_time[0] = {capture_high, capture_low[31:0]};
    capture_time[1] = capture_time[0];
  end

  // Queue the captures and count those that find the queue full
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timestamp_read_pointer <= '0;
      timestamp_write_pointer <= '0;
      timestamp_count <= '0;
      timestamp_lost <= '0;
    end else begin
      logic [3:0] count;
      logic [2:0] write_pointer;
      logic [31:0] lost;
      count = timestamp_count - 4'(timestamp_pop);
      write_pointer = timestamp_write_pointer;
      lost = timestamp_lost;
      for (int engine = 0; engine < 2; engine++) begin
        if (capture_valid[engine]) begin
          if (count != 4'(TIMESTAMP_DEPTH)) begin
            write_pointer = write_pointer + 1'b1;
            count = count + 1'b1;
          end else begin
            lost = lost + 1'b1;
          end
        end
      end
      timestamp_count <= count;
      timestamp_write_pointer <= write_pointer;
      timestamp_lost <= lost;
      if (timestamp_pop) begin
        timestamp_read_pointer <= timestamp_read_pointer + 1'b1;
      end
    end
  end

  // Timestamp queue
  always_ff @(posedge clk) begin
    logic [3:0] count;
    logic [2:0] write_pointer;
    count = timestamp_count - 4'(timestamp_pop);
    write_pointer = timestamp_write_pointer;
    for (int engine = 0; engine < 2; engine++) begin
      if (capture_valid[engine] && count != 4'(TIMESTAMP_DEPTH)) begin
        timestamp_fifo[write_pointer] <= '{tag: capture_tag[engine], time_ns: capture_time[engine]};
        write_pointer = write_pointer + 1'b1;
        count = count + 1'b1;
      end
    end
  end

  // Table port
  assign table_gate = tables.req_table == GATE_TABLE;
  assign table_tc = tables.req_table == TC_TABLE;
  assign table_index_ok = table_gate ? tables.req_index < 12'd512 : tables.req_index < 12'(NUM_TC);
  assign table_refused = !(table_gate || table_tc) || !table_index_ok
    || (tables.req_write && table_gate
        && (frozen || tables.req_index[8] != admin_bank || tables.req_data[41:40] == 2'd3));
  assign tables.req_ready = operational && init_done && !table_busy;
  assign table_accept = tables.req_valid && tables.req_ready;

  // Gate list writes and reads
  assign entry_write = table_accept && tables.req_write && !table_refused && table_gate;
  assign entry_write_addr = tables.req_index[8:0];
  assign entry_write_data = tables.req_data[41:0];
  assign entry_read = table_read_wait;

  // Answer table requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
      table_read_wait <= 1'b0;
      tables.resp_valid <= 1'b0;
      tables.resp_error <= 1'b0;
      tables.resp_data <= '0;
      tables.paused <= 1'b0;
    end else begin
      tables.paused <= tables.pause_request;
      tables.resp_valid <= 1'b0;
      if (table_accept) begin
        if (!tables.req_write && !table_refused && table_gate) begin
          table_busy <= 1'b1;
          table_read_wait <= 1'b1;
          entry_read_addr <= tables.req_index[8:0];
        end else begin
          tables.resp_valid <= 1'b1;
          tables.resp_error <= table_refused;
          tables.resp_data <= '0;
          if (!tables.req_write && table_tc) begin
            tables.resp_data <= {94'd0, tc_shadow[tables.req_index[2:0]].strict, tc_shadow[tables.req_index[2:0]].express,
                                 4'd0, tc_shadow[tables.req_index[2:0]].max_length, tc_shadow[tables.req_index[2:0]].quantum};
          end
        end
      end
      if (table_read_wait && entry_read_ready) begin
        table_read_wait <= 1'b0;
      end
      if (entry_read_valid) begin
        table_busy <= 1'b0;
        tables.resp_valid <= 1'b1;
        tables.resp_error <= 1'b0;
        tables.resp_data <= {86'd0, entry_read_data};
      end
    end
  end

  // Apply class configuration written during a commit once it ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tc = 0; tc < NUM_TC; tc++) begin
        tc_shadow[tc] <= default_config(tc);
        tc_config[tc] <= default_config(tc);
      end
    end else begin
      if (table_accept && tables.req_write && !table_refused && table_tc) begin
        tc_shadow[tables.req_index[2:0]].quantum <= tables.req_data[15:0];
        tc_shadow[tables.req_index[2:0]].max_length <= tables.req_data[27:16];
        tc_shadow[tables.req_index[2:0]].express <= tables.req_data[32];
        tc_shadow[tables.req_index[2:0]].strict <= tables.req_data[33];
      end
      if (!tables.pause_request) begin
        tc_config <= tc_shadow;
      end
    end
  end

endmodule
