// Cell fabric proof harness

module kgw_cell_fabric_formal
  import kgw_pkg::*;
#(
  parameter int unsigned SOURCES = 2,
  parameter int unsigned SINKS = 2,
  parameter int unsigned DEPTH = 2,
  parameter int unsigned MAX_FLITS = 3
) (
  input logic clk,
  input logic rst_n,
  input logic [SOURCES-1:0][NUM_VCS-1:0] offer_valid,
  input logic [SOURCES-1:0][NUM_VCS-1:0][ENDPOINT_W-1:0] offer_sink,
  input logic [SOURCES-1:0][NUM_VCS-1:0] offer_head,
  input logic [SOURCES-1:0][NUM_VCS-1:0] offer_tail,
  input logic [SOURCES-1:0][NUM_VCS-1:0] offer_marker,
  input logic [SINKS-1:0][NUM_VCS-1:0] consumer_ready
);

  localparam int unsigned SRC_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned SCHED = int'(VC_SCHEDULED);
  localparam int unsigned BEST = int'(VC_BEST_EFFORT);
  localparam int unsigned GRANT_BOUND = (SOURCES - 1) * MAX_FLITS;
  localparam int unsigned MARKER_BIT = CELL_W - 1;
  localparam int unsigned COPIES_W = 5;

  kgw_fabric_src_if sources [SOURCES] ();
  kgw_fabric_sink_if sinks [SINKS] ();

  kgw_cell_fabric #(
    .NUM_SRC(SOURCES),
    .NUM_DST(SINKS),
    .FIFO_DEPTH(DEPTH)
  ) u_fabric (
    .clk(clk),
    .rst_n(rst_n),
    .sources(sources),
    .sinks(sinks)
  );

  // Reset in the first clock only
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_clock);
  end

  // Drive the producers and consumers
  logic [NUM_VCS-1:0] source_ready [SOURCES];
  logic [NUM_VCS-1:0] accepted [SOURCES];
  logic [NUM_VCS-1:0] sink_valid [SINKS];
  logic [NUM_VCS-1:0] popped [SINKS];
  flit_t sink_flit [SINKS][NUM_VCS];

  for (genvar src = 0; src < SOURCES; src++) begin : g_source
    assign sources[src].valid = offer_valid[src];
    assign source_ready[src] = sources[src].ready;
    assign accepted[src] = offer_valid[src] & source_ready[src];
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      flit_t flit;
      always_comb begin
        flit = '0;
        flit.endpoint = offer_sink[src][vc];
        flit.head = offer_head[src][vc];
        flit.tail = offer_tail[src][vc];
        flit.handle[MARKER_BIT] = offer_marker[src][vc];
      end
      assign sources[src].flit[vc] = flit;
    end
  end

  for (genvar dst = 0; dst < SINKS; dst++) begin : g_sink
    assign sink_valid[dst] = sinks[dst].valid;
    assign sinks[dst].ready = consumer_ready[dst];
    assign popped[dst] = sink_valid[dst] & consumer_ready[dst];
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign sink_flit[dst][vc] = sinks[dst].flit[vc];
    end
  end

  // Keep the producers to the lane rules
  logic marker_sent;
  logic [SOURCES*NUM_VCS-1:0] marker_offers;

  for (genvar src = 0; src < SOURCES; src++) begin : g_producer
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic held;
      logic [ENDPOINT_W-1:0] held_sink;
      logic held_head;
      logic held_tail;
      logic held_marker;
      logic in_packet;
      logic [ENDPOINT_W-1:0] packet_sink;
      logic [7:0] packet_flits;

      assign marker_offers[src*NUM_VCS+vc] = offer_valid[src][vc] && offer_marker[src][vc];

      always_ff @(posedge clk) begin
        held <= rst_n && offer_valid[src][vc] && !source_ready[src][vc];
        held_sink <= offer_sink[src][vc];
        held_head <= offer_head[src][vc];
        held_tail <= offer_tail[src][vc];
        held_marker <= offer_marker[src][vc];
        if (!rst_n) begin
          in_packet <= 1'b0;
          packet_sink <= '0;
          packet_flits <= '0;
        end else if (accepted[src][vc]) begin
          in_packet <= !offer_tail[src][vc];
          packet_sink <= offer_sink[src][vc];
          packet_flits <= offer_tail[src][vc] ? '0 : packet_flits + 1'b1;
        end
      end

      always_comb begin
        if (!first_clock && held) begin
          assume (offer_valid[src][vc] && offer_sink[src][vc] == held_sink
                  && offer_head[src][vc] == held_head && offer_tail[src][vc] == held_tail
                  && offer_marker[src][vc] == held_marker);
        end
        if (offer_valid[src][vc]) begin
          assume (32'(offer_sink[src][vc]) < SINKS);
          if (in_packet) begin
            assume (!offer_head[src][vc] && offer_sink[src][vc] == packet_sink);
          end else begin
            assume (offer_head[src][vc]);
          end
          if (32'(packet_flits) == MAX_FLITS - 1) begin
            assume (offer_tail[src][vc]);
          end
        end
      end
    end
  end

  // Offer at most one marked flit
  always_comb begin
    assume ($countones(marker_offers) <= 1);
    if (marker_sent) begin
      assume (marker_offers == '0);
    end
  end

  // Track the marked flit from source to sink
  logic [SRC_W-1:0] marker_source;
  logic marker_vc;
  logic [ENDPOINT_W-1:0] marker_sink;
  logic marker_head;
  logic marker_tail;
  logic [1:0] marker_arrivals;
  logic [2:0] marked_pops;

  always_comb begin
    marked_pops = '0;
    for (int dst = 0; dst < SINKS; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        marked_pops += 3'(popped[dst][vc] && sink_flit[dst][vc].handle[MARKER_BIT]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_sent <= 1'b0;
      marker_source <= '0;
      marker_vc <= 1'b0;
      marker_sink <= '0;
      marker_head <= 1'b0;
      marker_tail <= 1'b0;
      marker_arrivals <= '0;
    end else begin
      for (int src = 0; src < SOURCES; src++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (accepted[src][vc] && offer_marker[src][vc]) begin
            marker_sent <= 1'b1;
            marker_source <= SRC_W'(src);
            marker_vc <= vc[0];
            marker_sink <= offer_sink[src][vc];
            marker_head <= offer_head[src][vc];
            marker_tail <= offer_tail[src][vc];
          end
        end
      end
      if (3'(marker_arrivals) + marked_pops > 3'd3) begin
        marker_arrivals <= 2'd3;
      end else begin
        marker_arrivals <= marker_arrivals + 2'(marked_pops);
      end
    end
  end

  // Count the places that hold the marked flit
  // Both lane and sink buffers are two entries deep in this harness.
  function automatic logic slot_live(input logic slot, input logic read_ptr,
                                     input logic [1:0] count);
    return count == 2'd2 || (count == 2'd1 && read_ptr == slot);
  endfunction

  function automatic logic marked(input flit_t flit);
    return flit.handle[MARKER_BIT];
  endfunction

  // Compare a marked flit with what its source sent
  function automatic logic agrees(input flit_t flit, input logic [ENDPOINT_W-1:0] endpoint);
    return flit.endpoint == endpoint && flit.head == marker_head && flit.tail == marker_tail;
  endfunction

  logic [1:0] lane_copies [SOURCES][NUM_VCS];
  logic [1:0] buffer_copies [SINKS][NUM_VCS];
  logic [SOURCES-1:0][NUM_VCS-1:0] lane_mismatch;
  logic [SINKS-1:0][NUM_VCS-1:0] buffer_mismatch;
  logic [SINKS-1:0] output_mismatch;
  logic [COPIES_W-1:0] copies;

  for (genvar src = 0; src < SOURCES; src++) begin : g_lane_copy
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      flit_t slot [2];
      logic [1:0] live;
      logic here;
      assign slot[0] = u_fabric.g_lane[src].g_vc[vc].u_lane.storage[0];
      assign slot[1] = u_fabric.g_lane[src].g_vc[vc].u_lane.storage[1];
      assign here = marker_source == SRC_W'(src) && marker_vc == vc[0];
      always_comb begin
        lane_mismatch[src][vc] = 1'b0;
        for (int index = 0; index < 2; index++) begin
          live[index] = slot_live(index[0], u_fabric.g_lane[src].g_vc[vc].u_lane.read_ptr,
                                  u_fabric.g_lane[src].g_vc[vc].u_lane.count)
                        && marked(slot[index]);
          if (live[index] && !(here && agrees(slot[index], marker_sink))) begin
            lane_mismatch[src][vc] = 1'b1;
          end
        end
        lane_copies[src][vc] = {1'b0, live[0]} + {1'b0, live[1]};
      end
    end
  end

  for (genvar dst = 0; dst < SINKS; dst++) begin : g_buffer_copy
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      flit_t slot [2];
      logic [1:0] live;
      logic here;
      assign slot[0] = u_fabric.g_sink[dst].g_vc[vc].u_buffer.storage[0];
      assign slot[1] = u_fabric.g_sink[dst].g_vc[vc].u_buffer.storage[1];
      assign here = marker_sink == ENDPOINT_W'(dst) && marker_vc == vc[0];
      always_comb begin
        buffer_mismatch[dst][vc] = 1'b0;
        for (int index = 0; index < 2; index++) begin
          live[index] = slot_live(index[0], u_fabric.g_sink[dst].g_vc[vc].u_buffer.read_ptr,
                                  u_fabric.g_sink[dst].g_vc[vc].u_buffer.count)
                        && marked(slot[index]);
          if (live[index] && !(here && agrees(slot[index], ENDPOINT_W'(marker_source)))) begin
            buffer_mismatch[dst][vc] = 1'b1;
          end
        end
        buffer_copies[dst][vc] = {1'b0, live[0]} + {1'b0, live[1]};
      end
    end
  end

  always_comb begin
    for (int dst = 0; dst < SINKS; dst++) begin
      output_mismatch[dst] = u_fabric.out_valid[dst] && marked(u_fabric.out_flit[dst])
                             && !(marker_sink == ENDPOINT_W'(dst)
                                  && u_fabric.out_best_effort[dst] == marker_vc
                                  && agrees(u_fabric.out_flit[dst],
                                             ENDPOINT_W'(marker_source)));
    end
  end

  always_comb begin
    copies = '0;
    for (int src = 0; src < SOURCES; src++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        copies += COPIES_W'(lane_copies[src][vc]);
      end
    end
    for (int dst = 0; dst < SINKS; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        copies += COPIES_W'(buffer_copies[dst][vc]);
      end
      copies += COPIES_W'(u_fabric.out_valid[dst] && marked(u_fabric.out_flit[dst]));
    end
  end

`ifdef PROVE_TRACKING
  // Check the buffer and credit state that the induction relies on
  for (genvar src = 0; src < SOURCES; src++) begin : g_lane_state
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      always_comb begin
        if (!first_clock) begin
          assert (u_fabric.g_lane[src].g_vc[vc].u_lane.count <= 2'd2);
          assert (u_fabric.g_lane[src].g_vc[vc].u_lane.write_ptr
                  == (u_fabric.g_lane[src].g_vc[vc].u_lane.read_ptr
                      ^ u_fabric.g_lane[src].g_vc[vc].u_lane.count[0]));
          assert (u_fabric.g_lane[src].g_vc[vc].u_lane.out_valid
                  == (u_fabric.g_lane[src].g_vc[vc].u_lane.count != '0));
          assert (!u_fabric.g_lane[src].g_vc[vc].u_lane.in_ready
                  || u_fabric.g_lane[src].g_vc[vc].u_lane.count != 2'd2);
        end
      end
    end
  end

  for (genvar dst = 0; dst < SINKS; dst++) begin : g_buffer_state
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      always_comb begin
        logic pending;
        pending = u_fabric.out_valid[dst] && (u_fabric.out_best_effort[dst] == (vc == BEST));
        if (!first_clock) begin
          assert (u_fabric.g_sink[dst].g_vc[vc].u_buffer.count <= 2'd2);
          assert (u_fabric.g_sink[dst].g_vc[vc].u_buffer.write_ptr
                  == (u_fabric.g_sink[dst].g_vc[vc].u_buffer.read_ptr
                      ^ u_fabric.g_sink[dst].g_vc[vc].u_buffer.count[0]));
          assert (u_fabric.g_sink[dst].g_vc[vc].u_buffer.out_valid
                  == (u_fabric.g_sink[dst].g_vc[vc].u_buffer.count != '0));
          assert (!pending || u_fabric.g_sink[dst].g_vc[vc].u_buffer.in_ready);
          assert (32'(u_fabric.credit[dst][vc]) + 32'(u_fabric.sink_count[dst][vc])
                  + 32'(pending) == DEPTH);
        end
      end
    end
  end

  // Check one copy in flight and one unchanged arrival
  always_comb begin
    if (!first_clock) begin
      assert (marker_arrivals <= 2'd1);
      assert (copies == COPIES_W'(marker_sent && marker_arrivals == '0));
      assert (marker_sent || marker_arrivals == '0);
      assert (lane_mismatch == '0);
      assert (buffer_mismatch == '0);
      assert (output_mismatch == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!first_clock) begin
      for (int dst = 0; dst < SINKS; dst++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (popped[dst][vc] && sink_flit[dst][vc].handle[MARKER_BIT]) begin
            assert (ENDPOINT_W'(dst) == marker_sink && vc[0] == marker_vc);
            assert (sink_flit[dst][vc].endpoint == ENDPOINT_W'(marker_source));
            assert (sink_flit[dst][vc].head == marker_head);
            assert (sink_flit[dst][vc].tail == marker_tail);
          end
        end
      end
    end
  end

`endif

`ifdef PROVE_OWNERSHIP
  // One packet per sink VC between head and tail
  for (genvar dst = 0; dst < SINKS; dst++) begin : g_sink_packet
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic in_packet;
      logic [ENDPOINT_W-1:0] packet_source;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          in_packet <= 1'b0;
          packet_source <= '0;
        end else if (popped[dst][vc]) begin
          in_packet <= !sink_flit[dst][vc].tail;
          packet_source <= sink_flit[dst][vc].endpoint;
        end
      end

      always_comb begin
        if (!first_clock && popped[dst][vc]) begin
          if (in_packet) begin
            assert (!sink_flit[dst][vc].head && sink_flit[dst][vc].endpoint == packet_source);
          end else begin
            assert (sink_flit[dst][vc].head);
          end
        end
      end
    end
  end

  // Ownership and credits at the switch
  always_comb begin
    if (!first_clock) begin
      for (int dst = 0; dst < SINKS; dst++) begin
        assert (!(u_fabric.transfer[dst][SCHED] && u_fabric.transfer[dst][BEST]));
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          logic pending;
          pending = u_fabric.out_valid[dst] && (u_fabric.out_best_effort[dst] == (vc == BEST));
          assert (32'(u_fabric.credit[dst][vc]) <= DEPTH);
          assert (32'(u_fabric.credit[dst][vc]) + 32'(u_fabric.sink_count[dst][vc])
                  + 32'(pending) == DEPTH);
          if (u_fabric.transfer[dst][vc] && u_fabric.owned[dst][vc]) begin
            assert (u_fabric.take[dst][vc] == SOURCES'(1) << u_fabric.owner[dst][vc]);
          end
          if (u_fabric.transfer[dst][vc] && !u_fabric.owned[dst][vc]) begin
            assert (u_fabric.switch_flit[dst].head);
          end
        end
      end
    end
  end

`endif

  // Grant bound for a head flit waiting at the head of its lane
  for (genvar src = 0; src < SOURCES; src++) begin : g_bound
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic waiting;
      logic taken;
      logic counted;
      logic void_wait;
      logic [7:0] wait_clocks;
      flit_t head_flit;

      assign head_flit = u_fabric.lane_flit[src][vc];

      always_comb begin
        taken = 1'b0;
        for (int dst = 0; dst < SINKS; dst++) begin
          taken |= u_fabric.take[dst][vc][src];
        end
        waiting = u_fabric.lane_valid[src][vc] && head_flit.head && !taken;
        counted = 1'b0;
        for (int dst = 0; dst < SINKS; dst++) begin
          if (waiting && head_flit.endpoint == ENDPOINT_W'(dst)) begin
            counted = u_fabric.credit[dst][vc] != '0
                      && (!u_fabric.owned[dst][vc] || u_fabric.owner_request[dst][vc] != '0)
                      && (vc == SCHED || u_fabric.candidate[dst][SCHED] == '0);
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || taken) begin
          wait_clocks <= '0;
          void_wait <= 1'b0;
        end else begin
          if (counted && wait_clocks != '1) begin
            wait_clocks <= wait_clocks + 1'b1;
          end
          if (waiting && vc == BEST && u_fabric.scheduled_may_go[src]) begin
            void_wait <= 1'b1;
          end
        end
      end

`ifdef PROVE_BOUND
      always_comb begin
        if (!first_clock && !void_wait) begin
          assert (32'(wait_clocks) <= GRANT_BOUND);
        end
      end
`endif
    end
  end

`ifdef REACH
  // Reach the interesting cases
  always_comb begin
    if (!first_clock) begin
      cover (marker_arrivals == 2'd1);
      cover (copies == 1 && u_fabric.credit[0][SCHED] == '0);
      cover (32'(g_bound[1].g_vc[0].wait_clocks) == GRANT_BOUND);
      cover (32'(g_bound[1].g_vc[1].wait_clocks) == GRANT_BOUND && !g_bound[1].g_vc[1].void_wait);
    end
  end
`endif

endmodule
