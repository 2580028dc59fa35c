// Frame verdict and recovery request

module kgw_eth_ingress_verdict
  import kgw_pkg::*;
  import kgw_eth_ingress_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                unmatched_to_host,

  // Frame ends from the contexts
  input  logic [NUM_CONTEXTS-1:0]             frame_valid,
  output logic [NUM_CONTEXTS-1:0]             frame_ready,
  input  frame_end_t [NUM_CONTEXTS-1:0]       frame,

  // Meter
  output logic                                meter_valid,
  input  logic                                meter_ready,
  output logic                                meter_context,
  output logic [7:0]                          meter_index,
  output logic [FRAME_LEN_W-1:0]              meter_length,
  input  logic                                meter_result_valid,
  input  logic                                meter_result_context,
  input  color_e                              meter_result_color,

  // Sticky gate state
  input  logic                                sticky_write,
  input  stream_t                             sticky_stream,
  input  logic                                sticky_value,
  output logic [NUM_STREAMS-1:0]              sticky_closed,

  // Recovery, one port per context
  kgw_frer_rec_if.context_side                frer_express,
  kgw_frer_rec_if.context_side                frer_preempt,

  // Drain jobs and statistics events
  output logic                                job_valid,
  input  logic                                job_ready,
  input  logic [$clog2(HOST_LIST_CELLS+1)-1:0] host_cells_free,
  input  logic                                host_frame_free,
  output job_t                                job,
  output logic                                event_valid,
  input  logic                                event_ready,
  output stat_event_t                         event_data,
  output logic [NUM_CONTEXTS-1:0]             in_flight
);

  typedef enum logic [2:0] {
    STEP_IDLE      = 3'd0,
    STEP_METER     = 3'd1,
    STEP_METER_RUN = 3'd2,
    STEP_RECOVERY  = 3'd3,
    STEP_WAIT      = 3'd4,
    STEP_DONE      = 3'd5
  } step_e;

  typedef struct packed {
    frame_end_t   frame;
    drop_reason_e reason;
    logic         stream_known;
    logic         yellow;
    logic         host;
  } verdict_t;

  step_e [NUM_CONTEXTS-1:0] step;
  verdict_t [NUM_CONTEXTS-1:0] current;
  verdict_t [NUM_CONTEXTS-1:0] admitted;
  logic [NUM_CONTEXTS-1:0] admit;
  logic [NUM_CONTEXTS-1:0] sticky_set;
  logic [NUM_CONTEXTS-1:0] frer_valid;
  logic [NUM_CONTEXTS-1:0] frer_ready;
  logic [NUM_CONTEXTS-1:0] frer_resp_valid;
  frer_verdict_e [NUM_CONTEXTS-1:0] frer_verdict;
  logic meter_pick;
  logic meter_last;

  logic retiring;
  logic retire_context;
  logic retire_pick;
  logic retire_last;
  logic [1:0] retire_event;
  logic retire_job_done;
  logic retire_release;
  logic event_wanted;
  verdict_t retired;
  logic retired_host;
  logic host_room;
  logic retire_congested;
  drop_reason_e retired_reason;

  // Recovery ports by context
  assign frer_express.req_valid = frer_valid[CONTEXT_EXPRESS];
  assign frer_express.req_stream = current[CONTEXT_EXPRESS].frame.lookup.stream;
  assign frer_express.req_tagged = current[CONTEXT_EXPRESS].frame.header.rtag;
  assign frer_express.req_sequence = current[CONTEXT_EXPRESS].frame.header.sequence_number;
  assign frer_ready[CONTEXT_EXPRESS] = frer_express.req_ready;
  assign frer_resp_valid[CONTEXT_EXPRESS] = frer_express.resp_valid;
  assign frer_verdict[CONTEXT_EXPRESS] = frer_express.resp_verdict;
  assign frer_preempt.req_valid = frer_valid[CONTEXT_PREEMPT];
  assign frer_preempt.req_stream = current[CONTEXT_PREEMPT].frame.lookup.stream;
  assign frer_preempt.req_tagged = current[CONTEXT_PREEMPT].frame.header.rtag;
  assign frer_preempt.req_sequence = current[CONTEXT_PREEMPT].frame.header.sequence_number;
  assign frer_ready[CONTEXT_PREEMPT] = frer_preempt.req_ready;
  assign frer_resp_valid[CONTEXT_PREEMPT] = frer_preempt.resp_valid;
  assign frer_verdict[CONTEXT_PREEMPT] = frer_preempt.resp_verdict;

  // Checks up to the gate, in reason order
  for (genvar index = 0; index < NUM_CONTEXTS; index++) begin : g_check
    frame_end_t incoming;
    logic closed;
    logic to_host;

    assign incoming = frame[index];
    assign admit[index] = frame_valid[index] && step[index] == STEP_IDLE;
    assign frame_ready[index] = admit[index];
    assign to_host = incoming.header.ethertype == ETHERTYPE_PTP || (!incoming.lookup.hit && unmatched_to_host);

    always_comb begin
      unique case (incoming.lookup.filter.gate_mode)
        GATE_OPEN: closed = 1'b0;
        GATE_FOLLOW: closed = !incoming.gate_state[incoming.lookup.filter.gate_tc];
        default: closed = 1'b1;
      endcase
      closed = closed || sticky_closed[incoming.lookup.stream];
    end

    always_comb begin
      admitted[index] = '{frame: incoming, reason: DROP_NONE, stream_known: 1'b0, yellow: 1'b0, host: 1'b0};
      sticky_set[index] = 1'b0;
      if (incoming.overrun) begin
        admitted[index].reason = DROP_NO_BUFFER;
      end else if (incoming.mac_error) begin
        admitted[index].reason = DROP_MAC_ERROR;
      end else if (incoming.too_long || incoming.length < FRAME_LEN_W'(incoming.header.header_bytes)) begin
        admitted[index].reason = DROP_LENGTH;
      end else if (to_host) begin
        admitted[index].reason = incoming.no_buffer ? DROP_NO_BUFFER : DROP_NONE;
        admitted[index].host = 1'b1;
      end else if (!incoming.lookup.hit) begin
        admitted[index].reason = DROP_FILTERED;
      end else begin
        admitted[index].stream_known = 1'b1;
        if (!incoming.lookup.filter.enable) begin
          admitted[index].reason = DROP_FILTERED;
        end else if (incoming.length > FRAME_LEN_W'(incoming.lookup.filter.max_sdu)) begin
          admitted[index].reason = DROP_LENGTH;
        end else if (closed) begin
          admitted[index].reason = DROP_GATE_CLOSED;
          sticky_set[index] = incoming.lookup.filter.sticky_enable;
        end
      end
    end
  end

  // Set the sticky close of a stream
  // A table write in the same clock as a close wins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_closed <= '0;
    end else begin
      for (int index = 0; index < NUM_CONTEXTS; index++) begin
        if (admit[index] && sticky_set[index]) begin
          sticky_closed[admitted[index].frame.lookup.stream] <= 1'b1;
        end
      end
      if (sticky_write) begin
        sticky_closed[sticky_stream] <= sticky_value;
      end
    end
  end

  // Alternate the meter requests between the contexts
  assign meter_pick = (step[0] == STEP_METER && step[1] == STEP_METER) ? !meter_last : step[1] == STEP_METER;
  assign meter_valid = step[meter_pick] == STEP_METER;
  assign meter_context = meter_pick;
  assign meter_index = current[meter_pick].frame.lookup.filter.meter;
  assign meter_length = current[meter_pick].frame.length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meter_last <= 1'b0;
    end else if (meter_valid && meter_ready) begin
      meter_last <= meter_pick;
    end
  end

  // Per-context steps after the gate
  for (genvar index = 0; index < NUM_CONTEXTS; index++) begin : g_step
    logic meter_needed;
    logic recovery_needed;

    assign meter_needed = admitted[index].reason == DROP_NONE && admitted[index].stream_known
                          && admitted[index].frame.lookup.filter.meter_enable;
    assign frer_valid[index] = step[index] == STEP_RECOVERY && recovery_needed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        step[index] <= STEP_IDLE;
      end else begin
        unique case (step[index])
          STEP_IDLE: begin
            if (admit[index]) begin
              step[index] <= meter_needed ? STEP_METER : STEP_RECOVERY;
            end
          end
          STEP_METER: begin
            if (meter_valid && meter_ready && meter_pick == 1'(index)) begin
              step[index] <= STEP_METER_RUN;
            end
          end
          STEP_METER_RUN: begin
            if (meter_result_valid && meter_result_context == 1'(index)) begin
              step[index] <= STEP_RECOVERY;
            end
          end
          STEP_RECOVERY: begin
            if (!recovery_needed) begin
              step[index] <= STEP_DONE;
            end else if (frer_ready[index]) begin
              step[index] <= STEP_WAIT;
            end
          end
          STEP_WAIT: begin
            if (frer_resp_valid[index]) begin
              step[index] <= STEP_DONE;
            end
          end
          default: begin
            if (retire_release && retire_context == 1'(index)) begin
              step[index] <= STEP_IDLE;
            end
          end
        endcase
      end
    end

    // Only a frame that passed every other check asks for recovery
    always_comb begin
      recovery_needed = current[index].reason == DROP_NONE && current[index].stream_known
                        && !current[index].frame.no_buffer;
    end

    always_ff @(posedge clk) begin
      if (admit[index]) begin
        current[index] <= admitted[index];
      end else if (step[index] == STEP_METER_RUN && meter_result_valid && meter_result_context == 1'(index)) begin
        if (meter_result_color == COLOR_RED) begin
          current[index].reason <= DROP_METER_RED;
        end
        current[index].yellow <= meter_result_color == COLOR_YELLOW;
      end else if (step[index] == STEP_RECOVERY && current[index].reason == DROP_NONE && current[index].stream_known
                   && current[index].frame.no_buffer) begin
        current[index].reason <= DROP_NO_BUFFER;
      end else if (step[index] == STEP_WAIT && frer_resp_valid[index] && frer_verdict[index] != FRER_PASS) begin
        current[index].reason <= DROP_FRER_DISCARD;
      end
    end

    assign in_flight[index] = step[index] != STEP_IDLE;
  end

  // Retire one frame at a time, the job first and then its events
  assign retire_pick = (step[0] == STEP_DONE && step[1] == STEP_DONE) ? !retire_last : step[1] == STEP_DONE;

  // A passing frame that is no container goes to the host if its pending list has room
  assign retired_host = retired.reason == DROP_NONE && (retired.host || !retired.frame.lookup.filter.container);
  assign host_room = host_frame_free && $bits(host_cells_free)'(retired.frame.cells) <= host_cells_free;

  always_comb begin
    logic final_pass;
    desc_unpacker_t desc;
    desc_host_egress_t host_desc;
    final_pass = retired.reason == DROP_NONE && !retired_host;
    desc = '{
      reserved: '0,
      port: 1'(PORT),
      stream: retired.frame.lookup.stream,
      length: retired.frame.length,
      sequence_number: retired.frame.header.sequence_number,
      rx_time: retired.frame.rx_time
    };
    host_desc = '{
      reserved: '0,
      rx_context: retire_context,
      port: 1'(PORT),
      length: retired.frame.length,
      rx_seconds: retired.frame.rx_seconds,
      rx_nanos: retired.frame.rx_nanos
    };
    job = '{
      context_index: retire_context,
      slot: retired.frame.slot,
      cells: retired.frame.cells,
      send: final_pass || (retired_host && host_room),
      host: retired_host && host_room,
      desc: (retired_host && host_room) ? desc_t'(host_desc) : desc_t'(desc)
    };
    job_valid = retiring && !retire_job_done && retired.frame.has_slot;

    event_wanted = 1'b1;
    event_data = '{set: STAT_SET_PORT, index: STREAM_W'(PORT), counter: STAT_FRAMES_IN};
    unique case (retire_event)
      2'd0: begin
        event_wanted = 1'b1;
      end
      2'd1: begin
        event_wanted = retired_reason != DROP_NONE;
        event_data.counter = STAT_COUNTER_W'(retired_reason);
      end
      2'd2: begin
        event_wanted = retired_reason != DROP_NONE && retired.stream_known;
        event_data = '{set: STAT_SET_STREAM, index: retired.frame.lookup.stream,
                       counter: STAT_COUNTER_W'(retired_reason)};
      end
      default: begin
        event_wanted = retired.yellow && retired.stream_known;
        event_data = '{set: STAT_SET_STREAM, index: retired.frame.lookup.stream, counter: STAT_METER_YELLOW};
      end
    endcase
    event_valid = retiring && retire_job_done && event_wanted;
  end

  assign retire_release = retiring && !retire_job_done && (!job_valid || job_ready);

  // A host frame that found its pending list full counts as congested
  assign retired_reason = (retired_host && retire_congested) ? DROP_CONGESTED : retired.reason;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_congested <= 1'b0;
    end else if (!retiring) begin
      retire_congested <= 1'b0;
    end else if (retire_release) begin
      retire_congested <= retired_host && !(job_valid && host_room);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retiring <= 1'b0;
      retire_last <= 1'b0;
      retire_job_done <= 1'b0;
      retire_event <= '0;
      retire_context <= 1'b0;
    end else if (!retiring) begin
      if (step[retire_pick] == STEP_DONE) begin
        retiring <= 1'b1;
        retire_context <= retire_pick;
        retire_last <= retire_pick;
        retire_job_done <= 1'b0;
        retire_event <= '0;
      end
    end else if (retire_release) begin
      retire_job_done <= 1'b1;
    end else if (retire_job_done && (!event_wanted || event_ready)) begin
      retire_event <= retire_event + 1'b1;
      if (retire_event == 2'd3) begin
        retiring <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!retiring && step[retire_pick] == STEP_DONE) begin
      retired <= current[retire_pick];
    end
  end

endmodule
