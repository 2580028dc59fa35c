// Free list proof harness

module kgw_buf_mgr_free_list_formal
  import kgw_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic offer_push,
  input cell_t offer_handle,
  input logic offer_pop
);

  localparam int unsigned COUNT_DELAY = 4;
  localparam int unsigned CACHE_DEPTH = 4;
  localparam int unsigned COPIES_W = 4;

  logic ready;
  logic push_room;
  cell_t head_handle;

  kgw_buf_mgr_free_list u_free_list (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .push_valid(offer_push),
    .push_handle(offer_handle),
    .push_room(push_room),
    .pop(offer_pop),
    .head_handle(head_handle)
  );

  // Reset in the first clock only
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_clock);
  end

  // Cells handed out, and frees not yet counted by the account pipeline
  logic [NUM_CELLS-1:0] outside;
  logic [COUNT_DELAY-1:0] recent_push;
  logic room_before;
  logic [CELL_COUNT_W-1:0] counted_free;
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outside <= '0;
      recent_push <= '0;
      room_before <= 1'b0;
      started <= 1'b0;
    end else begin
      if (offer_pop) begin
        outside[head_handle] <= 1'b1;
      end
      if (offer_push) begin
        outside[offer_handle] <= 1'b0;
      end
      recent_push <= {recent_push[COUNT_DELAY-2:0], offer_push};
      room_before <= push_room;
      if (ready) begin
        started <= 1'b1;
      end
    end
  end

  // Pop only what the account pipeline counts as free, and push only a cell handed out
  always_comb begin
    counted_free = CELL_COUNT_W'(NUM_CELLS - $countones(outside))
        - CELL_COUNT_W'($countones(recent_push));
    if (offer_pop) begin
      assume (!first_clock && (ready || started) && counted_free != '0);
    end
    if (offer_push) begin
      assume (!first_clock && room_before && outside[offer_handle]);
    end
  end

`ifdef PROVE_FREE_LIST
  // Count the places that hold each cell
  logic [NUM_CELLS-1:0][COPIES_W-1:0] copies;
  logic [CELL_COUNT_W:0] listed;
  logic [2:0] occupancy;

  always_comb begin
    cell_t offset;
    for (int handle = 0; handle < NUM_CELLS; handle++) begin
      copies[handle] = '0;
    end
    for (int slot = 0; slot < NUM_CELLS; slot++) begin
      offset = cell_t'(slot) - u_free_list.ring_head;
      if (CELL_COUNT_W'(offset) < u_free_list.ring_count) begin
        copies[u_free_list.u_ring.g_flops.mem[slot]] += 1'b1;
      end
    end
    for (int slot = 0; slot < CACHE_DEPTH; slot++) begin
      if (3'(slot) < 3'(u_free_list.cache_count)) begin
        copies[u_free_list.cache[2'(u_free_list.cache_read_ptr + 2'(slot))]] += 1'b1;
      end
      if (3'(slot) < 3'(u_free_list.u_spill.count)) begin
        copies[u_free_list.u_spill.storage[2'(u_free_list.u_spill.read_ptr + 2'(slot))]] += 1'b1;
      end
    end
    if (u_free_list.read_returning) begin
      copies[u_free_list.ram_rdata] += 1'b1;
    end
    listed = (CELL_COUNT_W+1)'(u_free_list.ring_count) + (CELL_COUNT_W+1)'(u_free_list.cache_count)
        + (CELL_COUNT_W+1)'(u_free_list.u_spill.count) + (CELL_COUNT_W+1)'(u_free_list.read_returning);
    occupancy = 3'(u_free_list.cache_count) + 3'(u_free_list.read_returning);
  end

  // Hand out only a cell that is in the list, and keep every cell in it once while it is not out
  always_comb begin
    if (!first_clock) begin
      if (offer_pop) begin
        assert (u_free_list.cache_count != '0);
        assert (!outside[head_handle]);
      end
      if (!u_free_list.filling) begin
        for (int handle = 0; handle < NUM_CELLS; handle++) begin
          assert (copies[handle] == COPIES_W'(!outside[handle]));
        end
      end
    end
  end

  // Check the pointer, count and refill state that the induction relies on
  always_comb begin
    if (!first_clock) begin
      assert (u_free_list.ring_count <= CELL_COUNT_W'(NUM_CELLS));
      assert (u_free_list.ring_tail == u_free_list.ring_head + cell_t'(u_free_list.ring_count));
      assert (occupancy <= 3'(CACHE_DEPTH));
      assert (u_free_list.cache_write_ptr
              == 2'(u_free_list.cache_read_ptr + 2'(u_free_list.cache_count)));
      assert (u_free_list.u_spill.count <= 3'd1);
      assert (u_free_list.u_spill.write_ptr
              == 2'(u_free_list.u_spill.read_ptr + 2'(u_free_list.u_spill.count)));
      assert (u_free_list.u_spill.out_valid == (u_free_list.u_spill.count != '0));
      assert (32'($countones(outside)) + 32'($countones(recent_push)) <= NUM_CELLS);
      if (u_free_list.filling) begin
        assert (u_free_list.ring_head == '0);
        assert (u_free_list.ring_count == u_free_list.fill_index);
        assert (u_free_list.cache_count == '0 && !u_free_list.read_returning);
        assert (u_free_list.u_spill.count == '0);
        assert (outside == '0 && recent_push == '0 && !started);
        for (int slot = 0; slot < NUM_CELLS; slot++) begin
          if (CELL_COUNT_W'(slot) < u_free_list.fill_index) begin
            assert (u_free_list.u_ring.g_flops.mem[slot] == cell_t'(slot));
          end
        end
      end else begin
        assert (listed + (CELL_COUNT_W+1)'($countones(outside)) == (CELL_COUNT_W+1)'(NUM_CELLS));
      end
      if (!started) begin
        assert (outside == '0 && recent_push == '0);
      end

      // Once started, a ring that holds cells keeps the cache nearly full
      if (started && u_free_list.ring_count != '0) begin
        assert (occupancy >= 3'd3);
      end
    end
  end
`endif

endmodule
