// Buffer manager account model

package buf_mgr_tb_pkg;

  import kgw_pkg::*;

  localparam int RESERVATION_LIMIT = NUM_CELLS - 256;

  class buf_mgr_model;

    int reservation[NUM_ACCOUNTS];
    int reserved_usage[NUM_ACCOUNTS];
    int shared_usage[NUM_ACCOUNTS];
    int free_cells;
    int alpha_shift;
    int refused;
    int granted_reserved;
    int granted_shared;

    function new();
      reset();
    endfunction

    function void reset();
      for (int account = 0; account < NUM_ACCOUNTS; account++) begin
        reservation[account] = 0;
        reserved_usage[account] = 0;
        shared_usage[account] = 0;
      end
      free_cells = NUM_CELLS;
      alpha_shift = 0;
      refused = 0;
      granted_reserved = 0;
      granted_shared = 0;
    endfunction

    function int unused_reservations();
      int total;
      total = 0;
      for (int account = 0; account < NUM_ACCOUNTS; account++) begin
        if (reservation[account] > reserved_usage[account]) begin
          total += reservation[account] - reserved_usage[account];
        end
      end
      return total;
    endfunction

    function int free_shared();
      return free_cells - unused_reservations();
    endfunction

    function int reservation_sum();
      int total;
      total = 0;
      for (int account = 0; account < NUM_ACCOUNTS; account++) begin
        total += reservation[account];
      end
      return total;
    endfunction

    // Threshold is free_shared times 2 ** alpha_shift, rounded down
    function int threshold();
      int pool;
      pool = free_shared();
      if (pool <= 0) begin
        return 0;
      end
      if (alpha_shift >= 0) begin
        return pool << alpha_shift;
      end
      return pool >> (-alpha_shift);
    endfunction

    // Grant from the reservation first, then from the shared pool
    function bit allocate(int account, output bit shared);
      shared = 1'b0;
      if (account >= NUM_ACCOUNTS || free_cells == 0) begin
        refused++;
        return 1'b0;
      end
      if (reserved_usage[account] < reservation[account]) begin
        reserved_usage[account]++;
        free_cells--;
        granted_reserved++;
        return 1'b1;
      end
      if (shared_usage[account] < threshold()) begin
        shared_usage[account]++;
        free_cells--;
        shared = 1'b1;
        granted_shared++;
        return 1'b1;
      end
      refused++;
      return 1'b0;
    endfunction

    function void release_cell(int account, bit shared);
      if (shared) begin
        shared_usage[account]--;
      end else begin
        reserved_usage[account]--;
      end
      free_cells++;
    endfunction

    // A change that takes the sum of reservations over the limit is refused
    function bit set_reservation(int account, int value);
      int total;
      total = reservation_sum() - reservation[account] + value;
      if (total > RESERVATION_LIMIT) begin
        return 1'b0;
      end
      reservation[account] = value;
      return 1'b1;
    endfunction

  endclass

endpackage
