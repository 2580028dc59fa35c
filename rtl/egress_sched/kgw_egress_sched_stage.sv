// Egress head frame staging

module kgw_egress_sched_stage
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic [NUM_TC-1:0][SLOT_W:0] queue_count,
  output logic pop_valid,
  output logic [TC_W-1:0] pop_tc,
  input logic pop_ready,
  input logic pop_done,
  input logic [TC_W-1:0] pop_done_tc,
  input frame_desc_t pop_desc,
  input logic pop_stale,
  input logic restart_pulse,

  output logic read_valid,
  output cell_t read_handle,
  output logic [TC_W-1:0] read_tc,
  input logic read_grant,
  input logic cell_valid,
  input logic [TC_W-1:0] cell_tc,
  input logic [CELL_BITS-1:0] cell_data,

  output logic link_valid,
  output cell_t link_handle,
  input logic link_grant,
  input logic link_resp_valid,
  input cell_t link_resp_next,

  input logic [7:0] byte_time,
  input logic [NUM_TC-1:0] consume,

  output logic [NUM_TC-1:0] fresh,
  output logic [NUM_TC-1:0] occupied,
  output frame_desc_t [NUM_TC-1:0] staged_desc,
  output logic [NUM_TC-1:0] staged_stale,
  output logic [NUM_TC-1:0][CELL_BITS-1:0] staged_cell,
  output cell_t [NUM_TC-1:0] staged_next,
  output logic [NUM_TC-1:0][7:0] staged_cells,
  output logic [NUM_TC-1:0][31:0] wire_time
);

  // Age after which the pipelined guard-band and deficit checks reflect the staged frame
  localparam logic [1:0] FRESH_AGE = 2'd3;

  logic [NUM_TC-1:0] holds_desc;
  logic [NUM_TC-1:0] pop_pending;
  logic [NUM_TC-1:0] cell_loaded;
  logic [NUM_TC-1:0] cell_requested;
  logic [NUM_TC-1:0] next_loaded;
  logic [NUM_TC-1:0] link_requested;
  logic [NUM_TC-1:0][1:0] age;
  logic [NUM_TC-1:0] needs_next;
  logic [NUM_TC-1:0] staged;
  logic [12:0] wire_bytes[NUM_TC];

  logic [NUM_TC-1:0] pop_want;
  logic [NUM_TC-1:0] unused_pop_grant;
  logic [TC_W-1:0] pop_index;
  logic [NUM_TC-1:0] read_want;
  logic [NUM_TC-1:0] unused_read_grant;
  logic [TC_W-1:0] read_index;
  logic [NUM_TC-1:0] link_want;
  logic [NUM_TC-1:0] unused_link_grant;
  logic [TC_W-1:0] link_index;
  logic link_pending;
  logic [TC_W-1:0] link_pending_tc;

  // Decide what each class still needs
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      needs_next[tc] = staged_cells[tc] > 8'd1;
      pop_want[tc] = !holds_desc[tc] && !pop_pending[tc] && queue_count[tc] != '0;
      read_want[tc] = holds_desc[tc] && !cell_loaded[tc] && !cell_requested[tc];
      link_want[tc] = holds_desc[tc] && needs_next[tc] && !next_loaded[tc] && !link_requested[tc];
      staged[tc] = holds_desc[tc] && cell_loaded[tc] && (next_loaded[tc] || !needs_next[tc]);
      wire_bytes[tc] = {1'b0, staged_desc[tc].length} + 13'(WIRE_OVERHEAD_BYTES);
      occupied[tc] = holds_desc[tc] || pop_pending[tc];
    end
  end

  // Pop one class at a time
  kgw_rr_arb #(
    .N(NUM_TC)
  ) u_pop_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(pop_want),
    .advance(pop_valid && pop_ready),
    .grant(unused_pop_grant),
    .grant_index(pop_index)
  );

  assign pop_valid = |pop_want;
  assign pop_tc = pop_index;

  // First cell reads
  kgw_rr_arb #(
    .N(NUM_TC)
  ) u_read_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(read_want),
    .advance(read_grant),
    .grant(unused_read_grant),
    .grant_index(read_index)
  );

  assign read_valid = |read_want;
  assign read_handle = staged_desc[read_index].head;
  assign read_tc = read_index;

  // Second cell handles from the link RAM
  kgw_rr_arb #(
    .N(NUM_TC)
  ) u_link_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(link_want),
    .advance(link_grant),
    .grant(unused_link_grant),
    .grant_index(link_index)
  );

  assign link_valid = |link_want;
  assign link_handle = staged_desc[link_index].head;

  // Track each class from its pop to its consume
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holds_desc <= '0;
      pop_pending <= '0;
      cell_loaded <= '0;
      cell_requested <= '0;
      next_loaded <= '0;
      link_requested <= '0;
      link_pending <= 1'b0;
      age <= '0;
      fresh <= '0;
    end else begin
      link_pending <= link_valid && link_grant;
      if (link_valid && link_grant) begin
        link_pending_tc <= link_index;
      end
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (staged[tc] && age[tc] != FRESH_AGE) begin
          age[tc] <= age[tc] + 1'b1;
        end

        // Register fresh a clock ahead, because selection uses it for every class. A staged
        // frame stays staged until it is consumed.
        fresh[tc] <= staged[tc] && age[tc] >= FRESH_AGE - 1'b1 && !consume[tc];
        if (pop_valid && pop_ready && pop_index == TC_W'(tc)) begin
          pop_pending[tc] <= 1'b1;
        end
        if (pop_done && pop_done_tc == TC_W'(tc)) begin
          pop_pending[tc] <= 1'b0;
          holds_desc[tc] <= 1'b1;
        end
        if (read_valid && read_grant && read_index == TC_W'(tc)) begin
          cell_requested[tc] <= 1'b1;
        end
        if (cell_valid && cell_tc == TC_W'(tc)) begin
          cell_loaded[tc] <= 1'b1;
        end
        if (link_valid && link_grant && link_index == TC_W'(tc)) begin
          link_requested[tc] <= 1'b1;
        end
        if (link_pending && link_pending_tc == TC_W'(tc) && link_resp_valid) begin
          next_loaded[tc] <= 1'b1;
        end
        if (consume[tc]) begin
          holds_desc[tc] <= 1'b0;
          cell_loaded[tc] <= 1'b0;
          cell_requested[tc] <= 1'b0;
          next_loaded[tc] <= 1'b0;
          link_requested[tc] <= 1'b0;
          age[tc] <= '0;
        end
      end
    end
  end

  // Carry each head's restart mark, and mark every head at a restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_stale <= '0;
    end else begin
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (pop_done && pop_done_tc == TC_W'(tc)) begin
          staged_stale[tc] <= pop_stale || restart_pulse;
        end else if (restart_pulse) begin
          staged_stale[tc] <= 1'b1;
        end
      end
    end
  end

  // Staged contents
  always_ff @(posedge clk) begin
    if (pop_done) begin
      staged_desc[pop_done_tc] <= pop_desc;
      staged_cells[pop_done_tc] <= frame_cells(pop_desc.length);
    end
    if (cell_valid) begin
      staged_cell[cell_tc] <= cell_data;
    end
    if (link_pending && link_resp_valid) begin
      staged_next[link_pending_tc] <= link_resp_next;
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      wire_time[tc] <= 32'(wire_bytes[tc]) * 32'(byte_time);
    end
  end

endmodule
