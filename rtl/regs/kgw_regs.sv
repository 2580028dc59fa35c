// Register unit

module kgw_regs
  import kgw_pkg::*;
#(
    parameter int unsigned NUM_WINDOWS = 14,
    parameter int unsigned NUM_TABLE_UNITS = 9,
    parameter int unsigned NUM_IRQ = 16
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             operational,
    input  logic                             apb_psel,
    input  logic                             apb_penable,
    input  logic                             apb_pwrite,
    input  logic               [       15:0] apb_paddr,
    input  logic               [       31:0] apb_pwdata,
    input  logic               [        3:0] apb_pstrb,
    input  logic               [        2:0] apb_pprot,
    output logic               [       31:0] apb_prdata,
    output logic                             apb_pready,
    output logic                             apb_pslverr,
           kgw_csr_if.master                 windows    [    NUM_WINDOWS],
           kgw_table_if.master               table_units[NUM_TABLE_UNITS],
    input  logic               [NUM_IRQ-1:0] irq_sources,
    output logic                             irq
);

  localparam int unsigned WINDOW_W = 4;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned IRQ_W = 19;
  localparam int unsigned IRQ_COMMIT_DONE = 16;
  localparam int unsigned IRQ_COMMIT_ERROR = 17;
  localparam int unsigned IRQ_STAGE_OVERFLOW = 18;

  localparam logic [31:0] BLOCK_ID = 32'h4B47_5700;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0000;

  // Global window, word offsets
  localparam logic [CSR_ADDR_W-1:0] REG_ID = 10'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_VERSION = 10'h001;
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 10'h002;
  localparam logic [CSR_ADDR_W-1:0] REG_CONTROL = 10'h003;
  localparam logic [CSR_ADDR_W-1:0] REG_SCRATCH = 10'h004;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_STATUS = 10'h008;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 10'h009;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_SELECT = 10'h010;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_INDEX = 10'h011;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_DATA0 = 10'h012;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_DATA1 = 10'h013;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_DATA2 = 10'h014;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_DATA3 = 10'h015;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_COMMAND = 10'h016;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_STATUS = 10'h017;
  localparam logic [CSR_ADDR_W-1:0] REG_COMMIT = 10'h018;
  localparam logic [CSR_ADDR_W-1:0] REG_COMMIT_STATUS = 10'h019;
  localparam logic [CSR_ADDR_W-1:0] REG_COMMIT_PAUSE = 10'h01A;

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_FORWARD,
    ACCESS_FORWARD_RESPONSE,
    ACCESS_TABLE
  } access_state_e;

  if (NUM_IRQ > IRQ_COMMIT_DONE) begin : g_irq_check
    $error("kgw_regs takes at most 16 interrupt sources");
  end

  access_state_e access_state_q;

  // Access decode
  logic access_start;
  logic [WINDOW_W-1:0] window;
  logic [CSR_ADDR_W-1:0] offset;
  logic full_strobe;
  logic window_forwarded;

  // Forwarded request
  logic forward_valid_q;
  logic [WINDOW_W-1:0] forward_window_q;
  logic forward_write_q;
  logic [CSR_ADDR_W-1:0] forward_addr_q;
  logic [31:0] forward_wdata_q;
  logic [2**WINDOW_W-1:0] window_ready;
  logic [2**WINDOW_W-1:0] window_resp_valid;
  logic [2**WINDOW_W-1:0] window_resp_error;
  logic [31:0] window_resp_rdata[2**WINDOW_W];

  // Global registers
  logic [31:0] scratch_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [TABLE_ID_W-1:0] table_select_q;
  logic [TABLE_INDEX_W-1:0] table_index_q;
  logic [TABLE_DATA_W-1:0] table_data_q;

  // Local access result
  logic local_read_ok;
  logic local_write_ok;
  logic [31:0] local_rdata;
  logic local_write;
  logic irq_clear_write;
  logic irq_enable_write;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_next;
  logic [IRQ_W-1:0] irq_set;

  // Unused inputs
  logic unused_inputs;

  // Table engine
  logic table_read_q;
  logic command_valid;
  logic command_done;
  logic command_error;
  logic [TABLE_DATA_W-1:0] command_rdata;
  logic commit_start;
  logic stage_clear;
  logic commit_busy;
  logic commit_done;
  logic commit_failed;
  logic [STAGE_COUNT_W-1:0] refused_count;
  logic [31:0] pause_clocks;
  logic [STAGE_COUNT_W-1:0] staged_count;
  logic table_last_error;
  logic event_commit_done;
  logic event_commit_error;
  logic event_stage_overflow;

  // Ignore the protection bits and the byte address
  assign unused_inputs = ^{apb_pprot, apb_paddr[1:0]};

  // Decode the access
  assign window = apb_paddr[15:12];
  assign offset = apb_paddr[11:2];
  assign full_strobe = apb_pstrb == 4'hF;
  assign window_forwarded = window != '0 && 32'(window) < NUM_WINDOWS;
  assign access_start = apb_psel && apb_penable && !apb_pready && operational
                        && access_state_q == ACCESS_IDLE;
  assign local_write = access_start && window == '0 && apb_pwrite && full_strobe && local_write_ok;

  // Read the global window
  always_comb begin
    local_read_ok = 1'b1;
    local_rdata   = '0;
    unique case (offset)
      REG_ID: local_rdata = BLOCK_ID;
      REG_VERSION: local_rdata = BLOCK_VERSION;
      REG_STATUS: local_rdata = {30'd0, commit_busy, operational};
      REG_CONTROL: local_rdata = '0;
      REG_SCRATCH: local_rdata = scratch_q;
      REG_IRQ_STATUS: local_rdata = 32'(irq_status_q);
      REG_IRQ_ENABLE: local_rdata = 32'(irq_enable_q);
      REG_TABLE_SELECT: local_rdata = 32'(table_select_q);
      REG_TABLE_INDEX: local_rdata = 32'(table_index_q);
      REG_TABLE_DATA0: local_rdata = table_data_q[31:0];
      REG_TABLE_DATA1: local_rdata = table_data_q[63:32];
      REG_TABLE_DATA2: local_rdata = table_data_q[95:64];
      REG_TABLE_DATA3: local_rdata = table_data_q[127:96];
      REG_TABLE_COMMAND: local_rdata = '0;
      REG_TABLE_STATUS: local_rdata = {19'd0, staged_count, 6'd0, table_last_error, commit_busy};
      REG_COMMIT: local_rdata = '0;
      REG_COMMIT_STATUS:
      local_rdata = {19'd0, refused_count, 5'd0, commit_failed, commit_done, commit_busy};
      REG_COMMIT_PAUSE: local_rdata = pause_clocks;
      default: local_read_ok = 1'b0;
    endcase
  end

  // Check which global writes are taken
  always_comb begin
    unique case (offset)
      REG_CONTROL: local_write_ok = !(apb_pwdata[0] && commit_busy);
      REG_SCRATCH, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_TABLE_SELECT, REG_TABLE_INDEX,
      REG_TABLE_DATA0, REG_TABLE_DATA1, REG_TABLE_DATA2, REG_TABLE_DATA3,
      REG_TABLE_COMMAND:
      local_write_ok = 1'b1;
      REG_COMMIT: local_write_ok = !(apb_pwdata[0] && commit_busy);
      default: local_write_ok = 1'b0;
    endcase
  end

  // Decode the global commands
  assign command_valid = local_write && offset == REG_TABLE_COMMAND;
  assign commit_start  = local_write && offset == REG_COMMIT && apb_pwdata[0];
  assign stage_clear   = local_write && offset == REG_CONTROL && apb_pwdata[0];

  // Serve one access at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_state_q <= ACCESS_IDLE;
      apb_pready <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata <= '0;
      forward_valid_q <= 1'b0;
      forward_window_q <= '0;
      forward_write_q <= 1'b0;
      forward_addr_q <= '0;
      forward_wdata_q <= '0;
    end else begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= '0;
      unique case (access_state_q)
        ACCESS_IDLE: begin
          if (access_start) begin
            if (apb_pwrite && !full_strobe) begin
              apb_pready  <= 1'b1;
              apb_pslverr <= 1'b1;
            end else if (window_forwarded) begin
              access_state_q   <= ACCESS_FORWARD;
              forward_valid_q  <= 1'b1;
              forward_window_q <= window;
              forward_write_q  <= apb_pwrite;
              forward_addr_q   <= offset;
              forward_wdata_q  <= apb_pwdata;
            end else if (window != '0) begin
              apb_pready  <= 1'b1;
              apb_pslverr <= 1'b1;
            end else if (command_valid) begin
              access_state_q <= ACCESS_TABLE;
            end else begin
              apb_pready  <= 1'b1;
              apb_pslverr <= apb_pwrite ? !local_write_ok : !local_read_ok;
              apb_prdata  <= apb_pwrite ? '0 : local_rdata;
            end
          end
        end
        ACCESS_FORWARD: begin
          if (window_ready[forward_window_q]) begin
            forward_valid_q <= 1'b0;
            access_state_q  <= ACCESS_FORWARD_RESPONSE;
          end
        end
        ACCESS_FORWARD_RESPONSE: begin
          if (window_resp_valid[forward_window_q]) begin
            access_state_q <= ACCESS_IDLE;
            apb_pready <= 1'b1;
            apb_pslverr <= window_resp_error[forward_window_q];
            apb_prdata <= window_resp_rdata[forward_window_q];
          end
        end
        ACCESS_TABLE: begin
          if (command_done) begin
            access_state_q <= ACCESS_IDLE;
            apb_pready <= 1'b1;
            apb_pslverr <= command_error;
          end
        end
        default: access_state_q <= ACCESS_IDLE;
      endcase
    end
  end

  // Tie off window 0, which has no unit
  assign windows[0].req_valid = 1'b0;
  assign windows[0].req_write = 1'b0;
  assign windows[0].req_addr = '0;
  assign windows[0].req_wdata = '0;
  assign window_ready[0] = 1'b0;
  assign window_resp_valid[0] = 1'b0;
  assign window_resp_error[0] = 1'b0;
  assign window_resp_rdata[0] = '0;

  // Tie off the windows past the last unit
  for (genvar index = NUM_WINDOWS; index < 2 ** WINDOW_W; index++) begin : g_no_window
    assign window_ready[index] = 1'b0;
    assign window_resp_valid[index] = 1'b0;
    assign window_resp_error[index] = 1'b0;
    assign window_resp_rdata[index] = '0;
  end

  // Connect the unit windows
  for (genvar index = 1; index < NUM_WINDOWS; index++) begin : g_window
    assign windows[index].req_valid = forward_valid_q && forward_window_q == WINDOW_W'(index);
    assign windows[index].req_write = forward_write_q;
    assign windows[index].req_addr = forward_addr_q;
    assign windows[index].req_wdata = forward_wdata_q;
    assign window_ready[index] = windows[index].req_ready;
    assign window_resp_valid[index] = windows[index].resp_valid;
    assign window_resp_error[index] = windows[index].resp_error;
    assign window_resp_rdata[index] = windows[index].resp_rdata;
  end

  // Plain registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scratch_q <= '0;
      table_read_q <= 1'b0;
      table_select_q <= '0;
      table_index_q <= '0;
      table_data_q <= '0;
    end else begin
      if (command_valid) begin
        table_read_q <= apb_pwdata[1:0] == 2'd1;
      end
      if (local_write) begin
        unique case (offset)
          REG_SCRATCH: scratch_q <= apb_pwdata;
          REG_TABLE_SELECT: table_select_q <= apb_pwdata[TABLE_ID_W-1:0];
          REG_TABLE_INDEX: table_index_q <= apb_pwdata[TABLE_INDEX_W-1:0];
          REG_TABLE_DATA0: table_data_q[31:0] <= apb_pwdata;
          REG_TABLE_DATA1: table_data_q[63:32] <= apb_pwdata;
          REG_TABLE_DATA2: table_data_q[95:64] <= apb_pwdata;
          REG_TABLE_DATA3: table_data_q[127:96] <= apb_pwdata;
          default: ;
        endcase
      end
      if (access_state_q == ACCESS_TABLE && command_done && !command_error && table_read_q) begin
        table_data_q <= command_rdata;
      end
    end
  end

  // Table access and commit
  kgw_regs_table #(
      .NUM_TABLE_UNITS(NUM_TABLE_UNITS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .command_valid(command_valid),
      .command_code(apb_pwdata[1:0]),
      .command_table(table_select_q),
      .command_index(table_index_q),
      .command_data(table_data_q),
      .command_done(command_done),
      .command_error(command_error),
      .command_rdata(command_rdata),
      .commit_start(commit_start),
      .stage_clear(stage_clear),
      .commit_busy(commit_busy),
      .commit_done(commit_done),
      .commit_failed(commit_failed),
      .refused_count(refused_count),
      .pause_clocks(pause_clocks),
      .staged_count(staged_count),
      .last_error(table_last_error),
      .event_commit_done(event_commit_done),
      .event_commit_error(event_commit_error),
      .event_stage_overflow(event_stage_overflow),
      .table_units(table_units)
  );

  // Decode the interrupt register writes
  assign irq_clear_write  = local_write && offset == REG_IRQ_STATUS;
  assign irq_enable_write = local_write && offset == REG_IRQ_ENABLE;

  // Set status in every clock of an event and clear it on a write of one
  always_comb begin
    irq_set = '0;
    irq_set[NUM_IRQ-1:0] = irq_sources;
    irq_set[IRQ_COMMIT_DONE] = event_commit_done;
    irq_set[IRQ_COMMIT_ERROR] = event_commit_error;
    irq_set[IRQ_STAGE_OVERFLOW] = event_stage_overflow;
    if (!operational) begin
      irq_set = '0;
    end
    irq_status_next = irq_status_q;
    if (irq_clear_write) begin
      irq_status_next = irq_status_q & ~apb_pwdata[IRQ_W-1:0];
    end
    irq_status_next = irq_status_next | irq_set;
    irq_enable_next = irq_enable_write ? apb_pwdata[IRQ_W-1:0] : irq_enable_q;
  end

  // Interrupt registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq <= operational && (irq_status_next & irq_enable_next) != '0;
    end
  end

endmodule
