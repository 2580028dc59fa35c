// Host frame sender and release

module kgw_host_port_sender
  import kgw_pkg::*;
  import kgw_host_port_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,

  // Stored frames and their cells
  input  logic                     record_valid,
  output logic                     record_ready,
  input  frame_record_t            record,
  input  logic [NUM_PORTS-1:0]     handle_valid,
  output logic [NUM_PORTS-1:0]     handle_ready,
  input  cell_t [NUM_PORTS-1:0]    handle,

  // Packets, frees, drop counts and drop reports
  kgw_fabric_src_if.producer       fabric,
  output logic                     free_valid,
  input  logic                     free_ready,
  output cell_t                    free_handle,
  kgw_stat_if.reporter             stat,
  output logic                     drop_report_valid,
  output report_t                  drop_report
);

  // Queue outputs not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] unused_record_count;
  logic [NUM_PORTS-1:0][6:0] unused_handle_count;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned FREE_QUEUE_DEPTH = 2;

  typedef enum logic [2:0] {
    PHASE_CELLS_A  = 3'd0,
    PHASE_CELLS_B  = 3'd1,
    PHASE_COUNT_A  = 3'd2,
    PHASE_COUNT_B  = 3'd3,
    PHASE_REPORT_A = 3'd4,
    PHASE_REPORT_B = 3'd5,
    PHASE_DONE     = 3'd6
  } phase_e;

  logic head_valid;
  frame_record_t head;
  logic head_pop;
  phase_e phase;
  phase_e next_phase;
  logic [CELL_COUNT_FIELD_W-1:0] cell_index;
  logic send;
  logic dropped;
  logic cells_port;
  logic [CELL_COUNT_FIELD_W-1:0] cells_total;
  logic [NUM_PORTS-1:0] queue_valid;
  logic [NUM_PORTS-1:0] queue_pop;
  cell_t [NUM_PORTS-1:0] queue_head;
  logic cell_move;
  logic free_offer;
  logic free_taken;
  logic phase_done;
  logic [1:0] count_ports;
  desc_eth_egress_t desc;

  kgw_fifo #(
    .WIDTH($bits(frame_record_t)),
    .DEPTH(RECORD_DEPTH)
  ) u_records (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(record_valid),
    .in_ready(record_ready),
    .in_data(record),
    .out_valid(head_valid),
    .out_ready(head_pop),
    .out_data(head),
    .count(unused_record_count)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cells
    kgw_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(HANDLE_DEPTH)
    ) u_handles (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(handle_valid[port]),
      .in_ready(handle_ready[port]),
      .in_data(handle[port]),
      .out_valid(queue_valid[port]),
      .out_ready(queue_pop[port]),
      .out_data(queue_head[port]),
      .count(unused_handle_count[port])
    );
  end

  // A malformed header is counted once, on port A
  assign dropped = head.info.reason != DROP_NONE;
  assign send = !dropped;
  assign count_ports = head.info.header_bad ? 2'b01 : head.info.ports;

  // Cells of the phase's port
  assign cells_port = phase == PHASE_CELLS_B;
  assign cells_total = cells_port ? head.cells_b : head.cells_a;

  // Build the head descriptor
  always_comb begin
    desc = '0;
    desc.from_host = 1'b1;
    desc.timestamp_request = head.info.timestamp;
    desc.timestamp_tag = head.info.tag;
    desc.tc = head.info.tc;
    desc.length = head.info.length;
  end

  assign fabric.valid[VC_SCHEDULED] = 1'b0;
  assign fabric.flit[VC_SCHEDULED] = '0;
  assign fabric.valid[VC_BEST_EFFORT] = head_valid && send
                                        && (phase == PHASE_CELLS_A || phase == PHASE_CELLS_B)
                                        && cell_index != cells_total && queue_valid[cells_port];
  assign fabric.flit[VC_BEST_EFFORT] = '{
    endpoint: cells_port ? SINK_ETH_EGRESS_B : SINK_ETH_EGRESS_A,
    head: cell_index == '0,
    tail: cell_index + 1'b1 == cells_total,
    handle: queue_head[cells_port],
    desc: (cell_index == '0) ? desc_t'(desc) : '0
  };

  assign free_offer = head_valid && dropped && (phase == PHASE_CELLS_A || phase == PHASE_CELLS_B)
                      && cell_index != cells_total && queue_valid[cells_port];

  // Queue frees in flops before the buffer manager
  // The buffer manager arbitrates its clients in the clock of the request, so a free formed here
  // from the record and cell queues made a path through its arbiter into the other clients.
  kgw_fifo #(
    .WIDTH(CELL_W),
    .DEPTH(FREE_QUEUE_DEPTH),
    .REGISTERED_HEAD(1'b1)
  ) u_free_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(free_offer),
    .in_ready(free_taken),
    .in_data(queue_head[cells_port]),
    .out_valid(free_valid),
    .out_ready(free_ready),
    .out_data(free_handle),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cell_move = (fabric.valid[VC_BEST_EFFORT] && fabric.ready[VC_BEST_EFFORT])
                     || (free_offer && free_taken);

  always_comb begin
    queue_pop = '0;
    queue_pop[cells_port] = cell_move;
  end

  // Drop counts per port
  assign stat.valid = head_valid && dropped
                      && ((phase == PHASE_COUNT_A && count_ports[0])
                          || (phase == PHASE_COUNT_B && count_ports[1]));
  assign stat.event_data = '{set: STAT_SET_PORT, index: STREAM_W'(phase == PHASE_COUNT_B),
                             counter: STAT_COUNTER_W'(head.info.reason)};

  // Drop reports of tagged frames
  assign drop_report_valid = head_valid && dropped && head.info.timestamp && !head.info.header_bad
                             && ((phase == PHASE_REPORT_A && head.info.ports[0])
                                 || (phase == PHASE_REPORT_B && head.info.ports[1]));
  assign drop_report = '{port: phase == PHASE_REPORT_B, interface_preempt: 1'b0,
                         tag: head.info.tag, status: 5'(head.info.reason), time_value: '0};

  // Step through the phases of the head record
  always_comb begin
    unique case (phase)
      PHASE_CELLS_A, PHASE_CELLS_B: phase_done = cell_index == cells_total
                                                 || (cell_move && cell_index + 1'b1 == cells_total);
      PHASE_COUNT_A, PHASE_COUNT_B: phase_done = !stat.valid || stat.ready;
      default: phase_done = 1'b1;
    endcase
    next_phase = (phase == PHASE_DONE || !send) ? phase_e'(phase + 1'b1) : PHASE_DONE;
    if (send && phase == PHASE_CELLS_A) begin
      next_phase = PHASE_CELLS_B;
    end
  end

  assign head_pop = head_valid && phase_done
                    && (phase == PHASE_DONE || (send && phase == PHASE_CELLS_B));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_CELLS_A;
      cell_index <= '0;
    end else if (head_valid) begin
      if (head_pop) begin
        phase <= PHASE_CELLS_A;
        cell_index <= '0;
      end else if (phase_done) begin
        phase <= next_phase;
        cell_index <= '0;
      end else if (cell_move) begin
        cell_index <= cell_index + 1'b1;
      end
    end
  end

endmodule
