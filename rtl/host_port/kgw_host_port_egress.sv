// Host egress messages

module kgw_host_port_egress
  import kgw_pkg::*;
  import kgw_host_port_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                operational,
  input  logic [NUM_PORTS-1:0][LATENCY_W-1:0] ingress_latency,

  // Frames for the host
  kgw_fabric_sink_if.consumer                 fabric,
  output logic                                read_valid,
  input  logic                                read_ready,
  output cell_t                               read_handle,
  input  logic                                read_resp_valid,
  input  logic [CELL_BITS-1:0]                read_resp_data,
  output logic                                free_valid,
  input  logic                                free_ready,
  output cell_t                               free_handle,

  // Timestamp reports
  input  logic                                report_valid,
  output logic                                report_ready,
  input  report_t                             report,

  // Host stream
  output logic [31:0]                         host_out_tdata,
  output logic [3:0]                          host_out_tkeep,
  output logic                                host_out_tlast,
  output logic                                host_out_tvalid,
  input  logic                                host_out_tready,
  output logic                                busy
);

  // Queue outputs not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_data_in_ready;
  logic [1:0] unused_data_count;
  logic [1:0] unused_desc_count;
  logic [2:0] unused_release_count;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned HEADER_BEATS = 4;

  typedef struct packed {
    cell_t handle;
    logic  head;
    logic  tail;
  } cell_meta_t;

  typedef enum logic [1:0] {
    OUT_IDLE   = 2'd0,
    OUT_REPORT = 2'd1,
    OUT_FRAME  = 2'd2
  } out_state_e;

  // Cell reads
  logic request_valid;
  cell_meta_t request_meta;
  logic meta_in_ready;
  logic meta_valid;
  logic meta_pop;
  cell_meta_t meta_head;
  logic [$clog2(READ_DEPTH+1)-1:0] meta_count;
  logic data_valid;
  logic [CELL_BITS-1:0] data_head;

  // Head descriptors, corrected
  logic desc_in_ready;
  logic desc_valid;
  logic desc_pop;
  desc_host_egress_t desc_head;
  logic [1:0] prepared;
  logic [NANOS_W:0] rx_difference;
  logic [SECONDS_W-1:0] rx_seconds;
  ptp_time_t rx_time;

  // Message output
  out_state_e state;
  logic [2:0] header_beat;
  logic in_header;
  logic [2:0] word_index;
  logic [FRAME_LEN_W-1:0] bytes_left;
  logic beat;
  logic cell_done;
  logic release_in_ready;
  logic frame_ready;

  // Take one flit into the read request while fewer than three cells are held
  assign fabric.ready[VC_SCHEDULED] = 1'b0;
  assign fabric.ready[VC_BEST_EFFORT] = operational && !request_valid && meta_in_ready
                                        && (!fabric.flit[VC_BEST_EFFORT].head || desc_in_ready);

  // Hold one read request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (fabric.valid[VC_BEST_EFFORT] && fabric.ready[VC_BEST_EFFORT]) begin
      request_valid <= 1'b1;
    end else if (read_ready) begin
      request_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fabric.valid[VC_BEST_EFFORT] && fabric.ready[VC_BEST_EFFORT]) begin
      request_meta <= '{handle: fabric.flit[VC_BEST_EFFORT].handle,
                        head: fabric.flit[VC_BEST_EFFORT].head,
                        tail: fabric.flit[VC_BEST_EFFORT].tail};
    end
  end

  assign read_valid = request_valid;
  assign read_handle = request_meta.handle;

  kgw_fifo #(
    .WIDTH($bits(cell_meta_t)),
    .DEPTH(READ_DEPTH)
  ) u_meta (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(read_valid && read_ready),
    .in_ready(meta_in_ready),
    .in_data(request_meta),
    .out_valid(meta_valid),
    .out_ready(meta_pop),
    .out_data(meta_head),
    .count(meta_count)
  );

  // Every read issued has a place in the data queue
  kgw_fifo #(
    .WIDTH(CELL_BITS),
    .DEPTH(READ_DEPTH)
  ) u_data (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(read_resp_valid),
    .in_ready(unused_data_in_ready),
    .in_data(read_resp_data),
    .out_valid(data_valid),
    .out_ready(meta_pop),
    .out_data(data_head),
    .count(unused_data_count)
  );

  kgw_fifo #(
    .WIDTH($bits(desc_host_egress_t)),
    .DEPTH(2)
  ) u_desc (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(fabric.valid[VC_BEST_EFFORT] && fabric.ready[VC_BEST_EFFORT]
              && fabric.flit[VC_BEST_EFFORT].head),
    .in_ready(desc_in_ready),
    .in_data(desc_host_egress_t'(fabric.flit[VC_BEST_EFFORT].desc)),
    .out_valid(desc_valid),
    .out_ready(desc_pop),
    .out_data(desc_head),
    .count(unused_desc_count)
  );

  // Correct the ingress timestamp of the head descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prepared <= '0;
    end else if (desc_pop) begin
      prepared <= '0;
    end else if (desc_valid) begin
      prepared <= {prepared[0], 1'b1};
    end
  end

  // The subtract and the borrow take a clock each, within the two clocks that a new head waits
  always_ff @(posedge clk) begin
    rx_difference <= (NANOS_W + 1)'(desc_head.rx_nanos)
                     - (NANOS_W + 1)'(ingress_latency[desc_head.port]);
    rx_seconds <= desc_head.rx_seconds;
  end

  // Hold the result while the header goes out, so a latency write cannot split its words
  always_ff @(posedge clk) begin
    if (!(state == OUT_FRAME && in_header)) begin
      if (rx_difference[NANOS_W]) begin
        rx_time.nanos <= rx_difference[NANOS_W-1:0] + NANOS_W'(NANOS_PER_SECOND);
        rx_time.seconds <= rx_seconds - 1'b1;
      end else begin
        rx_time.nanos <= rx_difference[NANOS_W-1:0];
        rx_time.seconds <= rx_seconds;
      end
    end
  end

  // Choose the next message at a boundary, a report first
  assign frame_ready = meta_valid && data_valid && meta_head.head && desc_valid && prepared[1];
  assign in_header = header_beat != 3'(HEADER_BEATS);
  assign beat = host_out_tvalid && host_out_tready;
  assign cell_done = state == OUT_FRAME && !in_header && beat
                     && (word_index == 3'd7 || host_out_tlast);
  assign meta_pop = cell_done;
  assign desc_pop = state == OUT_FRAME && beat && header_beat == 3'd3;
  assign report_ready = state == OUT_REPORT && beat && host_out_tlast;
  assign busy = state != OUT_IDLE;

  // Step through the message
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= OUT_IDLE;
      header_beat <= '0;
      word_index <= '0;
      bytes_left <= '0;
    end else begin
      unique case (state)
        OUT_IDLE: begin
          header_beat <= '0;
          word_index <= '0;
          if (operational && report_valid) begin
            state <= OUT_REPORT;
          end else if (operational && frame_ready) begin
            state <= OUT_FRAME;
            bytes_left <= desc_head.length;
          end
        end
        OUT_REPORT: begin
          if (beat) begin
            header_beat <= header_beat + 1'b1;
            if (host_out_tlast) begin
              state <= OUT_IDLE;
            end
          end
        end
        default: begin
          if (beat) begin
            if (in_header) begin
              header_beat <= header_beat + 1'b1;
            end else begin
              word_index <= word_index + 1'b1;
              bytes_left <= bytes_left - FRAME_LEN_W'(4);
              if (host_out_tlast) begin
                state <= OUT_IDLE;
              end
            end
          end
        end
      endcase
    end
  end

  // Drive the beat of the message in progress
  always_comb begin
    host_out_tvalid = 1'b0;
    host_out_tdata = '0;
    host_out_tkeep = 4'hF;
    host_out_tlast = 1'b0;
    unique case (state)
      OUT_REPORT: begin
        host_out_tvalid = 1'b1;
        host_out_tlast = header_beat == 3'd3;
        unique case (header_beat[1:0])
          2'd0: host_out_tdata = {11'd0, report.status, report.tag, 2'd0, report.interface_preempt,
                                  report.port, MESSAGE_TIMESTAMP};
          2'd1: host_out_tdata = 32'(report.time_value.nanos);
          2'd2: host_out_tdata = report.time_value.seconds[31:0];
          default: host_out_tdata = 32'(report.time_value.seconds[SECONDS_W-1:32]);
        endcase
      end
      OUT_FRAME: begin
        if (in_header) begin
          host_out_tvalid = 1'b1;
          unique case (header_beat[1:0])
            2'd0: host_out_tdata = {4'd0, desc_head.length, 10'd0, desc_head.rx_context,
                                    desc_head.port, MESSAGE_RECEIVED};
            2'd1: host_out_tdata = 32'(rx_time.nanos);
            2'd2: host_out_tdata = rx_time.seconds[31:0];
            default: host_out_tdata = 32'(rx_time.seconds[SECONDS_W-1:32]);
          endcase
        end else begin
          host_out_tvalid = meta_valid && data_valid && release_in_ready;
          host_out_tdata = data_head[32*word_index+:32];
          host_out_tlast = bytes_left <= FRAME_LEN_W'(4);
          if (host_out_tlast) begin
            unique case (bytes_left[1:0])
              2'd1: host_out_tkeep = 4'h1;
              2'd2: host_out_tkeep = 4'h3;
              2'd3: host_out_tkeep = 4'h7;
              default: host_out_tkeep = 4'hF;
            endcase
          end
        end
      end
      default: begin
      end
    endcase
  end

  // Free each cell after its last word
  // The free leaves from a registered head, because the buffer manager arbitrates its clients in
  // the clock of the request and a head picked by the read pointer made a path into the others.
  kgw_fifo #(
    .WIDTH(CELL_W),
    .DEPTH(RELEASE_DEPTH),
    .REGISTERED_HEAD(1'b1)
  ) u_release (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(cell_done),
    .in_ready(release_in_ready),
    .in_data(meta_head.handle),
    .out_valid(free_valid),
    .out_ready(free_ready),
    .out_data(free_handle),
    .count(unused_release_count)
  );

  // Fields unused here, the tail read by the checker only
  logic unused_meta;
  assign unused_meta = ^{meta_count, meta_head.tail, desc_head.reserved};

endmodule
