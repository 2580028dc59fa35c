// Internal cell fabric

module kgw_cell_fabric
  import kgw_pkg::*;
#(
  parameter int unsigned NUM_SRC = NUM_SOURCES,
  parameter int unsigned NUM_DST = NUM_SINKS,
  parameter int unsigned FIFO_DEPTH = SINK_FIFO_DEPTH
) (
  input logic clk,
  input logic rst_n,
  kgw_fabric_src_if.fabric sources [NUM_SRC],
  kgw_fabric_sink_if.fabric sinks [NUM_DST]
);

  localparam int unsigned SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam int unsigned FLIT_W = $bits(flit_t);
  localparam int unsigned LANE_DEPTH = 2;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_DEPTH + 1);
  localparam int unsigned CREDIT_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SCHED = int'(VC_SCHEDULED);
  localparam int unsigned BEST = int'(VC_BEST_EFFORT);
  localparam logic [CREDIT_COUNT_W-1:0] ALL_CREDITS = CREDIT_COUNT_W'(FIFO_DEPTH);

  if (NUM_SRC > (1 << ENDPOINT_W) || NUM_DST > (1 << ENDPOINT_W)) begin : g_endpoint_check
    $error("kgw_cell_fabric: endpoint field too narrow for NUM_SRC or NUM_DST");
  end

  // Source and sink ports as arrays
  logic [NUM_VCS-1:0] src_valid [NUM_SRC];
  logic [NUM_VCS-1:0] src_ready [NUM_SRC];
  flit_t src_flit [NUM_SRC][NUM_VCS];
  logic [NUM_VCS-1:0] sink_valid [NUM_DST];
  logic [NUM_VCS-1:0] sink_ready [NUM_DST];
  logic [NUM_VCS-1:0] sink_pop [NUM_DST];
  flit_t sink_flit [NUM_DST][NUM_VCS];

  // Input lanes
  logic [NUM_VCS-1:0] lane_in_ready [NUM_SRC];
  logic [NUM_VCS-1:0] lane_push [NUM_SRC];
  logic [NUM_VCS-1:0] lane_valid [NUM_SRC];
  logic [NUM_VCS-1:0] lane_pop [NUM_SRC];
  flit_t lane_flit [NUM_SRC][NUM_VCS];

  // Allocation
  logic [NUM_VCS-1:0] owned [NUM_DST];
  logic [SRC_W-1:0] owner [NUM_DST][NUM_VCS];
  logic [CREDIT_COUNT_W-1:0] credit [NUM_DST][NUM_VCS];
  logic [NUM_VCS-1:0] has_credit [NUM_DST];
  logic [NUM_DST-1:0] lane_target [NUM_SRC][NUM_VCS];
  logic [NUM_SRC-1:0] scheduled_may_go;
  logic [NUM_SRC-1:0] head_request [NUM_DST][NUM_VCS];
  logic [NUM_SRC-1:0] owner_request [NUM_DST][NUM_VCS];
  logic [NUM_SRC-1:0] grant [NUM_DST][NUM_VCS];
  logic [SRC_W-1:0] grant_index [NUM_DST][NUM_VCS];
  logic [NUM_VCS-1:0] advance [NUM_DST];
  logic [NUM_SRC-1:0] candidate [NUM_DST][NUM_VCS];
  logic [NUM_SRC-1:0] take [NUM_DST][NUM_VCS];
  logic [NUM_VCS-1:0] transfer [NUM_DST];
  logic [NUM_SRC-1:0] scheduled_go;
  logic [NUM_SRC-1:0] best_effort_go;

  // Crossbar and output register
  flit_t source_flit [NUM_SRC];
  flit_t switch_flit [NUM_DST];
  logic [SRC_W-1:0] switch_source [NUM_DST];
  logic [NUM_DST-1:0] out_valid;
  logic [NUM_DST-1:0] out_best_effort;
  flit_t out_flit [NUM_DST];
  logic [NUM_VCS-1:0] sink_push [NUM_DST];

  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [LANE_COUNT_W-1:0] lane_count [NUM_SRC][NUM_VCS];
  logic [NUM_VCS-1:0] sink_in_ready [NUM_DST];
  logic [CREDIT_COUNT_W-1:0] sink_count [NUM_DST][NUM_VCS];
  // verilator lint_on UNUSEDSIGNAL

  // Unpack the interfaces
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_source_port
    assign src_valid[src] = sources[src].valid;
    assign sources[src].ready = src_ready[src];
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign src_flit[src][vc] = sources[src].flit[vc];
    end
  end

  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_sink_port
    assign sinks[dst].valid = sink_valid[dst];
    assign sink_ready[dst] = sinks[dst].ready;
    assign sink_pop[dst] = sink_valid[dst] & sink_ready[dst];
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign sinks[dst].flit[vc] = sink_flit[dst][vc];
    end
  end

  // Accept one flit per source per clock, scheduled lane first
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_lane
    assign src_ready[src][SCHED] = lane_in_ready[src][SCHED];
    assign src_ready[src][BEST] = lane_in_ready[src][BEST]
                                  && !(src_valid[src][SCHED] && lane_in_ready[src][SCHED]);
    assign lane_push[src] = src_valid[src] & src_ready[src];

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      kgw_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(LANE_DEPTH)
      ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(lane_push[src][vc]),
        .in_ready(lane_in_ready[src][vc]),
        .in_data(src_flit[src][vc]),
        .out_valid(lane_valid[src][vc]),
        .out_ready(lane_pop[src][vc]),
        .out_data(lane_flit[src][vc]),
        .count(lane_count[src][vc])
      );
    end

    assign lane_pop[src][SCHED] = scheduled_go[src];
    assign lane_pop[src][BEST] = best_effort_go[src];
  end

  // Decode credits and lane targets
  always_comb begin
    for (int dst = 0; dst < NUM_DST; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        has_credit[dst][vc] = credit[dst][vc] != '0;
      end
    end
    for (int src = 0; src < NUM_SRC; src++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int dst = 0; dst < NUM_DST; dst++) begin
          lane_target[src][vc][dst] = lane_valid[src][vc]
                                      && (lane_flit[src][vc].endpoint == ENDPOINT_W'(dst));
        end
      end
    end
  end

  // Find scheduled lanes that can go this clock
  // The best-effort lane of such a source stays out of arbitration, so a best-effort
  // grant is never lost to the source's own scheduled flit.
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      scheduled_may_go[src] = 1'b0;
      for (int dst = 0; dst < NUM_DST; dst++) begin
        if (lane_target[src][SCHED][dst] && has_credit[dst][SCHED]) begin
          if (owned[dst][SCHED]) begin
            scheduled_may_go[src] |= owner[dst][SCHED] == SRC_W'(src);
          end else begin
            scheduled_may_go[src] |= lane_flit[src][SCHED].head;
          end
        end
      end
    end
  end

  // Build requests per sink VC
  always_comb begin
    for (int dst = 0; dst < NUM_DST; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int src = 0; src < NUM_SRC; src++) begin
          logic eligible;
          eligible = lane_target[src][vc][dst] && (vc == SCHED || !scheduled_may_go[src]);
          head_request[dst][vc][src] = eligible && !owned[dst][vc] && lane_flit[src][vc].head;
          owner_request[dst][vc][src] = eligible && owned[dst][vc]
                                        && owner[dst][vc] == SRC_W'(src);
        end
      end
    end
  end

  // Arbitrate heads per sink VC
  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_arb
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      kgw_rr_arb #(
        .N(NUM_SRC)
      ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(head_request[dst][vc]),
        .advance(advance[dst][vc]),
        .grant(grant[dst][vc]),
        .grant_index(grant_index[dst][vc])
      );
    end
  end

  // Pick one flit per sink, scheduled first
  always_comb begin
    scheduled_go = '0;
    best_effort_go = '0;
    for (int dst = 0; dst < NUM_DST; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        candidate[dst][vc] = (owner_request[dst][vc] | grant[dst][vc])
                             & {NUM_SRC{has_credit[dst][vc]}};
      end
      take[dst][SCHED] = candidate[dst][SCHED];
      take[dst][BEST] = (candidate[dst][SCHED] == '0) ? candidate[dst][BEST] : '0;
      transfer[dst][SCHED] = take[dst][SCHED] != '0;
      transfer[dst][BEST] = take[dst][BEST] != '0;
      advance[dst][SCHED] = !owned[dst][SCHED] && has_credit[dst][SCHED];
      advance[dst][BEST] = !owned[dst][BEST] && has_credit[dst][BEST]
                           && candidate[dst][SCHED] == '0;
      scheduled_go |= take[dst][SCHED];
      best_effort_go |= take[dst][BEST];
    end
  end

  // Route the chosen flits
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      source_flit[src] = scheduled_go[src] ? lane_flit[src][SCHED] : lane_flit[src][BEST];
    end
    for (int dst = 0; dst < NUM_DST; dst++) begin
      logic [NUM_SRC-1:0] chosen;
      chosen = take[dst][SCHED] | take[dst][BEST];
      if (transfer[dst][SCHED]) begin
        switch_source[dst] = owned[dst][SCHED] ? owner[dst][SCHED] : grant_index[dst][SCHED];
      end else begin
        switch_source[dst] = owned[dst][BEST] ? owner[dst][BEST] : grant_index[dst][BEST];
      end
      switch_flit[dst] = '0;
      for (int src = 0; src < NUM_SRC; src++) begin
        if (chosen[src]) begin
          switch_flit[dst] = switch_flit[dst] | source_flit[src];
        end
      end
      switch_flit[dst].endpoint = ENDPOINT_W'(switch_source[dst]);
    end
  end

  // Register the switch output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      for (int dst = 0; dst < NUM_DST; dst++) begin
        out_valid[dst] <= transfer[dst] != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int dst = 0; dst < NUM_DST; dst++) begin
      if (transfer[dst] != '0) begin
        out_best_effort[dst] <= transfer[dst][BEST];
        out_flit[dst] <= switch_flit[dst];
      end
    end
  end

  // Track owners and credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int dst = 0; dst < NUM_DST; dst++) begin
        owned[dst] <= '0;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          owner[dst][vc] <= '0;
          credit[dst][vc] <= ALL_CREDITS;
        end
      end
    end else begin
      for (int dst = 0; dst < NUM_DST; dst++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (transfer[dst][vc]) begin
            if (switch_flit[dst].tail) begin
              owned[dst][vc] <= 1'b0;
            end else if (switch_flit[dst].head) begin
              owned[dst][vc] <= 1'b1;
              owner[dst][vc] <= switch_source[dst];
            end
          end
          credit[dst][vc] <= credit[dst][vc] - CREDIT_COUNT_W'(transfer[dst][vc])
                             + CREDIT_COUNT_W'(sink_pop[dst][vc]);
        end
      end
    end
  end

  // Sink VC buffers
  for (genvar dst = 0; dst < NUM_DST; dst++) begin : g_sink
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign sink_push[dst][vc] = out_valid[dst] && (out_best_effort[dst] == (vc == BEST));

      kgw_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(FIFO_DEPTH),
        .REGISTERED_HEAD(1'b1)
      ) u_buffer (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(sink_push[dst][vc]),
        .in_ready(sink_in_ready[dst][vc]),
        .in_data(out_flit[dst]),
        .out_valid(sink_valid[dst][vc]),
        .out_ready(sink_ready[dst][vc]),
        .out_data(sink_flit[dst][vc]),
        .count(sink_count[dst][vc])
      );
    end
  end

endmodule
