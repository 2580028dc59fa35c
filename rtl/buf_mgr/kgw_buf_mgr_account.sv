// Buffer account pipeline

module kgw_buf_mgr_account
  import kgw_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 10,
    parameter int unsigned CLIENT_W = 4,
    parameter int unsigned ALPHA_W = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           ready,
    input  logic                           alloc_valid,
    input  logic        [    CLIENT_W-1:0] alloc_client,
    input  account_t                       alloc_account,
    input  logic                           free_valid,
    input  cell_t                          free_handle,
    input  logic                           table_valid,
    input  logic                           table_write,
    input  account_t                       table_index,
    input  logic        [CELL_COUNT_W-1:0] table_reservation,
    input  logic signed [     ALPHA_W-1:0] alpha_shift,
    output logic                           busy,
    output logic                           push_valid,
    output cell_t                          push_handle,
    output logic                           pop,
    input  cell_t                          head_handle,
    output logic        [ NUM_CLIENTS-1:0] resp_valid,
    output logic                           resp_ok,
    output cell_t                          resp_handle,
    output logic                           table_resp_valid,
    output logic                           table_resp_error,
    output logic        [TABLE_DATA_W-1:0] table_resp_data,
    output logic        [CELL_COUNT_W-1:0] free_cells,
    output logic signed [  CELL_COUNT_W:0] free_shared,
    output logic        [CELL_COUNT_W-1:0] reserved_sum,
    output logic        [            31:0] refused_count
);

  localparam int unsigned COUNT_W = CELL_COUNT_W;
  localparam int unsigned SUM_W = COUNT_W + 2;
  localparam int unsigned SHIFT_MAX = (1 << (ALPHA_W - 1)) - 1;
  localparam int unsigned WIDE_W = COUNT_W + SHIFT_MAX;
  localparam int unsigned RESERVE_HEADROOM = 256;
  localparam logic [SUM_W-1:0] RESERVATION_LIMIT = SUM_W'(NUM_CELLS - RESERVE_HEADROOM);
  localparam logic [ACCOUNT_W-1:0] LAST_ACCOUNT = ACCOUNT_W'(NUM_ACCOUNTS - 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [COUNT_W:0] pool_t;

  typedef enum logic [1:0] {
    OP_ALLOC = 2'd0,
    OP_READ  = 2'd1,
    OP_WRITE = 2'd2
  } op_e;

  typedef struct packed {
    count_t reservation;
    count_t reserved_allocs;
    count_t shared_allocs;
  } alloc_word_t;

  typedef struct packed {
    count_t reserved_frees;
    count_t shared_frees;
  } free_count_t;

  typedef struct packed {
    free_count_t counts;
    count_t      excess;
  } free_word_t;

  typedef struct packed {
    cell_class_e cell_class;
    account_t    account;
  } cell_state_t;

  // Allocation-position operation carried down the pipeline
  typedef struct packed {
    op_e                 op;
    logic                in_range;
    logic [CLIENT_W-1:0] client;
    account_t            account;
    count_t              reservation;
  } slot_a_t;

  // Threshold of the shared pool, alpha = 2 ** shift, saturated to the counter width
  function automatic count_t pool_threshold(input pool_t pool,
                                            input logic signed [ALPHA_W-1:0] shift);
    logic [WIDE_W-1:0] wide;
    logic [ ALPHA_W:0] right;
    if (pool[COUNT_W] || (pool == '0)) begin
      return '0;
    end
    if (!shift[ALPHA_W-1]) begin
      wide = WIDE_W'(pool[COUNT_W-1:0]) << shift[ALPHA_W-2:0];
    end else begin
      right = -{shift[ALPHA_W-1], shift};
      wide  = WIDE_W'(pool[COUNT_W-1:0]) >> right;
    end
    return (|wide[WIDE_W-1:COUNT_W]) ? '1 : wide[COUNT_W-1:0];
  endfunction

  // Clear sweep
  logic clearing;
  account_t clear_index;

  // Stage registers
  logic s1_a_valid;
  slot_a_t s1_a;
  logic s1_f_valid;
  cell_t s1_f_handle;
  logic s2_a_valid;
  slot_a_t s2_a;
  logic s2_f_valid;
  logic s3_a_valid;
  slot_a_t s3_a;
  logic s3_f_valid;
  account_t s3_f_account;
  cell_class_e s3_f_class;
  logic s4_a_valid;
  slot_a_t s4_a;
  logic s4_f_valid;
  account_t s4_f_account;
  cell_class_e s4_f_class;
  logic s4_fwd_aa;
  logic s4_fwd_af;
  logic s4_fwd_ff;
  logic s5_a_valid;
  slot_a_t s5_a;
  logic s5_f_valid;
  account_t s5_f_account;
  cell_class_e s5_f_class;
  logic s5_match_aa;
  logic s5_match_af;
  logic s5_match_ff;
  alloc_word_t s5_alloc_word;
  free_count_t s5_free_counts;
  free_word_t s5_free_word;
  count_t s5_rused[3];
  count_t s5_sused[3];
  logic [2:0] s5_below_reservation;
  count_t s5_unused_old;
  count_t s5_unused_new;
  count_t s5_excess_new;
  count_t s5_sum_new;
  logic s5_sum_fits;

  // Retired slot, kept for forwarding
  alloc_word_t s6_a_new;
  logic s6_grant_reserved;
  logic s6_grant_shared;
  logic s6_refused;
  cell_class_e s6_f_class;
  free_word_t s6_f_new;

  // RAM ports
  logic alloc_wr_en;
  account_t alloc_wr_addr;
  alloc_word_t alloc_wr_data;
  alloc_word_t alloc_rd_data;
  logic free_a_wr_en;
  account_t free_a_wr_addr;
  free_count_t free_a_wr_data;
  free_count_t free_a_rd_data;
  logic free_f_wr_en;
  account_t free_f_wr_addr;
  free_word_t free_f_wr_data;
  free_word_t free_f_rd_data;
  logic state_wr_en;
  cell_state_t state_wr_data;
  cell_state_t state_rd_data;

  // Stage 4 values
  alloc_word_t s4_alloc_word;
  free_count_t s4_free_counts;
  free_word_t s4_free_word;
  count_t s4_rused;
  count_t s4_sused;
  pool_t s4_headroom;
  pool_t s4_headroom_new;
  logic [SUM_W-1:0] s4_sum_new;

  // Stage 5 values
  logic reserved_up;
  logic reserved_down;
  logic shared_up;
  logic shared_down;
  logic below_reservation;
  logic reserved_inc;
  logic reserved_dec;
  logic shared_inc;
  logic shared_dec;
  count_t rused_now;
  count_t sused_now;
  logic [2:0] below_kept;
  logic [2:0] below_taken;
  logic [2:0] below_threshold_all;
  logic below_threshold;
  logic is_alloc;
  logic can_grant;
  logic grant_reserved;
  logic grant_shared;
  logic granted;
  logic refused;
  logic write_request;
  logic write_ok;
  alloc_word_t alloc_latest;
  alloc_word_t alloc_new;
  free_word_t free_latest;
  free_word_t free_new;
  logic free_reserved;
  logic pool_gain;
  pool_t pool_delta;
  pool_t pool_kept;
  pool_t pool_taken;
  pool_t free_shared_next;
  count_t threshold_kept;
  count_t threshold_taken;
  count_t free_cells_kept;
  count_t free_cells_taken;
  count_t reserved_allocs_up;
  count_t shared_allocs_up;

  // Account and cell state RAMs
  kgw_ram_1r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH($bits(alloc_word_t))
  ) u_alloc_ram (
      .clk(clk),
      .rd_en(s3_a_valid && s3_a.in_range),
      .rd_addr(s3_a.account),
      .rd_data(alloc_rd_data),
      .wr_en(alloc_wr_en),
      .wr_addr(alloc_wr_addr),
      .wr_data(alloc_wr_data)
  );

  kgw_ram_1r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH($bits(free_count_t))
  ) u_free_a_ram (
      .clk(clk),
      .rd_en(s3_a_valid && s3_a.in_range),
      .rd_addr(s3_a.account),
      .rd_data(free_a_rd_data),
      .wr_en(free_a_wr_en),
      .wr_addr(free_a_wr_addr),
      .wr_data(free_a_wr_data)
  );

  kgw_ram_1r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH($bits(free_word_t))
  ) u_free_f_ram (
      .clk(clk),
      .rd_en(s3_f_valid),
      .rd_addr(s3_f_account),
      .rd_data(free_f_rd_data),
      .wr_en(free_f_wr_en),
      .wr_addr(free_f_wr_addr),
      .wr_data(free_f_wr_data)
  );

  kgw_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(cell_state_t))
  ) u_state_ram (
      .clk(clk),
      .rd_en(s1_f_valid),
      .rd_addr(s1_f_handle),
      .rd_data(state_rd_data),
      .wr_en(state_wr_en),
      .wr_addr(head_handle),
      .wr_data(state_wr_data)
  );

  // Clear every account after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      clearing <= clear_index != LAST_ACCOUNT;
    end
  end

  assign ready = !clearing;

  // Stages 1 to 4: look up the freed cell, then read the accounts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_a_valid <= 1'b0;
      s1_f_valid <= 1'b0;
      s2_a_valid <= 1'b0;
      s2_f_valid <= 1'b0;
      s3_a_valid <= 1'b0;
      s3_f_valid <= 1'b0;
      s4_a_valid <= 1'b0;
      s4_f_valid <= 1'b0;
      s5_a_valid <= 1'b0;
      s5_f_valid <= 1'b0;
    end else begin
      s1_a_valid <= alloc_valid || table_valid;
      s1_f_valid <= free_valid;
      s2_a_valid <= s1_a_valid;
      s2_f_valid <= s1_f_valid;
      s3_a_valid <= s2_a_valid;
      s3_f_valid <= s2_f_valid;
      s4_a_valid <= s3_a_valid;
      s4_f_valid <= s3_f_valid;
      s5_a_valid <= s4_a_valid;
      s5_f_valid <= s4_f_valid;
    end
  end

  // Carry the operations down
  always_ff @(posedge clk) begin
    if (table_valid) begin
      s1_a.op <= table_write ? OP_WRITE : OP_READ;
      s1_a.in_range <= 1'b1;
      s1_a.client <= '0;
      s1_a.account <= table_index;
      s1_a.reservation <= table_reservation;
    end else begin
      s1_a.op <= OP_ALLOC;
      s1_a.in_range <= alloc_account <= LAST_ACCOUNT;
      s1_a.client <= alloc_client;
      s1_a.account <= alloc_account;
      s1_a.reservation <= '0;
    end
    s1_f_handle <= free_handle;
    s2_a <= s1_a;
    s3_a <= s2_a;
    s3_f_account <= state_rd_data.account;
    s3_f_class <= state_rd_data.cell_class;
    s4_a <= s3_a;
    s4_f_account <= s3_f_account;
    s4_f_class <= s3_f_class;
    s5_a <= s4_a;
    s5_f_account <= s4_f_account;
    s5_f_class <= s4_f_class;
  end

  // Find the slot two ahead, which writes in the clock of this read
  always_ff @(posedge clk) begin
    s4_fwd_aa <= s3_a_valid && s3_a.in_range && s5_a_valid && s5_a.in_range
        && (s3_a.account == s5_a.account);
    s4_fwd_af <= s3_a_valid && s3_a.in_range && s5_f_valid && (s3_a.account == s5_f_account);
    s4_fwd_ff <= s3_f_valid && s5_f_valid && (s3_f_account == s5_f_account);
  end

  // Forward the slot two ahead and form the usage variants
  assign s4_alloc_word = s4_fwd_aa ? s6_a_new : alloc_rd_data;
  assign s4_free_counts = s4_fwd_af ? s6_f_new.counts : free_a_rd_data;
  assign s4_free_word = s4_fwd_ff ? s6_f_new : free_f_rd_data;
  assign s4_rused = s4_alloc_word.reserved_allocs - s4_free_counts.reserved_frees;
  assign s4_sused = s4_alloc_word.shared_allocs - s4_free_counts.shared_frees;

  // Reservation minus reserved usage, as one three-input sum
  // The usage counters wrap, so the sum is taken modulo 4096 and read as signed. That is exact
  // because the reservation is at most 1792 wherever the result is used.
  assign s4_headroom = pool_t'($signed(
      s4_alloc_word.reservation + s4_free_counts.reserved_frees - s4_alloc_word.reserved_allocs
  ));
  assign s4_headroom_new = pool_t'($signed(
      s4_a.reservation + s4_free_counts.reserved_frees - s4_alloc_word.reserved_allocs
  ));

  // Sum of the reservations with a table write applied
  assign s4_sum_new = SUM_W'(reserved_sum) - SUM_W'(s4_alloc_word.reservation) + SUM_W'(s4_a.reservation);

  // The variants cover the slot one ahead, whose result is known only in stage 5
  always_ff @(posedge clk) begin
    s5_alloc_word  <= s4_alloc_word;
    s5_free_counts <= s4_free_counts;
    s5_free_word   <= s4_free_word;
    for (int index = 0; index < 3; index++) begin
      s5_rused[index] <= s4_rused + count_t'(index) - 1'b1;
      s5_sused[index] <= s4_sused + count_t'(index) - 1'b1;
      s5_below_reservation[index] <= s4_headroom > pool_t'(index - 1);
    end
    s5_match_aa <= s4_a_valid && s4_a.in_range && s5_a_valid && s5_a.in_range
        && (s4_a.account == s5_a.account);
    s5_match_af <= s4_a_valid && s4_a.in_range && s5_f_valid && (s4_a.account == s5_f_account);
    s5_match_ff <= s4_f_valid && s5_f_valid && (s4_f_account == s5_f_account);
  end

  // Table write arithmetic, valid because the pipeline is drained around a write
  always_ff @(posedge clk) begin
    s5_unused_old  <= s4_headroom[COUNT_W] ? '0 : s4_headroom[COUNT_W-1:0];
    s5_unused_new  <= s4_headroom_new[COUNT_W] ? '0 : s4_headroom_new[COUNT_W-1:0];
    s5_excess_new  <= s4_headroom_new[COUNT_W] ? count_t'(-s4_headroom_new) : '0;
    s5_sum_new <= s4_sum_new[COUNT_W-1:0];
    s5_sum_fits <= s4_sum_new <= RESERVATION_LIMIT;
  end

  // Select the variant for the slot one ahead
  assign reserved_inc = s5_match_aa && s6_grant_reserved;
  assign shared_inc = s5_match_aa && s6_grant_shared;
  assign reserved_dec = s5_match_af && (s6_f_class == CLASS_RESERVED);
  assign shared_dec = s5_match_af && (s6_f_class == CLASS_SHARED);
  assign reserved_up = reserved_inc && !reserved_dec;
  assign reserved_down = reserved_dec && !reserved_inc;
  assign shared_up = shared_inc && !shared_dec;
  assign shared_down = shared_dec && !shared_inc;
  assign rused_now = reserved_up ? s5_rused[2] : reserved_down ? s5_rused[0] : s5_rused[1];
  assign sused_now = shared_up ? s5_sused[2] : shared_down ? s5_sused[0] : s5_sused[1];
  assign below_reservation = reserved_up ? s5_below_reservation[2]
      : reserved_down ? s5_below_reservation[0] : s5_below_reservation[1];

  // Admission
  // The threshold of free_shared is registered a clock ahead for both outcomes of the last
  // grant, which keeps the shifter out of the grant-to-pool loop. A new alpha_shift therefore
  // reaches admission one clock after it is written. Each usage variant is compared with both
  // thresholds from registers, and the last grant and free only select the result.
  always_comb begin
    for (int index = 0; index < 3; index++) begin
      below_kept[index] = s5_sused[index] < threshold_kept;
      below_taken[index] = s5_sused[index] < threshold_taken;
    end
  end
  assign below_threshold_all = s6_grant_shared ? below_taken : below_kept;
  assign below_threshold = shared_up ? below_threshold_all[2]
      : shared_down ? below_threshold_all[0] : below_threshold_all[1];
  assign is_alloc = s5_a_valid && (s5_a.op == OP_ALLOC);
  assign can_grant = is_alloc && s5_a.in_range && (free_cells != '0);
  assign grant_reserved = can_grant && below_reservation;
  assign grant_shared = can_grant && !below_reservation && below_threshold;
  assign granted = grant_reserved || grant_shared;
  assign refused = is_alloc && !granted;

  // Reservation change
  assign write_request = s5_a_valid && (s5_a.op == OP_WRITE);
  assign write_ok = write_request && s5_sum_fits;

  // New allocation-side word
  assign alloc_latest = s5_match_aa ? s6_a_new : s5_alloc_word;

  assign reserved_allocs_up = alloc_latest.reserved_allocs + 1'b1;
  assign shared_allocs_up = alloc_latest.shared_allocs + 1'b1;

  always_comb begin
    alloc_new = alloc_latest;
    if (write_ok) begin
      alloc_new.reservation = s5_a.reservation;
    end
    alloc_new.reserved_allocs = grant_reserved ? reserved_allocs_up : alloc_latest.reserved_allocs;
    alloc_new.shared_allocs   = grant_shared ? shared_allocs_up : alloc_latest.shared_allocs;
  end

  // New free-side word: a reserved cell above the reservation goes back to the pool
  assign free_latest   = s5_match_ff ? s6_f_new : s5_free_word;
  assign free_reserved = s5_f_class == CLASS_RESERVED;

  always_comb begin
    free_new = free_latest;
    free_new.counts.reserved_frees = free_latest.counts.reserved_frees + count_t'(free_reserved);
    free_new.counts.shared_frees = free_latest.counts.shared_frees + count_t'(!free_reserved);
    if (free_reserved && (free_latest.excess != '0)) begin
      free_new.excess = free_latest.excess - 1'b1;
    end
  end

  assign pool_gain = s5_f_valid && (!free_reserved || (free_latest.excess != '0));

  // Shared pool change, without and with this clock's grant
  always_comb begin
    pool_delta = pool_t'(pool_gain);
    if (write_ok) begin
      pool_delta = pool_t'({1'b0, s5_unused_old}) - pool_t'({1'b0, s5_unused_new});
    end
  end
  assign pool_kept = free_shared + pool_delta;
  assign pool_taken = free_shared + pool_delta - 1'b1;
  assign free_shared_next = grant_shared ? pool_taken : pool_kept;

  // Precompute both thresholds of the next clock
  always_ff @(posedge clk) begin
    threshold_kept  <= pool_threshold(pool_kept, alpha_shift);
    threshold_taken <= pool_threshold(pool_taken, alpha_shift);
  end

  // Free cells without and with this clock's grant
  assign free_cells_kept = free_cells + count_t'(s5_f_valid);
  assign free_cells_taken = free_cells + count_t'(s5_f_valid) - 1'b1;

  // RAM writes
  always_comb begin
    alloc_wr_en = clearing || granted || write_ok;
    alloc_wr_addr = clearing ? clear_index : s5_a.account;
    alloc_wr_data = clearing ? '0 : alloc_new;

    free_a_wr_en = clearing || s5_f_valid;
    free_a_wr_addr = clearing ? clear_index : s5_f_account;
    free_a_wr_data = clearing ? '0 : free_new.counts;

    free_f_wr_en = clearing || s5_f_valid || write_ok;
    if (clearing) begin
      free_f_wr_addr = clear_index;
      free_f_wr_data = '0;
    end else if (write_ok) begin
      free_f_wr_addr = s5_a.account;
      free_f_wr_data = '{counts: s5_free_counts, excess: s5_excess_new};
    end else begin
      free_f_wr_addr = s5_f_account;
      free_f_wr_data = free_new;
    end

    state_wr_en = granted;
    state_wr_data = '{
        cell_class: grant_shared ? CLASS_SHARED : CLASS_RESERVED,
        account: s5_a.account
    };
  end

  assign pop = granted;
  assign push_valid = s1_f_valid;
  assign push_handle = s1_f_handle;

  // Pool counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_cells <= COUNT_W'(NUM_CELLS);
      free_shared <= pool_t'(NUM_CELLS);
      reserved_sum <= '0;
      refused_count <= '0;
    end else begin
      free_cells  <= granted ? free_cells_taken : free_cells_kept;
      free_shared <= free_shared_next;
      if (write_ok) begin
        reserved_sum <= s5_sum_new;
      end

      // Count a refusal one clock late to keep the adder off the decision path
      if (s6_refused) begin
        refused_count <= refused_count + 1'b1;
      end
    end
  end

  // Stage 6: retire and answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_grant_reserved <= 1'b0;
      s6_grant_shared <= 1'b0;
      s6_refused <= 1'b0;
      resp_valid <= '0;
      table_resp_valid <= 1'b0;
    end else begin
      s6_grant_reserved <= grant_reserved;
      s6_grant_shared <= grant_shared;
      s6_refused <= refused;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        resp_valid[client] <= is_alloc && (s5_a.client == CLIENT_W'(client));
      end
      table_resp_valid <= s5_a_valid && (s5_a.op != OP_ALLOC);
    end
  end

  always_ff @(posedge clk) begin
    s6_a_new <= alloc_new;
    s6_f_class <= s5_f_class;
    s6_f_new <= free_new;
    resp_ok <= granted;
    resp_handle <= head_handle;
    table_resp_error <= write_request && !write_ok;
    table_resp_data <= '0;
    if (s5_a.op == OP_READ) begin
      table_resp_data[COUNT_W-1:0] <= alloc_latest.reservation;
      table_resp_data[16+:COUNT_W] <= rused_now;
      table_resp_data[32+:COUNT_W] <= sused_now;
    end
  end

  assign busy = s1_a_valid || s1_f_valid || s2_a_valid || s2_f_valid || s3_a_valid || s3_f_valid
      || s4_a_valid || s4_f_valid || s5_a_valid || s5_f_valid;

endmodule
