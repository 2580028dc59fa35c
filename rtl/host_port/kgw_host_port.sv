// Host port

module kgw_host_port
  import kgw_pkg::*;
  import kgw_host_port_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              operational,
  output logic                              init_done,
  kgw_csr_if.unit                           csr,
  kgw_stat_if.reporter                      stat,
  kgw_time_if.sink                          time_bus,
  kgw_fabric_src_if.producer                fabric_out,
  kgw_fabric_sink_if.consumer               fabric_in,
  kgw_buf_if.client                         ingress_buffer,
  kgw_buf_if.client                         egress_buffer,
  input  logic [NUM_PORTS-1:0][1:0]         timestamp_valid,
  input  logic [NUM_PORTS-1:0][1:0][7:0]    timestamp_tag,
  input  logic [NUM_PORTS-1:0]              timestamp_drop_valid,
  input  logic [NUM_PORTS-1:0][7:0]         timestamp_drop_tag,
  output logic                              report_lost,
  input  logic [31:0]                       host_in_tdata,
  input  logic [3:0]                        host_in_tkeep,
  input  logic                              host_in_tlast,
  input  logic                              host_in_tvalid,
  output logic                              host_in_tready,
  output logic [31:0]                       host_out_tdata,
  output logic [3:0]                        host_out_tkeep,
  output logic                              host_out_tlast,
  output logic                              host_out_tvalid,
  input  logic                              host_out_tready
);

  // Ingress
  logic synced;
  logic record_valid;
  logic record_ready;
  frame_record_t record;
  logic [NUM_PORTS-1:0] handle_valid;
  logic [NUM_PORTS-1:0] handle_ready;
  cell_t [NUM_PORTS-1:0] handle;
  logic drop_report_valid;
  report_t drop_report;

  // Egress and reports
  logic report_valid;
  logic report_ready;
  report_t report;
  logic [$clog2(REPORT_DEPTH+1)-1:0] report_count;
  logic [31:0] timestamp_lost;
  logic [31:0] timestamp_oversize;
  logic egress_busy;

  // Registers
  logic [NUM_PORTS-1:0][LATENCY_W-1:0] ingress_latency;
  logic [NUM_PORTS-1:0][LATENCY_W-1:0] egress_latency;
  logic csr_accept;
  logic write_error;
  logic read_error;
  logic [31:0] read_value;

  // No sweep of its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  kgw_host_port_ingress u_ingress (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .host_in_tdata(host_in_tdata),
    .host_in_tkeep(host_in_tkeep),
    .host_in_tlast(host_in_tlast),
    .host_in_tvalid(host_in_tvalid),
    .host_in_tready(host_in_tready),
    .synced(synced),
    .alloc_valid(ingress_buffer.alloc_valid),
    .alloc_ready(ingress_buffer.alloc_ready),
    .alloc_account(ingress_buffer.alloc_account),
    .alloc_resp_valid(ingress_buffer.alloc_resp_valid),
    .alloc_resp_ok(ingress_buffer.alloc_resp_ok),
    .alloc_resp_handle(ingress_buffer.alloc_resp_handle),
    .write_valid(ingress_buffer.write_valid),
    .write_ready(ingress_buffer.write_ready),
    .write_handle(ingress_buffer.write_handle),
    .write_data(ingress_buffer.write_data),
    .record_valid(record_valid),
    .record_ready(record_ready),
    .record(record),
    .handle_valid(handle_valid),
    .handle_ready(handle_ready),
    .handle(handle)
  );

  kgw_host_port_sender u_sender (
    .clk(clk),
    .rst_n(rst_n),
    .record_valid(record_valid),
    .record_ready(record_ready),
    .record(record),
    .handle_valid(handle_valid),
    .handle_ready(handle_ready),
    .handle(handle),
    .fabric(fabric_out),
    .free_valid(ingress_buffer.free_valid),
    .free_ready(ingress_buffer.free_ready),
    .free_handle(ingress_buffer.free_handle),
    .stat(stat),
    .drop_report_valid(drop_report_valid),
    .drop_report(drop_report)
  );

  // Host ingress allocates, writes and frees only
  assign ingress_buffer.read_valid = 1'b0;
  assign ingress_buffer.read_handle = '0;
  assign ingress_buffer.link_write_valid = 1'b0;
  assign ingress_buffer.link_write_handle = '0;
  assign ingress_buffer.link_write_next = '0;
  assign ingress_buffer.link_read_valid = 1'b0;
  assign ingress_buffer.link_read_handle = '0;

  kgw_host_port_reports u_reports (
    .clk(clk),
    .rst_n(rst_n),
    .seconds(time_bus.seconds),
    .nanos(time_bus.nanos),
    .egress_latency(egress_latency),
    .timestamp_valid(timestamp_valid),
    .timestamp_tag(timestamp_tag),
    .oversize_valid(timestamp_drop_valid),
    .oversize_tag(timestamp_drop_tag),
    .drop_report_valid(drop_report_valid),
    .drop_report(drop_report),
    .report_valid(report_valid),
    .report_ready(report_ready),
    .report(report),
    .report_count(report_count),
    .lost(timestamp_lost),
    .lost_now(report_lost),
    .oversize_count(timestamp_oversize)
  );

  kgw_host_port_egress u_egress (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .ingress_latency(ingress_latency),
    .fabric(fabric_in),
    .read_valid(egress_buffer.read_valid),
    .read_ready(egress_buffer.read_ready),
    .read_handle(egress_buffer.read_handle),
    .read_resp_valid(egress_buffer.read_resp_valid),
    .read_resp_data(egress_buffer.read_resp_data),
    .free_valid(egress_buffer.free_valid),
    .free_ready(egress_buffer.free_ready),
    .free_handle(egress_buffer.free_handle),
    .report_valid(report_valid),
    .report_ready(report_ready),
    .report(report),
    .host_out_tdata(host_out_tdata),
    .host_out_tkeep(host_out_tkeep),
    .host_out_tlast(host_out_tlast),
    .host_out_tvalid(host_out_tvalid),
    .host_out_tready(host_out_tready),
    .busy(egress_busy)
  );

  // Host egress reads and frees only
  assign egress_buffer.alloc_valid = 1'b0;
  assign egress_buffer.alloc_account = '0;
  assign egress_buffer.write_valid = 1'b0;
  assign egress_buffer.write_handle = '0;
  assign egress_buffer.write_data = '0;
  assign egress_buffer.link_write_valid = 1'b0;
  assign egress_buffer.link_write_handle = '0;
  assign egress_buffer.link_write_next = '0;
  assign egress_buffer.link_read_valid = 1'b0;
  assign egress_buffer.link_read_handle = '0;

  // Registers
  assign csr.req_ready = operational && init_done && !csr.resp_valid;
  assign csr_accept = csr.req_valid && csr.req_ready;

  // Check a write
  always_comb begin
    unique case (csr.req_addr)
      REG_INGRESS_LATENCY_A, REG_INGRESS_LATENCY_B, REG_EGRESS_LATENCY_A, REG_EGRESS_LATENCY_B:
        write_error = csr.req_wdata >= LATENCY_LIMIT;
      default: write_error = 1'b1;
    endcase
  end

  // Decode a read
  always_comb begin
    read_error = 1'b0;
    unique case (csr.req_addr)
      REG_STATUS: read_value = {20'd0, 4'(report_count), 5'd0, egress_busy, synced, init_done};
      REG_INGRESS_LATENCY_A: read_value = 32'(ingress_latency[0]);
      REG_INGRESS_LATENCY_B: read_value = 32'(ingress_latency[1]);
      REG_EGRESS_LATENCY_A: read_value = 32'(egress_latency[0]);
      REG_EGRESS_LATENCY_B: read_value = 32'(egress_latency[1]);
      REG_TIMESTAMP_LOST: read_value = timestamp_lost;
      REG_TIMESTAMP_OVERSIZE: read_value = timestamp_oversize;
      default: begin
        read_value = '0;
        read_error = 1'b1;
      end
    endcase
  end

  // Answer and write the latencies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.resp_valid <= 1'b0;
      csr.resp_error <= 1'b0;
      csr.resp_rdata <= '0;
      ingress_latency <= '0;
      egress_latency <= '0;
    end else begin
      csr.resp_valid <= csr_accept;
      if (csr_accept) begin
        csr.resp_error <= csr.req_write ? write_error : read_error;
        csr.resp_rdata <= csr.req_write ? '0 : read_value;
        if (csr.req_write && !write_error) begin
          unique case (csr.req_addr)
            REG_INGRESS_LATENCY_A: ingress_latency[0] <= csr.req_wdata[LATENCY_W-1:0];
            REG_INGRESS_LATENCY_B: ingress_latency[1] <= csr.req_wdata[LATENCY_W-1:0];
            REG_EGRESS_LATENCY_A: egress_latency[0] <= csr.req_wdata[LATENCY_W-1:0];
            REG_EGRESS_LATENCY_B: egress_latency[1] <= csr.req_wdata[LATENCY_W-1:0];
            default: begin
            end
          endcase
        end
      end
    end
  end

  // Unused parts of the time bus
  logic unused_time;
  assign unused_time = ^{time_bus.linear_ns, time_bus.fraction, time_bus.monotonic_ns,
                         time_bus.step_valid, time_bus.step_offset};

endmodule
