// Egress traffic class queues

module kgw_egress_sched_queues
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input logic operational,
  input logic restart_pulse,

  input logic [NUM_VCS-1:0] in_valid,
  output logic [NUM_VCS-1:0] in_ready,
  input flit_t [NUM_VCS-1:0] in_flit,

  input logic [NUM_TC-1:0][FRAME_LEN_W-1:0] max_length,

  output logic link_write_valid,
  output cell_t link_write_handle,
  output cell_t link_write_next,
  input logic link_write_ready,

  output logic free_valid,
  output cell_t free_handle,
  input logic free_ready,

  output logic stat_valid,
  output stat_event_t stat_event,
  output logic stat_report,
  output logic [7:0] stat_tag,
  input logic stat_ready,

  input logic pop_valid,
  input logic [TC_W-1:0] pop_tc,
  output logic pop_ready,
  output logic pop_done,
  output logic [TC_W-1:0] pop_done_tc,
  output frame_desc_t pop_desc,
  output logic pop_stale,

  output logic [NUM_TC-1:0][SLOT_W:0] queue_count,
  output logic [NUM_TC-1:0] count_empty,
  output logic [SLOT_W:0] slots_in_use
);

  // Lane state, one frame per virtual channel (lane_active is read only by the checker)
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_VCS-1:0] lane_active;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_VCS-1:0] lane_drop;
  slot_t [NUM_VCS-1:0] lane_slot;
  logic [NUM_VCS-1:0][TC_W-1:0] lane_tc;
  cell_t [NUM_VCS-1:0] lane_previous;

  slot_t [NUM_TC-1:0] queue_head;
  slot_t [NUM_TC-1:0] queue_tail;

  logic [SLOT_W:0] fresh_next;
  logic [SLOT_W:0] best_effort_used;
  logic recycle_out_valid;
  logic unused_recycle_ready;
  logic unused_fields;
  desc_eth_egress_t [NUM_VCS-1:0] lane_desc;
  logic [SLOT_W:0] recycle_count;
  slot_t recycle_out;
  logic recycle_take;
  logic slot_available;
  slot_t slot_offered;

  logic [NUM_VCS-1:0] acceptable;
  logic [NUM_VCS-1:0] lane_oversize;
  logic [NUM_VCS-1:0] lane_enqueue;
  logic [NUM_VCS-1:0][TC_W-1:0] lane_flit_tc;
  logic [NUM_TC-1:0] enqueue_hit;
  logic [NUM_VCS-1:0] take;
  logic take_any;
  logic lane;
  flit_t flit;
  desc_eth_egress_t head_desc;
  logic head_oversize;
  logic [TC_W-1:0] flit_tc;
  logic enqueue;
  logic [TC_W-1:0] enqueue_tc;
  slot_t enqueue_slot;

  logic pop_accept;
  logic pop_in_flight;
  logic [TC_W-1:0] pop_in_flight_tc;
  slot_t pop_slot;
  logic [NUM_TC-1:0] tc_busy;
  logic [NUM_TC-1:0] queue_empty;

  frame_desc_t desc_write;
  frame_desc_t desc_read;
  slot_t next_read;
  slot_t next_head;
  logic link_write;
  slot_t link_write_slot;
  slot_t link_write_target;
  logic link_bypass;
  slot_t link_bypass_slot;

  logic allocate;
  logic [NUM_SLOTS-1:0] stale;
  logic [2:0] restart_count;
  logic check_valid;
  slot_t check_slot;
  logic [2:0] check_count;
  logic check_stale;

  // Hand out never-used slots first, then recycled ones
  assign slot_available = fresh_next != (SLOT_W+1)'(NUM_SLOTS) || recycle_out_valid;
  assign slot_offered = (fresh_next != (SLOT_W+1)'(NUM_SLOTS)) ? fresh_next[SLOT_W-1:0] : recycle_out;

  // Recycled slots
  kgw_fifo #(
    .WIDTH(SLOT_W),
    .DEPTH(NUM_SLOTS)
  ) u_recycled (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(pop_in_flight),
    .in_ready(unused_recycle_ready),
    .in_data(pop_slot),
    .out_valid(recycle_out_valid),
    .out_ready(recycle_take),
    .out_data(recycle_out),
    .count(recycle_count)
  );

  // Classes with a pop in progress take no enqueue
  always_comb begin
    tc_busy = '0;
    if (pop_accept) begin
      tc_busy[pop_tc] = 1'b1;
    end
    if (pop_in_flight) begin
      tc_busy[pop_in_flight_tc] = 1'b1;
    end
  end

  // Head descriptors as presented on both lanes
  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      lane_desc[vc] = desc_eth_egress_t'(in_flit[vc].desc);
    end
  end

  // Decide which lane may move a flit
  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      lane_oversize[vc] = lane_desc[vc].length > max_length[lane_desc[vc].tc];
      lane_flit_tc[vc] = in_flit[vc].head ? lane_desc[vc].tc : lane_tc[vc];
      lane_enqueue[vc] = in_flit[vc].tail && (in_flit[vc].head ? !lane_oversize[vc] : !lane_drop[vc]);
      acceptable[vc] = 1'b0;
      if (operational && in_valid[vc]) begin
        if (in_flit[vc].head) begin
          if (lane_oversize[vc]) begin
            acceptable[vc] = !free_valid && !stat_valid;
          end else begin
            acceptable[vc] = slot_available
              && (vc == int'(VC_SCHEDULED) || best_effort_used < (SLOT_W+1)'(BEST_EFFORT_SLOTS))
              && !(in_flit[vc].tail && tc_busy[lane_desc[vc].tc]);
          end
        end else if (lane_drop[vc]) begin
          acceptable[vc] = !free_valid;
        end else begin
          acceptable[vc] = !link_write_valid && !(in_flit[vc].tail && tc_busy[lane_tc[vc]]);
        end
      end
    end
  end

  // Scheduled lane first, one flit per clock
  assign take[VC_SCHEDULED] = acceptable[VC_SCHEDULED];
  assign take[VC_BEST_EFFORT] = acceptable[VC_BEST_EFFORT] && !acceptable[VC_SCHEDULED];
  assign in_ready = take;
  assign take_any = |take;
  assign lane = take[VC_BEST_EFFORT];
  assign flit = in_flit[lane];
  assign head_desc = desc_eth_egress_t'(flit.desc);
  assign head_oversize = lane_oversize[lane];
  assign flit_tc = lane_flit_tc[lane];
  assign recycle_take = take_any && flit.head && !head_oversize && fresh_next == (SLOT_W+1)'(NUM_SLOTS);

  // Decide the enqueue per lane, ahead of the lane choice
  assign enqueue = |(take & lane_enqueue);

  // Mark the class of each enqueue
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      enqueue_hit[tc] = 1'b0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        enqueue_hit[tc] |= take[vc] && lane_enqueue[vc] && lane_flit_tc[vc] == TC_W'(tc);
      end
    end
  end

  // Take a descriptor slot for every head that is not dropped at entry
  assign allocate = take_any && flit.head && !head_oversize;

  // Enqueue target
  assign enqueue_tc = flit_tc;
  assign enqueue_slot = flit.head ? slot_offered : lane_slot[lane];

  // Build the descriptor from the head flit
  always_comb begin
    desc_write.head = flit.handle;
    desc_write.length = head_desc.length;
    desc_write.container_time = head_desc.container_time;
    desc_write.from_host = head_desc.from_host;
    desc_write.timestamp_request = head_desc.timestamp_request;
    desc_write.timestamp_tag = head_desc.timestamp_tag;
    desc_write.stream = head_desc.stream;
    desc_write.best_effort = lane;
  end

  // Descriptor RAM
  kgw_ram_1r1w #(
    .DEPTH(NUM_SLOTS),
    .WIDTH($bits(frame_desc_t))
  ) u_descriptors (
    .clk(clk),
    .rd_en(pop_accept),
    .rd_addr(queue_head[pop_tc]),
    .rd_data(desc_read),
    .wr_en(allocate),
    .wr_addr(slot_offered),
    .wr_data(desc_write)
  );

  // Write each link into the next-frame RAM a clock late from a register, because the
  // enqueue depends on the lane choice and on the pop of the same clock, and the RAM's
  // write decode fans out to every word. A pop in the clock of that write takes the link
  // from the register instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_write <= 1'b0;
    end else begin
      link_write <= enqueue && !queue_empty[enqueue_tc];
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue) begin
      link_write_slot <= queue_tail[enqueue_tc];
      link_write_target <= enqueue_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_accept) begin
      link_bypass <= link_write && link_write_slot == queue_head[pop_tc];
      link_bypass_slot <= link_write_target;
    end
  end

  assign next_head = link_bypass ? link_bypass_slot : next_read;

  // Next-frame links
  kgw_ram_1r1w #(
    .DEPTH(NUM_SLOTS),
    .WIDTH(SLOT_W)
  ) u_next_frame (
    .clk(clk),
    .rd_en(pop_accept),
    .rd_addr(queue_head[pop_tc]),
    .rd_data(next_read),
    .wr_en(link_write),
    .wr_addr(link_write_slot),
    .wr_data(link_write_target)
  );

  // Lanes, slots and side requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_active <= '0;
      lane_drop <= '0;
      fresh_next <= '0;
      best_effort_used <= '0;
      link_write_valid <= 1'b0;
      free_valid <= 1'b0;
      stat_valid <= 1'b0;
    end else begin
      if (link_write_ready) begin
        link_write_valid <= 1'b0;
      end
      if (free_ready) begin
        free_valid <= 1'b0;
      end
      if (stat_ready) begin
        stat_valid <= 1'b0;
      end
      if (take_any) begin
        if (flit.head && head_oversize) begin
          free_valid <= 1'b1;
          free_handle <= flit.handle;
          stat_valid <= 1'b1;
          stat_event.set <= head_desc.from_host ? STAT_SET_PORT : STAT_SET_STREAM;
          stat_event.index <= head_desc.from_host ? STREAM_W'(PORT) : head_desc.stream;
          stat_event.counter <= STAT_COUNTER_W'(DROP_OVERSIZE);
          stat_report <= head_desc.timestamp_request;
          stat_tag <= head_desc.timestamp_tag;
          lane_drop[lane] <= !flit.tail;
          lane_active[lane] <= 1'b0;
        end else if (flit.head) begin
          lane_active[lane] <= !flit.tail;
          lane_drop[lane] <= 1'b0;
          lane_slot[lane] <= slot_offered;
          lane_tc[lane] <= head_desc.tc;
          lane_previous[lane] <= flit.handle;
          if (fresh_next != (SLOT_W+1)'(NUM_SLOTS)) begin
            fresh_next <= fresh_next + 1'b1;
          end
        end else if (lane_drop[lane]) begin
          free_valid <= 1'b1;
          free_handle <= flit.handle;
          lane_drop[lane] <= !flit.tail;
        end else begin
          link_write_valid <= 1'b1;
          link_write_handle <= lane_previous[lane];
          link_write_next <= flit.handle;
          lane_previous[lane] <= flit.handle;
          lane_active[lane] <= !flit.tail;
        end
      end
      best_effort_used <= best_effort_used
        + (SLOT_W+1)'(take_any && flit.head && !head_oversize && lane == VC_BEST_EFFORT)
        - (SLOT_W+1)'(pop_in_flight && desc_read.best_effort);
    end
  end

  // Take one pop at a time
  assign pop_ready = !pop_in_flight;
  assign pop_accept = pop_valid && pop_ready;

  // Queue counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
      queue_empty <= '1;
      pop_in_flight <= 1'b0;
      pop_done <= 1'b0;
    end else begin
      pop_in_flight <= pop_accept;
      pop_done <= pop_in_flight;
      for (int tc = 0; tc < NUM_TC; tc++) begin
        queue_count[tc] <= queue_count[tc]
          + (SLOT_W+1)'(enqueue_hit[tc])
          - (SLOT_W+1)'(pop_in_flight && pop_in_flight_tc == TC_W'(tc));

        // Keep an empty flag beside each count, so the enqueue needs no compare
        if (enqueue_hit[tc] && !(pop_in_flight && pop_in_flight_tc == TC_W'(tc))) begin
          queue_empty[tc] <= 1'b0;
        end else if (!enqueue_hit[tc] && pop_in_flight && pop_in_flight_tc == TC_W'(tc)) begin
          queue_empty[tc] <= queue_count[tc] == (SLOT_W+1)'(1);
        end
      end
    end
  end

  // Queue heads and tails
  always_ff @(posedge clk) begin
    if (pop_accept) begin
      pop_in_flight_tc <= pop_tc;
      pop_slot <= queue_head[pop_tc];
    end
    if (pop_in_flight) begin
      queue_head[pop_in_flight_tc] <= next_head;
      pop_done_tc <= pop_in_flight_tc;
      pop_desc <= desc_read;
      pop_stale <= stale[pop_slot] || restart_pulse;
    end
    if (enqueue) begin
      queue_tail[enqueue_tc] <= enqueue_slot;
      if (queue_empty[enqueue_tc]) begin
        queue_head[enqueue_tc] <= enqueue_slot;
      end
    end
  end

  // Count restarts modulo 8, as the packer does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_count <= '0;
    end else if (restart_pulse) begin
      restart_count <= restart_count + 1'b1;
    end
  end

  // Register each container head's restart count as it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= allocate && !head_desc.from_host;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      check_slot <= slot_offered;
      check_count <= head_desc.restart_count;
    end
  end

  // Compare the count in the clock after the head was taken, against the unit's count that now
  // includes a pulse of the clock of the head. The slot is popped in the clock after the tail at
  // the earliest and its mark read a clock after the pop, when this write is in.
  assign check_stale = check_valid && check_count != restart_count;

  // Mark every slot at a restart, and clear a slot when it is handed out again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (allocate && slot_offered == SLOT_W'(slot)) begin
          stale[slot] <= 1'b0;
        end else if (restart_pulse || (check_stale && check_slot == SLOT_W'(slot))) begin
          stale[slot] <= 1'b1;
        end
      end
    end
  end

  // Give the empty flags to the selection too
  assign count_empty = queue_empty;

  // Count the slots in use
  assign slots_in_use = fresh_next - recycle_count;

  // Descriptor fields this unit does not use
  assign unused_fields = ^{flit.endpoint, head_desc.reserved, head_desc.reserved_low, lane_desc[0].reserved,
                           lane_desc[0].reserved_low, lane_desc[0].from_host, lane_desc[0].timestamp_request,
                           lane_desc[0].timestamp_tag, lane_desc[0].stream, lane_desc[0].restart_count,
                           lane_desc[1].reserved, lane_desc[1].reserved_low, lane_desc[1].from_host,
                           lane_desc[1].timestamp_request, lane_desc[1].timestamp_tag, lane_desc[1].stream,
                           lane_desc[1].restart_count};

endmodule
