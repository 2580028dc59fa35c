// CAN egress free-index finder checker

module kgw_can_egress_free_chk #(
    parameter int unsigned ENTRIES = 256
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       free_valid,
    input logic [$clog2(ENTRIES)-1:0] free_index,
    input logic                       take,
    input logic                       release_valid,
    input logic [$clog2(ENTRIES)-1:0] release_index,
    input logic [  $clog2(ENTRIES):0] used_count,
    input logic [        ENTRIES-1:0] free_map,
    input logic                       release_held,
    input logic [$clog2(ENTRIES)-1:0] release_held_index
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES) + 1;

  // Follow the entries in use as the client sees them
  logic [ENTRIES-1:0] used_q;
  logic [ENTRIES-1:0] held_map;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      if (take) begin
        used_q[free_index] <= 1'b1;
      end
      if (release_valid) begin
        used_q[release_index] <= 1'b0;
      end
    end
  end

  always_comb begin
    held_map = '0;
    if (release_held) begin
      held_map[release_held_index] = 1'b1;
    end
  end

  // Take only what is offered, release only what is in use
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> free_valid)
  else $error("take without an offered index");

  a_release_used :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> used_q[release_index])
  else $error("release of index %0d, which is free", release_index);

  // Offer only a free index
  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !used_q[free_index] && free_map[free_index])
  else $error("index %0d offered while in use", free_index);

  // Keep the count and the bitmap in step with the entries in use
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) used_count == COUNT_W'($countones(used_q)))
  else $error("used_count %0d, %0d entries in use", used_count, $countones(used_q));

  a_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n) free_map == ~(used_q | held_map))
  else $error("free bitmap differs from the entries in use");

  // Offer again two clocks after a take while an entry is free
  a_offer_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && used_count < COUNT_W'(ENTRIES - 1) |-> ##2 free_valid)
  else $error("no index offered two clocks after a take");

  // Offer a free entry after two clocks out of reset without a take
  // The sampled reset in the first clock keeps the edge that releases the reset out of the count,
  // as the finder's registers are still reset there while the disable has already ended.
  a_offer_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !take && used_count < COUNT_W'(ENTRIES) ##1 !take |-> ##1 free_valid)
  else $error("no index offered while an entry is free");

  // Offer nothing while every entry is in use
  a_full_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) used_count == COUNT_W'(ENTRIES) |-> !free_valid)
  else $error("index offered with every entry in use");

endmodule

bind kgw_can_egress_free kgw_can_egress_free_chk #(
    .ENTRIES(ENTRIES)
) u_free_chk (
    .clk(clk),
    .rst_n(rst_n),
    .free_valid(free_valid),
    .free_index(free_index),
    .take(take),
    .release_valid(release_valid),
    .release_index(release_index),
    .used_count(used_count),
    .free_map(free_q),
    .release_held(release_q),
    .release_held_index(release_index_q)
);
