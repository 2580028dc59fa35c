// Table access and commit

module kgw_regs_table
  import kgw_pkg::*;
#(
    parameter int unsigned NUM_TABLE_UNITS = 9
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           command_valid,
    input  logic               [                      1:0] command_code,
    input  logic               [           TABLE_ID_W-1:0] command_table,
    input  logic               [        TABLE_INDEX_W-1:0] command_index,
    input  logic               [         TABLE_DATA_W-1:0] command_data,
    output logic                                           command_done,
    output logic                                           command_error,
    output logic               [         TABLE_DATA_W-1:0] command_rdata,
    input  logic                                           commit_start,
    input  logic                                           stage_clear,
    output logic                                           commit_busy,
    output logic                                           commit_done,
    output logic                                           commit_failed,
    output logic               [$clog2(STAGE_DEPTH+1)-1:0] refused_count,
    output logic               [                     31:0] pause_clocks,
    output logic               [$clog2(STAGE_DEPTH+1)-1:0] staged_count,
    output logic                                           last_error,
    output logic                                           event_commit_done,
    output logic                                           event_commit_error,
    output logic                                           event_stage_overflow,
           kgw_table_if.master                             table_units         [NUM_TABLE_UNITS]
);

  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned UNIT_W = $clog2(NUM_TABLE_UNITS);
  localparam int unsigned ENTRY_W = TABLE_ID_W + TABLE_INDEX_W + TABLE_DATA_W;

  localparam logic [1:0] CODE_READ = 2'd1;
  localparam logic [1:0] CODE_STAGE = 2'd2;
  localparam logic [1:0] CODE_DIRECT = 2'd3;

  typedef enum logic [1:0] {
    COMMAND_IDLE,
    COMMAND_WAIT_COMMIT,
    COMMAND_ISSUE,
    COMMAND_RESPONSE
  } command_state_e;

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_PAUSE,
    COMMIT_LOAD,
    COMMIT_ISSUE,
    COMMIT_RESPONSE,
    COMMIT_RELEASE,
    COMMIT_DRAIN
  } commit_state_e;

  // Table owner and kind
  function automatic logic [3:0] owner_of(input logic [TABLE_ID_W-1:0] table_id);
    unique case (table_id)
      TABLE_CAN_EXACT, TABLE_CAN_MASKED, TABLE_CAN_POLICER, TABLE_CAN_DEFAULT: return 4'd0;
      TABLE_ACCOUNT: return 4'd1;
      TABLE_PACKER_STREAM, TABLE_CALENDAR_A, TABLE_CALENDAR_B: return 4'd2;
      TABLE_FRER_STREAM: return 4'd3;
      TABLE_STREAM_ID_A, TABLE_STREAM_FILTER_A, TABLE_METER_A: return 4'd4;
      TABLE_STREAM_ID_B, TABLE_STREAM_FILTER_B, TABLE_METER_B: return 4'd5;
      TABLE_RX_MAP: return 4'd6;
      TABLE_GATE_LIST_A, TABLE_TC_CONFIG_A: return 4'd7;
      TABLE_GATE_LIST_B, TABLE_TC_CONFIG_B: return 4'd8;
      default: return 4'hF;
    endcase
  endfunction

  // Tables written directly
  function automatic logic is_direct(input logic [TABLE_ID_W-1:0] table_id);
    return table_id inside {TABLE_CALENDAR_A, TABLE_CALENDAR_B,
                            TABLE_GATE_LIST_A, TABLE_GATE_LIST_B};
  endfunction

  command_state_e command_state_q;
  commit_state_e commit_state_q;

  // Shared table port
  logic port_valid_q;
  logic [UNIT_W-1:0] port_unit_q;
  logic port_write_q;
  logic [TABLE_ID_W-1:0] port_table_q;
  logic [TABLE_INDEX_W-1:0] port_index_q;
  logic [TABLE_DATA_W-1:0] port_data_q;
  logic pause_q;

  // Pad the port signals to a power of two so that every select is in range
  logic [2**UNIT_W-1:0] unit_ready;
  logic [2**UNIT_W-1:0] unit_resp_valid;
  logic [2**UNIT_W-1:0] unit_resp_error;
  logic [NUM_TABLE_UNITS-1:0] unit_paused;
  logic [TABLE_DATA_W-1:0] unit_resp_data[2**UNIT_W];

  logic selected_ready;
  logic selected_resp_valid;
  logic selected_resp_error;
  logic [TABLE_DATA_W-1:0] selected_resp_data;

  // Pending command
  logic [1:0] pending_code_q;
  logic [UNIT_W-1:0] pending_unit_q;
  logic [TABLE_ID_W-1:0] pending_table_q;
  logic [TABLE_INDEX_W-1:0] pending_index_q;
  logic [TABLE_DATA_W-1:0] pending_data_q;

  // Staging buffer
  logic stage_write;
  logic [STAGE_ADDR_W-1:0] stage_write_addr;
  logic [ENTRY_W-1:0] stage_write_data;
  logic stage_read;
  logic [STAGE_ADDR_W-1:0] stage_read_addr;
  logic [ENTRY_W-1:0] stage_read_data;
  logic [STAGE_COUNT_W-1:0] entry_q;
  logic [STAGE_COUNT_W-1:0] entry_next;
  logic stage_full;
  logic [STAGE_COUNT_W-1:0] refused_running_q;
  logic [31:0] pause_running_q;

  // Command decode
  logic [3:0] command_owner;
  logic command_direct;
  logic command_issue;
  logic command_bad;

  // Collect the unit side of every port
  for (genvar unit = 0; unit < NUM_TABLE_UNITS; unit++) begin : g_unit
    assign table_units[unit].req_valid = port_valid_q && port_unit_q == UNIT_W'(unit);
    assign table_units[unit].req_write = port_write_q;
    assign table_units[unit].req_table = table_id_e'(port_table_q);
    assign table_units[unit].req_index = port_index_q;
    assign table_units[unit].req_data = port_data_q;
    assign table_units[unit].pause_request = pause_q;
    assign unit_ready[unit] = table_units[unit].req_ready;
    assign unit_resp_valid[unit] = table_units[unit].resp_valid;
    assign unit_resp_error[unit] = table_units[unit].resp_error;
    assign unit_resp_data[unit] = table_units[unit].resp_data;
    assign unit_paused[unit] = table_units[unit].paused;
  end

  // Tie off the padding ports
  for (genvar unit = NUM_TABLE_UNITS; unit < 2 ** UNIT_W; unit++) begin : g_pad
    assign unit_ready[unit] = 1'b0;
    assign unit_resp_valid[unit] = 1'b0;
    assign unit_resp_error[unit] = 1'b0;
    assign unit_resp_data[unit] = '0;
  end

  // Select the port in use
  assign selected_ready = unit_ready[port_unit_q];
  assign selected_resp_valid = unit_resp_valid[port_unit_q];
  assign selected_resp_error = unit_resp_error[port_unit_q];
  assign selected_resp_data = unit_resp_data[port_unit_q];

  // Check the command
  assign command_owner = owner_of(command_table);
  assign command_direct = is_direct(command_table);
  assign command_bad = !(command_code inside {CODE_READ, CODE_STAGE, CODE_DIRECT})
                       || command_owner >= 4'(NUM_TABLE_UNITS)
                       || (command_code == CODE_STAGE && command_direct)
                       || (command_code == CODE_DIRECT && !command_direct);

  // Commit status
  assign stage_full = staged_count == STAGE_COUNT_W'(STAGE_DEPTH);
  assign commit_busy = commit_state_q != COMMIT_IDLE;
  assign event_commit_done = commit_state_q == COMMIT_RELEASE;
  assign event_commit_error = commit_state_q == COMMIT_RELEASE && refused_running_q != '0;

  // Staging buffer
  kgw_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_stage (
      .clk(clk),
      .rd_en(stage_read),
      .rd_addr(stage_read_addr),
      .rd_data(stage_read_data),
      .wr_en(stage_write),
      .wr_addr(stage_write_addr),
      .wr_data(stage_write_data)
  );

  // Issue a command or stage a write once no commit runs
  assign command_issue = command_state_q == COMMAND_WAIT_COMMIT && !commit_busy
                         && pending_code_q != CODE_STAGE;
  assign stage_write = command_state_q == COMMAND_WAIT_COMMIT && !commit_busy
                       && pending_code_q == CODE_STAGE && !stage_full;
  assign stage_write_addr = STAGE_ADDR_W'(staged_count);
  assign stage_write_data = {pending_table_q, pending_index_q, pending_data_q};

  // Read the next staged entry
  assign entry_next = entry_q + 1'b1;
  always_comb begin
    stage_read = 1'b0;
    stage_read_addr = STAGE_ADDR_W'(entry_q);
    if (commit_state_q == COMMIT_PAUSE && unit_paused == '1 && staged_count != '0) begin
      stage_read = 1'b1;
    end else if (commit_state_q == COMMIT_RESPONSE && selected_resp_valid
                 && entry_next != staged_count) begin
      stage_read = 1'b1;
      stage_read_addr = STAGE_ADDR_W'(entry_next);
    end
  end

  // Commands from the register port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_state_q <= COMMAND_IDLE;
      command_done <= 1'b0;
      command_error <= 1'b0;
      last_error <= 1'b0;
      event_stage_overflow <= 1'b0;
      pending_code_q <= '0;
      pending_unit_q <= '0;
      pending_table_q <= '0;
      pending_index_q <= '0;
      pending_data_q <= '0;
    end else begin
      command_done <= 1'b0;
      command_error <= 1'b0;
      event_stage_overflow <= 1'b0;
      unique case (command_state_q)
        COMMAND_IDLE: begin
          if (command_valid) begin
            pending_code_q  <= command_code;
            pending_unit_q  <= UNIT_W'(command_owner);
            pending_table_q <= command_table;
            pending_index_q <= command_index;
            pending_data_q  <= command_data;
            if (command_bad) begin
              command_done <= 1'b1;
              command_error <= 1'b1;
              last_error <= 1'b1;
            end else begin
              command_state_q <= COMMAND_WAIT_COMMIT;
            end
          end
        end
        COMMAND_WAIT_COMMIT: begin
          if (!commit_busy) begin
            if (pending_code_q == CODE_STAGE) begin
              command_state_q <= COMMAND_IDLE;
              command_done <= 1'b1;
              command_error <= stage_full;
              last_error <= stage_full;
              event_stage_overflow <= stage_full;
            end else begin
              command_state_q <= COMMAND_ISSUE;
            end
          end
        end
        COMMAND_ISSUE: begin
          if (selected_ready) begin
            command_state_q <= COMMAND_RESPONSE;
          end
        end
        COMMAND_RESPONSE: begin
          if (selected_resp_valid) begin
            command_state_q <= COMMAND_IDLE;
            command_done <= 1'b1;
            command_error <= selected_resp_error;
            last_error <= selected_resp_error;
          end
        end
        default: command_state_q <= COMMAND_IDLE;
      endcase
    end
  end

  // Hold the data of the last table read
  always_ff @(posedge clk) begin
    if (command_state_q == COMMAND_RESPONSE && selected_resp_valid) begin
      command_rdata <= selected_resp_data;
    end
  end

  // Commit sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
      pause_q <= 1'b0;
      entry_q <= '0;
      staged_count <= '0;
      refused_count <= '0;
      refused_running_q <= '0;
      pause_clocks <= '0;
      pause_running_q <= '0;
      commit_done <= 1'b0;
      commit_failed <= 1'b0;
    end else begin
      if (pause_q && pause_running_q != '1) begin
        pause_running_q <= pause_running_q + 1'b1;
      end
      if (stage_write) begin
        staged_count <= staged_count + 1'b1;
      end
      unique case (commit_state_q)
        COMMIT_IDLE: begin
          if (stage_clear) begin
            staged_count <= '0;
          end
          if (commit_start) begin
            commit_state_q <= COMMIT_PAUSE;
            pause_q <= 1'b1;
            pause_running_q <= '0;
            entry_q <= '0;
            refused_count <= '0;
            refused_running_q <= '0;
            commit_done <= 1'b0;
            commit_failed <= 1'b0;
          end
        end
        COMMIT_PAUSE: begin
          if (unit_paused == '1) begin
            commit_state_q <= (staged_count == '0) ? COMMIT_RELEASE : COMMIT_LOAD;
          end
        end
        COMMIT_LOAD: commit_state_q <= COMMIT_ISSUE;
        COMMIT_ISSUE: begin
          if (selected_ready) begin
            commit_state_q <= COMMIT_RESPONSE;
          end
        end
        COMMIT_RESPONSE: begin
          if (selected_resp_valid) begin
            if (selected_resp_error) begin
              refused_running_q <= refused_running_q + 1'b1;
            end
            entry_q <= entry_next;
            commit_state_q <= (entry_next == staged_count) ? COMMIT_RELEASE : COMMIT_LOAD;
          end
        end
        COMMIT_RELEASE: begin
          pause_q <= 1'b0;
          staged_count <= '0;
          commit_done <= 1'b1;
          commit_failed <= refused_running_q != '0;
          refused_count <= refused_running_q;
          pause_clocks <= (pause_running_q == '1) ? pause_running_q : pause_running_q + 1'b1;
          commit_state_q <= COMMIT_DRAIN;
        end
        COMMIT_DRAIN: begin
          if (unit_paused == '0) begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
        default: commit_state_q <= COMMIT_IDLE;
      endcase
    end
  end

  // Drive the shared port from the command or the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
      port_unit_q  <= '0;
      port_write_q <= 1'b0;
      port_table_q <= '0;
      port_index_q <= '0;
      port_data_q  <= '0;
    end else begin
      if (port_valid_q && selected_ready) begin
        port_valid_q <= 1'b0;
      end
      if (command_issue) begin
        port_valid_q <= 1'b1;
        port_unit_q  <= pending_unit_q;
        port_write_q <= pending_code_q == CODE_DIRECT;
        port_table_q <= pending_table_q;
        port_index_q <= pending_index_q;
        port_data_q  <= pending_data_q;
      end else if (commit_state_q == COMMIT_LOAD) begin
        port_valid_q <= 1'b1;
        port_unit_q <= UNIT_W'(owner_of(stage_read_data[ENTRY_W-1-:TABLE_ID_W]));
        port_write_q <= 1'b1;
        {port_table_q, port_index_q, port_data_q} <= stage_read_data;
      end
    end
  end

endmodule
