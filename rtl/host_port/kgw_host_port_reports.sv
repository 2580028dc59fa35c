// Egress timestamp reports

module kgw_host_port_reports
  import kgw_pkg::*;
  import kgw_host_port_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic [SECONDS_W-1:0]                    seconds,
  input  logic [NANOS_W-1:0]                      nanos,
  input  logic [NUM_PORTS-1:0][LATENCY_W-1:0]     egress_latency,

  // First-word handshakes of tagged frames, by port and interface
  input  logic [NUM_PORTS-1:0][1:0]               timestamp_valid,
  input  logic [NUM_PORTS-1:0][1:0][7:0]          timestamp_tag,

  // Drop reports from host ingress
  input  logic                                    drop_report_valid,
  input  report_t                                 drop_report,

  // Queue toward host egress
  output logic                                    report_valid,
  input  logic                                    report_ready,
  output report_t                                 report,
  output logic [$clog2(REPORT_DEPTH+1)-1:0]       report_count,
  output logic [31:0]                             lost
);

  localparam int unsigned POINTER_W = $clog2(REPORT_DEPTH);

  logic [REPORT_SOURCES-1:0] capture_valid;
  report_t [REPORT_SOURCES-1:0] capture;
  ptp_time_t capture_time;
  logic [REPORT_SOURCES-1:0] corrected_valid;
  report_t [REPORT_SOURCES-1:0] corrected;
  report_t storage[REPORT_DEPTH];
  logic [POINTER_W-1:0] read_pointer;
  logic [POINTER_W-1:0] write_pointer;
  logic pop;

  // Capture the time of the handshake clock with the raw events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= '0;
    end else begin
      capture_valid <= {drop_report_valid, timestamp_valid[1][1], timestamp_valid[1][0], timestamp_valid[0][1],
                        timestamp_valid[0][0]};
    end
  end

  always_ff @(posedge clk) begin
    capture_time <= '{seconds: seconds, nanos: nanos};
    for (int source = 0; source < REPORT_SOURCES - 1; source++) begin
      capture[source] <= '{port: source >= 2, interface_preempt: source % 2 == 1,
                           tag: timestamp_tag[source/2][source%2], status: '0, time_value: '0};
    end
    capture[REPORT_SOURCES-1] <= drop_report;
  end

  // Add the port's egress latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_valid <= '0;
    end else begin
      corrected_valid <= capture_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < REPORT_SOURCES - 1; source++) begin
      corrected[source] <= capture[source];
      corrected[source].time_value <= time_add(capture_time, egress_latency[source/2]);
    end
    corrected[REPORT_SOURCES-1] <= capture[REPORT_SOURCES-1];
  end

  // Enqueue in source order as far as there is room
  assign pop = report_valid && report_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer <= '0;
      write_pointer <= '0;
      report_count <= '0;
      lost <= '0;
    end else begin
      logic [$clog2(REPORT_DEPTH+1)-1:0] count;
      logic [POINTER_W-1:0] pointer;
      logic [31:0] lost_next;
      count = report_count - ($bits(count))'(pop);
      pointer = write_pointer;
      lost_next = lost;
      for (int source = 0; source < REPORT_SOURCES; source++) begin
        if (corrected_valid[source]) begin
          if (32'(count) < REPORT_DEPTH) begin
            pointer = pointer + 1'b1;
            count = count + 1'b1;
          end else begin
            lost_next = lost_next + 1'b1;
          end
        end
      end
      report_count <= count;
      write_pointer <= pointer;
      lost <= lost_next;
      if (pop) begin
        read_pointer <= read_pointer + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [$clog2(REPORT_DEPTH+1)-1:0] count;
    logic [POINTER_W-1:0] pointer;
    count = report_count - ($bits(count))'(pop);
    pointer = write_pointer;
    for (int source = 0; source < REPORT_SOURCES; source++) begin
      if (corrected_valid[source] && 32'(count) < REPORT_DEPTH) begin
        storage[pointer] <= corrected[source];
        pointer = pointer + 1'b1;
        count = count + 1'b1;
      end
    end
  end

  assign report_valid = report_count != '0;
  assign report = storage[read_pointer];

endmodule
