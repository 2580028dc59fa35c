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

  // Oversize drops of tagged frames, by port
  input  logic [NUM_PORTS-1:0]                    oversize_valid,
  input  logic [NUM_PORTS-1:0][7:0]               oversize_tag,

  // Drop reports from host ingress
  input  logic                                    drop_report_valid,
  input  report_t                                 drop_report,

  // Queue toward host egress
  output logic                                    report_valid,
  input  logic                                    report_ready,
  output report_t                                 report,
  output logic [$clog2(REPORT_DEPTH+1)-1:0]       report_count,
  output logic [31:0]                             lost,
  output logic                                    lost_now,
  output logic [31:0]                             oversize_count
);

  localparam int unsigned POINTER_W = $clog2(REPORT_DEPTH);
  localparam int unsigned COUNT_W = $clog2(REPORT_DEPTH + 1);
  localparam int unsigned RANK_W = $clog2(REPORT_SOURCES + 1);

  logic [REPORT_SOURCES-1:0] capture_valid;
  report_t [REPORT_SOURCES-1:0] capture;
  ptp_time_t capture_time;
  logic [REPORT_SOURCES-1:0] corrected_valid;
  logic [REPORT_SOURCES-1:0][RANK_W-1:0] corrected_rank;
  logic [RANK_W-1:0] corrected_total;
  report_t [REPORT_SOURCES-1:0] corrected;
  report_t storage[REPORT_DEPTH];
  logic [POINTER_W-1:0] read_pointer;
  logic [POINTER_W-1:0] write_pointer;
  logic pop;
  logic [COUNT_W-1:0] room;
  logic [REPORT_SOURCES-1:0] admit_hold;
  logic [REPORT_SOURCES-1:0] admit_pop;
  logic [REPORT_SOURCES-1:0] admit;
  logic [RANK_W-1:0] taken_hold;
  logic [RANK_W-1:0] taken_pop;
  logic [RANK_W-1:0] lost_pending;

  // Capture the time of the handshake clock with the raw events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= '0;
    end else begin
      capture_valid <= {drop_report_valid, oversize_valid, timestamp_valid[1][1], timestamp_valid[1][0],
                        timestamp_valid[0][1], timestamp_valid[0][0]};
    end
  end

  always_ff @(posedge clk) begin
    capture_time <= '{seconds: seconds, nanos: nanos};
    for (int source = 0; source < TIMESTAMP_SOURCES; source++) begin
      capture[source] <= '{port: source >= 2, interface_preempt: source % 2 == 1,
                           tag: timestamp_tag[source/2][source%2], status: '0, time_value: '0};
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      capture[OVERSIZE_SOURCE+port] <= '{port: 1'(port), interface_preempt: 1'b0, tag: oversize_tag[port],
                                         status: 5'(DROP_OVERSIZE), time_value: '0};
    end
    capture[REPORT_SOURCES-1] <= drop_report;
  end

  // Count the oversize drops as they are captured
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oversize_count <= '0;
    end else begin
      oversize_count <= oversize_count + 32'(capture_valid[OVERSIZE_SOURCE]) + 32'(capture_valid[OVERSIZE_SOURCE+1]);
    end
  end

  // Add the port's egress latency and rank the events in source order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_valid <= '0;
      corrected_rank <= '0;
      corrected_total <= '0;
    end else begin
      logic [RANK_W-1:0] rank;
      rank = '0;
      for (int source = 0; source < REPORT_SOURCES; source++) begin
        corrected_rank[source] <= rank;
        rank = rank + RANK_W'(capture_valid[source]);
      end
      corrected_valid <= capture_valid;
      corrected_total <= rank;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < TIMESTAMP_SOURCES; source++) begin
      corrected[source] <= capture[source];
      corrected[source].time_value <= time_add(capture_time, egress_latency[source/2]);
    end
    for (int source = TIMESTAMP_SOURCES; source < REPORT_SOURCES; source++) begin
      corrected[source] <= capture[source];
    end
  end

  // Admit events in source order as far as there is room
  // The pop comes late in the clock from host_out_tready, so both outcomes are worked out
  // beside each other and the pop only selects one.
  assign pop = report_valid && report_ready;
  assign room = COUNT_W'(REPORT_DEPTH) - report_count;

  always_comb begin
    for (int source = 0; source < REPORT_SOURCES; source++) begin
      admit_hold[source] = corrected_valid[source] && COUNT_W'(corrected_rank[source]) < room;
      admit_pop[source] = corrected_valid[source] && COUNT_W'(corrected_rank[source]) <= room;
    end
    taken_hold = COUNT_W'(corrected_total) < room ? corrected_total : RANK_W'(room);
    taken_pop = COUNT_W'(corrected_total) <= room ? corrected_total : RANK_W'(room + 1'b1);
    admit = pop ? admit_pop : admit_hold;
  end

  // Count and point, and count losses a clock later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer <= '0;
      write_pointer <= '0;
      report_count <= '0;
      lost_pending <= '0;
      lost <= '0;
    end else begin
      if (pop) begin
        read_pointer <= read_pointer + 1'b1;
        report_count <= report_count - 1'b1 + COUNT_W'(taken_pop);
        write_pointer <= write_pointer + POINTER_W'(taken_pop);
        lost_pending <= corrected_total - taken_pop;
      end else begin
        report_count <= report_count + COUNT_W'(taken_hold);
        write_pointer <= write_pointer + POINTER_W'(taken_hold);
        lost_pending <= corrected_total - taken_hold;
      end
      lost <= lost + 32'(lost_pending);
    end
  end

  // Store the admitted events
  always_ff @(posedge clk) begin
    for (int source = 0; source < REPORT_SOURCES; source++) begin
      if (admit[source]) begin
        storage[write_pointer+POINTER_W'(corrected_rank[source])] <= corrected[source];
      end
    end
  end

  // Losses counted in the next clock
  assign lost_now = lost_pending != '0;

  assign report_valid = report_count != '0;
  assign report = storage[read_pointer];

endmodule
