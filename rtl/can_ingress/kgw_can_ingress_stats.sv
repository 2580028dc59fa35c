// CAN ingress statistics events

module kgw_can_ingress_stats
  import kgw_pkg::*;
  import kgw_can_ingress_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // Reports from the record writer
  input  logic                          report_push,
  output logic                          report_ready,
  input  report_t                       report,
  output logic [2:0]                    report_level,

  // Intake drops, counted until they can be sent
  input  logic [NUM_CAN-1:0][1:0]       malformed_count,
  input  logic [NUM_CAN-1:0]            overflow,

  kgw_stat_if.reporter                  stat
);

  // Requesters are the report queue, then malformed and overflow counts per channel
  localparam int unsigned NUM_SOURCES_LOCAL = 1 + 2 * NUM_CAN;
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES_LOCAL);

  logic report_valid;
  report_t report_head;
  logic report_pop;

  logic [NUM_CAN-1:0][PENDING_COUNT_W-1:0] malformed_pending;
  logic [NUM_CAN-1:0][PENDING_COUNT_W-1:0] overflow_pending;
  logic [NUM_CAN-1:0][1:0] malformed_count_q;
  logic [NUM_CAN-1:0] overflow_q;
  logic [NUM_CAN-1:0] malformed_served;
  logic [NUM_CAN-1:0] overflow_served;
  logic [NUM_CAN-1:0] malformed_served_q;
  logic [NUM_CAN-1:0] overflow_served_q;

  logic [NUM_SOURCES_LOCAL-1:0] request;
  logic [NUM_SOURCES_LOCAL-1:0] grant;
  logic [SOURCE_W-1:0] grant_index;
  logic load;
  logic pick;

  logic out_valid;
  stat_event_t out_event;
  logic second_valid;
  stat_event_t second_event;

  kgw_fifo #(
    .WIDTH($bits(report_t)),
    .DEPTH(REPORT_DEPTH)
  ) u_reports (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(report_push),
    .in_ready(report_ready),
    .in_data(report),
    .out_valid(report_valid),
    .out_ready(report_pop),
    .out_data(report_head),
    .count(report_level)
  );

  // Collect the requests, leaving out an event served in the last clock
  always_comb begin
    request[0] = report_valid;
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      request[1+channel] = malformed_pending[channel] != PENDING_COUNT_W'(malformed_served_q[channel]);
      request[1+NUM_CAN+channel] = overflow_pending[channel] != PENDING_COUNT_W'(overflow_served_q[channel]);
    end
  end

  // Load the output when it is empty or taken, a stream event right after its channel event
  assign load = !out_valid || stat.ready;
  assign pick = load && !second_valid && request != '0;

  kgw_rr_arb #(
    .N(NUM_SOURCES_LOCAL)
  ) u_pick (
    .clk(clk),
    .rst_n(rst_n),
    .req(request),
    .advance(pick),
    .grant(grant),
    .grant_index(grant_index)
  );

  assign report_pop = pick && grant[0];
  assign malformed_served = pick ? grant[NUM_CAN:1] : '0;
  assign overflow_served = pick ? grant[2*NUM_CAN:NUM_CAN+1] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      second_valid <= 1'b0;
    end else if (load) begin
      if (second_valid) begin
        out_valid <= 1'b1;
        second_valid <= 1'b0;
      end else if (pick) begin
        out_valid <= 1'b1;
        second_valid <= grant[0] && report_head.stream_valid;
      end else begin
        out_valid <= 1'b0;
      end
    end
  end

  // Build the event
  always_ff @(posedge clk) begin
    if (load) begin
      if (second_valid) begin
        out_event <= second_event;
      end else if (pick) begin
        if (grant[0]) begin
          out_event <= '{set: STAT_SET_CHANNEL, index: STREAM_W'(report_head.channel),
                         counter: report_head.counter};
          second_event <= '{set: STAT_SET_STREAM, index: report_head.stream,
                            counter: report_head.counter};
        end else if (grant_index <= SOURCE_W'(NUM_CAN)) begin
          out_event <= '{set: STAT_SET_CHANNEL, index: STREAM_W'(grant_index - 1'b1),
                         counter: STAT_COUNTER_W'(DROP_MALFORMED)};
        end else begin
          out_event <= '{set: STAT_SET_CHANNEL,
                         index: STREAM_W'(grant_index - SOURCE_W'(NUM_CAN + 1)),
                         counter: STAT_COUNTER_W'(DROP_CONGESTED)};
        end
      end
    end
  end

  assign stat.valid = out_valid;
  assign stat.event_data = out_event;

  // Intake drops waiting for the port
  // The drops are registered before the sums, because they are decoded from the handover
  // ports in the same clock. A served event is taken off the count one clock later, from a
  // register, so the arbiter does not drive the carry chains of the counts, and the requests
  // leave it out meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      malformed_count_q <= '0;
      overflow_q <= '0;
      malformed_served_q <= '0;
      overflow_served_q <= '0;
      malformed_pending <= '0;
      overflow_pending <= '0;
    end else begin
      malformed_count_q <= malformed_count;
      overflow_q <= overflow;
      malformed_served_q <= malformed_served;
      overflow_served_q <= overflow_served;
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        malformed_pending[channel] <= malformed_pending[channel] + PENDING_COUNT_W'(malformed_count_q[channel])
                                      - PENDING_COUNT_W'(malformed_served_q[channel]);
        overflow_pending[channel] <= overflow_pending[channel] + PENDING_COUNT_W'(overflow_q[channel])
                                     - PENDING_COUNT_W'(overflow_served_q[channel]);
      end
    end
  end

endmodule
