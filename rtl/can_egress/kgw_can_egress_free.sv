// CAN egress free-index finder

module kgw_can_egress_free #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned GROUP_SIZE = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       free_valid,
    output logic [$clog2(ENTRIES)-1:0] free_index,
    input  logic                       take,
    input  logic                       release_valid,
    input  logic [$clog2(ENTRIES)-1:0] release_index,
    output logic [  $clog2(ENTRIES):0] used_count
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned GROUPS = ENTRIES / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned OFFSET_W = $clog2(GROUP_SIZE);

  if (ENTRIES != (1 << INDEX_W) || GROUP_SIZE != (1 << OFFSET_W) || GROUPS < 2) begin : g_size_check
    $error("kgw_can_egress_free needs powers of two and at least two groups");
  end

  logic [ENTRIES-1:0] free_q;
  logic [ENTRIES-1:0] free_next;
  logic release_q;
  logic [INDEX_W-1:0] release_index_q;
  logic taken;

  logic [GROUPS-1:0] group_any_q;
  logic [OFFSET_W-1:0] group_first_q[GROUPS];
  logic offer_valid_q;
  logic [INDEX_W-1:0] offer_index_q;
  logic [COUNT_W-1:0] count_q;

  assign taken = take && offer_valid_q;

  // Hold a release for a clock
  // The index may come late in the client's clock, so it reaches the bitmap from a register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= release_valid;
    end
    release_index_q <= release_index;
  end

  // Apply the take and the held release
  always_comb begin
    free_next = free_q;
    if (taken) begin
      free_next[offer_index_q] = 1'b0;
    end
    if (release_q) begin
      free_next[release_index_q] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      free_q <= free_next;
    end
  end

  // Find the first free entry of each group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_any_q <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_any_q[group] <= |free_next[group*GROUP_SIZE+:GROUP_SIZE];
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_first_q[group] <= '0;
      for (int offset = GROUP_SIZE - 1; offset >= 0; offset--) begin
        if (free_next[group*GROUP_SIZE+offset]) begin
          group_first_q[group] <= OFFSET_W'(offset);
        end
      end
    end
  end

  // Pick the first group with a free entry
  // The group results do not yet show a take made in this clock, so a take leaves the offer
  // empty for one clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else begin
      offer_valid_q <= !taken && (|group_any_q);
    end
    offer_index_q <= '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any_q[group]) begin
        offer_index_q <= {GROUP_W'(group), group_first_q[group]};
      end
    end
  end

  // Count the entries in use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(taken) - COUNT_W'(release_valid);
    end
  end

  assign free_valid = offer_valid_q;
  assign free_index = offer_index_q;
  assign used_count = count_q;

endmodule
