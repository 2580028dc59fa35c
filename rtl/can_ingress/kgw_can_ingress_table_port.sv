// CAN ingress table access

module kgw_can_ingress_table_port
  import kgw_pkg::*;
  import kgw_can_ingress_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          run,

  // Table bus
  input  logic                          req_valid,
  output logic                          req_ready,
  input  logic                          req_write,
  input  table_id_e                     req_table,
  input  logic [TABLE_INDEX_W-1:0]      req_index,
  input  logic [TABLE_DATA_W-1:0]       req_data,
  output logic                          resp_valid,
  output logic                          resp_error,
  output logic [TABLE_DATA_W-1:0]       resp_data,

  // Operation for the pipeline
  output logic                          table_valid,
  output logic                          table_write,
  output target_e                       table_target,
  output logic [BUCKET_W-1:0]           table_index,
  input  logic                          table_issue,
  output logic [TABLE_DATA_W-1:0]       write_entry,

  // Read data and completion from the pipeline
  input  logic                          s3_entry_read,
  input  logic [TABLE_DATA_W-1:0]       s3_read_entry,
  input  logic                          s4_profile_read,
  input  logic [TABLE_DATA_W-1:0]       s4_read_entry,
  input  logic                          s8_table_done
);

  typedef enum logic [1:0] {
    PORT_IDLE  = 2'd0,
    PORT_ERROR = 2'd1,
    PORT_ISSUE = 2'd2,
    PORT_WAIT  = 2'd3
  } port_state_e;

  port_state_e state;
  logic in_range;
  logic accept;
  logic [TABLE_DATA_W-1:0] read_entry;

  // Index limit of each table
  always_comb begin
    unique case (req_table)
      TABLE_CAN_EXACT: in_range = req_index < TABLE_INDEX_W'(NUM_EXACT);
      TABLE_CAN_MASKED: in_range = req_index < TABLE_INDEX_W'(NUM_MASKED);
      TABLE_CAN_POLICER: in_range = req_index < TABLE_INDEX_W'(NUM_PROFILES);
      TABLE_CAN_DEFAULT: in_range = req_index < TABLE_INDEX_W'(NUM_CAN);
      default: in_range = 1'b0;
    endcase
  end

  assign req_ready = run && state == PORT_IDLE;
  assign accept = req_valid && req_ready;
  assign table_valid = state == PORT_ISSUE;

  // One request at a time, answered when its operation leaves the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PORT_IDLE;
      resp_valid <= 1'b0;
      resp_error <= 1'b0;
    end else begin
      resp_valid <= 1'b0;
      resp_error <= 1'b0;
      unique case (state)
        PORT_IDLE: begin
          if (accept) begin
            state <= in_range ? PORT_ISSUE : PORT_ERROR;
          end
        end
        PORT_ERROR: begin
          resp_valid <= 1'b1;
          resp_error <= 1'b1;
          state <= PORT_IDLE;
        end
        PORT_ISSUE: begin
          if (table_issue) begin
            state <= PORT_WAIT;
          end
        end
        default: begin
          if (s8_table_done) begin
            resp_valid <= 1'b1;
            state <= PORT_IDLE;
          end
        end
      endcase
    end
  end

  // Hold the request for the pipeline
  always_ff @(posedge clk) begin
    if (accept) begin
      table_write <= req_write;
      table_target <= target_e'(req_table[1:0]);
      table_index <= req_index;
      write_entry <= req_data;
    end
  end

  // Capture read data where its stage sees it
  always_ff @(posedge clk) begin
    if (s3_entry_read) begin
      read_entry <= s3_read_entry;
    end else if (s4_profile_read) begin
      read_entry <= s4_read_entry;
    end
  end

  assign resp_data = (resp_valid && !resp_error && !table_write) ? read_entry : '0;

endmodule
